==========================
Hondo-OSD verification
==========================

1 Testbench
===========

1.1 Structure
-------------

The top-level testbench (``tb_top``, file list ``dv/tb/tb.f``) replays one case
folder against ``hdo_top``. It reads the case's stimulus and expected results
before reset, drives the two streams and APB from its own components, scores
every result in order and ends with one verdict line. The same sources run in
the simulator and in Verilator. The components are listed in the following
table.

=================  ===========================================================
Component          Job
=================  ===========================================================
tb_top             Clock, reset, command sequencer, result timing, watchdog
tb_top_pkg         Case reader, scoreboard, status decoder, random streams
tb_axis_source     Input stream source with random idle gaps
tb_axis_sink       Result stream sink with random backpressure, result
                   collection by TLAST, stall stability assertions
tb_apb_master      APB4 setup and access phases, waits for PREADY
tb_top_chk         Port assertions, bound into ``hdo_top``
=================  ===========================================================

Every random choice comes from a xorshift stream of its own, seeded from
``+seed`` and the component, so a case sees the same gaps and stalls in both
simulators. The design itself starts from random values, which the simulator
options of the test targets provide.

1.2 Case files
--------------

A case is a folder under ``dv/tests/cases`` that contains ``stim.txt``,
``expect.txt`` and, optionally, ``plusargs.txt``. Numbers are hexadecimal
without a prefix and ``#`` starts a comment. The commands of ``stim.txt`` are
executed in order and are listed in the following table.

========================  ====================================================
Command                   Action
========================  ====================================================
W addr data               APB write with PSTRB = f, PSLVERR must be 0
WS addr data strb         APB write with the given PSTRB, PSLVERR must be 0
WE addr data              APB write, PSLVERR must be 1
R addr expect mask        APB read, (PRDATA & mask) must equal expect and
                          PSLVERR must be 0
RE addr                   APB read, PSLVERR must be 1
F nbeats                  Queue the frame given by the next nbeats lines
B tdata tlast tuser       One beat of the frame being queued
S                         Wait until every queued beat is sent and every
                          result of the frames queued so far has arrived
C cycles                  Wait the given number of clock cycles
FLIP mem word bit         Invert one stored bit of a memory model (0 slot 0,
                          1 slot 1, 2 pattern table), in the stored layout
RST cycles                Hold ``rst_n`` low for the given number of cycles
========================  ====================================================

Queuing a frame does not block, so the APB commands that follow run while the
source sends it. An abort is written as ``W 004 1``.

``expect.txt`` holds one line per result in result order, with 64-bit words.
Its lines are listed in the following table.

==========================================  ===================================
Line                                        Result
==========================================  ===================================
R4 status message codeword_lo codeword_hi   Four-beat decoded result
R1 status                                   One-beat error or abort result
R4A status message codeword_lo codeword_hi  As R4, or the aborted result of the
                                            same job
R1A status                                  As R1, or the aborted result of the
                                            same job
==========================================  ===================================

The aborted result of a job has the TAG and SLOT of the expected status,
OUTCOME 3, CAUSE 1 and every other field zero. Whether a job near an abort is
aborted depends on timing, so the lines of the jobs that may be in flight when
``W 004 1`` takes effect use the A forms. A line that does not parse fails the
case before reset.

Every accepted start of frame makes exactly one job and one result, so ``S``
waits for as many results as start-of-frame beats have been queued.

1.3 Options
-----------

The options are plusargs. Those in ``plusargs.txt`` apply unless the command
line gives the same name, and a name there that the testbench does not know
fails the case, so a misspelt limit cannot pass unchecked. The options are
listed in the following table.

================  ========  ====================================================
Plusarg           Default   Meaning
================  ========  ====================================================
+case=folder      none      Case folder, required
+seed=n           1         Seed of the gap and stall streams
+src_gap=p        20        Percent of cycles in which the source idles
+sink_stall=p     20        Percent of cycles in which TREADY is low
+watchdog=n       20000     Cycles without progress before the case fails
+drain=n          1000      Cycles after the last result to wait for extras
+max_latency=n    none      Fail if a measured latency exceeds n cycles
+max_interval=n   none      Fail if the result interval exceeds n cycles
================  ========  ====================================================

1.4 Checks
----------

The scoreboard compares each result with the next expected line. The beat
count, the TLAST position and every bit must match, and a result with no TLAST
by its fourth beat is closed and compared as it stands. On a mismatch the log
gives the result index, the line of ``expect.txt``, both sets of words and both
status words decoded field by field, with the fields that differ named. A
result beyond the last expected one fails the case.

APB reads and writes are checked against the command. The following
assertions are active from reset on.

* The result stream keeps TVALID, TDATA and TLAST stable while TREADY is low.
* ``s_axis_tready``, ``m_axis_tvalid`` and ``pready`` are low while ``rst_n``
  is low and in the two cycles after it rises. The check skips the first two
  clock edges of the run, because a flop behind the reset synchronizer whose
  random start value is already low sees no falling reset edge and clears
  only at the first edge.
* Once a beat after the first beat of a frame has been accepted,
  ``s_axis_tready`` stays high until a beat with TLAST or start of frame is
  accepted. A frame without TLAST on its last beat is thereby taken to run
  to the next TLAST, through which its beats are discarded.
* Outputs are never unknown outside reset (this check only acts in a
  four-state run).

The watchdog fails the case when no input beat, result beat or APB transfer
has completed for ``+watchdog`` cycles while a result is outstanding, a beat is
queued, an APB transfer is pending or a ``S`` is waiting.

1.5 Measurements
----------------

For every four-beat result, the latency is the number of cycles from the
accepted last beat of its frame to the accepted last beat of the result. The
worst latency is printed. The interval is the time between the last beats of
the first and the last result, divided by the number of results less one.
Both figures follow the result stream's backpressure, so a case that measures
them sets ``+sink_stall=0`` and ``+src_gap=0``. A limit that is given but
cannot be measured fails the case.

1.6 Reset
---------

``RST`` asserts ``rst_n`` on a falling clock edge. The source drops its queue
and the sink drops a partly received result, as stream peers that share the
reset. Every job of a frame queued before the reset whose result has not
fully arrived is lost, and its expected line is skipped. Expected lines must
therefore be written for every start of frame, including those lost. The
command after ``RST`` starts in the first cycle after ``rst_n`` rises.

1.7 Verdict
-----------

The last line of a passing run is ``CASE <name> PASS``, where the name is the
case folder's name, and the run exits with status 0. A run ends at the falling
clock edge after its first error. It prints ``CASE <name> FAIL: <first
error>`` and exits with a nonzero status. An assertion of the design's own checkers can fail a
run after the verdict line is printed, so a test passes only with both the
pass line and a zero exit status.

1.8 Limits
----------

The testbench does not observe ``irq`` beyond a check that it is known. The
interrupt is checked only through IRQ_STATUS reads in the cases. Results lost
to a reset are not compared, and an APB transfer is never in progress when
``RST`` asserts, because commands run one at a time.

2 Reference model
=================

2.1 Structure
-------------

The reference model is a Python package in ``dv/model`` built on NumPy and
galois. It is written from doc/interface.rst and predicts every bit of every
result beat, the ECC events that a job commits and the registers that the
cases read. It models no timing, so a case reads a register that depends on
job progress only after ``S``. The modules are listed in the following table.

=============  ================================================================
Module         Content
=============  ================================================================
codes.py       Generator matrices of the regression codes
channel.py     BPSK over AWGN and the 6-bit quantizer
secded.py      SECDED code of the generator and pattern memories
decoder.py     Ranking, reduction, re-encoding, candidates, metric, best and
               runner-up, BGWG and GMD, outcome, errors and ECC events of one
               job, and exhaustive ML
block.py       Register map, APB access rules, memory images and the input
               stream parser with its frame checks
patterns.py    Test-pattern tables by simulation
gen_cases.py   Top-level cases
=============  ================================================================

2.2 Codes
---------

Every generator is systematic on columns 0 to k−1. The codes are listed in the
following table. The minimum distance is checked over all 2^k codewords where k
is at most 24. For the (128,64) code it rests on the BCH bound of the (127,64)
generator and the even weight of the extended code.

==========  ===============  ==================================================
Name        (n, k, d)        Construction
==========  ===============  ==================================================
hamming74   (7, 4, 3)        Matrix of the thesis example (section 2.2.2),
                             thesis column c in bit c−1
bch15       (15, 7, 5)       BCH generator polynomial, row-reduced
golay24     (24, 12, 8)      Cyclic (23,12) Golay code with overall parity
qr48        (48, 24, 12)     Degree-23 factor of x^47 + 1 (quadratic residue
                             code) with overall parity
ebch128     (128, 64, 22)    Narrow-sense BCH (127,64) with overall parity
==========  ===============  ==================================================

2.3 Channel and quantizer
-------------------------

Codeword bit 0 is sent as +1 and bit 1 as −1, with Gaussian noise of
σ = sqrt(1 / (2 R Eb/No)), which gives σ = 0.8913 for the Golay code at 1 dB.
The received level y is quantized to v = round(y / q), clipped to −32 to 31.
The step is q = μ / 32, where μ is the mean of the largest of n noisy levels
at the given σ. This places full scale where the thesis's block normalization
places it, with six bits over ±1 (Gortan, "Otimização de algoritmos de
decodificação de códigos de bloco por conjuntos de informação visando sua
implementação em hardware", UTFPR 2011, sections 3.4.1 and 3.4.2). The
computed μ matches the thesis's tables 3.11 to 3.13 to within 0.001. About
60 % of frames then hold at least one saturated symbol at every Eb/No.

Note that GMD compares against a full scale of 31, so at this step it rarely
certifies below 7 dB. The GMD cases therefore end with frames at 9 to 13 dB.
Every random draw comes from a NumPy generator with a fixed seed.

2.4 Pattern tables
------------------

The tables in ``dv/model/tables`` are generated by ``patterns.py`` with the
method of the thesis (section 3.1.4.4). Random frames at 3 dB are ranked and
reduced at five magnitude bits, and the hard-decision errors on the window
positions of the MRB form one mask per frame. Masks are ordered by falling
count, ties by weight and then by value, and the table is padded with the
unseen masks in the same order. The tables are listed in the following table.

==========  =======  =======  ====
Table       Entries  Frames   Seed
==========  =======  =======  ====
hamming74   16       20,000   101
bch15       128      20,000   102
golay24     1,024    20,000   103
qr48        1,024    20,000   104
ebch128     1,024    4,000    105
==========  =======  =======  ====

2.5 Model tests
---------------

The pytest suite in ``dv/model/tests`` runs under ``make test``. It checks n,
k and d of every code, the Hamming (7,4) column sets of the thesis (columns 1,
2, 5 and 7 dependent with the fourth the sum of the others, columns 4 to 7
independent), that exactly 3,240 of the 6,435 seven-column subsets of the
(15,7,5) code are independent, σ and the thesis's block maxima, correction of
every single flip and detection of every double flip of both SECDED codes,
the runner-up case of 30, 45, 40 and 80 (best 30, runner-up 40), and that
every output message re-encodes to its codeword. On the Golay and (15,7,5)
codes, 400 frames for each stop rule and each of B = 3, 4 and 5 are decoded,
and every certified frame must equal exhaustive ML, with at least 30 certified
frames in each run. Further tests cover the ECC event rules, rank shortfall
and the frame checks.

3 Test cases
============

3.1 Generation
--------------

``make cases`` runs ``dv/model/gen_cases.py``, which writes every case folder
from fixed seeds. Each case starts from reset, loads the code slots and the
pattern entries it uses through the indirect memory registers and then enables
the slots. Lanes past n, bits [7:6] of every lane and ``tuser[21:1]`` of
beats after the first carry random values, which the decoder must ignore.
Only hamming74_smoke sends clean beats.

3.2 Case list
-------------

The cases are listed in the following table. Unless stated, frames are spread
evenly over 1 to 5 dB and the testbench defaults for gaps and stalls apply.

==================  =======  ==================================================
Case                Results  Content
==================  =======  ==================================================
hamming74_smoke     8        Thesis (7,4) code, stop off, budget 4
golay_stop_off      100      Golay, budget 128, stop off
golay_bgwg          100      Golay, budget 128, BGWG
golay_gmd           120      Golay, budget 128, GMD, with 20 frames at 9 to
                             13 dB
bch15_stop_off      100      (15,7,5), budget 128, stop off
bch15_bgwg          100      (15,7,5), budget 128, BGWG
bch15_gmd           120      (15,7,5), budget 128, GMD, as golay_gmd
golay_budgets       64       Budgets 1, 3, 128 and 1,024 from a full table
golay_mag_bits      90       B = 3, 4 and 5, synchronized before each CONFIG
                             write
golay_runner        23       Frames found by search where best and runner-up
                             share a group, a later lane or group ties the
                             best, and certification falls on pattern 0,
                             mid-group or in the last group
mixed_codes         110      Golay in slot 0 and (15,7,5) in slot 1 loaded
                             while slot 0 decodes, then alternating frames
                             with stop on
saturation          63       Golay at 1 dB with SAT_LIMIT of 1, 0 and 24
frame_errors        25       Stray beats, early and missing TLAST, start of
                             frame inside a frame, disabled slot, reserved
                             stop rule, base + budget > 1,024, invalid
                             geometry and rank shortfall between good frames
sof_while_busy      12       A start of frame cuts a frame short while a
                             budget-1,024 job reprocesses, without gaps or
                             stalls
registers           3        Reset values, unmapped addresses, read-only
                             writes, CONFIG and slot field rules, byte
                             strobes, memory command errors, APB memory reads,
                             counters, W1C and write-to-clear
ecc_events          19       Single and double flips in both generator
                             memories and the pattern table, logged or dropped
                             by the commit rule, and the repair sequence
abort_backpressure  24       Aborts 40, 300 and 900 cycles after six
                             budget-1,024 jobs, with 90 % sink stalls
reset_traffic       28       Resets 3 to 700 cycles after four frames, a first
                             access after each reset, and decoding after it
golay_corners       39       Equal and zero magnitudes, two octads ranked
                             first, and a budget of one pattern
qr48                40       (48,24,12), budget 256, all stop rules
ebch128             30       (128,64,22), budget 1,024, all stop rules
==================  =======  ==================================================

The directed frames of golay_runner and their situations are named in
comments of its ``stim.txt``.

3.3 Readings of the specification
---------------------------------

The model takes the following readings where doc/interface.rst leaves a choice
open. The cases check only what follows from them.

* Reads of CONTROL and MEM_CMD return zero without PSLVERR.
* Reserved register bits read as zero. The cases write only zeros into them,
  except in MEM_ADDR and IRQ_ENABLE, whose reads are masked to the fields.
* A CONFIG write whose PSTRB leaves byte 0 unwritten does not check MAG_BITS.
* MEM_STATUS holds the outcome of the last APB memory read.
* A pattern syndrome is logged as {p, s} in ECC_LOG[5:0], with [8:6] zero.
* An abort with no job in flight raises ABORT_DONE.
* A frame with a configuration error is not length checked, so the cases give
  such frames their correct length.
* Memory words start undefined, so a case never reads a word it has not
  written.
* ECC_LOG is read only where one job's events are the last, because the
  order between the pattern events of one job and the load events of the next
  is not fixed.
