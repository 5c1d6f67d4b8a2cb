# ============================================================================
# M14.eqy : matched-filter schedule with a ninth group pass
# ============================================================================

[gold]
read_verilog -Igold gold/thm_mfg_sched.v
prep -top thm_mfg_sched

[gate]
read_verilog -Igate gate/thm_mfg_sched.v
prep -top thm_mfg_sched

# The loop index and the loop's scratch registers keep the values of the
# last pass, which the extra pass changes. None of them leaves the module,
# so they are not matched.
[match thm_mfg_sched]
gold-nomatch g
gate-nomatch g
gold-nomatch pair
gate-nomatch pair
gold-nomatch row
gate-nomatch row
gold-nomatch col
gate-nomatch col

[strategy sat]
use sat
depth 2
