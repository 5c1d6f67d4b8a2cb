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

The glue logic of ``thm_top`` (the performance sums and their registers)
and the wires between units are not laid out, and the assembled units are
not timed together. The paths between units are therefore not signed off.
Section 2.1 gives what the port budgets of each unit cover.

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
   Input delay, max and min      40% and 2% of clock  one fixed share at every input
   Output delay, max and min     40% and 2% of clock  one fixed share at every output
   Reset ``rst_n``               untimed, then as an  unbuffered until placement builds its
                                 input                fan-out, timed from the clock tree on
   ============================  ===================  ==========================================

Before the clock tree is built, the port delays refer to the ideal clock
edge. From the clock tree on, they refer to the clock pin of one flip-flop
of the unit, as if the registers of the neighbouring units had the same
clock latency. Against the ideal edge, every input would need the whole
tree latency as hold padding, and every output would lose it from setup.

There are no false paths or multicycle paths.

2.1 Port budgets
----------------

All ports of all units take the same share of the cycle, whatever drives
or receives them. The budgets bound each unit's paths to and from its
ports, but a unit that passes with them does not make a path between units
pass, for the following reasons:

- The two halves of a path between units are not made to sum to one cycle.
  An output with 40% of the cycle as its delay lets the driving unit take
  up to 60% of it, less the setup uncertainty, from its register to the
  port. The receiving unit assumes that the same signal arrives at 40%, so
  the two halves together can be 459 ps (20% of the cycle less 50 ps) longer
  than the joined path allows, before any wire between the units.
- The minimum output delay of +2% of the cycle sets no hold requirement at
  the output, because an external hold time would be written as a negative
  minimum. The receiving unit assumes that its inputs change no earlier
  than 51 ps after its reference clock pin. A registered output can change
  earlier, because a DFFHQNx1 of the fast RVT library switches 32 to 43 ps
  after its clock at loads of 0.72 to 2.88 fF. The hold slack of a unit at
  its inputs is therefore no proof of hold between units.
- The clock tree of each unit is built with its layout, and the equal
  latency that the reference pin assumes for the neighbours is not
  checked. The skew between two units' trees adds to both of the gaps
  above.
- No load is set on the outputs and no driving cell on the inputs. Neither
  the wires between units nor the neighbour's drive is modelled.
- A path that passes through a unit without a register is timed only as
  its parts, each against the budgets at its ports (section 2.2).

The synthesis of the whole design (``make synth-top``) times the flat
netlist against the clock, the paths between units among them, by ideal
wires and by its estimate of the layout. Its worst slack is positive both
ways, so every path between units meets the clock by that estimate. The
estimate has no routed wire between units and no hold check, so it does not
sign these paths off.

2.2 Paths through a unit without a register
-------------------------------------------

The table below lists all combinational paths from an input to an output
of a unit, found on the synthesized units (``make synth-unit-UNIT``), with
the units that each one joins. Such a path runs from a register of one unit
through the listed unit to a register of another, or of the same, in one
cycle. It is timed only as its parts, and a part that passes through a unit
takes the budgets of 40% at both of its ports.

.. table:: Paths through a unit without a register

   ================  ==========================  ==========================  ==============================================
   Unit              Inputs                      Outputs                     Path in the assembled design
   ================  ==========================  ==========================  ==============================================
   ``thm_mfg``       ``s_ch_data``,              ``m_wh_data``,              H from reader 1 of ``thm_dma`` to the column
                     ``s_ch_valid``              ``m_wh_valid``              registers of Whiten in ``thm_sub``. Each bit
                                                                             of H loads array A and array B at once.
   ``thm_mfg``       ``m_wh_ready``              ``s_ch_ready``              the ready of Whiten in ``thm_sub``, through
                                                                             the loader, into the reader 1 buffer of
                                                                             ``thm_dma``
   ``thm_dma``       ``s_wr_addr``,              ``s_wr_ready``              from a register of each write source
                     ``s_wr_ctx``                                            (``thm_mfg``, ``thm_pack``, ``thm_seq``)
                                                                             through the check of the open burst back to
                                                                             the same source
   ``thm_pack``      ``m_wl_ready``              ``s_llr_ready``             ``s_wr_ready`` of write source 1 on to
                                                                             ``thm_dmp``. With the row above, a path from
                                                                             a register of ``thm_pack`` through
                                                                             ``thm_dma`` and ``thm_pack`` into
                                                                             ``thm_dmp`` crosses three boundaries.
   ``thm_dmp``       ``s_x_valid``               ``s_x_ready``               from a register of ``thm_sub`` through the
                                                                             demapper back to ``thm_sub``
   ``thm_seq``       ``cfg_rtail``               ``st_ring_active``          from ``thm_regs`` through the sequencer back
                                                                             to ``thm_regs``
   ``thm_seq``       ``s_cpl_done``,             ``ev_cpl_ok``,              from ``thm_dma`` through the sequencer to the
                     ``s_cpl_fail``              ``ev_cpl_fail``             interrupt and error registers of ``thm_regs``
   ``thm_seq``       ``s_ret_valid``             ``ev_task``                 from ``thm_pack`` through the sequencer to the
                                                                             performance counters of ``thm_regs``
   ``thm_dma``       ``rst_n``                   every valid and ready       the release of reset, through the gates of the
                                                 output, and the             unit, into the registers of its neighbours
                                                 completion pulses
   ``thm_regs``      ``rst_n``                   every valid and ready       the release of reset onto the block's register
                                                 output                      port
   ================  ==========================  ==========================  ==============================================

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
   Register port of ``thm_regs``       no input but ``rst_n`` in the fan-in of an
                                       output of the register port or of ``irq``
   ==================================  ==============================================

The last two checks read the routed netlist with the fan-in queries of
synthesis, which know each cell from the PDK's Liberty files of the slow
corner. The same checks run on the synthesized netlist of ``thm_regs`` in
``make irq-flop``, and ``make port-paths`` finds no input but ``rst_n`` in
the fan-in of any output of the whole block, on its RTL, and ``rst_n`` only
in that of the readys and valids that the interface chapter, section 3,
gates with it. Both are part of ``make ci``.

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
