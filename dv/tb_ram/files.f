+incdir+rtl
rtl/thm_ram_sp.v
rtl/thm_ram_1r1w.v
-f dv/macros/files.f
dv/tb_ram/tb_ram.sv
