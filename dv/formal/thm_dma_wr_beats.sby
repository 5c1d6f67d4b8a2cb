# ============================================================================
# thm_dma_wr_beats.sby : DMA write beats against their bounds, unbounded
# ============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -I. -DTHM_FV_BEATS --top thm_dma_wr_fv thm_fifo.v thm_dma_wsrc.v thm_dma_wr.v thm_dma_wr_ram_fv.sv thm_dma_wr_fv.sv
setundef -undriven -anyconst a:anyconst
setundef -undriven -anyseq a:anyseq
prep -top thm_dma_wr_fv
memory_map
opt_clean

[files]
../../rtl/thm_defs.vh
../../rtl/thm_fifo.v
../../rtl/thm_dma_wsrc.v
../../rtl/thm_dma_wr.v
thm_dma_wr_ram_fv.sv
thm_dma_wr_fv.sv
