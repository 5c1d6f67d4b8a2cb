+incdir+rtl
rtl/thm_fifo.v
rtl/thm_map_unpack.v
rtl/thm_dmp_slot.v
rtl/thm_dmp_term.v
rtl/thm_dmp.v
dv/checkers/thm_dmp_chk.sv
dv/tb_dmp/tb_dmp.sv
