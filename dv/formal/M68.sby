# ============================================================================
# M68.sby : tail dm formed for layer NL as well, product against M68
# ============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# Both copies define thm_ldl_tail_store, so the miter's configuration
# takes the second instance from the gate library.
read_slang -Igold --libmap M68.map --top thm_ldl_tail_store_cfg
prep -top thm_ldl_tail_store_miter

[files]
M68.map
M68_miter.sv
gold/thm_defs.vh gold/thm_defs.vh
gold/thm_ldl_ops.vh gold/thm_ldl_ops.vh
gold/thm_ldl_tail_store.v gold/thm_ldl_tail_store.v
gate/thm_ldl_tail_store.v gate/thm_ldl_tail_store.v
