.. ===========================================================================
.. unit_sub.rst : array B, substitution and bias correction
.. ===========================================================================

==========================
Thyme-MMSE array B
==========================

1 Design
========

``thm_sub`` solves every RE of a task with the task's parameter set, in the
steps of the arithmetic chapter, section 5. Its 32 complex MAC lanes
(``thm_cmac``, 18-bit operands) are arranged as eight groups of four. The
four lanes of a group run in lock-step on four consecutive REs of one task,
called a batch, and share one parameter read and one control path. Every
task has a multiple of 12 REs, so a batch never spans two tasks.

Each group holds two batch slots and serves them in turn, one slot a
cycle. A slot issues at most one lane operation per turn, so one RE in a
lane sees a turn every other cycle, and the two slots together keep the
lane busy every cycle. The slots are independent. Each carries its own
parameter set index, pass, layer count and position in the program. A
group therefore moves from one task to the next slot by slot, and a task of
36, 72 or 144 REs leaves no slot idle at its end.

The module files are listed in the table below.

.. table:: Modules

   ========================  ==================================================
   Module                    Contents
   ========================  ==================================================
   ``thm_sub``               task queue, input staging, dispatch, set release,
                             output
   ``thm_sub_par``           SETS parameter sets, the eight group read ports
                             and the layer exponent reads
   ``thm_sub_group``         two slot programs, hazard check, four lanes
   ``thm_sub_lane``          operand storage, MAC lane, accumulators, rounding
   ``thm_sub_whiten``        Whiten program, whitening set banks, H buffer with
                             its column exponents, task slots
   ``thm_sub_whiten_sets``   bank address map, scale words and ready flags of
                             the whitening sets
   ``thm_sub_whiten_store``  Whiten operands, X store, Gram store, block
                             exponent and output
   ========================  ==================================================

2 Ports
=======

The unit has one parameter, ``SETS``, the number of parameter sets (3 or
4, default 3). The ports besides ``clk`` and ``rst_n`` are listed in the
table below.

.. table:: Ports of thm_sub

   ==================  =====  =====  ==========================================
   Signal              Dir    Width  Description
   ==================  =====  =====  ==========================================
   ``s_tok_valid``     in     1      Solve token from ``thm_ldl``
   ``s_tok_ready``     out    1
   ``s_tok_data``      in     526    Solve token, PSET names the set
   ``s_par_we``        in     1      parameter word write
   ``s_par_set``       in     2
   ``s_par_addr``      in     7      word 0 to 79
   ``s_par_data``      in     36
   ``m_pfree``         out    1      pulse, one set released
   ``s_seg_valid``     in     1      H^H y of one RE, first pass
   ``s_seg_ready``     out    1
   ``s_seg_data``      in     256
   ``s_hhy_valid``     in     1      H^H y of two REs, feedback pass
   ``s_hhy_ready``     out    1
   ``s_hhy_data``      in     512    RE 2i in bits 255 to 0
   ``s_hhy_err``       in     1      not used, the data is zero already
   ``s_hhy_last``      in     1      not used, the count comes from NRE
   ``s_mu_valid``      in     1      mu of one RE, feedback pass
   ``s_mu_ready``      out    1
   ``s_mu_data``       in     256
   ``m_tok_valid``     out    1      Solve token to ``thm_dmp``
   ``m_tok_ready``     in     1
   ``m_tok_data``      out    526
   ``m_x_valid``       out    1      x of one RE, in RE order
   ``m_x_ready``       in     1
   ``m_x_data``        out    256
   ``m_perf_mul``      out    7      real multipliers busy in the cycle
   ``m_perf_lanes``    out    6      lanes busy in the cycle
   ``s_wset_we``       in     1      whitening set word write
   ``s_wset_set``      in     WI     set, 0 or 1
   ``s_wset_addr``     in     WA     word 0 to 136, word 136 last
   ``s_wset_data``     in     WD
   ``m_wfree``         out    1      pulse, one whitening set released
   ``s_wh_valid``      in     1      one column of H, from array A's loader
   ``s_wh_ready``      out    1
   ``s_wh_data``       in     HC     stream n in bits 32n + 31 to 32n
   ``s_wh_last``       in     1      column NL - 1
   ``s_wslot``         in     1      pulse, array A gives a task slot
   ``m_wx_valid``      out    1      X columns, then T~_w entries
   ``m_wx_ready``      in     1
   ``m_wx_data``       out    HC     X column or T~_w entry (bits 47 to 0)
   ``m_wx_last``       out    1      last T~_w entry of the task
   ``m_wx_xexp``       out    XE     k_w = k_x - ex, X = X~ 2^-k_w
   ``m_wx_sat``        out    XS     saturations of w, v, z and X~
   ``m_wx_n0``         out    24     N0~_w, u1.22
   ``m_wx_bexp``       out    6      block exponent s_w
   ``m_wx_flag``       out    1      covariance flag of the task
   ==================  =====  =====  ==========================================

The widths of the whitening ports are named in ``rtl/thm_defs.vh`` and
listed in the table below.

.. table:: Widths of the whitening ports

   ======  ===================  =====
   Width   Macro                Bits
   ======  ===================  =====
   WI      ``THM_WSET_IW``      1
   WA      ``THM_WSET_AW``      8
   WD      ``THM_WSET_DW``      36
   HC      ``THM_HCOLW``        512
   XE      ``THM_XEXPW``        6
   XS      ``THM_XSATW``        10
   ======  ===================  =====

``m_wx_xexp``, ``m_wx_sat``, ``m_wx_n0``, ``m_wx_bexp`` and ``m_wx_flag``
are stable for the whole transfer of a task, from its first X column to its
last T~_w entry.

``m_perf_mul`` counts three multipliers for a complex operation and two for
a real one (scaling, bias).

3 Lane program
==============

3.1 Operations
--------------

A lane operation multiplies a parameter word (operand a) by an RE value
(operand b) and adds the product to, or subtracts it from, the slot's
accumulator. The first operation of a sum loads the accumulator with its
initial term, and the last one rounds and saturates the sum and writes the
result. The program of one RE is listed in the table below, in issue order,
with NL the task's layer count.

.. table:: Program of one RE

   ========  =================================  ===========  ===============================
   Step      Operations, in order               a            b, initial term
   ========  =================================  ===========  ===============================
   T mu      row k = 0 to NL - 1, term j = 0    T_kj or      mu_j, b_k 2^17 + 2^(14 - u_k)
             to NL - 1 (feedback only)          conj(T_jk)
   Forward   row i = 1 to NL - 1, term j = 0    L_ij         w_j, c_i 2^12 + 2^11
             to i - 1
   Scaling   j = NL - 2, NL - 1, 0, 1 to        dm_j (real)  w_j, 2^16 and the sign term
             NL - 3
   Back      row i = NL - 2 down to 0, term j   conj(L_ji)   z_j, v_i 2^12 + 2^11
             = NL - 1 down to i + 1
   Bias      k = NL - 1 down to 0               gm_k (real)  z_k, 2^(sh - 1) and the sign
                                                             term
   ========  =================================  ===========  ===============================

At NL = 8 this is 64 + 28 + 8 + 28 + 8 operations, 72 on the first pass and
136 on the feedback pass. Scaling starts with layers NL - 2 and NL - 1, so
that at NL = 8 every result is first read at least two operations after the
operation that writes it.

3.2 Rounding
------------

The rounding constant of every step is placed in the initial term, and the
result is the accumulator shifted right and saturated, with no further add.
In the first four steps the constant is a single bit that the rest of the
initial term leaves clear, and it costs no add. The shifts are 15 - u_k for
row k of T mu (9 to 17), 12 for both substitutions and 17 for scaling. The
group reads u_k of the row beside its T word, and the lane decodes the
shift one-hot a stage ahead of the rounding, so that the bypass selects
among the nine shifts with one AND-OR level. The bias step adds mu_k in
the stage after the shift, as sat_16(mu_k + sat_18(r)), which equals
sat_16(mu_k + r) for a 16-bit mu_k. Its shift is limited to 36, because a
product below 2^35 in magnitude rounds to zero at any shift of 36 or more.
Every sum then fits in 40 bits.

dm and gm are unsigned 18-bit values, and the lane multiplies signed 18-bit
operands. Where bit 17 of dm or gm is set, the lane multiplies by the
word minus 2^18 and adds b 2^18 to the initial term (the sign term), which
gives the product with the unsigned word exactly.

3.3 Lane pipeline
-----------------

The stages of one lane are listed in the table below. Cycle 0 is the cycle
in which the group reads the parameter word.

.. table:: Lane stages

   =======  ===================================================================
   Cycle    Work
   =======  ===================================================================
   0        slot program decodes the operation, parameter and layer exponent
            read, hazard check
   1        operand b and initial term read from the slot's registers, MAC
            pre-add
   2        multiply, initial term formed beside it (one 40-bit add for bias)
   3        MAC post-add, accumulator base chosen (initial term or sum)
   4        accumulate, one 40-bit add
   5        shift and saturate, result written to the slot's registers (bias
            results are only shifted and saturated)
   6        bias only, add mu_k (19 bits), saturate and write x
   =======  ===================================================================

The four lanes of a group receive the same parameter word, so their a
operand registers in the pre-add stage of cycle 1 hold equal values. Each
lane keeps its own copy of them, and synthesis is told not to merge the
copies, because a single shared copy would drive the multipliers of all
four lanes and miss the clock at the slow corner. The copies add 1,135
registers to the unit (``make synth``).

A result is written to the slot's registers at the end of cycle 5, so an
operation that reads it can issue five cycles after the one that wrote it,
or four cycles after it through a bypass from the rounding stage to the
operand and initial term inputs. A slot's turns are two cycles apart. An
operation that reads the result of the slot's previous turn passes over its
turn, and one that reads the result of the turn before takes it from the
bypass. The group compares the b operand and initial term indices of each
operation with the results of the slot's last two turns. At NL = 8 the
program never reads a result of the previous turn, and smaller layer counts
lose a few turns per RE.

3.4 Storage
-----------

Every lane keeps, per slot, eight 36-bit words for c, w, v and z of its RE
(each overwrites the one before, in place), eight 32-bit words of mu and
eight 32-bit words of x. The slot registers of the 32 lanes hold 51,200
bits and are the largest part of the unit's area.

The accumulators are 40 bits per component, one per slot. Because the slots
reach the accumulator on alternate cycles, the two sums rotate through two
registers instead of being indexed. A sum that subtracts its products (T mu
and both substitutions) is held inverted, since ~(s - p) = ~s + p, so the
accumulator only adds, and the rounding stage inverts it back. A skipped
turn multiplies by a zero parameter word, which carries the slot's sum on.

A new batch is written into a slot's c and mu words in the cycle that the
slot's last operation reads them. A result of the batch before that lands
in the same cycle is dropped, because the bypass has already passed it on.
The x words of a batch are held until the output has sent them, and a
batch's first bias operation waits until the slot's x words are free. The x
words act as the reorder buffer, 16 entries of four REs.

4 Tasks and parameter sets
==========================

4.1 Dispatch
------------

A Solve token is accepted when the task queue and the token queue toward
``thm_dmp`` (two entries each) both have room, and it is offered on
``m_tok`` from the next cycle. The x of a task are sent only after its
token. ``thm_dmp`` takes a token only after the last x of the task before,
so the second token entry is needed to take the next task while the groups
still finish the task before. Otherwise the groups run dry at the end of
every feedback task. The task at the head of the queue fills a staging
buffer of one batch, from ``s_seg`` on the first pass, or from ``s_hhy``
(two REs a beat) and ``s_mu`` on the feedback pass. The buffer holds the
lanes' c words. A first-pass beat is stored as c_k = sat_18(shl(b~_k, 2 +
u_k)) with the layer exponents of the task's set, and a feedback beat as
b~_k 2^2, from which T mu forms its initial term. A full staging buffer is
given to the first group, in index order, whose current slot is idle or
issues its last operation in that cycle, and the batch receives the next tag
in a 6-bit sequence. At most 33 batches are in flight (two per slot and one
staged), so the tags never alias.

NRE is 12 NSYM, so every task has a whole number of batches and an even
number of REs, and ``s_hhy`` never ends a task with a half-used beat. The
unit counts the REs of a task from NRE.

4.2 Parameter sets
------------------

The unit holds ``SETS`` parameter sets (section 2), and the top uses 4. The
sets are flops, 80 words of 36 bits each, written through ``s_par``. Each
group reads one word a cycle for the slot in turn, so the store has eight
read ports.

Each set is held as two arrays, words 0 to 63 and words 64 to 79, so that
every read index spans its whole array. A write past word 79 is dropped.
The groups never read past word 79, and such an address would read words
64 to 79 again.

The layer exponents are read from bits 21 to 18 of words 28 to 35 where
they are stored. Each group has a port for u_k of its T mu row, and the
staging has one for the eight layers of the set of the task at the head of
the queue. The LDL unit sends the token only after the whole set is
written, so the staging never reads a set that is still being written.
The layer exponent must lie in -2 to 6, and the bound checker asserts it on
every write of words 28 to 35.

Each set counts the batches that have been dispatched and have not issued
their last operation. A set is released with one ``m_pfree`` pulse when its
task's last batch has been dispatched and that count is zero, in the order
0, 1 and on to ``SETS`` - 1, then 0 again, which holds back a short task's
release behind a longer one before it. The LDL unit chapter, section 4.5,
gives the reason for a fourth set.

4.3 Output
----------

The output finds the slot whose finished x holds the next tag and sends its
four REs on ``m_x``, one per cycle, with layers at or above NL set to zero.
It then frees the slot's x words. A batch that finishes early waits in its
slot, so tasks and REs leave in order.

5 Throughput
============

At NL = 8 every lane issues an operation every cycle in steady state, which
gives 72 / 32 = 2.25 cycles per RE on the first pass and 136 / 32 = 4.25 on
the feedback pass. For a mix of n1 first-pass and n2 feedback REs the lane
bound is (72 n1 + 136 n2) / 32 cycles per RE.

The unit testbench builds the unit with four parameter sets, as the top
does, and sends 96 tasks of 8 layers back to back, without input gaps or
output backpressure, with the parameter sets written one word a cycle ahead
of each token. It measures over the middle half of the output. The figures
measured by ``make run-sim-sub`` are listed in the table below. The first
two rows and the fourth fail the run when they are slower than the lane
bound.

.. table:: Throughput at NL = 8

   ========================================  =============  ===========  ==========
   Tasks                                     Cycles per RE  Lane bound   Lanes busy
   ========================================  =============  ===========  ==========
   First pass, 72 REs                        2.250          2.250        100.0%
   Feedback pass, 72 REs                     4.250          4.250        100.0%
   Both passes alternating, 72 REs           3.269          3.250        99.4%
   First pass, 36, 72 and 144 REs in turn    2.250          2.250        100.0%
   Both passes alternating, 36 to 144 REs    3.258          3.250        99.9%
   ========================================  =============  ===========  ==========

Task boundaries cost no turns. In a mix of passes, batches finish out of
order, and the 0.6% lost with 72-RE tasks is spent where a slot waits for
the single staging buffer, or where its next batch reaches the bias step
while its x words still wait behind an older feedback batch. Built with
three parameter sets, the last row gives 3.389 cycles per RE, 95.9% of the
bound (``make run-sets3-sub``). That loss comes from the parameter sets. A
feedback batch takes 272
cycles, and a set is released that long after its task's last dispatch. Two
36-RE tasks behind it do not cover that time and the 80-cycle write of the
next set. Smaller layer counts also lose the turns of section 3.3.

6 Whitening
===========

6.1 Whitening sets
------------------

On an IRC first-pass task the LDL unit factors the covariance R = L_R D_R
L_R^H into one of two whitening sets, and array B applies it to the task's
channel H. The 137 words of a set and the arithmetic of Whiten are given
in the arithmetic chapter, sections 10.4 and 10.5. Word 136 (k_x, xsh and
the covariance flag) is written last, and its write completes the set.

The sets are used in the order 0, 1, 0 and so on. The LDL unit writes a
set only while it holds a free one, and both are free after reset. Array B
pulses ``m_wfree`` once for each set it releases, in the same order, after
the last read of the set by the task's Whiten.

6.2 Task slots and inputs
-------------------------

Whiten takes the task's H columns on ``s_wh``, NL beats with ``last`` on
column NL - 1, and holds one task's H. Array A pulses ``s_wslot`` once for
each of its task slots that it gives to the next Whiten, in task order, and
array B counts these pulses. Whiten starts when its whitening set is
complete, its H has arrived and a slot is counted. Its X columns and
T~_w entries then leave on ``m_wx``, X first.

Each column arrives whole, so its column exponent hs_k (-4 to 11) is found
on its beat, from the bitwise OR of the magnitudes of its 32 components,
whose msb is that of the peak. A column with hs_k >= 0 is stored shifted
left by hs_k, which leaves its peak at bit 11, or at bit 12 where hs_k = 0
keeps a peak at bit 12, so every component keeps its 16 bits. A column
whose peak lies at bit 13 or above (hs_k of -2 to -4) is stored as it
arrived. hs_k is held beside the column in 5 bits.

When Whiten starts, the task's output exponent ex (0 to 3) is formed from
the lowest hs_k of its NL columns and limited to k_x. The task then keeps
k_w = k_x - ex, which leaves on ``m_wx_xexp`` and sets N0~_w, and the
output shift xsh + ex.

6.3 Program
-----------

Whiten runs one operation on every column of H at once. Group g holds
column g for g < NL, and its four lanes form four rows of the column in
lock-step. The group sends each lane the same b operand (the word of the
column that the step reads) and a parameter word of the lane's own row.
The steps are listed in the table below, with the cycles that each takes
from a group.

.. table:: Whiten steps

   ===========  ==========================  ==============================  ==========
   Step         Lanes                       a, b                            Cycles
   ===========  ==========================  ==============================  ==========
   Forward      rows 1 to 4, 5 to 8, 9 to   LR_ij, w_j                      39
                12 and 13 to 15, terms j
                ascending
   Scaling      rows 4q to 4q + 3           dmR_j, the lane's own w_j       4
   Back         rows 14 to 11, 10 to 7,     conj(LR_ji), z_j                39
                6 to 3 and 2 to 0, terms j
                descending
   Gram         T_w,ij for i = 4p to        conj(H_ni), X~_nj               16 or 32
                4p + 3 in group j, n = 0
                to 15
   ===========  ==========================  ==============================  ==========

The whitening set is held in four banks (``thm_ram_1r1w``, 128 words of 36
bits each), with L_R,ij in bank (i + j) mod 4 and dmR_j in bank j mod 4,
so that the four words of an operation come from four banks in one cycle.
The column words are held in an X store of 16 rows by 8 columns of 36 bits
in flops, because each operation reads five rows and the last step of an
operation writes up to four. It is loaded from the shifted H when Whiten
starts, which gives w_0 and the initial terms of the forward step, and
each result overwrites its row, as in section 3.4. For a column with hs_k <
0 the load writes w_0 = rnd(H_0k, -hs_k) into row 0 and leaves H in rows 1
to 15. The forward step gives the lanes of its group H_ik 2^(hs_k + 4) + 8
as the initial word of row i, and they take it at a shift of 6 instead of
10, which gives shl(H_ik, 10 + hs_k) and the rounding constant 2^9
exactly.

The first pass of the Gram step rounds each row to X~ as it reads it and
writes X~ back, column k by q_k = xsh + hs_k + ex, or shifted left by -q_k
(at most 4) where q_k is negative. A shift past 18 is applied as 18, which
rounds every 18-bit z to zero as any larger shift does. The Gram step
shifts its a operand back by the left shift of its column, which is exact,
so T_w is formed from H. The
exact Gram sums are held in a store of 36 entries of 80 bits, one for
each entry of the upper triangle, until the normalization.

An operation that reads a row waits until six cycles after the operation
that wrote it, because Whiten has no bypass. The forward and back steps
are therefore set by the latency of their last row, not by their
operation count.

6.4 Priority
------------

Once started, a Whiten operation takes the turn of every group that it
uses, and the slot in turn passes over it as on a hazard (section 3.3).
Solve takes every cycle that Whiten leaves. Groups at or above NL,
and groups below 4p in Gram pass p, are not taken. A Whiten operation has
its own accumulator in each lane, and the slot's sum is carried on in the
cycle that it takes. Each lane counts in ``m_perf_lanes`` only where its
operation contributes to the result.

6.5 Output and rate
-------------------

After the Gram step the unit forms s_w from the diagonal, one entry a
cycle, and sends the X~ columns on ``m_wx``. The next Whiten may start
after the last column, because the X store is then free. The T~_w entries
follow from the Gram store while it runs, and its own Gram step waits
until the last of them has been sent. A flagged set skips the four steps
and gives the outputs of the arithmetic chapter, section 10.6.

The unit testbench sends 24 IRC first-pass tasks of 72 REs at 8 layers, a
Whiten and a first-pass Solve for each, without gaps or backpressure, and
measures the period over the middle half. ``make run-sim-sub`` gives 271.0
cycles per task, below array A's 288. The lane work of the task is 244
cycles. A Whiten operation takes a whole group, and the lanes that it
leaves idle (rows of a block past their last term, Gram rows below the
diagonal) cost about 24 cycles more, which sets a floor of about 268.

6.6 Cost
--------

Synthesis of the unit with four parameter sets gives the figures in the
table below, beside those of the unit without Whiten (``make synth``). The
last three columns were measured with ``make synth-unit-thm_sub`` on the
unit just before the layer and column exponents, on the unit whose column
exponents shift up only, and on the present unit. The registers that
Whiten adds are mostly the X store (4,608), the Gram store (2,880), the H
buffer (4,096) and each lane's Whiten stages and accumulator. The
saturation flags of the lanes are registered before they are counted. The
exponents add 6,430 cells and 216 registers, for the nine-way shift select
of each lane's rounding, the wider staging words and Whiten's column shift.

.. table:: Synthesis of thm_sub

   ==============================  ===========  ===========  ===========  ===========
   Figure                          Without      Before the   Column       Present
                                   Whiten       exponents    exponents
                                                             up only
   ==============================  ===========  ===========  ===========  ===========
   Cells                           495,107      608,583      615,013      629,151
   Registers                       94,313       116,098      116,314      116,393
   Area (um^2)                     71,788       89,059       90,107       91,384
   Slack by ideal wires            +573 ps      +654 ps      +279 ps      +334 ps
   Period by layout estimate       1,266 ps     1,487 ps     1,558 ps     1,543 ps
   ==============================  ===========  ===========  ===========  ===========

The column exponents that shift down as well as up add 14,138 cells (2.3%)
and 1,276 um^2 (1.4%). They widen each column's exponent to 5 bits and add
the output exponent, four more bits to the shifter of the X~ rounding, the
scaled initial words of the forward step and a second initial term in each
lane.

The slack by ideal wires is set by Whiten's H input. A column takes its
magnitudes, their OR, the column exponent and the shift in the cycle of its
beat, after the input budget of 40% of the period. The latest path of the
layout estimate runs from the T~_w entry index to Whiten's output word. The
layout has not been run on the present unit.
