# ============================================================================
# M05.sby : task generator balance change, product against M05
# ============================================================================

[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_verilog -Igate gate_seq_gen.v
rename thm_seq_gen thm_seq_gen_gate
read_verilog gold_seq_gen.v
proc
expose thm_seq_gen/state_reg thm_seq_gen/step_reg thm_seq_gen/occ_reg thm_seq_gen/rng_reg thm_seq_gen/prb_reg
expose thm_seq_gen_gate/state_reg thm_seq_gen_gate/step_reg thm_seq_gen_gate/occ_reg thm_seq_gen_gate/rng_reg thm_seq_gen_gate/prb_reg
read_verilog -formal M05_miter.sv
prep -top thm_seq_gen_miter

[files]
thm_defs.vh gold/thm_defs.vh
gold_seq_gen.v gold/thm_seq_gen.v
gate_seq_gen.v gate/thm_seq_gen.v
M05_miter.sv
