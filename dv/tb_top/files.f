-f rtl/thm.f
+incdir+dv/tb_top
-f dv/macros/files.f
dv/checkers/thm_dma_chk.sv
dv/checkers/thm_seq_chk.sv
dv/checkers/thm_map_chk.sv
dv/checkers/thm_mfg_chk.sv
dv/checkers/thm_ldl_chk.sv
dv/checkers/thm_sub_chk.sv
dv/checkers/thm_segbuf_chk.sv
dv/checkers/thm_dmp_chk.sv
dv/checkers/thm_dmp_norm_chk.sv
dv/checkers/thm_dmp_rows_chk.sv
dv/checkers/thm_pack_chk.sv
dv/checkers/thm_top_chk.sv
dv/bfm/thm_axi_mem.sv
dv/bfm/thm_axil_master.sv
dv/tb_top/tb_top_cov.sv
dv/tb_top/tb_top.sv
