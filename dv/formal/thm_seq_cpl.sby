# ============================================================================
# thm_seq_cpl.sby : completion writer
# ============================================================================
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I. --top thm_seq_cpl_fv thm_seq_cpl.v thm_seq_cpl_fv.sv
prep -top thm_seq_cpl_fv

[files]
../../rtl/thm_defs.vh
../../rtl/thm_seq_cpl.v
thm_seq_cpl_fv.sv
