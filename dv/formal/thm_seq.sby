# ============================================================================
# thm_seq.sby : ring order and retirement, bounded to 14 cycles
# ============================================================================
[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -I. --top thm_seq_fv thm_seq_cpl.v thm_seq_ring.v thm_seq.v thm_seq_stub_fv.sv thm_seq_fv.sv
setundef -undriven -anyconst a:anyconst
setundef -undriven -anyseq a:anyseq
prep -top thm_seq_fv
memory_map
opt_clean

[files]
../../rtl/thm_defs.vh
../../rtl/thm_seq_cpl.v
../../rtl/thm_seq_ring.v
../../rtl/thm_seq.v
thm_seq_stub_fv.sv
thm_seq_fv.sv
