# ============================================================================
# thm_cov_issue.sby : progress of the covariance issue
# ============================================================================
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -I. --top thm_cov_issue_fv thm_ldl_cov_issue.v thm_cov_issue_fv.sv
prep -top thm_cov_issue_fv

[files]
../../rtl/thm_defs.vh
../../rtl/thm_ldl_ops.vh
../../rtl/thm_ldl_cov_issue.v
thm_cov_issue_fv.sv
