# ============================================================================
# thm_pack_ret.sby : packer retire reports, each task once
# ============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. --top thm_pack_ret_fv thm_pack_ret.v thm_pack_ret_fv.sv
prep -top thm_pack_ret_fv

[files]
../../rtl/thm_defs.vh
../../rtl/thm_pack_ret.v
thm_pack_ret_fv.sv
