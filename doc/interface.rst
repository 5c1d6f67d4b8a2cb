.. ===========================================================================
.. interface.rst : ports, registers, memory formats and ordering rules
.. ===========================================================================

==========================
Thyme-MMSE interface
==========================

1 Overview
==========

Thyme-MMSE is a soft-input soft-output MMSE MIMO detector for an NR uplink
of 16 receive streams and up to 8 layers. Software places job descriptors in
two job rings in system memory and rings a doorbell. The block reads the
descriptor, the samples and the channel estimates through its AXI4 manager
port, writes LLRs, statistics records and one completion entry per job, and
raises its interrupt. A precoder job (section 5.3) reads channel records
instead and writes downlink precoder weights in place of LLRs. This chapter
specifies everything that can be seen at the ports.

The block has one clock domain (``clk``, 393.216 MHz) and one synchronous,
active-low reset (``rst_n``).

2 Ports
=======

The ports of ``thm_top`` are listed in the table below. Every AXI signal not
listed is absent and takes its default value at the interconnect.

.. table:: Ports of thm_top

   ======================  =====  ======  ===============================================
   Signal                  Dir    Width   Description
   ======================  =====  ======  ===============================================
   ``clk``                 in     1       clock
   ``rst_n``               in     1       synchronous reset, active low, ARESETn of both AXI ports
   ``s_axil_awaddr``       in     12      register write address
   ``s_axil_awprot``       in     3       ignored
   ``s_axil_awvalid``      in     1
   ``s_axil_awready``      out    1
   ``s_axil_wdata``        in     32
   ``s_axil_wstrb``        in     4       byte lanes, see section 4.1
   ``s_axil_wvalid``       in     1
   ``s_axil_wready``       out    1
   ``s_axil_bresp``        out    2       always OKAY
   ``s_axil_bvalid``       out    1
   ``s_axil_bready``       in     1
   ``s_axil_araddr``       in     12
   ``s_axil_arprot``       in     3       ignored
   ``s_axil_arvalid``      in     1
   ``s_axil_arready``      out    1
   ``s_axil_rdata``        out    32
   ``s_axil_rresp``        out    2       always OKAY
   ``s_axil_rvalid``       out    1
   ``s_axil_rready``       in     1
   ``m_axi_awid``          out    5       always 0
   ``m_axi_awaddr``        out    40
   ``m_axi_awlen``         out    8       0 to 15
   ``m_axi_awsize``        out    3       always 6 (64 bytes)
   ``m_axi_awburst``       out    2       always INCR
   ``m_axi_awcache``       out    4       always 0011
   ``m_axi_awprot``        out    3       always 000
   ``m_axi_awvalid``       out    1
   ``m_axi_awready``       in     1
   ``m_axi_wdata``         out    512
   ``m_axi_wstrb``         out    64
   ``m_axi_wlast``         out    1
   ``m_axi_wvalid``        out    1
   ``m_axi_wready``        in     1
   ``m_axi_bid``           in     5       ignored
   ``m_axi_bresp``         in     2
   ``m_axi_bvalid``        in     1
   ``m_axi_bready``        out    1
   ``m_axi_arid``          out    5       index of the outstanding-read table
   ``m_axi_araddr``        out    40
   ``m_axi_arlen``         out    8       0 to 15
   ``m_axi_arsize``        out    3       always 6
   ``m_axi_arburst``       out    2       always INCR
   ``m_axi_arcache``       out    4       always 0011
   ``m_axi_arprot``        out    3       always 000
   ``m_axi_arvalid``       out    1
   ``m_axi_arready``       in     1
   ``m_axi_rid``           in     5
   ``m_axi_rdata``         in     512
   ``m_axi_rresp``         in     2
   ``m_axi_rlast``         in     1       ignored, the burst length ends each read
   ``m_axi_rvalid``        in     1
   ``m_axi_rready``        out    1
   ``irq``                 out    1       level, active high, driven by a flip-flop
   ======================  =====  ======  ===============================================

2.1 Memory port rules
---------------------

Every read and write is an INCR burst of full 64-byte beats (AxSIZE = 6) of 1
to 16 beats that does not cross a 4 KB boundary. Read responses may return in
any order across IDs and may interleave beats of different IDs. The block
issues at most 32 reads at once, each with its own ARID. Every write uses AWID
0, so write responses return in order, and at most 16 write bursts wait for
their responses at once. A write's W beats follow its AW in order, and the
block never presents W data before the AW of that burst. Write strobes are all
ones except on the first and last beat of an LLR run and on statistics
records.

3 Reset
=======

``rst_n`` is sampled on the rising edge of ``clk``. At the first edge at
which it is low, every register and every control state takes its reset
value. The outputs ``s_axil_bvalid``, ``s_axil_rvalid``,
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``, ``m_axi_bready`` and
``m_axi_rready`` are gated by ``rst_n`` itself, so they are low in every
cycle in which it is low, and no port accepts a transfer. A reset of one
cycle is enough. In the first cycle after ``rst_n`` rises, the register port
accepts an access, and a doorbell written then is acted on.

``rst_n`` is the ARESETn of both AXI interfaces, so the interconnect and the
memory side are reset with the block. A transaction outstanding when reset is
asserted is abandoned on both sides and no late response belongs to the block
after reset. Memory contents are kept. Job rings, completion ring and all
counters restart from their reset values, so software must program the rings
again after a reset.

4 Registers
===========

The register file occupies 4 KB of the AXI4-Lite space. Every register is 32
bits wide, and the two low address bits are ignored. A read of an address
that is not listed returns zero, and a write to it has no effect. Both
responses are OKAY.

4.1 Access rules
----------------

The register port accepts a write's address and its data apart, in the
same cycle or in any order. ``s_axil_awready`` is high while no address
waits for its data and no write response is owed, and ``s_axil_wready``
while no data waits for its address and no write response is owed. A write
is taken in the cycle of the later of its AW and W handshakes, or of both
when they meet, and it acts on the address and data of those handshakes.
Sections 4.5 to 4.8 count a register write from this cycle. After a write is
taken, no address or data is accepted until its response has been accepted.
``s_axil_bvalid`` rises in the cycle after the write is taken.
``s_axil_arready`` is high while no earlier read waits for its data or for
``s_axil_rready``. The port raises ``s_axil_rvalid`` two cycles after a read
is accepted, and the read returns the register's value in the cycle after
the one in which it was accepted.

The three readys leave registers and are gated by ``rst_n`` alone (section
3), so no input of the register port changes one of its outputs between two
rising edges of ``clk``. Each ready is high in the first cycle after reset
and in the cycle after the response that frees it is accepted, whether or
not a valid is present.

A write changes only the bytes whose strobe is set. Its other effects (the
checks, errors and resets of section 4.8 and the timer restart of section
4.5) take place whatever its strobes, on the value merged from the old and
the written bytes. W1C bits, ``CTRL.PERF_CLEAR`` and ``Rn_ABORT`` act only on
a one in a strobed byte, so a write with the strobe of byte 0 clear never
clears the counters.

Reads have no side effects, except a read of the low half of a 64-bit
counter, which copies the counter's high half into a holding register. The
five counters share this register, and a read of any high half returns it,
so software reads the low half and then the high half of one counter with
no other counter read between them.

Writes and reads are served in the order in which they are taken, a read in
the cycle of its AR handshake. When a write is taken in the cycle in which a
read is accepted, the read returns the register as written. The sequencer's
state (``Rn_HEAD``, ``Rn_ABORT``, ``C_TAIL`` and the BUSY and RINGn_ACTIVE
bits of ``STATUS``) can follow a write one cycle later, so for these a read
accepted in the cycle in which the write is taken may return the value from
before it.

4.2 Register map
----------------

The register map is given in the table below. RW registers read back what
was written to their fields, except the fields whose reads are given with
them. RO registers ignore writes. W1C bits clear where a one is written.
Bits outside the fields of the table read as zero in every register, and
writes and the checks of section 4.8 ignore them. A write of all ones to
``IRQ_TIMER``, for example, reads back 0x00FFFFFF.

.. table:: Register map

   ========  ===============  ======  ===========  ==================================================
   Offset    Name             Access  Reset        Fields
   ========  ===============  ======  ===========  ==================================================
   0x000     ``ID``           RO      0x544D0101   [31:16] CODE, [15:8] MAJOR, [7:0] MINOR
   0x004     ``CTRL``         RW      0            [0] ENABLE, [1] PERF_EN, [2] PERF_CLEAR (reads 0)
   0x008     ``STATUS``       RO      0            [0] BUSY, [1] RING0_ACTIVE, [2] RING1_ACTIVE, [3] CPL_HOLD
   0x00C     ``ERR``          W1C     0            [0] CPL_WRITE, [1] DOORBELL, [2] CONFIG
   0x010     ``IRQ_STATUS``   W1C     0            [0] CPL, [1] ERR (read only)
   0x014     ``IRQ_ENABLE``   RW      0            [0] CPL, [1] ERR
   0x018     ``IRQ_COUNT``    RW      1            [15:0] coalescing threshold
   0x01C     ``IRQ_TIMER``    RW      0            [23:0] coalescing timeout in cycles, 0 disables
   0x040     ``R0_BASE_LO``   RW      0            [31:7] ring 0 base address bits 31:7
   0x044     ``R0_BASE_HI``   RW      0            [7:0] ring 0 base address bits 39:32
   0x048     ``R0_SIZE``      RW      0            [15:0] entries, 0 disables the ring
   0x04C     ``R0_HEAD``      RO      0            [15:0] next descriptor the block reads
   0x050     ``R0_TAIL``      RW      0            [15:0] doorbell, one past the last valid descriptor
   0x054     ``R0_ABORT``     RW      0            [0] ABORT, write 1 to abort, reads 1 until the abort is done
   0x060     ``R1_*``                              ring 1, same layout at 0x060 to 0x074
   0x080     ``C_BASE_LO``    RW      0            [31:6] completion ring base bits 31:6
   0x084     ``C_BASE_HI``    RW      0            [7:0] completion ring base bits 39:32
   0x088     ``C_SIZE``       RW      0            [15:0] entries
   0x08C     ``C_TAIL``       RO      0            [15:0] next entry the block writes
   0x090     ``C_HEAD``       RW      0            [15:0] next entry software reads
   0x100     ``CYCLES_LO``    RO      0            cycles while PERF_EN, bits 31:0
   0x104     ``CYCLES_HI``    RO      0            bits 63:32 (holding register)
   0x108     ``ABUSY_LO``     RO      0            busy lane-cycles of array A
   0x10C     ``ABUSY_HI``     RO      0
   0x110     ``BBUSY_LO``     RO      0            busy lane-cycles of array B
   0x114     ``BBUSY_HI``     RO      0
   0x118     ``MBUSY_LO``     RO      0            busy multiplier-cycles of every unit
   0x11C     ``MBUSY_HI``     RO      0
   0x120     ``TASKS``        RO      0            tasks retired while PERF_EN
   0x124     ``IDBUSY_LO``    RO      0            outstanding-read IDs in use, summed per cycle
   0x128     ``IDBUSY_HI``    RO      0
   0x12C     ``MULTS``        RO      236          number of real multipliers counted in MBUSY
   ========  ===============  ======  ===========  ==================================================

The fields of ``ID`` are listed in the table below. Release 1.1 reads
0x544D0101.

.. table:: Fields of ID

   =======  ==========  =======  =============================
   Bits     Field       Value    Meaning
   =======  ==========  =======  =============================
   [31:16]  CODE        0x544D   block code of Thyme-MMSE
   [15:8]   MAJOR       1        major release
   [7:0]    MINOR       1        minor release
   =======  ==========  =======  =============================

``STATUS.BUSY`` is set while a descriptor is being read or any job context
holds a job. A descriptor is being read from the start of its read in the
block, which can precede its AR at the port. ``STATUS.CPL_HOLD`` is a copy
of ``ERR.CPL_WRITE`` (section 4.4). ``IRQ_STATUS.ERR`` is the OR of the bits
of ``ERR``, and writes to it have no effect.

4.3 Job rings
-------------

A job ring is a circular array of ``SIZE`` descriptors of 128 bytes at
``BASE``, which must be 128-byte aligned. Software writes descriptors at
``TAIL`` and then writes the new ``TAIL``. The block reads descriptors at
``HEAD`` while ``HEAD`` differs from ``TAIL``, ``CTRL.ENABLE`` is set,
``SIZE`` is not zero, no abort of the ring is in progress and the ring has a
free job context. Each ring has two job contexts, so two jobs of a ring can be
in the pipeline at once. One descriptor is read at a time. ``HEAD`` advances
by one, wrapping to 0 at ``SIZE``, when the descriptor's read data has been
received, so software may then reuse the slot. The ring is full for software
when ``TAIL + 1`` equals ``HEAD`` modulo ``SIZE``.

A ring is active from the first doorbell that leaves ``HEAD`` and ``TAIL``
different until ``HEAD`` equals ``TAIL`` and all of its jobs have their
completion entries written. Without an abort, it becomes idle in cycle n + 2
after the write response of its last entry in cycle n, when ``C_TAIL``
moves. A write of its ``BASE`` or ``SIZE``, or of those of the completion
ring, taken from that cycle on finds it idle. An abort write taken from cycle
n + 1 on has no effect, and one taken in cycle n starts an abort that
completes no entry. A ring is also active while its abort is in progress,
and section 4.6 gives the cycle in which the abort is done.

4.4 Completion ring
-------------------

The completion ring is a circular array of ``C_SIZE`` entries of 64 bytes at
``C_BASE``, which must be 64-byte aligned. The block writes one entry per job
at ``C_TAIL`` and advances ``C_TAIL`` when the entry's write response is OKAY.
An entry is written only after every write of its job has received its
response, so the job's LLRs or weights, statistics records and
matched-filter store are in memory before its entry. ``C_SIZE`` must be at least 2, and a doorbell
is refused while it is below 2, so it must be programmed before the first
doorbell. Software reads entries at ``C_HEAD`` and writes the new
``C_HEAD``. The ring is full for the block when
``C_TAIL + 1`` equals ``C_HEAD`` modulo ``C_SIZE``. A full ring stalls
retirement, and the pipeline backs up behind it. The number of unacknowledged
completions is ``C_TAIL - C_HEAD`` modulo ``C_SIZE``. Software must move
``C_HEAD`` forward only, by at most the number of unacknowledged completions.
Any other ``C_HEAD`` gives undefined interrupts and can let the block
overwrite entries that software has not read.

Entries of one job ring are written in that ring's descriptor order. Entries
of the two rings interleave in the completion ring in the order their jobs
complete.

A completion write answered with any response other than OKAY sets
``ERR.CPL_WRITE`` and ``STATUS.CPL_HOLD``. ``C_TAIL`` does not advance, and
no further completion entry is written until software clears
``ERR.CPL_WRITE``. The same entry is then written again at the same
``C_TAIL``. A completion write carries no job context, so its failure never
marks a job.

4.5 Interrupt
-------------

``irq`` is high while any bit of ``IRQ_STATUS`` and ``IRQ_ENABLE`` are both
set. ``IRQ_STATUS.ERR`` follows ``ERR`` (section 4.2).

``IRQ_STATUS.CPL`` is set by a threshold test that passes or by an expiry of
the coalescing timer. A threshold test is made for every completion and for
every write to ``IRQ_COUNT``, whatever its strobes. It passes when the number
of unacknowledged completions is at or above ``IRQ_COUNT`` (a value of 0 acts
as 1). The test of a completion counts that completion, and the test of a
write uses the written value, so lowering ``IRQ_COUNT`` to or below the
number of unacknowledged completions sets ``IRQ_STATUS.CPL``, while raising
it above that number sets nothing until a later completion reaches it.

The timer holds a count of cycles. The count starts from zero when the number
of unacknowledged completions leaves zero and on every write to ``C_HEAD``
that is not refused, grows by one in every later cycle and stops at
2^24 - 1. The timer expires in the first cycle in which ``IRQ_TIMER`` is not
zero, a completion is unacknowledged and the count is at or above
``IRQ_TIMER``. It expires at most once between two starts. A written
``IRQ_TIMER`` is compared from the cycle after the write, so a value at or
below the running count makes the timer expire in that cycle, a higher value
moves the expiry to the cycle in which the count reaches it, and a value of
0 stops any further expiry.

A write of one to ``IRQ_STATUS.CPL`` clears it, and it is set again in a
later cycle only by a new threshold test that passes or by a new timer
expiry.

The cycles of these events are given in the table below. Each is counted
from the cycle of a handshake at the ports (the cycle in which a register
write is taken, section 4.1, and BVALID and BREADY for a completion entry's
write response). Where the event
sets ``IRQ_STATUS.CPL``, ``irq`` rises in the given cycle if
``IRQ_ENABLE.CPL`` is set and ``IRQ_STATUS.CPL`` was clear. With
``IRQ_TIMER`` at T and no later write, ``irq`` therefore rises T + 5 cycles
after the write response that starts the timer, or T + 3 cycles after the
``C_HEAD`` write that starts it.

.. table:: Interrupt timing, in cycles after the handshake in cycle n

   ======================================================  =======================================  =====
   Handshake in cycle n                                    Effect                                   Cycle
   ======================================================  =======================================  =====
   write response of a completion entry, OKAY              ``C_TAIL`` takes its new value           n + 2
   write response of a completion entry, OKAY              threshold test passes, ``irq`` rises     n + 3
   write response of a completion entry, not OKAY          ``ERR.CPL_WRITE`` and                    n + 2
                                                           ``STATUS.CPL_HOLD`` set
   write response of an entry, none unacknowledged before  timer count is zero                      n + 4
   ``C_HEAD`` write, not refused                           ``C_HEAD`` takes its new value           n + 1
   ``C_HEAD`` write, not refused                           timer count is zero                      n + 2
   ``IRQ_COUNT`` write                                     threshold test passes, ``irq`` rises     n + 2
   ``IRQ_TIMER`` write                                     first comparison with the new value      n + 1
   ``IRQ_TIMER`` write at or below the count               timer expires                            n + 1
   (timer expiry in cycle n)                               ``irq`` rises                            n + 1
   ``IRQ_STATUS`` write of one to CPL                      ``IRQ_STATUS.CPL`` clear, ``irq`` falls  n + 1
   ======================================================  =======================================  =====

The threshold test of a completion reads ``C_TAIL``, ``C_HEAD`` and
``IRQ_COUNT`` of cycle n + 2, and that of an ``IRQ_COUNT`` write reads them
in cycle n + 1. A completion starts the timer when no completion was
unacknowledged in cycle n + 1. The expiry test of cycle m counts the
completions that were unacknowledged in cycle m - 2.

4.6 Abort
---------

A write of one to ``Rn_ABORT`` aborts ring n while the ring is active and no
abort of it is in progress. The block captures ``Rn_TAIL`` at that write and
stops issuing the ring's tasks. Tasks already issued run to completion, so
their writes stay inside their buffers, and the ring's reads drain. The
ring's active jobs then complete with status ABORTED and the number of tasks
that completed. A job whose completion entry the block has begun to write by
the cycle after the abort write keeps its own status and task count. The
abort write is the cycle in which the write is taken (section 4.1). An entry is begun in the
first cycle in which ``m_axi_awvalid`` is high with the entry's address, and
an entry written again after a failed completion write (section 4.4) counts
from its first write. The entry of a captured job that is begun two or more
cycles after the abort write therefore reads ABORTED. A descriptor read that
the block has begun by the cycle of the abort write still completes, and its
AR can reach the port after the write. Its job completes with status ABORTED
and a task count of zero, and its entry carries the descriptor's TAG, or zero
when the read failed (section 7). The remaining descriptors up to the
captured tail complete with status ABORTED and a task count of zero without
being read, and ``HEAD`` advances over them. ``Rn_ABORT`` reads one until
the abort is done, in cycle n + 3 after the write response of the last of
these entries in cycle n. When no descriptor is left to complete in this
way, the abort is done in cycle n + 4 after the write response of the entry
of the ring's last job. No other descriptor of the ring is read until the
abort is done, and descriptors written beyond the captured tail then run
normally. The other ring is not affected.

4.7 Performance counters
------------------------

The counters count while ``CTRL.PERF_EN`` is set, and ``CYCLES`` adds one in
every such cycle. A write of one to ``CTRL.PERF_CLEAR`` with the strobe of
byte 0 set zeroes the counters and ``TASKS``. They read zero in the second
cycle after the write is taken (section 4.1) and count from that cycle on.
``PERF_CLEAR`` always reads zero, and a write with the strobe of byte 0
clear leaves the counters running (section 4.1). ``MBUSY`` adds, each
cycle, the number of real multipliers of the whole block that did useful
work in that cycle. ``MULTS`` gives the number of real multipliers that it
counts, 96 in each array, 16 in the mapper, 20 in the LDL unit and 8 in
the demapper. A product formed from several partial products counts as one
multiplier.
Combined multiplier utilization is ``MBUSY / (MULTS x CYCLES)``. ``ABUSY``
and ``BBUSY`` add the number of busy complex MAC lanes of each array, so
lane utilization is ``ABUSY / (32 x CYCLES)``.
``IDBUSY`` adds, each cycle, the number of read IDs in use. An ID is in
use from the first cycle of its ``m_axi_arvalid`` to the cycle after the
last R beat of its burst, so a wait for ``m_axi_arready`` counts.

4.8 Accesses that meet
----------------------

The outcome of every access that can meet another on one register or
resource is listed in the table below.

.. table:: Outcome of meeting accesses

   ===============================================================  ==============================================================
   Case                                                             Outcome
   ===============================================================  ==============================================================
   ``Rn_TAIL`` written with a value not below ``Rn_SIZE``           ignored, ``ERR.DOORBELL`` set
   ``Rn_TAIL`` written while ``C_SIZE`` is below 2                  ignored, ``ERR.DOORBELL`` set
   ``C_SIZE`` written with a value below 2                          ignored, ``ERR.CONFIG`` set
   ``Rn_BASE_*`` or ``Rn_SIZE`` written while the ring is active    ignored, ``ERR.CONFIG`` set
   ``Rn_SIZE`` written while the ring is idle                       ``Rn_HEAD`` and ``Rn_TAIL`` reset to 0, nothing is fetched
   ``C_BASE_*`` or ``C_SIZE`` written while either ring is active   ignored, ``ERR.CONFIG`` set
   ``C_SIZE`` written while both rings are idle                     ``C_HEAD`` and ``C_TAIL`` reset to 0
   ``C_HEAD`` written with a value not below ``C_SIZE``             ignored, ``ERR.CONFIG`` set, and the timer does not restart
   ``C_HEAD`` written in the first cycle of a new ``C_TAIL``        both take effect. The full and threshold tests of that cycle
                                                                    use the old ``C_HEAD``
   doorbell during an abort of the same ring                        ``Rn_TAIL`` updated. Descriptors beyond the captured tail wait
                                                                    for the abort to finish and then run normally
   ``Rn_ABORT`` written while the ring is idle                      no effect
   ``Rn_ABORT`` written during that ring's abort                    no effect
   ``Rn_ABORT`` written while an entry of the ring is written       that job keeps its own status, as does a job whose entry is
                                                                    begun in the cycle after the abort write (section 4.6)
   ``CTRL.ENABLE`` cleared while jobs run                           no new descriptor read starts. A read begun by the cycle
                                                                    of the write completes, and its AR can reach the port
                                                                    after the write. Every job read runs to completion
   ``CTRL.ENABLE`` cleared during an abort                          the abort completes
   both rings ready to read a descriptor                            the ring that did not read the last descriptor goes first
   entries of both rings ready to be written                        the ring that did not write the last entry goes first
   ``ERR.CPL_WRITE`` cleared by a write taken in cycle n + 1        the set wins. Cycle n is that of the failed completion
                                                                    response (section 4.5)
   ``IRQ_STATUS.CPL`` cleared in the cycle it is set again          the set wins
   ``IRQ_COUNT`` written while completions are unacknowledged       threshold test with the new value, ``IRQ_STATUS.CPL`` set if
                                                                    the count is at or above it (section 4.5)
   ``IRQ_TIMER`` written while the timer runs                       the new value is compared from the next cycle. A value at or
                                                                    below the count expires the timer then, unless it has
                                                                    expired since its start (section 4.5)
   ``C_HEAD`` written in the cycle before the timer expires         the expiry takes place, also when the write acknowledges
                                                                    every completion, and the count starts from zero in the
                                                                    cycle after it
   a write taken in the cycle in which a read is accepted           section 4.1
   reset in the middle of any of the above                          section 3
   ===============================================================  ==============================================================

5 Descriptor
============

A descriptor is 128 bytes, read as two beats. Its 32-bit words are little
endian and laid out as in the table below. Bits outside the fields of the
table are ignored.

.. table:: Descriptor words

   ========  ======================================================================
   Word      Fields
   ========  ======================================================================
   0         [31:0] TAG, copied to the completion entry
   1         [0] PASS (0 first pass, 1 feedback), [1] IRC (section 5.2),
             [2] PREC (precoder job, section 5.3), [3] NORM (0 per layer, 1
             total, read only with PREC), [7:4] NL (1 to 8), [10:8] NRANGES
             minus one (0 to 7), [31:16] VAR_FLOOR, the variance floor as
             u2.14
   2         [15:0] QM codes, 2 bits per layer, layer l at [2l+1:2l]: 0 QPSK,
             1 16-QAM, 2 64-QAM, 3 256-QAM. Codes of layers at or above NL are
             ignored
   3         [13:0] DMRS symbol mask, [19:16] first symbol of the window,
             [23:20] last symbol of the window
   4 to 11   PRB range r: [8:0] first PRB, [24:16] last PRB (inclusive).
             Ranges at or above NRANGES are ignored
   12 to 29  six buffers of three words each, in the order Y, CHAN, MF, PRIOR,
             LLR, STAT: base bits 31:0, base bits 39:32 in [7:0], size in bytes
   30, 31    reserved, ignored
   ========  ======================================================================

5.1 Descriptor checks
---------------------

The block checks every descriptor before it issues any task of the job. A
descriptor fails when any of these holds:

* NL is 0 or above 8;
* a PRB range has its last PRB below its first, or its last PRB above 272;
* a PRB range starts at or below the last PRB of the range before it;
* the window's last symbol is below its first or above 13;
* the DMRS mask is zero, has more than four runs of consecutive ones, or
  leaves no data symbol in the window;
* the window holds more than 12 data symbols;
* a buffer base used by the pass is not 64-byte aligned;
* a buffer used by the pass is smaller than the job needs (section 6);
* the pass is feedback and VAR_FLOOR is zero;
* PREC is set together with IRC or PASS.

The window and DMRS checks do not apply to a precoder job (section 5.3).

A failed job completes with status DESC_ERR and makes no memory access other
than its descriptor read and its completion write. The buffers that each pass
uses are listed in the table below. The base and size of a buffer that the
pass does not use are ignored and not checked.

.. table:: Buffers used by each pass

   =====================  =========================
   Pass                   Buffers
   =====================  =========================
   first pass             Y, CHAN, MF, LLR, STAT
   feedback pass          CHAN, MF, PRIOR, LLR, STAT
   IRC first pass         Y, CHAN, MF, LLR, STAT
   IRC feedback pass      MF, PRIOR, LLR, STAT
   precoder job           CHAN, LLR (weights), STAT
   =====================  =========================

The sizes that an IRC job needs follow from the strides of section 6.2, and
those of a precoder job are given in section 5.3.

5.2 Interference rejection combining
------------------------------------

A job with IRC set is detected in the whitened domain. For each segment the
channel record carries, besides H, the 16 by 16 covariance R of interference
plus noise, which takes the place of N0 I. The block factors R, forms
X = R^-1 H and T_w = H^H X, filters every RE with X^H in place of H^H, and
then detects with T_w and unit noise as it detects with T and N0 otherwise.
The arithmetic chapter, section 10, gives the operations.

The IRC first pass writes, beside each segment's matched-filter data, the
segment's whitened Gram record (section 6.2). The IRC feedback pass reads
that record in place of the channel record, so it reads no CHAN buffer. A
feedback job must therefore use the IRC setting of the first pass that wrote
its MF buffer. The block cannot check this, and a feedback job whose IRC bit
differs from that of the first pass gives undefined LLRs and statistics,
although its writes stay inside its buffers. It must also use the NL of
that first pass, because the record holds the whitened Gram matrix of the
first pass's layers and the feedback pass reads its first NL rows. A
feedback pass ignores the entries of layers at or above its NL, bytes 296
to 383 and every bit of the record outside the fields of section 6.2.

A segment whose covariance factorization has a pivot below the threshold of
the arithmetic chapter, section 10, is flagged with the covariance as its
cause. It writes zero LLRs as any flagged segment does, and its feedback
task is flagged with the same cause (section 6.3).

The covariance factorization takes one interval of the LDL unit per segment,
whatever NL or the RE count, and that interval is limited to 250 cycles
(LDL chapter, section 5.3). An IRC first pass therefore holds the slot's
rate for up to 786 segments per slot, which is more than two DMRS occasions
over 273 PRBs. A job with more segments runs correctly at a lower rate.

Beside an IRC first pass of 8 layers of 256-QAM over all 273 PRBs and two
DMRS occasions, a slot holds an IRC feedback job of the previous slot of up
to 36 PRBs (13.2% of the slot, 5,184 REs). Both descriptors are placed
before the first doorbell, and the two doorbells are written back to back.
At 36 PRBs the last completion came at most 191,299 cycles after the first
doorbell, 5,309 cycles inside the slot, on 12 seeds of the memory model
(``make irc-slot-share``). The 5,000 cycles kept in hand are left for memory
systems whose stalls and response order differ from the model's, which the
sweep does not vary. The memory model returns the first beat of each
read burst 600 to 664 cycles after it accepts the address, with bursts out
of order and the beats of different IDs interleaved. It returns each write
response 6 to 9 cycles after the last W beat of its burst, in the order of
the bursts. In every cycle in which a channel is free to move, each of AR,
R, AW, W and B starts a stall of 1 to 4 cycles with a chance of 5%. The
model accepts up to 64 read bursts and 8 write bursts at once.

5.3 Precoder jobs
-----------------

A job with PREC set computes regularized zero-forcing weights for the
downlink from the channel records of the uplink. For each PRB r of its
ranges it reads the channel record of occasion 0 at CHAN base + 576 r and
takes from it S, the 16 by NL matrix whose column l is column l of H in the
record, and lambda, the value of the N0 field in the same units. It forms

   A = S^H S + lambda I,   W = conj(S A^-1)

with the arithmetic of the first pass and no explicit inverse (arithmetic
chapter, section 11). Row m of W holds the weights of antenna m for every
layer, and lambda = 0 gives zero-forcing weights. W is normalized before it
is written. With NORM clear every column of W has unit norm. With NORM set
W is scaled so that the squared magnitudes of its 16 NL entries sum to NL,
which keeps the relative powers of the layers.

A precoder job has one task per PRB of its ranges, in range order. Each task
writes 64 NL bytes of weights to the LLR buffer (section 6.5) and one
statistics record (section 6.3), and the job writes one completion entry
(section 6.4). The job reads only its descriptor and the first 64 (NL + 1)
bytes of each record. The Y, MF and PRIOR buffers, the QM codes, the DMRS
mask, the symbol window and VAR_FLOOR are ignored and not checked, so a
precoder job with a zero DMRS mask or a reversed window runs.

The buffers of a precoder job and the sizes that the checks of section 5.1
require are listed in the table below. RMAX is the last PRB of the last
range and NT the number of PRBs of the ranges. Each base must be 64-byte
aligned.

.. table:: Buffers of a precoder job

   ======  ============================================  ======================
   Buffer  Use                                           Size required
   ======  ============================================  ======================
   CHAN    records of occasion 0 at the stride of 576,   576 RMAX + 64 (NL + 1)
           the first 64 (NL + 1) bytes of each
   LLR     weights, 64 NL bytes per task                 64 NL NT
   STAT    one 32-byte record per task                   32 NT
   ======  ============================================  ======================

A precoder job fails its descriptor check when PREC is set with IRC or PASS,
when NL or a PRB range fails a check of section 5.1, or when one of these
buffers is misaligned or smaller than the table requires.

A PRB is flagged in three cases:

* a pivot of A falls below the threshold, as for a segment;
* the squared norm of a column of conj(S A^-1) falls below the zero-norm
  threshold of the arithmetic chapter, section 11, as it does for a zero
  channel column;
* a beat of its channel record failed (section 7).

A flagged PRB writes zero weights, and its statistics record gives the cause.
With lambda = 0 a rank-deficient S flags its PRB. With two identical channel
columns the PRB is never flagged when lambda is at or above 2^-7 times the
largest diagonal entry of S^H S, and always flagged when lambda is at or
below 2^-11 times the diagonal entry of the pair. Between the two bounds
either outcome is correct.

The throughput targets of precoder jobs are listed in the table below. They
apply to runs against the memory model of the reference slot and count from
the first doorbell to the last completion entry, with every job placed at
cycle 0.

.. table:: Throughput targets of precoder jobs

   ====================================================================  ==============
   Jobs                                                                  Target
   ====================================================================  ==============
   a precoder job of 273 PRBs at NL = 8, alone                           49,152 cycles
   the first-pass job of the reference slot in ring 0 and a precoder     196,608 cycles
   job of 136 PRBs at NL = 8 in ring 1
   ====================================================================  ==============

Beside the first pass of the reference slot, a precoder job at NL = 8 over
the whole band of 273 PRBs fits within the slot. Its last completion came at
189,226 cycles at the worst of the memory model's seeds 1, 2 and 3, at 600
cycles of read latency (``make prec-slot-share``), so the slot holds every
precoder job that a descriptor can describe beside that first pass.

A precoder job of 273 PRBs at NL = 8 reads 157 KB of channel records and
writes 140 KB of weights and 8.7 KB of statistics records.

6 Data in memory
================

Every multi-byte field is little endian. One complex value is 32 bits with
the in-phase part in bits 15:0 and the quadrature part in bits 31:16, each a
signed integer.

6.1 Occasions, segments and tasks
---------------------------------

A run of consecutive ones in the DMRS mask is one occasion, numbered from 0
in symbol order over symbols 0 to 13. Every non-DMRS symbol of the slot is
served by the nearest occasion, measured from the occasion's nearest DMRS
symbol. A tie goes to the earlier occasion. This assignment depends on the
mask alone, never on the window. The rank of a data symbol is its index among
the non-DMRS symbols of the slot that its occasion serves, counted from 0 in
symbol order.

The data symbols of a job are the non-DMRS symbols in its window. A segment
is one PRB of one occasion. A task is the part of a segment inside the
window: the PRB's 12 subcarriers on each of the job's data symbols that the
occasion serves. A task's REs are ordered by symbol, then subcarrier. Tasks
are issued occasion-major, then by PRB range in descriptor order, then by
PRB. An occasion that serves no data symbol of the window has no tasks.

6.2 Buffers
-----------

The table below gives each buffer's layout and the size that the checks of
section 5.1 require. In it, o is the occasion, r the PRB, s the symbol, k the
subcarrier (0 to 3,275), q the rank and NT the job's task count.

.. table:: Buffer layouts

   ==========  ============================================================  ==================================
   Buffer      Layout                                                        Size required
   ==========  ============================================================  ==================================
   Y           RE (s, k) at base + (3276 s + k) x 64. Stream n at bytes      one past the last RE read
               4n to 4n + 3
   CHAN        segment (o, r) at base + (273 o + r) x 576. Bytes 0 to 3:     one past the last byte read
               N0 mantissa in [15:0] and exponent in [20:16], other
               bits of beat 0 ignored. Column l of H at base + 64 (l +
               1), stream n at bytes 4n to 4n + 3. Only the first 64
               (NL + 1) bytes are read. In IRC mode the stride is 1,152
               and bytes 576 to 1,151 hold R (table below)
   MF          segment (o, r) at base + (273 o + r) x 4992, RE of rank q     one past the last byte written or read
               and subcarrier c (0 to 11) at + (12 q + c) x 32, layer l
               at bytes 4l to 4l + 3 of it. Layers at or above NL are
               written as zero. In IRC mode the stride is 5,376 and
               bytes 4,992 to 5,375 hold the whitened Gram record
               (table below)
   PRIOR       same layout as the job's own LLR buffer                       the job's LLR byte count
   LLR         per task in issue order, per RE in order, per layer in        the job's LLR byte count
               index order, Qm bytes of that layer, no padding. The
               weights of a precoder job (section 6.5)
   STAT        one 32-byte record per task in issue order                    32 NT
   ==========  ============================================================  ==================================

N0 is the noise variance per receive stream in units of the square of the
sample LSB, mantissa times two to the exponent. H and y share one scale, so
y = H x + n with unit-energy symbols x. In IRC mode the N0 field is ignored.

In IRC mode bytes 576 to 1,151 of a channel record hold the upper triangle
of R, laid out as in the table below. R is Hermitian and in units of the
square of the sample LSB, each entry times two to the record's exponent
e_R. The IRC first pass reads all nine beats of this half, whatever NL.

.. table:: Covariance half of an IRC channel record

   ================  ==============================================================
   Bytes             Contents
   ================  ==============================================================
   576 + 4n          entry n of the upper triangle of R, row-major: n runs over
                     (0, 0), (0, 1) to (0, 15), (1, 1) to (15, 15), 136 entries.
                     In-phase in [15:0] and quadrature in [31:16], each signed.
                     The quadrature of a diagonal entry is ignored
   1,120 to 1,123    [4:0] e_R (0 to 31), other bits ignored
   1,124 to 1,151    ignored
   ================  ==============================================================

In IRC mode bytes 4,992 to 5,375 of a matched-filter segment hold its
whitened Gram record, laid out as in the table below. The IRC first pass
writes it when the segment's matched-filter data are written, and the IRC
feedback pass reads it. The matched-filter data of an IRC segment are G y =
X^H y per RE, scaled by the record's block exponent. T~_w and N0~_w are the
normalized T_w and unit noise in the formats of the arithmetic chapter,
section 3.

.. table:: Whitened Gram record

   ================  ==============================================================
   Bytes             Contents
   ================  ==============================================================
   8m to 8m + 7      entry m of the upper triangle of T~_w, row-major over the 8
                     by 8 triangle (m = 0 to 35). The in-phase part in bytes 8m
                     to 8m + 3 and the quadrature part in bytes 8m + 4 to 8m + 7,
                     each s1.22 sign-extended to 32 bits. Entries of layers at
                     or above NL are zero
   288 to 291        [23:0] N0~_w (u1.22), other bits zero
   292 to 295        [5:0] block exponent, [8] COV_FLAG, other bits zero
   296 to 383        zero
   ================  ==============================================================

The Gray mapping of bits to the in-phase and quadrature levels of each
modulation is that of 3GPP TS 38.211, section 5.1. Within a layer's Qm bytes
the LLR of bit b(i) is byte i. An LLR is 8-bit two's complement with an LSB
of 1/4, positive for bit 0, saturated to -127 to +127. The value -128 is
never written.

6.3 Statistics record
---------------------

Each task writes one 32-byte record, laid out as in the table below.

.. table:: Statistics record words

   ======  ===================================================================
   Word    Fields
   ======  ===================================================================
   0       [8:0] PRB, [10:9] occasion, [11] FLAGGED, [12] READ_ERR, [13]
           COV_FLAG, [14] ZNORM, [23:16] RE count, [29:24] block exponent
   1       [15:0] LLR saturations, [31:16] H^H y saturations
   2 to 5  SINR of layer l in dB as s7.8 in the 16 bits at byte 2l from word
           2. Zero for layers at or above NL and for a flagged segment,
           -128 dB (0x8000) for a layer whose bias term was clamped
   6, 7    zero
   ======  ===================================================================

COV_FLAG is set, together with FLAGGED, when the segment was flagged by its
covariance (section 5.2). FLAGGED alone means a pivot of A below the
threshold. A non-IRC segment never sets COV_FLAG. In IRC mode the block
exponent is that of the whitened Gram record, and bits [31:16] of word 1
count the saturations of Whiten (arithmetic chapter, section 10) and of G y.
A feedback task, IRC or not, reads its matched-filter data from the store
and writes zero in bits [31:16] of word 1.

A task of a precoder job fills the record as listed in the table below. A
detector task writes ZNORM as zero.

.. table:: Statistics record of a precoder task

   ==========  ================================================================
   Field       Contents
   ==========  ================================================================
   PRB         the task's PRB
   occasion    0
   FLAGGED     the PRB is flagged (section 5.3)
   READ_ERR    a beat of the PRB's channel record failed. FLAGGED is set too
   COV_FLAG    0
   ZNORM       the PRB is flagged by the zero-norm threshold, with FLAGGED. It
               is clear when a pivot or a read error flagged the PRB
   RE count    16
   block       that of the Gram of the record as read, as for a first pass of
   exponent    the same record
   word 1      [15:0] weight saturations of the PRB, [31:16] zero
   words 2     power of column l of conj(S A^-1) before normalization, 10
   to 5        log10 of its squared norm with S in units of the sample LSB, as
               s7.8 in the field of the SINR of layer l. Zero for layers at or
               above NL
   ==========  ================================================================

A flagged PRB writes zero weight saturations and zero column powers.
FLAGGED alone, without READ_ERR and ZNORM, means a pivot below the
threshold.

6.4 Completion entry
--------------------

Each job writes one 64-byte entry, laid out as in the table below.

.. table:: Completion entry words

   ========  ==================================================================
   Word      Fields
   ========  ==================================================================
   0         [31:0] TAG
   1         [15:0] descriptor index, [16] ring, [26:24] STATUS
   2         [15:0] tasks completed, [31:16] flagged segments
   3         [31:0] LLR saturations
   4         [31:0] H^H y saturations
   5 to 8    mean SINR of layer l over the job's unflagged segments in dB as
             s7.8, 16 bits at byte 2l from word 5, rounded half up as the
             packer chapter gives in section 4.2, and zero when every
             segment is flagged
   9         [15:0] segments flagged by their covariance (counted in word 2
             too)
   10 to 15  zero
   ========  ==================================================================

STATUS is 0 DONE, 1 ABORTED, 2 DESC_ERR, 3 FETCH_ERR (descriptor read
failed), 4 READ_ERR, 5 WRITE_ERR. When several apply, the lowest code above
DONE wins.

The entry of a precoder job differs in the words of the table below. Its
other words are as above.

.. table:: Completion entry words of a precoder job

   ========  ==================================================================
   Word      Fields
   ========  ==================================================================
   2         [15:0] tasks completed, [31:16] flagged PRBs
   3         [31:0] weight saturations, the sum of those of its records
   4         zero
   5 to 8    mean column power of layer l over the job's unflagged PRBs, in
             the format and with the rounding of the mean SINR, and zero when
             every PRB is flagged
   9         zero
   ========  ==================================================================

6.5 Precoder weights
--------------------

A precoder job writes its weights to its LLR buffer per task in issue order,
then per antenna m from 0 to 15, then per layer in index order, 4 bytes each
with no padding. The weight of antenna m and layer l of the task with index
SEQ in its job therefore lies at LLR base + 64 NL SEQ + 4 (NL m + l). Every
task's weights fill whole beats, so each beat is written with all strobes
set. The weight format is given in the table below.

.. table:: Weight format

   ===========  ================================================================
   Item         Format
   ===========  ================================================================
   bits 15:0    in-phase part, s1.14 (one is 16,384), range -2 to 2 - 2^-14
   bits 31:16   quadrature part, in the same format
   rounding     each part of each weight rounded and then saturated to the
                range (arithmetic chapter, section 11)
   saturations  a part that saturates counts once in word 1 of the record
   ===========  ================================================================

A column under total normalization can exceed unit norm, which the range of
+/-2 allows for. A flagged PRB writes all 64 NL bytes as zero.

7 Errors
========

A read response other than OKAY replaces the beat's data with zero. The task
that used the beat writes its LLRs as computed from the zeroed data, and its
job completes with READ_ERR. The task's statistics record sets READ_ERR when
the failed beat belongs to the task's channel record (in IRC mode also its
covariance half or, on the feedback pass, its whitened Gram record), samples
or first priors read. A failed beat of the covariance half zeroes R, so the
segment is flagged with the covariance as its cause. A failed beat of a
whitened Gram record zeroes the record, so N0~_w and T~_w are zero and the
segment is flagged by its pivots. A failure of the second priors read or of
the matched-filter read marks the job alone. A feedback task reads each of
its prior beats twice, once for the segment variance (the first priors read)
and once for the mean symbols and the demapper (the second). The two reads
of a beat may reach the port in either order, so when only one of them
fails, the record's READ_ERR may be set or clear, and the job completes with
READ_ERR either way. A write response other than OKAY marks the job of the
burst with WRITE_ERR, and the bytes of that burst in memory are undefined. A
job that sees an error issues no further tasks, its issued tasks drain, and
it completes with the error status and the number of tasks that completed.

Every write address is checked against its job's buffer before issue. A
write that would leave its buffer is dropped and its job completes with
WRITE_ERR. A completion entry outside the completion ring is dropped too,
and counts as a failed completion write (section 4.4). The checks of section
5.1 and the ring registers make both impossible for a well-formed
descriptor, so the drop is a last guard.

A failed beat of a precoder job's channel record is zeroed as any other, and
the task is flagged, writes zero weights and sets READ_ERR in its record,
whichever beat failed. A failed N0 beat alone would otherwise give lambda =
0 and weights that look valid. The job completes with READ_ERR as above.
Note that a record of a 4 KB-aligned CHAN buffer can be read in two bursts,
such as that of PRB 7, whose N0 beat at byte 4,032 is a burst of its own,
and either burst can fail alone. Writes, aborts and resets treat precoder
jobs as any other (sections 3 and 4.6 and the paragraph below).

A failed descriptor read completes the job with FETCH_ERR, a task count of
zero and a TAG of zero, because the descriptor is unknown. A descriptor that
an abort completes without reading it also has a TAG of zero.

8 Ordering between jobs
=======================

The block does not order jobs of different rings against each other. A
feedback job reads the matched-filter store and the priors that earlier jobs
wrote, so software rings its doorbell only after the completion entries of
those jobs have been written. Jobs of one ring run in ring order, but a job
may start reading while its predecessor still writes, so the same rule holds
within a ring for a job that reads what its predecessor writes.

Within the block, reads are not ordered against writes, and writes of
different kinds (matched-filter store, LLRs, statistics records and
completion entries) are not ordered against each other. The one exception
is that a job's completion entry follows every write of the job (section
4.4). Buffers are not checked for overlap, and buffers in use at the same
time that overlap give undefined results.

Precoder jobs may sit in either ring, between first-pass, feedback and IRC
jobs, and follow the rules above. Their tasks are issued and retired in the
pipeline among those of the other ring's jobs, and their completion entries
are written in ring order as for any job. The cases where a precoder job
meets another job are listed in the table below.

.. table:: Precoder jobs beside other jobs

   ================================================================  ================================================
   Case                                                              Outcome
   ================================================================  ================================================
   a precoder job and a detector job, in the same or the other       both read the records, in any order, and each
   ring, read the same channel records                               gets the same result as alone
   precoder jobs and detector jobs of both rings in the pipeline     each job's weights, LLRs, records and entry are
   at once                                                           those it gives alone. The order of tasks between
                                                                     the rings is free
   a precoder job's weight or STAT buffer overlaps a buffer that     undefined contents, as for any overlap
   another job in flight reads or writes
   a job reads weights that a precoder job writes                    software rings its doorbell after that precoder
                                                                     job's completion entry, as for priors
   an abort of the ring while a precoder job runs                    section 4.6. Its issued tasks write their weights
                                                                     and records in full
   a reset while precoder tasks are in flight                        section 3
   ================================================================  ================================================
