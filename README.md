# Thyme-MMSE

Thyme-MMSE is a soft-input soft-output MMSE MIMO detector for a 5G NR
base-station uplink. It takes 16 receive streams and up to 8 layers of QPSK
to 256-QAM over 273 resource blocks, builds one LDL-factored filter per
segment (one PRB over the symbols of one DMRS occasion), and writes
extrinsic LLRs. A first pass runs without priors. A feedback pass refines
the same slot with the decoder's prior LLRs. The RTL is Verilog-2005 for
one 393.216 MHz clock on ASAP7.

```
             AXI4-Lite                                       irq
                 |                                            ^
           +-----v------+   ring pointers   +------------+    |
           |  thm_regs  |<----------------->|  thm_seq   |----+
           +------------+                   +--+------^--+
                                       tokens  |      | retire
     +-----------------------------------------v--+   |
     | thm_map -> thm_mfg -> thm_ldl -> thm_sub ->|   |
     | (prescan)  (array A)  (LDL)    (array B)   |   |
     |               |  H^H y    ^ parameter sets |   |
     |               +-> thm_segbuf -+            |   |
     |                       thm_dmp -> thm_pack -+---+
     +-------------------^----------------+-------+
                         | read streams   | write sources
                   +-----+----------------v-----+
                   |          thm_dma           |
                   +-------------+--------------+
                                 | AXI4, 512 bits
```

## Features

- Two job rings, one completion ring, interrupt coalescing by count and
  timer, performance counters (doc/interface.rst).
- Per-segment T = H^H H, block exponent from the larger of N0 and the
  largest diagonal entry of T, LDL factorization (Algorithm 1 of "Efficient
  VLSI Architectures for Matrix Inversion in Soft-Input Soft-Output MMSE
  MIMO Detectors", section III), diagonal of A^-1, bias correction,
  post-equalization SINR and a pivot-threshold flag.
- Two arrays of 32 complex MAC lanes of three multipliers each: array A
  for the Gram matrix and the matched filter, array B for the
  substitutions and the cancellation of the mean.
- Max-log demapping per layer for QPSK to 256-QAM with extrinsic
  subtraction and 8-bit saturation.
- AXI4 manager with 32 outstanding reads, ID reordering, 4 KB-safe bursts,
  write gathering and error capture into job status.

The specification is in `doc/`: `interface.rst` (ports, registers, memory
formats), `microarchitecture.rst`, `arithmetic.rst`, one chapter per unit,
`verification.rst` (test plan) and `design_review.rst`. Software sees the
block through `include/thm_regs.h`. The tools of the flow and the steps
they run are listed in `tools/README.rst`.

## Build and test

The test command is `make ci`, which runs `lint`, `elab`, `test` and
`mutants`. It needs Verilator, slang, Python 3 with NumPy, SciPy and
py3gpp, and the tools of `tools/README.rst`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang over the whole design |
| `make elab` | elaboration with no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests under the simulator and Verilator |
| `make mutants` | the planted faults of the joined units against their tests |
| `make accuracy` | the bit-accurate model against the double-precision model |
| `make synth` | synthesis of the arithmetic units at the ASAP7 slow corner |

## Measured results

Results are filled in from the runs named beside them.

## Known issues

The list is kept below.
