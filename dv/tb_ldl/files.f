+incdir+rtl
rtl/thm_recip_table.v
rtl/thm_recip.v
rtl/thm_ldl_db_table.v
rtl/thm_ldl_lane.v
rtl/thm_ldl_sinr.v
rtl/thm_ldl_fprog.v
rtl/thm_ldl_iprog.v
rtl/thm_ldl_issue.v
rtl/thm_ldl_pset.v
rtl/thm_ldl_retire.v
rtl/thm_ldl_rq.v
rtl/thm_ldl_store.v
rtl/thm_ldl_tprog.v
rtl/thm_ldl_writer.v
rtl/thm_ldl.v
dv/checkers/thm_ldl_chk.sv
dv/tb_ldl/tb_ldl.sv
