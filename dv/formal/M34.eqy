# ============================================================================
# M34.eqy : LDL factor writer with a word by default
# ============================================================================

[gold]
read_verilog -Igold gold/thm_ldl_writer.v
prep -top thm_ldl_writer
memory_map

[gate]
read_verilog -Igate gate/thm_ldl_writer.v
prep -top thm_ldl_writer
memory_map

# Every state of the factor writer sets fw_word again, so its default is
# never seen.
[strategy sat]
use sat
depth 4
