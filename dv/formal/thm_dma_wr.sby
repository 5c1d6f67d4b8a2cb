# ============================================================================
# thm_dma_wr.sby : DMA write bursts inside their bounds, 7 cycles
# ============================================================================
[options]
mode bmc
depth 7

[engines]
abc bmc3

[script]
read_slang -I. --top thm_dma_wr_fv thm_fifo.v thm_dma_wsrc.v thm_dma_wr.v thm_dma_wr_ram_fv.sv thm_dma_wr_fv.sv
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
