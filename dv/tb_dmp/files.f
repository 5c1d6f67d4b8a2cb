+incdir+rtl
-f dv/macros/files.f
rtl/thm_fifo.v
rtl/thm_ram_1r1w.v
rtl/thm_ldl_db_table.v
rtl/thm_dmp_rsqrt_table.v
rtl/thm_dmp_root_table.v
rtl/thm_dmp_rows.v
rtl/thm_dmp_norm.v
rtl/thm_map_unpack.v
rtl/thm_dmp_slot.v
rtl/thm_dmp_term.v
rtl/thm_dmp.v
dv/checkers/thm_dmp_chk.sv
dv/checkers/thm_dmp_norm_chk.sv
dv/checkers/thm_dmp_rows_chk.sv
dv/tb_dmp/tb_dmp.sv
