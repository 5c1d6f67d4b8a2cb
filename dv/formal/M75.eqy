# ============================================================================
# M75.eqy : whitening-set register of the covariance program reset to one
# ============================================================================

# The contexts and the issue stage are the same files on both sides and are
# kept as boxes, so their outputs are shared between the two copies. The
# set register must drive nothing in the module but the port.
[gold]
read_verilog -Igold gold/thm_ldl_cov.v
read_verilog -Igold M75_wrap.v
read_verilog -lib -Igold gold/thm_ldl_cov_ctx.v gold/thm_ldl_cov_issue.v
prep -top thm_ldl_cov_seen
flatten
opt_clean
select -assert-count 1 w:u_cov.m_wset_set %ci1 t:$dff %i
select -assert-none w:u_cov.m_wset_set %co1 t:* %i w:m_wset_set_seen %ci1 t:* %i %d

[gate]
read_verilog -Igate gate/thm_ldl_cov.v
read_verilog -Igate M75_wrap.v
read_verilog -lib -Igate gate/thm_ldl_cov_ctx.v gate/thm_ldl_cov_issue.v
prep -top thm_ldl_cov_seen
flatten
opt_clean
select -assert-count 1 w:u_cov.m_wset_set %ci1 t:$dff %i
select -assert-none w:u_cov.m_wset_set %co1 t:* %i w:m_wset_set_seen %ci1 t:* %i %d

[match thm_ldl_cov_seen]
gold-nomatch u_cov.m_wset_set
gate-nomatch u_cov.m_wset_set
gold-nomatch wset_set
gate-nomatch wset_set

# The shown set needs the enable's own register in its partition, because
# only that register ties a high enable to a cycle out of reset.
[partition thm_ldl_cov_seen]
amend m_wset_we m_wset_set_seen
amend u_cov.m_wset_we m_wset_set_seen

[strategy sat]
use sat
depth 2
