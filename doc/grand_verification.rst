==========================
hdo_grand verification
==========================

1 Testbench
===========

1.1 Structure
-------------

The top-level testbench of the ORBGRAND block (``tb_grand_top``, file list
``dv/tb_grand/tb.f``) replays one case folder of ``dv/tests/cases/grand``
against ``hdo_grand_top``. It reads the case's stimulus and expected results
before reset, drives both streams and APB, scores the results in order and
ends with one verdict line. The block's checkers (``rtl/hdo_grand_sva.f``)
are compiled in. Rules and section numbers cited as those of the specification
are from the hdo_grand interface specification. The components are listed in
the following table.

=================  ==========================================================
Component          Job
=================  ==========================================================
tb_grand_top       Clock, reset, command sequencer, job and search record
                   tracking, latency and interval, watchdog
tb_grand_pkg       Case reader, scoreboard, status decoder
tb_axis_source     Input stream source with random idle gaps
tb_axis_sink       Result stream sink with random backpressure, result
                   collection by TLAST
tb_apb_master      APB4 setup and access phases, waits for PREADY
tb_grand_chk       Port assertions, bound into ``hdo_grand_top``
=================  ==========================================================

The stream source, the stream sink, the APB master and the command types and
failure reporting of ``tb_top_pkg`` are those of the decoder's testbench,
shared unchanged. The source takes the beat type and the 17-bit TUSER width
as parameters, and the sink takes the longest result (five beats) as a
parameter. Random gaps and stalls come from the same seeded xorshift streams
as in the decoder's testbench. The design starts from random two-state values
drawn from the seed, which the simulator options of ``make test`` provide,
while the testbench keeps four states.

1.2 Case files
--------------

A case folder holds ``stim.txt``, ``expect.txt`` and, optionally,
``plusargs.txt``, in the format of the decoder's cases (Hondo-OSD
verification, section 1.2). The differences are listed in the following
table. Every other command (W, WS, WE, R, R2, RE, F, S, Q, C, IRQ, SINK, RST,
RSTA and RSTW) keeps its meaning.

=======================  ======================================================
Line                     Meaning in this testbench
=======================  ======================================================
B tdata tlast tuser      One beat, with a 17-bit ``tuser`` (start of frame,
                         SLOT, LIM and TAG)
FLIP row bit             Invert bit 0 to 311 of row 0 to 63 of the column
                         memory model, in the layout of section 6.3 of the
                         specification. The decoder's FLIP names a memory and
                         a word instead.
R<k> H w0 ... w(k−1)     Expected result of k = 1 to 5 beats, the status word
                         first. H is the model's head count of the job
                         (section 5.6 of the specification), 0 for an error
                         result.
R<k>A H w0 ... w(k−1)    As R<k>, or the aborted result of the same job
=======================  ======================================================

The aborted result of a job is its status word alone, with the TAG and SLOT of
the expected status, OUTCOME 3, CAUSE 1 and all other fields zero. Numbers
are hexadecimal, H included. A line that does not parse, a frame cut short by
the end of ``stim.txt`` or an RSTA that is not followed by one F and one APB
command fails the case before reset.

1.3 Options
-----------

The options are plusargs. Those in ``plusargs.txt`` apply unless the command
line gives the same name, and a name that the testbench does not know fails
the case. The options are listed in the following table.

======================  ========  ============================================
Plusarg                 Default   Meaning
======================  ========  ============================================
+case=folder            none      Case folder, required
+seed=n                 1         Seed of the gap and stall streams
+src_gap=p              20        Percent of cycles in which the source idles
+sink_stall=p           20        Percent of cycles in which TREADY is low
+watchdog=n             20000     Cycles without progress before the case
                                  fails
+drain=n                1000      Cycles after the last result to wait for
                                  extras
+max_latency_base=n     none      Fail if a result's latency exceeds n + H
+max_interval=n         none      Fail if the result interval exceeds n cycles
======================  ========  ============================================

The decoder's fixed ``+max_latency`` is replaced by ``+max_latency_base``,
because the limit of this block grows with the head count of each job.

1.4 Checks
----------

The scoreboard compares each result with the next expected line. The beat
count, the TLAST position and every bit must match. On a mismatch the log
gives the result index, the line of ``expect.txt``, both sets of beats, both
status words decoded field by field with the differing fields named, and the
codeword positions that differ. A result beyond the last expected one fails
the case, and so does a case whose count of start-of-frame beats differs from
its count of expected lines. APB responses are checked against each command
as in the decoder's testbench.

The port checker ``tb_grand_chk`` holds the assertions listed in the
following table. They are active from reset on and fail the case through the
testbench's failure count.

==================  ===========================================================
Assertion           Check
==================  ===========================================================
quiet_in_reset      ``s_axis_tready``, ``m_axis_tvalid`` and ``pready`` are low
                    while ``rst_n`` is low and in the two cycles after it
                    rises. The first two clock edges of the run are skipped,
                    as in the decoder's checker.
ready_within_frame  Once a beat after the first beat of a frame is accepted,
                    ``s_axis_tready`` stays high through the frame's TLAST
source_held         The testbench's own source keeps a stalled beat
result_held         A stalled result beat keeps TVALID, TDATA and TLAST
status_ends_error   A status beat carries TLAST exactly when its outcome is
                    error
result_length       No result is longer than five beats
setup_then_access   An APB setup phase is followed by its access phase
request_held        An APB request is unchanged until PREADY
mem_cmd_bounded     A MEM_CMD write gets PREADY within 48 cycles of its setup
                    phase
known_outputs       Outputs are known outside reset (four-state runs only)
==================  ===========================================================

The watchdog fails the case when no input beat, result beat or APB transfer
has completed for ``+watchdog`` cycles while a result is outstanding, a beat
is queued, an APB transfer is pending or an ``S`` or ``Q`` is waiting.

1.5 Latency and interval
------------------------

Section 13 of the specification counts the latency of a job from the later of
its last input beat and the end of the older job's search to the last beat of
its result. The last input beat is the accepted beat with TLAST of the job's
frame, seen at the port. The end of a search is not visible at any port. The
testbench takes it as the cycle in which the control unit accepts the older
job's search record, the handshake of ``search_ctrl_valid`` and
``ctrl_search_ready``, which are internal nets of ``hdo_grand_top`` read by
hierarchical reference. Jobs are numbered by the admission pulse
``ingest_ctrl_admit``, records are given to jobs in admission order, and an
abort (``ctrl_all_flush``) drops the admitted jobs that have no record yet.

The latency of each result with a codeword is measured, and the worst
latency and the worst latency minus H are printed with the result that gave
them. When ``+max_latency_base`` is given, a result fails when its latency
exceeds the base plus the H of its expected line. The limit applies to all
results of the folder, whatever its n and whatever the stalls of the result
stream. The interval is the time between the last beats of the first and the
last result, divided by the number of results less one, and it follows the
backpressure of the result stream. A limit that is given but cannot be
measured fails the case.

1.6 Reset
---------

``RST``, ``RSTA`` and ``RSTW`` work as in the decoder's testbench (Hondo-OSD
verification, section 1.6). ``RST`` asserts ``rst_n`` on a falling clock edge,
and the expected lines of the frames queued before it whose result has not
fully arrived are skipped. The job and record bookkeeping of the latency
measurement is cut back to the frames queued, so no later job is timed
against a lost one. ``RSTA`` presents the next frame's first beat and the next
APB setup phase at the first rising edge after reset, inside the synchronizer
cycles, and fails the case if either is not presented there. ``RSTW`` posts a
write of 1 to MEM_CMD and asserts ``rst_n`` a quarter period after the given
edge of that transfer. Its response is not checked, and the case reads the
column back with ``R2`` (old or new value) and the seven other columns of its
row with ``R``.

1.7 Verdict
-----------

A passing run prints the latency and interval lines and then
``CASE <name> PASS``, where the name is the last part of the folder's path,
and exits with status 0. A run ends at the falling clock edge after its first
error, prints ``CASE <name> FAIL: <first error>`` and exits with a nonzero
status. An assertion of the design's checkers can fail a run after the
verdict line, so a test passes only with both the pass line and a zero exit
status, which ``dv/run/results.py`` checks.

2 Reference model
=================

2.1 Structure
-------------

The reference model is the Python package ``dv/model/grand``, built on NumPy
and galois and written from the specification. It predicts each bit of each
result beat, the head count H of each job, the ECC events and the registers
that the cases read. It models no timing. The channel, the SECDED code and
the code helpers of the decoder's model are reused. The modules are listed in
the following table.

=============  ================================================================
Module         Content
=============  ================================================================
code_set.py    Parity-check matrices of the code set and the directed codes
reference.py   Guess order, head count, reference search, decoding of one
               frame, exhaustive ML
block.py       Register map, APB rules, column memory with SECDED, stream
               parser with its frame checks, admission, ECC events and log
               rule, abort, result beats and expected lines
cases.py       Case generator and the Golay figure of section 6.3
=============  ================================================================

2.2 Reference search
--------------------

The reference search shares nothing with the hardware's head and tail split.
For every logistic weight w from 0 up to LIM, it lists every partition of w
into distinct ranks no larger than min(n, 127), sorts the partitions of that
weight by the order of section 5.4 of the specification, XORs s0 with the
column of each rank of a guess and returns the first guess that gives
zero. It forms no head syndrome, no tail table and no head successor. Heads
and tails appear only in its sort key, because section 5.4 defines the order
in those terms. The ranking is a stable sort of the magnitudes, and the
codeword is hd with the positions of the guess's ranks inverted.

H is counted, not walked. For a decoded job of logistic weight LW the model
counts the sets of distinct parts from 9 to min(n, LIM) whose sum is at most
min(LIM, LW − 1), with the usual partition count, and for an abandoned job it
counts those with a sum of at most LIM.

2.3 Code set
------------

A code is held as its parity-check matrix, and column p is an r-bit integer
whose bit i is the entry of row i and column p. Codes built from a systematic
generator [I | P] take the check matrix [Pᵀ | I]. The codes are listed in the
following table.

===========  ===========  ==  ==================================================
Name         (n, k)       r   Construction
===========  ===========  ==  ==================================================
hamming16    (16, 11)     5   Column p < 15 holds p + 1 in bits 0 to 3, and
                              bit 4 is an overall parity row
golay24      (24, 12)     12  The decoder model's extended Golay generator
bch127       (127, 113)   14  BCH generator polynomial from galois,
                              systematic
ebch256      (256, 239)   17  BCH (255, 239) from galois with overall parity
random256    (256, 224)   32  Random 224 x 32 parity part from seed 2256
===========  ===========  ==  ==================================================

The directed cases add a single parity check (16, 15) with r = 1, a (17, 1)
code whose nonzero word covers positions 0 to 7, systematic codes with a
random parity part for a given n, r and seed, and (40, 8) codes with random
columns in which chosen sets of ranks are made dependent.

2.4 Channel
-----------

Channel frames use the decoder model's BPSK over AWGN and its 6-bit quantizer
(Hondo-OSD verification, section 2.3). Directed frames set the magnitude of
each position and invert the sign at chosen ranks of the resulting order. A
magnitude of 0 reads as hard decision 0, so a sent one there is an error.
Random draws come from NumPy generators with fixed seeds.

2.5 Model tests
---------------

The pytest files ``test_grand_reference.py``, ``test_grand_codes.py`` and
``test_grand_block.py`` in ``dv/model/tests`` run under ``make test`` with the
decoder's model tests. They check the following.

* The head counts of section 5.6 (9, 85, 582, 3,126 and 14,250 for L = 16 to
  80) and the guess counts (169 to 158,745 for L = 16 to 64), the start of the
  head order, the order within one weight, parts capped by n, and that a
  nine-part head needs n ≥ 17.
* The reference search against a brute force that sorts every subset of ranks
  by the key of section 5.4, at n = 16 for 12 random codes, s0 and LIM, a
  hand-made (16, 12) example with a tie of equal magnitudes, H of decoded and
  abandoned jobs, and H of single flips at ranks 64, 60 and 40 at n = 256,
  whose one-part head is the last head of its weight.
* Exhaustive ML on a small codebook and σ = 0.8913 for n = 24, k = 12 at 1 dB.
* For each code, the rank of the check matrix and of the generator and a zero
  product of the two, the sizes of the code set, zero syndromes of codewords,
  the weight set {0, 8, 12, 16, 24} of the Golay code and the minimum weight 4
  of the Hamming code.
* The 39-bit column layout, correction of every single flip of 39 bits, the
  flag on all 741 double flips and the logged syndromes.
* Register reset values and map, field masks and the geometry lock, memory
  command rules, the read-modify-write that keeps row neighbours, the status
  word, the beat count of saturated results, counters, frame errors, slot
  validity, ECC events and the ECC_LOG rule, the saturated outcome and aborted
  results.

3 Test cases
============

3.1 Generation
--------------

``make cases`` runs the generators of ``dv/model``, among them ``python3 -m
dv.model.grand.cases``, which writes every generated folder of
``dv/tests/cases/grand`` from fixed seeds and prints one summary line per
folder and the Golay figure of section 6.3. It accepts case names, writes
elsewhere with ``--directory`` and skips the Golay figure with ``--no-ml``.
Writing every folder into a build folder with that command took 28 s. Each
generated folder starts from reset, loads its slots column by column through
MEM_ADDR, MEM_DATA and MEM_CMD, and enables them. Its files begin with the
folder's name and summary and say that they are generated. The folders
smoke_codeword and smoke_hamming16 are written by hand.

3.2 Case list
-------------

The folders are listed in the following table. Unless stated, the testbench
defaults for gaps and stalls apply.

========================  =======  ==============================================
Case                      Results  Content
========================  =======  ==============================================
acceptance_short          700      Acceptance, section 3.3
acceptance_golay24        500      Acceptance, section 3.3
acceptance_bch127         500      Acceptance, section 3.3
acceptance_ebch256        450      Acceptance, section 3.3
acceptance_random256      450      Acceptance, section 3.3
acceptance_mixed256       400      Acceptance, section 3.3
rate_random256            200      random256 frames at 5.5 to 7 dB kept by the
                                   model for H ≤ 32, without gaps or stalls
worst_random256           4        Twice an abandoned random256 job at LIM 64
                                   (H = 3,126) with a codeword frame queued
                                   behind it
directed_guesses          30       (64, 32) code: LW 0, ranks 1 and 2, head (9),
                                   a full tail, a match at LW = LIM and at
                                   LIM + 1, a flip at rank LIM + 1, LIM 0 and 1,
                                   a flip at rank 64 with LIM 127, a five-part
                                   head and 16 random rank sets at LIM 5 to 33
directed_ties             6        Equal-LW guesses decided by tail index, head
                                   weight and head order, on (40, 8) codes
directed_nine_parts       6        Heads of nine parts with and without tail
                                   ranks on the (17, 1) code, at LIM 127, 120
                                   and 119
directed_magnitudes       54       Every magnitude 0, 1, 17 or 31 with errors at
                                   chosen ranks, 1 to 20 zero magnitudes, and
                                   magnitudes of 0 and 31 only, on golay24 and
                                   random256
directed_codes            80       Four pairs of codes loaded back to back on
                                   both slots, with n of 16, 17, 24, 127, 250
                                   and 256 and r of 1, 5, 12, 14, 16, 17 and 32,
                                   alternating frames at LIM 48
directed_saturated        15       Saturated counts from 0 to 256 at SAT_LIMIT
                                   511, 255, 0 and 100, and frames with every
                                   symbol saturated, decoded and abandoned
directed_saturated_beats  40       Saturated results of 1 + ceil(n/64) beats for
                                   ten codes with n from 16 to 256, including
                                   n = 64, 65, 128, 129, 192 and 193
directed_frame_errors     44       Beats outside a frame, early, first-beat and
                                   missing TLAST, start of frame on beat 1 and
                                   on the last beat, a disabled slot, seven
                                   invalid geometries and the valid limits,
                                   between good frames, with the counters
directed_fifo_full        18       Sink held after 0, 3 and 7 beats under six
                                   n = 256 jobs, so the FIFO holds two results
                                   and a first beat waits
directed_lane_junk        40       Random bits [7:6], random lanes past n − 1
                                   and random ``tuser[16:1]`` on later beats
directed_ecc_single       24       Single flips in data, check and parity bits
                                   of both slots, APB reads that correct
                                   without logging, two events in one row and
                                   in two rows, a length-error frame that
                                   gathers, a configuration-error frame that
                                   does not, and an unused column
directed_ecc_double       16       Double flips in four columns, the other slot
                                   decoding at once, the repair sequence and a
                                   decode after it
directed_ecc_rmw          4        A column write beside a column with two
                                   flips and one with one flip in the same row,
                                   which keeps both errors
directed_ecc_log          12       An uncorrectable column kept in ECC_LOG over
                                   corrected ones in its row and in a later row
                                   until VALID is cleared, an uncorrectable
                                   column over a logged corrected one, and three
                                   uncorrectable columns repaired together
directed_unused_columns   28       BCH (127, 113) and a (17, 8) code, whose last
                                   row holds columns that are never written,
                                   with flips there
directed_single_flips     15       Single flips at ranks 16, 18, 9, 40 and 1 at
                                   n = 256 and LIM 64, without gaps or stalls
directed_late_head        3        Single flips at ranks 64, 60 and 40 at
                                   n = 256 and LIM 64, each matched by a
                                   one-part head with an empty tail, without
                                   gaps or stalls
directed_abort            45       Abort with nothing in flight, with two
                                   results held by the sink and two jobs behind
                                   them, with a held first beat, a second
                                   abort while pending, an abort of a frame
                                   being received, and aborts 1 to 4,000 cycles
                                   after an abandoned n = 256 job (A forms)
directed_abort_jobs       18       STATUS.JOBS and ABORT_PENDING while aborted
                                   results wait for FIFO room, and aborts 300
                                   and 1,500 cycles into an abandoned search
directed_reload           250      Slot 1 reloaded with three codes while slot 0
                                   decodes ebch256, then interleaved frames,
                                   with 25 % gaps and stalls
directed_registers        5        Reset values, unmapped addresses, PADDR[1:0],
                                   field masks, read-only registers, byte
                                   strobes, the geometry lock, MEM_CMD errors,
                                   counters, W1C and write-to-clear
directed_interrupt        4        Each interrupt source alone against ``irq``,
                                   masked by IRQ_ENABLE and cleared by W1C
directed_reset            60       Reset in mid-frame, resets 5 to 400 cycles
                                   into bursts of four jobs with a frame and an
                                   APB access in the first cycle after (RSTA),
                                   memories read back, and a reset with the
                                   result stream held
directed_reset_write      7        Reset a quarter period after edges 0 to 10 of
                                   a column write, with the column and its row
                                   read back
smoke_codeword            1        Hamming (16, 11) codeword frame, ID and reset
                                   values
smoke_hamming16           11       Frames, registers, one ECC event, an abort
                                   with three jobs, RST, RSTA and RSTW
========================  =======  ==============================================

3.3 Acceptance and targets
--------------------------

The acceptance set is six folders with 3,000 frames in all. Each loads two
codes into the two slots and sends two thirds of its frames on slot 0 and one
third on slot 1, in random order, with 25 % source gaps and 25 % sink stalls.
Each result is compared bit for bit with the model. The folders are listed
in the following table.

====================  ======================  ==========================  =========  ======
Case                  Slot 0, slot 1          Eb/No (dB)                  LIM        Frames
====================  ======================  ==========================  =========  ======
acceptance_short      hamming16, golay24      1 to 5, 1 to 5              40, 64     700
acceptance_golay24    golay24, hamming16      1 to 5, 1 3 5               64, 127    500
acceptance_bch127     bch127, golay24         4 to 7, 2 to 4              64, 48     500
acceptance_ebch256    ebch256, bch127         4.5 5 6 7, 5 6 7            64, 64     450
acceptance_random256  random256, ebch256      5 5.5 6 7, 5 6 7            64, 48     450
acceptance_mixed256   random256, ebch256      5.5 6 7, 5 6 7              48, 64     400
====================  ======================  ==========================  =========  ======

The targets of section 13 of the specification and the folders that check
them are given in the following table.

========================  ================================  ===================================
Target                    Limit in the testbench            Folders
========================  ================================  ===================================
Exactness                 Every bit of every result         Every folder
Latency, n = 256          200 + H, by                       The six acceptance folders,
                          ``+max_latency_base=200``         rate_random256, worst_random256,
                                                            directed_codes,
                                                            directed_single_flips,
                                                            directed_late_head
Worst case                200 + 3,126 for an abandoned      worst_random256
                          job at n = 256 and LIM 64
Rate, n = 256, H ≤ 32     One result per 100 cycles, by     rate_random256
                          ``+max_interval=100``
========================  ================================  ===================================

The acceptance folders apply the latency limit under 25 % sink stalls, where
the specification states it with the result stream ready, and to their codes
below n = 256 as well.

4 Unit testbenches
==================

4.1 Search
----------

``tb_grand_search`` (file list ``dv/unit/grand_search/tb.f``) drives
``hdo_grand_search`` with tokens, column banks and s0 and takes its records,
with the unit's checker bound in. Four instances run side by side, as listed
in the following table. The run fails unless each checks at least 60 jobs.

=========  ====  ====  ===========  ============
Instance   n     r     Random jobs  Jobs checked
=========  ====  ====  ===========  ============
n16 r4     16    4     1,500        1,954
n17 r4     17    4     1,500        1,954
n17 r12    17    12    800          1,082
n256 r32   256   32    1,200        1,597
=========  ====  ====  ===========  ============

Expected records come from ``tb_grand_search_ref``, a search in
SystemVerilog that tests all partitions of each weight, as the Python
reference does. Each record (found flag, LW, HW, head parts and tail) must
equal it, and for an abandoned job the reference must have tested as many
guesses as exist up to LIM. Each timed job must end within 40 cycles
beyond the heads that the search visits. Those are the heads of H and, for a
result with an empty tail, the heads of weight LW up to its own.

The directed jobs cover a codeword and rank 1, LIM 0, single flips in the
head, LW at LIM and one above it, ties in tail index and in head order,
head () ahead of head (9), error tokens that are not searched, nine-part
heads (r ≥ 11), and at n = 256 flips at ranks 16, 18, 64 and 80, head (71 9),
parts above n under a high LIM and abandoned searches at LIM 16, 32, 48 and
64 with 9, 85, 582 and 3,126 heads. Random jobs follow with random record
backpressure and token gaps. Bank entries at and above n hold random values,
and the free bank is overwritten while a job searches. Flushes and resets are
then given at random delays with zero, one or two jobs inside, no record may
follow, and the next job, offered in the first cycle after, must decode.

4.2 Ranking
-----------

``tb_grand_rank`` (file list ``dv/unit/grand_rank/tb.f``) drives
``hdo_grand_rank`` at n up to 256 as ingest presents a job, models the memory
port and gather, and has the unit's checker bound in. The reference ranks are
a stable insertion sort of the magnitudes. The testbench checks the token
handed to gather, that row reads come under the claim, with the port free,
after the token and on consecutive cycles, that each placement row arrives
two cycles after its read with the right framing and used lanes, and the rank
of each position.

The jobs cover uniform, few-level, equal, zero, sparsely zero, high and
descending magnitudes at n = 256 and 16, lengths of 17, 127 and 255,
length-error and configuration-error tokens, column accesses of 1 to 12
cycles that hold the port with a slow gather, flushes at each delay from 0
to 44 cycles, 400 random jobs with gaps between histogram beats, and 10 resets
in mid-job, each followed by a job. The time from token to last placement row
at n = 256, with the port and gather ready, must not exceed 36 cycles.

5 Checkers
==========

Each unit of the block has a checker module in ``rtl/sva``, bound into it
and listed in ``rtl/hdo_grand_sva.f``, so its concurrent assertions run in
every top-level case. The unit testbenches compile the checker of their
unit. The decoder's RAM checker is bound to the shared RAM wrapper as well.
The checkers also hold cover properties, which no run reports yet
(section 7).

The ingest checker asserts the properties in the following table.

=================  ============================================================
Group              Assertions
=================  ============================================================
Stream             ``s_axis_tready`` low in reset, known, low while a first
                   beat is held, high through an admitted frame and high when
                   nothing is held
Admission          Only when allowed, not in a flush cycle and from the held
                   beat, never in two cycles running, contexts alternating,
                   token known with no cause or a configuration cause, one job
                   inside at a time
Histogram beats    Only inside a frame without configuration error, first
                   flag and used lanes as n gives them, magnitudes equal to
                   the symbol bank, all beats before the token
Token to ranking   Held while not taken, known, never overwritten, of the open
                   job, taken once, saturated count at most n, nothing after a
                   flush
Symbol banks       A bank changes only while its own job is open
=================  ============================================================

The ranking checker asserts the properties in the following table.

=================  ============================================================
Group              Assertions
=================  ============================================================
Tokens             Ready only when idle, the token passed to gather unchanged
                   with its rows flag, held while not taken, taken once,
                   nothing after a flush, histogram beats only while idle
Memory claim       Claimed after a job with rows is taken, held until the last
                   row read and then released
Row reads          Only under the claim and after the memory is ready, from
                   row 0 of the slot, on consecutive rows to row (n − 1)/8,
                   and only once gather has the token
Placement          Each row exactly two cycles after its read, known, framed
                   and with used lanes below n, ranks of a row below n,
                   distinct and new, and after the last row every rank below
                   n taken with magnitudes ascending and equal magnitudes in
                   position order
=================  ============================================================

The gather checker asserts the properties in the following table.

=================  ============================================================
Group              Assertions
=================  ============================================================
Tokens             One job at a time, its offer held until taken, context and
                   slot kept, and the code-memory cause set exactly when a
                   job without an earlier cause met an uncorrectable column
End of gather      One done pulse per job with rows, no later than its offer
Rows               In order and framed, used lanes below n, bank writes,
                   permutation entries and ECC events only for positions
                   below n, events of the job's slot with a nonzero syndrome,
                   no row in flight when a new job clears the banks
Published banks    s0, columns and permutation of a context unchanged from
                   hand-over to the search until the next job with rows of
                   that context
=================  ============================================================

The search checker asserts the properties in the following table.

=================  ============================================================
Group              Assertions
=================  ============================================================
Handshakes         Start pulse equal to the token handshake, record held while
                   waiting, no record after a flush
Jobs               At most two inside, no record without a token, records in
                   job order
Record             Zero guess for an unsearched or abandoned job, head parts
                   descending from 9 up, LW and HW equal to the parts and tail,
                   LW at most LIM
Heads              Strictly increasing head order within a job, weight below
                   the best LW, parts from 9 to min(n, LIM) summing to the
                   weight, and each head syndrome equal to s0 XOR the bank
                   columns of its parts, formed by the checker
=================  ============================================================

The control unit carries six checkers, listed in the following table.

=========================  ====================================================
Checker                    Assertions
=========================  ====================================================
hdo_grand_ctrl_chk         Admission contexts alternate with no cause or a
                           configuration cause, search records held and known,
                           a zero guess for a job with a cause, no gather
                           done, search start or record in the cycle after a
                           flush, and hard decisions and permutation of a job
                           unchanged until its rebuild commits
hdo_grand_ctrl_seq_chk     At most two jobs and at most one ahead of the
                           search, admission only under the rule and never in
                           two cycles running, search start and commit only
                           for a job in flight, gather pending only for the
                           job ahead of the search, a one-cycle flush only
                           while an abort is pending, no admission or search
                           start after it, gather status cleared by it and
                           aborted results only after it
hdo_grand_ctrl_mem_chk     No APB access starts under the claim, ready only
                           when claimed with the port free, row reads drive the
                           requested row, read data changes only after a read,
                           an access starts when idle and ends once within 48
                           cycles, and a write comes once, right after the read
                           of its own row, with the new column and fresh check
                           bits in its lane and the seven other columns exactly
                           as read
hdo_grand_ctrl_regs_chk    APB setup, access and response rules, PREADY within
                           a bound, known read data and ``irq``, column writes
                           only to a disabled slot without a pending gather,
                           ECC counters at most 0xFFFF, stepping by at most
                           eight and saturating, job counters stepping by at
                           most one, and the ECC_LOG rule of section 9.2 of the
                           specification (an uncorrectable entry kept until
                           VALID is cleared, the event of the highest position
                           taken, clear and hold)
hdo_grand_ctrl_result_chk  Two results at most, no record taken while an abort
                           is pending, rebuild emptied by a flush, aborted
                           results only with an empty rebuild, head parts
                           within the ranks of their level, no FIFO overflow or
                           underflow, beats in order with TLAST on the result's
                           last beat, TLAST low while idle, stalled beats held
                           and known
hdo_grand_flow_chk         Search start and record acceptance for jobs in the
                           right state, records in admission order with their
                           tag and slot, STATUS.JOBS equal to the jobs in
                           flight, FIFO room, each status beat of the oldest
                           job with the cause of its record or the aborted
                           cause, result length, and with ``m_axis_tready``
                           high a result within 12 cycles of its record, a
                           record wait of at most 5 cycles and an abort done
                           within 11 cycles, and the admission and record
                           acceptance rules as specified
=========================  ====================================================

6 Measured results
==================

6.1 Top-level cases
-------------------

The figures of the following table were measured by ``make test`` in the
simulator with SEED = 1. The interval of a folder with stalls includes them,
so only rate_random256 gives the rate.

=====================  ==========  =======  ========  ========  ==============  ======
Case                   n           Worst    Worst     Interval  Limits          Result
                                   latency  minus H
=====================  ==========  =======  ========  ========  ==============  ======
acceptance_short       16, 24      205      27        18.14     200 + H         Pass
acceptance_golay24     24, 16      153      31        20.33     200 + H         Pass
acceptance_bch127      127, 24     301      58        39.35     200 + H         Pass
acceptance_ebch256     256, 127    3,186    75        115.20    200 + H         Pass
acceptance_random256   256         3,184    150       121.41    200 + H         Pass
acceptance_mixed256    256         643      72        88.53     200 + H         Pass
rate_random256         256         83       65        73.99     200 + H, 100    Pass
worst_random256        256         3,186    60        1,088.00  200 + H         Pass
directed_codes         16 to 256   643      67        263.35    200 + H         Pass
directed_single_flips  256         296      90        110.50    200 + H         Pass
directed_late_head     256         3,184    355       none      200 + H         Fail
=====================  ==========  =======  ========  ========  ==============  ======

The abandoned job of worst_random256 at LIM 64 took 3,186 cycles, 60 beyond
its 3,126 heads, against the limit of 3,326. The frames of rate_random256
left at one per 73.99 cycles against the target of one per 100. The other
folders of section 3.2 carry no latency or interval limit, and all of them
pass. Their figures follow the stalls that they set up and are not targets.

The first result of directed_late_head, a flip at rank 64, took 3,184
cycles against 200 + H = 3,029, and the case stops there (section 7.2).

The ``make test`` run of the block's two unit tests and 34 folders took
31.6 s with JOBS = 3 on a machine shared with other runs.

6.2 Unit and model tests
------------------------

The unit figures of the following table were measured in the same
``make test`` run. The model tests of the block, a selection of the suite that
``make test`` runs, were measured by
``python3 -m pytest -q dv/model/tests -k grand``.

=======================  ======================================================
Test                     Result
=======================  ======================================================
unit/grand_search        Pass, 6,587 jobs and 0 errors in 158,761 cycles. At
                         n = 256 and LIM 64 an abandoned search visited 3,126
                         heads in 3,134 cycles, and no timed job took more
                         than 20 cycles beyond its heads.
unit/grand_rank          Pass, 507 jobs and 10,164 placement rows with 0
                         errors. Token to last placement row took 36 cycles at
                         n = 256 and 6 cycles at n = 16.
Model tests              78 passed in 17.1 s
=======================  ======================================================

6.3 Golay code against maximum likelihood
-----------------------------------------

The ORBGRAND generator that ``make cases`` runs decodes 20,000 Golay frames at
3 dB with LIM = 64 in the reference model and compares the frame errors with
exhaustive ML over all 4,096 codewords of the same frames. It printed the
following line.

.. code-block:: text

   golay24 at 3 dB, LIM 64: 269 frame errors in 20000 frames (0 abandoned), exhaustive ML 231, ratio 1.165

The ratio is a measured figure, and no limit applies to it. It comes from the
model alone. The hardware is not run on these frames, and its agreement with
the model rests on the Golay frames of the acceptance set.

7 What was not run
==================

7.1 Checks not run
------------------

The following checks have not been run on the ORBGRAND block.

* Line and branch coverage. ``make coverage`` leaves out the block's unit
  tests and cases, and no exclusion list exists for its files.
* Cover points. The checkers hold cover properties, but no run reports their
  hits.
* Formal proofs. ``formal`` holds the decoder's proofs only, and none of the
  properties of the block has been proved.
* Mutants. No mutant table of the block (``dv/mutants/grand_table.tsv``) has
  been drawn, so no mutant of the block has been run.
* Synthesis, timing at 600 MHz, layout, equivalence and netlist tests.
* The Verilator runs of ``make test-verilator``, and ``make lint`` and
  ``make elab``, whose results are not recorded here.

7.2 Known issues and limits
---------------------------

* directed_late_head fails its latency limit. H of section 5.6 counts the
  heads of weight below LW, but a result with an empty tail is reached only
  after the heads of weight LW that come before its own. A single flip at
  rank 64 at n = 256 and LIM 64 visits 296 of them, so the job took 3,184
  cycles against 200 + H = 3,029. The flip at rank 64 with LIM 127 in
  directed_guesses (n = 64) shows the same at 334 cycles beyond H, in a folder
  without a latency limit. The search unit testbench budgets these heads, so
  it passes.
* The end of the older job's search is taken at the record handshake, which
  comes a few cycles after the last head and later still when the record
  waits for room in the result FIFO. The measured latency can therefore be
  shorter than the specification's by those cycles.
* directed_lane_junk relies on the decoder's lane rules, by which lane bits
  [7:6] and ``tuser[16:1]`` after the first beat are ignored.
* directed_unused_columns tests the unused columns only when the memory starts
  from random values, as the simulator options of ``make test`` give, because
  nothing is written at or above n.
* After each abort of the sweep in directed_abort the counters are not read,
  because they depend on where the abort fell. The results near each abort
  use the A forms, so either outcome passes.
* The assertion known_outputs of the port checker acts only in a four-state
  run, and the runs of the block so far starts the design from two-state
  values.
* ``irq`` is checked only where a case gives ``IRQ``, results lost to a reset
  are not compared, and outside ``RSTW`` no APB transfer is in progress when
  ``rst_n`` asserts.
