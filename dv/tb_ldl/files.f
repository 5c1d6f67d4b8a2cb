+incdir+rtl
rtl/thm_recip_table.v
rtl/thm_recip.v
rtl/thm_ldl_db_table.v
rtl/thm_ldl_lane.v
rtl/thm_ldl_sinr.v
rtl/thm_ldl.v
dv/checkers/thm_ldl_chk.sv
dv/tb_ldl/tb_ldl.sv
