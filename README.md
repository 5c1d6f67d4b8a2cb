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

The test command is `make ci`, which runs `lint`, `elab`, `mutants`,
`coverage`, `formal` and `test`. It needs Verilator, slang, SymbiYosys,
Python 3 with NumPy, SciPy and py3gpp, and the tools of `tools/README.rst`.
`.ci/run` installs the Python packages and calls it.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang over the whole design |
| `make elab` | elaboration with no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests under the simulator and Verilator, and the reference slot against its targets |
| `make mutants` | the planted faults of the joined units against their tests |
| `make coverage` | line and branch coverage of the RTL, at least 90% each |
| `make formal` | SymbiYosys proofs at small sizes |
| `make accuracy` | the bit-accurate model against the double-precision model |
| `make synth`, `make synth-top` | synthesis of the arithmetic units and of the whole design at the ASAP7 slow corner |

## Measured results

Every figure below was measured by the make target beside it. Figures of
the reference slot come from the simulator at 600 cycles of memory latency
with 5% random stalls on every channel.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Reference slot, last completion | 196,608 cycles | 188,073 cycles | `make run-slot` |
| Combined multiplier utilization over the slot | 75% | 85.1% of 226 multipliers | `make run-slot` |
| Lane utilization of arrays A and B (counters) | | 91.1% and 91.2% | `make run-slot` |
| Read IDs in use over the slot | 32 | 28.7 on average | `make run-slot` |
| First-pass job alone, 273 PRBs, 8 layers of 256-QAM | | 182,364 cycles | `make run-sim-top-full_256qam` |
| SINR of x against double precision, first pass | 0.1 dB | 0.0050 dB (worst layer) | `make accuracy` |
| SINR of x against double precision, feedback pass | 0.1 dB | 0.0031 dB | `make accuracy` |
| Reported SINR against double precision | 0.1 dB | below 0.0001 dB | `make accuracy` |
| LLR sign changes where the float LLR exceeds 2 | 0.1% | 0 of 46 million, both passes | `make accuracy` |
| Array A, 72-RE first-pass task at 8 layers | 306 cycles | 306 cycles | `make run-sim-mfg` |
| Array B per RE at 8 layers, first pass and feedback | 2.25 and 4.25 cycles | 2.250 and 4.250 cycles | `make run-sim-sub` |
| LDL initiation interval at 8 layers | 160 cycles | mean 154, largest 188 | `make run-interval-ldl` |
| Read IDs in use, DMA stream mix | 32 | 23.7 on average | `make run-sim-dma` |

The accuracy run covers 10,000 Rayleigh channels of 16 streams by 8 layers
of 256-QAM at 25 dB SNR, 72 REs each, with Gaussian priors of sigma 2 on
the feedback pass.

Synthesis at the ASAP7 slow corner (RVT, 2,543 ps) is run by `make synth`
for the arithmetic units and `make synth-top` for the whole design, with
the RAMs mapped to the PDK's macros. The tool reports two slacks: one by
ideal wires before any repair, and one by its estimate of the layout with
buffering. Both are listed below.

| Module | Cells | Registers | Area (um^2) | Slack, ideal wires | Slack, layout estimate |
|---|---|---|---|---|---|
| `thm_mfg` | 159,618 | 31,590 | 23,456 | +10 ps | +25 ps |
| `thm_ldl` | 110,597 | 16,450 | 15,504 | +632 ps | +892 ps |
| `thm_sub` | 431,844 | 90,290 | 63,624 | -199 ps | +11 ps |
| `thm_dmp` | 109,299 | 25,116 | 16,121 | +93 ps | +77 ps |
| `thm_map` | 48,302 | 8,695 | 6,787 | +648 ps | +1,302 ps |
| `thm_top` | 992,823 | 214,347 | 210,470 | -200 ps | +20 ps |

The negative figures by ideal wires are on multiplier operand registers
that lock-step lanes share (array B) and on a partial-product stage of the
LDL unit in the whole design. Both meet the clock once the layout buffers
their fan-out, by the estimate.

Line and branch coverage of the RTL over the unit and top-level tests is
measured by `make coverage`, which fails below 90%: 98.0% of 1,378 line
points and 97.6% of 1,448 branch points, counted once per source location
(the sequencer is lowest, at 92.3% and 91.5%).
The formal proofs of `make formal` (FIFO, register slice, segment buffer
order, completion writer, read-ID allocation, parameter-set hand-off) all
pass. The mutant table `dv/mutants.tsv` holds 30 deliberate test bugs,
each applied to a copy of the RTL by `make mutants`: 24 are killed by their
tests, 5 are proved equivalent and 1 is waived with its reason.

## Known issues

The list below holds every missed target, failing check and feature not
yet built, one line each with its reason.

- Synthesis before layout: the slack by ideal wires is negative in array B
  (-199 ps) and in the whole design (-200 ps), on paths with a large
  fan-out. The layout estimate meets the clock by 11 and 20 ps, a thin
  margin. Layout (`make pnr`) is not built yet, so the routed slack at the
  slow and fast corners is not known.
- The LDL unit has 10 multipliers, 4.7 of them busy on average at 8 layers,
  which lowers combined utilization (`make run-interval-ldl`).
- A feedback-only job runs at about 8 cycles per RE, the rate of the shared
  mapper, as the architecture states.
- Array B reaches 95.9% of its lane bound, not 100%, when 36-RE tasks follow
  feedback tasks (`make run-sim-sub`, measured with three parameter sets).
- The packer forms the job's mean SINR by a sequential restoring division,
  where the architecture asks for no divider.
- The LDL chapter documents SINR errors of up to 3 dB for a layer whose beta
  is near 0.002 at the prior-term limit. The accuracy targets are met.
- Elaboration warns (SV-276) about reads that could pass the end of arrays
  whose depth is not a power of two (sequencer decoder, array A banks, LDL
  storage, array B sets, RAM wrappers). The indices never get there.
- Some inline lint waivers in the demapper and mapper carry no written
  reason beside them.
- The RAM wrappers hold the last word read in flops for macro-backed arrays
  (about 7,800 flops in all), because the macro models do not hold read data.
- The sequencer and the register file have no testbench of their own. They
  are tested through the top-level testbench only.
- The test plan's cover points are not collected. Line and branch coverage
  counts a point once per source location.
- The LDL threshold-edge cases (a pivot of exactly 2047 and 2048 LSB) are not
  among the model's vector sets.
- Five mutant rows are proved equivalent by proofs that run outside CI
  (`dv/mutants_proved.txt`), and one row is waived with its reason
  (`dv/mutants_waived.txt`).
- The DMA read-ID proof is bounded to 16 cycles, and the parameter-set
  proof runs on a model of the two units' bookkeeping (`make formal`).
- Not built yet: the layout flow (`make pnr`), equivalence of the routed
  netlist with the RTL, a gate-level test and the start from unknown state
  of the netlist. The reference slot was measured with one seed.
