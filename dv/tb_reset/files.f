+incdir+rtl
dv/tb_reset/tb_reset.sv
