+incdir+rtl
rtl/thm_fifo.v
rtl/thm_map_tanh_table.v
rtl/thm_map_scale_table.v
rtl/thm_map_unpack.v
rtl/thm_map_softbit.v
rtl/thm_map_engine.v
rtl/thm_map.v
dv/checkers/thm_map_chk.sv
dv/tb_map/tb_map.sv
