.. ===========================================================================
.. unit_mfg.rst : array A and the segment buffer
.. ===========================================================================

=====================================
Thyme-MMSE array A and segment buffer
=====================================

1 Design
========

``thm_mfg`` holds array A, 32 ``thm_cmac`` lanes shared by two operations.
Gram forms the upper triangle of T = H^H H from a channel record, the block
exponent and the normalized T~ and N0~, and sends them to the LDL unit.
Filter forms H^H y~ for every RE of a first-pass task and sends it to the
segment buffer and, two REs per beat, to the matched-filter store. The
arithmetic is that of the arithmetic chapter, section 4. ``thm_segbuf``
carries H^H y~ from Filter to Solve.

On tasks of an IRC job array A is the hub of the whitening data. Its
channel loader passes H to array B's Whiten, its operand store takes the
X and T~_w that Whiten returns, Filter forms G y = X^H y with the block
exponent s_w, and the Gram output carries T~_w in place of T~ (section 3.8).

A precoder task runs Gram on its channel record S and then writes its 16
right-hand sides into the segment buffer from the operand store, without
lane work, a sample read or a matched-filter write (section 3.9).

2 Ports
=======

The ports of ``thm_mfg`` besides ``clk`` and ``rst_n`` are listed in the
table below. Every stream follows the handshake rule of the
microarchitecture chapter, section 2.1.

.. table:: Ports of thm_mfg

   ====================  =====  ======  ===============================================
   Signal                Dir    Width   Description
   ====================  =====  ======  ===============================================
   ``s_tok_valid``       in     1       task token from ``thm_map``
   ``s_tok_ready``       out    1
   ``s_tok_data``        in     198     task token
   ``s_ch_valid``        in     1       channel record beats, DMA reader 1
   ``s_ch_ready``        out    1
   ``s_ch_data``         in     512
   ``s_ch_err``          in     1       read response not OKAY
   ``s_ch_last``         in     1       final beat of a command, not used
   ``s_y_valid``         in     1       sample beats, DMA reader 2
   ``s_y_ready``         out    1
   ``s_y_data``          in     512     one RE, stream n in bits 32n + 31 to 32n
   ``s_y_err``           in     1       read response not OKAY
   ``s_y_last``          in     1       final beat of a command, not used
   ``m_gram_valid``      out    1       T~ entries to ``thm_ldl``
   ``m_gram_ready``      in     1
   ``m_gram_data``       out    48      T~_ij, in-phase in bits 23 to 0
   ``m_gram_last``       out    1       final entry of the task
   ``m_gram_tok``        out    198     task token, ERR updated
   ``m_gram_n0``         out    24      N0~, u1.22
   ``m_gram_bexp``       out    6       block exponent
   ``m_gram_cflag``      out    1       covariance flag, 0 on a task without IRC
   ``m_gram_rsc``        out    5       RSC of a precoder task, two's complement, 0 on
                                        other tasks
   ``m_seg_valid``       out    1       H^H y~ of one RE to ``thm_segbuf``
   ``m_seg_ready``       in     1
   ``m_seg_data``        out    256
   ``m_wr_valid``        out    1       matched-filter store beats, write source 0
   ``m_wr_ready``        in     1
   ``m_wr_addr``         out    40      64-byte aligned
   ``m_wr_data``         out    512     lower RE in bits 255 to 0
   ``m_wr_strb``         out    64
   ``m_wr_last``         out    1       final beat of the task
   ``m_wr_ctx``          out    2       job context of the task
   ``m_fsat_valid``      out    1       H^H y saturation count to ``thm_pack``
   ``m_fsat_ready``      in     1
   ``m_fsat_data``       out    16      0 for a feedback task
   ``m_wh_valid``        out    1       H columns to Whiten in ``thm_sub``
   ``m_wh_ready``        in     1
   ``m_wh_data``         out    HC      column l of H, stream n in bits 32n + 31 to 32n
   ``m_wh_last``         out    1       column NL - 1
   ``m_wslot``           out    1       pulse, a slot is given to the next Whiten
   ``s_wx_valid``        in     1       X columns, then T~_w entries, from Whiten
   ``s_wx_ready``        out    1
   ``s_wx_data``         in     HC      X~ column, or T~_w entry in bits 47 to 0
   ``s_wx_last``         in     1       final T~_w entry of the task
   ``s_wx_xexp``         in     XE      k_w, not used
   ``s_wx_sat``          in     XS      saturated components of w, v, z and X~
   ``s_wx_n0``           in     24      N0~_w, u1.22
   ``s_wx_bexp``         in     6       block exponent s_w
   ``s_wx_flag``         in     1       covariance flag
   ``m_perf_mul``        out    8       real multipliers busy, three per lane
   ``m_perf_lanes``      out    6       lanes busy (section 3.7)
   ====================  =====  ======  ===============================================

HC (``THM_HCOLW``, 512), XE (``THM_XEXPW``, 6) and XS (``THM_XSATW``, 10)
are the widths named in ``rtl/thm_defs.vh``. The token, N0~, block
exponent, covariance flag and RSC on ``m_gram`` are stable for the whole
transfer of a task, and so are the side values of ``s_wx`` from the first
X column of a task to its last T~_w entry. ``m_gram`` and ``m_fsat`` carry
exactly one transfer per task in task order, and ``m_wh``, ``m_wslot`` and
``s_wx`` one per IRC first-pass task.

3 Structure
===========

The unit is built from the modules in the table below.

.. table:: Modules of thm_mfg

   ==================  ============================================================
   Module              Function
   ==================  ============================================================
   ``thm_mfg``         task ring, channel loader, task slots, Whiten output,
                       T~ bank claims, Gram output and ring bookkeeping
   ``thm_mfg_issue``   issue, tag pipeline, lane controls and performance
                       counts
   ``thm_mfg_sched``   Gram round table (three instances)
   ``thm_mfg_array``   lanes, group sums and combine
   ``thm_mfg_tstore``  block exponent, normalization, T~ banks and Gram read
   ``thm_mfg_norm``    shift, round and saturate of one value
   ``thm_mfg_rebuf``   RE buffer, segment buffer side and matched-filter store
   ``thm_mfg_rhs``     right-hand sides of a precoder task
   ==================  ============================================================

3.1 Task ring and channel banks
-------------------------------

A ring of four task entries holds the token, the N0 word, the error flag,
the block exponent, N0~, the covariance flag and the saturation count of
every task between its token and its last output. Two channel banks of 8
columns by 16 streams (4,096 bits each, flops) are the task slots of the
operand store. A slot holds the H of a task without IRC or the X~ of an IRC
first-pass task, and an IRC feedback task takes none. The loader claims the
next slot in turn with the first channel beat of a task, and the slot is
freed when array A has issued the last operation of that task. The
channel record of task k + 1 is therefore loaded while array A runs task k,
and with a task that takes no slot in between it may run further ahead.

Three T~ banks of 36 entries, taken in turn, hold the normalized Gram
entries until ``m_gram`` has sent them. They are claimed in task order,
by the start of Gram on a task without IRC and by the first channel beat
on an IRC task. A task claims a bank only when the bank of the task three
before it has been sent in full.

The ERR bit of the token is set when the token arrives with it or any
channel or sample beat of the task has ``err`` set. Because the last sample
beat is known only at the end of Filter, the ``m_gram`` transfer of a
first-pass task starts after Filter has taken its last sample beat. The
``m_gram`` transfer of a feedback task starts when its entries are ready.

3.2 Lanes
---------

The lanes form eight groups of four. Lane 4g + m of group g always takes
conj(H_ng) as its first operand, with n = 4q + m for a stream quarter q
chosen per cycle, so every lane reads a single column. Its second operand
is H_nb for Gram, with the column b given by the schedule, or y_n for
Filter. Each group sums its four products in two adder stages and
accumulates over the cycles of the operation. Every sum is exact. A product
is at most 2^31 in magnitude, so a pair sum takes 34 bits, a group sum 35
and the sum over 16 streams 37.

A group that computes the entry (i, g) with i < g forms conj(H_g) H_i, the
conjugate of T_ig, and the combine stage negates the quadrature part. In
the half round two groups share one entry. Group 2p takes streams 0 to 7
and group 2p + 1 streams 8 to 15 of the entry (2p, 2p + 1), and the combine
stage adds the first sum to the conjugate of the second.

3.3 Gram schedule
-----------------

Gram runs in rounds. A full round lasts four cycles, gives each group one
entry and covers the 16 streams in quarters (q = 0 to 3). The half round
lasts two cycles and covers four entries with two groups each. The rounds
run in the order of the table below, and a round none of whose entries lies
inside the task's NL layers is skipped.

.. table:: Gram rounds, entry (i, j) per group

   =======  ======  ======  ======  ======  ======  ======  ======  ======  ========
   Round    g = 0   g = 1   g = 2   g = 3   g = 4   g = 5   g = 6   g = 7   NL
   =======  ======  ======  ======  ======  ======  ======  ======  ======  ========
   Diag     (0,0)   (1,1)   (2,2)   (3,3)   (4,4)   (5,5)   (6,6)   (7,7)   1 to 8
   Half     (0,1)   (0,1)   (2,3)   (2,3)   (4,5)   (4,5)   (6,7)   (6,7)   2 to 8
   R1       (0,2)   (1,3)   (1,2)   (0,3)   (1,4)   (0,5)   (3,6)   (1,7)   3 to 8
   R2       (0,4)   (1,5)   (2,4)   (3,5)   (3,4)   (2,5)   (5,6)   (2,7)   5 to 8
   R3       (0,7)   (1,6)   (2,6)   (3,7)   (4,6)   (5,7)   (0,6)   (4,7)   7 to 8
   =======  ======  ======  ======  ======  ======  ======  ======  ======  ========

A lane whose entry has a column at or above NL is idle. The diagonal round
comes first so that the block exponent is known before the first entry is
normalized. The Gram cycle counts that follow are listed in the table below.

.. table:: Gram cycles per task

   ======  ===  ===  ===  ===  ===  ===  ===  ===
   NL      1    2    3    4    5    6    7    8
   ======  ===  ===  ===  ===  ===  ===  ===  ===
   Cycles  4    6    10   10   14   14   18   18
   ======  ===  ===  ===  ===  ===  ===  ===  ===

3.4 Filter schedule
-------------------

Filter takes four cycles per RE. Group g computes layer g and in cycle q
takes streams 4q to 4q + 3, so the 32 lanes do 8 layers by 4 streams per
cycle. The sample beat is held on ``s_y`` for the four cycles and accepted
in the fourth. Groups of layers at or above NL are idle and their outputs
are written as zero. An RE starts only when its sample beat is valid and the
RE buffer has room for it and for every RE still in the pipeline.

3.5 Pipeline
------------

The stages from issue to output are listed in the table below, where t is
the issue cycle of the first cycle of a four-cycle operation.

.. table:: Array A pipeline

   =============  ==========  =========================================================
   Stage          Visible     Work
   =============  ==========  =========================================================
   Issue          t           operand selection
   Pre-add        t + 1       ``thm_cmac``
   Multiply       t + 2       ``thm_cmac``
   Post-add       t + 3       ``thm_cmac``
   Pair sum       t + 4       lanes 4g + 2k and 4g + 2k + 1
   Group sum      t + 5       four lanes
   Accumulate     t + 9       sum over the four cycles (t + 7 for the half round)
   Combine        t + 10      conjugation, half-round pairs, diagonal msb
   Exponent       t + 11      block exponent from the diagonal and N0
   Select         t + 11      entries 2c and 2c + 1 in cycle c
   Shift          t + 12      arithmetic shift by 22 - s or 12 - s, clamp
   Round          t + 13      round half up, saturate
   Write          t + 14      T~ bank, or RE word and saturation count
   =============  ==========  =========================================================

The select stage takes entries 2c and 2c + 1 in the cycle that corresponds
to issue cycle c, so every operation leaves the combine registers before
the next operation overwrites them. The half round writes its four sums into
combine registers 0 to 3, which the round before it has already passed.
Neither Gram nor Filter ever stalls inside an operation, and the block
exponent register is written in pipeline order, so each entry is normalized
with the exponent of its own task. An RE reaches the RE buffer 17 cycles
after its first issue cycle.

3.6 Outputs
-----------

An RE buffer of eight REs feeds ``m_seg`` and ``m_wr``, each with its own
read pointer. An RE leaves the buffer when both have taken it. ``m_wr``
sends the REs of a task in pairs at MFA + 64 m for pair m, with every
strobe set. A task with an odd RE count ends with a beat whose strobes
cover the low 32 bytes only. ``m_wr_last`` is set on the final beat of each
task. A register slice sits between the store side and ``m_wr``, because the
DMA's ready depends on the address.

3.7 Throughput
--------------

With every output ready, a first-pass task of NRE REs occupies array A for
the Gram cycles of its NL plus 4 NRE cycles, which is 306 cycles for 72 REs
at NL = 8. A feedback task occupies it for its Gram cycles. Gram of one task
follows Filter of the one before without a gap. The unit testbench measures
306 cycles per first-pass task of 72 REs at NL = 8, against a limit of 306,
with a lane utilization of 100% (``make run-sim-mfg``).

The third T~ bank covers a first-pass task whose transfer waits for the end
of its Filter, followed by one or two feedback tasks. Array A then waits
only where the LDL unit holds ``m_gram``. The unit testbench runs a repeated
mix of two first-pass tasks and one feedback task with every output ready,
in which array A issued in 3,150 of the 3,150 cycles from its first to its
last issue (``make run-sim-mfg``). A repeated mix of one first-pass task
and two feedback tasks issues in 1,710 of 1,710 cycles. Both runs fail on
any cycle without an issue.

The rates of tasks in IRC jobs are given in section 3.8.

``m_perf_lanes`` is the number of lanes whose product left the post-add
stage of ``thm_cmac`` in the previous cycle, and ``m_perf_mul`` is three
times that. Both outputs are registered. Idle lanes of entries or layers at
or above NL are not counted.

3.8 Interference rejection combining
------------------------------------

The IRC and PASS bits of the token select how a task passes the unit, as
listed in the table below.

.. table:: Tasks of IRC jobs in array A

   ==================  ===================================  ===================  ==============================
   Task                Channel loader                       Array                ``m_gram``
   ==================  ===================================  ===================  ==============================
   without IRC         H into a slot                        Gram, then Filter    T~, N0~, s, flag 0
                                                            on a first pass
   IRC first pass      beat 0 dropped, H to ``m_wh``        Filter with X~, s_w  T~_w, N0~_w, s_w and flag
                                                                                 from Whiten
   IRC feedback        whitened Gram record into the T~     none                 T~_w, N0~_w, s_w and flag
                       bank                                                      from the record
   ==================  ===================================  ===================  ==============================

On an IRC first-pass task the loader claims a slot and a T~ bank with the
N0 beat, which it takes and ignores, pulses ``m_wslot`` in the next cycle
and passes the NL columns of H to ``m_wh``, holding ``s_ch`` while
``m_wh_ready`` is low. The slot of task k - 1 is freed when array A issues
the last operation of that task, so H of task k + 1 leaves while array A
filters task k. Whiten returns the NL columns of X~ on ``s_wx``, which are
written into the slot, and then the NL (NL + 1) / 2 entries of T~_w in the
order of ``m_gram``, which are written into the task's T~ bank. N0~_w,
s_w and the covariance flag are stored with the last entry, and Whiten's
saturation count is added to the task's H^H y saturation count. Both buffers
are claimed before H leaves, so once the first X column of a task has been
taken ``s_wx_ready`` stays high to the task's last entry.

Filter of an IRC first-pass task starts when the task's last T~_w entry has
been taken, with no Gram before it, and runs as in section 3.4 with the
slot's X~ as its first operands. The exponent register takes s_w when the
task's first operation reaches stage t + 10, so every RE is normalized as
b~ = sat_16(shl(X^H y, 12 - s_w)). The ERR bit and the start of the
``m_gram`` transfer follow section 3.1.

An IRC feedback task reads its whitened Gram record on ``s_ch``, six beats
in the layout of the interface chapter, section 6.2. The loader holds beat b
while it writes entries 8b to 8b + 7 into the task's T~ bank, one a cycle,
and takes N0~_w, s_w and the flag with beat 4, so a record takes 37 cycles
of the loader. The bank has one write port besides that of Gram, which
Whiten's entries hold from the last X column of their task to its last
entry. Array A issues no operation for the task, which leaves the issue
stage in one cycle. Its ``m_gram`` transfer starts when the record is in and
the tasks before it have been sent, and its ``m_fsat`` count is 0.

A failed beat of the record zeroes the whole record (interface chapter,
section 7). The entries already written to the bank cannot be taken back,
so the task is marked when any of its record beats has ``err`` set, and its
``m_gram`` transfer then sends zero entries, N0~_w and s_w of zero and a
clear covariance flag. The segment is then flagged by its pivots.

The whitened Gram record of an IRC first-pass task goes on ``m_wr`` as six
beats ahead of the task's first RE beat, so the matched-filter stream
stays in task order. The record lies at MFA + 64 (78 - 6 q), where q is the
token's RANK field, which is the segment's base plus 4,992 bytes. Every
strobe of the six beats is set and ``m_wr_last`` is low on all of them. The
RE beats follow from MFA as in section 3.6, with ``m_wr_last`` on the
task's final beat. Entries of layers at or above NL are written as zero,
because a bank keeps the entries of an earlier task. The record is never
contiguous with the RE beat that follows it, so the DMA closes its burst
at the address change, and it lies inside the job's MF buffer.

An IRC first-pass task of NRE REs occupies array A for 4 NRE cycles, 288 for
72 REs, and an IRC feedback task for none. Tasks without IRC keep the rates
of section 3.7. The unit testbench answers each Whiten a stated number of
cycles after the later of the task's last H column and its slot pulse, and
counts array A's idle cycles between its first and last issue (``make
run-sim-mfg``). The results are listed in the table below, for 72-RE tasks
at NL = 8.

.. table:: Idle cycles of array A on IRC tasks

   ===================================================  ========  ============  ===========
   Tasks                                                Answer    Issue cycles  Idle cycles
                                                        (cycles)
   ===================================================  ========  ============  ===========
   12 IRC first-pass                                    120       3,456         0
   12 IRC first-pass                                    200       3,456         0
   12 IRC first-pass                                    300       3,456         715
   6 IRC first-pass, each followed by an IRC feedback   120       1,728         5
   6 IRC first-pass, each followed by one without IRC   120       3,564         0
   ===================================================  ========  ============  ===========

The runs at 120 and 200 cycles fail on any idle cycle, and the mix with
IRC feedback tasks on more than one per feedback task. The run at 300
cycles is reported without a limit. Whiten's 2,624 lane operations take 82
cycles of array B, so an answer within 200 cycles leaves Filter as the
bound at 288 cycles per task.

Synthesis of the unit gives 184,362 cells, 31,597 of them registers, and
26,711 um^2, against 178,939 cells, 31,522 registers and 25,502 um^2 without
the IRC routing (``make synth``). These figures were taken before the array
control moved from ``thm_mfg`` into ``thm_mfg_issue``, which changed no
logic, and have not been measured again. Most of the difference is the
second write port and the record read of the T~ banks. The worst slack, +389
ps by ideal wires, is on the path from ``m_wh_ready`` through the loader to
``s_ch_ready``, because H passes to Whiten without a register.

3.9 Precoder tasks
------------------

A task with PREC set loads its channel record into a slot and runs Gram as
a first-pass task, with S in place of H and lambda in the N0 field. In
place of Filter it writes the 16 right-hand sides of the arithmetic
chapter, section 11.3. RE m holds b~_mk = conj(S_mk) 2^RSC for every layer
k < NL, rounded half up where RSC is negative, and zero for the layers
above.

RSC comes from the msb registers of the block exponent. The exponent stage
takes t, the largest msb of the diagonal entries without that of N0, and
writes RSC = 13 - floor(t / 2) into the task's ring entry, which equals
floor((27 - t) / 2). RSC is in 11 cycles after the task's first Gram
cycle.

The right-hand sides take no lane. RE m issues in one cycle, with the
stream quarter of antenna m on the operand selection of the even groups.
``thm_mfg_rhs`` takes stream m of every column from that quarter, scales
it and registers the RE word, which enters the RE buffer in the next
cycle. The scale keeps 16 bits and leaves out the saturation of the
arithmetic chapter, because RSC keeps every right-hand side within 2^14 in
magnitude (arithmetic chapter, section 11.3). The checker assertion
``a_rhs_range`` states that bound on every right-hand side. No RE issues before RSC is in, and each needs room in the RE
buffer as a Filter RE does. Because the words bypass the lane pipeline,
the first RE of a task also waits until every RE of the task before has
reached the buffer. The slot is released with the last RE.

The right-hand sides go to ``m_seg`` only. Each RE buffer entry carries a
bit by which the store side passes it without a write beat. A bit of the
task's ring entry would not do, because the entry can be freed and taken
by a new token while the REs still wait for ``m_seg``. The task reads no
sample beat, writes no matched-filter beat and sends 0 on ``m_fsat``. Its
``m_gram`` transfer starts once its last RE has issued, with RSC on
``m_gram_rsc``.

A precoder task occupies array A for the cycles of the table below. The
unit testbench measures them over 12 precoder tasks at each NL with every
output ready, and fails on a task that takes longer (``make
run-sim-mfg``). After a first-pass task at NL = 1 to 4, the wait for the
REs in the lane pipeline can add a few cycles. Tasks of other kinds keep
the rates of sections 3.7 and 3.8.

.. table:: Cycles of a precoder task

   ======  =====  =====  =====  =====  =====  =====  =====  =====
   NL      1      2      3      4      5      6      7      8
   ======  =====  =====  =====  =====  =====  =====  =====  =====
   Gram    4      6      10     10     14     14     18     18
   Total   27     27     27     27     30     30     34     34
   ======  =====  =====  =====  =====  =====  =====  =====  =====

Synthesis of the unit with the precoder path gives 192,317 cells, 31,910
of them registers, and 27,543 um^2, with a slack of +348 ps by ideal
wires and +874 ps by the layout estimate (``make synth-unit-thm_mfg``).
The same target on the RTL just before the precoder path gave 185,492
cells, 31,609 registers and 26,772 um^2, so the path costs 771 um^2
(2.9%). ``thm_mfg_rhs`` synthesized alone takes 490 um^2 in 4,158 cells,
260 of them registers.

4 Segment buffer
================

``thm_segbuf`` is a FIFO of 288 entries of 256 bits in two single-port
banks of 144 entries (``thm_ram_sp``). Entry e is in bank e mod 2 at
address e / 2. Its ports are listed in the table below.

.. table:: Ports of thm_segbuf

   ================  =====  ======  ========================================
   Signal            Dir    Width   Description
   ================  =====  ======  ========================================
   ``s_wr_valid``    in     1       H^H y~ of one RE from ``thm_mfg``
   ``s_wr_ready``    out    1
   ``s_wr_data``     in     256
   ``m_rd_valid``    out    1       H^H y~ of one RE to ``thm_sub``
   ``m_rd_ready``    in     1
   ``m_rd_data``     out    256
   ================  =====  ======  ========================================

A two-entry FIFO takes the writes and a four-entry FIFO holds the reads.
Each cycle the write FIFO writes its head into the next entry while the
ring holds fewer than 288 entries. A read of the oldest entry is issued
when the ring is not empty, the read FIFO has room for it and for the reads
in flight, and the write of the same cycle goes to the other bank. The RAM
output is written into the read FIFO in the cycle after the read, so a read
reaches ``m_rd`` two cycles after it is issued. That cycle is the only one
in which a bank's read data is valid, and the buffer keeps no copy of it. A
conflict delays one read by one cycle, after which the two pointers are in
different banks for as long as both sides run every cycle, and the read
FIFO hides the delay. The buffer holds up to 294 entries with its two
FIFOs.

5 Verification
==============

The testbench ``dv/tb_mfg`` reads ``mfg_in.txt``, ``mfg_gram.txt``,
``mfg_hhy.txt`` and, in the IRC set, ``mfg_irc.txt`` from ``+VEC``, drives
the tokens, channel beats and sample beats with random valid gaps and holds
every output with random ready and occasional long stalls. It compares
``m_gram`` (entries, token, N0~, block exponent and RSC), ``m_fsat``,
``m_seg`` and ``m_wr`` with the model's values. The sets that it runs are
listed in the table below.

.. table:: Sets of the unit testbench

   ==================  ==============================================================
   Set                 Purpose
   ==================  ==============================================================
   Model vectors       reset at a random point, then the whole set from reset under
                       three mixes of gaps and ready, once with failed reads added to
                       15 % of the tasks (only the token's ERR bit changes, but on
                       an IRC feedback task a failed record beat zeroes the record)
   Extreme values      full-scale H and y, and a small H with full-scale y that
                       saturates every H^H y component, with results in closed form
   Odd RE counts       zero samples, so every RE is zero, to check the half beat
   Rate                twelve first-pass tasks of 72 REs at NL = 8, then a repeated
                       mix of two first-pass tasks and one feedback task, every
                       input valid and every output ready
   IRC vectors         ``mfg.irc``: tasks without IRC, IRC first-pass tasks with and
                       without the covariance flag and IRC feedback tasks with and
                       without it, through the model vector phases above
   IRC rate            the runs of section 3.8, values not checked
   Precoder vectors    ``mfg.prec``: precoder tasks of 1 to 8 layers among tasks with
                       and without IRC, through the model vector phases above
   Precoder rate       twelve precoder tasks at each NL of 1 to 8, values not checked
   ==================  ==============================================================

On IRC sets the testbench also compares the H columns on ``m_wh`` with the
channel record, the covariance flag on ``m_gram`` and the record beats on
``m_wr`` with the model's values. A Whiten responder stands in for array B.
It holds one task's H, as array B does, and answers with the X~ columns,
T~_w entries and side values of the vector file. The ``mfg.irc`` vectors
take X~ from a whitening in double precision of a random covariance, and
every value that array A forms from it comes from the model's functions
(``dv/model/vectors.py``).

``dv/tb_segbuf`` checks ``thm_segbuf`` against a queue with random gaps on
both sides, a full ring, reset in the middle of a run, a bursty reader and
the rate of one entry per cycle on each side, and counts the reads that a
write to the same bank delayed. It runs once with the banks in flops and
once on the macro models.
