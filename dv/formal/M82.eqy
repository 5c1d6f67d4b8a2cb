# ============================================================================
# M82.eqy : normalization landing loop with a ninth pass
# ============================================================================

# The buffer and its readout are the same on both sides and are boxed
[gold]
read_verilog -Igold gold/thm_dmp_rsqrt_table.v gold/thm_dmp_root_table.v gold/thm_ldl_db_table.v
read_verilog -lib -Igold gold/thm_dmp_rows.v
read_verilog -Igold gold/thm_dmp_norm.v
prep -top thm_dmp_norm
memory_map

[gate]
read_verilog -Igate gate/thm_dmp_rsqrt_table.v gate/thm_dmp_root_table.v gate/thm_ldl_db_table.v
read_verilog -lib -Igate gate/thm_dmp_rows.v
read_verilog -Igate gate/thm_dmp_norm.v
prep -top thm_dmp_norm
memory_map

# The ninth pass writes only past the end of the per-layer arrays, which
# drops the write, so no register changes.
[strategy sat]
use sat
depth 2
