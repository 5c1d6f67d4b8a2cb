.. ===========================================================================
.. unit_dma.rst : AXI4 manager, read streams and write sources
.. ===========================================================================

==================
Thyme-MMSE DMA
==================

1 Design
========

``thm_dma`` is the block's only AXI4 manager. Its read side serves six
streams from command queues filled by the sequencer. Each stream splits its
commands into bursts, reserves room for every burst in a receive ring of its
own before the burst is issued, and hands the beats to its reader in command
order. The R channel is therefore never refused, and a stream that is short
of room never holds up another. Its write side gathers the beats of four
sources into bursts, checks every beat against the bounds of its buffer,
issues the bursts one whole burst at a time and attributes each write
response to its source and job context.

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
   ``s_rcmd_valid``        in     6      read command, per stream
   ``s_rcmd_ready``        out    6
   ``s_rcmd_addr``         in     240    byte address, 40 bits per stream
   ``s_rcmd_len``          in     96     length in bytes, 1 to 65,535, 16 bits per stream
   ``s_rcmd_ctx``          in     12     job context, 2 bits per stream
   ``m_rdat_valid``        out    7      read beat, per reader
   ``m_rdat_ready``        in     7
   ``m_rdat_data``         out    3584   beat data, 512 bits per reader
   ``m_rdat_err``          out    7      response of the beat was not OKAY, data zero
   ``m_rdat_last``         out    7      final beat of the command
   ``s_wr_valid``          in     4      write beat, per source
   ``s_wr_ready``          out    4
   ``s_wr_addr``           in     160    beat address, 64-byte aligned, 40 bits per source
   ``s_wr_data``           in     2048   beat data, 512 bits per source
   ``s_wr_strb``           in     256    byte strobes, 64 bits per source
   ``s_wr_last``           in     4      final beat of a task's output
   ``s_wr_ctx``            in     8      job context, 2 bits per source, ignored for CPL
   ``s_bnd_valid``         in     1      pulse, load one buffer's bounds
   ``s_bnd_ctx``           in     2      context of the bounds
   ``s_bnd_buf``           in     2      buffer, 0 MF, 1 LLR, 2 STAT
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
   ``m_perf_ids``          out    6      outstanding-read IDs in use, 0 to 32
   ``m_axi_awid``          out    5      always 0
   ``m_axi_awaddr``        out    40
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
   ``m_axi_bid``           in     5      ignored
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
   ``m_axi_rlast``         in     1      checked by the bound checker, not used
   ``m_axi_rvalid``        in     1
   ``m_axi_rready``        out    1
   ======================  =====  =====  ==================================================

The parameters of ``thm_dma`` are listed in the table below. The ring
depths are in 64-byte beats.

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
   ``CMD_DEPTH``       4        command queue of each stream but Y
   ``Y_CMD_DEPTH``     12       command queue of Y
   ``RFIFO_DEPTH``     3        beat FIFO of each reader
   ``MF_GATHER``       32       gather buffer of MF
   ``LLR_GATHER``      32       gather buffer of LLR
   ``STAT_GATHER``     2        gather buffer of STAT
   ``CPL_GATHER``      2        gather buffer of CPL
   ``WR_OUTSTANDING``  16       write bursts issued and not yet answered
   ==================  =======  ====================================================

Every ring depth must be 16 to 256 and every gather depth 2 to 32.

3 Read streams
==============

3.1 Burst split
---------------

A command is taken from its stream's queue when the previous command's
last burst has been formed. The stream reads every 64-byte beat that holds
a byte of the range, so a command of L bytes at address A covers
floor((A mod 64 + L + 63) / 64) beats from A rounded down to 64 bytes. The
beats are cut into INCR bursts of at most 16 beats, and a burst ends early
at a 4 KB boundary or at the command's final beat. The next burst of the
stream is formed while the current one waits for issue.

The sequencer pushes the commands of a task in order and stalls on a full
queue. Y has one command per data symbol, 12 for a first-pass task, and
its ring holds about one task, so Y's queue is the one that fills. Its 12
entries hold the commands of a whole task, so that the PRI1 command of the
feedback task behind it is issued early enough to cover the memory latency
before the prescan needs the priors.

3.2 Receive rings
-----------------

Each stream owns a receive ring of 514-bit words (data, ``err`` and
``last``), built from two single-port RAM banks that hold the even and the
odd ring positions. A burst is offered for issue only when the
ring has as many free words as the burst has beats, and issue reserves
them. A word is freed when its reader has read it. For PRI2 a word is freed
when both readers have read it, and the faster reader never passes the
slower by a whole ring.

A ring must let its stream lead its consumer by the 600-cycle memory
latency. Its depth is the stream's rate at the slot target times 600 cycles,
plus one full burst of 16 beats, rounded up, and never less than 16. The
rates and the resulting depths are given in the table below. The slot target
is 196,608 cycles for 820 tasks, so array B handles one RE in about 3.3
cycles, and a first-pass task takes one RE in about 4.4 cycles.

.. table:: Receive ring depths

   ======  ============================================  ===============  =======
   Stream  Rate                                          Beats in 600 cy  Depth
   ======  ============================================  ===============  =======
   DESC    2 beats per job                               0                16
   CHAN    9 beats per task, one task in 240 cycles      23               40
   Y       1 beat per RE, one RE in 4.4 cycles           137              152
   PRI1    up to 1 beat per RE, one RE in 3.3 cycles     180              196
   PRI2    up to 1 beat per RE, one RE in 3.3 cycles     180              196
   HHY     1/2 beat per RE, one RE in 3.3 cycles         90               106
   ======  ============================================  ===============  =======

The R channel's write into a ring always takes the port of its bank. A read
waits for a cycle in which its bank is not written, so a run of writes into
consecutive positions still leaves the reader every other cycle. The
reader's FIFO of ``RFIFO_DEPTH`` beats behind the registered RAM output
carries the reader through the cycles lost to writes. A read is started
only when the FIFO has room for it, counting the read in flight. Three
beats is the least depth that lets a reader take a beat in every cycle.

A bank's read data is valid only in the cycle after the read (Thyme-MMSE
microarchitecture, section 1.3), and the reader's FIFO takes it in that
cycle. No copy of the last word read is kept.

3.3 Outstanding-read table
--------------------------

The table has 32 entries, one per ARID. An entry holds the stream, the ring
position of the burst's next beat, the context, the number of beats still
due and whether the burst ends its command. Bursts that have room in their
ring are offered to a round-robin arbiter over the six streams. The winner
takes the lowest free ID (a priority encoder) and is loaded into the AR
register. Since there are 32 IDs, no more than 32 reads are outstanding.
Against a 600-cycle memory this caps the read side at 32 bursts of 16 beats
per 600 cycles, about 0.85 beats per cycle, which is above the sum of the
feedback-pass rates in the table of section 3.2 (about 0.79).

Each R beat is registered, then looks up its entry by RID, is written at
the entry's ring position and sets that word's arrival flag. The entry's
position then advances by one. The entry is released on the beat that ends
the burst by its own count. ``m_axi_rlast`` is not used but is checked
against that count by the bound checker. An ID released in a cycle can be
issued again from the next cycle. ``m_perf_ids`` is a counter of the IDs in
use, so it rises in the cycle after an AR is loaded.

3.4 Order at the reader ports
-----------------------------

A reader reads its ring in order from its own read pointer and takes a word
as soon as the word's arrival flag is set. Beats of a stream therefore reach
the reader in command order and beat order, whatever the order of the
responses. ``last`` is set on the final beat of each command. The two
readers of PRI2 take the ring's read in turn when both can read.

3.5 Read errors
---------------

A beat whose ``m_axi_rresp`` is not OKAY is written as zero with ``err``
set. In the cycle after the beat is written, ``m_rev_valid`` pulses with
the context of the beat's command. Every failed beat gives one pulse.

4 Write sources
===============

4.1 Gather
----------

Each source writes its beats into a gather buffer run as a ring. The
gather buffers of MF and LLR are RAMs of 32 beats of 576 bits (data and
strobes), those of STAT and CPL hold two beats. Consecutive beats of a
source form one open burst. The open burst is closed and queued for issue
after a beat with ``last``, after its 16th beat, after a beat in the last 64
bytes of a 4 KB page, and after a beat that fills the gather buffer. The
last case can only occur with STAT or CPL and only if a source sends
several beats without ``last``, which neither does. A beat whose address
does not follow the open burst, or whose context differs from it, is held
for one cycle with ``s_wr_ready`` low while the open burst is closed, and
is then taken as the first beat of a new burst. A source can queue four closed bursts.

4.2 Bounds
----------

Every beat is checked as it is accepted. A beat of MF, LLR or STAT is
checked against the bounds of the buffer of its context, loaded through
``s_bnd_*``, and a beat of CPL against ``s_cbnd_lo`` and ``s_cbnd_hi``. A
beat is inside when it starts below ``hi``, does not start below ``lo``
rounded down to 64 bytes, and every byte it strobes lies from ``lo`` up to
but not including ``hi``. Bounds reset to zero, so every beat of a context
whose bounds were never loaded is dropped.

A beat outside its bounds is accepted and dropped. It closes the open
burst of its source, and it never reaches the AXI port. A dropped beat of
MF, LLR or STAT reports its context on ``m_wev_valid``. A dropped beat of
CPL pulses ``m_cpl_fail`` in place of the write response it will never
get, so the sequencer treats it as a failed completion write.

4.3 Issue and order
-------------------

Closed bursts are chosen among the sources round robin, one whole burst at
a time. A chosen burst is loaded into the AW register and pushed into the
response queue of ``WR_OUTSTANDING`` entries, and its beats are read from
the gather buffer into a W FIFO of two beats. W beats go out in the order of
their AW, and a beat is presented only after the AW of its burst has been
accepted. A burst is not chosen while the response queue is full or the AW
register is occupied and not being accepted. Every AW uses ID 0, so the
responses return in the order of the response queue.

A beat read from a gather buffer is valid only in the cycle after the read,
and the W FIFO takes it in that cycle. A read is started only when the W
FIFO has room for it, counting the beat in flight, so the gather buffers
keep no copy of a word either.

4.4 Responses and reports
-------------------------

Each B response pops the response queue. A response of a CPL burst pulses
``m_cpl_done`` when it is OKAY and ``m_cpl_fail`` otherwise. A response
other than OKAY of any other source marks its context for ``m_wev_valid``.
Events of one context that meet are merged into one pulse, and pending
contexts are reported one per cycle, lowest first.

``m_ctx_wbusy[c]`` is high while context c has beats of MF, LLR or STAT in a
gather buffer, bursts without a response, or a write error not yet reported.
A beat accepted in one cycle is counted from the next. The pulse of a write
error is given no later than the cycle in which ``m_ctx_wbusy`` falls. CPL
beats carry no context and never count.

5 Reset
=======

While ``rst_n`` is low every ready and valid output of the unit is low,
including ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_rready`` and ``m_axi_bready``, and no transfer is accepted. Reset
empties every queue, ring, table entry, gather buffer and counter, and
clears the bounds. Transactions outstanding at reset are abandoned, since
the memory side is reset with the block. RAM contents are not reset, and
no RAM word is read before it has been written after reset.

6 Bound checker
===============

``dv/checkers/thm_dma_chk.sv`` is bound to every instance of ``thm_dma``.
It asserts the following properties:

* every valid of the five AXI channels, of the command, reader and write
  source ports holds with a stable payload until its transfer;
* every AR and AW is 1 to 16 beats of 64 bytes, INCR, and stays inside one
  4 KB page;
* ``m_axi_wlast`` is set on exactly the last beat of each burst, and no W
  beat is presented before its AW has been accepted;
* an AR uses only a free ID, every R beat belongs to an ID in use, and the
  ID is released by the beat with ``m_axi_rlast``, exactly once;
* no B response arrives without a burst awaiting one;
* every AW of MF, LLR or STAT lies within the bounds loaded for its
  context, and every AW of CPL within the completion ring bounds;
* no receive ring, reader FIFO, gather buffer, burst queue or response queue
  overflows or underflows;
* every read command has a length of at least one byte and every write beat
  is 64-byte aligned;
* while ``rst_n`` is low, no valid of an AXI channel, no ready of the unit
  and no reader valid is high.
