.. ===========================================================================
.. design_review.rst : review findings on the plan and their fixes
.. ===========================================================================

=====================
Thyme-MMSE review
=====================

1 Findings
==========

The plan was reviewed before design by reviewers who had no part in it and
had only the requirements and the plan. Each finding below names a failing
case that was worked through the plan, its severity, the fix, and the test or
run that covers it, by its name in ``make test``. A covering test whose
target is missed is carried in the README's known-issues list.

.. table:: Review findings

   ======  ========  ==============================================  ==============================================  ==========================================
   Entry   Severity  Failing case                                    Fix                                             Covering test or run
   ======  ========  ==============================================  ==============================================  ==========================================
   R-1     serious   Feedback pass, one layer, all priors            SINR_k = beta_k / (N0 (A^-1)_kk), with guards   ``sim-ldl.floor_variance``, ``make accuracy``
                     saturated (sigma^2 at the floor 1/64). SINR =   on beta near 0 and on N0 (A^-1)_kk near 0
                     beta/(1 - beta) reports 1.56 where the true
                     SINR of x = mu + z/beta is 100, so LLRs and
                     reports are scaled down by sigma^2
   R-2     serious   Feedback job with 144-RE tasks: Fetch held the  Fetch queues each stream's commands and         ``sim-dma`` (144-RE case at the minimum ring depth)
                     token until every stream had space, and Fetch   passes the token on; each stream has its own
                     and Prescan waited on each other                queue and never waits on another's space
   R-3     serious   A completion write answered SLVERR after its    Completion writes carry no job context. The     ``var-completion_write_fail``
                     context was reused marked the next job, and     tail and the coalescing count move only on
                     software read a stale entry                     OKAY; a failure sets ERR.CPL_WRITE and holds
                                                                     completion writing
   R-4     serious   Reset of the block alone leaves owed W beats    Not adopted as proposed (a second reset).       ``sim-dma`` reset case, ``var-reset_in_traffic``, ``sim-top-reset_rerun``
                     and stale responses on the interconnect         ``rst_n`` is ARESETn of both AXI ports, so the
                                                                     memory side resets with the block
                                                                     (interface section 3)
   R-5     serious   Two identical columns at 40 dB: N0 below an     Flag when any d_j is below a positive           ``sim-ldl.identical_columns``, ``sim-mfg.identical_columns``
                     LSB of A, a rounding residue passed as a        threshold (LDL chapter). Flagged segments
                     pivot and gave saturated LLRs of random sign    write zero LLRs
   R-6     serious   Order first, feedback, feedback, first with     Three parameter sets. SINR and bias terms       ``slot`` (target missed, README)
                     two parameter sets: array B idled about 40      travel with the token
                     cycles at most task boundaries
   R-7     serious   One receive RAM for the R write and seven       A receive RAM per stream, each consumer with    ``sim-dma`` full-rate case
                     readers needed 1.7 reads a cycle                its own read port
   R-8     serious   Reserving all of a task's streams at Fetch      Each stream leads its own consumer by the       ``slot`` (target missed, README)
                     needed about 33 KB of receive buffer            latency, buffers sized per stream
   R-9     serious   Short bursts held the 32 read IDs 88% of the    Matched-filter store holds each segment         ``sim-dma`` mix case, ID occupancy
                     slot and missed at 673 cycles of latency        contiguously and moves in 1 KB bursts
   R-10    serious   A mapper of one RE a cycle (64 multipliers,     Utilization counts every multiplier. The        ``slot`` (target missed, README)
                     18% busy) pulled utilization to 67%             mapper serves one RE every four cycles
   R-11    minor     Three users of the segment buffer banks in one  The ring carries first-pass H^H y only (R-13);  ``sim-segbuf``
                     cycle and no rule                               array A's write wins over array B's read, each
                                                                     side with a FIFO
   R-12    minor     Prescan and Solve asked for the mapper in the   Solve first, Prescan takes the rest             ``sim-map``, ``sim-top-feedback_small``
                     same cycles
   R-13    serious   Reference slot in the order F, F, B: a          Feedback tasks take H^H y from a receive        ``slot`` (target missed, README)
                     feedback task reserved ring entries at its      buffer of the DMA's own and Solve reads it
                     Filter, then waited 600 cycles for its read,    there. The ring carries first-pass tasks only
                     so the loop took 1,518 cycles per six tasks
                     and the slot about 207,000 cycles
   R-14    serious   F, F, B with Prescan two tasks ahead: Factor    Prescan runs at least six tasks ahead of        ``slot`` (target missed, README)
                     of the next feedback task could not start in    Solve, with queues for the waiting tokens and
                     time and array B idled 124 cycles per group     variances
   R-15    serious   A feedback job with a shorter window read the   The store places each RE by the rank of its     ``sim-top-occasions_1``, ``_2``, ``_4``, ``sim-top-feedback_window``
                     wrong REs from the matched-filter store, and    symbol among all non-DMRS symbols of the slot
                     two first-pass jobs overwrote each other        served by the occasion. Segment stride 4,992
                                                                     bytes (13 symbols)
   R-16    serious   A faded PRB with T = 2^8 and N0 = 2^14: the     The block exponent comes from the larger of N0  ``sim-mfg.faded``
                     exponent from T alone saturated N0 and          and the largest diagonal entry of T
                     reported -3 dB for a -18 dB layer
   ======  ========  ==============================================  ==============================================  ==========================================

2 Changes after design
======================

The changes below were found by measuring the reference slot on the RTL,
not by an independent review of the plan. They are listed with the case
that showed them and the test that covers them.

.. table:: Changes after design

   ======  ==============================================  ==============================================  ==========================
   Entry   Failing case                                    Change                                          Covering test or run
   ======  ==============================================  ==============================================  ==========================
   C-1     Reference slot: a first-pass task has 12 Y      The Y stream's command queue holds 12 commands  ``slot``
           commands and a queue of 4 blocked the
           sequencer, so feedback priors were read late
           and array A waited on the mapper 20% of the
           slot
   C-2     Array A frees a task entry only after the       The packer queues two counts and takes them     ``slot``, ``sim-pack``
           packer takes its saturation count, which it     as array A sends them
           took at the end of the pipeline
   C-3     Three parameter sets: a feedback task holds     Four parameter sets, and a two-entry token      ``slot``, ``sim-top-*``
           its set 272 cycles after its last dispatch and  queue from array B to the demapper
           the LDL unit 180 cycles before its token, so
           array B idled behind two first-pass tasks
           (review entry R-6 chose three)
   ======  ==============================================  ==============================================  ==========================
