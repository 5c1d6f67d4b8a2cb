.. ===========================================================================
.. design_review.rst : review findings on the plan and their fixes
.. ===========================================================================

=====================
Thyme-MMSE review
=====================

1 Findings
==========

The plan was reviewed before design, with the requirements and the plan as
the only inputs. Each finding below names a failing case that was worked
through the plan, its severity and the fix.

.. table:: Review findings

   ======  ========  ==============================================  ==============================================
   Entry   Severity  Failing case                                    Fix
   ======  ========  ==============================================  ==============================================
   R-1     serious   Feedback pass, one layer, all priors            SINR_k = beta_k / (N0 (A^-1)_kk), with guards
                     saturated (sigma^2 at the floor 1/64). SINR =   on beta near 0 and on N0 (A^-1)_kk near 0
                     beta/(1 - beta) reports 1.56 where the true
                     SINR of x = mu + z/beta is 100, so LLRs and
                     reports are scaled down by sigma^2
   R-2     serious   Feedback job with 144-RE tasks: Fetch held the  Fetch queues each stream's commands and
                     token until every stream had space, and Fetch   passes the token on. Each stream has its own
                     and Prescan waited on each other                queue and never waits on another's space
   R-3     serious   A completion write answered SLVERR after its    Completion writes carry no job context. The
                     context was reused marked the next job, and     tail and the coalescing count move only on
                     software read a stale entry                     OKAY. A failure sets ERR.CPL_WRITE and holds
                                                                     completion writing
   R-4     serious   Reset of the block alone leaves owed W beats    Not adopted as proposed (a second reset).
                     and stale responses on the interconnect         ``rst_n`` is ARESETn of both AXI ports, so the
                                                                     memory side resets with the block
                                                                     (interface chapter, section 3)
   R-5     serious   Two identical columns at 40 dB: N0 below an     Flag when any d_j is below a positive
                     LSB of A, a rounding residue passed as a        threshold (LDL chapter, section 2.6).
                     pivot and gave saturated LLRs of random sign    Flagged segments write zero LLRs
   R-6     serious   Order first, feedback, feedback, first with     Three parameter sets (four after C-3). SINR
                     two parameter sets: array B idled about 40      and bias terms travel with the token
                     cycles at most task boundaries
   R-7     serious   One receive RAM for the R write and seven       A receive RAM per stream, each consumer with
                     readers needed 1.7 reads a cycle                its own read port
   R-8     serious   Reserving all of a task's streams at Fetch      Each stream leads its own consumer by the
                     needed about 33 KB of receive buffer            latency, buffers sized per stream
   R-9     serious   Short bursts held the 32 read IDs 88% of the    Matched-filter store holds each segment
                     slot and missed at 673 cycles of latency        contiguously and moves in 1 KB bursts
   R-10    serious   A mapper of one RE a cycle (64 multipliers,     Utilization counts every multiplier. The
                     18% busy) pulled utilization to 67%             mapper serves one RE every four cycles
   R-11    minor     Three users of the segment buffer banks in one  The ring carries first-pass H^H y only (R-13).
                     cycle and no rule                               Array A's write wins over array B's read, each
                                                                     side with a FIFO
   R-12    minor     Prescan and Solve asked for the mapper in the   Solve first, Prescan takes the rest
                     same cycles
   R-13    serious   Reference slot in the order F, F, B: a          Feedback tasks take H^H y from a receive
                     feedback task reserved ring entries at its      buffer of the DMA's own and Solve reads it
                     Filter, then waited 600 cycles for its read,    there. The ring carries first-pass tasks only
                     so the loop took 1,518 cycles per six tasks
                     and the slot about 207,000 cycles
   R-14    serious   F, F, B with Prescan two tasks ahead: Factor    Prescan runs at least six tasks ahead of
                     of the next feedback task could not start in    Solve, with queues for the waiting tokens and
                     time and array B idled 124 cycles per group     variances
   R-15    serious   A feedback job with a shorter window read the   The store places each RE by the rank of its
                     wrong REs from the matched-filter store, and    symbol among all non-DMRS symbols of the slot
                     two first-pass jobs overwrote each other        served by the occasion. Segment stride 4,992
                                                                     bytes (13 symbols)
   R-16    serious   A faded PRB with T = 2^8 and N0 = 2^14: the     The block exponent comes from the larger of N0
                     exponent from T alone saturated N0 and          and the largest diagonal entry of T
                     reported -3 dB for a -18 dB layer
   ======  ========  ==============================================  ==============================================

2 Changes after design
======================

The changes below were made after design and were not part of a review of
the plan. C-1 to C-3 were found by measuring the reference slot on the RTL,
which missed its targets of 196,608 cycles and 75% multiplier utilization
before them. They are serious. C-4 departs from the plan,
which asked for no divider. It is minor, because the case it avoids is an
error in the rounding of a reported mean. C-5 to C-8 were found after
release 1.1, in the demapper's arithmetic, at the interrupt port, in the
constraints of the unit-by-unit sign-off and at the register port. The changes are listed with the
case that showed them.

.. table:: Changes after design

   ======  ========  ==============================================  ==============================================
   Entry   Severity  Failing case                                    Change
   ======  ========  ==============================================  ==============================================
   C-1     serious   Reference slot: a queue of 4 Y commands (one    The Y stream's command queue holds 12 commands,
                     per data symbol, 6 for a reference task)        two reference tasks
                     blocked the sequencer, so feedback priors were
                     read late and array A waited on the mapper 20%
                     of the slot
   C-2     serious   Array A frees a task entry only after the       The packer queues two counts and takes them
                     packer takes its saturation count, which it     as array A sends them
                     took at the end of the pipeline
   C-3     serious   Three parameter sets: a feedback task holds     Four parameter sets, and a two-entry token
                     its set 272 cycles after its last dispatch and  queue from array B to the demapper
                     the LDL unit 180 cycles before its token, so
                     array B idled behind two first-pass tasks
                     (review entry R-6 chose three)
   C-4     minor     The mean SINR of a job needs S / C per layer    A bit-serial restoring division, one quotient
                     with the rounding of the arithmetic chapter,    bit a cycle for all eight layers with a
                     which a table reciprocal would not give         17-bit subtractor each (packer chapter,
                     exactly                                         section 4.2), where the plan asked for no
                                                                     divider
   C-5     serious   One layer of 256-QAM at 42.1 dB (SINR 2^14):    The mantissa is limited with the exponent, so
                     the exponent was limited to 12 and the          the SINR used is min(SINR, 65,535 2^-3)
                     mantissa kept, so the SINR used was 2^12 and    (demapper chapter, section 3.2), in the RTL and
                     the LLRs were half those of a layer at 39.1 dB  the model
   C-6     serious   A completion sets IRQ_STATUS.CPL in the cycle   irq is driven by a flip-flop whose next value
                     in which a write clearing IRQ_ENABLE.CPL takes  is formed from the next status, enable and ERR
                     effect: the AND-OR of registers at the port     bits, and a check of the netlist requires a
                     can pulse, and the receiver's synchronizer can  flip-flop behind the port
                     take the glitch as an interrupt
   C-7     serious   A path of 1,400 ps from a register of one unit  None yet. The budgets are stated as one fixed
                     to its port and of 1,400 ps from the port of    share of the cycle at every port, and the
                     the next unit to a register each pass their     paths between units are listed as not signed
                     unit's sign-off, and the joined path misses     off (sign-off chapter, section 2)
                     the cycle by 307 ps, because the output and
                     input budgets of 40% sum to 80% of the cycle
   C-8     serious   With WVALID high and no response owed,          The readys leave registers that are set while
                     AWVALID rises after a clock edge and AWREADY    their channel is free, gated by rst_n alone.
                     and WREADY rise with it before the next edge,   AW and W are accepted apart and the write is
                     and ARREADY follows ARVALID alike: the readys   taken at the later handshake (interface
                     were gates of the port's valids, which the      chapter, section 4.1)
                     AXI clock rule forbids
   ======  ========  ==============================================  ==============================================

3 Review of later changes
=========================

Three later changes to the plan were reviewed in the same way, with the
requirements and the plan as the only inputs. They are the LDL unit on
three-multiply lanes with widths from the error budget (s9.19 words, eight
multipliers), RAM read data valid only in the cycle after the read, and
array B's operand registers kept per lane. The budget of the reference slot
was recomputed with the LDL unit's new multiplier count and still met the
slot target, at an estimated 82% utilization in 196,608 cycles. No
fault was found in the per-lane operand registers. The four changes of
section 2 were then reviewed in the same way. No fault was found in C-2 and
C-4, and the cases worked on C-4 (rounding of a negative mean, a count of
zero, the sum width of a job of 1,092 tasks) are answered by the packer
chapter, section 4.2. The findings are listed in the table below.

.. table:: Findings on the later changes

   ======  ========  ==============================================  ==============================================
   Entry   Severity  Failing case                                    Fix
   ======  ========  ==============================================  ==============================================
   L-1     serious   Two identical columns with N0 = 0 at NL = 2     A pivot below the threshold is raised to 256
                     give d_1 = -1 or 0. The LDL chapter formed a    before its reciprocal, in the model and the
                     reciprocal only for d_j > 0 and handed a task   RTL, so every shift stays in range. The RTL
                     off only once every pivot reciprocal was        had replaced such a pivot by 1 and did not
                     written, so as written the task never left.     hang, but the model followed another rule
                     A pivot of 1 to 7 gave shifts of -1
   L-2     minor     Identical columns at 40.004 dB with T~ near 2   The LDL chapter states that such a pair is
                     give d_1 = 273 by the reciprocal's error        always flagged from 40.5 dB, and that a pair
                     against an exact 210, so the pair is not        below it may pass as an ordinary segment
                     flagged, where the chapter claimed it was
   L-3     minor     The reciprocal's product C E appeared           The count was right: the reciprocal has two
                     uncounted among the LDL unit's multipliers      multipliers (M C and C E). The chapters now
                                                                     say so and the interface chapter gives MULTS
   L-4     minor     The DMA's W FIFO of two beats counts no         No change to the RTL, which already counts a
                     same-cycle pop as room, so a 16-beat burst      W beat that leaves in the same cycle as room,
                     takes 24 cycles and W peaks at 0.67 beats a     so a burst takes 16 cycles. The DMA chapter
                     cycle, against 0.40 to 0.46 needed              (sections 3.2 and 4.3) now states the rule of
                                                                     each FIFO
   L-5     minor     C-1 gave 12 Y commands per first-pass task,     The entry of C-1 is corrected. A copy of the
                     where a reference task has 6. A queue of 6      RTL with 24 Y commands gave 200,421 cycles at
                     would miss the slot by about 174 cycles of      a latency of 650 against 200,128 with 12, so
                     array A per group, and 12 leaves about 150      the 32 read IDs bind before the queue. The
                     cycles of read latency above 600 by the         slot meets its targets up to a mean latency
                     review's count                                  of 662 cycles
   L-6     minor     The LDL unit and array B default to three       The unit testbenches run both units at four
                     parameter sets where the top builds four, so    sets, the build that ships
                     their unit tests cover a build that does not
                     ship
   L-7     minor     The storage of the fourth parameter set is      The microarchitecture chapter lists where the
                     counted nowhere                                 sets are stored and their register count
   ======  ========  ==============================================  ==============================================

4 Review of interference rejection combining
============================================

The plan of interference rejection combining was reviewed before design by a
reviewer with only the requirements and the plan, looking for hangs, missed
budgets and wrong results. The plan was fixed as the table below shows, and
the specification follows the fixed plan.

.. table:: Findings on interference rejection combining

   ======  ========  ==============================================  ==============================================
   Entry   Severity  Failing case                                    Fix
   ======  ========  ==============================================  ==============================================
   IR-1    serious   IRC first pass of 72-RE tasks. With the steps   The covariance factor of task k + 1 ends
                     in the order covariance, Whiten, Gram, array    before Filter(k) starts, and array A's
                     B waited for H that only the Gram step          channel loader passes H(k + 1) to array B
                     delivers, so task 0 hung. Read with Gram(k),    during Filter(k). Array A holds two task
                     Filter(k), Gram(k + 1), H(k + 1) left array A   slots for X and T_w and writes T_w to the MF
                     only after Filter(k), and the task period       store when the task's Filter starts. Whiten
                     grew to about 386 cycles, 210,756 cycles a job  has priority on array B's lanes once its
                                                                     buffers are reserved
   IR-2    serious   A singular R (rank 4, N0 = 0) flagged in the    On a covariance flag Whiten emits X = 0 and
                     first pass left Whiten without a defined        T_w = 0 with a fixed exponent. The whitened
                     output, so Filter waited for X forever, or a    Gram record carries the flag, and the
                     saturated T_w and G y were stored and the       feedback task flags its segment with the same
                     feedback pass formed extrinsic LLRs from them   cause. A COV read error zeroes R, which flags
                     with no flag                                    the segment in the same way
   IR-3    serious   24 LDL multipliers, about 12% busy in a         The LDL unit is sized to its IRC load, about
                     non-IRC slot, used up much of the 75%           3,100 multiplies a task or 13 busy
                     utilization margin against the area goal        multipliers at an interval of 250 cycles,
                                                                     with at most 20 and fewer where the interval
                                                                     holds
   IR-4    minor     Fixed balance counts (288 and 244, 0 and 306    The sequencer derives both counts from NL and
                     cycles) were wrong for 144-RE and one-layer     the RE count
                     tasks
   IR-5    minor     The covariance factor takes one LDL interval    The interface chapter (section 5.2) states
                     per segment whatever NL or the RE count, so an  the limit of about 780 segments a slot
                     IRC first pass of four DMRS occasions (1,092
                     segments) cannot finish in a slot
   IR-6    minor     With Solve first on array B, Whiten could wait  Whiten keeps priority once started (IR-1)
                     behind a 306-cycle feedback Solve and idle
                     array A in mixed slots
   IR-7    minor     R's scale stood in two places, and beat 0 of    One exponent, in the covariance half of the
                     the channel record reaches array A, not the     record. N0 is ignored in IRC mode
                     covariance program
   IR-8    minor     The plan applies the whitening on array B,      Not adopted. The LDL unit factors R and forms
                     where the requirements place covariance         its reciprocals, and array B applies them with
                     whitening on the LDL unit, and it drops the     the substitutions it already has, because the
                     IRC reference slot as a target                  LDL unit would otherwise need about 40 more
                                                                     multipliers. The IRC reference slot needs 95%
                                                                     of both arrays over a slot, which only a
                                                                     larger array B could give, so it is measured
                                                                     and the largest feedback share that fits is
                                                                     stated
   IR-9    minor     The checks asked an IRC feedback job for a      An IRC feedback pass uses MF, PRIOR, LLR and
                     CHAN buffer, which it does not read             STAT (interface chapter, section 5.1)
   ======  ========  ==============================================  ==============================================

5 Review of release 1.0
=======================

Release 1.0 was read by reviewers who looked at its code and documents
against the requirements. Their findings and the fixes are listed in the
table below.

.. table:: Findings on release 1.0

   ======  ========  ==============================================  ==============================================
   Entry   Severity  Failing case                                    Fix
   ======  ========  ==============================================  ==============================================
   F-1     minor     The interface chapter left four outcomes open:  Each is defined in the interface chapter,
                     IRQ_COUNT or IRQ_TIMER written while counting,  sections 4.1, 4.5 and 4.7, and in the register
                     the delay from the timer's expiry to irq, the   header. A new threshold or timeout acts from
                     read of bits above a field, and PERF_CLEAR      the cycle after its write, bits outside a
                     written without its strobe                      field read zero, and PERF_CLEAR needs byte 0
   F-2     serious   An abort written 2 to 4 cycles before a         The abort is sampled at the entry's first AW
                     completion entry's first AW left the job its    and forces STATUS to ABORTED in the beat on
                     own status, where the interface chapter gives   its way to the W FIFO. The testbench checks
                     ABORTED. The testbench allowed 8 cycles, so     the chapter's bound exactly
                     no test saw it
   F-3     serious   A layer whose prior is nearly certain (beta     The prior term is limited to 16 in place of
                     near 0.002) missed the accuracy targets by      256, in the model and the RTL, so one LSB of
                     about 1 dB, because one LSB of S moved beta     S moves beta by about 6 10^-5
                     by about 10^-3 at the prior-term limit of 256
   F-4     minor     Ports between units had literal widths          Every inter-unit word is named once in the
                                                                     shared definitions, proved equal to release
                                                                     1.0 unit by unit
   ======  ========  ==============================================  ==============================================

6 Review of the layer exponents and the covariance storage
==========================================================

The layer exponents of the arithmetic chapter, section 5.1, and the banked
storage of the LDL unit's covariance program were reviewed with the
requirements and the plan of both changes as the only inputs. The findings
are listed in the table below.

.. table:: Findings on the layer exponents and the covariance storage

   ======  ========  ==============================================  ==============================================
   Entry   Severity  Failing case                                    Fix
   ======  ========  ==============================================  ==============================================
   K-1     minor     Whiten's column exponent only shifts left.      The column exponent runs from -4 to 11 with a
                     With H of rms 2^13 (column peaks at bits 12 to  rounded right shift, and an output exponent of
                     14) and four interferers at 25 dB, 12 of 1,000  0 to 3 keeps X~ in range (arithmetic chapter,
                     segments saturate in Whiten and diag(T_w) is    section 10.5)
                     off by up to 1.03 dB
   K-2     minor     The IRC interval of 242 cycles holds with       None. Array A paces IRC first-pass tasks of 72
                     every whitening set released at once. Array B   REs at 288 cycles, so the interval at the top
                     holds a set at least 82 cycles after its last   is not bound by the sets. Listed as a known
                     word, so two sets give at least 261 cycles a    issue
                     record at the top
   K-3     minor     The LDL chapter's synthesis section held two    One table, for the unit as it stands
                     tables that disagreed after the two changes
                     were joined
   ======  ========  ==============================================  ==============================================

7 Covering tests and results
============================

The tests and runs that cover each entry are listed in the table below. A
test is named as in the test lists of ``make test`` and runs with
``make run-<name>``, and a run is named by its make target. The results
were measured on the RTL of this release. L-7, IR-7 and C-7 have no covering
test. The IR entries were measured on the RTL with IRC joined at the top.

.. table:: Covering tests and results

   ======  ===============================================================  ==========================================
   Entry   Tests or runs                                                    Result
   ======  ===============================================================  ==========================================
   R-1     ``sim-ldl.floor_variance``, ``sim-top-feedback_saturated``,      pass, SINR of x on the feedback pass
           ``make accuracy`` (feedback pass), ``make accuracy-low-beta``    within 0.0032 dB of double precision
           (one layer's priors saturated at 5 dB, against double            (target 0.1 dB), and within 0.0042 dB
           precision without the prior-term limit)                          with one layer's priors saturated
   R-2     ``sim-dma`` phases ``re144`` and ``re144_min`` (every receive    pass
           ring at its minimum depth)
   R-3     ``var-completion_write_fail``                                    pass
   R-4     ``sim-dma`` phase ``reset_first_cycle``,                         pass
           ``var-reset_in_traffic`` (a doorbell in the first cycle after
           reset), ``sim-top-reset_rerun``
   R-5     ``sim-ldl.identical_columns``, ``sim-mfg.identical_columns``,    pass
           ``sim-sub.identical_columns``, ``sim-dmp.identical_columns``,
           ``sim-top-identical_columns``
   R-6     ``make slot-seeds`` (the ``slot`` test on seeds 1, 2 and 3)      met, 187,999 to 188,313 cycles
   R-7     ``sim-dma`` phase ``full_rate``                                  pass
   R-8     ``make slot-seeds`` with the receive rings that ship             met, 187,999 to 188,313 cycles
   R-9     ``sim-dma`` phase ``mix`` (read IDs in use), ``make              23.7 IDs in use on average, slot met up
           slot-latency``                                                   to a mean latency of 662 cycles
   R-10    ``make slot-seeds`` (every multiplier counted)                   met, 81.2% to 81.3% of 236 multipliers
   R-11    ``sim-segbuf``, ``sim-top-rnd_mix_1`` to ``_4``                  pass
   R-12    ``sim-map``, ``sim-top-feedback_small``,                         pass, 9.3 cycles per RE
           ``sim-top-feedback_only`` (feedback-only rate)
   R-13    ``make slot-seeds``                                              met, 187,999 to 188,313 cycles
   R-14    ``make slot-seeds``                                              met, 187,999 to 188,313 cycles
   R-15    ``sim-top-occasions_1``, ``_2``, ``_4``,                         pass
           ``sim-top-feedback_window``
   R-16    ``sim-mfg.faded``                                                pass
   C-1     ``make slot-seeds``                                              met, 187,999 to 188,313 cycles
   C-2     ``make slot-seeds``, ``sim-pack``                                met, pass
   C-3     ``make slot-seeds``, every ``sim-top-*`` case                    met, pass
   C-4     ``sim-pack``, every ``sim-top-*`` case (mean SINR in each        pass
           completion entry), ``make formal-thm_pack_ret``
   C-5     ``sim-dmp.sinr_cap`` (a ladder of SINRs across 2^13, 2^14        pass. Both fail on the RTL before the
           and 2^16 against the model), ``ladder-dmp.sinr_cap`` (the        fix, and the model check fails on the
           LLRs written above the limit equal those at it and never         model before it
           fall as the SINR rises), the model check's ladder checks
   C-6     ``make irq-flop`` (the synthesized register file drives          pass. The check fails on the RTL
           ``irq`` from a flip-flop through buffers or inverters            before the fix, and the cycle checks
           alone), ``make pnr-thm_regs`` (the same on the routed            of the interrupt pass after it
           netlist), ``sim-top-reg_rules``, ``sim-top-irq_coalesce``
   C-7     None                                                             not fixed, a known issue
   C-8     ``make port-paths`` (no input of the block but ``rst_n``         pass. ``make port-paths`` fails on the
           reaches an output, on its RTL), ``make irq-flop`` and            RTL before the fix
           ``make pnr-thm_regs`` (the same for the register port and
           ``irq`` on the register file's netlists),
           ``sim-top-reg_rules`` (writes with AW and W apart)
   L-1     ``sim-ldl.pivot_low`` (pivots of -1, 0 and 1 with a bound on     pass
           the wait for each token), ``sim-top-identical_columns_n0``
   L-2     ``sim-ldl.identical_columns`` (the 40.004 dB pair, not flagged)  pass
   L-3     ``sim-top-single_qpsk`` (``MULTS`` must read 236, the sum the    pass. No test counts the multipliers
           chapters count), the busy-count checks of ``sim-mfg``,           in the RTL itself
           ``sim-sub`` and ``sim-ldl``
   L-4     ``sim-dma`` phase ``w_rate``                                     pass, 16 beats in 16 cycles
   L-5     ``make slot-latency``, and the same run on a copy of the RTL     met up to a mean latency of 662 cycles,
           with 24 Y commands                                               200,421 against 200,128 cycles at 650
   L-6     every ``sim-ldl*`` and ``sim-sub*`` set at four sets,            pass
           ``sets3-ldl`` and ``sets3-sub`` at three
   L-7     None, a change of the microarchitecture chapter only             not tested
   IR-1    ``make run-irc-slot-first``, ``sim-mfg`` (array A's idle         met, 182,585 cycles. No idle cycle of
           cycles between IRC first-pass tasks)                             array A with Whiten at 200 cycles
   IR-2    ``sim-top-irc_singular`` (both passes),                          pass
           ``sim-top-irc_cov_read_err``
   IR-3    ``make slot-seeds`` with every multiplier counted,               met, 81.3% of 236 multipliers. Intervals
           ``run-interval-ldl``, ``run-interval-ldl-irc``, ``make synth``   158 and 243 cycles. The LDL unit takes
                                                                            29,213 um^2 against a budget of 30,000
                                                                            (README)
   IR-4    ``sim-top-irc_mixed_rings`` (144-RE and one-layer tasks)         pass
   IR-5    ``make run-irc-slot-first``, interface chapter section 5.2       met, 182,585 cycles, limit stated
   IR-6    ``make run-irc-slot``                                            311,489 cycles. Idle cycles of the
                                                                            arrays not yet reported
   IR-7    None, a change of the interface chapter only                     not tested
   IR-8    ``make run-irc-slot``, ``make irc-slot-share``                   311,489 cycles. A feedback job over 36
                                                                            PRBs fits beside the first pass with
                                                                            5,309 cycles to spare at the worst of
                                                                            12 seeds (191,299 cycles), stated in
                                                                            the interface chapter
   IR-9    ``sim-top-irc_no_chan``                                          pass
   F-1     ``sim-top-reg_rules`` (each outcome to its exact cycle)          pass, 262 checks
   F-2     ``sim-top-abort_bound`` (abort writes from 6 cycles before       pass at every offset
           to 4 cycles after an entry's first AW), the abort mixes
   F-3     ``make accuracy-low-beta``, ``make accuracy``                    pass, 0.0042 dB worst layer
   F-4     ``make eq-release-UNIT`` for every unit, ``make unit``           equal before the later logic changes,
                                                                            pass
   K-1     ``make accuracy`` (IRC at rms 2^13), ``sim-sub.irc_strong``,     pass, 0 Whiten saturations of 9,936
           ``sim-top-irc_strong``                                           segments, both passes
   K-2     ``make run-irc-slot-first``                                      met, 182,585 cycles
   K-3     None, a change of the LDL chapter only                           not tested
   ======  ===============================================================  ==========================================

8 Review of the LDL unit's area change
======================================

The change that brought the LDL unit within its area budget was reviewed by
a reviewer who had not written it. It forms S'' on the read of the beta
operation, writes o_k over its operand, lets the tail read q from the factor
store behind a wait in the scheduler, and writes the COV beat into the banks
from the port. The inputs were the change, the RTL around it, the LDL
chapter (sections 4.1, 4.4, 4.7, 5.2 and 5.3) and the LDL checker. The one
finding is listed in the table below.

.. table:: Findings on the LDL unit's area change

   ======  ========  ==============================================  ==============================================
   Entry   Severity  Failing case                                    Fix
   ======  ========  ==============================================  ==============================================
   M-1     minor     No test or assertion covers the wait of the     None in this review, which leaves the tests
                     next task's q operations for the tail's S. On   as they are. An assertion in the LDL checker
                     a copy of the RTL with the wait removed (the    that no q operation issues while the tail is
                     q operations open once u is known) every LDL    active and one of its S_k is unwritten would
                     set that was run passes. Of those sets, the     fail on that copy, and a cover property on
                     wait holds q operations only in ``pivot_edge``  the wait holding is hit by ``pivot_edge`` and
                     and ``weak_layer``. Without it q issued early   ``weak_layer``
                     in one and two tasks of those sets, but no S
                     beat read an overwritten entry, so no result
                     changed
   ======  ========  ==============================================  ==============================================

No hazard was found in the other parts of the change. Every S_k of the tail
is issued whatever NL and whatever the flag, so the wait always ends, and it
ends before the Solve token, so backpressure on the token or on the
parameter sets does not lengthen it. A reset clears the tail's active bit and
its valid bits. The q entries that land after the hand-off still set the
tail's valid bits, and the next task's q operations cannot overwrite them
before every S_k is written. An own term issues once per layer, in a single
beat, after the reciprocal of d_k and so after its operand is chosen, and the
hand-off waits for every o_k before it copies them. The beta operation
reads S_k - 2 dm_k with the same expression that the removed register held.

The ready of the COV stream depends on the beat index, the words still to
be written and the state of the context, and not on ``s_cov_valid``. A beat
is written over several cycles from the port and relies on the stream
staying stable, which the checker asserts (``cov_stable``). A beat starts
only while its context is free, loading, done, or in the tail of its run
with no group in the lanes and every l row written back and read out, so a
lane result or a write-back never takes a bank from a record word. The last
beat holds the diagonal entries of rows 13, 14 and 15 and takes four
cycles. g_R takes them at the end of the beat's second cycle, and the
context becomes ready only after the fourth. The record takes 42
cycles by the bank map, as the chapter states.

The chapter describes what the RTL does. The mean interval of 158 cycles at
NL = 8 holds, and the wait never holds a q operation in that run. The runs
of the review are listed in the table below, with the RTL of the change
unless stated.

.. table:: Runs of the review of the LDL unit's area change

   ==============================================  ==============================================
   Run                                             Result
   ==============================================  ==============================================
   ``run-interval-ldl``                            pass, mean 158 and largest 166 cycles, no cycle
                                                   of wait
   ``sim-ldl.pivot_edge``, ``sim-ldl.weak_layer``  pass, 20 and 39 cycles of wait over the run
   ``sim-ldl``, ``sim-ldl.single_layer``,          pass, no cycle of wait
   ``sim-ldl.irc_cov_err``, ``sim-ldl.irc_mix``
   The sets above, without the wait                pass, q issued early in three tasks, no S beat
                                                   read an overwritten entry
   ``sim-ldl.irc``, g_R not updated from the       fails at record 4, whitening words 122 and 124
   record's last beat
   ``sim-ldl.irc_pivot_edge``                      pass
   ``sim-ldl.irc_pivot_edge`` with ``+STALL=40``   watchdog after 40 of 40 tasks checked, also on
                                                   the RTL before the change
   ==============================================  ==============================================

The last run was not part of the test lists, which gave ``+STALL=40`` only
to ``irc_cov_err`` and ``irc_mix``. It failed in the same way before and
after the change, so it is not a finding on this change. Its cause lay in
the testbench: a burst of backpressure on the release of a whitening set
that was running when the interval tasks started was never counted down,
so the testbench never released the set. The testbench now drops such a
burst, and the set runs with ``+STALL=40`` in ``make test``.

9 Review of the precoder weights
================================

The plan of the downlink precoder-weight jobs was reviewed before design by
a reviewer with only the requirements and the plan, looking for hangs,
missed budgets and wrong results. The plan was fixed as the table below
shows, and the specification follows the fixed plan.

.. table:: Findings on the precoder weights

   ======  ========  ==============================================  ==============================================
   Entry   Severity  Failing case                                    Fix
   ======  ========  ==============================================  ==============================================
   RZ-1    serious   Three PRBs at NL = 8, the middle one with       On a precoder task the demapper holds the
                     channel column 3 all zero. A_33 = lambda        Solve token until the PRB's last z, writes the
                     passes the pivot check, and only the            column powers, ZNORM and WSAT into it and then
                     normalization finds the zero column after the   forwards it. The token carries BEXP and RSC
                     16th z, when the token had left for the         (microarchitecture chapter, section 2.2)
                     packer. The record showed FLAGGED = 0 beside
                     zero weights, and the completion counted and
                     averaged the PRB. The column powers had no
                     route, and the block exponent sat in a
                     parameter set already released
   RZ-2    serious   Reference first pass in ring 0 and 273          The balance adds a task's array A cycles less
                     precoder PRBs in ring 1. Counted by array A     the larger of its array B cycles and its LDL
                     less array B cycles, a first-pass task is +144  interval. First-pass and feedback tasks keep
                     and a precoder task -2, so each first-pass      their values, and a precoder task counts -124
                     task is followed by precoder tasks up to the    at NL = 8, so the two interleave about one
                     fairness bound. At a bound of 8 each group of   for one
                     nine costs the LDL unit 1,422 cycles against
                     array A's 578, and the run takes about 205,000
                     cycles
   RZ-3    serious   CHAN base 4 KB aligned, PRB 7's record at       A precoder task with a failed beat of its
                     4,032, so its N0 beat is a burst of its own.    record is flagged and writes zero weights,
                     SLVERR on that beat alone gives lambda = 0      whichever beat failed (interface chapter,
                     with S intact, zero-forcing weights that look   section 7)
                     valid and FLAGGED = 0
   RZ-4    minor     A one-PRB job with lambda = 0 and a rank-       Zero when every PRB is flagged, as for SINR
                     deficient S. The completion's mean over the     (interface chapter, section 6.4)
                     unflagged PRBs is taken over none
   RZ-5    minor     Two identical columns with lambda = 1 LSB^2     The case is stated with two bounds that the
                     and \|s\| near 2^11.5. d_2 is about 2 lambda,   model fixes: never flagged at lambda at or
                     far below an LSB of A, so the PRB flags         above 2^-7 times T's largest diagonal entry,
                     although the plan said it must not              always flagged at or below 2^-11 times the
                                                                     pair's own entry (interface chapter, section
                                                                     5.3)
   ======  ========  ==============================================  ==============================================

The tests and runs that cover each entry are listed in the table below.
The top-level cases are generated and checked against the model by ``make
prec-vectors`` (verification chapter, section 3.2), and ``make test`` runs
them on the RTL.

.. table:: Covering tests of the precoder weights

   ======  ===============================================================  ==========================================
   Entry   Tests or runs                                                    Result
   ======  ===============================================================  ==========================================
   RZ-1    ``sim-top-prec_zero_column``: FLAGGED and ZNORM of the middle    pass
           record, the column powers of the others, the completion's
           flagged count and means
   RZ-2    the reference first pass beside a precoder job of 136 PRBs at    met, 186,302 cycles at the worst of three
           NL = 8 against 196,608 cycles, with array A's idle cycles and    seeds, the whole band fits (189,226),
           the largest precoder job that fits, and the reference slot       reference slot 187,999 to 188,313 cycles
           again (``make run-prec-slot-mix``, ``make prec-slot-share``,
           ``make slot-seeds``)
   RZ-3    ``sim-top-prec_chan_err_beats``: a failed beat at each of the    pass
           nine beat positions of PRB 7's record, the N0 beat among them
   RZ-4    ``sim-top-prec_all_flagged``                                     pass
   RZ-5    ``sim-top-prec_identical_sweep``: lambda from 2^0 to 2^28        pass
           LSB^2 on one pair of identical columns
   ======  ===============================================================  ==========================================
