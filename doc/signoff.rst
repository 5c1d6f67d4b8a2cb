.. ===========================================================================
.. signoff.rst : layout, equivalence and netlist runs of Thyme-MMSE
.. ===========================================================================

========================
Thyme-MMSE sign-off
========================

1 Layout
========

Each unit is synthesized on its own at the slow corner and then placed and
routed on ASAP7 by the stock OpenROAD flow scripts, from one configuration
(``syn/config.mk``) and one set of constraints (``syn/thm.sdc``). The RAM
wrappers are mapped to the PDK's macros of ``syn/macros.txt``. The layout is
timed at two corners, WC (slow) and BC (fast). The macros have one timing
corner, so both corners read the same macro models.

The macro placer places the RAM macros of every unit except two. The
register-file banks of the LDL unit and of array B carry their pins on one
edge, a few nanometres from the banks' own power straps on the same layer,
and where the placer put some of them the router could not reach those pins
without spacing faults. Their banks are therefore placed by hand in columns
whose pin edges face a free channel (``syn/thm_ldl_macros.tcl``,
``syn/thm_sub_macros.tcl``), at places where no fault was seen, and array B
keeps a halo of 6 um around them.

The whole design has about 1.30 million cells (``make synth-top``), which
needs more memory and time than one run on a machine of 24 GB can take. The
units are therefore laid out one by one. The largest of them, array B,
peaked at 9.3 GB (``make pnr-thm_sub``). The units are listed in the table
below with the parameters that ``thm_top`` gives them.

.. table:: Units laid out

   ==============  ==================  =============================================
   Unit            Parameters          Contents
   ==============  ==================  =============================================
   ``thm_map``                         soft-symbol mapper
   ``thm_mfg``                         array A, Gram matrix and matched filter
   ``thm_ldl``     ``SETS = 4``        LDL unit
   ``thm_sub``     ``SETS = 4``        array B, substitutions and bias correction
   ``thm_dmp``                         max-log demapper
   ``thm_regs``    ``MULTS = 236``     registers and rings
   ``thm_seq``                         task sequencer
   ``thm_segbuf``                      segment buffer
   ``thm_pack``                        statistics and output packer
   ``thm_dma``                         AXI4 manager
   ==============  ==================  =============================================

The glue logic of ``thm_top`` (the performance sums) and the wires between
units are not laid out. Each unit's ports take the budgets of section 2 in
place of its neighbours.

2 Constraints
=============

The constraints below hold for every unit and for synthesis.

.. table:: Timing constraints

   ============================  ===================  ==========================================
   Item                          Value                Reason
   ============================  ===================  ==========================================
   Clock ``clk``                 2,543 ps             393.216 MHz
   Setup uncertainty             50 ps                jitter and tree variation
   Hold uncertainty              20 ps                same edge, so no cycle jitter
   Input delay, max and min      40% and 2% of clock  budget of the driving unit
   Output delay, max and min     40% and 2% of clock  budget of the receiving unit
   Reset ``rst_n``               untimed, then as an  unbuffered until placement builds its
                                 input                fan-out, timed from the clock tree on
   ============================  ===================  ==========================================

Before the clock tree is built, the port delays refer to the ideal clock
edge. From the clock tree on, they refer to the clock pin of one flip-flop
of the unit, because the registers of the neighbouring units share the
latency of the tree. Against the ideal edge, every input would need the
whole tree latency as hold padding, and every output would lose it from
setup.

There are no false paths or multicycle paths.

3 Pass criteria
===============

A unit passes sign-off when every check of the table below holds on its
routed layout.

.. table:: Pass criteria

   ==================================  ==============================================
   Check                               Passes when
   ==================================  ==============================================
   Routing                             every signal net with two or more pins is routed
   Design rules                        no violation after routing and none after fill
   Setup, WC and BC                    worst slack at least 0
   Hold, WC and BC                     worst slack at least 0
   Equivalence with the RTL            proved equal, the macros compared at their pins
   Interrupt output of ``thm_regs``    ``irq`` driven by a flip-flop output through
                                       buffers or inverters alone
   ==================================  ==============================================

The interrupt output is traced in the routed netlist, its cells classified
by the PDK's Liberty files of the slow corner. The same check runs on the
synthesized netlist of ``thm_regs`` in ``make irq-flop``, which is part of
``make ci``.

A missing report, a missing section or a line that the check cannot parse
fails the unit. An equivalence run that ends without an answer fails too.
Equivalence is proved from a reset held for two cycles, because the
datapath registers are not reset.

4 Netlist runs
==============

The synthesized netlist of ``thm_top`` runs on the PDK's cell models without
delays, starting from unknown values, on three top-level cases: one without
IRC (``single_qpsk``), one with it (``irc_interferer``) and one precoder
job (``prec_zero_column``). The bound
checkers and the five counter checks refer to RTL names, so the define
``THM_GATES`` of the netlist file list (``dv/tb_top/gates.f``) leaves them
out. The top-level test then relies on its own comparison of the written
LLRs and completions.

The reset test (``dv/tb_reset``) holds reset for 16 cycles with idle inputs
and checks that ``irq`` and every valid and ready output of both AXI ports
are known in the last reset cycle and in the 64 cycles after it. It also
requires the valid outputs to be low in the last reset cycle, and fails if
no control output starts unknown.

5 Make targets
==============

The targets below run outside ``make ci``.

.. table:: Sign-off targets

   ===============================  =====================================================
   Target                           Runs
   ===============================  =====================================================
   ``make pnr``                     synthesis, layout, report check and equivalence of
                                    every unit, then the sign-off table
   ``make pnr-UNIT``                synthesis, layout and report check of one unit
   ``make eq-UNIT``                 equivalence of one routed unit with its RTL
   ``make gates-single_qpsk``       top-level test ``single_qpsk`` on the netlist
   ``make gates-irc_interferer``    top-level IRC test ``irc_interferer`` on the
                                    netlist
   ``make gates-prec_zero_column``  top-level precoder test ``prec_zero_column`` on the
                                    netlist
   ``make gates-reset``             reset test on the netlist
   ``make synth-release-UNIT``      synthesis of a unit of release 1.0 at the top's
                                    parameters, for the figures before a change
   ===============================  =====================================================

Each layout and each equivalence run uses ``NUM_CORES`` threads, 4 unless
the environment sets it.
