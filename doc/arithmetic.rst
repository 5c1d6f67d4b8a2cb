.. ===========================================================================
.. arithmetic.rst : fixed-point formats, rounding and shared operations
.. ===========================================================================

=========================
Thyme-MMSE arithmetic
=========================

1 Detector
==========

For each segment the block forms T = H^H H and A = T + N0 Cx^-1, factors A =
L D L^H with Algorithm 1 of the document "Efficient VLSI Architectures for
Matrix Inversion in Soft-Input Soft-Output MMSE MIMO Detectors" (section
III), and solves z = A^-1 (H^H y - T mu) for every RE by forward and back
substitution. Each layer's output is corrected for bias as x_k = mu_k + z_k
/ beta_k with beta_k = (A^-1 T)_kk, and max-log demapped with the
post-equalization SINR of x_k. On the first pass mu = 0 and Cx = I. On the
feedback pass mu and Cx come from the prior LLRs.

The layers of a segment commonly differ in power by 10 to 20 dB. The LDL
unit therefore balances A with a diagonal of powers of two, U = diag(2^u_k),
and array B solves the balanced system A' = U A U, whose pivots are of like
size (section 5.1). Every layer then keeps the full width of array B's data
words.

Every value is a two's complement or unsigned integer with an implied binary
point. The bit-accurate model in ``dv/model`` fixes every operation and the
RTL matches it bit for bit. This chapter gives the formats and the
operations shared between units. The arithmetic of arrays A and B is given
here in full, and their chapters give only the schedule. The LDL unit's
chapter gives its pivot threshold, guards and parameter set values, with
widths that follow from section 9. The demapper and the soft-symbol mapper
have their arithmetic in their own chapters.

2 Notation
==========

sI.F is a signed value of 1 + I + F bits with F fraction bits, and uI.F an
unsigned value of I + F bits. The operations on integers are defined in the
table below.

.. table:: Integer operations

   =============  ==============================================================
   Operation      Definition
   =============  ==============================================================
   rnd(v, n)      floor((v + 2^(n-1)) / 2^n) for n > 0 (half up), and v for n = 0
   shl(v, n)      v 2^n for n >= 0, and rnd(v, -n) for n < 0
   sat_w(v)       v limited to -2^(w-1) to 2^(w-1) - 1
   usat_w(v)      v limited to 0 to 2^w - 1
   msb(v)         floor(log2 v), for v > 0
   =============  ==============================================================

A complex product is exact. Three real multiplies and five adds give the
same integer as four multiplies and two adds, so the model uses either.
Arrays A and B form their products in the three-multiply lane
``thm_cmac``, and the LDL unit in a lane of its own of the same form (LDL
chapter, section 4.2).

3 Formats
=========

The formats that cross a unit boundary or reach memory are listed in the
table below.

.. table:: Formats

   ==================  ===========  =======================================================
   Quantity            Format       Notes
   ==================  ===========  =======================================================
   y, H                s15.0        per component
   N0                  u16 x 2^e    mantissa u16.0, exponent 0 to 31, in y LSB squared
   T (exact)           s36.0        per component
   H^H y (exact)       s36.0
   block exponent s    u6           0 to 46
   T~, to LDL          s1.22        24 bits, T 2^-s
   N0~, to LDL         u1.22        24 bits, N0 2^-s (section 4.2)
   H^H y~ (b~)         s3.12        16 bits, to the ring and the store
   sigma^2             u2.14        16 bits, floored segment variance
   L', to array B      s5.12        18 bits, L' = U L U^-1
   dm, to array B      u0.18        D'^-1 mantissa, common task exponent
   u, to array B       s3.0         4 bits, layer exponent, -2 to 6
   gm, to array B      u0.18        bias mantissa
   sh, to array B      u6           bias shift
   T, to array B       s1.16        18 bits
   array B data        s3.14        18 bits, c', w, v and z of the balanced
                                    system
   x, mu               s2.13        16 bits
   SINR                u1.15, s8    mantissa m in [2^15, 2^16) or 0, exponent e,
                                    SINR = m 2^(e-15)
   SINR in dB          s7.8         16 bits
   LLR                 s5.2         8 bits, saturated to -127 to 127
   ==================  ===========  =======================================================

4 Array A
=========

4.1 Gram matrix and block exponent
----------------------------------

T_ij = sum over n of conj(H_ni) H_nj, exact, for the upper triangle i <= j <
NL. The block exponent comes from the larger of N0 and the largest diagonal
entry of T. With N0 = mantissa 2^exponent formed exactly, g = max(max over
k of T_kk, N0), and s = msb(g) for g > 0 or s = 0 for g = 0.

Both terms come from the channel record alone, so the feedback pass derives
the same exponent as the first pass. Taking N0 into g keeps N0 inside its
format in a faded segment, where T is small and N0 is not.

4.2 Normalization
-----------------

T~_ij = sat_24(shl(T_ij, 22 - s)) per component, and N0~ =
usat_24(shl(N0, 22 - s)). By construction every T~ component and N0~ is
below 2 in magnitude before rounding. A rounding carry can reach 2, which
sat_24 limits for T~ and which the 24 bits of N0~ hold.

4.3 Matched filter
------------------

b_k = sum over n of conj(H_nk) y_n, exact, and b~_k = sat_16(shl(b_k, 12 -
s)) per component. Each component that saturates adds one to the task's
H^H y saturation count. Layers at or above NL are zero. The common scale
2^-s of T~, N0~ and b~ cancels in z and beta, so nothing is scaled back.

5 Array B
=========

5.1 Balanced system
-------------------

The layer exponents u_k of a task (LDL chapter, section 2.3) define U =
diag(2^u_k) and the balanced matrix A' = U A U. Its factors follow from
those of A by shifts alone, L' = U L U^-1 (L'_ij = 2^(u_i - u_j) L_ij) and
D' = U^2 D, so the LDL unit factors A as before and only scales the words
that it writes. Array B solves A' z' = c' with c' = U c, and z = U z'. In
exact arithmetic z equals A^-1 c, because U is diagonal.

Every sum of the substitutions stays in one scale. Each term of row i of
the forward substitution, L'_ij w'_j = 2^u_i L_ij w_j, is in the scale of
c'_i, and each term of row i of the back substitution, conj(L'_ji) z'_j =
2^(-u_i) conj(L_ji) z_j, is in the scale of v'_i. A separate D^-1 exponent
for each layer would not keep the sums in one scale, because the back
substitution adds z_j of other layers into z_i. The exponents bring the
diagonal entries of A' within a factor of four of each other, and with them
the pivots of a well-conditioned A', so D'^-1 loses few bits under one
common exponent, and the strong layers, whose z carries the smallest noise,
keep the full width of the data words. The factor 2^u_k of z_k is folded
into the bias shift sh_k.

5.2 Steps
---------

Array B computes, for every RE of a task and every layer k < NL, with the
parameter set of the task (section 7). L_ij below is the word of L'.

1. c_k = sat_18(shl(b~_k, 2 + u_k)) on the first pass. On the feedback
   pass, c_k = sat_18(rnd(shl(b~_k, 17) - sum over j < NL of T_kj mu_j, 15 -
   u_k)), where T_kj is the set's entry for k <= j and its conjugate for k >
   j.
2. Forward substitution: w_0 = c_0, and w_i = sat_18(rnd(shl(c_i, 12) - sum
   over j < i of L_ij w_j, 12)).
3. Scaling: v_j = sat_18(rnd(dm_j w_j, 17)) per component.
4. Back substitution: z_(NL-1) = v_(NL-1), and z_i = sat_18(rnd(shl(v_i, 12)
   - sum over j > i of conj(L_ji) z_j, 12)).
5. Bias correction: x_k = sat_16(mu_k + rnd(gm_k z_k, sh_k)) per component,
   with mu = 0 on the first pass.

Each sum is formed exactly and rounded once. The output of layers at or
above NL is zero. The shift of step 1 is 0 to 8 on the first pass (2 to 8
in every set that the LDL unit writes, where u_k is never negative on the
first pass) and 9 to 17 on the feedback pass. The scaling step
keeps one guard bit, so v is at most twice w in magnitude (section 9.3).

5.3 Units and stages that take the layer exponents
--------------------------------------------------

The layer exponents change the stages listed in the table below. Every
other stage, and the work of array B per RE, stays as it was. Array B still
issues 72 operations per RE on the first pass and 136 on the feedback pass
at NL = 8, so its rates of 2.25 and 4.25 cycles per RE hold.

.. table:: Stages that take the layer exponents

   =========  ===========================  ======================================================
   Unit       Stage                        Change
   =========  ===========================  ======================================================
   LDL        factor task registers        E and u_k once the last diagonal entry of T~ and
                                           every p_k are in (LDL chapter, section 2.3)
   LDL        factor writer                L' words rounded by 7 - u_i + u_j, written once u is
                                           known, and their range flag
   LDL        inverse program              q' rounded by 19 - 2 (u_i - u_k), issued once u is
                                           known
   LDL        hand-off to the tail         dm from the balanced exponents e_j + 2 u_j, p'_k =
                                           p_k 2^(2 u_k + 4), and d_k and p_k for the own term
   LDL        tail program                 S'' without its own term, S' = S'' + 2 dm, one
                                           operation per layer for the own term o_k, beta with
                                           o_k as its initial term, h less u_k
   LDL        tail writer                  u_k in bits 21 to 18 of word 28 + k
   LDL        SINR pipeline, stage 3       exponent less 2 u_k
   array B    parameter sets               u_k of each layer kept beside the words
   array B    input staging, first pass    c shifted by 2 + u_k and saturated
   array B    T mu rounding, feedback      shift 15 - u_k, rounding constant 2^(14 - u_k)
   array B    scaling rounding             shift 17 in place of 18
   demapper   none                         x and the SINR keep their formats and scale
   packer     none                         LLRs and dB values keep their formats
   =========  ===========================  ======================================================

6 Reciprocal
============

``thm_recip`` takes a positive integer X and returns a mantissa r and the
exponent e = msb(X), with 1 / X close to r 2^(-18-e). It runs in three
steps.

1. Normalize: M = X shifted so that its leading one is bit 17, truncating
   the bits shifted out (M in [2^17, 2^18), u1.17).
2. Table: i = bits 16 to 11 of M, and C = round(2^18 / (1 + (i + 0.5) /
   64)), a u0.18 value from a table of 64 entries.
3. Newton-Raphson: P = M C, E = rnd(2^36 - P, 17), and r = usat_18(rnd(C E,
   18)).

The RTL takes five cycles from X to r and e, and forms P as two products
of 18 by 9 bits that the next stage sums. X is always positive, because the
caller replaces the other inputs first. The LDL unit raises a pivot below
256 (2^-11 in W) to 256, so e is at least 8 for every pivot. It sends a
zero variance or den, and a beta at or below zero, as 1 (LDL chapter,
sections 2.2, 2.4 and 4.3). The table is generated by
``scripts/gen_recip_table.py`` and committed with it.

7 Parameter set
===============

A parameter set holds 80 words of 36 bits, written by the LDL unit into
array B. The words are listed in the table below, and their values are
fixed by the LDL chapter. A complex word holds the in-phase part in bits 17
to 0 and the quadrature part in bits 35 to 18.

.. table:: Parameter set words

   =========  ==================================  ==========================================
   Address    Contents                            Bits and format
   =========  ==================================  ==========================================
   0 to 27    L'_ij for i > j, at                 complex, s5.12
              i (i - 1) / 2 + j
   28 to 35   dm_j and u_j, at 28 + j             [17:0] dm_j in u0.18, [21:18] u_j in
                                                  two's complement
   36 to 43   bias of layer k, at 36 + k          [17:0] gm_k in u0.18, [23:18] sh_k
   44 to 79   T_ij for i <= j, row-major over     complex, s1.16
              the upper triangle of an 8 by 8
              matrix
   =========  ==================================  ==========================================

Words of layers at or above NL are written as zero.

8 LLR
=====

An LLR is ln(P(b = 0) / P(b = 1)) in units of 1/4, so the integer written is
4 lambda, rounded and saturated to -127 to 127 as the demapper's chapter
states. Priors use the same format. The demapper forms lambda with the
layer's SINR limited to 65,535 2^-3 (39.1 dB), so a layer above that limit
gets the LLRs of a layer at it.

9 Error budget
==============

9.1 Working word of the LDL unit
--------------------------------

The accuracy targets of the requirements (the SINR of x within 0.1 dB of
double precision per layer, and at most 0.1% of the bits whose float LLR
magnitude exceeds 2 changing sign) hold for the whole detector. The
model's check (``dv/model/selfcheck.py``, run by ``make model-check``)
holds the LDL unit's own terms tighter, with the reported SINR within 0.01
dB and beta within 10^-4 of double precision with the same prior terms.
Each width is the smallest that meets every limit with a factor of two to
spare.

The binding limit is beta = 1 - p_k (A^-1)_kk. The prior term is N0~ rounded
into W, and its absolute error, multiplied by (A^-1)_kk, goes straight into
beta, so the fraction bits F of the working word are set by beta. The
results of the model for a few F are listed in the table below. Each row
was measured with the model's working word set to F fraction bits and
F + 10 bits in all. The beta error and the reported SINR come from the
model's check, and the SINR of x is the worst layer of the first and the
feedback pass over 1,000 channels of the accuracy run
(``dv/model/accuracy.py --channels 1000 --seed 1``). The SINR of x hardly
moves with F, because the parameter set's own formats and array B set it.
The table was measured before the layer exponents of section 5.1, with
beta formed as 1 - p_k (A^-1)_kk. With them, the F = 19 row reads 4.7
10^-5, 0.0006 dB and 0.0050, 0.0037 dB.

.. table:: LDL word against its error budget

   ====  =====  ============  ==============  ================
   F     Bits   beta error    Reported SINR   SINR of x (dB)
   ====  =====  ============  ==============  ================
   16    26     4.1 10^-4     0.0034 dB       0.0049, 0.0040
   17    27     3.2 10^-4     0.0014 dB       0.0056, 0.0043
   18    28     8.6 10^-5     0.0013 dB       0.0058, 0.0043
   19    29     4.6 10^-5     0.0008 dB       0.0054, 0.0039
   22    32     1.8 10^-5     0.0005 dB       0.0053, 0.0042
   ====  =====  ============  ==============  ================

F = 19 is the smallest with beta inside half its limit, so W is s9.19.
The prior term is limited to just below 16, so a_kk = Tw_kk + p_k stays
below 18 and no longer sets the integer part of W. That part is kept at 9
bits, the range on which the flags of t, V, q and S are defined (LDL
chapter, section 2.6), because a narrower W would change which segments
are flagged. beta takes 21 fraction bits, which give the same error as 24
at F = 19 (4.6 and 4.7 10^-5 by the model's check) and keep the shifts of
its products (e_k - 3 and emin + 2) positive for every unflagged segment.

The widths of the unit that follow from W are listed in the table below.

.. table:: Widths of the LDL unit

   ============================  ======  ============================================
   Quantity                      Bits    Reason
   ============================  ======  ============================================
   W, lane operands              29      s9.19
   pre-add outputs               30      sum of two W words
   partial products              30, 31  15 by 15 and 15 by 16 bits, four a product
   post-add sums                 60      two 30 by 30 products and a rounding constant
   accumulator                   61      seven complex products and the initial term
   Tw (stored T~)                21      s1.19
   prior term p                  23      u4.19, below 16
   balanced prior term p'        26      p 2^(2 u + 4), below 2^26
   E                             5       19 to 20
   u                             4       two's complement, -2 to 6
   q, S, S''                     28      u9.19, larger values flag the segment
   d - p                         24      two's complement, below 2^23 in magnitude
   own term products             42      24-bit d - p or 23-bit p times 18-bit r
   p' S''                        54      26 by 28 bits
   beta                          23      s1.21, saturated below -2^22
   den                           52      24-bit N0~ times 28-bit S
   beta rd                       41      22-bit beta times 18-bit rd
   reciprocal input              52      den
   ============================  ======  ============================================

9.2 Priors nearly certain
-------------------------

A layer whose prior is nearly certain sets the limit of the prior term.
Its beta = 1 - p_k (A^-1)_kk is small. With a limit of 256, one LSB of S_k
moved beta by about 10^-3 for the usual eD of 1, against a beta near 0.002,
and put both SINR figures 0.76 to 1.01 dB away from a double-precision
model with the same limit. With the limit at 16, such a layer is equalized
as if its variance were N0~ / 16, and its beta stays near 0.03 when its
channel is as strong as the others'. The layer exponents give such a layer a
small u_k and so the full precision of S_k (section 5.1), and the own term
of beta (LDL chapter, section 2.7) keeps the error of the pivot's
reciprocal, up to 6.1 10^-5 of 1 / d_k, out of the cancellation.

``make accuracy-low-beta`` runs the feedback pass with the priors of one
layer at a time saturated to the transmitted bits, the other layers'
priors as in the accuracy run, at 5 dB SNR and a VAR_FLOOR of 1. Each
modulation is run over 500 channels for each of the eight layers, 4,000
channels per modulation. The double-precision model takes the block's own
segment variances and no limit on the prior term, so the error of the
limit counts against the targets. The run passes only if the SINR of x
and the reported SINR of every layer are within 0.1 dB of that model,
averaged over the channels, no layer is clamped on beta and at most 0.1 %
of the strong LLRs change sign. The results are listed in the table below.
The SINR figures are the largest magnitude over the layers of fixed less
double, in dB. Beta is the median over the channels of the saturated
layer.

.. table:: Layers with saturated priors against double precision without a limit (``make accuracy-low-beta``)

   ==========  =====  ======  =========  =============  =======  =================
   Modulation  Beta   Beta    SINR of x  Reported SINR  Clamped  Sign changes
               fixed  double
   ==========  =====  ======  =========  =============  =======  =================
   QPSK        0.035  0.0018  0.0012     0.0167         0        0 of 4,607,938
   16-QAM      0.035  0.0018  0.0011     0.0167         0        0 of 9,044,583
   64-QAM      0.035  0.0018  0.0015     0.0167         0        0 of 11,091,439
   256-QAM     0.035  0.0018  0.0012     0.0168         0        0 of 10,298,579
   ==========  =====  ======  =========  =============  =======  =================

The worst reported SINR is that of the other layers, because the block
treats the saturated layer as if its variance were N0~ / 16, where the
unlimited model takes the mapper's variance. The run also prints, for
information, the same figures against the double-precision model with the
same limit, which leaves the arithmetic alone to differ. There, the beta
of the saturated layer is within 1.1 10^-5 of double precision, the SINR of x within 0.0008 dB and the reported SINR within
0.0001 dB, and no strong LLR changes sign.

9.3 Layer power spread
----------------------

``dv/model/accuracy.py --spread 20`` draws each layer's gain uniformly in dB
over a span of 20 dB and scales the gains to a mean power of one. With one
task exponent for D^-1, which the smallest pivot sets, z of a layer 20 dB
above the weakest kept about 7 bits. The spread run then missed its target
on the SINR of x (0.22 dB on the first pass and 0.21 dB on the feedback
pass, 250 channels), and with one layer's priors saturated at 25 dB that
layer's SINR of x was 7.8 dB off and 0.13 % of the strong LLRs changed
sign.

The layer exponents follow from an estimate of the noise of c and z. The
quantization of c_k weighs against the noise of c_k, N0 T_kk, and that of z
against the noise of z_k, beta_k N0 (A^-1)_kk. With c' = U c and z' = U^-1
z, both ratios are balanced when 2^(2 u_k) is proportional to 1 / a_kk,
for a layer with a weak prior (beta near 1, a_kk near T_kk) and for a
layer with a nearly certain prior (beta near T_kk / a_kk) alike. E fixes
the scale so that the strongest first-pass layer has u = 0 and its c keeps
the range of s3.14. By the Cauchy-Schwarz bound on b~_k, whose magnitude
is at most (T~_kk)^(1/2) times that of y~, c'_k of a weak layer then stays
within a factor of 2^(1/2) of the bound of the strongest layer.

The guard bit of the scaling step and the fraction bits of L' were set
with the runs of the table below. A layer whose prior is saturated at 25
dB SNR with a weak channel has a beta down to 0.01, and its z carries
errors of L' and of the rounding of z that 1 / beta magnifies. Each row
gives the worst layer's SINR of x with ``dv/model/accuracy.py --spread 20
--seed 1`` and ``--solve-guard`` and ``--l-frac`` as listed: with
``--saturated --floor 1 --qm 6 --channels 250`` at 25 and 5 dB, and the
first and the feedback pass of the plain run over 1,000 channels.

.. table:: Array B widths against the spread runs

   ===========  ============  ===========  ===========  ===============
   Guard bits   L' fraction   Saturated,   Saturated,   Spread, first
                              25 dB        5 dB         and feedback
   ===========  ============  ===========  ===========  ===============
   0            12            0.0950       0.0188       0.0294, 0.0278
   1            12            0.0684       0.0070       0.0296, 0.0271
   2            12            0.0627       0.0088       0.0290, 0.0269
   1            13            0.0456       0.0097       0.0262, 0.0254
   1            14            0.0393       0.0118       0.0254, 0.0243
   ===========  ============  ===========  ===========  ===============

One guard bit takes the saturated layer at 25 dB to about two thirds of its
target. In a probe of the plain spread run over 1,000 channels, the largest
component of v reached 46,661 of the 131,071 that s3.14 holds (27,805
without the guard bit). A second guard bit gains little. More fraction bits in L' would gain about 0.03 dB, but
in a probe of 4,000 random tasks (1 to 8 layers, 0 to 25 dB spread, -5 to
45 dB SNR, both passes) the balanced L' reached only 1.36 in magnitude, so s5.12
keeps its range, and with it the flag rule on L, for the ill-conditioned
segments that the range serves.

``make accuracy`` runs the spread over 2,000 channels, over 1,000 channels
in IRC mode against the double-precision IRC model, and with the priors of
one layer at a time saturated at 5 and 25 dB SNR over 500 channels a layer
for each modulation. The results are listed in the table below. The SINR
figures are the worst layer of fixed less double, in dB, and the saturated
runs give the worst over the four modulations. No run clamped a layer or
flagged a segment.

.. table:: Spread runs of ``make accuracy`` (seed 1)

   ========================  ========  =========  =============  ==================
   Run                       Pass      SINR of x  Reported SINR  Sign changes
   ========================  ========  =========  =============  ==================
   spread, 2,000 channels    first     0.0272     0.0025         2 of 9,038,119
                             feedback  0.0256     0.0025         0 of 9,039,846
   IRC spread, 1,000         first     0.0863     0.0004         53 of 4,384,707
                             feedback  0.0835     0.0004         56 of 4,393,982
   saturated, 5 dB           feedback  0.0078     0.0077         0 of 29,859,328
   saturated, 25 dB          feedback  0.0696     0.0028         73 of 45,766,904
   ========================  ========  =========  =============  ==================

10 Interference rejection combining
===================================

10.1 Data path
--------------

In IRC mode the noise of a segment is the 16 by 16 covariance R from the
channel record in place of N0 I. The LDL unit factors R = L_R D_R L_R^H
with its covariance program (section 10.3) and writes the whitening set
(section 10.4) into array B. Array B's Whiten operation (section 10.5)
forms X = R^-1 H for the NL columns of H and the whitened Gram matrix T_w
= H^H X, normalized with the block exponent s_w. Array A filters every RE
with X^H in place of H^H, and the factor program takes T~_w and N0~_w in
place of T~ and N0~. The noise of the whitened domain is unit, so N0~_w is
the value 1 under the block exponent.

Every step after Whiten is the step of sections 4 to 7 with its inputs
renamed. In particular b~_k = sat_16(shl(sum over n of conj(X_nk) y_n, 12 -
s_w)) per component, with its saturations counted as in section 4.3, and the
factor program of the LDL chapter, section 2, runs unchanged on T~_w, N0~_w
and s_w. The layer exponents therefore come from the diagonal of T~_w and
from N0~_w, and a spread of the layers' powers is served as in section
9.3. The feedback pass reads T~_w, N0~_w, s_w and the covariance flag from
the whitened Gram record of the matched-filter store.

10.2 Formats
------------

The IRC quantities are listed in the table below. R and e_R are given by
the interface chapter, and R_ij here is the integer of the record.

.. table:: IRC formats

   ==================  ===========  ==========================================================
   Quantity            Format       Notes
   ==================  ===========  ==========================================================
   R_ij                s15.0        per component, upper triangle, R = R_ij 2^e_R in y LSB
                                    squared, quadrature of a diagonal entry ignored
   e_R                 u5           0 to 31
   sR                  u4           msb of the largest diagonal entry, 0 to 14
   R entries in W      s9.19        29 bits, the LDL working word
   L_R, to array B     s7.10        18 bits
   dmR, to array B     u0.18        D_R^-1 mantissa, common exponent eDR
   k_x                 u6           0 to 45, unit exponent of the whitening set
   xsh                 u4           1 to 14, output shift of X
   hs (Whiten)         s4.0         5 bits, column exponent, -4 to 11, never -1
   ex (Whiten)         u2           output exponent, 0 to 3
   k_w (Whiten)        u6           0 to 45, k_x - ex, X = X~ 2^-k_w
   w (Whiten)          s17.0        18 bits, in units of 2^-hs_k H LSB
   v, z (Whiten)       s17.0        18 bits, v = 2^(1 - eDR) D_R^-1 w with D_R in W
   X~                  s15.0        16 bits, to array A's operand store
   T_w (exact)         s36.0        per component
   s_w                 u6           0 to 46
   T~_w                s1.22        24 bits, as T~
   N0~_w               u1.22        24 bits, as N0~
   ==================  ===========  ==========================================================

10.3 Covariance program
-----------------------

The covariance program runs Algorithm 1 at n = 16 with the working word,
reciprocal and rounding of the factor program and a pivot threshold of its
own, theta_R = 2^-13 (the integer 64 in W). Indices run over 0 to 15 and
j < i for an entry of L_R.

1. Normalize: g_R = max over k of R_kk (in-phase part, signed). If g_R <= 0
   the segment is flagged and sR = 0, else sR = msb(g_R).
2. Enter W: a_ij = shl(R_ji, 19 - sR) conjugated for i > j, and a_kk =
   shl(R_kk, 19 - sR) real. The largest diagonal entry lies in [1, 2). A
   component outside the 29-bit range flags the segment and is saturated.
3. Factor as in the LDL chapter, section 2.4, for j = 0 to 15: d_j,
   (r_j, e_j) = recip(max(d_j, 64)), t_ij and l_ij. The sums hold up to
   15 complex products and their initial term.
4. Whitening words: LR_ij = sat_18(rnd(l_ij, 9)) per component (s7.10).
   emin = min over j of e_j, dmR_j = rnd(r_j, e_j - emin) and eDR = 19 -
   emin, so that 1 / d_j is close to dmR_j 2^-18 2^eDR in W.
5. Scale: k = sR + e_R - eDR, k_x = max(k, 0) and xsh = 1 + max(-k, 0).

The covariance flag is raised when any of these holds:

* g_R <= 0, or an entry outside W in step 2
* d_j < 64 for some j
* rnd(l_ij, 9) lies outside -2^17 to 2^17 - 1 in either component
* the rounded sum of t_ij lies outside the 29-bit range in either component

Because d_j >= 64 gives e_j >= 6 and a pivot never exceeds the largest
diagonal entry by more than a rounding step, eDR lies in 0 to 13, k_x in 0
to 45 and xsh in 1 to 14. The shift of step 4 of the factorization is
therefore at least 5. Where k >= 0, 2^k_x is the smallest pivot of R in
y LSB squared to within a factor of two, and the whitened domain is scaled
so that this noise level is one unit. Whiten lowers that unit by its
output exponent for a strong channel (section 10.5). A smaller R (noise
below one LSB squared) keeps k_x = 0 and scales X down by xsh instead.

10.4 Whitening set
------------------

A whitening set holds 137 words of 36 bits, written by the LDL unit into
array B. A complex word holds the in-phase part in bits 17 to 0 and the
quadrature part in bits 35 to 18, as in the parameter set. The words are
listed in the table below.

.. table:: Whitening set words

   =========  ==================================  ==========================================
   Address    Contents                            Bits and format
   =========  ==================================  ==========================================
   0 to 119   LR_ij for i > j, at                 complex, s7.10
              i (i - 1) / 2 + j
   120 to     dmR_j, at 120 + j                   [17:0] u0.18
   135
   136        scale and flag                      [5:0] k_x, [9:6] xsh, [10] covariance
                                                  flag
   =========  ==================================  ==========================================

A flagged set has every word zero except bit 10 of word 136, so k_x = 0
and xsh = 0. Every bit not listed is zero.

10.5 Whiten
-----------

Array B computes, for each column k < NL of H (s15.0) and with the
whitening set of the task:

1. Column exponent and forward substitution: with P_k the largest
   magnitude of any component of column k of H and m_k = msb(max(P_k, 1)),
   hs_k = 11 - m_k, except that hs_k = 0 where m_k = 12. Then w_i =
   sat_18(rnd(shl(H_ik, 10 + hs_k) - sum over j < i of LR_ij w_j, 10)) for
   i = 0 to 15, the sum being empty for i = 0.
2. Scaling: v_j = sat_18(rnd(dmR_j w_j, 17)) per component. The guard bit
   keeps the precision of v in the directions of the large pivots, where
   dmR_j is small.
3. Back substitution: z_15 = v_15, and z_i = sat_18(rnd(shl(v_i, 10) - sum
   over j > i of conj(LR_ji) z_j, 10)).
4. Output: with P the largest P_k over the columns k < NL, ex =
   min(max(msb(max(P, 1)) - 12, 0), k_x), and X~_ik = sat_16(shl(z_i,
   -(xsh + hs_k + ex))) per component.
5. Gram: T_w,ij = sum over n of conj(H_ni) X~_nj, exact, for i <= j < NL.
   A diagonal entry keeps its in-phase part, and its quadrature is zero.
6. Block exponent: k_w = k_x - ex, g_w = max(max over k of T_w,kk,
   2^k_w), and s_w = msb(g_w).
7. Normalization: T~_w,ij = sat_24(shl(T_w,ij, 22 - s_w)) per component,
   and N0~_w = usat_24(shl(2^k_w, 22 - s_w)).

Each sum is formed exactly and rounded once. Every component of w, v, z
and X~ that saturates adds one to the task's H^H y saturation count. The
normalization of step 7 runs in array B after its sums, and T~_w, N0~_w,
s_w and k_w travel with X~ to array A's operand store. X~ of layers at or above NL and T~_w entries of those
layers are zero. X = X~ 2^-k_w approximates R^-1 H in units of the inverse
y LSB, so T_w 2^-k_w approximates H^H R^-1 H and 2^k_w is the unit noise
of the whitened domain.

The column exponent brings the peak of a column to bit 11 from below and
from above. A peak at bit 12 keeps its scale, so every segment whose H
has no component of 2^13 or more in magnitude gives the same results as a
column exponent limited to 0 to 11. The shift 10 + hs_k of step 1 lies
between 6 and 21, so H enters every row exactly, and where hs_k < 0 the
first row w_0 is H_0k rounded by -hs_k bits. The initial term of a forward
sum stays below 2^23 in magnitude.

The output exponent ex lowers X~ and the unit noise together. Before
saturation, the largest component of 2^k_x R^-1 H reached 1.90 times the
peak of H with four interferers at 25 dB and 2.84 times with eight
interferers at 20 dB (H at rms 2^13, 10,000 segments each, model probes).
ex holds X~ below about 2^13 times that ratio, so X~ saturates only past a
ratio of four, the headroom that a channel whose peak lies at bit 12 has
with ex = 0. ex is limited to k_x so that the unit noise 2^k_w stays an
integer.

The output shift xsh + hs_k + ex lies between -4 and 29 over the values
of the fields. With the sets of the covariance program (xsh >= 1) it is
negative only where k_x limits ex. A negative shift is a left shift, and
its result is saturated like any other. A shift of 18 or more gives X~ =
0 for every 18-bit z. hs_k and ex appear in no token, register or record,
and k_w replaces k_x on Whiten's output.

10.6 Flagged covariance
-----------------------

A flagged whitening set makes Whiten's steps give X~ = 0 and T_w = 0, so
s_w = 0 and N0~_w = 2^22 (the value 1) follow from steps 6 and 7 without a
special case. The flag travels with T~_w to the factor program and into
the whitened Gram record. The factor program of a task whose covariance
flag is set outputs the values of a flagged segment (LDL chapter, section
2.6), whatever its own pivots, and the statistics record names the
covariance as the cause. The feedback pass takes the flag from the record
and does the same.

10.7 Error budget and range of R
--------------------------------

The IRC widths are held to the accuracy targets of the requirements (the
SINR of x within 0.1 dB of a double-precision IRC model per layer, and at
most 0.1% of the bits whose float LLR magnitude exceeds 2 changing sign),
measured by the IRC accuracy run (verification chapter, section 4). The
double-precision model whitens with the Cholesky factor of the same 16-bit
R record, so the record's own rounding is not counted against the design.

The integer bits of L_R follow from theta_R. A pivot above theta_R bounds
the magnitude of l_ij below (2 / theta_R)^(1/2) = 2^7, so s7.10 holds
every L_R entry of an unflagged segment and leaves 10 fraction bits. The
guard bit of Whiten's scaling step sets the precision of v in the directions of strong
interference, where the pivots are large. Each row of the table below was
measured with ``dv/model/accuracy.py --irc --channels 1000 --seed 1`` and
the fraction bits and guard bits set by ``--lr-frac`` and ``--v-guard``.
The SINR of x is the worst layer of the first and the feedback pass, with
four interferers at 10 dB (condition number of R from 172 to 434) and at
25 dB (6,187 to 21,904). The reported SINR was within 0.001 dB at 10 dB
and 0.010 dB at 25 dB in every row, and no row changed the sign of more
than 0.001% of the bits.

.. table:: IRC widths against their error budget

   ============  ===========  ================  ================
   L_R fraction  Guard bits   SINR of x (dB),   SINR of x (dB),
                              10 dB             25 dB
   ============  ===========  ================  ================
   8             2            0.0210, 0.0195    0.0650, 0.0622
   9             2            0.0206, 0.0180    0.0385, 0.0348
   10            2            0.0201, 0.0177    0.0308, 0.0289
   12            2            0.0194, 0.0186    0.0267, 0.0250
   10            0            0.0400, 0.0381    0.0537, 0.0513
   10            1            0.0296, 0.0276    0.0458, 0.0420
   10            3            0.0183, 0.0159    0.0287, 0.0263
   ============  ===========  ================  ================

One guard bit is the fewest that keeps every figure within half its
target (the rows were measured before the column exponents of section
10.5). A second guard bit would gain about 0.01 dB, but v of the smallest
pivot is up to 2^(1 + guard) w, and the guard bit already limits w to
2^16 before v saturates. L_R keeps 10 fraction bits, because 9 leave
little margin at 25 dB.

The column exponents of Whiten's step 1 serve a spread of the layers'
powers. Without them, a column of H 10 dB below the others kept about 3 bits
fewer in w, v and z, and the IRC run with a 20 dB spread
(``dv/model/accuracy.py --irc --spread 20 --channels 1000 --seed 1``) put
the SINR of x 0.111 dB (first pass) and 0.108 dB (feedback pass) from the
double-precision IRC model. The column shift is exact, because R^-1 is
linear and the output shift takes it back. The peak bit was set with that
run and with the run of four interferers at 25 dB (``--irc --inr 25
--channels 1000 --seed 1``), each with ``--column-peak`` as listed in the
table below. A higher peak leaves less room for the growth of w in the
directions of strong interference, and bit 11 is the highest that keeps the
25 dB run free of saturations. These runs were made with a column exponent
limited to 0 to 11 and no output exponent.

.. table:: Column peak of Whiten against the IRC spread run

   ==========  =================  =============  =================  =============
   Peak bit    Spread run (dB)    Saturations    25 dB run (dB)     Saturations
               first, feedback                   first, feedback
   ==========  =================  =============  =================  =============
   none        0.1114, 0.1082     0              0.0445, 0.0416     0
   11          0.0766, 0.0742     0              0.0442, 0.0413     0
   12          0.0707, 0.0684     0              0.0328, 0.0303     1
   13          0.0645, 0.0617     0              0.4556, 0.4371     29
   14          0.0904, 0.0885     2              not run
   ==========  =================  =============  =================  =============

Channels stronger than rms 2^11 take the negative column exponents and
the output exponent of section 10.5. ``dv/model/accuracy.py --irc --h-rms
13`` draws H at rms 2^13, with N0 and the interferers scaled with it, so
that the column peaks lie at bits 12 to 14. With a column exponent limited
to 0 to 11, four interferers at 25 dB (``--inr 25 --channels 1000 --seed
1``) gave 39 saturations in 14 of the 995 segments whose condition number
of R is at most 20,000, 7 segments were then flagged, the SINR of x missed
its target (0.1505 dB on the first pass) and 0.93% of the strong LLRs
changed sign. The runs of ``make accuracy`` at rms 2^13 give the figures
of the table below. The SINR figures are the worst layer, fixed less
double, and the saturations count every segment. Each run fails on any
Whiten saturation in a segment whose condition number of R is at most
20,000 (``--no-whiten-saturation 20000``). The 25 dB run is judged on that
alone (``--saturation-only``), because 64 of its segments lie above that
range and one of them is flagged, so its SINR figures are given for
information. Eight layers at rms 2^13 put y at about rms 2^14.5, and the
16-bit samples clip (4.9% of the components at 10 dB, 10.2% at 25 dB).
Both models take the same clipped samples, which hold the SINR of x near
17 dB. The run of two layers, which clips 0.06% of the components, gives
the SINR of x at full quality.

.. table:: Whiten with H at rms 2^13 (``make accuracy``, seed 1)

   ==============================  ========  =========  ==========  ====================  ===========
   Run                             Pass      SINR of x  Reported    Sign changes          Saturations
   ==============================  ========  =========  ==========  ====================  ===========
   8 layers, 10 dB, 2,000 chan.    first     0.0016     0.0004      28 of 9,129,644       0
   8 layers, 10 dB, 2,000 chan.    feedback  0.0013     0.0004      18 of 9,129,765       0
   2 layers, 10 dB, 2,000 chan.    first     0.0009     0.0003      0 of 2,303,922        0
   2 layers, 10 dB, 2,000 chan.    feedback  0.0012     0.0003      0 of 2,303,919        0
   8 layers, 25 dB, 10,000 chan.   first     0.0009     not finite  6,118 of 45,448,149   0
   8 layers, 25 dB, 10,000 chan.   feedback  0.0005     not finite  5,968 of 45,449,303   0
   ==============================  ========  =========  ==========  ====================  ===========

The 10 dB runs had condition numbers of R from 148 to 502 and the 25 dB
run from 5,420 to 73,991, and the reported SINR of its one flagged
segment is not finite. Columns peaked at bit 12 in about 0.5% of the
cases, at bit 13 in 85% and at bit 14 in 14%. No run drew a component of -2^15,
which the unit set ``sub.irc_strong`` covers bit for bit (verification
chapter, section 2.9).

The IRC runs at rms 2^11 without a spread keep their figures, because no
component of their H reaches 2^13. The spread run of ``make accuracy``
has columns at bit 13 (84 of 8,000), and its SINR of x moved from 0.0766
and 0.0742 dB to 0.0863 and 0.0835 dB, with 53 and 56 sign changes in
place of 27 and 29. Most of the change comes from ex, which costs the weak
columns of such a segment a bit of X~. A variant of the model with ex
stepping from bit 14 instead gave 0.0779 and 0.0754 dB, but its X~ would
saturate past a ratio of two (section 10.5), which eight interferers at 20
dB reach.

The widths that follow for the LDL unit and array B are listed in the
table below. The covariance program runs on the LDL unit's lanes and keeps
their 61-bit accumulator. An l whose rounded value lies outside s7.10 flags
the segment (section 10.3), so every sum of an unflagged segment stays
below 2^59, and the sum of a flagged segment is not used.

.. table:: Widths of the IRC operations

   ============================  ======  ============================================
   Quantity                      Bits    Reason
   ============================  ======  ============================================
   R entries in W                29      s9.19, the factor program's word
   covariance accumulator        61      fifteen products of a W word and an l
                                         below 2^26 and the initial term, the LDL
                                         lane's accumulator
   L_R, lane operand             18      s7.10, range from theta_R
   dmR, lane operand             18      u0.18, as dm
   w, v, z                       18      array B's data word
   hs                            5       -4 to 11, from the peak of one column of H
   ex                            2       0 to 3, from the peak of the task's H
   Whiten output shift           6       xsh + hs + ex, -4 to 29
   forward and back sums         40      fifteen 18 by 18 products, rounded by 10
   X~, lane operand              16      H's own width, so T_w uses H's lane path
   T_w sum                       37      sixteen 16 by 16 complex products, s36.0
   ============================  ======  ============================================

An R whose condition number is below 2^13 = 8,192 is never flagged,
because its smallest eigenvalue, and so every pivot, then exceeds theta_R
times its largest diagonal entry, apart from rounding. The accuracy
targets hold from a condition number of 1 (R = N0 I) up to about 20,000,
the largest seen in the runs above (21,904). With four interferers at 27
dB (``--inr 27 --seed 2``, condition numbers up to 246,936) 3 of 1,000
segments were flagged and the figures missed their targets. At about 30 dB
per interferer the 16-bit record of R no longer holds the noise floor and is not positive definite.
The specification therefore states the range of R's condition number as 1
to 20,000. Over that range Whiten takes H over its whole 16-bit range
without a saturation, as the runs at rms 2^13 show for column peaks up to
bit 14.

11 Precoder weights
===================

11.1 Data path
--------------

A precoder task computes the downlink RZF weights of one PRB from its
channel record. The record holds S (16 by NL, column l the channel of layer
l, in the y LSB) and N0, which serves as lambda. The weights are W =
conj(S A^-1) with A = S^H S + lambda I. Row m of W, read as a column, is
v_m = A^-1 s_m^H, where s_m is row m of S, so W_mk is the entry k of v_m.
Each v_m is the first-pass solve of an RE whose matched-filter output is
s_m^H, and the task runs as a first-pass task of 16 REs (RE m for antenna
m) with the steps listed below.

1. Array A forms T = S^H S, T~, N0~ and the block exponent s exactly as in
   section 4, and the scale RSC of the right-hand sides (section 11.3).
2. The LDL unit runs the first-pass factor program of the LDL chapter,
   section 2, on T~ and N0~, with its flags, and writes the parameter set
   with the bias words of section 11.4.
3. Array A writes b~ of the 16 REs into the segment buffer ring from its
   operand store (section 11.3).
4. Array B solves every RE with the program of section 5.2, unchanged, so
   its output x is z rounded to 16 bits (section 11.4).
5. The demapper sums the squared magnitudes of each layer over the 16 REs,
   takes the inverse square roots, scales every x into a weight and forms
   the column powers (sections 11.5 to 11.8).

The block exponent, RSC, the task exponent of D'^-1 and the layer
exponents are common to a layer's 16 values, so they cancel in a
per-layer normalization. They do not cancel across layers, so a total
normalization and the column powers take them from the exponent f_k that
the Solve token carries for each layer (section 11.4).

11.2 Formats
------------

The quantities of a precoder task are listed in the table below.

.. table:: Precoder formats

   ==================  ===========  =======================================================
   Quantity            Format       Notes
   ==================  ===========  =======================================================
   S, N0               as y, H, N0  channel record, lambda = N0
   t                   u6           msb of the largest T_kk, 0 if T is zero
   RSC                 s4.0         5 bits, -4 to 13
   b~                  s3.12        16 bits, conj(S) 2^RSC, in the ring
   x (array B)         s15.0        16 bits, rnd(z, 2) of array B's z
   f_k                 s7.0         8 bits, -7 to 62, in the SINRE field
   P_k                 u36          sum over m of abs(x_mk)^2, exact
   P (total)           u51          sum over k of P_k 4^(F - f_k), exact
   M                   u2.16        18 bits, normalized input of the inverse square root
   Y                   u0.15        15 bits, table seed
   D                   s(-5).20     16 bits, Newton-Raphson correction
   y, g                u1.17        18 bits, inverse square root and gain
   C_NL                u1.14        15 bits, sqrt(NL) mantissa
   W                   s1.14        16 bits, saturated, per component
   column power        s7.8         16 bits, dB, in the DB field
   ==================  ===========  =======================================================

W is s1.14, whose range of -2 to 2 holds every component of a per-layer
normalized weight, which is at most 1 in magnitude, and of a total
normalized column of squared norm up to 4. A weight can exceed 2 only under
total normalization, where a column that holds more than half of the power
NL concentrates it on one antenna. Such a component saturates and is
counted (section 11.7). The format keeps one more fraction bit than s2.13,
whose range of 4 would hold every weight up to NL = 8 (at most 8^(1/2))
but whose saturation could never occur. Neither format limits the
accuracy (section 11.11).

11.3 Right-hand sides
---------------------

With T_max the largest diagonal entry of the exact T, t = msb(T_max) (0 if
T_max = 0) and RSC = floor((27 - t) / 2). t is the channel's own term of
the block exponent (s = t unless N0 exceeds T_max). RE m of the task holds
for every layer k < NL

* b~_mk = sat_16(shl(S_mk,re, RSC)) + j sat_16(shl(-S_mk,im, RSC)),

that is conj(S_mk) 2^RSC, and zero for the layers at or above NL. The shift
rounds half up when RSC is negative, as shl does. The ring entries are
ordinary H^H y words, and the H^H y saturation count of the task stays
zero.

Neither b~ nor array B's staged c = shl(b~, 2 + u_k) of section 5.2 can
saturate. abs(S_mk)^2 <= T_kk < 2^(t+1) gives abs(b~_mk) < 2^14. The layer
exponents of the LDL chapter, section 2.3, satisfy 4^u_k < 2 (Tw_max + p)
/ (Tw_kk + p), and (Tw_max + p) / (Tw_kk + p) <= Tw_max / Tw_kk for p >=
0. With Tw_kk equal to T_kk 2^(19-s) up to rounding, T_kk 4^u_k < 2 T_max,
so abs(c_mk)^2 = 16 abs(b~_mk)^2 4^u_k < 32 4^RSC T_max < 2^(2 RSC + t +
6) <= 2^33, which leaves a factor of two for the roundings of Tw and b~.
The model's
check (``make model-check``) drives peaked columns, full-scale entries and
lambda from 0 to 1,000 T_max through both words, and the largest values it
reports are 15,874 for b~ and 64,576 for c.

Taking t in place of s keeps the right-hand sides near the top of their
word when lambda exceeds T_max. In a probe of 300 single layers with lambda
up to 10 T_max, s in place of t lost up to two bits of x and put the
weights up to 5.6 LSB from conj(s) / norm(s). With t, ``make model-check``
finds them within 2.4 LSB.

11.4 Factor program and solve
-----------------------------

The LDL unit runs the factor program of the LDL chapter, section 2, on the
task as on a first-pass task, with p_k = rnd(N0~, 3), and flags it by the
rules of that chapter's section 2.6. An unflagged precoder task writes the
parameter set of the LDL chapter, section 2.9, with every bias word of a
layer k < NL replaced by gm_k = 2^17 and sh_k = 19. Array B's step 5 then
gives

* x_mk = sat_16(rnd(z_mk, 2)) per component,

with z the s3.14 output of the back substitution. Array B is unchanged and
runs 72 operations per RE at NL = 8. A flagged task writes the all-zero set
of the LDL chapter, section 2.6, so every x is zero.

The Solve token of an unflagged precoder task carries in the SINRE field
of each layer k < NL

* f_k = s + RSC + emin - 18 - u_k,

with emin and u_k of the LDL chapter, sections 2.5 and 2.3, and zero for
the layers at or above NL. SINRM and DB are zero, and a flagged task has
every f_k zero. x_mk is close to v_mk 2^f_k, where v_mk is the entry of
the unnormalized conj(S A^-1) in units of the inverse y LSB. This follows
from b~ = conj(s_m) 2^(RSC-12) in value, A~ = A 2^-s and the scale 2^(1 -
eD - u_k) of array B's z (LDL chapter, section 2.7), with eD = 19 - emin.
f_k lies in -7 to 62, because s + RSC lies in 13 to 59, emin in 4 to 21
and u_k in 0 to 6 on a first-pass task. The layer exponents keep the
weights of the weak layers in the full width of x, as on the first pass.

11.5 Squared magnitudes
-----------------------

For each layer k < NL the demapper forms

* P_k = sum over m = 0 to 15 of (x_mk,re^2 + x_mk,im^2),

exact in 36 bits. Each square is formed as abs(X) times -abs(X) and
subtracted, so that the operands fit the multipliers (section 11.10).

11.6 Inverse square root
------------------------

rsqrt(P) takes an integer P > 0 and returns y and j with 1 / P^(1/2) close
to y 2^(-17-j). It runs in three steps.

1. Normalize: n = msb(P), j = floor(n / 2) and M = shl(P, 16 - 2 j) with
   the bits shifted out truncated, so M lies in [2^16, 2^18) (u2.16, the
   value P 4^-j in [1, 4)).
2. Table: i = 32 + bits 16 to 12 of M if bit 17 of M is set, else bits 15
   to 11 of M, and Y = Q(i), with Q(i) = round(2^15 / m_i^(1/2)) for m_i =
   1 + (i + 0.5) / 32 when i < 32 and m_i = 2 (1 + (i - 32 + 0.5) / 32)
   otherwise. Every entry lies in 16,448 to 32,515.
3. Newton-Raphson: E = rnd(M Y, 15), D = rnd(2^31 - E Y, 11) and y = 4 Y +
   rnd(Y D, 19).

Step 3 is y = Y (1 + (1 - M Y^2) / 2), with Y in u0.15 and E = M Y in
u2.16, close to M^(1/2). E lies below 2^18, abs(D) is at most 16,162 and y
below 2^17. The relative error of y 2^(-17-j) against 1 / P^(1/2) is at
most 9.4 10^-5, of which the step leaves 1.5 (1/128)^2 = 9.2 10^-5 and the
roundings and the truncation of M the rest (``make model-check`` checks
every M and 100,000 random P below 2^51). The table Q is generated by
``scripts/gen_rsqrt_table.py`` into ``rtl/thm_dmp_rsqrt_table.v`` and
committed with it.

11.7 Weights
------------

The NORM bit of the task selects the gain g_k and shift h_k of each layer k
< NL.

* NORM = 0 (every column of unit norm): (g_k, j_k) = rsqrt(P_k) and h_k =
  j_k + 3.
* NORM = 1 (sum of the squared magnitudes of W equal to NL): F = max over
  k < NL of f_k, d_k = F - f_k, P = sum over k < NL of P_k 2^(2 d_k) (exact,
  51 bits), (y, j) = rsqrt(P), g_k = rnd(y C_NL, 14) for every k and h_k =
  j + 3 - d_k - a_NL.

Each component of every x_mk is then scaled as

* W_mk = sat_16(shl(x_mk g_k, -h_k)) per component, s1.14,

so h_k is a right shift with rounding half up, or a left shift when
negative. Each component that saturates adds one to the PRB's weight
saturation count WSAT. d_k lies in 0 to 6, because f_k differs between
layers only by u_k. sqrt(NL) is C_NL 2^(a_NL - 14), with the values of the
table below, generated by ``scripts/gen_rsqrt_table.py`` into
``rtl/thm_dmp_root_table.v``. g_k is below 2^18, because y is at most 2^17
and C_NL below 2^15.

.. table:: sqrt(NL) for the total normalization

   ====  ======  =====
   NL    C_NL    a_NL
   ====  ======  =====
   1     16384   0
   2     23170   0
   3     28378   0
   4     16384   1
   5     18318   1
   6     20066   1
   7     21674   1
   8     23170   1
   ====  ======  =====

Because x_mk is v_mk 2^(F - d_k) up to rounding, W_mk is v_mk over the
norm of its column under NORM = 0, and v_mk (NL / sum of abs(v)^2)^(1/2)
under NORM = 1.

11.8 Column powers
------------------

For each layer k < NL the column power is the squared norm of column k of
the unnormalized conj(S A^-1) in units of the inverse y LSB squared, sum
over m of abs(x_mk)^2 4^-f_k. Its dB value is formed with the SINR dB
conversion of the LDL chapter, section 2.8, and its table G:

1. n = msb(P_k) and m = shl(P_k, 15 - n). If m = 2^16 then m = 2^15 and n
   is incremented.
2. DB_k = sat_16(rnd(197283 (n - 2 f_k) + G(i), 8)), s7.8, with i = bits
   14 to 9 of m.

This undoes every internal scale (s, RSC, emin and u_k) through f_k. The
error against 10 log10 of the double-precision column power is below 0.04
dB, as for the SINR, and ``make model-check`` reports at most 0.033 dB.
DB of a layer at or above NL is zero. The demapper writes DB into the DB
field of the token, from which the packer writes the statistics record.

11.9 Flags and thresholds
-------------------------

A precoder PRB is flagged when the LDL unit flags its task (FLAG), when a
beat of its channel record failed (ERR), or when its zero-norm bit ZNORM is
set. ZNORM is set when neither FLAG nor ERR is set and P_k < 2^12 for some
k < NL, an rms of 16 LSB of x per antenna, below which the direction of
the column keeps fewer than five bits. A zero channel column gives P_k = 0
under any lambda > 0, because its row and column of A hold lambda alone.
A flagged PRB writes every weight and every DB as zero and counts no
saturation. The thresholds are listed in the table below, with their
names in ``dv/model/precoder.py``.

.. table:: Precoder thresholds

   =============================  ==================================  =================
   Case                           Rule                                Model constant
   =============================  ==================================  =================
   zero-norm column               P_k < 2^12                          ZNORM_THRESHOLD
   pivot                          d_j < 256 in W (LDL chapter,        ldl.PIVOT_THRESHOLD
                                  section 2.6)
   two identical columns, clear   lambda >= 2^-7 T_max                TWIN_CLEAR
   two identical columns, flag    lambda <= 2^-11 T_pair              TWIN_FLAG
   =============================  ==================================  =================

lambda = 0 gives zero-forcing. A rank-deficient S then leaves a pivot of
rounding size and flags by the pivot threshold, as does a zero column.
With two identical columns k1 and k2 (T_pair = T_k1k1), the exact pivot of
the second is about 2 lambda, and the forward substitution of its layer
cancels down to lambda / T_pair of its right-hand side, so x keeps about
13 + log2(lambda / T_pair) bits. At lambda >= 2^-7 T_max no PRB is flagged and
its weights lie within 2.2% (relative Frobenius norm) of double-precision
RZF. At lambda <= 2^-11 T_pair every PRB is flagged, by ZNORM down to
about 2^-13 and by the pivot below. Between the two either can occur. A
layer whose a_kk = T_kk + lambda lies below 2^-11 of the block's scale 2^s
flags by the pivot threshold as on the first pass, so at a small lambda a
layer may lie at most about 33 dB below the strongest. ``make
model-check`` runs 200 random pairs of 2 to 8 layers with a layer spread
up to 20 dB at each bound.

11.10 Multipliers
-----------------

The demapper forms every product of a precoder task on its eight
multipliers, and each product takes an unsigned operand of at most 18 bits
and a signed operand of 16 bits, the shape of the product a X of the
demapper chapter, section 3.3. The products of one PRB are listed in the
table below.

.. table:: Demapper products of a precoder PRB

   ======================  ==================  ===============  ===============
   Product                 Unsigned operand    Signed operand   Count per PRB
   ======================  ==================  ===============  ===============
   square                  abs(X), 16 bits     -abs(X)          32 NL
   M Y                     M, 18 bits          Y, 15 bits       NL or 1
   E Y                     E, 18 bits          Y                NL or 1
   Y D                     Y                   D, 16 bits       NL or 1
   y C_NL (NORM = 1)       y, 18 bits          C_NL, 15 bits    1
   weight                  g_k, 18 bits        x, 16 bits       32 NL
   dB octave               197283, 18 bits     n - 2 f_k        NL
   ======================  ==================  ===============  ===============

At NL = 8 a PRB takes 512 products for the squares and weights, 64 cycles
of the eight multipliers, and at most 32 for the rest, whose three steps of
the inverse square root run in order.

11.11 Accuracy
--------------

The downlink SINR of layer k with weights W is

* SINR_k = abs(s_k^T w_k)^2 / (sum over j != k of abs(s_k^T w_j)^2 + NL sigma^2),

where s_k is column k of S, w_j column j of W, and sigma^2 the noise
variance of each user. The term NL sigma^2 follows from a total transmit
power of one, W / NL^(1/2) with unit-energy symbols, which both
normalizations give when the sum of abs(W_mk)^2 is NL. The SNR is the mean
squared magnitude of an entry of S over sigma^2, so sigma^2 is the N0 of
``dv/model/stimulus.py`` at that SNR, and lambda = NL sigma^2 (the RZF
regularization for unit total power) is written into the record's N0
field. The double-precision model (``dv/model/double_model.py``) computes
conj(S A^-1) with the same quantized S and the lambda of the encoded
field, and normalizes it exactly.

``python3 dv/model/accuracy.py --precoder`` compares the mean over the
channels of SINR_k in dB with the model's weights and with the double
weights of the same normalization, for each layer k, and fails when the
worst layer differs by more than 0.1 dB or any PRB is flagged. ``make
accuracy`` runs 10,000 channels of 8 layers, 10,000 channels of 1 to 8
layers drawn for each channel, and 2,000 channels of 8 layers with a
gain spread of 20 dB (section 9.3), all i.i.d. Rayleigh at 25 dB SNR. The
results of seed 1 are listed in the table below, with the worst layer of
fixed less double.

.. table:: Precoder accuracy (``make accuracy``, seed 1)

   =================  ==========  ===========  ===========  =============  ================
   Run                Norm        Worst layer  Double mean  Condition of   lambda / T_max
                                  (dB)         (dB)         A
   =================  ==========  ===========  ===========  =============  ================
   8 layers           per layer   -0.0010      25.28        4.9 to 52.7    6.7 to 18 10^-4
                      total       -0.0012      25.08
   1 to 8 layers      per layer   -0.0005      27.39        1.0 to 54.4    0.8 to 18 10^-4
                      total       -0.0006      27.22
   20 dB spread       per layer   -0.0026      22.39        15.5 to 582    1.8 to 13 10^-4
                      total       -0.0037      19.43
   =================  ==========  ===========  ===========  =============  ================

No PRB was flagged and no weight saturated, and the worst figure is more
than 25 times below the target. The error budget at this point was taken
in a probe of 2,000 channels of 8 layers with per-layer normalization,
whose worst layer was 0.0010 dB from double precision. An exact
normalization of the same x gave 0.0008 dB, L' widened to 14 fraction bits
0.0004 dB, and L' with 16 fraction bits together with the exact
normalization 0.0002 dB. The normalization, the inverse square root and
the weight format therefore take about a fifth of the error, and the rest
comes from the solve, whose words are those of the first pass. The
interference that the fixed-point weights add lies about 55 to 63 dB below
the signal, mostly through the 12 fraction bits of L'. In a probe of 1,000
channels of 8 layers at 50 dB SNR with per-layer normalization, the worst
layer was 0.244 dB from double precision. The model with L' widened to 14
fraction bits gave 0.055 dB, and with 16 fraction bits and an exact
normalization of the same x 0.039 dB, while the exact normalization alone
gained 0.004 dB. The added interference matters only where the downlink
SINR comes near it, which is at a small lambda.

The same run at other SNRs gives the range of lambda and of the condition
number of A over which the target holds. The runs of the table below used
2,000 channels of 8 layers, seed 1, and give the worse normalization.

.. table:: Precoder accuracy against lambda (``accuracy.py --precoder --channels 2000``)

   ======  ========  ===================  ==============  ===========
   Spread  SNR (dB)  lambda / T_max       Condition of A  Worst layer
                                                          (dB)
   ======  ========  ===================  ==============  ===========
   0       -10       2.2 to 5.6           1.3 to 1.6      0.0003
   0       10        0.022 to 0.056       4.6 to 27       0.0004
   0       30        2.2 to 5.6 10^-4     5.0 to 51       0.0029
   0       40        2.2 to 5.6 10^-5     5.0 to 52       0.0271
   0       45        7.1 to 18 10^-6      5.0 to 52       0.0839
   0       50        2.2 to 5.6 10^-6     5.0 to 52       0.2581 (miss)
   20      10        5.5 to 41 10^-3      12 to 126       0.0004
   20      30        5.5 to 41 10^-5      16 to 641       0.0115
   20      35        1.8 to 13 10^-5      16 to 662       0.0335
   20      40        5.5 to 41 10^-6      16 to 669       0.0947
   20      45        1.8 to 13 10^-6      16 to 671       0.2513 (miss)
   ======  ========  ===================  ==============  ===========

The specification therefore states the range over which the target holds
as lambda from 5.6 T_max down to 10^-5 T_max at condition numbers of A up
to 52, and down to 5 10^-5 T_max at condition numbers up to 700. At a
smaller lambda the weights remain valid, but the downlink SINR can lose
more than 0.1 dB against double precision.

11.12 Model outputs
-------------------

``precoder_task(nl, chan_bytes, norm, read_err)`` in
``dv/model/precoder.py`` returns the values of one PRB. Those beyond the
results written to memory, which the unit vectors use, are listed in the
table below.

.. table:: Intermediate values of precoder_task

   ===============  ===================================================
   Key              Value
   ===============  ===================================================
   rsc              RSC (section 11.3)
   rhs_re, rhs_im   b~ as written to the ring, [16, NL]
   exp              f_k of the Solve token, 8 entries (section 11.4)
   pset             parameter set with the precoder bias words
   z_re, z_im       x as array B emits it, [16, NL]
   power            P_k, 8 entries (section 11.5)
   total            P under NORM = 1, else None
   rsqrt            M, i, Y, E and D of each inverse square root
   gain, shift      g_k and h_k (section 11.7)
   ldl_flag         FLAG of the LDL unit
   ===============  ===================================================
