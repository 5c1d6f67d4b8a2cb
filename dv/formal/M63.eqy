# ============================================================================
# M63.eqy : covariance load with the one-word test of a beat changed
# ============================================================================

[gold]
read_verilog -Igold gold/thm_ldl_cov_load.v
prep -top thm_ldl_cov_load
memory_map

[gate]
read_verilog -Igate gate/thm_ldl_cov_load.v
prep -top thm_ldl_cov_load
memory_map

# The bank masks of a beat are constants. In the first cycle of every beat
# at least one bank takes two or more words that do not run up from word 0,
# and for such a mask both tests hold, so m_last is low either way. The
# masks are not matched, so that the partition of m_last holds the table
# and not a free mask.
[match thm_ldl_cov_load]
gold-nomatch beat_mask*
gate-nomatch beat_mask*
gold-nomatch first_more*
gate-nomatch first_more*
[strategy sat]
use sat
depth 2
