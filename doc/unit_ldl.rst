.. ===========================================================================
.. unit_ldl.rst : LDL unit, arithmetic and structure
.. ===========================================================================

===================
Thyme-MMSE LDL unit
===================

1 Function
==========

``thm_ldl`` receives the normalized Gram matrix T~, N0~ and the block
exponent of each task from array A, and on a feedback task the segment
variances from the mapper. It forms A = T~ + N0~ Cx^-1, factors it as
A = L D L^H, computes the diagonal of A^-1 from L^-1 and D^-1, and derives
the bias correction and the post-equalization SINR of every layer. It writes
the task's parameter set into array B and sends the Solve token.

2 Arithmetic
============

2.1 Conventions
---------------

The notation (rnd, shl, sat_w, usat_w, msb) is that of the arithmetic
chapter, section 2. Every quantity below is an integer. Its format gives
the implied binary point, and the text gives the operations on the
integers. Indices run over 0 to NL - 1, and j < i for an entry of L.

The working word W is s9.19 in 29 bits, sized by the error budget of the
arithmetic chapter, section 9. Unless stated otherwise, an entry of A, t, d,
L or V is a W word per component.

A product of two complex W words is exact:

* cmul(a, b) = (a_re b_re - a_im b_im) + j (a_re b_im + a_im b_re)
* cmulc(a, b) = cmul(a, conj(b))

Every sum of products below is formed exactly, with its initial term
scaled to the products' binary point, and rounded once. The order of the
terms is therefore free.

recip(X) is the reciprocal of the arithmetic chapter, section 6. It returns
(r, e) with e = msb(X) and 1 / X close to r 2^(-18-e).

2.2 Inputs
----------

The inputs of a task are the upper triangle T~_ij (i <= j) in s1.22, N0~ in
u1.22 (24 bits), the block exponent and, on a feedback task, the variance
X_k of each layer in u2.14. A variance of zero is replaced by the integer 1
(2^-14). T~ enters W once, as Tw_ij = sat_21(rnd(T~_ij, 3)) per component
(s1.19).

2.3 Matrix A
------------

The prior term p_k of layer k is u4.19 in 23 bits:

* on the first pass, p_k = rnd(N0~, 3)
* on the feedback pass, (r_k, e_k) = recip(X_k) and p_k = min(rnd(N0~ r_k,
  7 + e_k), 2^23 - 1)

p_k is N0~ / sigma_k^2 limited to just below 16. A layer whose prior term
reaches the limit is equalized as if its variance were N0~ / 16, which
keeps its beta large enough for the resolution of S_k (arithmetic chapter,
section 9). Because beta and the SINR below use the same p_k, x stays
unbiased. The first-pass term is at most 2 and never reaches the limit.

The entries of A are:

* a_kk = Tw_kk + p_k (real)
* a_ij = conj(Tw_ji) for i > j

2.4 Factorization
-----------------

The factorization follows Algorithm 1 of "Efficient VLSI Architectures for
Matrix Inversion in Soft-Input Soft-Output MMSE MIMO Detectors" (section
III), with t_ij = l_ij d_j. For j = 0 to NL - 1, in order:

1. d_j = sat_29(rnd(shl(a_jj, 19) - sum over k < j of Re(cmulc(t_jk,
   l_jk)), 19)). The real part alone is formed.
2. (r_j, e_j) = recip(max(d_j, 256)).
3. t_ij = sat_29(rnd(shl(a_ij, 19) - sum over k < j of cmulc(t_ik, l_jk),
   19)) per component for i > j.
4. l_ij = sat_29(rnd(t_ij r_j, e_j - 1)) per component for i > j.

1 / d_j is close to r_j 2^(1 - e_j). A pivot below the threshold of section
2.6, including a pivot of zero or below, flags the segment and is raised to
the threshold before its reciprocal is formed. Every pivot therefore has
e_j >= 8, the shift of step 4 is at least 7, and emin - 2 in section 2.7 is
at least 6. The l, dm and tail terms of a flagged segment are formed with
these values and then discarded, and the task hands off as any other.

2.5 Inverse of L
----------------

V = L^-1 is unit lower triangular. For k = 0 to NL - 2 and i = k + 1 to
NL - 1, in order of i:

* v_ik = sat_29(rnd(-shl(l_ik, 19) - sum over m = k + 1 to i - 1 of
  cmul(l_im, v_mk), 19)).

The D^-1 mantissas share the task exponent emin = min over j of e_j:

* dm_j = rnd(r_j, e_j - emin), u0.18
* eD = 19 - emin, and 1 / d_j is close to dm_j 2^(-18) 2^eD

The diagonal of A^-1 = V^H D^-1 V is formed without A^-1:

* q_ik = rnd(v_ik,re^2 + v_ik,im^2, 19) for i > k
* S_k = rnd(shl(dm_k, 19) + sum over i > k of q_ik dm_i, 18)

S_k is u9.19 in 28 bits and (A^-1)_kk = S_k 2^(-19) 2^eD.

2.6 Pivot threshold and flag
----------------------------

The pivot threshold is 2^-11, the integer 256 in W. A segment is flagged
when any of these holds:

* d_j < 256 for some j, which catches a rounding residue of either sign
  together with a negative or zero pivot
* rnd(l_ij, 7) lies outside -2^17 to 2^17 - 1 in either component, where L
  would saturate its s5.12 output
* the rounded sum of step 3 of section 2.4 or of section 2.5 lies outside
  the 29-bit range in either component
* q_ik >= 2^28 or S_k >= 2^28

On the first pass with two identical channel columns, the exact pivot d_1 is
close to 2 N0~, which is below the threshold from about 39.1 dB (T_kk / N0)
up. The computed d_1 can exceed the exact value by up to about 64 LSB,
because the error of the reciprocal r_0 passes into l_10. The pair is
flagged for every T~_11 from 40.5 dB up, where no computed d_1 exceeds 252.
Between these levels a pair can stay unflagged and is then processed as an
ordinary segment. For example, T~_00 = T~_01 = T~_11 = 8,388,032 with N0~ =
838 (40.004 dB) gives d_1 = 273 against an exact 210, and the segment is not
flagged.

A flagged segment stops using its intermediate values and outputs the
values of the table below.

.. table:: Output of a flagged segment

   ==================  =========================================
   Output              Value
   ==================  =========================================
   parameter words     0 at every address 0 to 79
   SINRM, SINRE, DB    0 for every layer
   FLAG                1
   PSET, BEXP, task    as for an unflagged segment
   ==================  =========================================

With every word zero, array B outputs x = mu, and the demapper writes the
segment's LLRs as zero.

2.7 Bias and SINR
-----------------

For each layer k < NL of an unflagged segment, with the common scale 2^-s
cancelled, beta_k = 1 - p_k (A^-1)_kk and SINR_k = beta_k / (N0~
(A^-1)_kk). They are formed as follows:

1. beta_k = 2^21 - rnd(p_k S_k, emin - 2), s1.21 (the product is exact, the
   shift is at least 6).
2. If beta_k < 2^5 (beta below 2^-16) the layer is clamped: gm_k = 0, sh_k
   = 0, SINRM = 0, SINRE = 0 and DB = -32768 (-128 dB). Its x equals mu,
   and its LLRs are zero. Steps 3 to 6 apply to the other layers. The
   reciprocals and products of steps 3 to 5 are still issued for a clamped
   layer and their results are discarded, so the unit's busy count does not
   depend on the clamp.
3. (rb, eb) = recip(beta_k) and h = eb - 2 - eD. If h >= 0 then gm_k = rb
   and sh_k = h, else gm_k = 2^18 - 1 and sh_k = 0.
4. den_k = N0~ S_k, exact (52 bits). If den_k = 0 the SINR is clamped as in
   step 6.
5. (rd, ed) = recip(den_k), P = beta_k rd, n = msb(P) and m' = rnd(P, n -
   15). If m' = 2^16 then m = 2^15 and n is incremented, else m = m'. The
   exponent is e = n + emin - 17 - ed.
6. If den_k = 0 or e >= 20, then m = 2^15 and e = 20 (SINR 2^20, about 60.2
   dB).

Step 3 makes array B's step 5 give x_k = z_k / beta_k in s2.13, with z in
s3.14 scaled by 2^-eD. The clamp in step 3 limits the gain for a small beta
together with a small pivot.

2.8 SINR in dB
--------------

For a nonzero SINR = m 2^(e-15) the dB value is

* DB = sat_16(rnd(197283 e + G(i), 8)), s7.8,

where i is bits 14 to 9 of m, 197283 = round(2^16 10 log10 2), and G is a
table of 64 entries, G(i) = round(2^16 10 log10(1 + (i + 0.5) / 64)). The
table is generated by ``scripts/gen_recip_table.py`` with the reciprocal
table. The error against 10 log10 SINR is below 0.04 dB.

2.9 Parameter set
-----------------

The words of the parameter set (arithmetic chapter, section 7) of an
unflagged segment are listed in the table below. Every word of a layer at
or above NL, and every bit not listed, is zero.

.. table:: Parameter set values

   ==========  ========================================================
   Word        Value
   ==========  ========================================================
   L_ij        sat_18(rnd(l_ij, 7)) per component, s5.12
   dm_j        dm_j of section 2.5, u0.18
   gm_k, sh_k  section 2.7, step 3
   T_ij        sat_18(rnd(Tw_ij, 3)) per component, s1.16, both passes
   ==========  ========================================================

2.10 Solve token
----------------

The Solve token holds the task token unchanged and the fields of the table
below.

.. table:: Solve token values

   ======  ================================================================
   Field   Value
   ======  ================================================================
   PSET    set written for the task
   FLAG    section 2.6
   SINRM   m of section 2.7 per layer, 0 for a clamped layer and a layer
           at or above NL
   SINRE   e of section 2.7 per layer, signed, 0 where SINRM is 0
   DB      section 2.8 per layer, -32768 for a layer clamped on beta, 0 for
           a layer at or above NL
   BEXP    block exponent of the Gram transfer
   ======  ================================================================

2.11 Precision
--------------

The model's own check (``dv/model/selfcheck.py``, run by ``make
model-check``) compares 300 random unflagged tasks of 1 to 8 layers, at 0 to
40 dB and with both passes, against double precision with the same p_k. The
largest errors it reports are listed in the table below.

.. table:: LDL terms against double precision

   ==========================  ==============
   Term                        Largest error
   ==========================  ==============
   reported SINR               0.0008 dB
   beta                        4.6 10^-5
   ==========================  ==============

The error comes mostly from the cancellation in beta = 1 - p_k (A^-1)_kk,
whose absolute error grows with p_k (A^-1)_kk, so it is largest for a
layer with a small pivot. The accuracy run of the arithmetic chapter,
section 9, covers the whole detector.

3 Ports
=======

The unit has one parameter, ``SETS``, the number of parameter sets in array
B (3 or 4, default 3). The ports of ``thm_ldl`` besides ``clk`` and
``rst_n`` are listed in the table below. The streams follow the handshake
rule of the microarchitecture chapter, section 2.1.

.. table:: Ports

   ==================  =====  ===  ==========================================================
   Port                Width  Dir  Function
   ==================  =====  ===  ==========================================================
   ``s_gram_valid``    1      in   Gram entry valid
   ``s_gram_ready``    1      out  Gram entry accepted
   ``s_gram_data``     48     in   T~ entry, in-phase in [23:0], quadrature in [47:24]
   ``s_gram_last``     1      in   last entry of the task
   ``s_gram_tok``      196    in   task token, stable for the transfer
   ``s_gram_n0``       24     in   N0~, stable for the transfer
   ``s_gram_bexp``     6      in   block exponent, stable for the transfer
   ``s_var_valid``     1      in   variance beat valid, feedback tasks only
   ``s_var_ready``     1      out  variance beat accepted
   ``s_var_data``      128    in   u2.14 variance of layer l in [16l+15:16l]
   ``m_par_we``        1      out  parameter word write
   ``m_par_set``       2      out  parameter set
   ``m_par_addr``      7      out  word address, 0 to 79
   ``m_par_data``      36     out  word
   ``s_pfree``         1      in   pulse, array B released its oldest set
   ``m_tok_valid``     1      out  Solve token valid
   ``m_tok_ready``     1      in   Solve token accepted
   ``m_tok_data``      525    out  Solve token
   ``m_perf_mul``      4      out  multipliers taken by the beats and the reciprocal request
                                   of the cycle before, 0 to 8
   ==================  =====  ===  ==========================================================

4 Structure
===========

4.1 Modules
-----------

The module files are listed in the table below.

.. table:: Modules

   ========================  =============================================================
   Module                    Contents
   ========================  =============================================================
   ``thm_ldl``               tail context, hand-off, lanes and multiplier activity
   ``thm_ldl_input``         Gram and variance input, factor task registers
   ``thm_ldl_fprog``         factor program
   ``thm_ldl_iprog``         inverse program (V and q)
   ``thm_ldl_tprog``         tail program (S, beta, den and P)
   ``thm_ldl_issue``         operand readiness, lane choice and lane state
   ``thm_ldl_store``         factor and tail stores, operand choice between them
   ``thm_ldl_factor_store``  T~, variances, p, pivot and variance reciprocals, t, l, V
                             and q, their valid bits, operands and write-back
   ``thm_ldl_tail_store``    copies of p and q, dm, S, beta, den and P, the beta and den
                             reciprocals, valid bits, operands and write-back
   ``thm_ldl_retire``        lane results decoded into valid bits and flag terms
   ``thm_ldl_lane``          complex multiply-accumulate lane, three real multipliers
   ``thm_ldl_rq``            reciprocal requests and result routing
   ``thm_ldl_pset``          parameter-set credits and hand-off to the tail
   ``thm_ldl_writer``        factor and tail writers of the parameter words
   ``thm_ldl_token``         SINR results of the tail task and the Solve token
   ``thm_ldl_sinr``          SINR mantissa, exponent and dB of one layer
   ``thm_ldl_db_table``      dB table G, generated
   ``thm_recip``             reciprocal (arithmetic chapter, section 6)
   ``thm_recip_table``       reciprocal seed table, generated
   ========================  =============================================================

The operation codes, lane modes, reciprocal request kinds and triangle
index maps are shared through ``thm_ldl_ops.vh``. ``thm_ldl_pset`` holds
the whole bookkeeping by which a set passes from the factor context to the
tail and back with ``s_pfree``, so a proof can take it with array B and no
datapath.

Both tables are written by ``scripts/gen_recip_table.py``.

The operands of a lane come from the factor store for the operations of
the factor and inverse programs, and from the tail store for those of the
tail program. At the hand-off the factor store passes p, the pivot
reciprocals, emin and q to the tail store, which forms dm and its copy of q
from them in the same cycle.

4.2 Lanes
---------

The arithmetic runs on two lanes. A lane forms a complex product with three
real multiplies and five adds, the form that the requirements take from
"Efficient VLSI Architectures for Matrix Inversion in Soft-Input
Soft-Output MMSE MIMO Detectors" (section IV.B):

* k1 = b_re (a_re + a_im), k2 = a_re (b_im - b_re), k3 = a_im (b_re + b_im)
* re = k1 - k3 and im = k1 + k2

For a conj(b), b_im enters negated. A lane has five stages, listed in the
table below. The pre-add, the multiply and the post-add sit in stages of
their own.

.. table:: Lane stages

   =====  ==============  ======================================================
   Stage  Name            Work
   =====  ==============  ======================================================
   1      operand         29-bit operands, mode, shift and initial value
   2      pre-add         the three 30-bit multiplier operand pairs
   3      multiply        three 30 by 30 products, each as four partial
                          products of at most 16 by 16 bits, split at bit 15
                          of both operands
   4      post-add        the twelve partial products merged into re and im
                          (60 bits) with one carry-propagate add each, then
                          the rounding shift of a single-beat product
   5      accumulator     61-bit sum, negated term for a subtraction
   =====  ==============  ======================================================

An operation is one sum of section 2 (one entry of p, d, t, l, V, q, S,
beta, den or P), issued as one beat per product. Its initial term enters the
accumulator on the first beat, scaled to the products' binary point with
the rounding constant of the final shift. The result leaves in the cycle of
the last accumulation. A write-back shift by 19 (d, t, V, q) or 18 (S) is
wiring, so a dependent operation can issue five cycles after the beat it
depends on.

The modes of a lane and the multipliers that each keeps busy are listed in
the table below.

.. table:: Lane modes

   ==============  ===========  =================================================
   Mode            Multipliers  Operations
   ==============  ===========  =================================================
   complex         3            t (a conj(b)), V (a b)
   real part       2            d (Re(a conj(b))), q (squared magnitude, a conj(a))
   scale           2            l (a complex entry times a real reciprocal)
   real            1            p, S, beta, den and P
   ==============  ===========  =================================================

The real-part mode forms a_re^2 + a_im^2 of q as the real part of a
conj(a), one entry of q a beat, and leaves the second multiplier idle.

A multiplier is counted once however many partial products form it, as
each 30 by 30 product of a lane is. The reciprocal has two, M C (as two 18
by 9 partial products) and C E (18 by 19 bits), and both work once for each
request. With the six of the lanes the unit has eight multipliers.
``m_perf_mul`` adds two in the cycle a request enters the reciprocal.

4.3 Reciprocal
--------------

One ``thm_recip`` with a 52-bit input serves the variances, the pivots, beta
and den_k. It forms M C as two products of 18 by 9 bits beside its table
read, and sums them with the subtraction of its next stage. A pivot goes to
it in the cycle after it is formed, ahead of any waiting request, and its
result is back seven cycles after the pivot was written. Every pivot is
sent, and a pivot below 256 is sent as 256 (section 2.4). A variance of zero
is sent as 1 (section 2.2). A den_k of zero and a beta at or below zero are
also sent as 1, and their results are not used, because they belong to a
clamped layer or a flagged segment.

The other requests wait in pending bits per layer and enter one a cycle.
Variances go first, then den_k, then beta, and within a kind the lowest
layer goes first. The eight variance reciprocals of a feedback task are
requested as soon as its variance beat arrives. The beat is held until the
task's prior terms are formed, and the next beat is accepted from then on,
so a feedback task's reciprocals are ready when its Gram entries start.

4.4 Programs and hand-off
-------------------------

Every entry of the task's storage carries a valid bit, set when the entry is
written and cleared at the end of the task. An operation issues a beat only
when its operands are valid, so the order of results never has to be
planned. Three programs issue operations in their own order:

* the factor program, with p of layer 0, d_0 and the other p, then for each
  column j, d_(j+1), the l of column j and the t of column j + 1 (the p
  operations on a feedback task only)
* the inverse program, with V of row r and q of row r - 1 for r from 2, then
  q of the last row, one q entry an operation
* the tail program of the task before, with S, beta and den, and P_k =
  beta_k rd

A free lane takes the first ready operation of the factor program, except
that the t operations, which have slack until the next pivot, yield to the
inverse program. The tail program takes what is left. d_(j+1) is taken before
its last operand is written and waits in its lane, so the chain from one
pivot to the next is the reciprocal, one l and one product of d, 16 cycles.
Column 0 of t is conj(Tw) of row 0 and v_(r,r-1) is -l_(r,r-1). Both are
written directly, without a lane, v_(r,r-1) in the cycle after l_(r,r-1)
from the stored value.

A task is handed from the factor context to the tail context once every l
and pivot reciprocal is written, every q operation has issued its beat, the
factor writer has written the task's T and L words, and the tail of the task
before has sent its token. The hand-off copies q, the prior terms, emin,
N0~, the token and the block exponent, and forms dm. The q entries still
in the lanes land in the tail's copy within four cycles of the hand-off,
and their range checks flag the tail's segment. S waits for its q entries
through valid bits of the copy. The next task's Gram entries are accepted
from the next cycle, and its first q operation comes far later than four
cycles.

4.5 Parameter sets and token
----------------------------

The unit counts free sets, SETS after reset, and takes the next set round
robin (0 to SETS - 1) when a task starts and a set is free. The factor
context writes the T words as the Gram entries arrive and the L words as
they are formed. The tail context writes dm and the bias words, and for a
flagged segment then rewrites all 80 words as zero. The tail has the write
port when both have a word. The Solve token is offered once the tail has
written its last word and every SINR is formed, so the whole set is in array
B when the token leaves. The factor context of the next task may hold a
second set meanwhile.

SETS is a parameter of 3 or 4 and must equal that of array B. The top uses
four. From taking a set to sending the token the unit needs about 180 cycles
at NL = 8, and array B holds the set of a feedback task for about 272 cycles
after its last dispatch. With three sets, array B waits behind the two
first-pass tasks that follow a feedback task in the reference mix
(microarchitecture chapter, section 2.6).

4.6 SINR pipeline
-----------------

``thm_ldl_token`` feeds one layer a cycle into ``thm_ldl_sinr``, in layer
order and as soon as the layer's P is written. The pipeline has five
stages, listed in the table below, and the Solve token waits for the
result of the last layer.

.. table:: SINR stages

   =====  ==============  ======================================================
   Stage  Name            Work
   =====  ==============  ======================================================
   1      leading one     n = msb(P) over 41 bits
   2      mantissa        m' = rnd(P, n - 15), one add and a shift
   3      exponent        e of section 2.7 with the carry of m', clamps of step
                          2 and step 6
   4      octave          product 197283 e (10 by 19 bits) and the table read
                          of G(i)
   5      dB              sum of the product, G(i) and the rounding constant
                          128 with one carry-propagate add, shift by 8 and
                          saturation to 16 bits
   =====  ==============  ======================================================

The multiply of stage 4 has the stage to itself. The rounding constant of
section 2.8 enters the sum of stage 5 as a third operand, so the latency is
five cycles.

5 Timing and results
====================

5.1 Timing
----------

Every multiply sits in a stage of its own, and each 30 by 30 product is
formed as four partial products of at most 16 by 16 bits. A stage holds at
most one carry-propagate add of 24 bits or more. Range checks and
saturations may follow that add in its stage, as the pivot check and the
saturation of section 2.6 follow the accumulator and the rounding of the
parameter words is followed by its saturation in the writer. The storage is
in flops.

5.2 Synthesis and layout
------------------------

The results of the unit synthesized alone at the slow corner with four
parameter sets, as the top builds it (``make synth``), are listed in the
table below.

.. table:: Synthesis of the unit alone

   ==========================  ===============
   Figure                      Result
   ==========================  ===============
   cells                       99,924
   registers                   15,144
   area (um^2)                 14,108
   slack, ideal wires          +580 ps
   slack, layout estimate      +1,015 ps
   ==========================  ===============

The worst path by ideal wires runs from the data input of the Gram port
into the T store. By the layout estimate the worst path of the unit is the
pre-add stage of a lane, whose operand bits each drive several adders. In
the synthesis of the whole design (``make synth-top``), the worst path by
ideal wires lies outside the unit, with 212 ps to spare, and by the layout
estimate the whole design meets the clock with 931 ps to spare.

The unit is laid out alone with four parameter sets, as the top builds it
(``make pnr-thm_ldl eq-thm_ldl``). The results are listed in the table
below. Slacks are in ps, and the total negative slack is zero at both
corners.

.. table:: Layout of the unit alone

   ==========================  ===============
   Figure                      Result
   ==========================  ===============
   cells                       107,128
   registers                   15,144
   area (um^2)                 14,645
   setup slack, WC             +696
   hold slack, WC              +37
   setup slack, BC             +1,091
   hold slack, BC              +7
   router DRC violations       0
   routed netlist against RTL  equal
   ==========================  ===============

5.3 Task interval
-----------------

The intervals between tasks are measured with the Gram entries and the
variance beats always available, no backpressure and first-pass and
feedback tasks in the order of the vectors (``make run-interval-ldl``). At
NL = 8 the mean is 158 cycles and the largest 166, against a limit of 160
on the mean. A first-pass task takes 159 cycles and a feedback task 158,
with single intervals of 151 and 166 where the pass changes. The interval
at NL = 8 is bound by the pivot chain and the V and q entries of the last
row. At NL = 8 the eight multipliers are busy 3.92 of 8 on average (49%,
``m_perf_mul``).

The intervals at smaller NL are not measured. Every task writes its 80
parameter words through one port, so no interval is shorter than 80
cycles. A flagged segment adds 80 cycles for the zero words.

6 Verification
==============

``dv/tb_ldl/tb_ldl.sv`` drives the Gram and variance streams from the vector
files of the verification chapter (section 2.3), builds the unit with four
parameter sets as the top does, keeps a copy of them from ``m_par``, and compares each Solve token and its set
with the expected values bit for bit. It releases every set after a random
delay, stalls the token at random, pauses the input streams, resets the unit
in the middle of a task and discards that task, and measures the intervals
between NL = 8 tasks at the end of the vectors (plusarg ``+PERFTAIL``). PSET
is checked against the set order alone, because the set numbering starts
again after a reset. A run fails when a token comes more than 1,000 cycles
after its task's last Gram entry, or when the vectors are not done within
200,000 cycles.

The runs of the unit are listed in the table below. The vector sets are
described in the verification chapter, section 3.1.

.. table:: Runs

   ==============================  ==========================================================
   Make target                     Run
   ==============================  ==========================================================
   ``make run-sim-ldl``            random set under the simulator
   ``make run-sim-ldl.<set>``      one named set of ``VEC_SETS`` under the simulator
   ``make run-vl-ldl``             random set under Verilator
   ``make run-rnd-ldl``            random set from a random two-state start of the unit
   ``make run-interval-ldl``       ``full_layers`` set, intervals of its last 24 tasks, mean
                                   at most 160 cycles
   ==============================  ==========================================================

The vectors come from the bit-accurate model (``dv/model/vectors.py``). The
``pivot_edge`` set holds tasks in which one layer has no off-diagonal terms,
so its pivot is its own entry of A, set one LSB below (255), at (256) or one
LSB above (257) the threshold, on both passes. The generator stops unless
the model forms exactly that pivot and flags the task exactly when the
pivot is 255, and the testbench compares FLAG and the whole set of every
task. The ``pivot_low`` set forms a second pivot of -1, 0 or 1 from two
identical columns with N0~ = 0, and its generator stops unless the model
forms that pivot and flags the task.

The bound checkers of ``dv/checkers/thm_ldl_chk.sv`` hold the assertions
listed in the table below. The last three are bound to ``thm_ldl_pset``.

.. table:: Assertions

   ========================  ===============================================================
   Assertion                 Property
   ========================  ===============================================================
   ``gram_stable``           a stalled Gram entry and its sideband do not change
   ``var_stable``            a stalled variance beat does not change
   ``tok_stable``            a stalled Solve token does not change
   ``set_free``              no parameter word is written to a set that array B holds
   ``set_index``             the set index is below SETS
   ``token_order``           tokens name the sets round robin
   ``pfree_bound``           array B never releases more sets than it holds
   ``sets_kept``             the free sets, the set held by the factor context, the tail
                             and the sets that array B holds add up to SETS
   ``pivot_flagged``         a task with a pivot below 2^-11 leaves with FLAG set
   ``flagged_silent``        a flagged token carries zero SINR terms
   ``late_q_lane0/1``        a q entry landing after the hand-off fills a missing entry of
                             the tail
   ``a_set_credit_range``    the free sets never exceed SETS
   ``a_set_acquire_credit``  a set is taken only when one is free
   ``a_set_pfree_room``      a release never raises the free sets above SETS
   ========================  ===============================================================

The proof ``thm_pset`` of ``make formal`` takes the LDL unit with array B,
four sets and the datapath cut away, and shows that no set is written while
array B holds it and that the sets pass round robin (verification chapter,
section 3.8).
