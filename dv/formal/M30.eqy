# ============================================================================
# M30.eqy : substitution group taking the upper index on a tie
# ============================================================================

[gold]
read_verilog -Igold gold/thm_cmac.v gold/thm_sub_lane.v gold/thm_sub_group.v
prep -top thm_sub_group
memory_map

[gate]
read_verilog -Igate gate/thm_cmac.v gate/thm_sub_lane.v gate/thm_sub_group.v
prep -top thm_sub_group
memory_map

[strategy sat]
use sat
depth 4
