# ============================================================================
# M39.sby : lane Whiten stage flag set by reset, product against M39
# ============================================================================

# The copy takes one step with both lane sums in the third cycle after a
# reset. Every register of the two sides but the Whiten stage flags, the
# sums and the rounding stage is an output of the miter, so the induction
# assumes them equal, and the wrapper asserts the rest where the group can
# read them. The MAC is taken out of both lanes and one copy serves both,
# because its operands are among the compared outputs. Two multipliers with
# equal operands are far harder for the solver than one.
[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_verilog -Igate gold_cmac.v gate_lane.v
rename thm_sub_lane thm_sub_lane_gate
read_verilog -Igold gold_lane.v
hierarchy -check
proc
expose -evert thm_sub_lane/c:u_cmac thm_sub_lane_gate/c:u_cmac
memory_map
opt_clean
setattr -set keep 1 w:s1_wh_reg w:s2_wh_reg w:s3_wh_reg w:wacc_re_reg w:wacc_im_reg w:acc_new_re_reg w:acc_new_im_reg w:base_re_reg w:base_im_reg w:s5_r_re_reg w:s5_r_im_reg w:wh_res w:wh_satf w:wh_acc
expose -dff thm_sub_lane/w:* thm_sub_lane/w:s1_wh_reg thm_sub_lane/w:s2_wh_reg thm_sub_lane/w:s3_wh_reg thm_sub_lane/w:wacc_* thm_sub_lane/w:acc_new_* thm_sub_lane/w:base_* thm_sub_lane/w:s5_r_* %u %u %u %u %u %u %d
expose -dff thm_sub_lane_gate/w:* thm_sub_lane_gate/w:s1_wh_reg thm_sub_lane_gate/w:s2_wh_reg thm_sub_lane_gate/w:s3_wh_reg thm_sub_lane_gate/w:wacc_* thm_sub_lane_gate/w:acc_new_* thm_sub_lane_gate/w:base_* thm_sub_lane_gate/w:s5_r_* %u %u %u %u %u %u %d
delete -port thm_sub_lane/o:wh_* thm_sub_lane_gate/o:wh_*
miter -equiv -flatten -make_outputs thm_sub_lane thm_sub_lane_gate thm_lane_equiv
expose thm_lane_equiv/w:gold.s1_wh_reg thm_lane_equiv/w:gold.s2_wh_reg thm_lane_equiv/w:gold.s3_wh_reg thm_lane_equiv/w:gold.wacc_re_reg thm_lane_equiv/w:gold.wacc_im_reg thm_lane_equiv/w:gold.acc_new_re_reg thm_lane_equiv/w:gold.acc_new_im_reg thm_lane_equiv/w:gold.base_re_reg thm_lane_equiv/w:gold.base_im_reg thm_lane_equiv/w:gold.s5_r_re_reg thm_lane_equiv/w:gold.s5_r_im_reg thm_lane_equiv/w:gold.wh_res thm_lane_equiv/w:gold.wh_satf thm_lane_equiv/w:gold.wh_acc
expose thm_lane_equiv/w:gate.s1_wh_reg thm_lane_equiv/w:gate.s2_wh_reg thm_lane_equiv/w:gate.s3_wh_reg thm_lane_equiv/w:gate.wacc_re_reg thm_lane_equiv/w:gate.wacc_im_reg thm_lane_equiv/w:gate.acc_new_re_reg thm_lane_equiv/w:gate.acc_new_im_reg thm_lane_equiv/w:gate.base_re_reg thm_lane_equiv/w:gate.base_im_reg thm_lane_equiv/w:gate.s5_r_re_reg thm_lane_equiv/w:gate.s5_r_im_reg thm_lane_equiv/w:gate.wh_res thm_lane_equiv/w:gate.wh_satf thm_lane_equiv/w:gate.wh_acc
read_verilog -formal M39_miter.sv
prep -top thm_lane_miter
flatten
setundef -undriven -anyseq
opt_clean

[files]
thm_defs.vh gold/thm_defs.vh
gold_lane.v gold/thm_sub_lane.v
gold_cmac.v gold/thm_cmac.v
gate_lane.v gate/thm_sub_lane.v
M39_miter.sv
