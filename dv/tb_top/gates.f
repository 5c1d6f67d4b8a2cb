+define+THM_GATES
+incdir+rtl
+incdir+dv/tb_top
dv/bfm/thm_axi_mem.sv
dv/bfm/thm_axil_master.sv
dv/tb_top/tb_top_cov.sv
dv/tb_top/tb_top.sv
