# ============================================================================
# thm_segbuf.sby : segment buffer on one-word abstract RAMs
# ============================================================================
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I. --top thm_segbuf_fv thm_fifo.v thm_segbuf.v thm_segbuf_ram_fv.sv thm_fifo_probe.sv thm_segbuf_fv.sv
setundef -undriven -anyconst a:anyconst
setundef -undriven -anyseq a:anyseq
prep -top thm_segbuf_fv

[files]
../../rtl/thm_defs.vh
../../rtl/thm_fifo.v
../../rtl/thm_segbuf.v
thm_segbuf_ram_fv.sv
thm_fifo_probe.sv
thm_segbuf_fv.sv
