+incdir+rtl
rtl/thm_fifo.v
rtl/thm_pack_ret.v
rtl/thm_pack.v
dv/checkers/thm_pack_chk.sv
dv/tb_pack/tb_pack.sv
