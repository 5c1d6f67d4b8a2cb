# ============================================================================
# M71.eqy : layer exponent limit taken at six as well as above
# ============================================================================

[gold]
read_verilog -Igold gold/thm_ldl_layer_exp.v
prep -top thm_ldl_layer_exp
memory_map

[gate]
read_verilog -Igate gate/thm_ldl_layer_exp.v
prep -top thm_ldl_layer_exp
memory_map

# At a half excess of exactly six both branches give u_k = 6.
[strategy sat]
use sat
depth 2
