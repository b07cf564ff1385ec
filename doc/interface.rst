=====================================
Hondo-OSD interface specification
=====================================

1 Design
========

Hondo-OSD is an ordered-statistics soft-decision decoder for binary linear
block codes with n ≤ 128 and k ≤ 64. A frame of 6-bit soft values enters on an
AXI4-Stream slave. The decoder ranks the positions by reliability, reduces the
generator of the selected code slot to the most reliable basis (MRB), re-encodes
the hard decisions on that basis and then tests up to 1,024 error patterns from
an ordered pattern table. The best candidate leaves on an AXI4-Stream master
together with its correlation discrepancy, the margin to the runner-up and a
status word. A stop rule can end the search early and certify the result.

Software loads two code slots and the pattern table over APB4. Both memories
are protected by SECDED codes. The block has one clock (``clk``) and one
asynchronous active-low reset (``rst_n``) whose deassertion is synchronized
inside the block. Up to two frames are in flight.

The algorithm follows Gortan, *Otimização de algoritmos de decodificação de
códigos de bloco por conjuntos de informação visando sua implementação em
hardware* (UTFPR, 2011), chapters 2 and 3.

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
s_axis_tuser       in     22     Start of frame and job word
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
and bits [7:6] are ignored. A positive value means bit 0. A frame of an (n, k)
code has ceil(n/8) beats, and lanes past symbol n−1 in the last beat are
ignored.

The hard decision of a symbol is the sign bit of v. Its magnitude is
m = min(\|v\|, 31). A symbol is saturated when \|v\| ≥ 31, which is true for
v = 31, −31 and −32.

3.2 Job word
------------

The first beat of a frame has ``tuser[0]`` (start of frame) set, and the rest of
``tuser`` carries the job word given in the following table. On other beats
``tuser[21:1]`` is ignored.

===========  ==========  ========================================================
Bits         Field       Meaning
===========  ==========  ========================================================
0            SOF         Start of frame
1            SLOT        Code slot, 0 or 1
11:2         BUDGET_M1   Number of patterns to test minus one (1 to 1,024)
13:12        STOP        0 off, 1 BGWG, 2 GMD, 3 reserved
21:14        TAG         Echoed in the result
===========  ==========  ========================================================

3.3 Admission and flow control
------------------------------

A frame becomes a job when its first beat is admitted. At that moment the
job captures the word above, the parameters of its slot (n, k, d, pattern base)
and the CONFIG fields MAG_BITS and SAT_LIMIT. Later register writes do not
affect the job.

A first beat is admitted only when fewer than two jobs are in flight, no older
job is still ahead of reprocessing, and no abort is pending. A job is in flight
from admission until its result is committed to the result FIFO, and it is
ahead of reprocessing until pattern testing for it has started. A first beat is
taken into a one-beat register and admitted from it, in the cycle after it is
taken at the earliest. ``s_axis_tready`` is low while the register holds a
beat. From the cycle after admission through the frame's last beat,
``s_axis_tready`` is high in every cycle, so a frame is never stalled halfway.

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
STOP = 3                                     Configuration error, as above
base + budget > 1,024                        Configuration error, as above
===========================================  ====================================

A start of frame that arrives while beats are being discarded ends the discard
and begins a new frame. A frame with a configuration error is not length
checked. Slot parameters are valid when 1 ≤ k ≤ 64,
k ≤ n ≤ 128 and 1 ≤ d ≤ n − k + 1.

4 Result stream
===============

4.1 Beats
---------

A decoded job returns four beats and a failed or aborted job one beat, in
the order of admission. The beats are listed in the following table.

======  ============================  ==========================================
Beat    Content                       Note
======  ============================  ==========================================
0       Status word                   TLAST set on an error or abort result
1       Message                       codeword[k−1:0], zero above bit k−1
2       Codeword[63:0]                Zero above bit n−1
3       Codeword[127:64]              Zero above bit n−1, TLAST set
======  ============================  ==========================================

The result FIFO holds two whole results. A job whose result cannot be committed
because the FIFO is full stays in flight, so while ``m_axis_tready`` is low,
admission stops as soon as the rule of section 3.3 is no longer met.

4.2 Status word
---------------

The status word is given in the following table. On an error or abort result
every field other than TAG, SLOT, OUTCOME and CAUSE is zero.

========  ===========  ===========================================================
Bits      Field        Meaning
========  ===========  ===========================================================
7:0       TAG          Job word TAG
8         SLOT         Job word SLOT
10:9      OUTCOME      0 certified, 1 exhausted, 2 saturated, 3 error
13:11     CAUSE        Error cause (section 9), 0 when none
14        STOP_FIRED   The stop rule certified the result
15        NO_RUNNER    No runner-up exists; MARGIN is 0
26:16     PATTERNS     Patterns tested, 1 to 1,024
31:27     —            Zero
43:32     METRIC       Correlation discrepancy of the result
55:44     MARGIN       Runner-up metric minus result metric
63:56     SATURATED    Saturated symbols in the frame
========  ===========  ===========================================================

The outcome is error when the job has an error cause. Otherwise it is saturated
when SATURATED exceeds the captured SAT_LIMIT, certified when the stop rule
fired, and exhausted in every remaining case.

5 Decoding rules
================

These rules fix every bit of a decoded result. hd[p] is the hard decision and
m[p] the magnitude of position p, and B is the captured MAG_BITS. The coarse
magnitude is r[p] = m[p] >> (5 − B), and the floor value is
f[p] = r[p] << (5 − B).

5.1 Ranking. Positions 0 to n−1 are sorted by r, largest first, in a stable
sort, so equal values keep ascending position order. The position at rank i
is π(i).

5.2 Reduction. The working array is loaded with generator rows 0 to k−1, and
rows k to 63 are cleared. Columns are taken in rank order. For column c the
pivot row is the lowest-numbered row that has a 1 in column c and is not yet a
pivot row. If one exists it becomes pivot t, with row r_t and column c_t, and it
is XORed into every other row that has a 1 in column c, pivot rows included.
Otherwise the column is deferred and stays outside the MRB. Reduction ends at
the k-th pivot. When all n columns give fewer than k pivots, the job ends with a
rank-shortfall error. The reduced array is Gn.

5.3 Re-encoding. The base codeword is the XOR of Gn[r_t] over every pivot t with
hd[c_t] = 1. The window has W = min(24, k) rows, and window row j is
Gn[r_{k−1−j}], so row 0 belongs to the least reliable MRB position.

5.4 Candidates. Patterns are the table entries base to base + budget − 1, and
pattern number s is entry base + s. Its candidate is the base codeword XORed
with every window row j for which mask bit j is set and j < W. The metric of a
candidate cw is λ = Σ m[p] over the positions p < n with cw[p] ≠ hd[p].

5.5 Best and runner-up. Candidates are taken in pattern order. A candidate
becomes the best only if its metric is strictly lower than the best so far, so
ties go to the earlier pattern. When it does, the previous best, if any,
becomes the runner-up. Otherwise the runner-up becomes the lower of itself and
the candidate. MARGIN is runner-up minus best. Without a runner-up, NO_RUNNER is
set and MARGIN is 0.

5.6 Stop rules. Each new best is tested in pattern order. When candidate s is
certified the search ends there: PATTERNS is s + 1, MARGIN uses the runner-up as
it stood after candidate s, and no later pattern affects the result. Let w be
the number of set mask bits below W, t = max(d − w, 0), T the positions at ranks
n − t to n − 1, M = Σ m[p] over the frame, and MRB the set of pivot columns.

* BGWG certifies s when no position p outside the MRB and outside T has
  cw_s[p] ≠ hd[p] with m[p] > 0, and λ_s < Σ f[p] over the positions p in T with
  cw_s[p] = hd[p].
* GMD certifies s when A·(n − d) < M − 2·λ_s, where A is the largest m[p] of
  the frame. The GMD bound holds for any scale at or above every magnitude of
  the frame, so the frame's own largest magnitude gives the tightest test that
  is still a theorem. A frame with A = 0 has M = λ_s = 0 and is never certified
  by GMD, because every codeword then has the same metric.

Both tests are strict, so a certified codeword is the unique minimum of λ over
the whole code, and the test uses the magnitudes as delivered whatever B is.
Exhaustive ML, against which certified results are checked, is the codeword of
minimum λ over the whole code computed on m, with ties going to the lowest
message.

5.7 Exhaustion. When no candidate is certified, the result is the best after
pattern budget − 1, and PATTERNS is the budget.

6 Code slots and pattern table
==============================

6.1 Code slots
--------------

Each slot has a descriptor (ENABLE, n, k, d, pattern base) and its own
generator memory of 64 rows. Row i holds generator row i with column j in bit j.
The generator must be systematic on columns 0 to k−1, because the message is
codeword[k−1:0]. Bits at or above n are ignored when a row is loaded. Rows k to
63 are not read.

6.2 Pattern table
-----------------

The table holds 1,024 entries of 24 bits in 256 words of four. Entry e is lane
e mod 4 of word e/4. A slot uses entries base to base + budget − 1, and base is
a multiple of 4. Mask bit j selects window row j, so bit 0 is the least
reliable MRB position. Bits at or above W are ignored. The entries are meant to
be ordered by falling probability (thesis section 3.1.4.4), and the budget of
a code is chosen against an allowed loss of coding gain (thesis section 3.2).

6.3 SECDED code
---------------

Each generator row carries 8 check bits and an overall parity bit, and each
pattern entry 5 check bits and an overall parity bit. The hardware computes
them on every write. Data bit i is given the Hamming position h(i), the
(i + 1)-th integer of 3, 5, 6, 7, 9, 10, … (integers from 3 up that are not
powers of two). Check bit j is the XOR of the data bits whose h(i) has bit j
set. The overall parity bit is the XOR of all data and check bits.

On a read, the syndrome s is the stored check bits XORed with the check bits
recomputed from the stored data, and the parity flag p is the XOR of every
stored bit. The read is clean when s = 0 and p = 0. With p = 1 a single bit is
in error and is corrected: the overall bit when s = 0, check bit j when s = 2^j,
or the data bit with h(i) = s. A word with p = 1 and an s that names no bit,
or with p = 0 and s ≠ 0, is uncorrectable. The logged syndrome is {p, s}.

6.4 Memory layout
-----------------

The layout of the stored words is given in the following table. The testbench
flips bits in these words.

================  ======  ===================================================
Memory            Words   Stored word
================  ======  ===================================================
Slot generator    64      [127:0] data, [135:128] check, [136] parity
Pattern table     256     Lane q at [30q+29:30q]: [23:0] data, [28:24]
                          check, [29] parity
================  ======  ===================================================

7 Registers
===========

7.1 Map
-------

The registers are 32 bits wide at word-aligned byte addresses, listed in the
following table. PADDR[1:0] are ignored. A read of an unmapped address returns
zero with PSLVERR, and a write to one is ignored with PSLVERR. Writes to
read-only registers are ignored without error. Write-only registers and
reserved bits read as zero. A write updates only the bytes whose PSTRB bit is set.

=======  ==================  ======  ==========  =================================
Offset   Name                Access  Reset       Content
=======  ==================  ======  ==========  =================================
0x000    ID                  RO      0x48444F10  [31:8] "HDO" in ASCII, [7:4] major
                                                 and [3:0] minor release (1.0)
0x004    CONTROL             WO      0           [0] ABORT
0x008    STATUS              RO      0           [1:0] JOBS, [2] ABORT_PENDING,
                                                 [3] SLOT0_LOAD, [4] SLOT1_LOAD
0x00C    CONFIG              RW      0x0000FF05  [2:0] MAG_BITS, [15:8] SAT_LIMIT
0x010    SLOT0_CTRL          RW      0           [0] ENABLE
0x014    SLOT0_GEOM          RW      0           [7:0] N, [14:8] K, [23:16] D
0x018    SLOT0_BASE          RW      0           [9:0] BASE, [1:0] read zero
0x020    SLOT1_CTRL          RW      0           as SLOT0_CTRL
0x024    SLOT1_GEOM          RW      0           as SLOT0_GEOM
0x028    SLOT1_BASE          RW      0           as SLOT0_BASE
0x030    MEM_ADDR            RW      0           [9:0] ADDRESS, [17:16] MEMORY
0x034    MEM_CMD             WO      0           [0] WRITE, [1] READ
0x038    MEM_STATUS          RO      0           [0] CORRECTED, [1] UNCORRECTABLE
0x040    MEM_DATA0           RW      0           Data bits [31:0]
0x044    MEM_DATA1           RW      0           Data bits [63:32]
0x048    MEM_DATA2           RW      0           Data bits [95:64]
0x04C    MEM_DATA3           RW      0           Data bits [127:96]
0x050    ECC_LOG             RO/W1C  0           [8:0] SYNDROME, [19:10] ADDRESS,
                                                 [21:20] MEMORY, [22] UNCORRECTABLE,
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

Registers marked WC are cleared by any write with a nonzero PSTRB.
Clearing ECC_LOG.VALID leaves the other fields as they are.
ECC_CORRECTED and ECC_UNCORRECTABLE are 16 bits wide and saturate at 0xFFFF.
JOBS_ADMITTED, RESULTS, ERRORS and BEATS_DISCARDED are 32 bits wide and wrap
from 0xFFFFFFFF to 0.

ECC_LOG and IRQ_STATUS show an event from the cycle after it occurs, and the
counters from the second cycle after. A clearing write (WC, or a W1C write of
ECC_LOG.VALID or of an IRQ_STATUS bit) takes effect at the clock edge that ends
its access cycle, the cycle in which PREADY is high. It clears what the register
shows in that cycle, and an event that the register does not show yet is
applied after the clear. An event is therefore never lost or counted twice
around a clear. The outcome for one event in cycle e and a clearing write whose
access cycle is a is given in the following table.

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

* CONFIG.MAG_BITS accepts 3, 4 and 5. A write of another value gets PSLVERR and
  leaves the whole register unchanged. A write whose PSTRB[0] is clear does not
  check MAG_BITS.
* SLOTx_GEOM and SLOTx_BASE can be written only while the slot is disabled.
  Other writes get PSLVERR and change nothing. ENABLE can be written at any
  time and affects only jobs admitted afterwards.
* STATUS.SLOTx_LOAD is set from the admission of a job on that slot until its
  working-array load has finished. A job with a configuration error has no
  load and does not set it.
* MEM_ADDR.MEMORY selects slot 0 (0), slot 1 (1) or the pattern table (2). For a
  generator, ADDRESS is the row (0 to 63); for the pattern table it is the word
  (0 to 255).
* MEM_DATAq holds the 32 bits written, whatever MEMORY selects. For a pattern
  word, MEM_DATAq[23:0] is lane q, a memory write ignores bits [31:24], and a
  memory read loads zeros there.

7.3 Memory access
-----------------

A write to MEM_CMD with exactly one of WRITE and READ set starts a memory
access, and PREADY stays low until it has finished. A write stores MEM_DATA with
fresh check bits. A read loads the corrected data into MEM_DATA and sets
MEM_STATUS, which for a pattern word is the OR of its four lanes. MEM_STATUS
holds the outcome of the last APB read. APB reads do not enter the ECC log or counters. MEM_CMD gets PSLVERR
and does nothing when both or neither bit is set (a write with PSTRB[0] clear
sets neither), when MEMORY is 3, when ADDRESS is out of range, or for a
generator write while that slot is enabled or has a load pending.

The decoder's reads have priority on each memory. While the decoder reads a
memory, APB gets its port cycle at most once in every 16 cycles, so an APB
access waits at most 16 cycles for its port and the decoder loses at most one
cycle in 16. Decoding results never depend on APB timing.

8 Interrupt
===========

``irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. The
sources are given in the following table.

===================  ==========================================================
Bit                  Set when
===================  ==========================================================
RESULT               Any result is committed to the result FIFO
ECC_CORRECTED        A corrected ECC event is committed
ECC_UNCORRECTABLE    An uncorrectable ECC event is committed
JOB_ERROR            An error or abort result is committed
ABORT_DONE           An abort has completed
===================  ==========================================================

9 Errors and ECC events
=======================

9.1 Error causes
----------------

The error causes are listed in the following table in order of priority. A
job that meets more than one reports the first in the table, whatever the
order in which they were detected.

=====  ================  ======================================================
Code   Cause             Raised when
=====  ================  ======================================================
1      Aborted           The job was in flight when an abort took effect
2      Frame length      A frame check of section 3.4 failed
3      Configuration     A configuration check of section 3.4 failed
4      Code memory       A generator row was uncorrectable during the load
5      Rank shortfall    n columns gave fewer than k pivots
6      Pattern memory    The search reached an uncorrectable pattern
=====  ================  ======================================================

A job without a configuration error always loads all k rows of its generator,
even when it has already failed its frame checks, so its ECC events are always
logged. A job that has failed is not reduced or searched, so rank shortfall
and pattern memory are only raised on a job without an earlier cause.

9.2 ECC events
--------------

A corrected or uncorrectable read by the decoder is an ECC event. It
increments ECC_CORRECTED or ECC_UNCORRECTABLE, sets the matching IRQ_STATUS
bit and overwrites ECC_LOG, whose ADDRESS is the generator row or the pattern
entry number (0 to 1,023). A pattern syndrome {p, s} occupies SYNDROME[5:0],
and SYNDROME[8:6] is zero. Memory contents are never rewritten by the
hardware.

Generator events are committed in row order during the load. Pattern events
are committed in pattern order, and only for the patterns that the search
examines: patterns 0 to s when candidate s is certified, patterns 0 to u when
pattern u is the first uncorrectable one and no candidate before it is
certified, and every pattern of the budget otherwise. Events of later patterns
are dropped, so the set of events never depends on pipeline depth or APB
timing. The order between the pattern events of one job and the load events of
the next is not fixed, so the final ECC_LOG can depend on timing when both
occur, while the counters do not.

Up to five events can commit in one cycle, one generator event and one pattern
event per lane, for instance when the load of one job overlaps the search of
the other. Every one of them is counted and sets its IRQ_STATUS bit. ECC_LOG
keeps only one of them. A pattern event is kept over a generator event, and of
several pattern events the one of the highest pattern number is kept. An event
that meets a clearing write is treated as in section 7.1.

An uncorrectable pattern u ends the job with a pattern-memory error unless a
candidate before u is certified. Candidate u and later ones are not scored.

9.3 Repair
----------

A flipped bit stays in the memory, so a job that reads the same word fails
again until software repairs it. To repair a generator row, software reads
ECC_LOG, clears the slot's ENABLE, waits until STATUS.SLOTx_LOAD is clear,
rewrites the row and sets ENABLE again. A pattern word can be rewritten at any
time.

10 Abort
========

A write of 1 to CONTROL.ABORT takes effect in the cycle after its access
cycle, and ABORT_PENDING is set from that cycle. Every job in
flight then ends. Results already committed to the result FIFO, including one
that is partly sent, are sent unchanged. Every other job in flight gets exactly
one aborted result, in job order, as FIFO space allows. A frame that is partly
received is discarded through its TLAST, and a first beat held for admission
is kept. The working-array load of an aborted job stops, and rows not yet read
log no ECC event. STATUS.ABORT_PENDING is set until the last aborted result is
committed, then ABORT_DONE is raised and admission resumes. A second abort
while one is pending changes nothing. An abort with no job in flight completes
in the cycle in which it takes effect. With ``m_axis_tready`` held high, an
abort completes within 5 cycles of the CONTROL write.

11 Reset
========

``rst_n`` must be held low for at least two clock cycles. It clears all
control state and drops every job in flight. A result
that was partly sent is cut off, and the stream peers are expected to share the
reset. While ``rst_n`` is low, and for the two cycles that the synchronizer adds
after it rises, ``s_axis_tready``, ``m_axis_tvalid`` and ``pready`` are low.
After reset, beats are discarded until one with start of frame set, and slots
are disabled.

Memory contents survive reset. A memory write whose APB transfer had not
completed when ``rst_n`` fell may or may not be performed. If it is, it writes
the addressed word with the given data, and no other word is disturbed. An APB
register write that had not completed is not performed.

12 Concurrent requests
======================

The outcome where two requests meet on one resource is given in the following
table.

=============================================  ===================================
Requests                                       Outcome
=============================================  ===================================
APB and decoder on one memory                  Decoder first; APB at most once in
                                               16 cycles (section 7.3)
Generator write and a pending load of the      PSLVERR, no write
same slot
Generator write and a load of the other slot   Both proceed; separate memories
Pattern write during a job that reads the      The job sees the old or the new
entry                                          entry; the order is free
GEOM or BASE write while enabled               PSLVERR, no change
ENABLE cleared while a job of the slot is      The job completes with the
in flight                                      captured parameters
Abort and a result committed in the same       The result counts as committed
cycle                                          and is sent unchanged
Abort while an abort is pending                No effect
Start of frame while two jobs are in flight    Held with s_axis_tready low until
or inside a frame                              admission; the older frame ends
                                               with a length error
Reset during an APB memory write               Section 11
=============================================  ===================================

13 Performance
==============

For an (128, 64) frame at a budget of 1,024 patterns with stopping off, the
result's last beat leaves at most 640 cycles after the frame's last input beat,
and frames are sustained at one per 300 cycles, with the result stream always
ready. Both figures also hold with continuous APB memory traffic, which takes
at most one port cycle in 16 from the decoder. With stopping on, the search
ends at the certifying pattern, and the patterns already in the pipeline are
discarded.

Once the back end has delivered a job's result to the result FIFO, the last
beat of that result leaves within 8 cycles while ``m_axis_tready`` is held
high, because at most one older result can be ahead of it.
