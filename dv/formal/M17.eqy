# ============================================================================
# M17.eqy : segment buffer with a third bank against the product
# ============================================================================

[gold]
read_verilog -Igold gold/thm_ram_sp.v gold/thm_fifo.v gold/thm_segbuf.v
prep -top thm_segbuf
memory_map

[gate]
read_verilog -Igate gate/thm_ram_sp.v gate/thm_fifo.v gate/thm_segbuf.v
prep -top thm_segbuf
memory_map

[strategy sat]
use sat
depth 4
