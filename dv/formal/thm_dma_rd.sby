# ============================================================================
# thm_dma_rd.sby : DMA read ID allocation, unbounded
# ============================================================================
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I. --top thm_dma_rd_fv thm_dma_rd.v thm_dma_rstream_fv.sv thm_dma_rd_fv.sv
setundef -undriven -anyconst a:anyconst
setundef -undriven -anyseq a:anyseq
prep -top thm_dma_rd_fv

[files]
../../rtl/thm_defs.vh
../../rtl/thm_dma_rd.v
thm_dma_rstream_fv.sv
thm_dma_rd_fv.sv
