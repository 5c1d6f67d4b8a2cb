+incdir+rtl
rtl/thm_ram_sp.v
rtl/thm_ram_1r1w.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_64x21.v
dv/macros/fakeregfile_64x64.v
dv/tb_ram/tb_ram.sv
