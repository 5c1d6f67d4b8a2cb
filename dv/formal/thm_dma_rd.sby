# ============================================================================
# thm_dma_rd.sby : DMA read ID allocation, bounded to 16 cycles
# ============================================================================
[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -I. --top thm_dma_rd_fv thm_dma_rd.v thm_dma_rstream_fv.sv thm_dma_rd_fv.sv
setundef -undriven -anyseq a:anyseq
prep -top thm_dma_rd_fv

[files]
../../rtl/thm_defs.vh
../../rtl/thm_dma_rd.v
thm_dma_rstream_fv.sv
thm_dma_rd_fv.sv
