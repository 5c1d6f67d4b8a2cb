.. ===========================================================================
.. unit_seq.rst : task sequencer
.. ===========================================================================

=======================
Task sequencer thm_seq
=======================

1 Design
========

``thm_seq`` reads job descriptors from the two job rings, checks them, splits
each job into segment tasks (one task per PRB for a precoder job), queues the
tasks' read commands in the DMA and sends one task token per task to
``thm_map``. At the end of the pipeline it takes the retire reports of
``thm_pack`` in issue order and writes one completion entry per job.

The unit holds four job contexts, two per ring (context c = 2 ring + slot).
Each context holds the decoded fields of one job from its descriptor fetch
until its completion entry has been written. Jobs of a ring take the slots
of that ring alternately, so the slot pointers of fetch, issue and
completion each toggle once per job and the ring's order is kept without a
search.

The unit is built from the modules in the table below.

.. table:: Modules of thm_seq

   ==================  ============================================================
   Module              Function
   ==================  ============================================================
   ``thm_seq``         context records and flags, completion candidates
   ``thm_seq_ring``    ring heads, abort control and fetch arbitration
   ``thm_seq_dec``     descriptor command, descriptor decode and checks, bounds load
   ``thm_seq_gen``     task generator of one ring (two instances)
   ``thm_seq_iss``     ring choice by balance, read commands and task token
   ``thm_seq_cpl``     completion entry writer
   ==================  ============================================================

2 Ports
=======

The ports besides ``clk`` and ``rst_n`` are listed in the table below. The
register-side signals follow the microarchitecture chapter, section 2.7.

.. table:: Ports of thm_seq

   ====================  =====  ======  ==============================================
   Signal                Dir    Width   Description
   ====================  =====  ======  ==============================================
   ``cfg_enable``        in     1       ``CTRL.ENABLE``
   ``cfg_rbase``         in     80      ring r base at 40r
   ``cfg_rsize``         in     32      ring r size at 16r
   ``cfg_rtail``         in     32      ring r tail at 16r
   ``cfg_rreset``        in     2       pulse, ring head to 0
   ``cfg_cbase``         in     40      completion ring base
   ``cfg_csize``         in     16      completion ring size
   ``cfg_chead``         in     16      completion ring head
   ``cfg_creset``        in     1       pulse, completion tail to 0
   ``cfg_abort``         in     2       pulse, abort of ring r
   ``cfg_cpl_hold``      in     1       ``ERR.CPL_WRITE`` is set
   ``st_rhead``          out    32      ring r head at 16r
   ``st_ctail``          out    16      completion ring tail
   ``st_ring_active``    out    2       ring active
   ``st_abort_busy``     out    2       abort of ring r in progress
   ``st_busy``           out    1       any context or fetch busy
   ``ev_cpl_ok``         out    1       pulse, completion tail advanced
   ``ev_cpl_fail``       out    1       pulse, completion write failed
   ``ev_task``           out    1       pulse, a task retired
   ``m_rcmd_*``          out    7x      read commands, stream i in slice i
   ``s_desc_*``          in     512     descriptor beats (reader 0)
   ``m_bnd_*``           out            write bounds of a context's buffer
   ``m_cbnd_lo/hi``      out    2x40    completion ring bounds
   ``m_cw_*``            out    512     completion entry (write source 3)
   ``m_cw_abort``        out    1       entry's STATUS forced to ABORTED in its beat
   ``s_ctx_wbusy``       in     4       context has writes queued or outstanding
   ``s_wev_valid/ctx``   in     1+2     write error or dropped beat of a context
   ``s_rev_valid/ctx``   in     1+2     read error of a context
   ``s_cpl_done``        in     1       completion write answered OKAY
   ``s_cpl_fail``        in     1       completion write answered otherwise
   ``s_cpl_aw``          in     1       pulse, first AW cycle of the completion write
   ``m_tok_*``           out    198     task token to ``thm_map``
   ``s_ret_*``           in             retire report of ``thm_pack``
   ``s_ret_cov``         in     16      covariance-flagged segments of the job so far
   ``m_floor``           out    64      VAR_FLOOR of context c at 16c
   ====================  =====  ======  ==============================================

``s_ret_ready`` is always high. ``m_bnd_valid`` has no ready, because the DMA
takes a bounds write in every cycle. ``m_cw_ctx`` carries the job's context
for tracing only.

3 Descriptor fetch
==================

A ring may start a fetch when ``CTRL.ENABLE`` is set, its size is not zero,
HEAD differs from TAIL, its abort is not in progress and the context of its
fetch slot is free. One descriptor fetch is in flight at a time. When both
rings may start, the ring that did not fetch last goes first.

The fetch pushes one DESC command of 128 bytes at ``BASE + 128 HEAD`` with
the context, and takes both beats on ``s_desc``. HEAD advances, wrapping to 0
at SIZE, in the cycle after the beat with ``last`` is taken, also when a beat
failed. A failed beat makes the job complete with FETCH_ERR, TAG 0 and a task
count of zero.

The decoder's states are listed in the table below. A descriptor takes about
90 cycles from its last beat to its record.

.. table:: Decoder states

   =============  ==============================================================
   State          Action
   =============  ==============================================================
   ``D_IDLE``     wait for a fetch
   ``D_ADDR``     form the descriptor address
   ``D_CMD``      DESC command valid until taken
   ``D_BEAT``     take two beats and capture the fields
   ``D_SCANB``    backward scan of the DMRS mask, 14 cycles
   ``D_SCANF``    forward scan, occasions and ranks, 14 cycles
   ``D_RANGE``    range checks, NPRB, RMAX and BPR, 8 cycles
   ``D_PREP``     load the multiplier
   ``D_MUL``      three products of sections 4.2 and 4.3, 10 cycles each
   ``D_SIZE``     CHAN, MF and Y needs, 13 shift-add steps, at the IRC strides
                  for an IRC job
   ``D_CHECK``    compare every check
   ``D_VERDICT``  DESC_ERR or good
   ``D_BND``      three bounds writes (good jobs only)
   ``D_DONE``     write the context record
   =============  ==============================================================

4 Decode and checks
===================

4.1 Occasions
-------------

Decode scans the DMRS mask twice, one symbol a cycle. The backward scan
records for each symbol its distance to the nearest DMRS symbol above it. The
forward scan counts runs, tracks the nearest DMRS symbol below and gives each
non-DMRS symbol its occasion by the rule of interface section 6.1. A symbol
takes the run below when its distance to it is not larger than that to the
run above, and the run above otherwise. The forward scan also counts a rank
per occasion and records the following for each occasion o:

* ``symmask[o]``, the data symbols of the window that o serves (14 bits)
* ``nsym[o]``, their number
* ``q0[o]``, the rank of the first of them

Because the symbols served by one occasion form one interval, the ranks of an
occasion's data symbols in the window are consecutive, and a task's REs sit
contiguously in the matched-filter store from rank ``q0[o]``.

4.2 Job quantities
------------------

The quantities of the job are formed from the scan and the ranges with adds
and shifts. A sequential shift-add multiplier takes one multiplier bit a
cycle. The quantities are listed in the table below. NPRB is the sum over the
used ranges of last - first + 1, NOCC the number of occasions with
``nsym[o]`` above zero, OMAX the highest such occasion, ND the number of data
symbols in the window, SMAX the last of them, RMAX the last PRB of the last
range and BPR the sum of Qm over the layers below NL.

.. table:: Job quantities

   ============  ===============================================================
   Quantity      Value
   ============  ===============================================================
   NT            NPRB x NOCC
   LLR bytes     NPRB x 12 x ND x BPR
   Y need        64 (3276 SMAX + 12 RMAX + 12)
   CHAN need     576 (273 OMAX + RMAX) + 64 (NL + 1), or 1152 (273 OMAX + RMAX
                 + 1) in IRC mode
   MF need       4992 (273 OMAX + RMAX) + 384 (q0[OMAX] + nsym[OMAX]), or
                 5376 (273 OMAX + RMAX + 1) in IRC mode
   PRIOR need    LLR bytes
   LLR need      LLR bytes
   STAT need     32 NT
   ============  ===============================================================

Every check of interface section 5.1 is applied, with the buffer size
compared against its need for the buffers that the pass uses. The IRC bit is
descriptor word 1 bit 1, PREC bit 2 and NORM bit 3. An IRC feedback pass uses
no CHAN buffer, so its CHAN base and size are neither aligned nor compared.
An IRC job's last segment is read (CHAN) or written (MF) to its end, because
the covariance half is read whole and the whitened Gram record closes the
segment. The check order has no effect on the result. A job that fails gets
DESC_ERR, loads no bounds and issues no task.

4.3 Precoder jobs
-----------------

A descriptor with PREC set is decoded as a precoder job (interface section
5.3). Its scans run as for any job, but no symbol counts as inside the
window, so every ``nsym[o]`` is zero, OMAX is 0 and the window and DMRS
checks are not applied. The multiplier forms the quantities of the table
below in its three phases, in the same cycles as for other jobs.

.. table:: Job quantities of a precoder job

   ============  ===============================================================
   Quantity      Value
   ============  ===============================================================
   NT            NPRB
   LLR bytes     64 NL NPRB, the weights
   CHAN need     576 RMAX + 64 (NL + 1)
   ============  ===============================================================

The checks of a precoder job are those of NL and the ranges, the alignment
and size of CHAN, LLR and STAT, and one more that fails when PREC is set
with IRC or PASS. The Y, MF and PRIOR buffers, VAR_FLOOR, the QM codes, the
DMRS mask and the window are not checked. The record of the job holds QM,
BPR and every ``nsym[o]`` as zero, and NORM only with PREC.

4.4 Bounds
----------

A job that passes loads three bounds for its context, one a cycle, before
its first task: MF, LLR and STAT, each from the buffer base to base + size,
whatever the pass. A precoder job loads its MF bounds as zero to zero, so
any MF beat of its context is dropped and marks the job WRITE_ERR. Its
weights are checked against the LLR bounds. ``m_cbnd_lo`` is C_BASE and
``m_cbnd_hi`` is C_BASE + 64 C_SIZE, both registered from the configuration.

5 Task generation
=================

5.1 Task order and fields
-------------------------

Each ring has a generator that takes that ring's jobs in order. It walks the
occasions 0 to 3, skipping those with ``nsym[o]`` of zero, then the used
ranges in descriptor order, then the PRBs of the range. The task of occasion
o and PRB r has the fields of the table below, with seg = 273 o + r and SEQ
counting from 0 within the job.

.. table:: Task fields

   =========  ===========================================================
   Field      Value
   =========  ===========================================================
   NSYM       ``nsym[o]``
   NRE        12 NSYM
   QM         descriptor QM codes, codes of layers at or above NL zero
   FIRST      SEQ = 0
   LAST       o = OMAX, last used range and r its last PRB
   ERR        0
   MFA        MF base + 4992 seg + 384 ``q0[o]``, with 5376 seg in IRC mode
   RANK       ``q0[o]``
   IRC        the descriptor's IRC bit
   LLRA       LLR base + the LLR bytes of the job's earlier tasks
   STA        STAT base + 32 SEQ
   =========  ===========================================================

A precoder job walks the used ranges and their PRBs at occasion 0, one
task per PRB. Its tasks differ from first-pass tasks in the fields of the
table below (microarchitecture chapter, section 2.2). CHAN, STA, FIRST and
LAST are formed as above.

.. table:: Task fields of a precoder task

   =========  ===========================================================
   Field      Value
   =========  ===========================================================
   PASS, IRC  0
   OCC, NSYM  0
   NRE        16, one RE per antenna
   QM, BPR    0
   MFA        0
   RANK       0
   LLRA       LLR base + 64 NL SEQ
   PREC       1
   NORM       the descriptor's NORM bit
   =========  ===========================================================

The bytes of one task, NRE x BPR, are formed once per occasion by a four-step
shift-add of 12 BPR over the bits of NSYM. A precoder task's bytes are
64 NL, loaded at the start of the job. LLRA, the PRIOR address and STA
are running sums. MFA and the CHAN and Y addresses are formed per task by a
sequence of shift-add steps into registers, one add a cycle.

The generator's states are listed in the table below.

.. table:: Generator states

   ============  ===============================================================
   State         Action
   ============  ===============================================================
   ``G_IDLE``    wait for the decoded job of the slot, load the running sums
   ``G_OCC``     skip occasions without data symbols (never occasion 0 of a
                 precoder job), start the first range
   ``G_MUL``     task bytes of the occasion, 4 cycles
   ``G_ADDR``    segment, CHAN, COV, MF and Y addresses and balance change,
                 7 cycles
   ``G_OFFER``   offer the task until granted, then step to the next PRB,
                 range or occasion
   ``G_END``     the job has issued all it will, toggle the slot
   ============  ===============================================================

A job whose status is DESC_ERR or FETCH_ERR, or that is marked before its
first task, goes from ``G_IDLE`` to ``G_END`` and issues nothing.

5.2 Read commands
-----------------

Each task pushes its read commands into the DMA's command queues, one command
at a time in the order of the table below, and then writes its token into a
queue of four tokens that drives ``m_tok``. The issue stage waits only for
command queue space and for room in the token queue, never for read data, so
the commands of later tasks run up to four tasks ahead of the token that
``thm_map`` takes. This lead lets the prescan of a feedback task find its
priors already requested. The address, length and context registers are
shared by the six streams, and only the valid of the stream in turn is high.
The token carries ERR as 0 and the QM codes of layers at or above NL as 0,
and PREC and NORM from the job. Its IRC bit is the job's and its RANK field
is ``q0[o]``, from which array A places the whitened Gram record of an IRC
first-pass task. BPR reaches 64 for eight layers of 256-QAM. The unit keeps
it in 7 bits, and the token's 6-bit BPR field carries BPR modulo 64. No unit
reads that field.

.. table:: Read commands of a task

   ======  ========  =====================================  ================
   Stream  Pass      Address                                Length
   ======  ========  =====================================  ================
   CHAN    both      CHAN base + 576 seg                    64 (NL + 1)
   CHAN    IRC       CHAN base + 1152 seg                   64 (NL + 1)
           first
   CHAN    IRC       MF base + 5376 seg + 4992 (the         384
           feedback  whitened Gram record)
   COV     IRC       CHAN base + 1152 seg + 576             576
           first
   Y       first     Y base + 64 (3276 s + 12 r), one per   768
                     data symbol s in symbol order
   PRI1    feedback  PRIOR base + (LLRA - LLR base)         NRE x BPR
   PRI2    feedback  same as PRI1                           NRE x BPR
   HHY     feedback  MFA                                    32 NRE
   CHAN    precoder  CHAN base + 576 r, the only command    64 (NL + 1)
   ======  ========  =====================================  ================

The issue stage's states are listed in the table below.

.. table:: Issue states

   ============  ===============================================================
   State         Action
   ============  ===============================================================
   ``I_IDLE``    choose a ring, take its task, load the CHAN command
   ``I_CHAN``    CHAN command
   ``I_COV``     COV command of an IRC first-pass task
   ``I_YPICK``   lowest data symbol still to read, or on to the token
   ``I_YADD``    Y address of that symbol
   ``I_Y``       Y command
   ``I_PRI1``    PRI1 command
   ``I_PRI2``    PRI2 command
   ``I_HHY``     HHY command
   ``I_TOK``     write the token into the token queue
   ============  ===============================================================

5.3 Ring choice
---------------

When both generators offer a task, the issue stage keeps a signed balance of
the array A cycles less the array B cycles committed, in quarter cycles. A
precoder task counts the larger of its array B cycles and its LDL interval
in place of its array B cycles. The cycles of a task are derived from NL and
NRE, as listed in the table below. G is the Gram cycle count of array A at
NL (4, 6, 10, 10, 14, 14, 18 and 18 for NL = 1 to 8), and array B's cycles
are its lane operations over 32 lanes.

.. table:: Array cycles per task

   ==================  =================  ===================================
   Task                Array A            Array B
   ==================  =================  ===================================
   first pass          G + 4 NRE          NL (NL + 1) NRE / 32
   feedback            G                  NL (2 NL + 1) NRE / 32
   IRC first pass      4 NRE              NL (NL + 1) NRE / 32 + NL (NL + 33)
                                          / 4
   IRC feedback        0                  NL (2 NL + 1) NRE / 32
   precoder            G + 16             the LDL interval, which is always
                                          larger than NL (NL + 1) / 2
   ==================  =================  ===================================

The last term of an IRC first pass is Whiten, 256 NL + 8 NL (NL + 1) lane
operations, which is 2,624 at NL = 8. The change of a task is its array A
less its array B cycles in quarters. A table on NL gives the cycles of one
data symbol in eighths, and a shift-add over the bits of NSYM forms the
task's share, which is halved with rounding down. At NL = 8 and 72 REs the
changes are 576 and -1,152 quarters, equal to the fixed counts of the first
release, so the reference slot issues in the same order. Its last completion
came at 187,999, 188,155 and 188,313 cycles on seeds 1 to 3, the figures of
the first release (``make slot-seeds``).

A precoder task takes Gram and 16 writes of its right-hand sides on array
A, and Solve of 16 REs on array B. The LDL interval of a precoder task is
taken as 16 NL + 32 cycles and at least 80. The 16 cycles per layer are the
chain from one pivot to the next (LDL chapter, section 4.4), and 80 cycles
are the parameter words that every task writes through one port (LDL
chapter, section 5.3). At NL = 8 this gives the LDL unit's limit of 160
cycles. The intervals below NL = 8 are not measured, so the formula is an
estimate there. The interval always exceeds array B's 1 to 36 cycles, and
the change of a precoder task is listed in the table below.

.. table:: Balance change of a precoder task

   ====  ============  ============  =====================
   NL    Array A       LDL interval  Change (quarters)
   ====  ============  ============  =====================
   1     20            80            -240
   2     22            80            -232
   3     26            80            -216
   4     26            96            -280
   5     30            112           -328
   6     30            128           -392
   7     34            144           -440
   8     34            160           -504
   ====  ============  ============  =====================

Counted by array B alone, a precoder task at NL = 8 would change the
balance by -8 quarters, and a ring of them would take every grant up to the
bound below while the LDL unit, at 160 cycles a task, held back array A.
With the LDL interval a precoder task at NL = 8 offsets most of a
first-pass task of 72 REs (576 quarters), so the two rings issue about one
for one. The other tasks keep array B's count, which keeps the issue order
of the earlier releases. At 72 REs and NL = 8 array B's cycles exceed the
LDL interval anyway (162 on the first pass and 306 on feedback, against
160).

The balance is 16 bits, updated on every issued task and saturated to the
range -16,384 to 16,383. With a positive balance the ring whose task has the
smaller change is chosen, with a negative balance the larger. When the
changes are equal or the balance is zero, the ring not chosen last is taken.
A ring that has offered while passed over eight times in a row is chosen
next. With only one ring offering, that ring issues.

6 Errors
========

A read error report (``s_rev``) or a retire report with ``err`` marks its
context READ_ERR, and a write report (``s_wev``) marks it WRITE_ERR. From
the cycle after the report, the context offers no further task, and a task
on offer is withdrawn. Its issued tasks drain and retire as usual. Reports
for a context that holds no job are ignored.

7 Retire and completion
=======================

7.1 Retire
----------

Every retire report adds one to its context's retired count and stores the
report's running job sums (flagged, covariance-flagged, LLR saturations, H^H
y saturations, mean SINR) in the context. The sums are valid on every report
(packer chapter, section 2). A job is ready to complete when its generator
has finished with it, its retired count equals its issued count and
``s_ctx_wbusy`` of its context is low. A cycle with a write report of the
context does not count, because the DMA may report a write error in the
cycle that the busy flag falls. A job whose generator stopped early because
of an error therefore completes with the sums of the tasks that retired. A
job with no issued task completes with zero sums.

7.2 Completion entry
--------------------

Each ring offers its oldest job, by its completion slot pointer. When both
rings offer, the ring that did not complete last goes first. An entry is
written only while the completion ring is not full (``C_TAIL + 1`` equals
``C_HEAD`` modulo ``C_SIZE``, or ``C_SIZE`` is zero) and ``cfg_cpl_hold`` is
low, and one entry is in flight at a time.

The entry is one beat at ``C_BASE + 64 C_TAIL`` with all strobes and
``last``, laid out as in interface section 6.4. Word 2 holds the retired
count, which is also the tasks completed. Word 9 holds the job's
covariance-flagged segments, the running count of ``s_ret_cov``. STATUS is
the lowest non-zero code among the context's marks (DESC_ERR, FETCH_ERR,
READ_ERR, WRITE_ERR), or DONE, unless the abort of section 8 overrides it
with ABORTED, which is the lowest non-zero code.

The entry of a precoder job is formed in the same way. The packer's sums of
its tasks carry the weight saturations in place of the LLR saturations and
the column powers in place of the SINR, with zero H^H y saturations and
zero covariance-flagged PRBs, so words 3 to 9 of interface section 6.4 come
out as that section gives them for a precoder job.

The abort mark is taken into the entry at its first AW rather than when the
entry is formed, because the interface chapter, section 4.6, bounds the
abort by the cycle in which the entry's AW is first presented. The DMA
pulses ``s_cpl_aw`` in that cycle, and the writer samples the mark of the
entry's context into ``m_cw_abort``, which it holds until the next entry is
formed. The entry's beat arrives from the DMA's gather buffer no earlier
than the cycle after the AW, when ``m_cw_abort`` already holds the sample,
and the DMA forces its STATUS to ABORTED on the way to the W channel while
``m_cw_abort`` is high. A resend after a failed write keeps the sample of
the first AW. A dropped write has no AW, so its resend takes the sample.

The cycles from an abort write to the entry are given in the table below,
counted from the cycle n in which the register port takes the write. An
abort taken two or more cycles before the entry's first AW therefore makes
it ABORTED, and a later one leaves its status and task count alone. The
delay from forming an entry to its first AW is 3 cycles while the DMA's
write side is idle and grows with the bursts of the other write sources, so
no earlier cycle of the writer could stand for the AW.

.. table:: Abort against a completion entry, write taken in cycle n

   ==========================================================  ======
   Event                                                       Cycle
   ==========================================================  ======
   ``cfg_abort`` pulse                                         n + 1
   abort mark of the ring's busy contexts                      n + 2
   first AW that samples the mark                              n + 2
   ==========================================================  ======

The writer's states are listed in the table below.

.. table:: Completion writer states

   ============  ===========================================================
   State         Action
   ============  ===========================================================
   ``CW_IDLE``   choose a job, form the address and the entry
   ``CW_SEND``   ``m_cw_valid`` high until taken
   ``CW_WAIT``   on ``s_cpl_done`` advance C_TAIL, free the context and
                 pulse ``ev_cpl_ok``, on ``s_cpl_fail`` pulse ``ev_cpl_fail``
   ``CW_FAIL``   one cycle for ``cfg_cpl_hold`` to rise
   ``CW_HOLD``   wait for ``cfg_cpl_hold`` low, then send the same entry again
   ============  ===========================================================

A full completion ring holds contexts, so fetch and issue of the ring stop
and the pipeline backs up.

8 Abort
=======

A write of one to ``Rn_ABORT`` while the ring is active and not aborting
captures the ring's TAIL and starts the abort. Every busy context of the
ring is marked ABORTED, including a context whose descriptor is being
fetched. Its generator withdraws its offer and stops, issued tasks drain,
and every such job completes as in section 7 with its retired count. Its
status is ABORTED unless its entry's first AW came before the mark
(section 7.2). No descriptor of the ring is fetched during the abort, nor in
the cycle of the write.

When no context of the ring is busy, the unit writes one entry for each
descriptor from HEAD up to the captured tail, without reading it: TAG 0,
the descriptor index, the ring, status ABORTED and zero counts. HEAD
advances by one on each such entry's ``s_cpl_done``. ``st_abort_busy`` falls
when HEAD reaches the captured tail, and fetch then resumes for descriptors
written beyond it. The other ring keeps running throughout.

The abort states of each ring are listed in the table below.

.. table:: Abort states

   ============  ===============================================================
   State         Action
   ============  ===============================================================
   ``A_IDLE``    on ``cfg_abort`` with the ring active, capture TAIL and mark
                 the ring's busy contexts
   ``A_DRAIN``   wait until no context of the ring is busy
   ``A_SKIP``    offer entries for HEAD until it reaches the captured tail
   ============  ===============================================================

9 Status
========

``st_ring_active[r]`` is high while the ring's HEAD differs from its TAIL,
while a context of the ring is busy, or while its abort is in progress.
``st_busy`` is high while any context is busy or a fetch is in flight.
