.. ===========================================================================
.. unit_dmp.rst : max-log demapper
.. ===========================================================================

==========================
Max-log demapper (thm_dmp)
==========================

1 Design
========

The demapper turns the equalized symbols x of a task into LLR bytes. It
takes the Solve token of a task from array B, derives two per-layer terms
from the token's SINR and the layer's modulation, and then demaps four layer
symbols a cycle. Each layer symbol is split into its in-phase and quadrature
axis. An axis is a Gray-mapped PAM of up to 16 levels, and its bits are
demapped by an exhaustive max-log search over those levels, with the prior
LLRs of the axis's bits added to each level's metric on the feedback pass.
The same datapath serves both passes. On the first pass every prior is zero.

Eight multipliers (one per axis of the four layer symbols in flight) form
the product of x and the layer's amplitude term. Each is built as two
partial products, one per byte of its second operand, which are summed in
the next stage. At the start of each task the same multipliers form the
per-layer terms in two cycles. The rest of the datapath is adders,
comparators and multiplexers.

The Solve token is forwarded to ``thm_pack`` ahead of the task's LLRs, and
the LLRs leave in output order, one group of up to four layer symbols of one
RE per beat.

On a precoder task the same eight multipliers normalize the precoder
weights of one PRB in a buffer of two PRBs, and the demapper runs one PRB
behind array B (section 7).

The unit is built from the modules in the table below.

.. table:: Modules of thm_dmp

   ========================  ============================================================
   Module                    Function
   ========================  ============================================================
   ``thm_dmp``               task control, prior window, group control, packing, output
                             queues and the held token
   ``thm_dmp_term``          operands, products and rounding of the per-layer terms and
                             of the scaled symbols, with the per-layer term registers
   ``thm_dmp_slot``          max-log search for one layer symbol (four instances)
   ``thm_map_unpack``        byte window over the prior stream
   ``thm_dmp_norm``          precoder normalization: squares, inverse square roots,
                             column powers and weights
   ``thm_dmp_rows``          precoder buffer and the readout of its rows
   ``thm_dmp_rsqrt_table``   seed table of the inverse square root (generated)
   ``thm_dmp_root_table``    sqrt(NL) of the total normalization (generated)
   ``thm_ldl_db_table``      the LDL unit's dB table, a second instance
   ========================  ============================================================

2 Ports
=======

The ports besides ``clk`` and ``rst_n`` are listed in the table below.

.. table:: Ports of thm_dmp

   ==================  =====  =====  ==================================================
   Signal              Dir    Width  Description
   ==================  =====  =====  ==================================================
   ``s_tok_valid``     in     1      Solve token from ``thm_sub``
   ``s_tok_ready``     out    1
   ``s_tok_data``      in     526    Solve token (``THM_SK_*`` fields)
   ``s_x_valid``       in     1      x of one RE from ``thm_sub``
   ``s_x_ready``       out    1
   ``s_x_data``        in     256    layer l in bits 32l + 31 to 32l, in-phase low
   ``s_pri_valid``     in     1      PRI2 beats, DMA reader 5, feedback tasks only
   ``s_pri_ready``     out    1
   ``s_pri_data``      in     512    64 prior bytes, byte b in bits 8b + 7 to 8b
   ``s_pri_err``       in     1      ignored (the DMA has already zeroed the beat)
   ``s_pri_last``      in     1      final beat of the task's read command
   ``m_tok_valid``     out    1      Solve token to ``thm_pack``
   ``m_tok_ready``     in     1
   ``m_tok_data``      out    526    the token as received
   ``m_llr_valid``     out    1      LLR beat to ``thm_pack``
   ``m_llr_ready``     in     1
   ``m_llr_data``      out    256    ``m_llr_cnt`` LLR bytes from byte 0, others zero
   ``m_llr_cnt``       out    6      1 to 32
   ``m_llr_last``      out    1      final beat of the task
   ``m_llr_sat``       out    16     the task's saturation count, valid with ``last``
   ``m_perf_mul``      out    4      multipliers busy in the previous cycle
   ==================  =====  =====  ==================================================

3 Arithmetic
============

Every value below is an integer. rnd, shl and sat are those of the
arithmetic chapter, section 2. No intermediate value is saturated or
truncated. The widths given are those of the RTL, and they always hold the
exact value.

3.1 Constellation
-----------------

For a layer of modulation order Qm the axis has K = Qm / 2 bits. The
in-phase axis carries bits b(0), b(2), ... b(Qm - 2) as axis bits c_0 to
c_(K-1), and the quadrature axis carries b(1), b(3), ... b(Qm - 1) in the
same way. With s_j = 1 - 2 c_j, the level of an axis in units of the
constellation's minimum half-distance is that of 3GPP TS 38.211, section
5.1:

* l = s_0 for K = 1
* l = s_0 (2 - s_1) for K = 2
* l = s_0 (4 - s_1 (2 - s_2)) for K = 3
* l = s_0 (8 - s_1 (4 - s_2 (2 - s_3))) for K = 4

The axis value is l / sqrt(N), with N = 2, 10, 42 and 170 for QPSK, 16-QAM,
64-QAM and 256-QAM. Two constants per modulation stand in for 1 / sqrt(N)
and 1 / N, as listed in the table below.

.. table:: Constellation constants

   ==========  ====  ===================================  ====================================
   Modulation  N     Aq = rnd of 2^16 / sqrt(N), u0.16    A2q = rnd of 2^20 / N, u0.20
   ==========  ====  ===================================  ====================================
   QPSK        2     46341                                524288
   16-QAM      10    20724                                104858
   64-QAM      42    10112                                24966
   256-QAM     170   5026                                 6168
   ==========  ====  ===================================  ====================================

3.2 Per-layer terms
-------------------

For each layer l below NL the token gives the SINR mantissa M (u1.15, an
integer of 0 or 32,768 to 65,535) and the signed exponent e, SINR = M
2^(e - 15). The demapper forms, once per task:

* ec = min(e, 12), and Mc = 65,535 where e is above 12 and M is not zero,
  else Mc = M. The SINR used for demapping, Mc 2^(ec - 15), is then the
  SINR limited to 65,535 2^-3 (just below 2^13, 39.1 dB), and it never
  falls as the SINR rises.
* a = rnd(Mc Aq, 14), the SINR mantissa times the amplitude, an 18-bit
  unsigned value.
* g = rnd(Mc A2q, 23 - ec), SINR / N in units of 2^-12 nat, at most 24
  bits.

Since ec is at most 12, both roundings shift right. A large negative ec
gives g = 0, as the definition of rnd implies.

3.3 Axis metric
---------------

For an axis with component X of x (s2.13, a signed 16-bit integer) the
demapper forms

* p = rnd(a X, 18 - ec), a signed value of at most 28 bits.

For every combination c = (c_0, ... c_(K-1)) of the axis's bits, with level
l(c) from section 3.1, the metric is

  mu(c) = 2 l(c) p - l(c)^2 g + 512 (sum over j < K of s_j P_j),

where P_j is the prior byte of axis bit j as a signed integer (-128 to 127),
and P_j = 0 on the first pass. The metric is in units of 2^-12 nat. Its
first two terms equal 4096 SINR (x^2 - (x - l / sqrt(N))^2), the Gaussian
metric with the common x^2 removed, and its last term is 4096 times half
the sum of the signed prior LLRs (lambda_j = P_j / 4), the usual max-log
prior term.

Every magnitude of mu(c) is below 2^29, so 30 signed bits hold it exactly.

3.4 LLR and saturation
----------------------

For each axis bit j:

1. The posterior Lp_j is the max of mu(c) over the c with c_j = 0, minus
   the max of mu(c) over the c with c_j = 1. Every max is exact.
2. The extrinsic value is E_j = Lp_j - 1024 P_j. This removes the bit's own
   prior and leaves the max-log LLR with the priors of the other bits of
   the axis.
3. E_j is rounded to the output LSB of 1/4, o_j = rnd(E_j, 10).
4. LLR_j is o_j limited to -127 to 127. Each LLR with o_j outside that
   range adds one to the task's saturation count.

The byte written for b(2j) is the in-phase LLR_j, and for b(2j + 1) the
quadrature LLR_j.

Without priors the result is the exact max-log LLR. It is SINR times a
difference of two squared distances, the smallest from x to a level whose
bit is one minus the smallest from x to a level whose bit is zero, and for
Gray PAM it is piecewise linear in x. The search form is the definition for
both passes, and the model needs no separate closed form. The resolution of
2^-12 nat keeps the rounding of p and g below a tenth of the output LSB for
every level, even for 256-QAM at low SINR.

The saturation count of a task is the number of saturated LLRs over all its
REs and layers. At most 144 x 64 = 9,216 LLRs exist in a task, so the 16-bit
count does not wrap.

3.5 Flagged segments
--------------------

When the token's FLAG is set, every LLR of the task is zero and the task's
saturation count is zero. The task still consumes all of its x beats and,
on the feedback pass, all of its prior beats.

4 Streams
=========

4.1 Input
---------

The demapper accepts a Solve token only after the last x of the previous
task has entered its datapath and the previous token has left on
``m_tok``. The per-layer terms of layers 0 to 3 are formed from the token
while it is offered, one cycle before it is taken, which the handshake rule
of the microarchitecture chapter, section 2.1, allows. The demapper then
takes the task's NRE x beats in RE order. Layers at or above NL are
ignored.

On a feedback task (PASS = 1) it also reads the task's prior bytes from
``s_pri``. The bytes follow the LLR buffer layout (per RE, per layer in
index order, Qm bytes of the layer, byte i of the layer for b(i)). The first
beat of the task starts at the 64-byte aligned address below the task's
LLRA, so the first LLRA[5:0] bytes of that beat are skipped, and the bytes
after the task's last prior byte in its final beat are discarded. The beat
marked ``last`` is the final beat of the task, and the next beat belongs to
the next feedback task. ``s_pri_err`` is not used, because the DMA delivers
such a beat as zeros and reports the failed read to the sequencer itself.

4.2 Output
----------

Each RE is demapped in groups of up to four layers, layers 0 to 3 and then
layers 4 to 7, so an RE with NL up to 4 takes one group and otherwise two.
Each group gives one ``m_llr`` beat that holds the LLR bytes of its layers
packed in output order from byte 0. ``m_llr_cnt`` is the sum of Qm over the
group's layers, and the unused bytes are zero. ``m_llr_last`` is set on the
task's final beat, with the task's saturation count on ``m_llr_sat``.
``m_llr_sat`` is zero on other beats.

The Solve token of a task is offered on ``m_tok`` once the previous task's
final LLR beat has been accepted, and the task's first LLR beat is offered
only after its token has been accepted. The token of a precoder task is
also held until its PRB's results are in it (section 7.4). ``thm_pack`` therefore sees a
strict alternation of one token and that task's beats.

5 Throughput and latency
========================

The datapath takes one group each cycle, which is four layer symbols a
cycle on both passes. An RE of eight layers takes two cycles and an RE of
up to four layers one cycle. Between the last group of one task and the
first group of the next, five cycles form the per-layer terms of the next
task. The cycle in which a token leaves on ``m_tok`` costs nothing, because
it falls before the first group of its task reaches the output FIFO. A
72-RE task of eight layers thus takes 149 cycles when its inputs wait and
its outputs are ready, against 162 at array B's first-pass rate of one RE
every 2.25 cycles and 306 at its feedback rate. No test measures this rate.

A group reaches the output FIFO 11 cycles after it enters the datapath. The
FIFO holds 12 beats, and a group enters the datapath only while the FIFO
has room for every group in flight. Back-pressure on ``m_llr`` therefore
stops the issue of groups and never stalls the pipeline itself.

6 Performance count
===================

``m_perf_mul`` is the number of the eight multipliers that formed a product
for a valid layer in the previous cycle. Each layer of the group in the
multiply stage counts two, and so does each layer below NL while the
per-layer terms are formed. Products for layers at or above NL, idle cycles
and the groups of flagged tasks count zero. The output is registered. The
unit testbench checks the sum of ``m_perf_mul`` over its full run against
this rule.

On a precoder task every product of the normalization counts one, and the
per-layer terms of its token count zero. A
PRB with FLAG or ERR in its token forms no product. Any other PRB counts
32 NL squares, and unless it is flagged by ZNORM also NL dB products, 3 NL
(NORM = 0) or 4 (NORM = 1) products of the inverse square root and 32 NL
weight products.

7 Precoder normalization
========================

7.1 Structure
-------------

A precoder task (PREC set in the token) carries the 16 rows x_m of one PRB,
one per antenna. ``thm_dmp_norm`` takes the task at its token and runs the
steps of the arithmetic chapter, sections 11.5 to 11.9, on the demapper's
eight multipliers, which form every product in the shape of section 11.10
of that chapter. The steps of one PRB are listed in the table below. The
slot datapath, the prior window and the per-layer terms are not used.

.. table:: Steps of a precoder PRB

   ========  ===============================================================
   Step      Work
   ========  ===============================================================
   Arrive    takes the 16 x beats, writes each row into the buffer and
             issues its squares, one group of four layers a cycle. Each
             product lands three cycles after its issue, the pair of a
             layer is added in the next cycle, and the pair is subtracted
             from the layer's sum P_k in the cycle after.
   Check     sets ZNORM when a P_k of a layer below NL is below 2^12, and
             finds F, the largest f_k
   Walk      passes each P_k, and then the total P under NORM = 1, through
             one normalizer a cycle: the leading one, M and the table seed
             Y, and the dB mantissa, its table entry and exponent
   Schedule  issues the dB products, then M Y, E Y, Y D and under NORM = 1
             y C_NL, at fixed cycles (section 7.3), each for every layer at
             once, and forms g_k and h_k
   Weights   reads each half row back, scales it, saturates it and writes
             it in place, counting WSAT
   Done      writes FLAG, ZNORM, WSAT and DB into the held token, which
             then leaves on ``m_tok``
   ========  ===============================================================

After the token has been accepted, ``thm_dmp_rows`` reads the PRB's 16
rows out of the buffer into the output FIFO, one ``m_llr`` beat per
antenna with ``m_llr_cnt`` = 4 NL. The 16th beat carries ``last`` and
WSAT on ``m_llr_sat``. The next task's token can be taken as soon as this
token has left, so the next PRB arrives while the rows of this one leave.

7.2 Buffer
----------

The buffer holds two PRBs in a ``thm_ram_1r1w`` of 64 words of 128 bits,
one half row (four layers) a word at the address {half, m, group}. It is
built from two 64x64 register files when ``THM_RAM_MACROS`` is defined.
The rules of the buffer are listed below, and the bound checkers assert
each of them.

* Arrival and weights write only the half of the PRB being normalized.
  The upper group of a row at NL > 4 is written in the cycle after the
  take, from the held x.
* A half is handed to the readout when its token leaves and is not
  written again until its 16th row has left.
* The readout reads rows 0 to 15 in order, each once. A row takes an
  output FIFO credit with its lower group, and its upper group is read in
  the next cycle.
* The weights read the buffer only while no rows are being read out.

A PRB with FLAG or ERR in its token writes nothing into the buffer, and
the rows of any flagged PRB leave as zeros without regard to the buffer.

7.3 Timing
----------

A row is taken every cycle at NL <= 4 and every second cycle at NL > 4,
while its squares are issued. The walk takes NL + 2 cycles (NL + 4 under
NORM = 1). The schedule counts cycles from 0 at its start. The products
issued and the cycle in which each lands are listed in the table below.

.. table:: Schedule of the inverse square root and dB products

   ===========  =====  ======  ===========================================
   Product      Issue  Lands   Result
   ===========  =====  ======  ===========================================
   dB octave    0      3       DB_k
   M Y          1      4       E
   E Y          5      8       D
   Y D          9      12      y, the gain under NORM = 0
   y C_NL       13     16      g under NORM = 1
   ===========  =====  ======  ===========================================

The weights then take 16 reads at NL <= 4 and 32 at NL > 4, one a cycle,
and the last lands 6 cycles after its read. The next token is taken two
cycles after the token has left, without the wait for the per-layer terms
of section 5. The rows leave one a cycle at NL <= 4 and one every second
cycle at NL > 4, while the next PRB arrives. At NL = 8 a PRB thus takes
about 109 cycles when its inputs wait and its outputs are ready.
``make rate-dmp`` measures 108.5 cycles a PRB over 24 PRBs at NL = 8 and
fails above 160, the LDL unit's interval at NL = 8, which bounds a run of
precoder tasks.

Groups of a later task are not issued while rows are read out, so they
reach the output FIFO behind the last row.

7.4 Flags
---------

FLAG of the outgoing token is set when the LDL unit set it, when ERR is
set or when ZNORM is set. A PRB with FLAG or ERR in its token takes its
16 rows without products and skips to Done. A PRB flagged by ZNORM skips
from Check to Done. A flagged PRB leaves zero rows, zero DB and zero WSAT.

7.5 Ports of thm_dmp_norm
-------------------------

The ports of ``thm_dmp_norm`` besides ``clk`` and ``rst_n`` are listed in
the table below.

.. table:: Ports of thm_dmp_norm

   ================  =====  =====  ================================================
   Signal            Dir    Width  Description
   ================  =====  =====  ================================================
   ``start``         in     1      a precoder token is taken
   ``start_nl``      in     4      NL of the token
   ``start_norm``    in     1      NORM of the token
   ``start_dead``    in     1      FLAG or ERR of the token
   ``start_exp``     in     64     SINRE of the token, f_k at 8k
   ``s_x_*``         in     256    the task's x beats (``valid``, ``ready``)
   ``x_last``        out    1      the 16th x is taken
   ``mul_issue``     out    1      a product is issued in this cycle
   ``mul_opa``       out    144    unsigned operand per multiplier, 18 bits
   ``mul_opb``       out    128    signed operand per multiplier, 16 bits
   ``mul_shift``     out    48     rounding shift of a weight product, 6 bits
   ``mul_lanes``     out    8      multipliers that count in ``m_perf_mul``
   ``mul_exact``     in     288    exact products, three cycles after issue
   ``mul_round``     in     224    rounded products, four cycles after issue
   ``done``          out    1      the results are formed (one cycle)
   ``res_flag``      out    1      FLAG of the PRB
   ``res_znorm``     out    1      ZNORM
   ``res_wsat``      out    16     WSAT
   ``res_db``        out    128    column powers, DB_k at 16k, s7.8
   ``tok_leave``     in     1      the held precoder token is accepted
   ``credit_ok``     in     1      the output FIFO has room for a row
   ``row_issue``     out    1      a row takes its credit
   ``row_busy``      out    1      rows are being read out
   ``m_*``           out           a row: ``valid``, ``data`` (256), ``cnt``
                                   (6), ``last`` and ``sat`` (16)
   ================  =====  =====  ================================================

