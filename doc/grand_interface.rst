=======================================
hdo_grand interface specification
=======================================

1 Design
========

hdo_grand decodes one frame of soft values of a binary linear (n, k) code with
16 ≤ n ≤ 256 and r = n − k ≤ 32 by ordered-reliability GRAND (ORBGRAND). It
ranks the positions of the frame by reliability and then guesses the noise:
it flips sets of the least reliable positions of the hard decisions in order
of growing logistic weight and stops at the first guess whose syndrome is
zero. Only the parity-check matrix H of a code is needed, so any code that
fits can be loaded into one of the two code slots.

The block shares the decoder's input lane format, reset scheme, register
conventions and result-stream style. It has one clock (``clk``) and one
asynchronous active-low reset (``rst_n``) whose deassertion is synchronized
inside the block. Up to two frames are in flight, one in the front end
(input, ranking and column gather) while the other is searched.

The algorithm follows Duffy, *Ordered reliability bits guessing random
additive noise decoding* (IEEE Transactions on Signal Processing, 2022). The
guess order inside one logistic weight is left free there, and this block
fixes it in section 5.4.

2 Ports
=======

The ports are listed in the following table. All inputs are sampled and all
outputs change on the rising edge of ``clk``.

=================  =====  =====  ==============================================
Port               Dir    Width  Description
=================  =====  =====  ==============================================
clk                in     1      Clock, 600 MHz
rst_n              in     1      Asynchronous reset, active low
s_axis_tvalid      in     1      Soft-value beat valid
s_axis_tready      out    1      Soft-value beat accepted
s_axis_tdata       in     64     Eight soft values
s_axis_tlast       in     1      Last beat of a frame
s_axis_tuser       in     17     Start of frame and job word
m_axis_tvalid      out    1      Result beat valid
m_axis_tready      in     1      Result beat accepted
m_axis_tdata       out    64     Result beat
m_axis_tlast       out    1      Last beat of a result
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
irq                out    1      Interrupt, level, active high
=================  =====  =====  ==============================================

3 Soft-value stream
===================

3.1 Beat format
---------------

Symbol i of a frame travels in beat i/8, lane i mod 8, and lane j occupies
``tdata[8j+7:8j]``. Bits [5:0] of a lane hold a two's complement soft value v
and bits [7:6] are ignored. A positive value means bit 0. A frame of a code
of length n has ceil(n/8) beats, and lanes past symbol n−1 in the last beat are
ignored.

The hard decision hd[p] of position p is the sign bit of v. Its magnitude is
m[p] = min(\|v\|, 31). A symbol is saturated when \|v\| ≥ 31, which is true for
v = 31, −31 and −32.

3.2 Job word
------------

The first beat of a frame has ``tuser[0]`` (start of frame) set, and the rest of
``tuser`` carries the job word given in the following table. On other beats
``tuser[16:1]`` is ignored.

===========  ==========  ========================================================
Bits         Field       Meaning
===========  ==========  ========================================================
0            SOF         Start of frame
1            SLOT        Code slot, 0 or 1
8:2          LIM         Logistic-weight limit, 0 to 127
16:9         TAG         Echoed in the result
===========  ==========  ========================================================

3.3 Admission and flow control
------------------------------

A frame becomes a job when its first beat is admitted. At that moment the job
captures the word above, the parameters of its slot (N and R) and
CONFIG.SAT_LIMIT. Later register writes do not affect the job.

A first beat is admitted only when fewer than two jobs are in flight, no older
job is still ahead of the search, and no abort is pending. A job is in flight
from admission until its result is committed to the result FIFO, and it is
ahead of the search until the search unit has taken it. A first beat is taken
into a one-beat register and admitted from it, in the cycle after it is taken
at the earliest. ``s_axis_tready`` is low while the register holds a beat. From
the cycle after admission through the frame's last beat, ``s_axis_tready`` is
high in every cycle, so a frame is never stalled halfway.

A beat that arrives outside a frame without start of frame set is discarded.
This is the state after reset and after a frame that ended in an error, until
the next start of frame. BEATS_DISCARDED counts every discarded beat: beats
outside a frame, beats after a missing TLAST through the next TLAST, the beats
after the first of a frame with a configuration error, and the beats of a
frame cut by an abort that arrive after the cycle in which the abort takes
effect.

3.4 Frame errors
----------------

The frame checks are listed in the following table, where b is the beat number
within the frame, counted from 0, and nb = ceil(n/8). Each ends the job with the
cause given. The job returns exactly one error result in job order.

===========================================  ====================================
Case                                         Action
===========================================  ====================================
TLAST on beat b < nb−1                       Frame ends, length error
No TLAST on beat nb−1                        Length error; beats are discarded
                                             through the next TLAST
Start of frame on beat b ≥ 1                 Length error; the beat is the first
                                             beat of a new frame
Slot disabled or its parameters invalid      Configuration error; beats are
                                             discarded through TLAST
===========================================  ====================================

A start of frame that arrives while beats are being discarded ends the discard
and begins a new frame. A frame with a configuration error is not length
checked. Slot parameters are valid when 16 ≤ n ≤ 256, 1 ≤ r ≤ 32 and r < n.
Every value of LIM is valid.

4 Result stream
===============

4.1 Beats
---------

A job without an error cause (decoded, abandoned or saturated) returns
1 + ceil(n/64) beats, and a failed or aborted job one beat, in the order of
admission. The beats are listed in the
following table.

=========  ============================  ========================================
Beat       Content                       Note
=========  ============================  ========================================
0          Status word                   TLAST set on an error or abort result
1 + b      Codeword[64b+63:64b]          Zero above bit n−1, TLAST on the last
=========  ============================  ========================================

The result FIFO holds two whole results, whatever their length. A record is
taken from the search only while fewer than two results are held in the FIFO
or being rebuilt. A job whose result cannot be committed because the FIFO is
full stays in flight, so while ``m_axis_tready`` is low,
admission stops as soon as the rule of section 3.3 is no longer met.

Once the search has delivered a job's record, the last beat of its result
leaves within 12 cycles while ``m_axis_tready`` is held high.

4.2 Status word
---------------

The status word is given in the following table. On an error or abort result
every field other than TAG, SLOT, OUTCOME and CAUSE is zero.

========  ===========  ===========================================================
Bits      Field        Meaning
========  ===========  ===========================================================
7:0       TAG          Job word TAG
8         SLOT         Job word SLOT
10:9      OUTCOME      0 decoded, 1 abandoned, 2 saturated, 3 error
13:11     CAUSE        Error cause (section 9), 0 when none
14        ABANDONED    No guess up to LIM matched
15        —            Zero
22:16     LW           Logistic weight of the result, 0 when abandoned
23        —            Zero
28:24     HW           Hamming weight of the result, 0 when abandoned
31:29     —            Zero
40:32     SATURATED    Saturated symbols in the frame, 0 to 256
63:41     —            Zero
========  ===========  ===========================================================

The outcome is error when the job has an error cause. Otherwise it is
saturated when SATURATED exceeds the captured SAT_LIMIT, abandoned when no
guess matched, and decoded in every remaining case. ABANDONED tells a
saturated job that matched nothing from one that matched.

5 Decoding rules
================

These rules fix every bit of a result. hd[p] is the hard decision and m[p] the
magnitude of position p (section 3.1), and h_p is column p of the slot, taken
on its bits 0 to r−1.

5.1 Ranking. Positions 0 to n−1 are sorted by m, smallest first, in a stable
sort, so equal magnitudes keep ascending position order. Rank 1 is the least
reliable position. π(j) is the position of rank j, for j = 1 to n.

5.2 Syndrome. s0 is the XOR of h_p over every p < n with hd[p] = 1.

5.3 Guesses. A guess E is a set of distinct ranks. Its logistic weight LW(E)
is the sum of its ranks and its Hamming weight HW(E) its size. E matches when
s0 XOR (XOR of h_π(j) over j in E) is zero. Only guesses with LW(E) ≤ LIM are
tested. The empty guess has LW 0 and matches when s0 is zero. The guesses of
logistic weight w are the partitions of w into distinct parts no larger than n.

5.4 Order. The tail of a guess is its set of ranks 1 to 8, written as the index
t(E), the sum of 2^(j−1) over those ranks j. The head is its set of ranks from
9 up, listed largest first, and W is their sum. Heads are ordered by W, then
lexicographically on the largest-first lists, so the order starts (), (9),
(10), …, (18), (10 9), (19), (11 9), (20), (11 10), (12 9), (21). Guesses are
ordered by LW, then by head in that order, then by t. Because every part of a
head is at least 9 and LW ≤ 127, a head has at most nine parts.

5.5 Result. The result is the first matching guess in the order of section
5.4. Its codeword is hd XOR e, where e has a one at π(j) for every rank j of
the guess, and the status reports its LW and HW. When no guess matches, the job
is abandoned, its codeword is hd, and LW and HW are zero.

5.6 Head count. H is the number of heads that a job's search must visit, and
only heads whose parts are no larger than min(n, LIM) are counted. For a
decoded job of logistic weight LW, H is the number of heads of weight at most
min(LIM, LW − 1) or, when the result's tail is empty, the number of heads up to
and including the result's head in the order of section 5.4, whichever is
more. For an abandoned job, H is the number of heads of weight at most LIM.
A codeword frame therefore has H = 1, the head (). A single flip at rank 64
with n = 256 and LIM = 64 is matched by head (64), the last of the 297 heads of
weight 64, so H = 3,126 and not the 2,829 heads of weight 63 or less. The
search takes about one cycle a head (section 13). The heads of weight at most L
are given in the following table for n ≥ L.

=======  =====  =====  ======  =======  ========  =========  ==========
L        16     32     48      64       80        96         127
=======  =====  =====  ======  =======  ========  =========  ==========
Heads    9      85     582     3,126    14,250    57,467     661,464
Guesses  169    2,765  24,661  158,745  826,605   3,696,096  49,362,731
=======  =====  =====  ======  =======  ========  =========  ==========

6 Code slots and column memory
==============================

6.1 Code slots
--------------

Each slot has a descriptor (ENABLE, N, R) and n columns h_p of r bits in the
column memory, bit i of h_p being H[i][p]. A column is one 32-bit word for
software, and its bits at or above r are stored but never used. Software loads
a slot while it is disabled and then sets ENABLE.

6.2 SECDED code
---------------

Each column carries 6 check bits and an overall parity bit, computed by the
hardware on every write. The code is that of the decoder's generator rows with
32 data bits: data bit i is given the Hamming position h(i), the (i + 1)-th
integer of 3, 5, 6, 7, 9, 10, … (integers from 3 up that are not powers of
two), check bit j is the XOR of the data bits whose h(i) has bit j set, and the
overall parity bit is the XOR of all data and check bits.

On a read, the syndrome s is the stored check bits XORed with the check bits
recomputed from the stored data, and the parity flag p is the XOR of every
stored bit. The read is clean when s = 0 and p = 0. With p = 1 a single bit is
in error and is corrected: the overall bit when s = 0, check bit j when s = 2^j,
or the data bit with h(i) = s. A word with p = 1 and an s that names no bit,
or with p = 0 and s ≠ 0, is uncorrectable. The logged syndrome is {p, s}, 7
bits.

6.3 Memory layout
-----------------

The column memory is one single-port RAM of 64 rows of 312 bits. Column p of
slot x is in row 32x + p/8 at bits [39q+38:39q] with q = p mod 8, laid out as
given in the following table. The testbench flips bits in these rows.

========  =====================================================
Bits      Content
========  =====================================================
31:0      Column data, bit i = H[i][p]
37:32     Check bits
38        Overall parity bit
========  =====================================================

6.4 Column access
-----------------

A write to MEM_CMD with exactly one of WRITE and READ set starts an access to
the column named by MEM_ADDR, and PREADY stays low until it has finished. A
write stores MEM_DATA with fresh check bits. Because the RAM has one port and
no write mask, a write reads the whole row and writes it back with the new
column, and the seven other columns are written back exactly as they were
read, check bits included. A read loads the corrected data into MEM_DATA and
sets MEM_STATUS. APB reads do not enter the ECC log or counters.

MEM_CMD gets PSLVERR and does nothing when both or neither bit is set, or for a
write while the slot is enabled or has a gather pending (STATUS.SLOTx_GATHER).

The gather reads of the decoding jobs have priority on the RAM. A gather holds
the RAM for at most 36 cycles, and an access that has started before it is
finished first. An access therefore completes within 48 cycles of the first
cycle of its MEM_CMD transfer. Decoding results never depend on APB timing.

7 Registers
===========

7.1 Map
-------

The registers are 32 bits wide at word-aligned byte addresses, listed in the
following table. They follow the decoder's conventions: PADDR[1:0] are
ignored, a read of an unmapped address returns zero with PSLVERR, a write to one
is ignored with PSLVERR, writes to read-only registers are ignored without
error, write-only registers and reserved bits read as zero, and a write updates
only the bytes whose PSTRB bit is set. The outcome of a transfer does not depend
on PPROT.

=======  ==================  ======  ==========  =================================
Offset   Name                Access  Reset       Content
=======  ==================  ======  ==========  =================================
0x000    ID                  RO      0x48444710  [31:8] "HDG" in ASCII, [7:4] major
                                                 and [3:0] minor release (1.0)
0x004    CONTROL             WO      0           [0] ABORT
0x008    STATUS              RO      0           [1:0] JOBS, [2] ABORT_PENDING,
                                                 [3] SLOT0_GATHER, [4] SLOT1_GATHER
0x00C    CONFIG              RW      0x0001FF00  [16:8] SAT_LIMIT
0x010    SLOT0_CTRL          RW      0           [0] ENABLE
0x014    SLOT0_GEOM          RW      0           [8:0] N, [21:16] R
0x020    SLOT1_CTRL          RW      0           as SLOT0_CTRL
0x024    SLOT1_GEOM          RW      0           as SLOT0_GEOM
0x030    MEM_ADDR            RW      0           [7:0] COLUMN, [16] SLOT
0x034    MEM_CMD             WO      0           [0] WRITE, [1] READ
0x038    MEM_STATUS          RO      0           [0] CORRECTED, [1] UNCORRECTABLE
0x040    MEM_DATA            RW      0           Column data
0x050    ECC_LOG             RO/W1C  0           [6:0] SYNDROME, [15:8] COLUMN,
                                                 [16] SLOT, [22] UNCORRECTABLE,
                                                 [31] VALID (write 1 clears)
0x054    ECC_CORRECTED       RO/WC   0           Corrected events, saturating
0x058    ECC_UNCORRECTABLE   RO/WC   0           Uncorrectable events, saturating
0x060    JOBS_ADMITTED       RO/WC   0           Admitted jobs, wrapping
0x064    RESULTS             RO/WC   0           Committed results, wrapping
0x068    ERRORS              RO/WC   0           Committed error and abort results
0x06C    BEATS_DISCARDED     RO/WC   0           Discarded input beats
0x070    IRQ_STATUS          W1C     0           [0] RESULT, [1] ECC_CORRECTED,
                                                 [2] ECC_UNCORRECTABLE,
                                                 [3] JOB_ERROR, [4] ABORT_DONE
0x074    IRQ_ENABLE          RW      0           Same bits as IRQ_STATUS
=======  ==================  ======  ==========  =================================

Registers marked WC are cleared by any write with a nonzero PSTRB. Clearing
ECC_LOG.VALID leaves the other fields as they are.
ECC_CORRECTED and ECC_UNCORRECTABLE are 16 bits wide and saturate at 0xFFFF.
JOBS_ADMITTED, RESULTS, ERRORS and BEATS_DISCARDED are 32 bits wide and wrap
from 0xFFFFFFFF to 0.

ECC_LOG and IRQ_STATUS show an event from the cycle after it occurs, and the
counters from the second cycle after. A clearing write (WC, or a W1C write of
ECC_LOG.VALID or of an IRQ_STATUS bit) takes effect at the clock edge that ends
its access cycle, the cycle in which PREADY is high. It clears what the register
shows in that cycle, and an event that the register does not show yet is
applied after the clear, so an event is never lost or counted twice around a
clear. The outcome for one event in cycle e and a clearing write whose access
cycle is a is given in the following table.

==================  ==================================  ===================
Event cycle e       Counter after the write             ECC_LOG.VALID or
                                                        IRQ_STATUS bit
==================  ==================================  ===================
a − 2 or earlier    Event counted, then cleared         Cleared
a − 1               Cleared, then the event counted     Cleared
a or later          Cleared, then the event counted     Set by the event
==================  ==================================  ===================

A read returns the value that the register shows in one of the cycles of its
transfer, so a read that meets an event may or may not include it.

7.2 Field rules
---------------

* SLOTx_GEOM can be written only while the slot is disabled. Other writes get
  PSLVERR and change nothing. ENABLE can be written at any time and affects only
  jobs admitted afterwards.
* STATUS.JOBS is the number of jobs in flight. An aborted job stays in flight
  until its aborted result is committed.
* STATUS.SLOTx_GATHER is set from the admission of a job on that slot without a
  configuration error until its gather has finished, and is cleared by an
  abort.
* MEM_ADDR.COLUMN is a position from 0 to 255, and every value is accepted.

8 Interrupt
===========

``irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. The
sources are given in the following table.

===================  ==========================================================
Bit                  Set when
===================  ==========================================================
RESULT               Any result is committed to the result FIFO
ECC_CORRECTED        A corrected ECC event occurs
ECC_UNCORRECTABLE    An uncorrectable ECC event occurs
JOB_ERROR            An error or abort result is committed
ABORT_DONE           An abort has completed
===================  ==========================================================

9 Errors and ECC events
=======================

9.1 Error causes
----------------

The error causes are listed in the following table in order of priority. A
job that meets more than one reports the first in the table, whatever the
order in which they were detected. Codes 5 to 7 are not used by this block.

=====  ================  ======================================================
Code   Cause             Raised when
=====  ================  ======================================================
1      Aborted           The job was in flight when an abort took effect
2      Frame length      A frame check of section 3.4 failed
3      Configuration     A configuration check of section 3.4 failed
4      Code memory       A column of the job was uncorrectable during gather
=====  ================  ======================================================

A job without a configuration error always gathers all ceil(n/8) rows of its
slot, even when it has already failed its frame checks, so its ECC events are
always logged. A job that has failed is not searched.

9.2 ECC events
--------------

Gather checks every column of position p < n that it reads. A corrected or
uncorrectable column is an ECC event. It increments ECC_CORRECTED or
ECC_UNCORRECTABLE, sets the matching IRQ_STATUS bit and records the slot, the
position and {p, s} in ECC_LOG. An uncorrectable event always overwrites
ECC_LOG. A corrected event overwrites it only while ECC_LOG.VALID is clear or
the logged event is a corrected one, so an uncorrectable column stays in the
log until software clears VALID, even when gather finds corrected columns
after it. Positions at or above n in the last row of a
slot are not checked, give no event and take no part in decoding, because
software loads only n columns and the rest of that row holds whatever the RAM
held at power-up. Memory contents are never rewritten by the hardware.

Gather reads one row of 8 columns a cycle in row order, so up to eight events
occur in one cycle. Every one of them is counted and sets its IRQ_STATUS bit.
Of the events that the rule above lets into ECC_LOG in that cycle, the log keeps
the uncorrectable one of the highest position if there is one, and otherwise
the corrected one of the highest position.

An uncorrectable column ends the job with a code-memory error and no codeword.
The next job decodes normally without reset.

9.3 Repair
----------

A flipped bit stays in the memory, so a job that reads the same column fails
again until software repairs it. ECC_LOG names one uncorrectable column. When
ECC_UNCORRECTABLE shows more events than software has repaired, other columns
can be faulty too, and software finds them with APB reads of the slot, whose
MEM_STATUS flags each one. To repair a column, software reads ECC_LOG,
clears the slot's ENABLE, waits until STATUS.SLOTx_GATHER is clear, rewrites the
column and sets ENABLE again. A write of another column of the same row leaves
the faulty column exactly as it was, so it keeps failing until it is itself
rewritten.

10 Abort
========

A write of 1 to CONTROL.ABORT takes effect in the cycle after its access cycle,
and ABORT_PENDING is set from that cycle. Every job in flight then ends.
Results already committed to the result FIFO, including one that is partly
sent, are sent unchanged. Every other job in flight gets exactly
one aborted result, in job order, as FIFO space allows. A frame that is partly
received is discarded through its TLAST, and a first beat held for admission
is kept. The gather of an aborted job stops, and columns not yet read log no ECC
event. Which rows an aborted gather has read depends on timing that the ports
do not show, so its events are those of a prefix of its rows in row order, of
any length. STATUS.ABORT_PENDING is set until the last aborted result is committed,
then ABORT_DONE is raised and admission resumes. A second abort while one is
pending changes nothing. An abort with no job in flight completes in the cycle
in which it takes effect. With ``m_axis_tready`` held high every abort
completes within 11 cycles of the CONTROL write. A job whose record has left
the search but whose result is still being rebuilt is in flight, so it gets an
aborted result.

11 Reset
========

``rst_n`` must be held low for at least two clock cycles. It clears all control
state and drops every job in flight. A result that was partly sent is cut off,
and the stream peers are expected to share the reset. While ``rst_n`` is low,
and for the two cycles that the synchronizer adds after it rises,
``s_axis_tready``, ``m_axis_tvalid`` and ``pready`` are low. After reset, beats
are discarded until one with start of frame set, and slots are disabled.

Memory contents survive reset. The memory address, data and enables, and the
logic that drives them, change only at clock edges. They are reset
synchronously by a copy of ``rst_n`` that falls two clock edges later, so an
access under way may still reach the memory until then. A column write whose
MEM_CMD transfer had not completed when reset asserted is either not performed
or performed whole, writing the addressed column with the given data and the
other seven columns of its row as they were. No other row is disturbed. An APB
register write that had not completed is not performed.

12 Concurrent requests
======================

The outcome where two requests meet on one resource is given in the following
table.

=============================================  ===================================
Requests                                       Outcome
=============================================  ===================================
APB column access and a gather                 Gather first; an access already
                                               started is finished first
                                               (section 6.4)
Column write and a pending gather of the same  PSLVERR, no write
slot
Column write and a gather of the other slot    The access waits for the port; the
                                               gather reads the other slot's rows
Column write while a job of the slot is in     Refused while the gather is
flight                                         pending; once the gather has
                                               finished, the job is not affected
GEOM write while enabled                       PSLVERR, no change
ENABLE cleared while a job of the slot is      The job completes with the
in flight                                      captured parameters
Abort and a result committed in the same       The result counts as committed
cycle                                          and is sent unchanged
Abort while the result FIFO is full            Aborted results are committed in
                                               job order as the FIFO drains
Abort while an abort is pending                No effect
Start of frame while two jobs are in flight    Held with s_axis_tready low until
or inside a frame                              admission; the older frame ends
                                               with a length error
Reset during an APB column write               Section 11
=============================================  ===================================

13 Performance
==============

The search tests one head a cycle with all 256 tails of it, so a job takes
about H cycles of search (section 5.6) after its front end. For n = 256, the
last beat of a job's result leaves at most 200 + H cycles after the later of
the job's last input beat and the end of the older job's search, with the
result stream always ready. The worst case at n = 256 and LIM = 64 is
200 + 3,126 cycles, for an abandoned job or a result of head (64) with an
empty tail. Frames of n = 256 whose jobs
all have H ≤ 32 are sustained at one per 100 cycles or better.
