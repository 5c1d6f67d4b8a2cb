# ============================================================================
# thm_slot.sby : task slots of array A
# ============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 9
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I. --top thm_slot_fv thm_cmac.v thm_skid.v thm_mfg_norm.v thm_mfg_sched.v thm_mfg_array.v thm_mfg_issue.v thm_mfg_rebuf.v thm_mfg_rhs.v thm_mfg_tstore.v thm_mfg.v thm_slot_fv.sv
cutpoint w:u_mfg.u_issue.u_array.m_* w:u_mfg.tag6 w:u_mfg.tag7 w:u_mfg.tag8 w:u_mfg.tag10 w:u_mfg.tag11 w:u_mfg.tag13
cutpoint w:u_mfg.re_occ w:u_mfg.re_inflight w:u_mfg.head_task w:u_mfg.wr_done w:u_mfg.rec_beat
prep -top thm_slot_fv
memory_map
opt_clean
select -set cone t:$check t:$assert %u t:$assume %u t:$cover %u %ci*
delete t:* @cone %d
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$adff
opt_clean
setundef -anyseq

[files]
../../rtl/thm_defs.vh
../../rtl/thm_cmac.v
../../rtl/thm_skid.v
../../rtl/thm_mfg_norm.v
../../rtl/thm_mfg_sched.v
../../rtl/thm_mfg_array.v
../../rtl/thm_mfg_issue.v
../../rtl/thm_mfg_rebuf.v
../../rtl/thm_mfg_rhs.v
../../rtl/thm_mfg_tstore.v
../../rtl/thm_mfg.v
thm_slot_fv.sv
