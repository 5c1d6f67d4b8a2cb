# ============================================================================
# M03.eqy : DMA write path with one more busy-count pass
# ============================================================================

[gold]
read_verilog -Igold gold/thm_ram_1r1w.v gold/thm_fifo.v gold/thm_dma_wsrc.v gold/thm_dma_wr.v
prep -top thm_dma_wr
memory_map

[gate]
read_verilog -Igate gate/thm_ram_1r1w.v gate/thm_fifo.v gate/thm_dma_wsrc.v gate/thm_dma_wr.v
prep -top thm_dma_wr
memory_map

# The loop index keeps the value of the last pass, which the extra pass
# changes. It does not leave the module, so it is not matched.
[match thm_dma_wr]
gold-nomatch c
gate-nomatch c

[strategy sat]
use sat
depth 4
