# ============================================================================
# thm_dmp_rows.sby : precoder row readout on a one-word abstract RAM
# ============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -I. --top thm_dmp_rows_fv thm_dmp_rows.v thm_dmp_ram_fv.sv thm_dmp_rows_fv.sv
setundef -undriven -anyconst a:anyconst
setundef -undriven -anyseq a:anyseq
prep -top thm_dmp_rows_fv

[files]
../../rtl/thm_defs.vh
../../rtl/thm_dmp_rows.v
thm_dmp_ram_fv.sv
thm_dmp_rows_fv.sv
