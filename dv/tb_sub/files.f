+incdir+rtl
rtl/thm_cmac.v
rtl/thm_fifo.v
rtl/thm_sub_par.v
rtl/thm_sub_lane.v
rtl/thm_sub_group.v
rtl/thm_sub.v
dv/checkers/thm_sub_chk.sv
dv/tb_sub/tb_sub.sv
