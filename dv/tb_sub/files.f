+incdir+rtl
rtl/thm_cmac.v
rtl/thm_fifo.v
rtl/thm_ram_1r1w.v
rtl/thm_sub_par.v
rtl/thm_sub_whiten_sets.v
rtl/thm_sub_whiten_store.v
rtl/thm_sub_whiten.v
rtl/thm_sub_lane.v
rtl/thm_sub_group.v
rtl/thm_sub.v
-f dv/macros/files.f
dv/checkers/thm_sub_chk.sv
dv/tb_sub/tb_sub.sv
