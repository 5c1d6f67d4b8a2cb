# ============================================================================
# M53.sby : register file count test set by reset, product against M53
# ============================================================================

# The count test flag of the copy is set in the first cycle after reset,
# where the completion tail and head are zero, so no interrupt can follow.
# Every other register of the two sides is an output of the miter, so the
# induction assumes them equal. Both sides start from the same state, all
# zero, and reset in the first cycle.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_verilog -Igate gate_regs.v
rename thm_regs thm_regs_gate
read_verilog gold_regs.v
proc
memory_map
opt_clean
expose -dff thm_regs/w:* thm_regs/w:count_test_reg %d thm_regs_gate/w:* thm_regs_gate/w:count_test_reg %d
miter -equiv -flatten -make_assert thm_regs thm_regs_gate thm_regs_equiv
read_verilog -formal M53_miter.sv
prep -top thm_regs_miter
setundef -zero -init

[files]
thm_defs.vh gold/thm_defs.vh
gold_regs.v gold/thm_regs.v
gate_regs.v gate/thm_regs.v
M53_miter.sv
