# ============================================================================
# thm_dma_wr.sby : DMA write bounds, beats unbounded, bursts to 7 cycles
# ============================================================================
[tasks]
beats
bursts

[options]
beats: mode prove
beats: depth 1
bursts: mode bmc
bursts: depth 7

[engines]
beats: smtbmc yices
bursts: abc bmc3

[script]
beats: read_slang -I. -DTHM_FV_BEATS --top thm_dma_wr_fv thm_fifo.v thm_dma_wsrc.v thm_dma_wr.v thm_dma_wr_ram_fv.sv thm_fifo_probe.sv thm_dma_wr_fv.sv
bursts: read_slang -I. --top thm_dma_wr_fv thm_fifo.v thm_dma_wsrc.v thm_dma_wr.v thm_dma_wr_ram_fv.sv thm_fifo_probe.sv thm_dma_wr_fv.sv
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
thm_fifo_probe.sv
thm_dma_wr_fv.sv
