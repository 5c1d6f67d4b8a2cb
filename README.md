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

Every figure below was measured by the make target beside it. Figures of
the reference slot come from the simulator at 600 cycles of memory latency
with 5% random stalls on every channel.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Reference slot, last completion | 196,608 cycles | 226,009 cycles (missed) | `make run-slot` |
| Combined multiplier utilization over the slot | 75% | 70.9% of 226 multipliers (missed) | `make run-slot` |
| Lane utilization of arrays A and B over the slot | | 76.1% and 76.2% | `make run-slot` |
| First-pass job alone, 273 PRBs, 8 layers of 256-QAM | | 182,338 cycles | `make run-sim-top-full_256qam` |
| SINR of x against double precision, first pass | 0.1 dB | 0.0050 dB (worst layer) | `make accuracy` |
| SINR of x against double precision, feedback pass | 0.1 dB | 0.0031 dB | `make accuracy` |
| Reported SINR against double precision | 0.1 dB | below 0.0001 dB | `make accuracy` |
| LLR sign changes where the float LLR exceeds 2 | 0.1% | 0 of 46 million, both passes | `make accuracy` |
| Array A, 72-RE first-pass task at 8 layers | 306 cycles | 306 cycles | `make run-sim-mfg` |
| Array B per RE at 8 layers, first pass and feedback | 2.25 and 4.25 cycles | 2.250 and 4.250 cycles | `make run-sim-sub` |
| LDL initiation interval at 8 layers | 160 cycles | mean 154, largest 188 | `make run-interval-ldl` |
| Read IDs in use, DMA stream mix | 32 | 23.7 on average | `make run-sim-dma` |

SYNTH_RESULTS

## Known issues

KNOWN_ISSUES
