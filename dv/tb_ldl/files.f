+incdir+rtl
rtl/thm_recip_table.v
rtl/thm_recip.v
rtl/thm_ldl_db_table.v
rtl/thm_ram_1r1w.v
rtl/thm_ldl_cov.v
rtl/thm_ldl_cov_ctx.v
rtl/thm_ldl_cov_issue.v
rtl/thm_ldl_cov_load.v
rtl/thm_ldl_cov_prog.v
rtl/thm_ldl_cov_retire.v
rtl/thm_ldl_cov_words.v
rtl/thm_ldl_lane.v
rtl/thm_ldl_lanes.v
rtl/thm_ldl_errq.v
rtl/thm_ldl_out.v
rtl/thm_ldl_sinr.v
rtl/thm_ldl_factor_store.v
rtl/thm_ldl_fprog.v
rtl/thm_ldl_input.v
rtl/thm_ldl_iprog.v
rtl/thm_ldl_layer_exp.v
rtl/thm_ldl_issue.v
rtl/thm_ldl_pset.v
rtl/thm_ldl_retire.v
rtl/thm_ldl_rq.v
rtl/thm_ldl_sched.v
rtl/thm_ldl_store.v
rtl/thm_ldl_tail_store.v
rtl/thm_ldl_token.v
rtl/thm_ldl_tprog.v
rtl/thm_ldl_writer.v
rtl/thm_ldl.v
dv/checkers/thm_ldl_chk.sv
dv/tb_ldl/tb_ldl.sv
