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

On an IRC first-pass task the unit also runs its covariance program. It
receives the segment's covariance R and exponent e_R on the COV stream,
factors R = L_R D_R L_R^H and writes the whitening set into one of the two
whitening sets of array B (arithmetic chapter, section 10). The factor
program later receives T~_w and N0~_w of the same task in place of T~ and
N0~, together with the covariance flag, and is otherwise unchanged.

A precoder task is factored as a first-pass task. Its parameter set passes
z through array B, and its Solve token carries the exponents of the
weights in place of the SINR terms (section 2.13).

2 Arithmetic
============

2.1 Conventions
---------------

The notation (rnd, shl, sat_w, usat_w, msb) is that of the arithmetic
chapter, section 2. Every quantity below is an integer. Its format gives
the implied binary point, and the text gives the operations on the
integers. Indices run over 0 to NL - 1, and j < i for an entry of L.

The working word W is s9.19 in 29 bits, sized by the error budget of the
arithmetic chapter, section 9.1. Unless stated otherwise, an entry of A, t, d,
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
section 9.2). Because beta and the SINR below use the same p_k, x stays
unbiased. The first-pass term is at most 2 and never reaches the limit.

The entries of A are:

* a_kk = Tw_kk + p_k (real)
* a_ij = conj(Tw_ji) for i > j

The layer exponents u_k balance A as A' = U A U with U = diag(2^u_k)
(arithmetic chapter, section 5.1). They are taken from the diagonal of A
against the largest diagonal entry of the first pass, which both passes
derive from the same T~ and N0~:

* E = msb(Tw_max + rnd(N0~, 3)), with Tw_max the largest Tw_kk, or 0 if
  that sum is 0
* u_k = min(floor((E - m_k) / 2), 6), with m_k = msb(a_kk), or 0 for a_kk <=
  0

The block exponent puts the larger of the largest T~_kk and N0~ in [1, 2),
so E lies in 19 to 20 for any segment with a nonzero T~ or N0~, because
Tw_max and rnd(N0~, 3) are each at most 2^20. An
unflagged segment has a_kk >= d_k >= 256, and a_kk is below 2^24, so u_k lies
in -2 to 6. On the first pass a_kk never exceeds the largest first-pass
entry, so u_k >= 0 there. A layer whose prior term is large gets a small or
negative u_k, which scales its c down and its z up, and a weak layer a large
one. u_k is known once the last diagonal entry of T~ and every p_k are in.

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
e_j >= 8, and the shift of step 4 is at least 7. The l, dm and tail terms
of a flagged segment are formed with these values and then discarded, and
the task hands off as any other.

2.5 Inverse of L
----------------

V = L^-1 is unit lower triangular. For k = 0 to NL - 2 and i = k + 1 to
NL - 1, in order of i:

* v_ik = sat_29(rnd(-shl(l_ik, 19) - sum over m = k + 1 to i - 1 of
  cmul(l_im, v_mk), 19)).

The balanced pivots d'_j = 4^u_j d_j have the exponents e'_j = e_j + 2 u_j,
and the D'^-1 mantissas share the task exponent emin = min over j of
e'_j:

* dm_j = rnd(r_j, e'_j - emin), u0.18
* eD = 19 - emin, and 1 / d'_j is close to dm_j 2^(-18) 2^eD

e'_j never exceeds E, and is at least 4, so emin lies in 4 to 21 and eD in
-2 to 15. The diagonal of A'^-1 = V'^H D'^-1 V', with V' = U V U^-1, is
formed without A'^-1:

* q_ik = rnd(v_ik,re^2 + v_ik,im^2, 19 - 2 (u_i - u_k)) for i > k, the
  squared magnitude of v'_ik, with a shift of 3 to 35
* S''_k = rnd(sum over i > k of q_ik dm_i, 18), and 0 for k = NL - 1
* S_k = S''_k + 2 dm_k

S_k is u9.19 in 28 bits, (A'^-1)_kk = S_k 2^(-19) 2^eD and (A^-1)_kk =
4^u_k (A'^-1)_kk. S_k equals rnd(shl(dm_k, 19) + sum over i > k of q_ik
dm_i, 18), because the first term is a multiple of 2^18. S''_k is kept
apart for beta (section 2.7).

2.6 Pivot threshold and flag
----------------------------

The pivot threshold is 2^-11, the integer 256 in W. A segment is flagged
when any of these holds:

* d_j < 256 for some j, which catches a rounding residue of either sign
  together with a negative or zero pivot
* rnd(l_ij, 7 - u_i + u_j) lies outside -2^17 to 2^17 - 1 in either
  component, where L' would saturate its s5.12 word (a shift of -1 is a
  shift left by one)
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
(A^-1)_kk). The first term of (A^-1)_kk is 1 / d_k, and the others form
S''_k, so beta_k is the pivot's own term o_k = 1 - p_k / d_k less p_k times
the others. o_k is formed from the smaller of p_k and d_k - p_k, so that the
error of r_k scales the smaller part. A layer whose prior is nearly certain
has p_k / d_k close to 1 and beta_k close to 0, where 1 - p_k (A^-1)_kk
would lose beta in the error of r_k. The terms are formed as follows:

1. If 2 p_k <= d_k, o_k = 2^21 - rnd(p_k r_k, e_k - 3), and otherwise o_k =
   rnd((d_k - p_k) r_k, e_k - 3), in s1.21 (the products are exact and the
   shift is at least 5).
2. beta_k = o_k - rnd(p'_k S''_k, emin + 2), with p'_k = p_k 2^(2 u_k + 4)
   (exact, below 2^26). The product is exact and the shift is at least 6.
3. If beta_k < 2^5 (beta below 2^-16) the layer is clamped: gm_k = 0, sh_k
   = 0, SINRM = 0, SINRE = 0 and DB = -32768 (-128 dB). Its x equals mu,
   and its LLRs are zero. Steps 4 to 7 apply to the other layers. The
   reciprocals and products of steps 4 to 6 are still issued for a clamped
   layer and their results are discarded, so the unit's busy count does not
   depend on the clamp.
4. (rb, eb) = recip(beta_k) and h = eb - 1 - eD - u_k. If h >= 0 then gm_k
   = rb and sh_k = h, else gm_k = 2^18 - 1 and sh_k = 0.
5. den_k = N0~ S_k, exact (52 bits). If den_k = 0 the SINR is clamped as in
   step 7.
6. (rd, ed) = recip(den_k), P = beta_k rd, n = msb(P) and m' = rnd(P, n -
   15). If m' = 2^16 then m = 2^15 and n is incremented, else m = m'. The
   exponent is e = n + emin - 17 - ed - 2 u_k.
7. If den_k = 0 or e >= 20, then m = 2^15 and e = 20 (SINR 2^20, about 60.2
   dB).

Step 4 makes array B's step 5 give x_k = z_k / beta_k in s2.13, with the z
of array B in s3.14 scaled by 2^(1 - eD - u_k), which holds the guard bit
of the scaling step and z = U z'. The clamp in step 4 limits the gain for a
small beta together with a small pivot.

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
   L'_ij       sat_18(rnd(l_ij, 7 - u_i + u_j)) per component, s5.12
   dm_j, u_j   dm_j of section 2.5 in u0.18, u_j of section 2.3 in 4 bits
   gm_k, sh_k  section 2.7, step 4
   T_ij        sat_18(rnd(Tw_ij, 3)) per component, s1.16, both passes
   ==========  ========================================================

The L' words of a task can be written only once u is known, which is after
the last diagonal entry of T~ has arrived.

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
   ERR     ERR of the Gram transfer's token, also set on an IRC first-pass
           task whose covariance record had a failed beat (section 4.10)
   CFLAG   0 in ``m_tok_data``. The value is given on ``m_tok_cflag``
   ======  ================================================================

``m_tok_cflag`` is the ``s_gram_cflag`` of the token's task, held from the
hand-off to the tail until the token has been sent, so it is stable with
the token. When it is set, FLAG is set too. The top places it in bit 527
of the Solve token (CFLAG, microarchitecture chapter, section 2.2), which
the packer reads as the covariance cause of the statistics record.

2.11 Covariance program
-----------------------

The covariance program follows the arithmetic chapter, sections 10.3 and
10.4, with the working word, reciprocal and sums of sections 2.1 and 2.4.
A pivot below theta_R (64 in W) is raised to 64 before its reciprocal is
formed, so e_j is at least 6 and the shift of l_ij is at least 5. The
whitening words of a flagged segment are those of the arithmetic chapter,
section 10.4, whatever the values formed.

A record with a failed COV beat is flagged. The DMA has zeroed the beat,
and the model processes such a record as R = 0, which is flagged by g_R = 0
and gives the same words.

A Gram transfer with ``s_gram_cflag`` set gives the outputs of a flagged
segment (section 2.6) whatever the task's own pivots, and its Solve token
leaves with ``m_tok_cflag`` set (section 2.10).

2.12 Precision
--------------

The model's own check (``dv/model/selfcheck.py``, run by ``make
model-check``) compares 300 random unflagged tasks of 1 to 8 layers, at 0 to
40 dB and with both passes, against double precision with the same p_k. The
largest errors it reports are listed in the table below.

.. table:: LDL terms against double precision

   ==========================  ==============
   Term                        Largest error
   ==========================  ==============
   reported SINR               0.0006 dB
   beta                        4.7 10^-5
   ==========================  ==============

The error comes mostly from the cancellation in beta = 1 - p_k (A^-1)_kk,
whose absolute error grows with p_k (A^-1)_kk, so it is largest for a
layer with a small pivot. The accuracy run of the arithmetic chapter,
section 9, covers the whole detector.

2.13 Precoder tasks
-------------------

A task with PREC set arrives as a first-pass task, with T~ and N0~ formed
from S and lambda and with RSC on ``s_gram_rsc`` (arithmetic chapter,
section 11). The unit takes RSC with the first Gram entry, as it takes the
block exponent. The factor, inverse and tail programs run unchanged, so
p_k = rnd(N0~, 3), the flags of section 2.6 and the interval of the task
are those of a first pass. The bias and SINR terms are formed and then
left unused.

On an unflagged precoder task the tail writes the bias word of every
layer k < NL as gm_k = 2^17 and sh_k = 19, whatever beta_k, so that array
B gives x = rnd(z, 2). The words wait for beta as on a first pass, because
the flag is final only then. A flagged precoder task writes the all-zero
set of section 2.6. The Solve token of a precoder task carries the fields
of the table below. The other fields are those of section 2.10.

.. table:: Solve token of a precoder task

   ======  ================================================================
   Field   Value
   ======  ================================================================
   SINRE   f_k = BEXP + RSC + emin - 18 - u_k per layer k < NL, 8 bits
           signed, 0 for the layers above and for a flagged task
   SINRM   0
   DB      0
   RSC     RSC of the Gram transfer, also on a flagged task
   ======  ================================================================

f_k is formed in ``thm_ldl_token`` when layer k enters the SINR pipeline,
from the tail's u_k, emin, BEXP and RSC, and it takes the place of the SINR
exponent of that layer. RSC is zero in the Solve token of every other
task.

3 Ports
=======

The unit has one parameter, ``SETS``, the number of parameter sets in array
B (3 or 4, default 3). The ports of ``thm_ldl`` besides ``clk`` and
``rst_n`` are listed in the table below. The streams follow the handshake
rule of the microarchitecture chapter, section 2.1. The widths of the new
IRC ports are named in ``rtl/thm_defs.vh`` (``THM_DW``, ``THM_WSET_IW``,
``THM_WSET_AW``, ``THM_WSET_DW`` and ``THM_LDL_MULW``).

.. table:: Ports

   ==================  =====  ===  ==========================================================
   Port                Width  Dir  Function
   ==================  =====  ===  ==========================================================
   ``s_gram_valid``    1      in   Gram entry valid
   ``s_gram_ready``    1      out  Gram entry accepted
   ``s_gram_data``     48     in   T~ entry, in-phase in [23:0], quadrature in [47:24]
   ``s_gram_last``     1      in   last entry of the task
   ``s_gram_tok``      198    in   task token, stable for the transfer
   ``s_gram_n0``       24     in   N0~, stable for the transfer
   ``s_gram_bexp``     6      in   block exponent, stable for the transfer
   ``s_gram_cflag``    1      in   covariance flag, stable for the transfer
   ``s_gram_rsc``      5      in   RSC of a precoder task, two's complement, stable for the
                                   transfer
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
   ``m_tok_data``      550    out  Solve token, CFLAG (bit 527) zero
   ``m_tok_cflag``     1      out  CFLAG of the token, stable with it (section 2.10)
   ``s_cov_valid``     1      in   COV beat valid, IRC first-pass tasks only
   ``s_cov_ready``     1      out  COV beat accepted
   ``s_cov_data``      512    in   beat b of the record, entry 16b + w of R in [32w+31:32w]
   ``s_cov_err``       1      in   the beat's read failed and its data is zero
   ``s_cov_last``      1      in   last beat of the record, checked but not used
   ``m_wset_we``       1      out  whitening word write
   ``m_wset_set``      1      out  whitening set
   ``m_wset_addr``     8      out  word address, 0 to 136, word 136 last
   ``m_wset_data``     36     out  word
   ``s_wfree``         1      in   pulse, array B released its oldest whitening set
   ``m_perf_mul``      5      out  multipliers taken by the beats and the reciprocal request
                                   of two cycles before, 0 to 20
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
   ``thm_ldl``               factor and tail contexts, hand-off, storage, reciprocal and
                             covariance program joined
   ``thm_ldl_input``         Gram and variance input, factor task registers and covariance
                             flag
   ``thm_ldl_sched``         factor, inverse and tail programs and their issue, and the
                             wait of q for the tail
   ``thm_ldl_fprog``         factor program
   ``thm_ldl_layer_exp``     layer exponents u_k of the factor task
   ``thm_ldl_iprog``         inverse program (V and q)
   ``thm_ldl_tprog``         tail program (S, beta, den and P)
   ``thm_ldl_issue``         operand readiness, own-term choice, lane choice and lane state
   ``thm_ldl_store``         factor and tail stores, operand choice between them
   ``thm_ldl_factor_store``  T~, variances, p, u, pivot and variance reciprocals, t, l, V,
                             q and own terms, their valid bits, operands and write-back
   ``thm_ldl_tail_store``    copies of p, u and the own terms, dm, S, beta, den and P,
                             the beta and den reciprocals, valid bits of q and the tail's
                             terms, operands and write-back
   ``thm_ldl_retire``        lane results decoded into valid bits and flag terms
   ``thm_ldl_lanes``         the six lanes, the choice of lanes 0 and 1 between the
                             programs, result routing and multiplier activity
   ``thm_ldl_lane``          complex multiply-accumulate lane, three real multipliers
   ``thm_ldl_rq``            reciprocal requests and result routing
   ``thm_ldl_out``           parameter sets, parameter words, Solve token, covariance flag
                             of the tail and COV read errors
   ``thm_ldl_pset``          parameter-set credits and hand-off to the tail
   ``thm_ldl_writer``        factor and tail writers of the parameter words, range check
                             of L'
   ``thm_ldl_token``         SINR results of the tail task and the Solve token
   ``thm_ldl_sinr``          SINR mantissa, exponent and dB of one layer
   ``thm_ldl_db_table``      dB table G, generated
   ``thm_ldl_errq``          queue of COV read errors for the Solve tokens
   ``thm_ldl_cov``           covariance program, record input, whitening sets and their
                             write port, lane operands
   ``thm_ldl_cov_ctx``       one covariance context, its banks, row registers, pivot
                             reciprocals, flag and write-back
   ``thm_ldl_cov_load``      record from the port into the banks, g_R, and initial values
                             into W
   ``thm_ldl_cov_prog``      group and l counters of one covariance context
   ``thm_ldl_cov_retire``    covariance lane results of one context
   ``thm_ldl_cov_words``     whitening words of one context
   ``thm_ldl_cov_issue``     groups on the two engines and lane choice of the l entries
   ``thm_recip``             reciprocal (arithmetic chapter, section 6)
   ``thm_recip_table``       reciprocal seed table, generated
   ========================  =============================================================

The operation codes, lane modes, reciprocal request kinds, triangle index
maps, the mask of the layers below NL (``layer_bits``) and the covariance
bank map are shared through ``thm_ldl_ops.vh``. The saturation and range
functions of a lane result are shared by
``thm_ldl_retire``, ``thm_ldl_cov_retire`` and ``thm_ldl_factor_store``
through ``thm_ldl_sat.vh``, and the 18-bit saturation of a word half by
``thm_ldl_writer`` and ``thm_ldl_cov_words`` through ``thm_ldl_sat18.vh``.
The LDL unit and array B name the 4-bit width of u_k ``THM_LEXPW``.
``thm_ldl_pset`` holds
the whole bookkeeping by which a set passes from the factor context to the
tail and back with ``s_pfree``, so a proof can take it with array B and no
datapath.

Both tables are written by ``scripts/gen_recip_table.py``.

The operands of a lane come from the factor store for the operations of
the factor and inverse programs, and from the tail store for those of the
tail program. At the hand-off the factor store passes p, u, the pivot
reciprocals, emin and the own terms to the tail store, which forms dm from
them in the same cycle. q is not copied. The tail reads it from the factor
store (section 4.4).

4.2 Lanes
---------

The arithmetic runs on six lanes. Lanes 0 and 1 serve the factor, inverse
and tail programs, and lanes 2 to 5 the covariance program as two engines
of two lanes (section 4.8). A lane forms a complex product with three real multiplies and five adds,
the form that the requirements take from "Efficient VLSI Architectures for
Matrix Inversion in Soft-Input Soft-Output MMSE MIMO Detectors" (section
IV.B):

* k1 = b_re (a_re + a_im), k2 = a_re (b_im - b_re), k3 = a_im (b_re + b_im)
* re = k1 - k3 and im = k1 + k2

For a conj(b), b_im enters negated. An operation of a single beat leaves
the accumulator as it was, so that it can run in a gap of a longer
operation that waits in the lane. A lane has five stages, listed in the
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

An operation is one sum of section 2 (one entry of p, d, t, l, V, q, S, o,
beta, den or P, or one d, t or l of R), issued as one beat per product. Its
initial term enters the accumulator on the first beat, scaled to the
products' binary point with the rounding constant of the final shift. The result leaves in the cycle of
the last accumulation. A write-back shift by 19 (d, t, V) or 18 (S) is
wiring, so a dependent operation can issue five cycles after the beat it
depends on. The shift of q depends on u (3 to 35), so q is rounded in
stage 4 as a single-beat product, and the shift field of a lane is 6 bits
wide.

The modes of a lane and the multipliers that each keeps busy are listed in
the table below.

.. table:: Lane modes

   ==============  ===========  =================================================
   Mode            Multipliers  Operations
   ==============  ===========  =================================================
   complex         3            t and t of R (a conj(b)), V (a b)
   real part       2            d and d of R (Re(a conj(b))), q (squared magnitude,
                                a conj(a))
   scale           2            l and l of R (a complex entry times a real reciprocal)
   real            1            p, S, o, beta, den and P
   ==============  ===========  =================================================

The real-part mode forms a_re^2 + a_im^2 of q as the real part of a
conj(a), one entry of q a beat, and leaves the second multiplier idle.

A multiplier is counted once however many partial products form it, as
each 30 by 30 product of a lane is. The reciprocal has two, M C (as two 18
by 9 partial products) and C E (18 by 19 bits), and both work once for each
request. With the eighteen of the lanes the unit has 20 multipliers.
``m_perf_mul`` adds two for a request that enters the reciprocal. The
count of each lane is registered before the sum, because the lane choice
leaves no time for the sum in its cycle.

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

Covariance pivots take the cycles that the factor pivots and the waiting
requests leave (section 4.9).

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

The own term o_k of each layer of the factor task is issued beside them,
lowest layer first, once the reciprocal of d_k is in. Its operand (p_k, or
d_k - p_k with its flag) is chosen in the cycle after d_k is written, and
o_k is written over its operand.

A free lane takes the first ready operation of the factor program, except
that the t operations, which have slack until the next pivot, yield to the
inverse program. The tail program takes what is left, and an own term takes
a beat that all three leave. Each own term is a single beat with no
operation waiting on it before the hand-off, so it never delays the pivot
chain. With the own terms above the tail, the tail of an NL = 8 task ran
past the factor task and set the interval. d_(j+1) is taken before
its last operand is written and waits in its lane, so the chain from one
pivot to the next is the reciprocal, one l and one product of d, 16 cycles.
Column 0 of t is conj(Tw) of row 0 and v_(r,r-1) is -l_(r,r-1). Both are
written directly, without a lane, v_(r,r-1) in the cycle after l_(r,r-1)
from the stored value.

The layer exponents of section 2.3 are formed in ``thm_ldl_layer_exp``. It
takes the layers in order, each once its diagonal entry of T~ and its prior
term are in, and keeps the largest Tw_kk and msb(a_kk) of each layer. Two
cycles after the last layer it forms E and all u_k at once, so u is known
five cycles after the last Gram entry. A q operation waits for u, and so do
the L' words of the factor writer, which follow the T words and therefore
the last Gram entry anyway. emin is the least e_k + 2 u_k over the layers
whose pivot reciprocal is in, formed in a register once u is known.

A task is handed from the factor context to the tail context once every l,
pivot reciprocal and own term is written, emin holds every layer, every q
operation has issued its beat, the factor writer has written the task's T
and L' words, and the tail of the task before has sent its token. The
hand-off copies the prior terms, u, the own terms, emin, N0~, the token and
the block exponent, and forms dm. The tail forms S_k with the initial term
2 dm_k. beta_k, with o_k as its initial term, and den_k wait for S_k, and
the beta operation reads S''_k = S_k - 2 dm_k, formed on the read.

q stays in the factor store, and the S operations of the tail read it
there. The tail keeps valid bits of its own for q, copied at the hand-off.
The q entries still in the lanes land within four cycles of the hand-off,
set these bits and flag the tail's segment through their range checks. The
q operations of the next task wait until every S_k of the tail is written
(``thm_ldl_sched``), so that no q of the tail is overwritten while S still
needs it. At NL = 8 the next task's first q operation is ready well after
the tail's S operations, and the wait does not lengthen the interval
(section 5.3). The next task's Gram entries are accepted from the cycle
after the hand-off.

In the present order of the programs the wait guards against a change of
that order rather than a hazard of the schedule, because every S beat reads
its q entry long before the next task can write the same entry. S_0 takes a
lane in the cycle after the hand-off, when no operation of the next task
can be ready yet, and its first beat reads q_10 in that cycle. The next
task writes q_10 no earlier than 23 cycles after the hand-off, since its
three Gram entries, d_0, the reciprocal, l_10 and the q operation follow
one another. Each further row of q waits for one more pivot of the next
task, while the S operations of the tail issue in order of k from the
hand-off and yield lanes only to the factor and inverse programs. The
shortest time from an S beat to the write of its entry by the next task is
at least 23 cycles in every LDL set that forms q, with and without the
wait, and 23 cycles in ``q_hold``, which holds every ordered pair of NL and
pass (``make run-sim-ldl.q_hold``, section 6). The wait holds a q operation
only where a first-pass task of two layers follows a task of eight, whose
last S results are still in the lanes when q_10 is ready, and then for
about three cycles.

4.5 Parameter sets and token
----------------------------

The unit counts free sets, SETS after reset, and takes the next set round
robin (0 to SETS - 1) when a task starts and a set is free. The factor
context writes the T words as the Gram entries arrive and then the L' words
as they are formed, each once u is known. The factor writer checks the range
of section 2.6 on the rounded L' word and flags the factor task in the next
cycle, which is before its hand-off. The tail context writes the dm words
with u in bits 21 to 18 and the bias words, and for a flagged segment then
rewrites all 80 words as zero. The tail has the write
port when both have a word. The Solve token is offered once the tail has
written its last word and every SINR is formed, so the whole set is in array
B when the token leaves. The factor context of the next task may hold a
second set meanwhile.

SETS is a parameter of 3 or 4 and must equal that of array B. The top uses
four. From taking a set to sending the token the unit needs about 180 cycles
at NL = 8, and array B holds the set of a feedback task for about 272 cycles
after its last dispatch. With three sets, array B waits behind the two
first-pass tasks that follow a feedback task in the reference mix
(microarchitecture chapter, section 1.4).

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

4.7 Covariance storage
----------------------

The covariance program has two contexts. One context factors a segment
while the other loads and starts the next, because one segment takes longer
than the interval. Records fill the contexts in turn, and the contexts
start, take their whitening sets and complete them in the same turn, which
is task order.

Each context holds one word of 58 bits (two W components) for each of the
136 entries (i, j), j <= i, of R's lower triangle with its diagonal. The
word of an entry holds R as it arrived, then t_ij, then l_ij, each written
in place. A second word per entry is not needed, because the t row and the
l row that the pivot chain reads together are kept in row registers
(section 4.9). The words lie in four banks behind ``thm_ram_1r1w``, with
entry (i, j) in bank i mod 4 at the row base of the table below plus j.

.. table:: Bank map of one context

   ======  ==================  ======================
   Bank    Rows                Row bases
   ======  ==================  ======================
   0       0, 4, 8, 12         0, 1, 6, 15
   1       1, 5, 9, 13         0, 2, 8, 18
   2       2, 6, 10, 14        0, 3, 10, 21
   3       3, 7, 11, 15        0, 4, 12, 24
   ======  ==================  ======================

A bank uses 40 of its 128 words. The depth of 128 makes each bank one
128x64 register file of the PDK, which costs less than 40 words in flops.
The bank map is ``cov_bank_addr`` of ``thm_ldl_ops.vh``.

A bank takes one write and one read a cycle. A lane result takes the write
port first, and the write-back of an l row (section 4.9) waits for a cycle
without one on its bank. A group takes the read port first, and an initial
value and then an L word (section 4.10) wait for a cycle that the groups
leave. The other claims are kept apart by the program order alone: two lane
results, the record and any other write, and the groups of the two engines
never meet on one bank. A second claim of this kind would replace the first
without a trace, so the checker asserts their absence (section 6).

A record is 9 beats of 512 bits. Word n of the 144 words holds entry n of
R's upper triangle in row-major order, (0,0), (0,1) to (0,15), (1,1) to
(15,15), as 16-bit I/Q with the in-phase part in the low half, and word 136
holds e_R in bits 4 to 0. The quadrature part of a diagonal entry and words
137 to 143 are not used. Entry (r, c) of the record is stored raw at entry
(c, r) of the lower triangle. A beat is not registered. Each bank writes its
words of the beat from the port, one a cycle and lowest first, and
``s_cov_ready`` is high in the cycle of the last words, so a record takes 42
cycles. The count of words of a beat is known from its index, so the ready
does not depend on ``s_cov_valid``. A beat starts only while the context
that takes it is free. A context is free for the next record once its
groups have left the lanes and its L words have been read back, while its
dmR words and word 136 still leave. The largest diagonal entry g_R is
tracked as the beats arrive. The diagonal entries of a beat, at most
three, are taken from the port in its first cycle and compared with g_R in
the next.

4.8 Covariance program order
----------------------------

The program of a context is fixed and runs from counters
(``thm_ldl_cov_prog``). Column j, for j = 0 to 15, is the operations of
rows j to 15, d_j for row j and t_ij below it, in groups of two rows from
row j. Every operation of column j has max(j, 1) beats. Beat k reads the
word (i, k) of its row and l_jk, and the two rows of a group lie in two
banks. Column 0 has one beat without a product, which brings R's column
into W. A group runs on an engine of two lanes, lanes 2 and 3 or lanes 4
and 5, and issues its beats on both lanes together.

The initial value of an operation is the raw word (i, j) of its own entry.
It is read once, before the group starts, in a cycle that leaves its bank
free, and brought into W on that read with the range check of the
arithmetic chapter, section 10.3. Every entry is read this way exactly
once, so the check covers the whole record. While one group of a context
reads two banks, the next group reads its initial values from the other
two.

The l entries of a context are issued by a second counter, row by row from
row 1, each row in column order. l_ik reads t_ik from the t row register
and 1 / d_k from the context's pivot reciprocals, and writes the l row
register of row i.

The arithmetic of every operation is that of section 2.4, with theta_R in
place of the factor program's threshold.

4.9 Covariance readiness and issue
----------------------------------

Readiness is kept only where the pivot chain makes an operation wait. The
registers of a context are listed in the table below.

.. table:: Readiness registers of a covariance context

   ==================  =====================================================
   Register            Holds
   ==================  =====================================================
   t row               t of row i + 1, 16 words, kept from the reads of the
                       first group of column i and from its result t(i + 1,
                       i), with the row and count kept so far
   l rows              two rows of 16 words, l of row i for the groups of
                       column i while row i + 1 fills the other, each with
                       its row and count
   pivot reciprocals   r_j and e_j of the 16 pivots, with one bit each
   pivot               d_j waiting for the reciprocal
   write-back, words   the row written back next and the L word read next
   ==================  =====================================================

A group starts once its initial values are in, its first beat can issue and
its banks are not read by the other engine's group of its context. Each
later beat k of column j waits until l_jk is in the l row. l_ik waits until
t_ik is kept, until 1 / d_k has arrived (in the cycle it arrives, because it
is on the chain) and until row i - 2 has been written back and has left the
lanes, because its l row register takes that row's place. A
pivot waits in its context until the reciprocal takes it. After the first
group of column i has read row i, the l row is written back over the words
of row i.

A free engine takes the next group of the older context, then that of the
younger one, one group of a context a cycle. Each context issues at most
one l a cycle. An l takes lane 0 or 1 in a cycle that the factor program
leaves free, or a covariance lane without a group beat. A single beat
leaves a lane's accumulator as it was (section 4.2), so an l also runs on
the lanes of a group that waits. An l that found no lane in the cycle
before holds one group beat for a cycle and takes its lane. The first beat
of a group is never held, because the next group reads its initial values
over those of the group, and no group is held in two cycles running. An l
that found no lane in two cycles keeps free engines from starting, so that
their lanes open.

Progress follows from this. A group that waits waits for an l, and an l
finds a lane within a bound whatever the factor program does, so the pivot
chain always moves on. The proof ``thm_cov_issue`` (``make formal``)
takes ``thm_ldl_cov_issue`` with every input free, which includes lanes 0
and 1 taken in every cycle, the factor program's worst rate. It shows by
k-induction at depth 12 that an l that is offered issues by its fifth cycle
and that a beat whose l is in is never held in two cycles running. The
assertions ``cov_l_bound`` and ``cov_beat_held`` of the checker state the
same in every simulation.

A covariance pivot goes to the reciprocal in the cycle it is formed when no
factor pivot and no waiting request of the factor or tail programs takes
that cycle, and waits in its context otherwise.

4.10 Whitening sets and COV errors
----------------------------------

A context takes the next whitening set when it starts, before its first
operation, and only while array B has released one. Both sets are free
after reset, and they are used in the order 0, 1, 0 and so on. The context
reads the L_R words back from its banks in row order, each row once it is
written back, in cycles that the groups and the initial values leave free,
and writes them through two registers in front of the write port. It then
writes the 16 dmR words once every pivot reciprocal is in, and then word
136. A word
written while the segment is flagged is written as zero. A flagged set then
writes again as zero the words that left before its flag rose, and only
those, before word 136. An L word goes first on the write port, because
the next record of its context waits for the last of them, then the older
context. Word 136 completes a set for array B, and a context writes it only
when it is the older one.

A record with a failed beat is stored as zero, so its segment is flagged
by the covariance. The unit also sets ERR in the Solve token of that task,
so that the packer writes READ_ERR in its statistics record. One bit per
record, the OR of the ``s_cov_err`` of its nine beats, is queued in task
order when the last beat is taken, and the next Solve token of an IRC
first-pass task takes the bit at the head. At most 10 IRC first-pass tasks
lie between the COV stream and the Solve token at the top: four records in
the covariance program and array B's whitening sets together, because two
sets go round and each context holds at most one record without a set, the
four task entries of array A and two tasks of this unit. The queue holds 16
records, and the assertion ``cov_err_room`` checks in the top-level runs
that the last beat of a record never finds it full. The unit testbench
sends records beside tasks that need not be IRC first-pass tasks, so there
a record can find the queue full and is then not queued.

The bit of a task is always queued before its Solve token is offered. The
last beat of a record is taken before its whitening set can be completed,
and the task's T~_w reaches the unit only after Whiten has read that set.
The unit relies on this order, and the assertion ``cov_err_waiting`` checks
it in the top-level runs. A Solve token of an
IRC first-pass task that finds the queue empty leaves with the ERR of its
Gram token and takes no bit, and a bit queued later goes to the next IRC
first-pass token. A testbench that drives the unit alone must therefore
hold the Gram transfer of an IRC first-pass task until its record has been
taken, and the unit testbench holds it until the task's whitening set is
complete.

5 Timing and results
====================

5.1 Timing
----------

Every multiply sits in a stage of its own, and each 30 by 30 product is
formed as four partial products of at most 16 by 16 bits. A stage holds at
most one carry-propagate add of 24 bits or more. Range checks and
saturations may follow that add in its stage, as the pivot check and the
saturation of section 2.6 follow the accumulator and the rounding of the
parameter words is followed by its saturation in the writer. The shift of
an L' word (section 2.9) comes from u through a 5-bit add, and the range
check of section 2.6 is made on the shifted sum beside the saturation. The
storage of the factor and tail programs is in flops, and that of the
covariance program in the register files of section 4.7, whose read data a
lane takes in the cycle after the read.

5.2 Synthesis and layout
------------------------

The results of the unit synthesized alone at the slow corner with four
parameter sets, as the top builds it (``make synth-unit-thm_ldl``), are
listed in the table below for the unit before the precoder tasks of
section 2.13. That unit holds the covariance program on banked storage and
the layer exponents of section 2.3, with the storage of sections 4.4 and
4.7. The other columns give the same target on
three earlier builds. The first held S'' in registers, o_k apart from its
operand, a copy of q in the tail store and a register for the COV beat. The
second held the covariance contexts in flops, before the layer exponents,
and the third had no covariance program.

.. table:: Synthesis of the unit alone

   ==========================  ===============  ===============  ===============  ==================
   Figure                      Result           S'', q copy,     Contexts in      Without covariance
                                                beat register    flops
   ==========================  ===============  ===============  ===============  ==================
   cells                       193,156          202,960          493,039          99,924
   registers                   27,172           28,890           51,240           15,144
   area (um^2)                 29,213           30,508           68,285           14,108
   slack, ideal wires          +425 ps          +504 ps          +22 ps           +580 ps
   slack, layout estimate      +865 ps          +880 ps          +463 ps          +1,015 ps
   ==========================  ===============  ===============  ===============  ==================

With the precoder tasks the unit gives 196,659 cells, 27,207 of them
registers, and 29,721 um^2, with a slack of +474 ps by ideal wires and
+908 ps by the layout estimate. The same target on the RTL just before
them gave 191,924 cells, 27,204 registers and 29,146 um^2. The three
modules that changed (``thm_ldl_input``, ``thm_ldl_writer`` and
``thm_ldl_token``) grow by 6.5 um^2 in all when synthesized alone, so the
rest of the difference lies in the synthesis of unchanged logic.

The budget of the unit with the covariance program is 30,000 um^2. The
build of the table's first column is 787 um^2 below it, and the unit with
the precoder tasks 279 um^2. S'' formed on the read, o_k written over its
operand and q read by the tail from the factor store took 719 um^2 from
the earlier build, and the COV beat written from the port another
575 um^2.

``thm_ldl_cov`` synthesized alone (``make synth-unit-thm_ldl_cov``) takes
8,840 um^2 in 48,891 cells, of which 7,428 are registers, and its eight
banks are one 128x64 register file each. Most of the rest of the
covariance program's share is the four covariance lanes with their 12
multipliers. The slack of ``thm_ldl_cov`` alone is -326 ps, on a path from
the reciprocal's result through the readiness of an l and the bank reads
to the L word counter. In the unit that path starts at the reciprocal's
output register. In the unit the worst path by ideal wires runs from
``s_cov_valid`` into the write port of a bank, and by the layout estimate
through the column counter of the factor program. The synthesis of the
whole design (``make synth-top``) has not been run with the covariance
program.

The unit was laid out alone with four parameter sets, as the top builds it
(``make pnr-thm_ldl eq-thm_ldl``), before the covariance program was added,
and has not been laid out again since. The results of that layout are
listed in the table below. Slacks are in ps, and the total negative slack
was zero at both corners.

.. table:: Layout of the unit without the covariance program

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
on the mean. A first-pass task takes 160 cycles and a feedback task 158,
with single intervals of 152 and 166 where the pass changes. The interval
at NL = 8 is bound by the pivot chain and the V and q entries of the last
row, and the tail of the task before ends a few cycles ahead of it. At
NL = 8 the factor program keeps 3.97 of the 20 multipliers busy on average
(20%, ``m_perf_mul``). The covariance program adds nothing to these tasks.

On IRC first-pass tasks the interval is measured with the covariance
records of the ``irc`` set sent in turn beside the NL = 8 tasks of the
``full_layers`` set, the Gram entries of each task held until its
whitening set is complete, as in the pipeline, and every set released at
once (``make run-interval-ldl-irc``). The whitening sets come every 244
cycles on average and the Solve tokens every 243, against a limit of 250
on the mean. A record takes 513 cycles on average from its first beat to
word 136, and 531 at most, so the two contexts overlap. The 20 multipliers
are busy 11.58 of 20 on average. The covariance program is bound by its
engines, whose groups of two rows leave a lane idle where a column has an
odd count of rows, and by the pivot chain of the columns that have little
work. A flagged record holds its set longer by the words that it writes
again as zero.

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

On an IRC set (plusarg ``+IRC``, given by the make targets to the sets
``irc``, ``irc_pivot_edge``, ``irc_cov_err`` and ``irc_mix``) the testbench
also reads the covariance records and whitening sets of the verification
chapter, section 2.8. It drives the COV stream with random pauses, keeps a
copy of both whitening sets from ``m_wset``, and compares each set and its
flag with the expected values bit for bit when its word 136 is written. It
checks that the sets go round in turn and that none is written while array B
holds it, releases each after a random delay, and compares ``m_tok_cflag``
with the cause of each factor task. After a reset the records from the first
one without a complete set are sent again. The multipliers of every record,
2,192, are checked with those of the tasks. The plusarg ``+COVVEC`` takes
the records of another set and sends them in turn until the Gram tasks are
done, and ``+PAIR`` holds the Gram entries of each task until its whitening
set is complete, as the interval run does.

In the sets ``irc_cov_err`` and ``irc_mix`` the tokens carry the IRC bit,
and each IRC first-pass task owns the next record. The testbench holds the
Gram entries of such a task until its whitening set is complete, releases a
whitening set only once its task's Gram transfer has begun, and compares
the ERR bit of every Solve token, which a failed COV beat sets. The make
targets run both sets and ``irc_pivot_edge`` with ``+STALL=40``, which
adds bursts of up to 40
cycles of backpressure on the Solve token and up to 160 cycles on the
release of whitening sets, and keeps each parameter set up to 640 cycles
after its token. The cover points of these sets are listed in the
verification chapter, section 3.1.

The ``q_hold`` set (plusarg ``+QHOLD``) shows the wait of q for the tail
at work (section 4.4). The testbench counts the cycles in which a q
operation whose operand and u are in is kept back only by that wait, prints
the count and the shortest time from an S beat to the write of its q entry
by the next task, and with ``+QHOLD`` fails a run whose count is zero. At
seed 1 the count is 66 cycles and the shortest time 23 cycles.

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
   ``make run-sets3-ldl``          random set with the unit built with three parameter sets
   ``make run-interval-ldl``       ``full_layers`` set, intervals of its last 24 tasks, mean
                                   at most 160 cycles
   ``make run-interval-ldl-irc``   ``full_layers`` set with the records of the ``irc`` set,
                                   intervals of the tokens and whitening sets of its last 24
                                   tasks, means at most 250 cycles
   ==============================  ==========================================================

The vectors come from the bit-accurate model (``dv/model/vectors.py``). The
``pivot_edge`` set holds tasks in which one layer has no off-diagonal terms,
so its pivot is its own entry of A, set one LSB below (255), at (256) or one
LSB above (257) the threshold, on both passes. The generator stops unless
the model forms exactly that pivot and flags the task exactly when the
pivot is 255, and the testbench compares FLAG and the whole set of every
task. The ``pivot_low`` set forms a second pivot of -1, 0 or 1 from two
identical columns with N0~ = 0, and its generator stops unless the model
forms that pivot and flags the task. The ``irc_pivot_edge`` set holds
first-pass records in which one pivot of R is 63, 64 or 65 in W (one LSB
below, at and above theta_R), and its generator stops unless the model
forms that pivot and flags the record exactly when the pivot is 63. The
``irc`` set holds random records with failed COV beats, rank-deficient R
and R = N0 I among them, and first-pass and feedback tasks whose
covariance flags the factor program must pass on. The ``prec`` set holds
precoder tasks of 1 to 8 layers between first-pass and feedback tasks,
flagged ones among them, and the testbench drives RSC with each precoder
task's Gram transfer.

The bound checkers of ``dv/checkers/thm_ldl_chk.sv`` hold the assertions
listed in the table below. The three ``a_set`` assertions are bound to
``thm_ldl_pset``, those from ``cov_stable`` to ``cov_pivot_flagged`` and the
four ``wset`` assertions of the whitening-set proof to ``thm_ldl_cov``,
``cov_l_bound``, ``cov_older_first`` and ``cov_beat_held`` to
``thm_ldl_cov_issue``, the two ``cov_err`` assertions to
``thm_ldl_errq``, the four ``cov_bank`` assertions to each
``thm_ldl_cov_ctx``, and ``tail_q_own`` and ``q_after_tail_s`` to
``thm_ldl``.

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
   ``precoder_fields``       a precoder token carries zero SINRM and DB, and any other
                             token a zero RSC
   ``late_q_lane0/1``        a q entry landing after the hand-off fills a missing entry of
                             the tail
   ``tail_q_own``            every S beat reads a q entry last written by the task in the
                             tail, never one written over by the next task
   ``q_after_tail_s``        no q operation issues while the tail has an S_k unwritten
   ``a_set_credit_range``    the free sets never exceed SETS
   ``a_set_acquire_credit``  a set is taken only when one is free
   ``a_set_pfree_room``      a release never raises the free sets above SETS
   ``cov_stable``            a stalled COV beat does not change
   ``cov_last``              ``s_cov_last`` marks the ninth beat of a record and no other
   ``wset_free``             no whitening word is written to a set that array B holds
   ``wset_addr``             whitening word addresses stay within 0 to 136
   ``wset_order``            sets are completed in turn, 0, 1, 0
   ``wfree_bound``           array B never releases more whitening sets than it holds
   ``lent_priority``         a covariance operation issues on lane 0 or 1 only in a cycle
                             that the factor lanes leave free
   ``cov_pivot_flagged``     a record with a pivot of R below 2^-13 completes with its flag
   ``cov_l_bound``           an l that is offered issues by its fifth cycle
   ``cov_older_first``       the younger context's group never starts alone while the
                             older one's group could start (section 4.9)
   ``cov_beat_held``         a covariance beat whose l is in is never held in two cycles
                             running
   ``cov_err_room``          the last beat of a record never finds the queue of COV read
                             errors full, in the top-level runs (section 4.10)
   ``cov_err_waiting``       an IRC first-pass Solve token finds its error bit queued, in
                             the top-level runs (section 4.10)
   ``wset_take_free``        a context takes a whitening set only when one is free
   ``wset_taken``            whitening words go only to the set that their context took
   ``wset_whole``            every word of a set is written before word 136
   ``wset_credit``           free sets, sets being written and sets that array B holds add
                             up to two
   ``cov_bank_result``       at most one lane result is written into a bank in a cycle
   ``cov_bank_write``        at most one of a lane result, the write-back of an l row and
                             the record writes a bank in a cycle
   ``cov_bank_group``        at most one engine's group reads a bank in a cycle
   ``cov_bank_read``         at most one of a group, an initial value and an L word reads a
                             bank in a cycle
   ========================  ===============================================================

Each assertion added with the bank and q checks was shown to fail on a copy
of the RTL with the fault of the table below. No copy is part of the
product. The failure count is the number of failing checks of the assertion
in the run.

.. table:: Planted faults of the bank and q assertions

   ====================  ========================================================  ========================  ======================
   Assertion             Fault in the copy                                         Run                       Failures
   ====================  ========================================================  ========================  ======================
   ``cov_bank_group``    ``thm_ldl_cov_issue``: ``~taken[head_ctx]`` left out of   ``make run-sim-ldl.irc``  5,738, and 720 of
                         ``can``, so both engines start one head                                             ``cov_bank_result``
   ``cov_bank_result``   ``thm_ldl_cov_issue``: ``group_row = row_reg[EG]``, both  ``make run-sim-ldl.irc``  28
                         lanes of a group tagged with its first row
   ``cov_bank_write``    ``thm_ldl_cov_ctx``: ``m_free`` with ``run`` in place of  ``make run-sim-ldl.irc``  264
                         ``tail``, a record loads into a running context
   ``cov_bank_read``     ``thm_ldl_cov_ctx``: ``~bank_group[bank]`` left out of    ``make run-sim-ldl.irc``  907
                         ``bank_init``
   ``cov_bank_read``     ``thm_ldl_cov_ctx``: ``~bank_group[bank]`` left out of    ``make run-sim-ldl.irc``  725
                         ``bank_out``
   ``q_after_tail_s``    ``thm_ldl_sched``: ``q_open = s_u_valid``, the wait of    ``make                    22, and the count of
                         q for the tail removed                                    run-sim-ldl.q_hold``      held q operations is 0
   ``tail_q_own``        two lines: ``thm_ldl_tprog`` issues S in reverse layer    ``make                    100
                         order and ``thm_ldl_tail_store`` sets every valid bit of  run-sim-ldl.q_hold``
                         q at the hand-off, so S_6 reads q_76 before it lands
   ====================  ========================================================  ========================  ======================

On the copy without the wait ``q_after_tail_s`` also fails on
``pivot_edge`` and ``weak_layer``, and ``tail_q_own`` passes on every LDL
set, for the reason given in section 4.4. No one-line fault that leaves the
order of the programs as it is was found to make ``tail_q_own`` fail. The
wait of the write-back for a lane result on its bank never bound in the
runs: a copy without it passes ``irc``, ``irc_mix``, ``irc_pivot_edge``,
``irc_cov_err`` and ``run-interval-ldl-irc``, so that wait is not shown to
be needed.

The proof ``thm_pset`` of ``make formal`` takes the LDL unit with array B,
four sets and the datapath cut away, and shows that no set is written while
array B holds it and that the sets pass round robin. The proof
``thm_cov_issue`` shows the progress of the covariance program (section
4.9). The proof ``thm_wset`` takes the same two units with the covariance
program and Whiten's control as built, and shows that a whitening set is
written only after its take and in whole before word 136, and is used and
released by array B in the order written, with no credit made or lost
(checker assertions ``wset_take_free``, ``wset_taken``, ``wset_whole`` and
``wset_credit``). All three are listed in the verification chapter,
section 3.8.
