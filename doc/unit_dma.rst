.. ===========================================================================
.. unit_dma.rst : AXI4 manager, read streams and write sources
.. ===========================================================================

==================
Thyme-MMSE DMA
==================

1 Design
========

``thm_dma`` is the block's only AXI4 manager. Its read side serves seven
streams from command queues filled by the sequencer. Each stream splits its
commands into bursts, reserves room for every burst in a receive ring of its
own before the burst is issued, and hands the beats to its reader in command
order. The R channel is therefore never refused, and ``m_axi_rready`` is
high in every cycle after the first cycle out of reset. A stream that is
short of room never holds up another. The write side gathers the beats of
four sources into bursts, checks every beat against the bounds of its
buffer, issues the bursts one whole burst at a time and attributes each
write response to its source and job context.

The unit is split into the modules listed in the table below.

.. table:: Modules

   ===================  ==============================================================
   Module               Contents
   ===================  ==============================================================
   ``thm_dma``          top, fixed AXI fields
   ``thm_dma_rd``       AR arbiter, outstanding-read table, R pipeline, read errors
   ``thm_dma_rstream``  command queue, burst split, receive ring, reader ports
   ``thm_dma_wr``       bound registers, AW and W issue, response queue, reports
   ``thm_dma_wsrc``     bounds check, gather buffer, burst queue of one source
   ===================  ==============================================================

2 Ports
=======

The ports of ``thm_dma`` are listed in the table below. Read stream i uses
slice i of every ``s_rcmd_*`` vector, reader j slice j of every ``m_rdat_*``
vector and write source k slice k of every ``s_wr_*`` vector. Stream,
reader and source indices are those of ``rtl/thm_defs.vh``.

.. table:: Ports of thm_dma

   ======================  =====  =====  ==================================================
   Signal                  Dir    Width  Description
   ======================  =====  =====  ==================================================
   ``clk``                 in     1      clock
   ``rst_n``               in     1      synchronous reset, active low
   ``s_rcmd_valid``        in     7      read command, per stream
   ``s_rcmd_ready``        out    7
   ``s_rcmd_addr``         in     280    byte address, 40 bits per stream
   ``s_rcmd_len``          in     112    length in bytes, 1 to 65,535, 16 bits per stream
   ``s_rcmd_ctx``          in     14     job context, 2 bits per stream
   ``m_rdat_valid``        out    8      read beat, per reader
   ``m_rdat_ready``        in     8
   ``m_rdat_data``         out    4096   beat data, 512 bits per reader
   ``m_rdat_err``          out    8      response of the beat was not OKAY, data zero
   ``m_rdat_last``         out    8      final beat of the command
   ``s_wr_valid``          in     4      write beat, per source
   ``s_wr_ready``          out    4
   ``s_wr_addr``           in     160    beat address, 64-byte aligned, 40 bits per source
   ``s_wr_data``           in     2048   beat data, 512 bits per source
   ``s_wr_strb``           in     256    byte strobes, 64 bits per source
   ``s_wr_last``           in     4      final beat of a task's output
   ``s_wr_ctx``            in     8      job context, 2 bits per source (no report for CPL)
   ``s_bnd_valid``         in     1      pulse, load one buffer's bounds
   ``s_bnd_ctx``           in     2      context of the bounds
   ``s_bnd_buf``           in     2      buffer, 0 MF, 1 LLR, 2 STAT (3 is ignored)
   ``s_bnd_lo``            in     40     first byte of the buffer
   ``s_bnd_hi``            in     40     one past the last byte of the buffer
   ``s_cbnd_lo``           in     40     first byte of the completion ring, level
   ``s_cbnd_hi``           in     40     one past the last byte of the completion ring, level
   ``m_ctx_wbusy``         out    4      context has write beats queued or unanswered
   ``m_wev_valid``         out    1      pulse, write error of a context
   ``m_wev_ctx``           out    2      context of the write error
   ``m_rev_valid``         out    1      pulse, read response other than OKAY
   ``m_rev_ctx``           out    2      context of the failed read
   ``m_cpl_done``          out    1      pulse, completion write answered OKAY
   ``m_cpl_fail``          out    1      pulse, completion write failed or dropped
   ``m_cpl_aw``            out    1      pulse, first AW cycle of a completion burst
   ``s_cpl_abort``         in     1      STATUS of the completion beat forced to ABORTED
   ``m_perf_ids``          out    6      outstanding-read IDs in use, 0 to 32
   ``m_axi_awid``          out    5      always 0
   ``m_axi_awaddr``        out    40     64-byte aligned
   ``m_axi_awlen``         out    8      0 to 15
   ``m_axi_awsize``        out    3      always 6
   ``m_axi_awburst``       out    2      always INCR
   ``m_axi_awcache``       out    4      always 0011
   ``m_axi_awprot``        out    3      always 000
   ``m_axi_awvalid``       out    1
   ``m_axi_awready``       in     1
   ``m_axi_wdata``         out    512
   ``m_axi_wstrb``         out    64
   ``m_axi_wlast``         out    1
   ``m_axi_wvalid``        out    1
   ``m_axi_wready``        in     1
   ``m_axi_bid``           in     5      not used
   ``m_axi_bresp``         in     2
   ``m_axi_bvalid``        in     1
   ``m_axi_bready``        out    1
   ``m_axi_arid``          out    5      entry of the outstanding-read table
   ``m_axi_araddr``        out    40     64-byte aligned
   ``m_axi_arlen``         out    8      0 to 15
   ``m_axi_arsize``        out    3      always 6
   ``m_axi_arburst``       out    2      always INCR
   ``m_axi_arcache``       out    4      always 0011
   ``m_axi_arprot``        out    3      always 000
   ``m_axi_arvalid``       out    1
   ``m_axi_arready``       in     1
   ``m_axi_rid``           in     5
   ``m_axi_rdata``         in     512
   ``m_axi_rresp``         in     2
   ``m_axi_rlast``         in     1      not used, checked by the bound checker
   ``m_axi_rvalid``        in     1
   ``m_axi_rready``        out    1
   ======================  =====  =====  ==================================================

The parameters of ``thm_dma`` are listed in the table below. Ring depths are
in 64-byte beats.

.. table:: Parameters of thm_dma

   ==================  =======  ====================================================
   Parameter           Default  Meaning
   ==================  =======  ====================================================
   ``DESC_DEPTH``      16       receive ring of DESC
   ``CHAN_DEPTH``      40       receive ring of CHAN
   ``Y_DEPTH``         152      receive ring of Y
   ``PRI1_DEPTH``      196      receive ring of PRI1
   ``PRI2_DEPTH``      196      receive ring of PRI2
   ``HHY_DEPTH``       106      receive ring of HHY
   ``COV_DEPTH``       36       receive ring of COV
   ``CMD_DEPTH``       4        command queue of each stream but Y
   ``Y_CMD_DEPTH``     12       command queue of Y
   ``RFIFO_DEPTH``     3        beat FIFO of each reader
   ``MF_GATHER``       32       gather buffer of MF
   ``LLR_GATHER``      32       gather buffer of LLR
   ``STAT_GATHER``     2        gather buffer of STAT
   ``CPL_GATHER``      2        gather buffer of CPL
   ``WR_OUTSTANDING``  16       write bursts issued and not yet answered
   ==================  =======  ====================================================

Every ring depth must be 16 to 256 and every gather depth 2 to 32. The burst
queue of each write source holds four closed bursts and is not a parameter.

3 Read streams
==============

3.1 Burst split
---------------

A stream takes a command from its queue in the cycle after the last burst of
the previous command has been formed. The stream reads every 64-byte beat
that holds a byte of the range. A command of L bytes at address A therefore
covers floor((A mod 64 + L + 63) / 64) beats, 1 to 1,025, from A rounded
down to 64 bytes. The beats are cut into INCR bursts of at most 16 beats,
and a burst ends early at a 4 KB boundary or at the command's final beat.
Each burst is held in a register until it is issued, and the next burst is
formed in the cycle of that issue, so a stream can offer one burst in every
cycle.

The sequencer pushes the commands of a task in order and stalls on a full
queue. Y has one command per data symbol, 12 for a first-pass task, and
its ring holds about one task, so Y's queue is the one that fills. Its 12
entries hold the commands of a whole task. The PRI1 command of the feedback
task behind it is then issued early enough to cover the memory latency
before the prescan needs the priors.

3.2 Receive rings
-----------------

Each stream owns a receive ring of 514-bit words (data, ``err`` and
``last``), built from two single-port RAM banks that hold the even and the
odd ring positions. A burst is offered for issue only when the ring has as
many free words as the burst has beats, and issue reserves them. A word is
freed when its reader has read it. For PRI2 a word is freed when both
readers have read it, and the faster reader never passes the slower by a
whole ring.

A ring must let its stream lead its consumer by the 600-cycle memory
latency, with one burst of 16 beats to spare, and is never less than 16
beats deep. The slot target is 196,608 cycles for 820 tasks, so array B
handles one RE in about 3.3 cycles, and a first-pass task takes one RE in
about 4.4 cycles. The rates, the beats that each rate asks for in 600
cycles and the shipped depths are given in the table below. The last column
gives the lead that each depth allows at its rate once 16 beats are set
aside.

.. table:: Receive ring depths

   ======  =========================================  ===================  =====  =============
   Stream  Rate                                       Beats in 600 cycles  Depth  Lead (cycles)
   ======  =========================================  ===================  =====  =============
   DESC    2 beats per job                            below 1              16     not limiting
   CHAN    9 beats per task, one task in 240 cycles   22.5                 40     640
   Y       1 beat per RE, one RE in 4.4 cycles        136.4                152    598
   PRI1    up to 1 beat per RE, one RE in 3.3 cycles  180                  196    600
   PRI2    up to 1 beat per RE, one RE in 3.3 cycles  180                  196    600
   HHY     1/2 beat per RE, one RE in 3.3 cycles      90                   106    600
   COV     9 beats per IRC task, one task in 288      18.75                36     640
           cycles
   ======  =========================================  ===================  =====  =============

The COV rate is that of an IRC first pass, which array A holds to one task
of 72 REs in 288 cycles. Y's depth falls short of the 600-cycle lead by two
cycles at the estimated rate. The reference slot meets its targets at 600
cycles of latency with these depths (``make slot-seeds``).

The R channel's write into a ring always takes the port of its bank. A read
waits for a cycle in which its bank is not written, so a run of writes into
consecutive positions still leaves the reader every other cycle. The
reader's FIFO of ``RFIFO_DEPTH`` beats behind the RAM output carries the
reader through the cycles lost to writes. A read is started only when the
FIFO has room for it, counting the read in flight. A beat that the reader
takes in the same cycle is not counted as room, which keeps
``m_rdat_ready`` off the bank's read enable. Three beats is therefore the
least depth that lets a reader take a beat in every cycle. The W FIFO of
section 4.3 counts its pop and needs only two.

A bank's read data is valid only in the cycle after the read (Thyme-MMSE
microarchitecture, section 1.3), and the reader's FIFO takes it in that
cycle. No copy of the last word read is kept.

3.3 Outstanding-read table
--------------------------

The table has 32 entries, one per ARID. An entry holds the stream, the ring
position of the burst's next beat, the context, the number of beats still
due and whether the burst ends its command. Bursts that have room in their
ring are offered to a round-robin arbiter over the seven streams. The winner
takes the lowest free ID (a priority encoder) and is loaded into the AR
register, which takes a new burst when it is empty or its AR is accepted.
Since there are 32 IDs, no more than 32 reads are outstanding. Against a
600-cycle memory this caps the read side at 32 bursts of 16 beats per 600
cycles, about 0.85 beats per cycle. The feedback-pass streams of the table
in section 3.2 (CHAN, PRI1, PRI2 and HHY) need about 0.79.

Each R beat is registered, then looks up its entry by RID, is written at
the entry's ring position and sets that word's arrival flag. The entry's
position then advances by one. The entry is released on the beat that ends
the burst by its own count. ``m_axi_rlast`` is not used, but the bound
checker compares it with that count. An ID released in a cycle can be
issued again from the next cycle. ``m_perf_ids`` counts the IDs in use. An
ID is counted from the first cycle its AR is presented up to the cycle in
which its last beat is held in the R register.

3.4 Order at the reader ports
-----------------------------

A reader reads its ring in order from its own read pointer and takes a word
as soon as the word's arrival flag is set. Beats of a stream therefore reach
the reader in command order and beat order, whatever the order of the
responses. ``last`` is set on the final beat of each command. The two
readers of PRI2 take the ring's read in turn when both can read.

3.5 COV stream
--------------

COV carries the covariance half of an IRC channel record, 576 bytes in nine
beats per IRC first-pass task, to the LDL unit in task order. Its reader
port is reader 7, one 512-bit beat a transfer, and matches the COV input of
the LDL unit (``s_cov_valid``, ``s_cov_ready``, ``s_cov_data``,
``s_cov_err`` and ``s_cov_last`` of the LDL chapter). ``last`` marks the
ninth beat of a record. The stream is built as every other stream, so its
bursts are split at 4 KB, take IDs from the same table and never wait on
another stream's room. A stream that gets no command, as COV does in a job
without IRC, never requests and leaves the round robin of the others
unchanged.

3.6 Read errors
---------------

A beat whose ``m_axi_rresp`` is not OKAY is written as zero with ``err``
set. In the cycle after the beat is written, ``m_rev_valid`` pulses with the
context of the beat's command. Every failed beat gives one pulse. A failed
COV beat is handled as a failed CHAN beat, so the job is marked by the pulse
and the task by the beat's ``err``, which the LDL unit turns into the
covariance flag and the ERR bit of the task's Solve token.

4 Write sources
===============

4.1 Gather
----------

Each source writes its beats into a gather buffer run as a ring. The
gather buffers of MF and LLR are RAMs of 32 beats of 576 bits (data and
strobes), and those of STAT and CPL hold two beats. A beat is accepted
while its gather buffer and its burst queue both have room. Consecutive
beats of a source form one open burst. The open burst is closed and queued
for issue after a beat with ``last``, after its 16th beat, after a beat in
the last 64 bytes of a 4 KB page, and after as many beats as the gather
buffer holds when that is fewer than 16. The last case can only occur with
STAT or CPL, and only if a source sends two beats without ``last``, which
neither does.

A beat whose address does not follow the open burst, or whose context
differs from it, is held with ``s_wr_ready`` low while the open burst is
closed. This takes one cycle when the burst queue has room. The beat is then
taken as the first beat of a new burst. A source can queue four closed
bursts.

On an IRC first-pass task the MF source sends the six beats of the whitened
Gram record, at 4,992 bytes into the task's segment of 5,376, ahead of the
task's RE beats and without ``last``. The first RE beat never follows the
record, so the record is closed as a burst of its own.

4.2 Bounds
----------

Every beat is checked as it is accepted. A beat of MF, LLR or STAT is
checked against the bounds of the buffer of its context, loaded through
``s_bnd_*``, and a beat of CPL against ``s_cbnd_lo`` and ``s_cbnd_hi``. A
beat is inside when it starts below ``hi``, does not start below ``lo``
rounded down to 64 bytes, and every byte it strobes lies from ``lo`` up to
but not including ``hi``. Bounds reset to zero, and every beat of a context
whose bounds were never loaded is dropped.

A beat outside its bounds is accepted and dropped. It closes the open
burst of its source, and it never reaches the AXI port. A dropped beat of
MF, LLR or STAT reports its context on ``m_wev_valid``. A dropped beat of
CPL pulses ``m_cpl_fail`` in place of the write response it will never
get, and the sequencer treats it as a failed completion write.

4.3 Issue and order
-------------------

Closed bursts are chosen among the sources round robin, one whole burst at
a time. A chosen burst is loaded into the AW register and pushed into the
response queue of ``WR_OUTSTANDING`` entries, and its beats are read from
the gather buffer into a W FIFO of two beats. W beats go out in the order
of their AW, and a beat is presented only after the AW of its burst has
been accepted. A burst is not chosen while the response queue is full,
while the AW register is occupied and not being accepted, or before the
last gather read of the previous burst. Every AW uses ID 0, so the
responses return in the order of the response queue.

A beat read from a gather buffer is valid only in the cycle after the read,
and the W FIFO takes it in that cycle. A read is started only when the W
FIFO has room for it, counting the beat in flight, and the gather buffers
keep no copy of a word either. A beat that leaves on W in the same cycle is
counted as room, because it frees its entry before the beat read in that
cycle arrives. A burst therefore leaves at one beat per cycle while
``m_axi_wready`` is high, once its first beat is in the FIFO. The wait for
the last gather read of the previous burst costs one cycle on W between
bursts, and back-to-back bursts of 16 beats take 17 cycles each.

``m_cpl_aw`` pulses in the first cycle in which ``m_axi_awvalid`` is high
with the address of a CPL burst. A CPL beat that arrives from its gather
buffer while ``s_cpl_abort`` is high enters the W FIFO with its STATUS
field (bits 58 to 56) set to ABORTED. The sequencer sets ``s_cpl_abort`` in
the cycle after ``m_cpl_aw``, no later than the beat arrives, because an
abort may reach the entry after its beat was gathered.

Note that the room count puts ``m_axi_wready`` on the path to the read
enables of the gather buffers. A W FIFO of three beats that does not count
the pop would keep the same rate without that path, at the cost of one more
577-bit entry.

4.4 Responses and reports
-------------------------

``m_axi_bready`` is high in every cycle after the first cycle out of reset,
and each B response pops the response queue. In the cycle after the
response of a CPL burst, ``m_cpl_done`` pulses when it is OKAY and
``m_cpl_fail`` otherwise. A dropped CPL beat is counted and pulses
``m_cpl_fail`` in the first cycle without a CPL response. Because the
sequencer waits for the report of each completion write before it sends the
next, the two-bit count never overflows.

A response other than OKAY of any other source marks its context for
``m_wev_valid``. Events of one context that meet are merged into one pulse,
and pending contexts are reported one per cycle, lowest first.

``m_ctx_wbusy[c]`` is high while context c has beats of MF, LLR or STAT in a
gather buffer, bursts without a response, or a write error not yet reported.
A beat accepted in one cycle is counted from the next. The write error
pulse of a context comes no later than the last cycle in which its
``m_ctx_wbusy`` bit is high. CPL beats carry no context and never count.

5 Reset
=======

While ``rst_n`` is low every ready and valid output of the unit is low,
including ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_rready`` and ``m_axi_bready``, and no transfer is accepted. Reset
empties every queue, ring, ID table, gather buffer and counter, and clears
the bounds. Transactions outstanding at reset are abandoned, because the
memory side is reset with the block. RAM contents are not reset, and no RAM
word is read before it has been written after reset.

6 Verification
==============

6.1 Unit tests
--------------

``dv/tb_dma/tb_dma.sv`` makes its own traffic and needs no vector set. It
drives the command, reader and write source ports, answers on AXI4 from the
memory model ``dv/bfm/thm_axi_mem.sv`` with random read latency and
interleaved R beats of different IDs, and checks every reader beat and every
memory write against scoreboards. A second instance has every receive ring
at its minimum depth of 16 beats. The phases of the test run in the order of
the table below. The plusarg ``CASE`` selects one of them by name, and the
case ``reset`` runs the two phases ``reset_first_cycle`` and
``after_reset``.

.. table:: Phases of the DMA testbench

   =====================  ==================================================================
   Phase                  Covers
   =====================  ==================================================================
   ``full_rate``          random traffic on every stream at full rate, readers always ready
   ``backpressure``       random reader backpressure, memory stalls and write beats outside
                          their bounds, at least one of which must be dropped
   ``errors``             failed read beats, failed LLR writes of one context and failed
                          completion writes, with at least one of each
   ``re144``              144-RE tasks with the demapper reader of PRI2 a whole command
                          behind the mapper reader
   ``re144_min``          the same on the instance with minimum rings, the demapper reader
                          at most eight beats behind
   ``reset_first_cycle``  reset in the middle of traffic, then a CHAN command and a
                          completion write in the first cycle out of reset
   ``after_reset``        random traffic after that reset
   ``mix``                the stream mix of the reference slot at 600 cycles of latency,
                          with the read IDs in use and the burst lengths reported
   ``w_rate``             one 16-beat MF burst, which must leave on W in 16 consecutive
                          cycles while ``m_axi_wready`` is high
   ``irc``                48 IRC first-pass tasks at 600 cycles of latency: CHAN at the
                          IRC stride, COV, Y, and MF tasks of a whitened Gram record and
                          their REs. The COV reader takes one record every 288 cycles and
                          must never wait for a beat after the first four records, which
                          fill the ring at the start and whose waits are reported
   ``irc_mix``            the same beside feedback commands on PRI1, PRI2 and HHY, every
                          ring at its shipped depth and every other reader always ready,
                          with the same limit on the COV reader
   ``irc_min``            the same traffic for 24 tasks on the instance with minimum rings,
                          where the COV reader may wait, for order and data only
   =====================  ==================================================================

The random phases drive COV as every other stream, so its order, its 4 KB
splits and its failed beats are checked there too. The ``errors`` phase
fails unless a failed beat reaches the COV reader. A COV ring of 18 beats
fails the ``irc`` phase.

The testbench runs under the simulator (``make run-sim-dma``), from a random
two-state start of the unit (``make run-rnd-dma``), on the RAM macro models
(``make run-macros-dma``) and under Verilator (``make run-vl-dma``). The
read ID table and the write bounds are also proved by ``make formal``
(verification chapter, section 3.8).

6.2 Bound checkers
------------------

``dv/checkers/thm_dma_chk.sv`` binds one checker to every instance of
``thm_dma``, one to ``thm_dma_rd`` and one to ``thm_dma_wr``. Their
assertions are listed in the table below.

.. table:: Assertions of the DMA checkers

   ========================================  ==============================================================
   Assertion                                 Property
   ========================================  ==============================================================
   ``a_ar_stable`` to ``a_b_stable``         a valid of the five AXI channels holds with a stable payload
                                             until its transfer
   ``a_rcmd_stable``, ``a_rdat_stable``,     the same for the command, reader and write source ports
   ``a_wr_stable``
   ``a_rcmd_len``                            a read command has a length of at least one byte
   ``a_wr_aligned``                          a write beat is 64-byte aligned
   ``a_ar_shape``, ``a_aw_shape``            an AR or AW is 1 to 16 beats of 64 bytes, INCR, inside one 4 KB
                                             page, and every AW uses ID 0
   ``a_arid_free``, ``a_rid_busy``           an AR uses a free ID, and an R beat belongs to an ID in use
   ``a_rlast``                               ``m_axi_rlast`` is set on the last beat of the burst's length
   ``a_w_after_aw``, ``a_wlast``             no W beat before its AW is accepted, ``m_axi_wlast`` on the last
                                             beat of each burst
   ``a_b_due``                               no B response without a burst awaiting one
   ``a_aw_bounds``                           an AW of MF, LLR or STAT lies within the bounds of its context,
                                             an AW of CPL within the completion ring
   ``a_ring_overrun``                        no receive ring word is written before its reader has freed it
   ``a_reader_fifo``                         no reader FIFO overflows
   ``a_write_queues``                        no gather buffer, burst queue or W FIFO overflows, and no empty
                                             gather buffer or response queue is read
   ``a_reset_quiet``                         while ``rst_n`` is low, no AXI valid, no ready of the unit and
                                             no reader valid is high
   ``a_rd_issue_free``, ``a_rd_issue_held``  an ID is issued only while free and is busy after its issue
   ``a_rd_release_busy``                     only a busy ID is released
   ``a_rd_ids_count``, ``a_rd_ids_limit``    ``m_perf_ids`` equals the number of busy IDs and is at most 32
   ``a_rd_grant_one``, ``a_rd_ring_one``     one stream is granted per issue, and a beat is written into
                                             at most one ring
   ``a_rd_ar_request``                       the AR carries the address and length of the granted burst
   ``a_rd_beat_stream``, ``a_rd_beat_slot``  a beat is written into the ring of the stream that issued its ID,
                                             at the position that follows the ID's previous beat
   ``a_rd_beat_word``, ``a_rd_beat_last``    the word holds the beat's data, or zero with ``err`` on a failed
                                             beat, and ``last`` only on the final beat of the command
   ``a_wr_keep_inside``                      a beat is kept only when it lies inside its bounds
   ``a_wr_drop_outside``                     every accepted beat outside its bounds is dropped
   ``a_wr_drop_marked``                      a context stays busy until its dropped beat has been reported
   ========================================  ==============================================================

The checker of ``thm_dma`` also holds one cover property per reader for a
beat with ``err`` set (``c_rdat_err_*``), which the cover points of the test
plan count.

7 Results
=========

The figures of the unit are listed in the table below with the make target
that measured each.

.. table:: Results of the DMA

   =====================================================  =====================================  ===============================
   Figure                                                 Result                                 Make target
   =====================================================  =====================================  ===============================
   Read IDs in use, stream mix of the testbench           23.7 on average, 32 at most            ``make run-sim-dma``
   One 16-beat MF burst on W with ``m_axi_wready`` high   16 beats in 16 cycles                  ``make run-sim-dma``
   Cycles the COV reader waited after its first four      0 with the shipped rings, 6,211 with   ``make run-sim-dma``
   records, 48 IRC tasks at 600 cycles of latency, one    rings of 16 beats (24 tasks)
   record every 288 cycles
   The same beside feedback streams                       0 after the first four records and 3   ``make run-sim-dma``
                                                          in them, read IDs in use 29.4 on
                                                          average
   Read IDs in use over the reference slot                28.7 on average                        ``make run-slot``
   Cells, area, registers                                 111,492, 73,466 um^2, 22,268           ``make pnr-thm_dma``
   RAM macros                                             54 (36 in the rings, 18 in the MF and  ``make pnr-thm_dma``
                                                          LLR gather buffers)
   Setup slack, WC and BC corners                         +91 ps and +255 ps                     ``make pnr-thm_dma``
   Hold slack, WC and BC corners                          +9 ps and +11 ps                       ``make pnr-thm_dma``
   Router DRC violations                                  0                                      ``make pnr-thm_dma``
   Routed netlist against the RTL                         equal                                  ``make eq-thm_dma``
   =====================================================  =====================================  ===============================

The DMA has the smallest setup slack of the laid-out units. The cells, RAM
macros, slack and equivalence were measured on the DMA of release 1.0,
before the COV stream was added, and have not been measured again. The
COV ring adds two banks of 18 words of 514 bits.
