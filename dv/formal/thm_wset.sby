# ============================================================================
# thm_wset.sby : whitening-set hand-off between LDL and array B
# ============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. --top thm_wset_fv thm_fifo.v thm_cmac.v thm_recip_table.v thm_recip.v thm_ldl_db_table.v thm_ldl_cov.v thm_ldl_cov_ctx.v thm_ldl_cov_issue.v thm_ldl_cov_prog.v thm_ldl_lane.v thm_ldl_sinr.v thm_ldl_fprog.v thm_ldl_input.v thm_ldl_iprog.v thm_ldl_issue.v thm_ldl_pset.v thm_ldl_retire.v thm_ldl_rq.v thm_ldl_factor_store.v thm_ldl_tail_store.v thm_ldl_store.v thm_ldl_token.v thm_ldl_tprog.v thm_ldl_writer.v thm_ldl.v thm_ram_1r1w.v thm_sub_par.v thm_sub_whiten_sets.v thm_sub_whiten_store.v thm_sub_whiten.v thm_sub_lane.v thm_sub_group.v thm_sub.v thm_ldl_layer_exp.v thm_ldl_cov_load.v thm_ldl_cov_retire.v thm_ldl_cov_words.v thm_ldl_lanes.v thm_ldl_errq.v thm_ldl_out.v thm_ldl_sched.v thm_fifo_probe.sv thm_wset_fv.sv
cutpoint w:u_ldl.u_sched.u_fprog.m_* w:u_ldl.u_sched.u_iprog.m_* w:u_ldl.u_sched.u_tprog.m_* w:u_ldl.u_sched.u_issue.m_* w:u_ldl.u_store.m_* w:u_ldl.u_retire.m_* w:u_ldl.u_rq.m_* w:u_ldl.u_out.u_token.u_sinr.m_* w:u_ldl.u_lanes.m_*
cutpoint w:u_ldl.u_cov.g_ctx*u_ctx.rdata* w:u_ldl.u_cov.g_ctx*u_ctx.u_words.m_word_data w:u_ldl.u_cov.load_data_reg
cutpoint w:u_sub.u_par.rd_data w:u_sub.g_group*u_group.want w:u_sub.g_group*u_group.fin_valid w:u_sub.g_group*u_group.fin_set w:u_sub.g_group*u_group.rd_valid w:u_sub.g_group*u_group.rd_set w:u_sub.g_group*u_group.rd_addr w:u_sub.g_group*u_group.x_full w:u_sub.g_group*u_group.x_tag w:u_sub.g_group*u_group.x_nl w:u_sub.g_group*u_group.x_tlast w:u_sub.g_group*u_group.x_data w:u_sub.g_group*u_group.perf_valid w:u_sub.g_group*u_group.perf_real w:u_sub.u_whiten.op_*
cutpoint w:u_sub.u_whiten.rd_data* w:u_sub.u_whiten.pipe_idle w:u_sub.u_whiten.norm_done w:u_sub.u_whiten.out_done w:u_sub.u_whiten.t_active w:u_sub.u_whiten.m_wx_*
prep -top thm_wset_fv
memory_map
opt_clean
select -set cone t:$check t:$assert %u t:$assume %u t:$cover %u %ci*
delete t:* @cone %d
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$adff
opt_clean
setundef -anyseq

[files]
../../rtl/thm_defs.vh
../../rtl/thm_ldl_ops.vh
../../rtl/thm_ldl_sat.vh
../../rtl/thm_ldl_sat18.vh
../../rtl/thm_fifo.v
../../rtl/thm_cmac.v
../../rtl/thm_recip_table.v
../../rtl/thm_recip.v
../../rtl/thm_ldl_db_table.v
../../rtl/thm_ldl_cov.v
../../rtl/thm_ldl_cov_ctx.v
../../rtl/thm_ldl_cov_issue.v
../../rtl/thm_ldl_cov_load.v
../../rtl/thm_ldl_cov_prog.v
../../rtl/thm_ldl_cov_retire.v
../../rtl/thm_ldl_cov_words.v
../../rtl/thm_ldl_lane.v
../../rtl/thm_ldl_lanes.v
../../rtl/thm_ldl_errq.v
../../rtl/thm_ldl_out.v
../../rtl/thm_ldl_sched.v
../../rtl/thm_ldl_sinr.v
../../rtl/thm_ldl_fprog.v
../../rtl/thm_ldl_input.v
../../rtl/thm_ldl_iprog.v
../../rtl/thm_ldl_layer_exp.v
../../rtl/thm_ldl_issue.v
../../rtl/thm_ldl_pset.v
../../rtl/thm_ldl_retire.v
../../rtl/thm_ldl_rq.v
../../rtl/thm_ldl_factor_store.v
../../rtl/thm_ldl_tail_store.v
../../rtl/thm_ldl_store.v
../../rtl/thm_ldl_token.v
../../rtl/thm_ldl_tprog.v
../../rtl/thm_ldl_writer.v
../../rtl/thm_ldl.v
../../rtl/thm_ram_1r1w.v
../../rtl/thm_sub_par.v
../../rtl/thm_sub_whiten_sets.v
../../rtl/thm_sub_whiten_store.v
../../rtl/thm_sub_whiten.v
../../rtl/thm_sub_lane.v
../../rtl/thm_sub_group.v
../../rtl/thm_sub.v
thm_fifo_probe.sv
thm_wset_fv.sv
