+incdir+rtl
rtl/thm_fifo.v
rtl/thm_ram_sp.v
rtl/thm_segbuf.v
-f dv/macros/files.f
dv/checkers/thm_segbuf_chk.sv
dv/tb_segbuf/tb_segbuf.sv
