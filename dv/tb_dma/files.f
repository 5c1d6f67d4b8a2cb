-f rtl/thm.f
-f dv/macros/files.f
dv/checkers/thm_dma_chk.sv
dv/bfm/thm_axi_mem.sv
dv/tb_dma/tb_dma.sv
