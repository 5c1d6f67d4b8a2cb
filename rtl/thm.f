+incdir+rtl
rtl/thm_cmac.v
rtl/thm_dma.v
rtl/thm_dma_rd.v
rtl/thm_dma_rstream.v
rtl/thm_dma_wr.v
rtl/thm_dma_wsrc.v
rtl/thm_dmp.v
rtl/thm_dmp_norm.v
rtl/thm_dmp_root_table.v
rtl/thm_dmp_rows.v
rtl/thm_dmp_rsqrt_table.v
rtl/thm_dmp_slot.v
rtl/thm_dmp_term.v
rtl/thm_fifo.v
rtl/thm_ldl.v
rtl/thm_ldl_db_table.v
rtl/thm_ldl_errq.v
rtl/thm_ldl_lanes.v
rtl/thm_ldl_out.v
rtl/thm_ldl_cov.v
rtl/thm_ldl_cov_ctx.v
rtl/thm_ldl_cov_issue.v
rtl/thm_ldl_cov_load.v
rtl/thm_ldl_cov_prog.v
rtl/thm_ldl_cov_retire.v
rtl/thm_ldl_cov_words.v
rtl/thm_ldl_factor_store.v
rtl/thm_ldl_fprog.v
rtl/thm_ldl_input.v
rtl/thm_ldl_iprog.v
rtl/thm_ldl_layer_exp.v
rtl/thm_ldl_issue.v
rtl/thm_ldl_lane.v
rtl/thm_ldl_pset.v
rtl/thm_ldl_retire.v
rtl/thm_ldl_rq.v
rtl/thm_ldl_sched.v
rtl/thm_ldl_sinr.v
rtl/thm_ldl_store.v
rtl/thm_ldl_tail_store.v
rtl/thm_ldl_token.v
rtl/thm_ldl_tprog.v
rtl/thm_ldl_writer.v
rtl/thm_map.v
rtl/thm_map_engine.v
rtl/thm_map_scale_table.v
rtl/thm_map_softbit.v
rtl/thm_map_tanh_table.v
rtl/thm_map_unpack.v
rtl/thm_mfg.v
rtl/thm_mfg_array.v
rtl/thm_mfg_issue.v
rtl/thm_mfg_norm.v
rtl/thm_mfg_rebuf.v
rtl/thm_mfg_rhs.v
rtl/thm_mfg_sched.v
rtl/thm_mfg_tstore.v
rtl/thm_pack.v
rtl/thm_pack_ret.v
rtl/thm_ram_1r1w.v
rtl/thm_ram_sp.v
rtl/thm_recip.v
rtl/thm_recip_table.v
rtl/thm_regs.v
rtl/thm_segbuf.v
rtl/thm_seq.v
rtl/thm_seq_cpl.v
rtl/thm_seq_dec.v
rtl/thm_seq_gen.v
rtl/thm_seq_iss.v
rtl/thm_seq_ring.v
rtl/thm_skid.v
rtl/thm_sub.v
rtl/thm_sub_group.v
rtl/thm_sub_lane.v
rtl/thm_sub_par.v
rtl/thm_sub_whiten_sets.v
rtl/thm_sub_whiten_store.v
rtl/thm_sub_whiten.v
rtl/thm_top.v
