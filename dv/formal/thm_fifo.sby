# ============================================================================
# thm_fifo.sby : flop FIFO at depths 2, 3 and 4
# ============================================================================
[tasks]
depth2
depth3
depth4

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
depth2: read_slang -Irtl --top thm_fifo_fv -G DEPTH=2 -G PTRW=1 -G CNTW=2 thm_fifo.v thm_fifo_probe.sv thm_fifo_fv.sv
depth3: read_slang -Irtl --top thm_fifo_fv -G DEPTH=3 -G PTRW=2 -G CNTW=2 thm_fifo.v thm_fifo_probe.sv thm_fifo_fv.sv
depth4: read_slang -Irtl --top thm_fifo_fv -G DEPTH=4 -G PTRW=2 -G CNTW=3 thm_fifo.v thm_fifo_probe.sv thm_fifo_fv.sv
prep -top thm_fifo_fv

[files]
../../rtl/thm_fifo.v
thm_fifo_probe.sv
thm_fifo_fv.sv
