+incdir+rtl
rtl/thm_cmac.v
rtl/thm_skid.v
rtl/thm_mfg_sched.v
rtl/thm_mfg_norm.v
rtl/thm_mfg_rebuf.v
rtl/thm_mfg_rhs.v
rtl/thm_mfg_array.v
rtl/thm_mfg_issue.v
rtl/thm_mfg_tstore.v
rtl/thm_mfg.v
dv/checkers/thm_mfg_chk.sv
dv/tb_mfg/tb_mfg.sv
