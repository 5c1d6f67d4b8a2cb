# ============================================================================
# thm_seq_iss.sby : ring choice, no ring passed over more than eight times
# ============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. --top thm_seq_iss_fv thm_fifo.v thm_seq_iss.v thm_seq_iss_fv.sv
prep -top thm_seq_iss_fv

[files]
../../rtl/thm_defs.vh
../../rtl/thm_fifo.v
../../rtl/thm_seq_iss.v
thm_seq_iss_fv.sv
