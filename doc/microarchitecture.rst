.. ===========================================================================
.. microarchitecture.rst : units, pipeline and the interfaces between units
.. ===========================================================================

==============================
Thyme-MMSE microarchitecture
==============================

1 Pipeline
==========

The block is one in-order pipeline of coarse-grained stages. The sequencer
splits each job into segment tasks and sends one task token per task through
every stage in issue order. Each stage boundary is a valid/ready handshake on
the token, and the task's data moves beside it on streams of its own. Every
task passes every unit exactly once, including tasks of a job that has seen
an error, so that counts and buffers stay aligned.

The units and their top modules are listed in the table below.

.. table:: Units

   =============================  ===============  ==========================================================
   Unit                           Top module       Function
   =============================  ===============  ==========================================================
   Registers and rings            ``thm_regs``     AXI4-Lite registers, ring pointers, interrupt, counters
   DMA                            ``thm_dma``      AXI4 manager, seven read streams, four write sources
   Task sequencer                 ``thm_seq``      descriptor fetch and checks, task split, fetch commands,
                                                   in-order retire, completion entries, abort
   Soft-symbol mapper             ``thm_map``      prescan variances, mean symbols for Solve
   Matched-filter and Gram array  ``thm_mfg``      array A: T, block exponent, H^H y
   LDL unit                       ``thm_ldl``      A, LDL, diagonal of A^-1, bias and SINR terms
   Substitution array             ``thm_sub``      array B: T mu, substitutions, bias correction
   Max-log demapper               ``thm_dmp``      LLRs, extrinsic subtraction, saturation
   Segment buffer                 ``thm_segbuf``   H^H y ring between array A and array B
   Statistics and output packer   ``thm_pack``     LLR beats, statistics records, job sums
   =============================  ===============  ==========================================================

The token path is ``thm_seq``, ``thm_map``, ``thm_mfg``, ``thm_ldl``,
``thm_sub``, ``thm_dmp``, ``thm_pack`` and back to ``thm_seq``.

1.1 Stages of one task
----------------------

Fetch (``thm_seq``) pushes the task's read commands into the DMA's command
queues and passes the token on. It never waits for read data.

Prescan (``thm_map``) forwards a first-pass token as soon as the token
reaches it. For a feedback token it reads the task's first priors stream,
forms the per-layer segment variance, sends it to the LDL unit and then
forwards the token. Every feedback token also enters the mapper's Solve
queue of eight tasks, so Prescan can run up to eight feedback tasks ahead
of Solve. The LDL unit takes a variance beat once the feedback task before
it has formed its prior terms.

Gram (``thm_mfg``) reads the channel record, forms T, the block exponent and
the normalized T and N0, and sends them to the LDL unit. Filter
(``thm_mfg``) then forms H^H y for every RE of a first-pass task, writes it
to the segment buffer and to the matched-filter store. A feedback task has no
Filter. Array A runs Gram and Filter of consecutive tasks back to back, with
up to four tasks in its task ring.

Factor (``thm_ldl``) forms and factors A, writes one of four parameter sets
in array B and passes the Solve token, which carries the per-layer SINR
terms, the flag and the set index.

Solve (``thm_sub``) reads H^H y from the segment buffer (first pass) or from
the DMA's matched-filter stream (feedback), and mu from the mapper
(feedback), and produces x per RE. It releases the parameter set after the
task's last lane operation.

Demap (``thm_dmp``) turns x into LLRs with the token's SINR terms, reading
the second priors stream on feedback tasks.

Pack (``thm_pack``) writes the LLR bytes and the statistics record, keeps the
job sums and reports each retired task to the sequencer after all of the
task's write beats have been accepted by the DMA.

Retire (``thm_seq``) completes a job when its last task has retired and the
DMA reports no write of its context queued or outstanding.

A task of an IRC job changes Gram and Filter. On an IRC first-pass task the
LDL unit factors the segment's covariance from the COV stream and writes a
whitening set in array B. Array A passes the task's H to array B, whose
Whiten forms X and T_w with that set and returns X~ and T~_w. Array A sends
T~_w to the LDL unit in place of T~, writes the segment's whitened Gram
record to the matched-filter store and runs Filter with X~ in place of H.
An IRC feedback task reads that record on the channel stream in place of
the channel record, and array A passes it to the LDL unit without lane
work. Factor, Solve, Demap and Pack are the same in both modes.

A task of a precoder job (interface chapter, section 5.3) is a first-pass
task of 16 REs, one per antenna, with the PRB's S in place of H and lambda
in place of N0. Its stages differ as follows.

* Fetch pushes only the CHAN command of the PRB's record of occasion 0.
* Prescan forwards the token as for a first pass.
* Gram forms T = S^H S and the block exponent from the record.
* Factor runs the first-pass factor program on A = T + lambda I. In place
  of the bias and SINR terms it writes bias words that pass z through
  array B unchanged, puts the exponent of each layer's z in the token's
  SINRE field and puts BEXP and RSC in the token (arithmetic chapter,
  section 11).
* Filter writes the 16 right-hand sides, row m of conj(S) scaled by 2^RSC,
  into the segment buffer as a 16-RE task from array A's operand store,
  without lane work, a Y read or an MF write.
* Solve forms z_m = A^-1 s_m^H on the first-pass path with x = z.
* Demap holds the Solve token until the task's 16th x, forms each layer's
  column power, ZNORM, the normalization and the weights in a buffer of
  two PRBs, writes ZNORM, WSAT, the column powers in DB and the task's FLAG
  into the token, and only then forwards it with the weights. On these
  tasks the demapper runs one PRB behind Solve.
* Pack writes the weights at LLRA and the statistics record, and counts
  WSAT and the column powers in the job sums as it counts LLR saturations
  and SINR.

The sequencer counts a precoder task in its ring balance (sequencer
chapter, section 5.3) as its array A cycles less the larger of its array B
cycles and the LDL unit's interval, so that runs of precoder tasks do not
hold the LDL unit ahead of array A.

1.2 Segment buffer
------------------

The segment buffer carries H^H y of first-pass tasks from Filter to Solve. It
is a FIFO of 288 entries of 256 bits built from two single-port banks
selected by entry parity, so it double-buffers a 144-RE task and holds four
72-RE tasks. Array A's write has priority over array B's read in a bank. A
write FIFO of two entries and a read FIFO of four ride out the conflicts.

Feedback tasks take H^H y from a receive buffer of the DMA's own, so the
memory latency of the matched-filter read never holds ring entries. This
keeps a feedback task's read latency off the first-pass tasks around it.

1.3 RAM wrappers
----------------

Every RAM of the block sits behind one of two wrappers. ``thm_ram_sp`` has
one port, which reads or writes in each cycle. ``thm_ram_1r1w`` has a read
port and a write port, and a read of the address written at the same edge
returns the old word. An array of more than 4,096 bits is built from the
PDK's SRAM macros when ``THM_RAM_MACROS`` is defined, as it is for
synthesis, and from flops otherwise. The wrapper tiles an array with full
columns of one macro type and at most one narrower column of another, and
takes the tiling with the fewest macros and then the smallest footprint
(``thm_ram_pick.vh``, shared by both wrappers).
Contents are not reset.

Read data appears in the cycle after an enabled read and is valid in that
cycle only, in both builds. The macros give undefined data after a write or
an idle cycle, and the wrappers keep no copy of the last word read, because
such copies cost 7,740 registers of the whole design (``make synth-top``). A
flop array gives unknown read data in those cycles too, in simulation only,
so that a test sees a reader that counts on a held word. A consumer that
needs the word longer must keep it in a register of its own pipeline or read
again. Every consumer in the block takes the word into a FIFO, or in the
demapper into a register of its pipeline, in the cycle after the read, so no
read data is held anywhere. A single-port flop array
never reads an address at or past its depth.

The instances are listed in the table below, with the macros that the
wrapper picks for each. The block of release 1.0 held 56 macros, 2 in the
segment buffer and 54 in the DMA (``make pnr``). IRC adds 18 by the same
rule, six in the COV ring banks, four in the whitening set banks and eight
in the LDL covariance banks, and the demapper's precoder buffer adds two,
which ``make pnr`` has not measured yet.

.. table:: RAM instances

   ============================  =======  ============  ===================================
   Instance                      Wrapper  Words x bits  Macros of one instance
   ============================  =======  ============  ===================================
   Segment buffer banks (2)      sp       144 x 256     one 256x256
   DESC ring banks (2)           sp       8 x 514       two 64x256, one 64x21
   CHAN ring banks (2)           sp       20 x 514      two 64x256, one 64x21
   Y ring banks (2)              sp       76 x 514      two 256x256, one 256x32
   PRI1 and PRI2 ring banks (4)  sp       98 x 514      two 256x256, one 256x32
   HHY ring banks (2)            sp       53 x 514      two 64x256, one 64x21
   COV ring banks (2)            sp       18 x 514      two 64x256, one 64x21
   MF and LLR gather buffers     1r1w     32 x 576      nine 64x64 register files
   STAT and CPL gather buffers   1r1w     2 x 576       none (flops)
   Whitening set banks (4)       1r1w     128 x 36      one 128x64 register file
   LDL covariance banks (8)      1r1w     128 x 58      one 128x64 register file
   Demapper precoder buffer      1r1w     64 x 128      two 64x64 register files
   ============================  =======  ============  ===================================

The LDL unit's covariance banks hold R, t and l of its two covariance
contexts, one word per entry written in place, four banks a context (LDL
chapter, section 4.7). A bank uses 40 of its words, and its depth of 128
makes it a register file rather than flops.

Array B's parameter sets are not in this table. They are held in flops
(``thm_sub_par``), four sets of 80 words of 36 bits or 11,520 registers,
because each of the array's eight groups of lanes has a read port of its
own and all eight can read in one cycle, which no macro of the PDK offers.
The storage of all four sets is built for either value of ``SETS``.

1.4 Queues
----------

The queues that decouple the stages are listed in the table below. Depths
are in entries of the queue's own item. The DMA's command queues, receive
rings, reader FIFOs, gather buffers and write response queue take their
depths from parameters of ``thm_dma`` (Thyme-MMSE DMA, section 2), with
the defaults that the top level uses. The other depths are fixed in their
units.

.. table:: Queue depths

   ==========================================  ==============  =====  =======
   Queue                                       Unit            Depth  Item
   ==========================================  ==============  =====  =======
   Task tokens toward the mapper               ``thm_seq``     4      token
   Read commands of each stream but Y          ``thm_dma``     4      command
   Read commands of Y                          ``thm_dma``     12     command
   Receive ring of DESC                        ``thm_dma``     16     beat
   Receive ring of CHAN                        ``thm_dma``     40     beat
   Receive ring of Y                           ``thm_dma``     152    beat
   Receive rings of PRI1 and PRI2              ``thm_dma``     196    beat
   Receive ring of HHY                         ``thm_dma``     106    beat
   Receive ring of COV                         ``thm_dma``     36     beat
   Reader FIFO, each of eight readers          ``thm_dma``     3      beat
   Solve queue of feedback tasks               ``thm_map``     8      task
   mu toward array B                           ``thm_map``     8      RE
   Task ring of array A                        ``thm_mfg``     4      task
   RE buffer of array A                        ``thm_mfg``     8      RE
   Segment buffer                              ``thm_segbuf``  288    RE
   Variance buffer                             ``thm_ldl``     1      task
   Covariance contexts                         ``thm_ldl``     2      record
   COV read errors                             ``thm_ldl``     16     record
   Whitening sets in array B                   ``thm_sub``     2      task
   Parameter sets in array B                   ``thm_sub``     4      task
   Task queue of array B                       ``thm_sub``     2      task
   Solve tokens toward the demapper            ``thm_sub``     2      token
   LLR beats toward the packer                 ``thm_dmp``     12     beat
   H^H y saturation counts                     ``thm_pack``    2      count
   Gather buffers of MF and LLR                ``thm_dma``     32     beat
   Gather buffers of STAT and CPL              ``thm_dma``     2      beat
   Closed bursts, each write source            ``thm_dma``     4      burst
   W beats                                     ``thm_dma``     2      beat
   Write responses                             ``thm_dma``     16     burst
   ==========================================  ==============  =====  =======

Each receive ring lets its stream lead its reader by the 600 cycles of
memory latency at the rate of the slot target, plus one burst (Thyme-MMSE
DMA, section 3.2).

Four depths were chosen for the reference slot. The Y command queue holds
the 12 commands of a first-pass task, so that the sequencer is not blocked
behind Y and the feedback priors are requested in time. Array B holds a
feedback task's parameter set for about 272 cycles after its last
dispatch, and the LDL unit holds the next set for about 180 cycles before
that task's token leaves. With three sets, the two first-pass tasks that
follow a feedback task in the reference mix do not cover that time and
array B waits, so four sets are built. The two-entry token queue of array
B lets it take the next task while the previous token still waits for the
last x of the task before it. The packer queues two H^H y saturation
counts and takes them as array A sends them, because array A frees a task
entry only after the count has left.

2 Interfaces between units
==========================

2.1 Handshake rule
------------------

Every ``valid``/``ready`` pair follows the AXI rule. A transfer happens in a
cycle where both are high. Once ``valid`` is high it stays high, and the
payload stays stable, until the transfer. ``valid`` never waits for
``ready``. A port whose name starts with ``s_`` receives the transfer and
one starting with ``m_`` sends it. Every such pair carries a bound assertion
of stability and, where it feeds a FIFO, of no overflow or underflow.

2.2 Task token
--------------

The task token is ``THM_TK_W`` bits, with the fields of the table below
(``rtl/thm_defs.vh`` gives the bit ranges).

.. table:: Task token fields

   ========  ======  ================================================================
   Field     Bits    Meaning
   ========  ======  ================================================================
   CTX       2       job context, ring in the high bit
   PASS      1       0 first pass, 1 feedback
   FIRST     1       first task of its job
   LAST      1       last task of its job
   ERR       1       a channel, sample or first priors beat of the task failed
   OCC       2       DMRS occasion
   PRB       9       PRB index
   NL        4       layers, 1 to 8
   NSYM      4       data symbols of the task, 1 to 12
   NRE       8       REs, 12 x NSYM
   QM        16      modulation code per layer, 2 bits at bit 2l
   BPR       6       LLR bytes per RE, the sum of Qm over the layers,
                     modulo 64 (8 layers of 256-QAM give 0)
   SEQ       16      task index within its job
   MFA       40      matched-filter store address of the task's first RE
   LLRA      40      output LLR address of the task's first byte. A feedback
                     task's priors lie at the same offset in PRIOR.
   STA       40      statistics record address
   IRC       1       job in interference rejection combining mode
   RANK      4       rank of the task's first data symbol within its segment
                     (interface chapter, section 6.1), 0 to 11
   PREC      1       task of a precoder job
   NORM      1       the job's normalization, 0 per layer, 1 total
   ========  ======  ================================================================

A precoder task carries the values of the table below in the fields that
differ from a first-pass task.

.. table:: Task token of a precoder task

   ========  ================================================================
   Field     Value
   ========  ================================================================
   PASS      0
   OCC       0
   NSYM      0
   NRE       16, one RE per antenna
   QM, BPR   0
   MFA       0, no matched-filter write
   LLRA      LLR base + 64 NL SEQ, the address of the task's first weight
   IRC       0
   RANK      0
   PREC      1
   ========  ================================================================

The Solve token adds the fields of the table below.

.. table:: Solve token fields

   ========  ======  ================================================================
   Field     Bits    Meaning
   ========  ======  ================================================================
   PSET      2       parameter set in array B, 0 to 3
   FLAG      1       segment flagged by the LDL unit
   SINRM     8x16    SINR mantissa per layer, u1.15
   SINRE     8x8     SINR exponent per layer, signed
   DB        8x16    SINR in dB per layer, s7.8
   BEXP      6       block exponent
   CFLAG     1       the segment was flagged by its covariance, set only with
                     FLAG and only on a task of an IRC job
   RSC       5       scale of a precoder task's right-hand sides, two's
                     complement, -4 to 13. Zero on other tasks
   ZNORM     1       a precoder task flagged by the zero-norm threshold, set
                     only with FLAG
   WSAT      16      weight saturations of a precoder task
   ========  ======  ================================================================

PREC and NORM follow RANK in the task token, so ``THM_TK_W`` grows from 196
to 198 bits. The Solve token is the task token followed by its own fields in
the order of the table, and ``THM_SK_W`` grows from 526 to 550 bits. The
token fields of the unit vector files (verification chapter, section 2.1)
take the new widths together with ``rtl/thm_defs.vh``, because the unit
testbenches compare tokens whole.

On a precoder task the LDL unit leaves SINRM and DB zero, writes the
exponent f_k of layer k's z in SINRE (arithmetic chapter, section 11) and
sets FLAG on a pivot below the threshold. ZNORM, WSAT and DB stay zero until
the demapper has seen the task's 16th x. It then writes them, with the
power of column k in DB as s7.8 with every internal scale undone, and sets
FLAG when the LDL unit flagged the task, when ERR is set or when ZNORM is
set. A flagged precoder task carries zero WSAT and DB.

The LDL unit leaves CFLAG zero in its ``m_tok_data`` and gives the bit on
``m_tok_cflag`` beside the token, and the top places it in the token. In
the Solve token of an IRC first-pass task, ERR is also set when a beat of
the task's covariance half failed (LDL chapter, section 4.10).

2.3 Vectors of one RE
---------------------

H^H y, x and mu of one RE travel as 256 bits, layer l in bits 32l + 31 to
32l, in-phase in the low 16 bits. Layers at or above NL are zero. The
formats are those of the arithmetic chapter.

2.4 DMA read streams
--------------------

The DMA has seven read streams, each with its own command queue and receive
buffer. The sequencer fills every command queue. The streams and their
readers are listed in the table below.

.. table:: Read streams

   ======  ===========  ================================  =====================================
   Index   Stream       Reader (reader index)             Command per task
   ======  ===========  ================================  =====================================
   0       DESC         ``thm_seq`` (0)                   128 bytes per descriptor
   1       CHAN         ``thm_mfg`` (1)                   64 (NL + 1) bytes, 384 (the whitened
                                                          Gram record) on IRC feedback tasks.
                                                          The only command of a precoder task
   2       Y            ``thm_mfg`` (2)                   768 bytes per data symbol (first pass)
   3       PRI1         ``thm_map`` (3)                   NRE x BPR bytes (feedback)
   4       PRI2         ``thm_map`` (4), ``thm_dmp`` (5)  NRE x BPR bytes (feedback)
   5       HHY          ``thm_sub`` (6)                   NRE x 32 bytes (feedback)
   6       COV          ``thm_ldl`` (7)                   576 bytes (IRC first pass)
   ======  ===========  ================================  =====================================

A command is an address, a length in bytes of 1 to 65,535 and a context. The
stream reads the beats that cover the byte range and delivers them in order
on its reader port with ``err`` (the beat's response was not OKAY, data zero)
and ``last`` (the command's final beat). A reader that asked for an
unaligned range skips the leading bytes itself. The two readers of PRI2 read
the same beats independently, and an entry is freed when both have read it.
The demapper reads PRI2 up to one task's priors (144 beats) behind the
mapper, so the PRI2 receive buffer must hold at least that lag plus one
burst, 160 beats, or the pipeline deadlocks.

The command ports are flattened vectors: ``s_rcmd_valid[6:0]``,
``s_rcmd_ready[6:0]``, ``s_rcmd_addr[7*40-1:0]``, ``s_rcmd_len[7*16-1:0]``
and ``s_rcmd_ctx[7*2-1:0]``, stream i in slice i. The reader ports are
``m_rdat_valid[7:0]``, ``m_rdat_ready[7:0]``, ``m_rdat_data[8*512-1:0]``,
``m_rdat_err[7:0]`` and ``m_rdat_last[7:0]``, reader j in slice j.

2.5 DMA write sources
---------------------

The DMA has four write sources, each a stream of beats: ``s_wr_valid``,
``s_wr_ready``, ``s_wr_addr`` (64-byte aligned), ``s_wr_data``,
``s_wr_strb``, ``s_wr_last`` and ``s_wr_ctx``, flattened with source i in
slice i. The DMA gathers consecutive beats of one source into INCR bursts of
up to 16 beats. A burst is closed after its 16th beat, after a beat with
``last`` set, at a 4 KB boundary, and before a beat whose address does not
follow or whose context differs. A source sets ``last`` on the final beat
of each task's output. The sources are listed in the table below.

.. table:: Write sources

   ======  ======  ===============  ========================================
   Index   Source  Writer           Bounds
   ======  ======  ===============  ========================================
   0       MF      ``thm_mfg``      context's MF buffer
   1       LLR     ``thm_pack``     context's LLR buffer
   2       STAT    ``thm_pack``     context's STAT buffer
   3       CPL     ``thm_seq``      completion ring
   ======  ======  ===============  ========================================

The sequencer loads the bounds of each context's three write buffers through
``s_bnd_valid``, ``s_bnd_ctx``, ``s_bnd_buf``, ``s_bnd_lo`` and ``s_bnd_hi``
(end, exclusive) before the job's first task is issued, and the completion
ring bounds through ``s_cbnd_lo`` and ``s_cbnd_hi``. A beat outside its
bounds is dropped and reported.

A beat is kept when it starts below ``hi``, does not start below ``lo``
rounded down to 64 bytes, and every byte with its strobe set lies in
``[lo, hi)``. A completion beat outside ``s_cbnd`` is dropped and reported
as a failed completion write.

The DMA's reports to the sequencer are listed in the table below.

.. table:: DMA reports

   =================================  ================================================================
   Signal                             Meaning
   =================================  ================================================================
   ``m_ctx_wbusy[3:0]``               High from the cycle after a beat of the context is accepted
                                      until none of its beats is queued (dropped beats included)
                                      and every burst of it has its response.
   ``m_wev_valid``, ``m_wev_ctx``     Pulses for write responses other than OKAY and for dropped
                                      beats of the context. At least one pulse is given per failed
                                      burst or dropped beat, and none without such an event.
   ``m_rev_valid``, ``m_rev_ctx``     Pulses for read responses other than OKAY. At least one pulse
                                      is given per command with a failed beat, and none without.
   ``m_cpl_done``, ``m_cpl_fail``     A pulse when a completion write's response is OKAY, or not.
   ``m_cpl_aw``                       A pulse in the first cycle of a completion write's AW.
   =================================  ================================================================

2.6 Unit ports
--------------

The ports of each unit besides ``clk`` and ``rst_n`` are listed in the
table below. Every word that passes between units or sub-modules has a
width name in ``rtl/thm_defs.vh``, and the payloads below use these names.
Every stream has ``_valid`` and ``_ready``.

.. table:: Unit ports

   =============  ================================================================================
   Unit           Ports
   =============  ================================================================================
   thm_regs       ``s_axil_*``, ``irq``, configuration outputs ``cfg_*``, status inputs ``st_*``
                  and event inputs ``ev_*`` to and from ``thm_seq``, performance inputs ``perf_*``
   thm_seq        ``cfg_*``, ``st_*``, ``ev_*``, ``m_rcmd_*`` (all seven streams), ``s_desc_*`` (reader 0),
                  ``m_bnd_*``, ``m_cbnd_*``, ``m_cw_*`` (write source 3, with ``m_cw_abort``),
                  DMA reports ``s_ctx_wbusy``, ``s_wev_*``, ``s_rev_*``, ``s_cpl_done``,
                  ``s_cpl_fail``, ``s_cpl_aw``, ``m_tok_*`` to ``thm_map``, ``s_ret_*`` from
                  ``thm_pack``, ``m_floor``
                  (VAR_FLOOR of the job in each context, ``THM_VARW`` bits each)
   thm_map        ``s_tok_*``, ``s_floor``, ``m_tok_*`` to ``thm_mfg``, ``s_pri1_*`` (reader 3),
                  ``m_var_*`` to ``thm_ldl``, ``s_pri2_*`` (reader 4), ``m_mu_*`` to ``thm_sub``,
                  ``m_perf_mul``
   thm_mfg        ``s_tok_*``, ``s_ch_*`` (reader 1), ``s_y_*`` (reader 2), ``m_gram_*`` to
                  ``thm_ldl``, ``m_seg_*`` to ``thm_segbuf``, ``m_wr_*`` (write source 0),
                  ``m_fsat_*`` to ``thm_pack``, ``m_wh_*`` and ``m_wslot`` to ``thm_sub``,
                  ``s_wx_*`` from ``thm_sub``, ``m_perf_mul``, ``m_perf_lanes``
   thm_ldl        ``s_gram_*``, ``s_var_*``, ``m_par_*`` and ``s_pfree`` with ``thm_sub``,
                  ``m_tok_*`` (Solve token, with ``m_tok_cflag``) to ``thm_sub``, ``s_cov_*``
                  (reader 7), ``m_wset_*`` and ``s_wfree`` with ``thm_sub``, ``m_perf_mul``
   thm_sub        ``s_tok_*``, ``s_par_*``, ``m_pfree``, ``s_seg_*`` from ``thm_segbuf``,
                  ``s_hhy_*`` (reader 6), ``s_mu_*``, ``m_tok_*`` and ``m_x_*`` to ``thm_dmp``,
                  ``s_wset_*`` and ``m_wfree``, ``s_wh_*`` and ``s_wslot`` from ``thm_mfg``,
                  ``m_wx_*`` to ``thm_mfg``, ``m_perf_mul``, ``m_perf_lanes``
   thm_segbuf     ``s_wr_*``, ``m_rd_*``
   thm_dmp        ``s_tok_*``, ``s_x_*``, ``s_pri_*`` (reader 5), ``m_tok_*`` and ``m_llr_*`` to
                  ``thm_pack``, ``m_perf_mul``
   thm_pack       ``s_tok_*``, ``s_llr_*``, ``s_fsat_*``, ``m_wl_*`` (write source 1), ``m_ws_*``
                  (write source 2), ``m_ret_*`` to ``thm_seq``, ``m_perf_mul``
   thm_dma        ``m_axi_*``, ``s_rcmd_*``, ``m_rdat_*``, ``s_wr_*``, ``s_bnd_*``, ``s_cbnd_*``,
                  ``m_ctx_wbusy``, ``m_wev_*``, ``m_rev_*``, ``m_cpl_done``, ``m_cpl_fail``,
                  ``m_cpl_aw``, ``s_cpl_abort``, ``m_perf_ids``
   =============  ================================================================================

The payloads of the streams between arithmetic units are given below.

``m_gram`` (``thm_mfg`` to ``thm_ldl``)
   One beat per upper-triangle entry of T, row-major (i = 0 to NL - 1, j = i
   to NL - 1). ``data`` is a ``THM_GRAMW`` word of 48 bits, with the
   in-phase part in bits 23 to 0 and the quadrature part in bits 47 to 24,
   each in s1.22 (``THM_TW``). ``last`` marks the final entry. ``tok``
   (task token), ``n0`` (normalized N0, u1.22 in ``THM_TW`` bits), ``bexp``
   (``THM_BEXPW``) and ``cflag`` (covariance flag) are stable for the whole
   transfer. Every task has a transfer. On an IRC task the entries, ``n0``,
   ``bexp`` and ``cflag`` are T~_w, N0~_w, s_w and the flag of the whitened
   Gram record.

``m_var`` (``thm_map`` to ``thm_ldl``)
   One beat per feedback task in order, a ``THM_VARSW`` word of 8 x 16 bits
   (``THM_VARW``), layer l in bits 16l + 15 to 16l, the floored segment
   variance in u2.14.

``m_par`` (``thm_ldl`` to ``thm_sub``)
   Write port ``we``, ``set`` (``THM_PSETW``, 2 bits), ``addr``
   (``THM_PARAW``, 7 bits) and ``data`` (``THM_PARW``, 36 bits). The words
   of a set are listed in the arithmetic chapter, section 7. The top level
   builds four sets (the parameter ``SETS`` of both units, 3 or 4, default
   3), used in the order 0, 1, 2, 3, 0 and so on. ``thm_sub`` pulses
   ``m_pfree`` once for each set it releases, in the same order, and
   ``thm_ldl`` writes a set only while it holds a free one. All sets are
   free after reset. Section 1.4 gives the reason for four sets.

``m_wset`` (``thm_ldl`` to ``thm_sub``)
   Write port ``we``, ``set`` (``THM_WSET_IW``, 1 bit), ``addr``
   (``THM_WSET_AW``, 8 bits, 0 to 136) and ``data`` (``THM_WSET_DW``, 36
   bits, in-phase in bits 17 to 0). The 137 words of a whitening set are
   listed in the arithmetic chapter, section 10.4, and word 136, written
   last, completes the set. The two sets are used in the order 0, 1, 0 and
   so on. ``thm_sub`` pulses ``m_wfree`` once for each set it releases, in
   the same order, and ``thm_ldl`` writes a set only while it holds a free
   one. Both sets are free after reset.

``m_wh`` and ``m_wslot`` (``thm_mfg`` to ``thm_sub``)
   One transfer per IRC first-pass task, the NL columns of H, one a beat in
   ``THM_HCOLW`` bits with stream n in bits 32n + 31 to 32n, and ``last`` on
   column NL - 1. ``m_wslot`` pulses once for each task slot of array A
   given to the next Whiten, in task order.

``m_wx`` (``thm_sub`` to ``thm_mfg``)
   One transfer per IRC first-pass task, the NL columns of X~ in
   ``THM_HCOLW`` bits, then the NL (NL + 1) / 2 entries of T~_w in the order
   of ``m_gram`` in bits 47 to 0, with ``last`` on the final entry. ``xexp``
   (k_w = k_x - ex, ``THM_XEXPW``), ``sat`` (``THM_XSATW``), ``n0`` (N0~_w), ``bexp``
   (s_w) and ``flag`` (covariance flag) are stable from the first column to
   the last entry.

``m_tok`` and ``m_x`` (``thm_sub`` to ``thm_dmp``)
   The Solve token of a task, then its NRE vectors of x in RE order, one RE
   per beat. The token of the next task may pass before the last x of the
   current one.

``m_mu`` (``thm_map`` to ``thm_sub``)
   One beat per RE of feedback tasks in order, the vector of mu.

``m_llr`` (``thm_dmp`` to ``thm_pack``)
   The Solve token of a task on ``m_tok`` (``THM_SK_W``), then the task's
   LLR bytes in output order on ``m_llr``. Each beat holds ``cnt``
   (``THM_LLRCW``) bytes, 1 to 32, of whole layer symbols in ``data``
   (``THM_LLRDW``, 256 bits) from byte 0. ``last`` marks the task's final
   beat, which also carries the task's LLR saturation count in ``sat``
   (``THM_SATW``, 16 bits). On a precoder task the demapper sends one beat
   per antenna m, the 4 NL bytes of row m of the weights in the order of
   the interface chapter, section 6.5, and the 16th beat carries ``last``
   and WSAT in ``sat``.

``m_fsat`` (``thm_mfg`` to ``thm_pack``)
   One beat per task in order, a ``THM_SATW`` word of 16 bits, the task's
   H^H y saturation count (0 for a feedback task and for a precoder task).

``m_ret`` (``thm_pack`` to ``thm_seq``)
   One beat per task in order, with ``ctx`` (``THM_CTXW``), ``last``,
   ``err`` and the job's running sums up to and including the task
   (``tasks``, ``flagged`` and ``cov``, the tasks with CFLAG, in
   ``THM_TASKSW``, 16 bits, ``llr_sat`` and ``hhy_sat`` in ``THM_JSATW``,
   32 bits, and ``sinr``, 8 x ``THM_DBW``, the mean SINR per layer in
   s7.8). The sums are valid on every beat, because a job stopped by an
   error completes after a task that is not its last.

``m_perf_mul`` and ``m_perf_lanes``
   The number of real multipliers, and of complex MAC lanes, that did useful
   work in the cycle. Their widths are ``THM_MFG_MULW``, ``THM_LDL_MULW``,
   ``THM_SUB_MULW``, ``THM_MAP_MULW``, ``THM_DMP_MULW`` and
   ``THM_PACK_MULW`` for the multipliers of each unit, ``THM_MULW`` for
   their sum, and ``THM_MFG_BUSYW`` and ``THM_SUB_BUSYW`` for the lanes.

2.7 Registers and sequencer
---------------------------

``thm_regs`` holds the software-written ring registers and ``thm_seq`` the
pointers that the block advances. The signals between them are listed in the
table below with their width names. Ring r uses slice r of each two-ring
vector.

.. table:: Signals between thm_regs and thm_seq

   ====================  ======  ==========================  =========================================================
   Signal                Width   Name                        Meaning
   ====================  ======  ==========================  =========================================================
   ``cfg_enable``        1                                   ``CTRL.ENABLE``
   ``cfg_rbase``         2x40    ``THM_RINGS*THM_AW``        job ring base
   ``cfg_rsize``         2x16    ``THM_RINGS*THM_RINGW``     job ring size
   ``cfg_rtail``         2x16    ``THM_RINGS*THM_RINGW``     job ring tail
   ``cfg_rreset``        2       ``THM_RINGS``               pulse, ring size written while idle, head to 0
   ``cfg_cbase``         40      ``THM_AW``                  completion ring base
   ``cfg_csize``         16      ``THM_RINGW``               completion ring size
   ``cfg_chead``         16      ``THM_RINGW``               completion ring head
   ``cfg_creset``        1                                   pulse, completion size written while idle, tail to 0
   ``cfg_abort``         2       ``THM_RINGS``               pulse, one written to ``Rn_ABORT``
   ``cfg_cpl_hold``      1                                   ``ERR.CPL_WRITE`` is set
   ``st_rhead``          2x16    ``THM_RINGS*THM_RINGW``     job ring head
   ``st_ctail``          16      ``THM_RINGW``               completion ring tail
   ``st_ring_active``    2       ``THM_RINGS``               ring active (interface section 4.3)
   ``st_abort_busy``     2       ``THM_RINGS``               abort in progress
   ``st_busy``           1                                   any job in the pipeline
   ``ev_cpl_ok``         1                                   pulse, completion tail advanced
   ``ev_cpl_fail``       1                                   pulse, completion write failed
   ``ev_task``           1                                   pulse, a task retired
   ====================  ======  ==========================  =========================================================

3 Invariants
============

The block holds three invariants, each a concurrent assertion in a bound
checker and a check of the top-level scoreboard.

* Every factored matrix has every d_j above the pivot threshold, or its
  segment is flagged.
* Every issued task retires once, in issue order.
* No write leaves its job's buffer.
