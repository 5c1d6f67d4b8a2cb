# ============================================================================
# thm_skid.sby : register slice
# ============================================================================
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top thm_skid_fv thm_skid.v thm_skid_fv.sv
prep -top thm_skid_fv

[files]
../../rtl/thm_skid.v
thm_skid_fv.sv
