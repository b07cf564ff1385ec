==========================================
hdo_comb soft-combining buffer: interface
==========================================

1 Design
========

hdo_comb is a soft-combining buffer for short packets that are sent more than
once. It sits on the soft-value stream in front of either decoder of the
family (hdo_top or hdo_grand_top). Each copy of a packet passes through the
block, which adds it to the soft values stored for the earlier copies of the
same packet and forwards the sum, scaled back to 6 bits, in the decoders' lane
format. The job word of the decoder is carried through unchanged.

Stored soft values are compressed to 4 bits by a quantizer table held in
registers. The buffer has 16 entries, one for each process, and an entry holds
a packet of up to 32 beats (256 soft values). The block streams one beat a
cycle and never holds a whole packet. It has one clock (``clk``, 600 MHz) and
one asynchronous active-low reset (``rst_n``).

This document specifies what is seen at the ports and registers. The units and
the pipeline are described in the hdo_comb design document.

2 Ports
=======

The ports are listed in the following table. Both streams are AXI4-Stream and
the register port is APB4, all on ``clk``.

=================  =====  =====  ==============================================
Port               Dir    Width  Description
=================  =====  =====  ==============================================
clk                in     1      Clock, 600 MHz
rst_n              in     1      Asynchronous reset, active low
s_axis_tvalid      in     1      Input beat valid
s_axis_tready      out    1      Input beat ready
s_axis_tdata       in     64     Eight lanes of 8 bits
s_axis_tlast       in     1      Last beat of a frame
s_axis_tuser       in     35     Start of frame, decoder job word, block fields
m_axis_tvalid      out    1      Output beat valid
m_axis_tready      in     1      Output beat ready
m_axis_tdata       out    64     Eight lanes of 8 bits
m_axis_tlast       out    1      Copy of the input TLAST
m_axis_tuser       out    22     Copy of input tuser[21:0]
psel               in     1      APB select
penable            in     1      APB enable
pwrite             in     1      APB write
paddr              in     12     APB byte address
pwdata             in     32     APB write data
pstrb              in     4      APB write strobes
pprot              in     3      APB protection, ignored
prdata             out    32     APB read data
pready             out    1      APB ready
pslverr            out    1      APB error
irq                out    1      Interrupt, active high, level
=================  =====  =====  ==============================================

3 Input stream
==============

3.1 Beats and frames
--------------------

A beat carries eight lanes. Lane j is in ``s_axis_tdata[8j+7:8j]`` and holds
the soft value v of symbol 8b + j of beat b as 6-bit two's complement in bits
[5:0]. Bits [7:6] of a lane are ignored by the arithmetic. All eight lanes of
a beat are processed, because the block does not know the code length.

A frame starts at a beat with SOF set and ends at a beat with TLAST set or just
before the next beat with SOF set. Beats 0 to NB − 1 of a frame form its
packet, where NB is given by the SOF beat. Beats of a frame after the packet's
last beat, and beats that arrive outside any frame, are forwarded bit for bit.
After reset no frame is open.

3.2 Input tuser
---------------

The fields of ``s_axis_tuser`` are given in the following table. The block's
own fields (bits [34:22]) are read on the SOF beat only.

===========  ==========  ========================================================
Bits         Field       Description
===========  ==========  ========================================================
0            SOF         Start of frame
21:1         DOWN        Decoder job word, passed through unchanged
25:22        PROC        Process, 0 to 15
27:26        OP          Operation: 0 PASS, 1 STORE, 2 COMBINE, 3 FINAL
29:28        SHIFT       Output scaling s, 0 to 3
34:30        NB_M1       Beats in the packet minus one (NB = 1 to 32)
===========  ==========  ========================================================

3.3 Acceptance and flow control
-------------------------------

A beat taken on ``s_axis`` enters a one-beat input register. It is accepted
when it passes from that register into the pipeline, at most one beat a cycle
and always in arrival order. ``s_axis_tready`` is high while the input register
is empty or its beat is accepted in the same cycle, so the block may stall the
input in the middle of a frame. ``s_axis_tready`` does not depend on the
``s_axis`` inputs in the same cycle. A beat is accepted only when all of the
following hold.

* The output FIFO has room for it and for every beat already in the pipeline
  (credits), so the pipeline never stalls.
* If the beat reads or writes memory, the cycle's phase equals its bank: the
  free-running cycle count plus the beat number b is even. The cycle count
  is zero in the first cycle after the internal reset ends, two cycles after
  ``rst_n`` rises (section 9).
* If it is the SOF beat of a COMBINE or FINAL packet of process p, no packet of
  process p is in flight (the interlock of section 6.3).
* If it is a SOF beat that cuts a packet still in flight, that packet has been
  closed (section 6.1).

A beat that does not read or write memory is never held for the phase.

4 Output stream
===============

Every input beat leaves on ``m_axis`` exactly once, in input order. No beat is
dropped, added or reordered. ``m_axis_tlast`` and ``m_axis_tuser`` are copied
from ``s_axis_tlast`` and ``s_axis_tuser[21:0]`` of the same beat, so the
decoder behind the block sees the input's framing and job words, and applies
its own frame checks. ``m_axis_tuser`` matches the ``s_axis_tuser`` of hdo_top.
hdo_grand_top takes its bits [16:0].

A beat that is forwarded bit for bit (section 3.1, and every beat of a PASS
frame) has ``m_axis_tdata`` equal to ``s_axis_tdata``. Every other beat is a
packet beat of a STORE, COMBINE or FINAL packet, and each lane carries the
output value y of section 5.4 in bits [5:0] and zeros in bits [7:6].

``m_axis_tvalid`` is high while the output FIFO holds a beat. The FIFO holds 8
beats.

5 Values
========

5.1 Operations
--------------

With s = SHIFT and v' = max(v, −31), the value c of each lane of a packet beat,
its output and the entry after the packet's commit are given in the following
table. The entry is the one seen at admission of the packet's SOF beat, and d is
the decompressed stored value of the same lane (section 5.3).

=====  ========  ===========================  ========  ==========================================
OP     Name      c                            Output    Entry at commit
=====  ========  ===========================  ========  ==========================================
0      PASS      none                         input     Unchanged, no memory access
1      STORE     v'                           y(c)      Codes of c written; valid, NB, COPIES = 1
2      COMBINE   clip(d + v', −127, 127)      y(c)      Codes of c written; valid, NB,
                                                        COPIES + 1 (held at 15)
3      FINAL     clip(d + v', −127, 127)      y(c)      No write; invalid
=====  ========  ===========================  ========  ==========================================

5.2 Entry decision
------------------

The entry decision of a COMBINE or FINAL packet is made at admission of its SOF
beat. The packet uses the stored copy only when the entry is valid and its NB
equals the packet's NB. Otherwise d = 0 for every lane of every beat, no memory
is read, and the packet raises NO_COPY when the entry is invalid or MISMATCH
when its NB differs. A COMBINE that does not use a stored copy stores as a STORE
does (COPIES = 1).

Memory is read only for beats 0 to NB − 1 of a packet that uses the stored
copy, and written only for beats 0 to NB − 1 of STORE and COMBINE packets.

5.3 Compression
---------------

A stored value is a 4-bit code, bit 3 the sign and bits [2:0] the level q. The
quantizer table holds seven thresholds T1 to T7 and eight levels R0 to R7, each
7 bits. The code of c has sign (c < 0) and q equal to the number of j in 1 to 7
with Tj ≤ |c|. Decompression gives d = R[q], negated when the sign is set. These
rules hold for any table, monotonic or not.

The reset values of the table are given in the following table. They meet the
compression-loss target of section 11.

==========  ====================================
Field       Reset value
==========  ====================================
T1 to T7    4, 7, 11, 15, 21, 29, 43
R0 to R7    1, 5, 8, 12, 17, 25, 33, 50
==========  ====================================

5.4 Output value
----------------

y(c) = sign(c) · min(31, (|c| + h) >> s), with h = 2^(s−1) for s ≥ 1 and
h = 0 for s = 0. y is 6-bit two's complement, between −31 and 31. Because
|c| ≤ 127, the output saturates at 31 for s = 0 to 2 only, and the largest
magnitude for s = 3 is 16.

5.5 Memory and parity
---------------------

Beat b of the entry of process p is kept in bank b mod 2 at word 16p + ⌊b/2⌋.
Each bank is a single-port RAM of 256 words of 34 bits. A word holds the codes of
lanes 0 to 7 at bits [4j+3:4j] and two even-parity bits: bit 32 over bits
[15:0] (lanes 0 to 3, half 0) and bit 33 over bits [31:16] (lanes 4 to 7,
half 1). Every write is a whole word with fresh parity.

A half whose parity fails on a read decompresses to d = 0 for its four lanes,
raises PARITY and is logged (section 8). Parity detects an odd number of
flipped bits in a half only. Because memory is read only for a packet that uses
the stored copy, and only for its beats 0 to NB − 1, a word that was never
written since reset is never read.

6 Packets
=========

6.1 Frame errors and packet end
-------------------------------

A packet's end is known at its beat NB − 1, at a TLAST on an earlier beat, or
when a SOF beat that cuts it reaches the input register. A packet whose frame
ends before beat NB − 1 (TLAST or a new SOF), or whose beat NB − 1 has no TLAST,
raises FRAME. Its beats are still processed and forwarded by sections 4 and
5, and a STORE, COMBINE or FINAL packet with a frame error leaves its entry
invalid at commit. When beat NB − 1 has no TLAST, the rest of the frame is
forwarded bit for bit.

A SOF beat that cuts a packet first closes it from the input register, which
takes one pipeline slot without a beat, and only then is checked for
admission. The close is accepted in the first cycle in which the SOF is in the
input register, with no credit or phase condition. A COMBINE that cuts a packet of its own process therefore waits for
that packet's commit and never waits on itself. A packet whose input stops in
the middle of the frame stays in flight until its end is known.

6.2 Commit
----------

A packet is in flight from the cycle in which its SOF beat is accepted until
the end of its commit cycle, both included. It commits in the first cycle in
which its end is known and its last memory write has been issued, at the same
point of the pipeline for packets that do not write. That is 4 cycles after the
acceptance of its last beat, or of the close of section 6.1 for a packet cut by
a SOF. Packets commit in admission order, at most one a cycle. The entry
table changes only at commits and releases. Every packet, PASS included, takes
part in the interlock and in releases.

6.3 Interlock
-------------

The SOF beat of a COMBINE or FINAL packet of process p is accepted only when no
packet of process p is in flight, so it always reads what the previous packet
of p stored. STORE and PASS do not wait, because writes and commits stay in
admission order.

6.4 Release
-----------

A write to RELEASE names one process or all of them. For each process named,
the release takes effect at the commit of the youngest packet of that process
admitted up to and including the access cycle of the write, and overrides that
commit, so the entry ends invalid. When no such packet is in flight, the entry
is made invalid at the end of the access cycle. A commit in the access cycle
counts as earlier than the release. Packets admitted after the access cycle
commit normally. A release never changes the output of a packet.

7 Registers
===========

7.1 Map
-------

The registers are 32 bits wide at word-aligned byte addresses, listed in the
following table. They follow the decoders' conventions. PADDR[1:0] are
ignored. A read of an unmapped address returns zero with PSLVERR, and a write to
one is ignored with PSLVERR. Writes to read-only registers are ignored without
error. Write-only registers and reserved bits read as zero. A write updates
only the bytes whose PSTRB bit is set. Every transfer completes in its first
access cycle (no wait state), and a write takes effect at the end of that
cycle. The one exception is a transfer that meets a reset: ``pready`` stays low
while the logic is in reset (section 9), and a transfer begun then completes in
the second cycle after the reset ends, with one wait state.

=======  ==================  ======  ==========  =================================
Offset   Name                Access  Reset       Content
=======  ==================  ======  ==========  =================================
0x000    ID                  RO      0x48444310  [31:8] "HDC" in ASCII, [7:4] major
                                                 and [3:0] minor release (1.0)
0x004    STATUS              RO      0           [3:0] IN_FLIGHT, [12:8] VALID
0x008    RELEASE             WO      0           [3:0] PROCESS, [8] ALL
0x010    QTHRESH0            RW      table       T1 to T4 in [6:0], [14:8],
                                                 [22:16], [30:24]
0x014    QTHRESH1            RW      table       T5 to T7 in [6:0], [14:8],
                                                 [22:16]
0x018    QLEVEL0             RW      table       R0 to R3, as QTHRESH0
0x01C    QLEVEL1             RW      table       R4 to R7, as QTHRESH0
0x020    IRQ_STATUS          W1C     0           [0] PARITY, [1] FRAME,
                                                 [2] MISMATCH, [3] NO_COPY
0x024    IRQ_ENABLE          RW      0           Same bits as IRQ_STATUS
0x030    PARITY_LOG          RO/W1C  0           [3:0] PROCESS, [12:8] BEAT,
                                                 [16] HALF, [31] VALID (write 1
                                                 clears)
0x040    PACKETS             RO/WC   0           Committed packets
0x044    COMBINED            RO/WC   0           Committed COMBINE and FINAL
                                                 packets that used a stored copy
0x048    PARITY_EVENTS       RO/WC   0           PARITY events
0x04C    FRAME_EVENTS        RO/WC   0           FRAME events
0x050    MISMATCH_EVENTS     RO/WC   0           MISMATCH events
0x054    NO_COPY_EVENTS      RO/WC   0           NO_COPY events
0x058    BEATS_PASSED        RO/WC   0           Beats forwarded bit for bit
0x080    ENTRY0              RO      0           [0] VALID, [12:8] NB_M1,
                                                 [19:16] COPIES
0x084    ENTRY1 to ENTRY15   RO      0           As ENTRY0, at 0x080 + 4p
 to
0x0BC
=======  ==================  ======  ==========  =================================

The table fields are 7 bits wide in bytes of their own, and bit 7 of each byte
reads as zero. The reset values are those of section 5.3.

7.2 Field rules
---------------

* STATUS.IN_FLIGHT is the number of packets in flight, at most 8.
  STATUS.VALID is the number of valid entries, 0 to 16. STATUS shows an
  admission, commit or release from the cycle after it.
* A write to RELEASE with PSTRB[0] set releases the process in PROCESS, or
  every process when ALL is one (ALL counts only with PSTRB[1] set). A write
  with PSTRB[0] clear does nothing.
* A write to QTHRESH0, QTHRESH1, QLEVEL0 or QLEVEL1 is refused with PSLVERR
  and changes nothing while any entry is valid, or while a packet admitted before
  its access cycle is in flight in that cycle (its commit cycle included),
  because stored codes are only meaningful under the table that wrote them. A
  packet admitted in the access cycle of an accepted table write is processed
  with the new table.
* ENTRYp reads zero while entry p is invalid. NB_M1 and COPIES are set by the
  commit that leaves the entry valid.
* The counters are 32 bits wide, saturate at 0xFFFFFFFF and are cleared by any
  write with a nonzero PSTRB.
* PACKETS counts every committed packet. COMBINED counts committed COMBINE and
  FINAL packets whose entry decision used the stored copy. BEATS_PASSED counts
  beats forwarded bit for bit (section 4).

7.3 Events and clearing writes
------------------------------

PARITY_LOG and IRQ_STATUS show an event from the cycle after it occurs, and the
counters from the second cycle after. A clearing write (WC, or a W1C write of
PARITY_LOG.VALID or of an IRQ_STATUS bit) takes effect at the end of its access
cycle. It clears what the register shows in that cycle, and an event that the
register does not show yet is applied after the clear, so an event is never
lost or counted twice around a clear. A read returns the value that the
register shows in one of the cycles of its transfer, so a read that meets an
event may or may not include it.

8 Events and interrupt
======================

The events are listed in the following table. A packet raises each of its
events at most once, in its commit cycle. PARITY is raised for each failing
half two cycles after the acceptance of its beat, and a beat forwarded bit for
bit is counted in BEATS_PASSED three cycles after its acceptance.

===========  ==================================================================
Event        Raised when
===========  ==================================================================
PARITY       A half read from memory fails its parity check (section 5.5)
FRAME        A packet has a frame error (section 6.1)
MISMATCH     A COMBINE or FINAL packet finds its entry valid with another NB
NO_COPY      A COMBINE or FINAL packet finds its entry invalid
===========  ==================================================================

Each event increments its counter and sets its IRQ_STATUS bit. Both halves of
one word can fail in one cycle, and each counts. PARITY_LOG records the
process, the beat number and the half of a PARITY event when its VALID is
clear, and then holds it until software clears VALID. Clearing VALID leaves
the other fields as they are. When both halves of a
word fail while VALID is clear, half 0 is logged.

``irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE.

9 Reset
=======

``rst_n`` must be held low for at least two clock cycles. It invalidates every
entry, ends every packet and frame, empties the pipeline and the output FIFO,
clears the counters, PARITY_LOG and IRQ_STATUS, and sets the quantizer table to
its reset values. A beat that was partly sent is cut off, and the stream peers
are expected to share the reset. While ``rst_n`` is low, and for the two cycles
that the synchronizer adds after it rises, ``s_axis_tready``, ``m_axis_tvalid``
and ``pready`` are low. ``s_axis_tready`` rises one cycle later than that at
the earliest, because it is formed from the input register's state. An APB write that had not completed is not performed.

RAM contents survive reset but are never read before a new write (section 5.5).
The RAM address, data and enables are driven by flops with a synchronous reset
that asserts at the second clock edge after ``rst_n`` falls and is released with
the logic, so an asynchronous reset never changes them between clock edges.
A write issued in the cycle in which reset asserts is performed whole, at its
own address and with its own data, or not at all, and no other word is
disturbed. Reads issued before the RAM reset reaches the pins may read any
word, and their data is dropped.

10 Concurrent requests
======================

The outcome where two requests meet on one resource is given in the following
table.

=============================================  ===================================
Requests                                       Outcome
=============================================  ===================================
Release of p and a commit of a packet of p in  The commit counts as earlier; the
the access cycle                               release then applies to any younger
                                               packet of p in flight, or at once
Release of p and the admission of a packet of  The release takes effect at that
p in the access cycle                          packet's commit
Release of p with two packets of p in flight   Takes effect at the younger one's
                                               commit; the older commits normally
Table write and a packet in flight, including  PSLVERR, no change
one waiting for its next beat
Table write and an admission in its access     The write is accepted when nothing
cycle                                          else is in flight; the packet uses
                                               the new table
SOF of a COMBINE or FINAL of p while a packet  Held in the input register until
of p is in flight                              that packet commits
SOF that cuts a packet of its own process      The cut packet is closed first, then
                                               the SOF waits for its commit
Read of a bank and a write to it in one cycle  Never happens: reads and writes of
                                               a bank fall in cycles of opposite
                                               phase (section 3.3)
Read of a word with a write to it pending      Never happens: the interlock keeps
                                               COMBINE and FINAL behind every
                                               packet of their process
=============================================  ===================================

11 Targets
==========

The targets are given in the following table.

=====================  =========================================================
Target                 Value
=====================  =========================================================
Clock                  600 MHz at the ASAP7 slow corner, after synthesis and
                       after layout at both corners
Latency                With ``m_axis_tready`` held high since the output FIFO
                       was last empty, a beat is presented on ``m_axis`` at most
                       6 cycles after its acceptance
Rate                   With ``m_axis_tready`` and ``s_axis_tvalid`` held high,
                       COMBINE packets, each of a process other than those of
                       the four packets before it, are accepted at one beat a
                       cycle with at most one idle cycle per packet, and with
                       none for even NB
Same process           With ``m_axis_tready`` held high, a COMBINE packet that
                       follows one of its own process back to back has its first
                       beat accepted at most 7 cycles after the acceptance of
                       the earlier packet's last beat, or of its close when the
                       COMBINE cuts it (D + 4, with D = 3 the distance from a
                       read to the write of the same beat)
Exactness              3,000 packets over random processes, operations, NB (1 to
                       32) and SHIFT, with random gaps and backpressure on both
                       streams and random releases: every output beat, the entry
                       table, the counters and the log equal the model's
Compression loss       At most 0.1 dB: extended Golay decoded by exhaustive ML
                       from the block's output, 20,000 frames, two copies (SHIFT
                       1) and four copies (SHIFT 2) at the per-copy Eb/No where
                       the frame error rate is near 1 %, with the decoders'
                       channel quantizer. The frame errors at Eb/No x are no more
                       than those with uncompressed storage at x − 0.1 dB, on the
                       same noise samples
=====================  =========================================================
