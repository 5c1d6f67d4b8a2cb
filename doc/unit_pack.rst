.. ===========================================================================
.. unit_pack.rst : statistics and output packer
.. ===========================================================================

==================================
Statistics and output packer
==================================

1 Design
========

``thm_pack`` takes the Solve token and the LLR bytes of each task from
``thm_dmp``, places the bytes in aligned 64-byte beats for write source 1,
writes one statistics record per task on write source 2 and, once every beat
of the task has been accepted by the DMA, reports the task to ``thm_seq``
with the running sums of its job. The weights of a precoder task take the
path of LLR bytes (section 5). It holds no multiplier.

The unit is built from the modules in the table below.

.. table:: Modules of thm_pack

   ==================  ============================================================
   Module              Function
   ==================  ============================================================
   ``thm_pack``        token capture, byte placement, LLR and statistics beats
   ``thm_pack_ret``    job sums per context, mean SINR, retire reports
   ==================  ============================================================

2 Ports
=======

The ports besides ``clk`` and ``rst_n`` are listed in the table below. Every
stream follows the handshake rule of the microarchitecture chapter, section
2.1.

.. table:: Ports of thm_pack

   ====================  =====  ======  ==============================================
   Signal                Dir    Width   Description
   ====================  =====  ======  ==============================================
   ``s_tok_*``           in     550     Solve token of the task
   ``s_llr_data``        in     256     ``cnt`` bytes from byte 0
   ``s_llr_cnt``         in     6       bytes in the beat, 1 to 32
   ``s_llr_last``        in     1       final beat of the task
   ``s_llr_sat``         in     16      LLR saturations of the task, or WSAT of a
                                        precoder task, with ``last``
   ``s_fsat_*``          in     16      H^H y saturations, one per task in order
   ``m_wl_*``            out    512     LLR beats (write source 1)
   ``m_ws_*``            out    512     statistics records (write source 2)
   ``m_ret_valid``       out    1       one report per task in order
   ``m_ret_ready``       in     1
   ``m_ret_ctx``         out    2       context of the task
   ``m_ret_last``        out    1       the token's LAST
   ``m_ret_err``         out    1       the token's ERR
   ``m_ret_tasks``       out    16      tasks of the job so far
   ``m_ret_flagged``     out    16      flagged tasks of the job so far
   ``m_ret_cov``         out    16      tasks of the job so far flagged by their covariance
   ``m_ret_llr_sat``     out    32      LLR or weight saturations of the job so far
   ``m_ret_hhy_sat``     out    32      H^H y saturations of the job so far
   ``m_ret_sinr``        out    128     mean SINR, or mean column power of a
                                        precoder job, of layer l at 16l, s7.8
   ``m_perf_mul``        out    8       always 0
   ====================  =====  ======  ==============================================

The sums are valid on every report, not only with ``last``. They include
the reported task. ``thm_seq`` relies on this for a job that stops issuing
after an error, whose final issued task carries no LAST.

3 Operation
===========

3.1 States
----------

The packer handles one task at a time. Its states are listed in the table
below.

.. table:: Packer states

   ===========  ==============================================================
   State        Action
   ===========  ==============================================================
   ``P_TOK``    take the token, set the byte position to LLRA mod 64 and the
                beat address to LLRA rounded down to 64 bytes, clear strobes
   ``P_LLR``    place LLR beats, send each full beat and the final beat
   ``P_FLUSH``  send the spilled part of the final LLR beat
   ``P_STAT``   take the H^H y saturation count and send the record
   ``P_DRAIN``  wait until the DMA has accepted every beat of the task
   ``P_RET``    pass the task to the report stage
   ===========  ==============================================================

The H^H y saturation counts pass through a queue of two entries, which
takes a count as soon as array A offers it. Array A frees a task entry
only after the task's count has left, so a count held until ``P_STAT``
would tie up the entries of array A's task ring with tasks that have long
left it.

3.2 Byte placement
------------------

An incoming beat of ``cnt`` bytes is rotated up by the byte position within
one 64-byte beat. The bytes that land at or above the position complete the
current beat, and those that wrap below it start the next one. When the
position plus ``cnt`` reaches 64, the current beat is sent with its strobes
and the wrapped bytes become the next beat, at an address 64 higher. The
beat that holds the task's final byte is sent with ``last``. When that final
beat also wraps, the full part is sent first and the wrapped part follows in
``P_FLUSH``.

Every task starts with cleared strobes, so the first and final beats of a
task carry only its own bytes. A beat shared by two tasks is written twice
with disjoint strobes and never read back. Bytes without a strobe carry no
defined value.

An LLR beat is taken only while the output register is free or being
emptied in the same cycle, so ``s_llr_ready`` follows ``m_wl_ready``.

3.3 Statistics record
---------------------

The record of interface section 6.3 is built from the token and the two
saturation counts. FLAGGED is the token's FLAG, COV_FLAG the token's
CFLAG, ZNORM the token's ZNORM, READ_ERR the token's ERR, the RE count its
NRE and the block exponent its BEXP. The SINR of layer l is the token's DB field of layer l,
or zero for a layer at or above NL and for a flagged task. The LDL unit
sets CFLAG only together with FLAG, which the packer's checker asserts
(``a_tok_cflag``). The 32 bytes go out as one beat at STA rounded down to 64
bytes with ``last``. Both halves of the beat carry the record, and the
strobes select the upper half when bit 5 of STA is set and the lower half
otherwise. The record is formed from the task's registers, which hold until
the beat is accepted.

4 Job sums
==========

4.1 Sums
--------

The report stage keeps, per context, the sums listed in the table below.
A task whose token has FIRST set starts them from zero. Flagged tasks count
in tasks, flagged, covariance and both saturation sums only.

.. table:: Job sums

   ===============  ======  ==================================================
   Sum              Width   Contents
   ===============  ======  ==================================================
   tasks            16      tasks reported
   flagged          16      tasks with FLAG
   covariance       16      tasks with CFLAG
   LLR saturations  32      sum of ``s_llr_sat``
   H^H y            32      sum of ``s_fsat_data``
   count            16      tasks without FLAG
   SINR sum         8x27    per layer, sum of the record's SINR fields of the
                            tasks without FLAG
   ===============  ======  ==================================================

A job has at most 1,092 tasks, so a SINR sum of 16-bit terms fits in 27 bits.

4.2 Mean SINR
-------------

For each layer the mean is the SINR sum S divided by the count C, rounded
half up, as the rnd of the arithmetic chapter:

   mean = floor((2 S + C) / (2 C)), and 0 when C is 0.

The result is limited to -32,768 to 32,767, which it cannot leave for
16-bit terms. The unit has no divide operator. A bit-serial restoring
division takes the magnitude M of S one quotient bit a cycle for all eight
layers at once, with a 17-bit subtractor per layer. Because every term is a
16-bit value, M is below C times 2^16. The quotient then fits 16 bits, and
the division starts from the upper bits of M as the remainder. With
quotient q and remainder R, the magnitude is q + 1 when 2R is at least C
for a positive S, or above C for a negative S, and q otherwise. The sign of
S is then applied.

4.3 Report stage
----------------

The report stage takes one task at a time from ``P_RET``. It keeps only the
task's context, LAST and ERR, and reads the other fields from the packer's
registers in ``R_SUM``, which the packer holds until it takes its next token.
Its states are listed in the table below. A report is offered 21 cycles after
its task is taken, and the packer meanwhile carries on with the next task.

.. table:: Report stage states

   ===========  ==============================================================
   State        Action
   ===========  ==============================================================
   ``R_IDLE``   take the task
   ``R_SUM``    add the task to its context's sums
   ``R_LOAD``   store the sums, load the dividers with the magnitudes
   ``R_DIV``    16 cycles, one quotient bit each
   ``R_ROUND``  round and limit the magnitude
   ``R_SIGN``   apply the sign
   ``R_OUT``    ``m_ret_valid`` high until taken
   ===========  ==============================================================

5 Precoder tasks
================

A precoder task passes through the same states as a detector task and uses
no logic of its own. The demapper sends its weights as 16 beats of 4 NL
bytes, one per antenna in order, each holding that antenna's weights in
layer order. Because LLRA of a precoder task is 64-byte aligned and the task
has 64 NL bytes, the byte placement of section 3.2 fills NL whole beats with
every strobe set, and the final beat never spills, so ``P_FLUSH`` is not
entered.

The record and the job sums take the precoder values from the fields that
carry them on a detector task, as listed in the table below.

.. table:: Fields of a precoder task

   ======================  ===========================================================
   Record field or sum     Source
   ======================  ===========================================================
   occasion, RE count      the token's OCC (0) and NRE (16)
   FLAGGED, READ_ERR       FLAG and ERR. The demapper sets FLAG on ERR and on ZNORM
   ZNORM                   the token's ZNORM
   COV_FLAG                CFLAG, which the LDL unit leaves clear on precoder tasks
   word 1, bits 15:0       ``s_llr_sat`` of the last beat, which carries WSAT
   word 1, bits 31:16      ``s_fsat_data``, which array A sends as zero
   words 2 to 5            the token's DB fields, the column powers, zero for a
                           flagged task and for layers at or above NL
   job sums                LLR saturations sum WSAT, H^H y saturations and
                           covariance stay zero, and the mean SINR of section 4.2
                           gives the mean column power over the unflagged PRBs, or
                           zero when every PRB is flagged
   ======================  ===========================================================

The packer relies on these token and beat values. The checker asserts each
of them, as listed in the table below, so that a fault upstream shows at
the packer's ports rather than in a record.

.. table:: Assertions on precoder tasks

   ======================  ===========================================================
   Assertion               Rule
   ======================  ===========================================================
   ``a_tok_znorm``         ZNORM only on a precoder token and only with FLAG
   ``a_tok_prec_err``      ERR on a precoder token only with FLAG
   ``a_tok_prec_flagged``  a flagged precoder token carries zero WSAT and DB
   ``a_tok_prec_shape``    a precoder token has NRE 16, PASS 0 and a 64-byte aligned
                           LLRA
   ``a_llr_prec_row``      every weight beat holds 4 NL bytes, and the 16th has
                           ``last``
   ``a_llr_prec_wsat``     ``s_llr_sat`` of the last weight beat equals the token's
                           WSAT
   ``a_fsat_zero``         the H^H y count of a feedback or precoder task is zero
   ======================  ===========================================================
