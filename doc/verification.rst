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
R2 addr first other mask  APB read that may give either value under the
                          mask, and consecutive R2 reads must all give the
                          first or all the other
RE addr                   APB read, PSLVERR must be 1
F nbeats                  Queue the frame given by the next nbeats lines
B tdata tlast tuser       One beat of the frame being queued
S                         Wait until every queued beat is sent and every
                          result of the frames queued so far has arrived
Q                         Wait until every queued beat is sent
C cycles                  Wait the given number of clock cycles
IRQ level                 ``irq`` must equal level (0 or 1) at the next
                          falling clock edge
SINK 0 [beats]            Let the given number of result beats through (0 if
                          absent), then hold ``m_axis_tready`` low
SINK 1                    Return ``m_axis_tready`` to random stalls
FLIP mem word bit         Invert one stored bit of a memory model (0 slot 0,
                          1 slot 1, 2 pattern table), in the stored layout
RST cycles                Hold ``rst_n`` low for the given number of cycles
RSTA cycles               As RST, with the next two commands (one F and one
                          APB command) presented together after reset
RSTW edge cycles          Write MEM_CMD.WRITE and assert ``rst_n`` during the
                          transfer, then hold it low for the given cycles
ADM frames cycles         Wait until the given number of further frames have
                          been admitted, then the given cycles
AB2 spacing beat          Two CONTROL.ABORT writes whose access cycles are
                          spacing cycles apart, with the first beat of the
                          next F taken beat cycles after the first access
STEP, END                 Open one step of a sweep of RSTW resets, and close
                          the sweep. Steps after the first whose reset fell
                          after the write completed are skipped with their
                          results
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
waits for as many results as start-of-frame beats have been queued, and a case
whose count of start-of-frame beats differs from its count of expected results
fails at the end.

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
queued, an APB transfer is pending or an ``S`` or ``Q`` is waiting.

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

``RSTA`` releases ``rst_n`` on a falling edge with the next frame's first beat
and the next APB setup phase both posted, so that both ports see a request at
the first rising edge after reset, inside the synchronizer cycles. The first
beat is presented without a random gap, and the case fails if either request
is not presented at that edge.

``RSTW`` posts a write of 1 to MEM_CMD and asserts ``rst_n`` a quarter clock
period after a rising edge, between edges, to check that the memory pins only
change at edges. The edge is counted from the setup phase, which is edge 0,
so edge 1 is the first access cycle and later edges fall while PREADY is
awaited. The transfer ends with the reset, and its response is not checked.
The case then reads the memory back over APB with ``R2`` for the addressed
word and ``R`` for every other word. The log names which of the two values
each run of ``R2`` reads returned.

1.7 Verdict
-----------

The last line of a passing run is ``CASE <name> PASS``, where the name is the
case folder's name, and the run exits with status 0. A run ends at the falling
clock edge after its first error. It prints ``CASE <name> FAIL: <first
error>`` and exits with a nonzero status. A failing assertion of the design's
own checkers makes the run exit with a nonzero status, but the simulator goes
on to the verdict line, which then reads PASS unless the testbench also found
an error (Verilator stops at the assertion). A test therefore passes only with
both the pass line and a zero exit status.

1.8 Limits
----------

``irq`` is checked only where a case gives ``IRQ``, and always at a point
where the model knows IRQ_STATUS. Results lost to a reset are not compared.
Outside ``RSTW`` an APB transfer is never in progress when ``rst_n`` asserts,
because commands run one at a time.

1.9 Register block testbench
----------------------------

``tb_ctrl_regs`` (file list ``dv/unit/ctrl_regs/tb.f``) drives the ports of
``hdo_ctrl_regs`` directly, with its checker bound in. An event at the block's
ECC and job event inputs is taken as committed at the clock edge that samples
it. A model written from sections 7 to 9 of the specification steps at every
edge and holds the expected ECC_LOG, counters, IRQ_STATUS and IRQ_ENABLE.
Every APB read is compared with it, and ``irq`` is compared at every edge. The
specification does not fix the cycle in which a read samples its register, so
a read may return the value of any cycle of its transfer. The parts of the
test are listed in the following table.

===================  ==========================================================
Part                 Checks
===================  ==========================================================
Reset                A read of ID whose setup phase is sampled at the first
                     edge after reset, once after a reset alone and once after
                     a reset in mid-traffic, with events running through it,
                     then every modelled register
Clear races          ECC_LOG, both ECC counters, the four job counters and
                     each IRQ_STATUS bit, each with one event against a
                     clearing write at offsets of −5 to 3 cycles. The outcome
                     of the table in section 7.1 is also checked on its own,
                     and the run fails unless offsets −2 to 1 are all reached.
Events in one cycle  Six fixed and 40 random mixes of a generator event and
                     pattern lanes, with ECC_LOG, both ECC counters and
                     IRQ_STATUS read back
Wrap                 Each 32-bit counter preloaded to 0xFFFFFFFE and stepped
                     to 0xFFFFFFFF, 0 and 1
Saturation           Each ECC counter preloaded to 0xFFFC, then five events
                     in one cycle and one more
Random traffic       20,000 and then 2,000 cycles of random events, reads and
                     clearing writes with random PSTRB
===================  ==========================================================

A counter is preloaded at a falling clock edge by a ``force`` of its flop that
is released at once. The flop keeps the forced value until the next rising
edge, where the design takes over again, and both simulators treat it that
way. The model is set to the same value. Assertions are off from the cycle
before a job counter deposit to the cycle after it, because the checker's
counter step assertion would see the jump. Verilator's lint takes the force
for a second driver, so ``dv/lint/waivers.vlt`` waives MULTIDRIVEN on the
counters of ``hdo_ctrl_regs.sv`` in testbench builds, and the design build is
linted without that waiver.

The testbench issues no memory command and writes neither CONFIG, CONTROL nor
a slot register. It only checks that the outputs driven by those registers
keep their reset values, so those registers are exercised by the top-level
cases alone. Like every unit testbench, it starts the block from random
values in both simulators.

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
gen_faults.py  Top-level cases of memory faults, abort, reset, live reload,
               errors, interrupts and a run past 65,536 jobs
gen_ml.py      Near-ML, certification and regression cases, the case reader
               and the comparison with exhaustive ML (section 4)
sizing.py      Pattern budget of each code against loss of coding gain
               (section 4.5)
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

GMD compares against the largest magnitude of the frame, and this step puts
that magnitude at or near 31 in most frames, so GMD rarely certifies below
7 dB. The GMD cases therefore also hold frames at 7 to 13 dB.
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
frames in each run. The GMD rule is also tested alone. A Golay codeword at
magnitudes of 10 is certified at pattern 0 and is no longer certified once one
symbol is raised to 31. Four sign errors of equal magnitude on an octad meet
the bound exactly and are not certified, while three are. A frame of zero
magnitudes is never certified. A (128,1) repetition frame whose base candidate
makes M − 2λ negative, and at d = 1 makes A·(n − d) + 2λ need 14 bits, is not
certified. Further tests cover the ECC event rules, rank shortfall and the
frame checks. ``test_regs_header.py`` reads the register table of
doc/interface.rst and checks that ``sw/hdo_regs.h`` and ``block.py`` agree with
it on every offset, reset value, field mask and shift, and interrupt bit.

3 Test cases
============

3.1 Generation
--------------

``make cases`` runs the four generators of ``dv/model``. ``gen_cases.py``
writes the cases of this section, ``gen_faults.py`` those of memory faults,
abort, reset, live reload, errors and interrupts, ``gen_ml.py`` those of
section 4 and ``gen_accept.py`` those of section 5. Each writes its case
folders from fixed seeds. Each case starts from reset, loads the code slots and the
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
gmd_scale           57       GMD on Golay at equal magnitudes of 1 to 31, at
                             zero magnitudes and at the exact bound, 12
                             random frames certified only on their own
                             largest magnitude, then a (128,1) repetition code
                             in slot 1 at d = 128 and d = 1 with frames whose
                             base candidate makes M − 2λ negative
qr48                40       (48,24,12), budget 256, all stop rules
ebch128             30       (128,64,22), budget 1,024, all stop rules
halt_last_beat      136      (128,64) in both slots at budget 1, channel
                             frames at 8 to 12 dB under BGWG and strong
                             codewords under GMD, then Golay in both slots
                             certified at the last pattern or in the last
                             group of budgets 1 to 16. Frames run back to
                             back on alternating slots, and in rounds of six
                             with the sink held until the FIFO is full and
                             admission stops
gmd_pad_lane        44       GMD on (15,7,5) and Hamming (7,4) frames with
                             31, −31, −32 or 0 in the lane past n: codewords
                             at magnitude 10 with up to three sign errors, 16
                             frames certified only on their own largest
                             magnitude, and every magnitude 31 with pattern 0
                             at λ = 248 and SAT_LIMIT 15
==================  =======  ==================================================

The cases of ``gen_faults.py`` are listed in the following table. Where the
(128,64) code fills the pattern table, the Golay slot uses the same entries.

===================  =======  =================================================
Case                 Results  Content
===================  =======  =================================================
fault_single         17       Single flips in data, check and parity bits of
                              both generators and the pattern table: result
                              unchanged, ECC_LOG, ECC_CORRECTED, ``irq`` raised,
                              cleared and masked by IRQ_ENABLE
fault_double         26       Double flips in generator rows 0, 3 and 11 and in
                              a pattern entry: one-beat error, a job on the
                              other slot at once, the same slot failing until
                              the repair sequence, then decoding
fault_commit         13       Corrected error in the certifying pattern (0, 6,
                              7), corrected and uncorrectable errors just past
                              the stop point in the same and the next group,
                              four errors in one group cut by a stop or not,
                              an uncorrectable certifying pattern, and the
                              budget edge
fault_two_causes     19       Double generator flip with TLAST on beats 0, 1,
                              2 and 14, back to back and with 40 idle cycles
                              between beats, on Golay and (128,64), and with a
                              start of frame on beat 1
abort_stages         40       Exact aborts of a partly received frame, of a
                              job 2, 90 and 200 cycles after its last beat,
                              of two jobs in flight, with a committed result
                              held or half sent by a stalled sink, with the
                              FIFO full (abort pending, second abort), during
                              the array load, and with a held first beat
abort_sweep          584      Aborts 0 to 625 cycles after three queued jobs
                              in steps of 25, then 0 to 159 cycles after a
                              short and a long job in steps of 1, with 50 %
                              sink stalls and the A forms
reset_mid            21       Reset in mid-frame with the rest of the frame
                              sent, in mid-reprocessing, in mid-result, with
                              an abort pending, and with one job reprocessing
                              and the next arriving; first access on both
                              ports, memory read-back
reset_sweep          370      Resets 1 to 676 cycles after three queued jobs
                              in steps of 27, each followed by a stray beat
                              and two decoded frames, then 0 to 119 cycles
                              after a short job in steps of 1
reset_mem_write      13       Reset between edges 0 to 5 of a generator row or
                              pattern word write, and 3 to 15 edges into a
                              pattern write that waits for the port while a
                              job reads the table, with the whole memory read
                              back after each
reset_write_load     768      Reset after each edge of a generator row write
                              while the other slot loads, up to the write's
                              end, the slot read back and both slots decoding
reset_write_pattern  240      As reset_write_load for a pattern word while a
                              job tests patterns, once after a write that
                              takes the port, the table read back
abort_twice          28       Abort with nothing in flight, a first beat 2
                              cycles later and a second abort 2 to 8 cycles
                              after the first, on Golay and (128,64) frames
error_mix            37       Every frame and configuration error, eight
                              invalid geometries and rank shortfall on both
                              codes, interleaved with (128,64) budget-1,024
                              jobs in flight
reload_live          107      Slot 1 reloaded from (15,7,5) to (48,24,12) with
                              its pattern region while slot 0 decodes, then
                              interleaved jobs; PSLVERR for a generator write
                              to an enabled slot and with a load pending, a
                              write taken once the load is done, and CONFIG
                              and BASE rewritten under jobs in flight
regs_irq             8        Each interrupt source alone, W1C and enable
                              masking on ``irq``, RESULT raised for results
                              held in the FIFO, STATUS with a load pending and
                              with results held, counters cleared
regs_ecc_saturation  1,095    A single flip in every pattern entry and Golay
                              row over 65 jobs, then a double flip in each of
                              64 rows over 1,030 one-beat frames, so that both
                              ECC counters saturate at 0xFFFF
long_run_jobs        65,667   65,664 one-beat Hamming (7,4) jobs back to back
                              after one reset, without gaps, stalls or abort.
                              Slot 0 has a double flip in row 2, so its jobs
                              end with a code-memory error. Twenty jobs on a
                              clean slot 1 decode: every 4,096th job, the
                              65,534th, the 65,538th, the 65,662nd and the
                              last. A drain after job 61,440 reads
                              ECC_UNCORRECTABLE below its limit. At the
                              end JOBS_ADMITTED, RESULTS and ERRORS are past
                              65,536 and ECC_UNCORRECTABLE is 0xFFFF, and three
                              jobs after it is cleared count again
error_same_context   32       (128,64) at 2 dB in rounds of seven jobs on
                              alternating contexts: a decoded job with its
                              best at a nonzero mask, a pattern-memory error
                              on the same context from a double flip in word
                              5, a rank shortfall and decoded jobs, once for
                              each lane of word 5
abort_ecc_commit     618      Golay and (128,64) jobs certified at pattern 6,
                              whose entry holds a corrected flip, with an
                              abort 0 to 127 and 120 to 299 cycles after the
                              last beat in steps of 1, 50 % sink stalls and
                              the A forms. ERRORS, ECC_CORRECTED, ECC_LOG and
                              IRQ_STATUS are read as one R2 run, so a decoded
                              result must come with its event logged and an
                              aborted one without it, as the events leave
                              hdo_stop with the result (doc/design.rst
                              section 2.5)
===================  =======  =================================================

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
* A (128,64) job at budget 1,024 with stop off needs at least 256 cycles of
  pattern issue after its last beat, so an abort within 200 cycles of that
  beat always finds it in flight, and an abort 600 cycles after a short Golay
  job finds its result committed.
* A first beat that is accepted while no job is in flight is admitted at
  once, and the array load then takes at least k cycles, so STATUS.SLOTx_LOAD
  is read as set a few cycles after the first beat of a (48,24,12) or
  (128,64) frame.
* The result FIFO holds two results of any length, so an aborted result of a
  job behind one held result commits at once.
* A second abort while one is pending does not raise ABORT_DONE again, and
  ABORT_DONE is raised only when the pending abort completes.

4 Near-ML acceptance and pattern sizing
=======================================

4.1 Cases
---------

``python3 -m dv.model.gen_ml`` writes the cases of this section from fixed
seeds, and ``make test`` runs them with the others. ``make accept-ml`` runs
only the ml and cert cases, requires every one of them to pass whatever the
known-failures list says, and then prints the counts of sections 4.2 to 4.4.
With JOBS=3 on a shared machine it took 2.9 minutes. The cases are listed in
the following table.

===============  =======  ======================================================
Case             Results  Content
===============  =======  ======================================================
ml_golay_0 to 3  5,000    Golay at 3 dB, budget 128, stop off, each
cert_golay_bgwg  5,400    Golay, BGWG, B = 3, 4 and 5, 1, 3 and 5 dB
cert_golay_gmd   12,600   Golay, GMD, B = 3, 4 and 5, 1, 3, 5, 7, 9, 11 and
                          13 dB
cert_bch15_bgwg  5,400    (15,7,5), BGWG, B = 3, 4 and 5, 1, 3 and 5 dB
cert_bch15_gmd   12,600   (15,7,5), GMD, B = 3, 4 and 5, 1, 3, 5, 7, 9, 11
                          and 13 dB
regress_bch15    300      (15,7,5), sized budget of 8, all stop rules
regress_qr48     200      (48,24,12), sized budget of 208, all stop rules
===============  =======  ======================================================

4.2 Near-ML run
---------------

The near-ML acceptance decodes 20,000 Golay frames at 3 dB with a budget of
128 patterns and stopping off, in the four ml cases and with the testbench's
default gaps and stalls. A frame error is a decoded codeword that differs from
the sent one.

The testbench compares every bit of every result with ``expect.txt``, so once
the four cases pass, the codewords in their ``expect.txt`` are the ones that
the design returned. The decoder's frame errors are therefore counted from
``expect.txt`` against the sent codewords, which ``gen_ml.py`` regenerates from
the seeds, checking that the soft values in ``stim.txt`` are the ones the seeds
give. Exhaustive ML is computed on the same soft values over all 4,096
codewords, with the metric on the magnitudes as delivered (doc/interface.rst
section 5.6).

Exhaustive ML must return one word when several codewords share the minimum
metric, which the integer magnitudes cause on about one frame in 600. The
decoder is compared with two ML counts. The first takes the first minimum in
message order. The second is the expected count when ties are broken at
random, so a frame whose t tied codewords include the sent one counts
(t − 1)/t errors and a frame whose tied set excludes it counts 1. The run
fails unless the decoder stays within 1.05 times both counts. The counts are
given in the following table, as measured by ``make accept-ml``.

=============================================  ======
Count                                          Frames
=============================================  ======
Decoder frame errors                           250
Exhaustive ML, first minimum                   247
Exhaustive ML, ties broken at random           247.2
Exhaustive ML, every tie won by the sent word  234
Frames with a tied minimum                     33
=============================================  ======

The ratios of decoder errors to ML errors are given in the following table.

=====================================  =====  =====
ML count                               Ratio  Limit
=====================================  =====  =====
First minimum                          1.012  1.05
Ties broken at random                  1.012  1.05
=====================================  =====  =====

To four places the ratios are 1.0121 and 1.0115. Note that the last ML count
of the first table never charges ML for a tie that includes the sent word,
which no decoder can match because it does not know that word. Against that
count the ratio is 1.068 and the limit is not met.

4.3 Certification
-----------------

A certified result is the unique minimum of the metric over the whole code, so
it must equal exhaustive ML on every frame. The four cert cases run 600
frames at each Eb/No point for each of B = 3, 4 and 5 through the design,
36,000 frames in all, with CONFIG written after a synchronization. Budgets
alternate between the first 128 table entries and the sized budget of
section 4.5. The BGWG cases hold 1, 3 and 5 dB. The GMD cases hold the same
points and add 7, 9, 11 and 13 dB, because GMD certifies at most 23 of the
600 frames of a point up to 5 dB (section 2.3), so fewer than 100 in each
value of B.

The results are given in the following table, as measured by
``make accept-ml``, which also prints every point. The columns 1, 3 and 5 dB
give the frames certified at that point, out of 600, and the other columns
count every point of the case. A certified frame that is not the unique ML
codeword fails the run, as does a value of B with fewer than 100 certified
frames. Exhausted frames that differ from ML show that the search alone does
not reach ML on these frames, so the check is not vacuous.

===============  =  ====  ====  ====  ======  =========  =========  =========
Case             B  1 dB  3 dB  5 dB  Frames  Certified  Certified  Exhausted
                                                         not ML     not ML
===============  =  ====  ====  ====  ======  =========  =========  =========
cert_bch15_bgwg  3  261   450   560   1,800   1,271      0          3
cert_bch15_bgwg  4  293   469   569   1,800   1,331      0          8
cert_bch15_bgwg  5  300   490   580   1,800   1,370      0          8
cert_bch15_gmd   3  0     6     15    4,200   1,336      0          11
cert_bch15_gmd   4  0     1     21    4,200   1,332      0          10
cert_bch15_gmd   5  2     6     23    4,200   1,360      0          7
cert_golay_bgwg  3  237   435   582   1,800   1,254      0          14
cert_golay_bgwg  4  267   498   583   1,800   1,348      0          6
cert_golay_bgwg  5  290   504   578   1,800   1,372      0          5
cert_golay_gmd   3  0     0     1     4,200   1,068      0          3
cert_golay_gmd   4  0     0     1     4,200   1,067      0          3
cert_golay_gmd   5  0     0     2     4,200   1,080      0          6
===============  =  ====  ====  ====  ======  =========  =========  =========

At 7, 9, 11 and 13 dB GMD certifies 8 to 20, 100 to 112, 362 to 378 and 584
or 585 Golay frames, and 64 to 77, 203 to 226, 444 to 452 and 582 to 591
(15,7,5) frames, over the three values of B.

4.4 Re-encoding and outcomes
----------------------------

The model test ``test_ml.py`` replays the APB writes of every case's
``stim.txt`` to find the generator rows of the slot that each start of frame
selects. For every decoded result in ``expect.txt`` it checks that the message
equals codeword[k−1:0], that message and codeword are zero above bits k−1 and
n−1, and that the message re-encoded with those rows gives the codeword.
Because the design matches ``expect.txt`` bit for bit, this holds for the
design's results as well.

The cases that produce each outcome are listed in the following table. The
count of every outcome in every case is printed by ``make accept-ml``.

=========  ====================================================================
Outcome    Cases
=========  ====================================================================
Certified  The four cert cases (15,189 results) and most cases of section 3.2
           that use a stop rule
Exhausted  The four ml cases (20,000 results), the cert cases (20,811) and
           every other case that decodes
Saturated  saturation (23 results) and accept_ebch128_mixed_2 (134), the
           cases with SAT_LIMIT below the saturated count of some frames
Error      frame_errors, ecc_events, error_mix, fault_double,
           fault_two_causes, regs_ecc_saturation, long_run_jobs and the abort
           and reset cases
=========  ====================================================================

4.5 Pattern sizing
------------------

``make sizing`` runs ``dv/model/sizing.py``, which sizes the budget of each
code by the method of Gortan, "Otimização de algoritmos de decodificação de
códigos de bloco por conjuntos de informação visando sua implementação em
hardware", UTFPR 2011, section 3.2. Frames at 1, 2, 3 and 4 dB are decoded at
B = 5 with stopping off through every prefix of the code's table whose length
is 1 or a multiple of 4. In each 1 dB band the loss of coding gain of a prefix
against a reference is the mean of the differences of log10 of the message bit
error rates at the two ends of the band, divided by the fall of the prefix's
curve over the band (section 3.2.2).

The thesis sized its second implementation for 99 % of the performance of ML
decoding (chapter 4). Read as coding gain, a band may lose 1 % of the gain that
the reference has over uncoded BPSK at the same bit error rate. A band is
judged only where the reference has at least 20 frame errors at both ends and
a positive coding gain. The selected budget is the shortest prefix from which
every longer prefix stays within the allowed loss in every judged band.

The reference is exhaustive ML, first minimum, for (15,7,5) and Golay. For
(48,24,12) and (128,64) it is the full table of 1,024 entries, as the thesis
does for its longer codes (section 3.2.1). The full table stands for ML only
if half of it stays within the allowed loss, and otherwise the whole table is
selected. The run also counts the frames on which the full table finds a
codeword nearer than the sent one, which ML must then miss too, as a lower
bound on the ML frame errors.

The results are given in the following table, with losses in dB for the bands
1 to 2, 2 to 3 and 3 to 4 dB. The frame counts are 20,000 to 80,000 per point
for (15,7,5), 10,000 to 40,000 for Golay, 4,000 to 20,000 for (48,24,12) and
1,500 to 3,000 for (128,64).

==========  =============  ======================  ======  ======================
Code        Reference      Allowed loss            Budget  Loss at the budget
==========  =============  ======================  ======  ======================
(15,7,5)    Exhaustive ML  0.0069, 0.0124, 0.0176  8       0.0006, 0.0042, 0.0135
Golay       Exhaustive ML  0.0109, 0.0202, 0.0280  24      0.0048, 0.0051, 0.0096
(48,24,12)  Full table     0.0181, 0.0314, none    208     0.0149, 0.0082, 0.0568
(128,64)    Full table     none, 0.0054, 0.0133    1,024   0, 0, 0
==========  =============  ======================  ======  ======================

The method agrees with the thesis where both give figures. With 16 candidates
on Golay the thesis gives 0.025 to 0.031 dB (table 3.6) and this run 0.022 to
0.042 dB. With 260 candidates on (48,24,12) the thesis gives 0.006 to 0.010 dB
(table 3.7) and this run, with 256 entries, 0.007 and 0.012 dB in its judged
bands.

At the near-ML budget of 128, Golay loses 0.0014, 0.0030 and −0.0052 dB. The
(48,24,12) band from 3 to 4 dB is not judged, because the full table makes
only 3 frame errors in 20,000 frames at 4 dB. Against the ML lower bound the
full (48,24,12) table loses at most 0.034, 0.048 and 0.077 dB in frame error
rate.

The sizing does not show that the (128,64) decoder meets the allowed loss.
Half of its table loses 0.0233 dB against the full table from 2 to 3 dB, where
0.0054 dB is allowed, so the full table does not stand for ML. Its coding gain from 1
to 2 dB is negative, and the ML lower bound is too weak to bound the loss, with
83 of 569 frame errors at 1 dB and none at 3 and 4 dB. The 1,024 entries are
the most that the specification allows, so they are selected, and how far the
(128,64) decoder stays from ML is not measured.

``make sizing`` fails if a selected budget differs from the one that the cases
are generated with, or if a committed table differs from a regeneration by
``patterns.py``. Both hold in the last run. The run also lists the budgets of
every case for each code. The cert and regress cases use the sized budgets,
the Golay budget of 128 is the one of the near-ML acceptance, and the (128,64)
cases use 1,024 or directed budgets. The following differences remain in the
cases of other generators.

* The (15,7,5) cases of section 3.2 use 128 entries, which for this code is
  every mask of its seven-position window, so their search is exhaustive
  rather than sized.
* The qr48 and reload_live cases use 256 entries of the (48,24,12) table,
  where 208 are selected.
* Budgets such as 1, 3, 16 and 1,024 on Golay are directed at the pattern
  order, the budget edges and the timing, not at decoding quality.

5 Acceptance
============

5.1 Acceptance run
------------------

The acceptance run decodes 3,000 frames of the extended BCH (128,64) code in
six case folders. ``python3 -m dv.model.gen_accept`` writes them from fixed
seeds, together with the corner cases of section 5.4. Each folder loads slot 0
with the code and pattern entries 0 to 1,023 of the ``ebch128`` table, spreads
its frames evenly over 1 to 5 dB and compares every word of every result with
the model. The folders are listed in the following table.

======================  ======  ====================  ==========================
Case                    Frames  Streams               Jobs
======================  ======  ====================  ==========================
accept_ebch128_mixed_0  500     Testbench defaults    Mixed, B = 5
accept_ebch128_mixed_1  500     Testbench defaults    Mixed, B = 5
accept_ebch128_mixed_2  500     Testbench defaults    Mixed, B = 4,
                                                      SAT_LIMIT = 1
accept_ebch128_mixed_3  500     Testbench defaults    Mixed, B = 3
accept_ebch128_full_0   500     No gaps or stalls     Budget 1,024, stop off
accept_ebch128_full_1   500     No gaps or stalls     Budget 1,024, stop off
======================  ======  ====================  ==========================

In a mixed folder each frame draws its budget from 1, 2, 3, 4, 5, 8, 13, 32,
64, 100, 128, 255, 256, 257, 512, 777, 1,000, 1,023 and 1,024, and its stop
rule from off, BGWG and GMD with equal weight. Over the six folders the model
gives 96 certified, 2,770 exhausted and 134 saturated results, 203 of them
without a runner-up. All 109 stops are BGWG stops. None of the 638 GMD jobs
certifies, as expected at the quantizer's scale (section 2.3), so the GMD stop
path of this code is exercised by corner_ebch128_late_stop.

5.2 Latency and rate
--------------------

The full-budget folders run with ``+src_gap=0 +sink_stall=0 +max_latency=640
+max_interval=300``, so a case fails when a frame takes more than 640 cycles
from its last input beat to the last beat of its result, or when results leave
at a mean interval above 300 cycles (section 1.5). These are the figures of
the requirements. With the source always busy, each first beat is held until
the older job starts reprocessing, so every later frame waits behind a full
issue of the older job, which is the longest wait that the admission rule
allows. The figures measured by ``make test`` and ``make test-verilator``
with seed 1, which agree, are given in the following table.

============================  =============  ========  ===============
Case                          Worst latency  Interval  Limits
============================  =============  ========  ===============
accept_ebch128_full_0         516            257.00    640, 300
accept_ebch128_full_1         516            257.00    640, 300
accept_ebch128_apb            532            264.34    640, 300
corner_ebch128_deferral_rate  516            257.00    640, 300
============================  =============  ========  ===============

The mixed folders carry no limits, because their streams stall. Their worst
latency is 513 to 515 cycles. Both limits were checked to trip. A run of
accept_ebch128_full_0 with a latency limit of 515 cycles failed, and so did a
run of accept_ebch128_apb with an interval limit of 263 cycles.

5.3 APB traffic
---------------

accept_ebch128_apb repeats the measurement over 200 full-budget frames while
APB reads the memories. Slot 1 holds a second copy of the code and is not
decoded. Once the frames are queued, the case issues groups of one MEM_ADDR
write, four MEM_CMD reads and four MEM_DATA reads. The groups rotate over the
pattern table, slot 1, the pattern table and slot 0, which is the slot being
decoded, and every MEM_DATA read is compared with the model. The read commands
follow one another, so APB asks for a memory port as often as it can.

The decoder loses at most one cycle in 16 to APB (doc/interface.rst section
7.3), so the issue of 1,024 patterns can stretch from 256 to 274 cycles. The
case keeps the limits at 640 and 300 cycles with that loss. The measured cost
of the traffic is 16 cycles of latency and 7.3 cycles per frame. The groups
are sized to outlast the decoding at the target rate. A copy of the case with
a read of RESULTS after the last group was run once in the simulator and read
200, so the traffic covered the whole stretch.

5.4 Corner cases
----------------

The corner cases of the (128,64) code and of codes interleaved over both slots
are listed in the following table. Their budget is 1,024 and they use every
stop rule unless stated.

============================  =======  =========================================
Case                          Results  Content
============================  =======  =========================================
corner_ebch128_magnitudes     51       Every magnitude equal (17, −17, 31, 1,
                                       random signs at 12, a codeword at 9),
                                       every magnitude zero, zeros in every
                                       third position, 80 zeros in frames at 3
                                       to 8 dB and 10 zeros in frames at 1 to
                                       5 dB
corner_ebch128_dependent      54       Runs of 2 to 35 dependent columns ranked
                                       before the last pivot, at B = 5 and 3
corner_ebch128_deferral_rate  60       Reduction over 97 or 99 columns, stop
                                       off, no gaps or stalls, limits 640 and
                                       300
corner_ebch128_budget1        40       Budget 1 at 1 to 5 dB and at 8 to 12 dB
corner_ebch128_late_stop      137      Certification at patterns 1,001 to
                                       1,023, back to back without gaps or
                                       stalls, then with Golay frames of slot
                                       1, short jobs and failed frames behind
                                       the late stops
corner_mixed_codes            240      Golay, (15,7,5) and (128,64) over both
                                       slots in four groups, budgets 1 to 512
============================  =======  =========================================

The dependent columns are placed by the received values. A parity column of
the systematic generator is the sum of the unit columns of its support, so
when those unit columns rank first, at one magnitude, the parity columns that
they span follow them by index and are all deferred. A second form ranks two
parity columns first and then the other columns of their combined parity
check, whose last column is deferred. The generator checks with the model
that the chosen columns are deferred, and ``stim.txt`` names the ranks of the
deferrals of every frame. In corner_ebch128_deferral_rate every unit column
but one ranks first, so about half the parity columns are deferred before the
last pivot.

In corner_ebch128_late_stop the pattern table is loaded in reverse, so the
masks that most often reach the best codeword come last and BGWG certifies in
the last groups. Each budget ends 0 to 60 patterns after the certifying one,
and every fifth frame is followed by a stop-off frame. Twelve strong frames
certify by GMD at pattern 1,023. The frames come back to back, so that the
next frame is ready to reprocess while the certifying group and the groups
behind it are still in the compare and stop pipeline. The testbench sees only
the ports, so it does not observe that overlap itself. The second part loads
the Golay code into slot 1 at base 768, where it reads the same reversed
entries within its window of 12, and alternates it with the late stops. The
last part puts a budget-1 job, a length error or a configuration error behind
each late stop.

corner_mixed_codes keeps the (128,64) entries at 0 to 511, Golay at 512 to 767
and (15,7,5) at 768 to 895. Each group alternates frames between the slots
with stop rules and budgets that change per frame, and a slot is reloaded
after ``S`` between groups. The groups are Golay with (128,64), (15,7,5) with
(128,64), (15,7,5) with Golay and (128,64) with Golay, each of 24 frames a
slot at 1 to 5 dB and 6 at 7 to 12 dB.

5.5 Run time
------------

Every folder of this section runs under ``make test``, and ``make accept``
runs them alone. A folder named in the Makefile variable ACCEPT_ONLY leaves
``make test``. Naming accept_ebch128_mixed_1 to _3 and accept_ebch128_full_1
there would keep one folder of each kind, and every limit, in ``make test``.
The times measured with tests on 2 jobs are given in the following table.
``make test`` was timed on an otherwise idle machine of eight cores, and the
other runs on a shared machine.

==================================================  ========
Run                                                 Time
==================================================  ========
``python3 -m dv.model.gen_accept``, 13 folders      80 s
``make accept``, simulator                          49 s
``make test``, whole suite with these folders       2.0 min
Verilator, these folders, including the build       2.2 min
==================================================  ========

A single folder takes 2 to 8 s in the simulator. The full-budget folders are
the longest.

6 Coverage, proofs and mutants
==============================

6.1 Coverage
------------

``make coverage`` builds every unit testbench and the top-level testbench in
Verilator with ``--coverage-line --coverage-user`` and runs every unit test
and case of ``make test`` with the same seed. Each run writes its own
database, and ``verilator_coverage`` merges them and writes annotated sources
to ``build/coverage/annotated``. ``dv/run/coverage.py`` then counts the files
of ``rtl/hdo.f`` only, so the testbench and the checkers add no points. A
line is covered when any point that spans it was hit in any test. Branches
are the arms of if, else if, case and ?: as Verilator marks them, and each
arm counts once over all instances and parameter sets. The cover properties
of the checkers and any covergroup bins are reported one by one, with their
hits summed over instances.

The target fails when lines or branches fall below 90 %, when a cover point
is never hit, when a test fails in Verilator, or when an exclusion row no
longer matches its file. The uncovered lines and arms are written to
``build/coverage/uncovered.txt``.

Exclusions are kept in ``dv/cover/exclusions.tsv``. A row names a design
file, the source text of a line, a scope (the line, the function that starts
there, or one arm) and the reason. Rows match by text, so they follow a line
that moves. The excluded groups are listed in the following table.

=========================  =====  ==============================================
Group                      Rows   Reason
=========================  =====  ==============================================
SECDED mask functions      4      Called only to set localparams, so they run
                                  at elaboration and never in simulation
Metric tree padding arms   2      Decided by parameters, never taken at the
                                  shipped sizes
State defaults             4      Reached only from a state that no assignment
                                  writes
Arms that end in a return  3      Verilator 5.052 never counts an if arm of a
                                  function whose body is a return, as a small
                                  module run here showed
=========================  =====  ==============================================

The figures measured by ``make coverage`` are given in the following table.

===========================  ==========================
Figure                       Measured
===========================  ==========================
Lines                        100.0 % (1,613 of 1,613)
Branches                     100.0 % (669 of 669)
Points excluded              23
Cover points hit             22 of 22
===========================  ==========================

The cover point ``c_result_in_flush`` of hdo_ctrl_seq_chk, an abort in the
cycle in which a result is committed, is hit twice, both times by
``abort_ecc_commit``.

6.2 Formal proofs
-----------------

``make formal`` runs every ``formal/*/*.sby`` file with SymbiYosys on JOBS
processes. Each file must finish within FORMAL_TIMEOUT (1,800 s), and
``dv/run/formal.py`` then reports every task with its verdict, wall time,
kind of proof with its depth, and engine. A task that was cut off or never
started has no verdict and fails. The measured tasks are listed in the
following table, with the times of the CI run of section 6.4 on a shared
machine.

==============  ============================  ===============  =====================
Task            Proof                         Engine           Result
==============  ============================  ===============  =====================
flow_prove      Unbounded                     abc pdr          Pass, 394 s
flow_cover      Cover, depth 24               smtbmc bitwuzla  Pass, 15 s
gje_prove       Unbounded, induction length   smtbmc bitwuzla  Pass, 171 s
                4
gje_cover       Cover, depth 40               smtbmc bitwuzla  Pass, 21 s
rank_n01 to     Bounded, depth 12, one task   btor btormc      Pass, 2, 5 and
rank_n03        per job length 1 to 3                          79 s
rank_n04        Bounded, depth 12, job        smtbmc bitwuzla  Pass, 99 s
                length 4
rank_histogram  Bounded, depth 8              smtbmc bitwuzla  Pass, 15 s
rank_suffix     Bounded, depth 11             smtbmc bitwuzla  Pass, 38 s
rank_place      Bounded, depth 16             smtbmc bitwuzla  Pass, 98 s
rank_bank       Bounded, depth 17             smtbmc bitwuzla  Pass, 11 s
rank_perm       Bounded, depth 17             smtbmc bitwuzla  Pass, 75 s
rank_order      Unbounded, induction length   smtbmc bitwuzla  Pass, 17 s
                1
rank_windows    Unbounded, induction length   smtbmc z3        Pass, under 1 s
                1
rank_reference  Unbounded, induction length   smtbmc bitwuzla  Pass, 4 s
                1
rank_distinct   Unbounded, induction length   smtbmc bitwuzla  Pass, 49 s
                1
==============  ============================  ===============  =====================

The ranking rows were measured later than the others, by ``make formal`` with
``FORMAL_JOBS=formal/rank/rank.sby`` and JOBS=2 on an 8-core machine under a
load of 5 to 8. Their times run from the start of the engine to the verdict
in each task's log, because the times that ``formal.py`` reports also count
the wait for a free process. The whole file took 299 s.

The proofs check the following properties at NMAX = 16 and KMAX = 8.

* Ranking (``formal/rank``): the ranks written form a permutation of the n
  positions, they follow the coarse magnitude in descending order with ties in
  position order, and the job completes within its latency. Tasks n01 to n04
  check one whole job of each length from 1 to 4. The other tasks prove the
  same for every length from 1 to 16 by parts, as described below.
* Reduction (``formal/gje``): pivot columns remain unit vectors, pivots plus
  deferred columns equal the columns processed, and the working rows stay in
  the row space of the loaded rows, checked against a shadow transform.
* Job flow (``formal/flow``, on the sequencer and the result formatter): every
  admitted job leaves the result stream exactly once, in admission order and
  with the length of its kind; at most two jobs are in flight; no result meets
  a full FIFO; admission and credit follow the rules of the specification; and
  with the sink always ready a delivered result leaves within 8 cycles and an
  abort completes within 5 cycles. The proof assumes reset only at the start,
  and an environment that admits only under ``admit_ok``, starts only under
  credit and returns one result per started job in order. The checker
  ``hdo_flow_chk`` asserts those assumptions against the real units in every
  top-level test.

``make formal`` is part of CI.

The ranking proof by parts (``rank_lemmas.sv``) takes one job of free length n
from 1 to 16, free MAG_BITS from 3 to 5 and a free context, offered in the
first cycle after reset with the output always ready and no flush. Every job
starts from the same control state, so this job stands for any later one. Each
assertion names one free bin b or one free position p below n, held for the
whole run, and reads the unit's bins and pipeline registers by hierarchical
name. Every bounded task reaches the last step that it checks at n = 16, so
its depth covers the whole job at every length. The lemmas are listed in the
following table, with the assertions of ``hdo_rank_chk`` that state the same
properties for every bin and position in every simulation.

==============  ==========================================  =====================
Task            Lemma                                       Checker assertions
==============  ==========================================  =====================
rank_histogram  When counting ends, bin b holds the number  ``a_histogram``
                of positions below n whose coarse level is
                b.
rank_suffix     The three prefix steps leave in bin b the   ``a_prefix_step``,
                sum of the previous bins b + 1 to b + 4,    ``a_suffix``
                then of bins b, b + 4, b + 8 and b + 12,
                then of bins b and b + 16, where a bin
                past 31 counts as zero.
rank_place      At the issue of each placement group, bin   ``a_place_bins``,
                b holds its value after the prefix steps    ``a_place_rank``
                plus the positions of level b in the
                earlier groups. The rank registered for p
                is the bin of its level at the issue of
                its group plus the earlier positions of
                that level in the group.
rank_bank       When the token leaves, 2 * ceil(n / 4) + 7  ``a_bank``,
                cycles after the accept, rank_of[p] holds   ``a_rank_cycles``
                the rank registered for p.
rank_perm       If the ranks of the positions below n are   ``a_rank_of_inverse``
                distinct, perm[rank_of[p]] = p.
rank_order      For any levels from 0 to 31, the reference  ``a_reference_ordered``
                rank of p (positions below n at a higher
                level plus earlier positions at the same
                level) is below n, and for p < q < n it is
                lower than that of q exactly when the
                level of p is at least the level of q.
                This task has no state and no RTL
                (``rank_order.sv``).
rank_windows    For any values of the 32 bins, the three    ``a_suffix``
                windows of rank_suffix applied in turn
                leave in bin b the sum of bins b + 1 to
                31, modulo 32 like the bins.
rank_reference  For any levels, n from 1 to 16 and p below  ``a_reference_ranks``
                n, the positions below n at a level above
                that of p, plus the positions of its level
                in the groups before that of p, plus the
                earlier positions of its level in its
                group, equal the reference rank of p.
rank_distinct   For any levels and n, the reference ranks   ``a_reference_ordered``
                of two distinct positions below n differ
                in their low four bits, the width of
                rank_of.
==============  ==========================================  =====================

The last three tasks join the lemmas (``rank_joins.sv``). Like rank_order
they have no state and no RTL, and they restate the sums of the lemmas that
they join term for term.

hdo_rank forms an exclusive suffix sum. Its first doubling level adds the
bins b + 1 and b + 2 rather than b and b + 1, so after the prefix steps bin b
holds the count of the levels above b. rank_histogram gives the histogram and
rank_suffix each window against the bins of the step before, and
rank_windows shows that the three windows in turn give the sum of the
histogram over bins b + 1 to 31. rank_place gives the rank registered for p
as that sum at the level L of p, plus the positions of L in the earlier
groups, plus the earlier positions of L in the group of p, and rank_bank
carries it to rank_of[p].

One step is still argued by hand: the histogram summed over the levels above
L equals the number of positions below n at a level above L, which exchanges
a sum over bins for a sum over positions. With it, rank_reference makes
rank_of[p] the reference rank of rank_order in four bits. rank_order places
that rank below n and in the required order, and rank_distinct gives
distinct ranks to distinct positions, which is the assumption of rank_perm.
A one-to-one map of the n positions into 0 to n - 1 is a permutation, and
rank_perm makes perm its inverse. The remaining links only give a free bin
or position a value or replace a term by an equal one. ``a_reference_ranks``
checks the ranks, and with them the exchanged sum, in every simulation.

The exchange of sums gave no verdict as one stateless task over all 32 bins
(z3, Bitwuzla and Yices, 3 to 6 minutes each), as a scan that adds one
position a step (bounded on z3 and Bitwuzla for 5 minutes, by induction on z3
for 2.5 to 6.5 minutes), as the step between neighbouring bins (Bitwuzla,
2.5 minutes), or for bin 0 alone or one free bin (Bitwuzla, 3 minutes).
rank_windows runs on z3, which proves it at once, because Bitwuzla gave no
verdict on it in 10 minutes.

Whole-job checks of lengths 5 to 16 gave no verdict, either as bounded checks
per length (lengths 8 and 16 on the SMT engine for 45 minutes) or as
k-induction with the length free, also with helper invariants on the
histogram, the suffix sums, the placement stages and the banks (25 minutes
with Bitwuzla and 15 with Yices). The parts were split further for the same
reason. rank_suffix stated against the histogram in one step passed lengths 1
to 4 in 5 minutes and gave no verdict for lengths 5 to 8 within 15 minutes, so
it is stated step by step. rank_place stated on rank_of with no intermediate
steps gave no verdict for lengths 5 to 8 within 4 minutes, and a form that
followed the bin of the level of p took 6 minutes, so the bins are followed
for a free bin and the bank write is a task of its own.

6.3 Mutants
-----------

``dv/mutants/draw.py`` draws the mutant table once. It takes the design files
of ``rtl/hdo.f`` except the package, the top level and the RAM model, and
skips declarations, lines that name the reset and verification statements.
A line counts as control logic when it is a condition or names a control
signal (valid, ready, state, count, pointer, enable and similar words), and
``shuf`` draws half of the rows from the control lines and half from the
rest, with a random source fixed by a seed. The fault of each row is the
first operator of a fixed list of fourteen that applies to the line, starting
at a place set by the row number. The operators invert a condition, swap
``&&`` with ``||``, ``+`` with ``-``, ``==`` with ``!=``, ``^`` or ``&`` with
``|``, add one to a constant, flip a bit constant, force an enable, read
element 0 of an array and drop an inversion. Each row names the test expected
to catch it, chosen by the file. Later draws use ``--add``, which only adds
rows, enough to bring the table back to its size with half of the rows in
control logic.

``dv/mutants/run.sh`` copies the tree without its build folder to
``build/mutants/<id>`` for each row, finds the recorded text by content (the
recorded line number only breaks a tie between equal lines), applies the
fault and runs the row's test in the simulator. The verdicts are listed in the
following table.

============  =================================================================
Verdict       Meaning
============  =================================================================
killed        The test failed, through the scoreboard, an assertion or the
              testbench watchdog
survived      The test passed with the fault
equivalent    The test passed, the row is listed in
              ``dv/mutants/equivalent.txt`` and eqy proves the mutated module
              equal to the original
waived        The test passed and the row is listed in
              ``dv/mutants/waivers.txt`` with its reason
stale         The recorded text is no longer in the file
no-build      The mutated design does not compile
timeout       The wall-clock limit stopped the test
error         No verdict could be read
============  =================================================================

``make mutants`` passes only when every row is killed, proved equivalent or
waived, with at most two waived. A build failure or a wall-clock time-out is
never a kill.

The table ``dv/mutants/table.tsv`` holds 30 rows, 15 of them in control
logic. Row m01, the valid bit of a stop pipeline stage, left the table when
its line went with the candidate codewords of the metric and stop pipelines,
and a draw with ``--add`` gave m31, the pattern number of an ECC event, whose
named test was set to ``top/fault_commit`` because that case logs pattern
events. ``make mutants`` kills 28 rows, proves m17 equivalent with eqy (the
changed byte is dropped by the read multiplexer) and waives m25, whose reason
is in ``dv/mutants/waivers.txt``. No row survives.

6.4 Run time
------------

The CI command was timed on a clean clone with JOBS=2 on an 8-core machine
that other runs shared. It took 34.8 minutes, with 55.6 minutes of processor
time. The task times of the proofs are those of section 6.2. The ranking
tasks from rank_n04 on were added after that run, and the ranking file now
takes about 8 minutes with JOBS=2 (section 6.2).

7 Netlist checks
================

7.1 Equivalence
---------------

``make equiv`` proves the full-size netlist equal to the RTL of
``rtl/hdo.f``, read with the define that selects the RAM macros. The reference
is written flat from the RTL, and the three RAM macros are compared at their
pins in both designs. Registers are not paired one to one, because synthesis
removes constant and duplicate bits, so the proof is one way: every power-up
state of the netlist must act as some power-up state of the RTL, after which
every output and every macro input pin must agree in every cycle. The inner
stages that make synth writes beside the netlist guide the search. Only a
proof passes. A difference, no answer within ``EQUIV_TIMEOUT`` (3,600 s), a
refused input or a missing netlist fails the target.

The netlist is the routed netlist of make layout unless ``EQUIV_NETLIST``
names another, such as ``build/synth/hdo_top/hdo_top.v``. The buffers,
resized cells and tie cells that layout adds are proved like any other logic.
Tap, filler and decap cells, which have no logic, are left out of the proof.

The control rule of the checker, which looks for pulses on clock and clear
nets that the RTL lacks, is turned off. With it on, the checker stops without
an answer, because it finds no partner of its own in the reference for the
last flop of the reset synchronizer, which drives the clear of every register.
The proof therefore does not cover glitches on the clock and clear nets.

7.2 Netlist tests
-----------------

``make gate-test`` runs two tests on the full-size netlist of make synth in the
simulator. The netlist runs in four states from X, with no random start
values, on the ASAP7 cell models of the platform with their timing off. The
RAM macros are modelled at their pins by ``dv/gate/gate_macros.sv``, which
wraps the same behavioral RAM that the RTL tests use. The tests are listed in
the following table.

==========  ==============  ==================================================
Test        Testbench       Passes when
==========  ==============  ==================================================
reset       tb_gate_reset   With every input idle and ``rst_n`` low for 8
                            cycles, then high for 64, ``s_axis_tready``,
                            ``m_axis_tvalid``, ``m_axis_tlast``, ``pready``,
                            ``pslverr`` and ``irq`` are 0 or 1 at every
                            falling clock edge, and ``s_axis_tready``,
                            ``m_axis_tvalid`` and ``pready`` are low in reset
                            and in the two synchronizer cycles after it
case        tb_gate         One case folder (``GATE_CASE``, by default
                            ``golay_bgwg``, 100 Golay frames with BGWG
                            stopping) passes with 20 % input gaps and 20 %
                            random stalls of ``m_axis_tready``, every result
                            equal to the model's
==========  ==============  ==================================================

``tb_gate`` replays a case with the components of the RTL testbench and
the port checker ``tb_top_chk``. It runs APB, frame, wait and IRQ commands
only, because memory bit flips and resets reach into the RTL hierarchy or cut
results, and it fails on any other command. Each test prints one verdict line,
and the target fails when either test fails or prints none.

7.3 Results
-----------

The results of the netlist checks are given in the following table, from
the run after the request state behind the RAM pins was moved to the RAM
reset. ``make pnr`` synthesized the block (181,201 cells), laid it out at full
size (200,384 cells and the three macros) and ran both checks, in 24 minutes
with three layout cores on a machine shared with the layout of the ORBGRAND
block and other runs.

====================  ============  ========================================  ========================
Check                 Netlist       Result                                    Make target
====================  ============  ========================================  ========================
Equivalence           Routed        Equivalent, 771 points (102 output bits,  make equiv
                                    669 macro pins), 167 s
Netlist case          Synthesized   Pass, 100 of 100 results of               make gate-test
                                    ``golay_bgwg`` equal to the model's
Reset from X          Synthesized   Pass, every control output known in       make gate-test
                                    reset and in the 64 cycles after it
====================  ============  ========================================  ========================

Before the release, the reset test found ``m_axis_tlast`` unknown after
reset, because it was decoded from the head entry of the result FIFO, whose
entries have no reset. TLAST is now held low while ``m_axis_tvalid`` is low.

8 Release
=========

Release 1.0 was checked by the runs listed in the following table, each on
the release revision of the RTL.

======================================  ============================================
Run                                     Outcome
======================================  ============================================
``make -k lint test elab coverage       Pass (the CI command, on a clean clone)
mutants formal``
``make accept``                         Pass, latency and rate within their limits
``make accept-ml``                      Pass, both near-ML ratios within 1.05, no
                                        certified frame differs from exhaustive ML
``make synth`` and every unit alone     No negative slack by the layout estimate
                                        or with ideal clocks
``make pnr``                            Pass at WC and BC, full size
======================================  ============================================

The layout was run on the release RTL before a comment of ``hdo_rank.sv`` was
reworded, so its netlist is that of the release. ``make sizing`` was not run
for the release, because the pattern tables and the budgets did not change.
The model tests of ``make test`` cover the GMD rule, and ``make accept-ml``
was run on the release model. No DRC or LVS deck beyond the router's own
check was run, and the ranking proof covers job lengths 1 to 4 only
(section 6.2).

The testbench checks an erroring register read (RE) for PSLVERR only and does
not compare its read data with the zero that an unmapped read returns. The
testbench is kept as released.

After the release, the request state behind the RAM pins was moved to the RAM
reset and the write data of a memory command is held in a register of its
own. The CI command on a clean clone and ``make pnr`` (section 7.3) passed on
that RTL, and the latency and interval lines of every case were the same as
before the change. ``make accept-ml`` and ``make sizing`` were not run again,
because the ml and cert folders run under ``make test`` and neither the model
nor the pattern tables changed. The units other than hdo_ctrl and hdo_cand
were not synthesized alone again, because their RTL did not change.

The ORBGRAND block (``hdo_grand_top``) has a verification document of its own,
hdo_grand verification, whose section 10 lists what was run on its release
1.0 and what was not.

The combining buffer (``hdo_comb_top``) likewise has a verification document
of its own, hdo_comb verification, whose section 9 lists what was run on its
release 1.0 and what was not.
