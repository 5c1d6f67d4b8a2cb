# ============================================================================
# M73.eqy : layer exponent outputs with a ninth entry
# ============================================================================

[gold]
read_verilog -Igold gold/thm_ldl_layer_exp.v
prep -top thm_ldl_layer_exp
memory_map

[gate]
read_verilog -Igate gate/thm_ldl_layer_exp.v
prep -top thm_ldl_layer_exp
memory_map

# The ninth entry assigns bits past the end of m_u, which are dropped.
[strategy sat]
use sat
depth 2
