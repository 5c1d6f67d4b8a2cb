# ============================================================================
# thm_pset.sby : parameter-set hand-off, bookkeeping model
# ============================================================================
[tasks]
sets3
sets4

[options]
mode prove

[engines]
abc pdr

[script]
sets3: read_slang --top thm_pset_fv -G SETS=3 thm_pset_fv.sv
sets4: read_slang --top thm_pset_fv -G SETS=4 thm_pset_fv.sv
prep -top thm_pset_fv

[files]
thm_pset_fv.sv
