# ============================================================================
# M41.sby : Whiten operand loop over a ninth group, product against M41
# ============================================================================

# The row changes one combinational block, the operand loop of cycle 0, so
# both sides are cut at every register and compared as logic. Every register
# output becomes an input that the two sides share, and every register input
# becomes an output. Of the outputs only those the loop drives are kept: the
# operand buses, which also feed the X store's writes, and the next value of
# the row saturation count. The rest of the module is the same text on both
# sides and is removed. Equal block outputs from equal registers give equal
# next registers, so the two modules agree in every cycle from any common
# start.
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_verilog -Igate gate_store.v
rename thm_sub_whiten_store thm_sub_whiten_store_gate
read_verilog -Igold gold_store.v
proc
opt_clean -purge
expose -dff -evert-dff -sep _ thm_sub_whiten_store thm_sub_whiten_store_gate
delete -port thm_sub_whiten_store/o:* thm_sub_whiten_store/o:op_* %d thm_sub_whiten_store/o:row_sat_reg_d %d
delete -port thm_sub_whiten_store_gate/o:* thm_sub_whiten_store_gate/o:op_* %d thm_sub_whiten_store_gate/o:row_sat_reg_d %d
opt_clean -purge
miter -equiv -flatten -make_assert thm_sub_whiten_store thm_sub_whiten_store_gate thm_store_equiv
read_verilog -formal M41_miter.sv
prep -top thm_store_miter
flatten
setundef -undriven -anyseq
opt_merge
opt_clean

[files]
thm_defs.vh gold/thm_defs.vh
gold_store.v gold/thm_sub_whiten_store.v
gate_store.v gate/thm_sub_whiten_store.v
M41_miter.sv
