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
are from the hdo_grand interface specification.

The netlist testbench ``tb_grand_gate`` (``dv/gate/tb_grand_gate.sv``, file
list ``dv/gate/grand_gate.f``) replays a case in the same way against the
synthesized netlist (section 9.2). Both testbenches include the shared bench
``dv/tb_grand/tb_grand_bench.svh``. It holds the settings, the clock, reset
and ports, the design instance, the stream source and sink, the APB master,
the scoring, the watchdog, the register and frame commands, the command loop
and the loading of the case. Each testbench adds its own ``finish_case``, which
prints the verdict, and ``run_other_command``, which the command loop calls for
every command that the bench does not run itself. In ``tb_grand_top`` that
task runs the resets and memory bit flips, and the testbench also tracks jobs
and search records from internal nets for the latency and interval of section
1.5. ``tb_grand_gate`` fails the case on any such command and measures no
latency or interval. The components are listed in the following table.

=================  ==========================================================
Component          Job
=================  ==========================================================
tb_grand_bench     Settings, clock, reset, ports, design instance, scoring,
                   watchdog, register and frame commands, command loop, case
                   loading, included in both testbenches
tb_grand_top       Resets, memory bit flips, job and search record tracking,
                   latency and interval, verdict
tb_grand_gate      Refusal of resets and bit flips, verdict
tb_grand_pkg       Case reader, scoreboard, status decoder
tb_axis_source     Input stream source with random idle gaps
tb_axis_sink       Result stream sink with random backpressure, result
                   collection by TLAST
tb_apb_master      APB4 setup and access phases, PPROT of each transfer,
                   waits for PREADY
tb_grand_chk       Port assertions, bound into ``hdo_grand_top``
=================  ==========================================================

The stream source, the stream sink, the APB master and the command types and
failure reporting of ``tb_top_pkg`` are those of the decoder's testbench. The
master drives PPROT with a value that only the PROT command of this testbench
sets, so the decoder's transfers keep PPROT at 0. The source takes the beat
type and the 17-bit TUSER width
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
table. Every other command (W, WS, WE, R, R2, F, S, Q, C, IRQ, SINK, RST, RSTA,
RSTW, ADM, AB2, STEP and END) keeps its meaning.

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
RE addr                  Read that must get PSLVERR and read data of zero, as
                         section 7.1 of the specification gives for an
                         unmapped address. The decoder's RE checks PSLVERR
                         alone.
PROT p                   PPROT, 0 to 7, of the APB transfers that follow. It
                         takes no cycle, and PPROT is 0 until the first PROT.
=======================  ======================================================

The aborted result of a job is its status word alone, with the TAG and SLOT of
the expected status, OUTCOME 3, CAUSE 1 and all other fields zero. Numbers
are hexadecimal, H included. A line that does not parse, a frame cut short by
the end of ``stim.txt`` or an RSTA that is not followed by one F and one APB
command fails the case before reset, and so does a case with no command or no
expected result. FLIP, RST, RSTA and RSTW are run by ``tb_grand_top`` only,
and ``tb_grand_gate`` fails a case that gives one of them.

The reader counts the fields of each line itself instead of taking the return
value of ``$sscanf``. One simulator returns −1 for a line with fewer fields
than the format, which had left every case without commands in that
simulator.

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
``tb_grand_gate`` accepts the same names, but it measures no latency or
interval, so it does not apply the two limits. It fails a case run with
``+sink_stall=0``, because the netlist case must run with backpressure.

1.4 Checks
----------

The scoreboard compares each result with the next expected line. The beat
count, the TLAST position and every bit must match. On a mismatch the log
gives the result index, the line of ``expect.txt``, both sets of beats, both
status words decoded field by field with the differing fields named, and the
codeword positions that differ. A result beyond the last expected one fails
the case, and so does a case whose count of start-of-frame beats differs from
its count of expected lines. APB responses are checked against each command
as in the decoder's testbench, except that a read given as RE must also
return zero read data.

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
backpressure of the result stream. In ``tb_grand_top``, a limit that is
given but cannot be measured fails the case.

1.6 Reset
---------

In ``tb_grand_top``, ``RST``, ``RSTA`` and ``RSTW`` work as in the decoder's
testbench (Hondo-OSD verification, section 1.6). ``RST`` asserts ``rst_n`` on a falling clock edge,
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
status, which ``dv/run/results.py`` checks. ``tb_grand_gate`` prints no
latency or interval lines, and its verdict reads
``GATE CASE <name> PASS: <n> results`` or
``GATE CASE <name> FAIL: <first error>``.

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
block.py       The block's own registers and ID value, column memory with
               SECDED, stream parser with its frame checks, admission, ECC
               events and log rule, abort, result beats and expected lines
cases.py       Case generator and the Golay figure of section 7.3
=============  ================================================================

The APB rules that both blocks follow are kept once, in
``dv/model/registers.py``, which the decoder's model (``dv/model/block.py``)
uses as well. It holds the offsets of the registers that the two blocks
share, write-one-to-clear of ECC_LOG.VALID and IRQ_STATUS, the merge of
IRQ_ENABLE, the counters that any write with a nonzero PSTRB clears, byte
strobes, the abort with nothing in flight, the error response of an unmapped
address and the counting of results and ECC events, with ECC counters that
saturate at 0xFFFF. ``block.py`` gives only the registers of its own block:
the ID value, the reset value and field mask of CONFIG, the slot descriptors
and MEM_ADDR, MEM_DATA and MEM_CMD. The model's ID register reads 0x48444710,
release 1.0.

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

H is counted, not walked. A head is a set of distinct parts from 9 to
min(n, LIM). For an abandoned job the model counts the heads with a sum of at
most LIM, with the usual partition count. For a decoded job of logistic
weight LW it counts those with a sum of at most min(LIM, LW − 1), and when the
result's tail is empty it takes instead the position of the result's head in
the head order, if that is larger. The position is the count of the lighter
heads plus, for each part of the head in turn, the heads of the same weight
that agree on the parts before it and have a smaller part there, plus one.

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

The pytest files ``test_grand_reference.py``, ``test_grand_codes.py``,
``test_grand_block.py`` and ``test_grand_regs_header.py`` in
``dv/model/tests`` run under ``make test`` with the decoder's model tests.
They check the following.

* The head counts of section 5.6 of the specification (9, 85, 582, 3,126 and
  14,250 for L = 16 to 80) and the guess counts (169 to 158,745 for L = 16 to
  64), the start of the head order, the order within one weight, parts capped
  by n, and that a nine-part head needs n ≥ 17.
* The model's head counts, for abandoned jobs and for decoded jobs whose tail
  is not empty at every LW, for every L from 0 to 127 at n = 17, 24 and 256,
  against a count of sets of distinct parts written afresh in the test. That
  count is itself checked against brute force at n = 17, against heads joined
  to the 256 tails, and against every column of the specification's head and
  guess table. For results with an empty tail, the model's H of every head
  equals its place in the sorted head order, at n = 17 and 24 for every
  weight up to 127 and at n = 256 up to weight 96, and exceeds the count of
  the lighter heads. The same heads with tails {1} and {8, 2} give the count
  of the heads below their LW. The whole
  head order at n = 256 (661,464 heads) is checked for strict order. The
  model's guess table is checked row by row for every L up to 127 at n = 17,
  and up to 80 at n = 24 and 256, because the model lists every guess and
  n = 256 at L = 127 holds 49,362,731 of them.
* The register header sw/hdo_grand_regs.h and the model's register map,
  masks, reset values, access types, status word and job word against the
  tables of the specification, which the test reads by their column rulers.
  A missing table or a row count other than the specification's fails the
  test.
* The reference search against a brute force that sorts every subset of ranks
  by the key of section 5.4 of the specification, at n = 16 for 12 random codes, s0 and LIM, a
  hand-made (16, 12) example with a tie of equal magnitudes, H of decoded and
  abandoned jobs, and H of single flips at ranks 64, 60 and 40 at n = 256,
  whose one-part head is the last head of its weight, so H counts every head
  up to its weight.
* H worked by hand at n = 16 (1 for a codeword, 14 and 15 for heads (12 10)
  and (13 9) at LW 22, 15 for (13 9) with rank 1 added, 20 and 21 for (14 10)
  and (15 9) at LIM 24), and at n = 256 and LIM 64: 3,126 for head (64) with
  an empty tail, 2,829 heads of weight 63 or less for a result of LW 64 with a
  tail, and 3,068 for head (34 30).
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

``make cases`` runs the generators of ``dv/model``, among them
``python3 -m dv.model.grand.cases``, which writes every generated folder of
``dv/tests/cases/grand`` from fixed seeds and prints one summary line per
folder and the Golay figure of section 7.3. It accepts case names, writes
elsewhere with ``--directory`` and skips the Golay figure with ``--no-ml``.
Each generated folder starts from reset, loads its slots column by column
through MEM_ADDR, MEM_DATA and MEM_CMD, and enables them. Its files begin with
the folder's name and summary and say that they are generated. The folders
smoke_codeword and smoke_hamming16 are written by hand.

Writing all 46 generated folders into a build folder with that command, Golay
figure included, took 44 s on a shared machine, and the folders written equal
those of ``dv/tests/cases/grand``.

3.2 Case list
-------------

The 48 folders are listed in the following table. Unless stated, the
testbench defaults for gaps and stalls apply.

===================================  =======  ==============================================
Case                                 Results  Content
===================================  =======  ==============================================
acceptance_short                     700      Acceptance, section 3.3
acceptance_golay24                   500      Acceptance, section 3.3
acceptance_bch127                    500      Acceptance, section 3.3
acceptance_ebch256                   450      Acceptance, section 3.3
acceptance_random256                 450      Acceptance, section 3.3
acceptance_mixed256                  400      Acceptance, section 3.3
rate_random256                       200      random256 frames at 5.5 to 7 dB kept by the
                                              model for H ≤ 32, without gaps or stalls
worst_random256                      4        Twice an abandoned random256 job at LIM 64
                                              (H = 3,126) with a codeword frame queued
                                              behind it
directed_guesses                     30       (64, 32) code: LW 0, ranks 1 and 2, head (9),
                                              a full tail, a match at LW = LIM and at
                                              LIM + 1, a flip at rank LIM + 1, LIM 0 and 1,
                                              a flip at rank 64 with LIM 127, a five-part
                                              head and 16 random rank sets at LIM 5 to 33
directed_ties                        6        Equal-LW guesses decided by tail index, head
                                              weight and head order, on (40, 8) codes
directed_nine_parts                  6        Heads of nine parts with and without tail
                                              ranks on the (17, 1) code, at LIM 127, 120
                                              and 119
directed_max_weight                  7        Ranks 1 to 15 sent on (17, 1) codes, matched
                                              at LW 120 with HW 15 at LIM 127 and 120 and
                                              abandoned at 119, ranks 9 to 17 with tails
                                              {4, 6} and {1, 3, 6} matched at LW 127 (HW 11
                                              and 12) and abandoned at LIM 126, and a set of
                                              LW 111 matched first by one of LW 78
directed_magnitudes                  54       Every magnitude 0, 1, 17 or 31 with errors at
                                              chosen ranks, 1 to 20 zero magnitudes, and
                                              magnitudes of 0 and 31 only, on golay24 and
                                              random256
directed_codes                       80       Four pairs of codes loaded back to back on
                                              both slots, with n of 16, 17, 24, 127, 250
                                              and 256 and r of 1, 5, 12, 14, 16, 17 and 32,
                                              alternating frames at LIM 48
directed_high_bits                   44       Random bits above r in every column of
                                              golay24, the (16, 15) parity code and a
                                              (130, 113) code, four columns read back in
                                              full, and frames decoded on each code
directed_saturated                   15       Saturated counts from 0 to 256 at SAT_LIMIT
                                              511, 255, 0 and 100, and frames with every
                                              symbol saturated, decoded and abandoned
directed_saturated_beats             40       Saturated results of 1 + ceil(n/64) beats for
                                              ten codes with n from 16 to 256, including
                                              n = 64, 65, 128, 129, 192 and 193
directed_frame_errors                44       Beats outside a frame, early, first-beat and
                                              missing TLAST, start of frame on beat 1 and
                                              on the last beat, a disabled slot, seven
                                              invalid geometries and the valid limits,
                                              between good frames, with the counters
directed_discard_sof                 9        Start of frame ending the discard after a
                                              missing TLAST on golay24 and random256 frames
                                              and after an abort of a random256 frame in
                                              reception, with the job, result, error and
                                              discard counters read after each
directed_cause_priority              8        Length errors (TLAST on beats 0 and 5, no
                                              TLAST on beat 31, start of frame on beat 3) on
                                              random256 with an uncorrectable column in
                                              row 31, each reporting cause 2 and still
                                              logging the column, the frame after the beat 3
                                              start reporting cause 4, then a repair and a
                                              LIM 127 frame without its TLAST that must not
                                              be searched
directed_fifo_full                   18       Sink held after 0, 3 and 7 beats under six
                                              n = 256 jobs, so the FIFO holds two results
                                              and a first beat waits, with 10 % source
                                              gaps
directed_lane_junk                   40       Random bits [7:6], random lanes past n − 1
                                              and random ``tuser[16:1]`` on later beats
directed_ecc_single                  24       Single flips in data, check and parity bits
                                              of both slots, APB reads that correct
                                              without logging, two events in one row and
                                              in two rows, a length-error frame that
                                              gathers, a configuration-error frame that
                                              does not, and an unused column
directed_ecc_double                  16       Double flips in four columns, the other slot
                                              decoding at once, the repair sequence and a
                                              decode after it
directed_ecc_triple                  16       Three- and four-bit errors in columns of both
                                              slots that the SECDED code reads as
                                              uncorrectable (s = 52 and 62), as one error of
                                              the overall, a data or a check bit (s = 0, 15
                                              and 4) or as clean, with the ECC registers,
                                              MEM_DATA and MEM_STATUS read
directed_ecc_rmw                     4        A column write beside a column with two
                                              flips and one with one flip in the same row,
                                              which keeps both errors
directed_ecc_log                     12       An uncorrectable column kept in ECC_LOG over
                                              corrected ones in its row and in a later row
                                              until VALID is cleared, an uncorrectable
                                              column over a logged corrected one, and three
                                              uncorrectable columns repaired together
directed_ecc_log_clear               50       ECC_LOG.VALID cleared 1 to 73 cycles after
                                              the last beat of a random256 frame with a
                                              corrected column in every row, while an
                                              uncorrectable golay24 column is logged, and
                                              ECC_LOG read with R2 (cleared first or
                                              last), without gaps or stalls
directed_ecc_saturate                258      ECC_CORRECTED taken to 0xFFFF by 257
                                              random256 jobs of 256 corrected columns each,
                                              then cleared and counting 256 after one more
                                              job, without gaps or stalls
directed_ecc_uncorrectable_saturate  258      ECC_UNCORRECTABLE taken to 0xFFFF by 257
                                              random256 jobs with two flipped bits in every
                                              column, then cleared and counting 256 after
                                              one more job, without gaps or stalls
directed_unused_columns              28       BCH (127, 113) and a (17, 8) code, whose last
                                              row holds columns that are never written,
                                              with flips there
directed_single_flips                15       Single flips at ranks 16, 18, 9, 40 and 1 at
                                              n = 256 and LIM 64, without gaps or stalls
directed_late_head                   3        Single flips at ranks 64, 60 and 40 at
                                              n = 256 and LIM 64, each matched by a
                                              one-part head with an empty tail, without
                                              gaps or stalls
directed_abort                       45       Abort with nothing in flight, with two
                                              results held by the sink and two jobs behind
                                              them, with a held first beat, a second
                                              abort while pending, an abort of a frame
                                              being received, and aborts 1 to 4,000 cycles
                                              after an abandoned n = 256 job (A forms)
directed_abort_jobs                  18       STATUS.JOBS and ABORT_PENDING while aborted
                                              results wait for FIFO room, and aborts 300
                                              and 1,500 cycles into an abandoned search
directed_abort_ecc                   64       Aborts 1 to 76 cycles after the last beat of
                                              a random256 frame with one corrected or
                                              uncorrectable column in row 0, 16 or 31,
                                              ECC_LOG, the ECC counters and IRQ_STATUS
                                              read with R2 (event logged or not), then a
                                              repair, a clear and a golay24 job, without
                                              gaps or stalls
directed_abort_timing                83       Aborts 1 to 80 cycles after the last beat of
                                              a hamming16 frame, and an abort with two
                                              results held in the FIFO and no job in
                                              flight, without gaps or stalls
directed_abort_bound                 13       ABORT_DONE read in the transfer after an abort
                                              with nothing in flight, and STATUS read 10 to
                                              12 cycles after aborts of a searching job, of
                                              a search with a job behind it, of an n = 256
                                              gather (SLOT1_GATHER cleared) and of a frame
                                              in reception, without gaps or stalls
directed_reload                      250      Slot 1 reloaded with three codes while slot 0
                                              decodes ebch256, then interleaved frames,
                                              with 25 % gaps and stalls
directed_capture                     10       SAT_LIMIT, ENABLE and geometry of both slots
                                              and two columns of slot 0 changed while an
                                              abandoned random256 job searches with a
                                              golay24 job behind it, both with saturated
                                              symbols, at SAT_LIMIT 511 and 0, without gaps
                                              or stalls
directed_gather_pending              9        Column writes to slot 0 refused while
                                              STATUS.SLOT0_GATHER shows the gather of an
                                              n = 256 frame, for columns 3, 131 and 255,
                                              which read back unchanged, and a write to
                                              slot 1 meanwhile, without gaps or stalls
directed_registers                   5        Reset values, unmapped addresses, PADDR[1:0],
                                              field masks, read-only registers, byte
                                              strobes, the geometry lock, MEM_CMD errors,
                                              counters, W1C and write-to-clear, with PPROT
                                              taking the values 1 to 7 in turn, one
                                              transfer each
directed_register_access             1        All-ones writes to every unmapped word up to
                                              0x0FC, writes with PADDR[1:0] nonzero, byte
                                              strobes of IRQ_ENABLE, MEM_ADDR and SLOT_CTRL,
                                              MEM_CMD and CONTROL read as zero after writes,
                                              and a CONTROL write without byte 0 under a
                                              searching job, without gaps or stalls, with
                                              PPROT taking the values 1 to 7 in turn
directed_interrupt                   4        Each interrupt source alone against ``irq``,
                                              masked by IRQ_ENABLE and cleared by W1C
directed_reset                       60       Reset in mid-frame, resets 5 to 400 cycles
                                              into bursts of four jobs with a frame and an
                                              APB access in the first cycle after (RSTA),
                                              memories read back, and a reset with the
                                              result stream held
directed_reset_write                 7        Reset a quarter period after edges 0 to 10 of
                                              a column write, with the column and its row
                                              read back
directed_reset_write_load            784      Reset after each edge of a slot 1 column
                                              write, up to its end, started before, during
                                              and after a slot 0 gather, then read back
directed_abort_twice                 44       Abort with nothing in flight, a first beat in
                                              the next cycle and a second abort 2 to 12
                                              cycles after the first, without gaps or stalls
smoke_codeword                       1        Hamming (16, 11) codeword frame, ID and reset
                                              values
smoke_hamming16                      11       Frames, registers, one ECC event, an abort
                                              with three jobs, RST, RSTA and RSTW
===================================  =======  ==============================================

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
beyond the heads that the search visits, which are the H heads of section 5.6
of the specification.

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
of four cycles in mid-job, each followed by a job. The testbench drives the
RAM reset as the synchronizer gives it, falling two edges after ``rst_n`` and
rising with it. The time from token to last placement row at n = 256, with
the port and gather ready, must not exceed 36 cycles.

5 Checkers
==========

Each unit of the block has a checker module in ``rtl/sva``, bound into it
and listed in ``rtl/hdo_grand_sva.f``, so its concurrent assertions run in
every top-level case. The unit testbenches compile the checker of their
unit. The decoder's RAM checker is bound to the shared RAM wrapper as well.
A reset shorter than the specified two cycles reaches the flops reset from
rst_n_ram only at the edge that releases ``rst_n``, so the properties on the
claim, the column access and its done pulse start one cycle after reset,
from the flag of ``rtl/sva/hdo_reset_settled.sv`` that the three checkers
concerned share.
The checkers also hold the 35 cover points listed at the end of this section,
whose hits ``make coverage`` reports (section 7.4).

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
RAM pin inputs     Claim, row-read valid and address change only at rising
                   edges while the RAM reset is high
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
Walk length        While the bound stays at or below LIM + 1 and never rises,
                   the walk is busy for at most H + G + 1 cycles
Head count         A walk whose bound stays at LIM + 1, so that nothing
                   matches, emits exactly H heads
Job time           Each job ends within H + G + 7 cycles of its acceptance,
                   not counting the cycles in which its record waits for the
                   one ahead
=================  ============================================================

H and G are those of section 8.2, worked out by the checker for the n and LIM
of each job.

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
                           cycles, a write comes once, right after the read
                           of its own row, with the new column and fresh check
                           bits in its lane and the seven other columns exactly
                           as read, and the inputs of the RAM pin flops change
                           only at rising edges while the RAM reset is high
hdo_grand_ctrl_regs_chk    APB setup, access and response rules, PREADY within
                           a bound, known read data and ``irq``, column writes
                           only to a disabled slot without a pending gather,
                           ECC counters at most 0xFFFF, stepping by at most
                           eight and saturating, job counters stepping by at
                           most one, and the ECC_LOG rule of section 9.2 of the
                           specification. An uncorrectable entry is kept until
                           VALID is cleared, an uncorrectable event is always
                           taken, a corrected event only when the log is
                           empty, holds a corrected entry or is cleared in the
                           same cycle, and in each case the event of the
                           highest position. A clear without an event empties
                           the log, which otherwise holds.
hdo_grand_ctrl_result_chk  Two results at most, no record taken while an abort
                           is pending, rebuild emptied by a flush, aborted
                           results only with an empty rebuild, head parts
                           within the ranks of their level, no FIFO overflow or
                           underflow, beats in order with TLAST on the result's
                           last beat, TLAST low while idle, stalled beats held
                           and known
hdo_grand_flow_chk         Search start and record acceptance for jobs in the
                           right state, an offered record only for the oldest
                           started job, with its tag and slot, a cause other
                           than aborted and 16 ≤ n ≤ 256 when it has no cause,
                           records in admission order, STATUS.JOBS equal to
                           the jobs in flight, FIFO room, each status beat of
                           the oldest job, with the aborted cause exactly for
                           a job still in flight after the flush cycle and the
                           cause of its record otherwise, result length, no
                           admission or record taken while an abort is
                           pending, and the admission and record acceptance
                           rules as specified. With ``m_axis_tready`` high, the
                           last beat of a result comes within 12 cycles of the
                           record's acceptance and 14 of its first offer, a
                           record waits at most 5 cycles, and an abort is done
                           within 11 cycles with no job left in flight.
=========================  ====================================================

The cover points of the checkers are listed in the following table. The events
of the test plan's points and their hits are given in section 7.4.

=========================  ====================================================
Checker                    Cover points
=========================  ====================================================
hdo_grand_search_chk       c_nine_part_head, c_lim_zero, c_abandoned,
                           c_tie_head_order, c_tie_head_same_weight,
                           c_tie_tail_index, c_match_heads_behind,
                           c_abort_in_search
hdo_grand_gather_chk       c_config_token, c_memory_error, c_offer_stall,
                           c_flush_in_rows, c_ecc_single, c_ecc_double,
                           c_flush_after_events
hdo_grand_ctrl_regs_chk    c_log_corrected_refused, c_log_both_kinds,
                           c_log_clear_with_event,
                           c_log_clear_over_uncorrectable, c_column_write,
                           c_column_read, c_error_response
hdo_grand_ctrl_result_chk  c_fifo_full, c_stalled_beat, c_longest_result,
                           c_flush_in_rebuild
hdo_grand_ctrl_seq_chk     c_abort_with_two, c_abort_idle, c_gather_at_abort,
                           c_commit_in_flush
hdo_grand_flow_chk         c_two_in_flight, c_abort_done_full
hdo_grand_ctrl_mem_chk     c_wait_for_claim, c_claim_waits
hdo_grand_ctrl_chk         c_admitted
=========================  ====================================================

The ingest and ranking checkers hold no cover points.

6 Specification coverage
========================

6.1 Method
----------

Each clause of the hdo_grand interface specification was listed with the
top-level folders that exercise it and the check that fails when the design
breaks it. The clauses are the port rules, formats, register fields and access
types, error and status codes, decoding rules, limits, reset and abort rules,
the interrupt and the ECC rules, 91 in all. The listing read the stimulus and
expected results of the folders, the scoreboard and command checks of the
testbench and the assertions of ``tb_grand_chk``. It did not count the
checkers of section 5, the unit testbenches or the proofs, so a clause that
only they check is not counted as exercised.

A clause is exercised when a top-level check fails if the design breaks it. It
is weak when a folder reaches it but the check accepts a wrong value or
covers only part of it, and not tested when no folder reaches it. Ten
folders were written for the clauses that the listing found weak or not
tested: directed_high_bits, directed_capture, directed_gather_pending,
directed_discard_sof, directed_cause_priority, directed_ecc_triple,
directed_ecc_uncorrectable_saturate, directed_register_access,
directed_abort_bound and directed_max_weight. The counts before and after
them are given in the following table.

=======================  =========  ====  ==========
Folders                  Exercised  Weak  Not tested
=======================  =========  ====  ==========
Before the ten folders   62         17    12
With the ten folders     80         6     5
=======================  =========  ====  ==========

The ten folders moved 18 clauses, 7 of them not tested before and 11 weak,
and some of these are still exercised in part only, as the table of section
6.2 states. The check of the zero read data of RE (section 1.4) was added to
the testbench after the listing. It makes the unmapped read of section 7.1 of
the specification exercised. The PROT command (section 1.2), used later in
directed_registers and directed_register_access, makes the ``pprot`` clause
exercised as well, so 82 clauses are exercised, 5 are weak and 4 are not
tested.

6.2 Clauses
-----------

The clauses are given in the following table, grouped by the section of the
specification that states them. Every clause that is weak or not tested has a
row of its own.

==========  ==============================  ===========  ==========================================
Section     Clauses                         Rating       Folders and check
==========  ==============================  ===========  ==========================================
2           Port names, directions and      1 exercised  Every folder. The testbench connects every
            widths                                       port by name, so a difference stops the
                                                         build.
2           ``pprot`` ignored, outcome      1 exercised  directed_registers,
            independent of PPROT                         directed_register_access. Every transfer
                                                         has PPROT of 1 to 7 and the response and
                                                         effect expected for PPROT = 0.
2           Outputs known outside reset     Weak         known_outputs acts in four-state runs
                                                         only, and ``make test`` runs the design in
                                                         two states.
3.1         Lane layout and sign, ignored   3 exercised  Every decoding folder, directed_lane_junk,
            lane bits and lanes past                     directed_magnitudes, directed_saturated.
            n − 1, magnitude and                         Codewords and SATURATED compared.
            saturation
3.2         Job word fields,                2 exercised  Every folder, directed_guesses and
            ``tuser[16:1]`` ignored after                directed_max_weight (LIM 0 to 127),
            the first beat                               directed_lane_junk. TAG and SLOT echoed in
                                                         every status.
3.3         Values captured at admission,   6 exercised  directed_capture, directed_fifo_full,
            admission rule, ready through                directed_abort, directed_abort_jobs,
            a frame, held first beat,                    directed_frame_errors, directed_reset,
            discarded beats and their                    directed_discard_sof,
            count                                        directed_abort_bound. Results in order,
                                                         STATUS.JOBS, ready_within_frame,
                                                         BEATS_DISCARDED.
3.4         The four frame checks, start    6 exercised  directed_frame_errors,
            of frame ending a discard,                   directed_cause_priority,
            every LIM valid                              directed_discard_sof, directed_guesses,
                                                         directed_nine_parts, directed_max_weight.
                                                         Error status and BEATS_DISCARDED.
4.1         Beat count and order, codeword  3 exercised  Every folder, directed_saturated_beats,
            zero above n − 1, FIFO of two                directed_codes, directed_fifo_full,
            results                                      directed_abort_jobs. Beat count and TLAST,
                                                         status_ends_error, result_length.
4.1         Last beat within 12 cycles of   Not tested   No testbench check times a result from its
            the record                                   own search record.
4.2         Status fields and reserved      3 exercised  Every folder, directed_saturated,
            bits, error and abort results,               directed_saturated_beats,
            outcome order and ABANDONED                  directed_capture. All 64 bits compared.
5.1 to 5.5  Ranking, s0, guesses, order,    5 exercised  directed_magnitudes, directed_ties,
            result                                       directed_guesses, directed_nine_parts,
                                                         directed_max_weight (LW 127, HW 15),
                                                         directed_high_bits, the acceptance
                                                         folders. Results compared.
5.6         Head count H and the head       Weak         H only sets the latency limit. The model
            table                                        tests check H against the head order, by
                                                         hand at n = 16 and for the flip at rank 64
                                                         (section 2.5).
6.1         Column bits at or above r,      2 exercised  directed_high_bits, every folder. Results
            loading while disabled                       and 32-bit column reads.
6.2         Check bits and logged           4 exercised  directed_ecc_single, directed_ecc_double,
            syndrome, correction,                        directed_ecc_log, directed_ecc_rmw,
            uncorrectable words, words of                directed_ecc_triple. Results, ECC
            three and four errors                        registers, MEM_DATA and MEM_STATUS.
6.3         Memory layout                   1 exercised  Every ECC folder. Flips placed by the
                                                         layout give the expected events in both
                                                         slots and all eight places of a row.
6.4         MEM_CMD errors, writes refused  6 exercised  directed_registers,
            while enabled or with a gather               directed_gather_pending, directed_ecc_rmw,
            pending, read-modify-write,                  directed_ecc_single, directed_ecc_double,
            reads, 48-cycle bound                        directed_ecc_triple, directed_reload. WE,
                                                         read-back, mem_cmd_bounded.
7.1         Offsets and reset values,       8 exercised  directed_registers,
            PADDR[1:0], unmapped writes,                 directed_register_access, smoke_codeword,
            writes to read-only registers,               directed_ecc_saturate,
            write-only registers and                     directed_ecc_uncorrectable_saturate.
            reserved bits, PSTRB, WC                     Registers read back after the writes.
            clears, 16-bit saturation
7.1         Unmapped read returns zero      1 exercised  directed_registers, smoke_hamming16. Rated
            with PSLVERR                                 weak by the listing, because RE then
                                                         checked PSLVERR alone. RE now checks the
                                                         zero read data as well.
7.1         32-bit counters wrap to 0       Not tested   2^32 events are out of reach in
                                                         simulation.
7.1         ECC_LOG and IRQ_STATUS show an  Not tested   The case commands do not see the cycle of
            event from the next cycle, the               an event.
            counters from the second
7.1         Order of a clearing write and   Weak         Only ECC_LOG.VALID is swept against a
            an event                                     clear, and its R2 reads accept either
                                                         order.
7.2         GEOM lock, ENABLE at any time,  5 exercised  directed_registers, directed_capture,
            STATUS.JOBS, SLOTx_GATHER,                   directed_abort_jobs, directed_fifo_full,
            MEM_ADDR.COLUMN                              directed_gather_pending,
                                                         directed_abort_bound. STATUS reads under a
                                                         mask and read-back.
8           ``irq`` and its five sources    1 exercised  directed_interrupt, the ECC folders,
                                                         directed_abort. IRQ commands and
                                                         IRQ_STATUS reads.
9.1         Causes 1 to 4 and their         4 exercised  directed_abort, directed_frame_errors,
            priority, every row gathered                 directed_ecc_double, directed_ecc_single,
            after a failed frame check, no               directed_cause_priority. CAUSE, ECC_LOG,
            search of a failed job                       ECC_UNCORRECTABLE, and the watchdog, which
                                                         a search of the failed LIM 127 job would
                                                         trip. The priority is pinned for a length
                                                         error over a code-memory error only,
                                                         because aborted results are given in A
                                                         form.
9.2         Positions at or above n, eight  5 exercised  directed_unused_columns,
            events a cycle, log rules,                   directed_ecc_single,
            uncorrectable events, no                     directed_ecc_saturate,
            rewrite of the memory                        directed_ecc_uncorrectable_saturate,
                                                         directed_ecc_log, directed_ecc_double,
                                                         directed_ecc_rmw. Counters, ECC_LOG and
                                                         results.
9.3         Repair                          1 exercised  directed_ecc_double, directed_ecc_log,
                                                         directed_ecc_rmw. Results and registers.
10          Aborted results in order,       6 exercised  directed_abort, directed_abort_jobs,
            partly received frame and held               directed_abort_ecc, directed_abort_timing,
            first beat, prefix of an                     directed_abort_bound,
            aborted gather, ABORT_PENDING                directed_discard_sof. Results,
            and ABORT_DONE, abort with                   BEATS_DISCARDED, R2 reads of the ECC
            nothing in flight, 11-cycle                  registers, STATUS read 10 to 12 cycles
            bound                                        after the write. An abort with nothing in
                                                         flight is read as done 3 to 4 cycles after
                                                         the write, so the single cycle is not
                                                         pinned.
10          A job being rebuilt is in       Weak         The A forms of directed_abort_timing
            flight and aborted                           accept either outcome, and the rebuild
                                                         cycles do not show at the ports.
11          ``rst_n`` low for at least two  Weak         directed_reset holds reset for one cycle
            cycles                                       in two of its resets.
11          Jobs dropped and a result cut,  4 exercised  directed_reset, directed_reset_write,
            ports quiet in reset and two                 smoke_hamming16, and quiet_in_reset in
            cycles after, state after                    every folder.
            reset, column write cut by
            reset
11          Register write cut by reset     Not tested   Every register is reset anyway, so the
            not performed                                ports cannot show whether the write took
                                                         place.
12          Concurrent requests             1 exercised  The rows of specification sections 3.3,
                                                         6.4, 7.2, 10 and 11 above, and a column
                                                         write during the other slot's gather in
                                                         directed_gather_pending and
                                                         directed_reload.
13          Latency, worst case, rate       3 exercised  The acceptance folders, rate_random256,
                                                         worst_random256, directed_codes,
                                                         directed_single_flips and
                                                         directed_late_head, by
                                                         ``+max_latency_base`` and
                                                         ``+max_interval``.
==========  ==============================  ===========  ==========================================

6.3 Open points
---------------

The following points remain open after the ten folders.

* No testbench check times the last beat of a result from its own search
  record, so the bound of 12 cycles of section 4.1 of the specification is
  not checked by the testbench. The testbench sees the record handshake, but
  uses it only as the start of the next job's latency (section 1.5), whose
  limit of 200 + H is far looser. The design's checker ``hdo_grand_flow_chk``
  asserts the bound while ``m_axis_tready`` stays high (section 5), and the
  job flow proof proves it (section 8.1). The listing counted neither.
* The order of a clearing write and an event (section 7.1 of the
  specification) is checked only for ECC_LOG.VALID, in
  directed_ecc_log_clear, and there with R2 reads that accept the value of
  either order, so an event lost or counted twice in one order passes. No
  folder sweeps a clear of a counter or of an IRQ_STATUS bit against an event.
  The register checker asserts the ECC_LOG rule, but its counter assertions
  accept any count up to eight after a clear of an ECC counter and up to one
  after a clear of a job counter, and no checker follows the IRQ_STATUS bits.
* The known-output assertion of ``tb_grand_chk`` cannot fail in
  ``make test``, because the design runs in two states there. Only the
  netlist tests of section 9.2 run the design from X, in four states.
* directed_reset holds ``rst_n`` low for one cycle in two of its RSTA
  commands, where section 11 of the specification asks for at least two. In
  those two resets the folder runs the design outside its specification.
* directed_gather_pending relies on each refused column write landing inside
  the gather of an n = 256 frame, about ten cycles after the frame's last
  beat, and the specification gives no cycle by which the gather must still
  be pending. STATUS.SLOT0_GATHER is read set in the transfer before each
  write. A design that finished the gather sooner would fail the folder
  without breaking the specification.

The other weak and untested clauses are given with their reasons in the table
of section 6.2.

7 Measured results
==================

7.1 Top-level cases
-------------------

The figures of the following table were measured by ``make test`` in the
simulator with SEED = 1, with H as corrected in section 5.6 of the
specification. The interval of a folder with stalls includes them, so only
rate_random256 gives the rate.

=====================  ==========  =======  ========  ========  ==============  ======
Case                   n           Worst    Worst     Interval  Limits          Result
                                   latency  minus H
=====================  ==========  =======  ========  ========  ==============  ======
acceptance_short       16, 24      205      27        18.14     200 + H         Pass
acceptance_golay24     24, 16      153      31        20.33     200 + H         Pass
acceptance_bch127      127, 24     301      51        39.35     200 + H         Pass
acceptance_ebch256     256, 127    3,186    73        115.20    200 + H         Pass
acceptance_random256   256         3,184    71        121.41    200 + H         Pass
acceptance_mixed256    256         643      72        88.53     200 + H         Pass
rate_random256         256         83       64        73.99     200 + H, 100    Pass
worst_random256        256         3,186    60        1,088.00  200 + H         Pass
directed_codes         16 to 256   643      67        263.35    200 + H         Pass
directed_single_flips  256         296      64        110.50    200 + H         Pass
directed_late_head     256         3,184    64        1,261.00  200 + H         Pass
=====================  ==========  =======  ========  ========  ==============  ======

The abandoned job of worst_random256 at LIM 64 took 3,186 cycles, 60 beyond
its 3,126 heads, against the limit of 3,326. The frames of rate_random256
left at one per 73.99 cycles against the target of one per 100. The other
folders of section 3.2 carry no latency or interval limit, and all of them
pass. Their figures follow the stalls that they set up and are not targets.

In directed_late_head the flip at rank 64 (H = 3,126) took 3,184 cycles
against 200 + H = 3,326, and the flip at rank 60 (H = 2,090) took 2,154
cycles against 2,290. The flip at rank 40 has H = 232.

All 48 folders were run on the release 1.0 RTL with the corrected H, by the
rules of ``make test`` (``make test-run`` with the ORBGRAND folders alone,
then ``dv/run/results.py``), SEED = 1 and two jobs, and every folder passed.
The figures of the table were read from the logs of that run. The folders
without a latency limit were measured in the same run. Their worst latency
minus H is at most 73 cycles, and 113 in smoke_hamming16 (n = 16), except in
directed_abort, directed_abort_jobs, directed_abort_timing and
directed_fifo_full, whose sink holds results or whose aborts delay them by
design. Every n = 256 frame of the other folders is therefore within
200 + H by at least 127 cycles. After the control registers of the block were
given a reset, all 48 folders, the two unit tests and the whole model suite
(532 tests) were run again in the same way, and every one passed, the
folders and unit tests with the figures of this section and of section 7.2.
A ``make test`` run of the
block's two unit tests and its first 34 folders, before the four folders of
section 7.4 were added, took 31.6 s with JOBS = 3 on a machine shared with
other runs.

7.2 Unit and model tests
------------------------

The unit figures of the following table were measured in the ``make test``
run of release 1.0, before the correction of H, which the unit testbenches do
not use. The model tests of the block, a selection of the suite that
``make test`` runs, were measured after it by
``python3 -m pytest -q dv/model/tests/test_grand_*.py``.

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
Model tests              204 passed in 41.3 s
=======================  ======================================================

7.3 Golay code against maximum likelihood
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

7.4 Coverage
------------

``make coverage`` measures the block after the decoder, in a run of its own.
It builds the top-level testbench and the ranking unit testbench in Verilator
with ``--coverage-line --coverage-user``, runs every folder of
``dv/tests/cases/grand`` and the ranking unit test with the seed of
``make test``, and merges their databases apart from the decoder's into
``build/coverage/grand``. ``dv/run/coverage.py`` then counts the files of
``rtl/hdo_grand.f`` without those of ``rtl/hdo.f``, so the reset synchronizer,
delay line, RAM wrapper and model and the SECDED encoder and decoder are
counted with the decoder's tests only. ``hdo_grand_pkg``, ``hdo_grand_ctrl``
and ``hdo_grand_top`` hold types and wiring and have no points. Points, targets
and failures are those of the decoder (Hondo-OSD verification, section 6.1),
and the uncovered lines and arms are written to
``build/coverage/grand/uncovered.txt``.

The testbench is built with ``--output-split-cfuncs 2000``. Without it, the
enumerator lands in a few very large evaluation functions, and the C++
compiler had not finished the testbench after 25 minutes. The search unit
testbench is not run under coverage. Its build with coverage had compiled 6 of
its 76 C++ files after 8 minutes, far beyond the CI budget, so the figures of
``hdo_grand_search`` and ``hdo_grand_search_enum`` come from the top-level
folders alone.

Exclusions are kept in ``dv/cover/grand_exclusions.tsv``, in the format of the
decoder's file. The excluded groups are listed in the following table.

===========================  =====  ============================================
Group                        Rows   Reason
===========================  =====  ============================================
Table functions              22     Called only to set localparams, directly
                                    or from such a function, so they run at
                                    elaboration and never in simulation
Default argument             1      The default of ``at_most`` in the header of
                                    ``level_flags`` is counted as a point, and
                                    every call in simulation gives the argument
Gather lane bound            1      Decided by parameters, never taken at
                                    NMAX = 256
State defaults               3      Reached only from a state that no
                                    assignment writes
===========================  =====  ============================================

The figures measured by ``make coverage`` with SEED = 1 are given in the
following table.

===========================  ==========================
Figure                       Measured
===========================  ==========================
Lines                        99.9 % (1,129 of 1,130)
Branches                     99.6 % (455 of 457)
Points excluded              88
Cover points hit             35 of 35
===========================  ==========================

One line and two arms stay uncovered, because no valid geometry reaches them.
In ``hdo_grand_rank`` the last row issued straight from the sort state needs a
job of one row, and in ``hdo_grand_ingest`` a first beat that ends its frame
without a length error needs a job of one beat. Both need n of 8 or less, and
the geometry check refuses n below 16.

The cover points of the test plan and their hits are given in the following
table. The other 22 cover points of the checkers were hit as well, and the
summary of ``make coverage`` lists all of them.

==============================  ==================  =========================================  =====
Cover point                     Checker             Event                                      Hits
==============================  ==================  =========================================  =====
c_nine_part_head                search              A head of nine parts is emitted            5
c_lim_zero                      search              A job with LIM = 0 starts its search       13
c_abandoned                     search              A record without a guess for a job         58
                                                    without a cause
c_tie_head_order                search              A later head matches at the best LW and    16
                                                    is refused
c_tie_head_same_weight          search              As above, with the head weight of the      2
                                                    best
c_tie_tail_index                search              A new best wins over a hit of the same     11
                                                    head with equal tail weight and a higher
                                                    tail index
c_match_heads_behind            search              A new best with later heads in the         4,340
                                                    pipeline
c_abort_in_search               search              A flush while the enumerator emits heads   14
c_ecc_single                    gather              A corrected column                         9,141
c_ecc_double                    gather              An uncorrectable column                    55
c_flush_after_events            gather              A flush that cuts a gather after some of   6
                                                    its ECC events
c_fifo_full                     ctrl_result         Two results in the result FIFO             39,988
c_log_clear_over_uncorrectable  ctrl_regs           A clear of ECC_LOG.VALID in the access     11
                                                    cycle of a corrected event while an
                                                    uncorrectable column is logged
==============================  ==================  =========================================  =====

The four folders directed_abort_ecc, directed_abort_timing,
directed_ecc_log_clear and directed_ecc_saturate of section 3.2 were added for
coverage.

8 Formal proofs and mutants
===========================

8.1 Job flow
------------

The job flow proof (``formal/grand_flow``) runs the sequencer and the result
unit of the control unit (``hdo_grand_ctrl_seq`` and ``hdo_grand_ctrl_result``)
with hard decisions and permutations of 16 positions. The register file, the
column memory and the other units are replaced by free inputs. Each job is
tagged with its admission number modulo 16, which exceeds the four jobs that
can lie between admission and the last beat of their result. The proof shows
the following.

* Every admitted job gets exactly one result, in admission order, with its own
  tag and slot. At most two jobs are in flight and STATUS.JOBS counts them. No
  result is committed into a full FIFO or sent before it is committed.
* A job still in flight after the flush cycle of an abort gets an aborted
  result, and every other job gets the cause of its own record. TLAST comes on
  beat 0 of an error or abort result and on beat ceil(n/64) of any other.
* Admission and record acceptance follow sections 3.3 and 4.1 of the
  specification, and neither happens while an abort is pending. No job is in
  flight after the cycle in which an abort completes.
* Each job ends within the bounds of the following table, with
  ``m_axis_tready`` high in the cycles given.

==========================  ==============================  =======  ==========
From                        To                              Bound    Sink ready
==========================  ==============================  =======  ==========
Record accepted at A        Last beat of the job's result   A + 12   After A
Record first offered at V   Record accepted, unless an      V + 5    From V
                            abort drops it
Record first offered at V   Last beat of the job's result   V + 14   From V
CONTROL.ABORT written at W  Abort complete (ABORT_DONE)     W + 11   After W
==========================  ==============================  =======  ==========

A result here is the decoded, error or aborted result, whichever the job
gets. The bounds of 12 and 11 cycles are those of sections 4.1 and 10 of the
specification. The cover task reaches every bound exactly, so none of them can
be lowered.

The proof assumes the following of the rest of the block.

* ``rst_n`` is low in the first cycle only.
* A first beat is admitted only while ``ctrl_ingest_admit_ok`` is high, with no
  cause or the configuration cause.
* The search starts only a job that is admitted and not yet started, and not
  after the flush cycle while the abort is pending.
* The search offers a record only for the oldest started job that has none
  taken, with that job's tag and slot, and not after the flush cycle. It keeps
  offering the record until it is taken or flushed.
* The cause of a record is none, length, configuration or code memory, and a
  record without a cause has 16 ≤ n ≤ 256.

Every other field of the admission token and the record, the guess, the hard
decisions, the permutation, the gather events, the abort request and
``m_axis_tready`` are free in every cycle. The abort request stands for a
CONTROL write of ABORT = 1 in its access phase. The record's n goes up to 256
although the banks hold 16 positions, so results of two to five beats occur,
because the length of a result depends on n alone. The proof does not cover a
reset after the first cycle, the register decoding of the CONTROL write, the
column memory or the codeword contents, which the top-level cases check.

``hdo_grand_flow_chk`` asserts the proved properties and the last three
assumptions as concurrent assertions in every top-level case, and
``hdo_grand_ctrl_seq_chk`` and ``hdo_grand_ctrl_chk`` assert the admission rule
and the hold of an offered record. With the bounds of the table, all folders
of ``dv/tests/cases/grand`` passed ``make test`` with SEED = 1, except
directed_late_head, which then failed its latency limit under the head count
before its correction in section 5.6 of the specification. It passes with the
corrected H (section 7.1).

The proof file was last run after the block's control registers were given a
reset, by sby with a build folder as its prefix and one job, so the two tasks
ran one after the other, in 391 s in all, on a shared machine. The results are
given in the following table. The time of the prove task follows the load of
the machine, and four earlier runs took 249 to 376 s.

================  ================  ===============  ============
Task              Proof             Engine           Result
================  ================  ===============  ============
grand_flow_prove  Unbounded         abc pdr          Pass, 307 s
grand_flow_cover  Cover, depth 28   smtbmc bitwuzla  Pass, 84 s
================  ================  ===============  ============

8.2 Search
----------

The search proofs (``formal/grand_search``) run the head enumerator at n = 16
and 17 and the search unit at n = 16, r = 4. The enumerator harness
(``grand_enum_rank.sv``) leaves start, flush, LIM and the bound free in every
cycle and takes the cap at start as min(n, LIM), as the search unit does. It
builds at elaboration the rank of every head, which is the number of sets of
distinct parts from 9 to the cap that precede it in head order, by weight and
then by the largest-first list of parts. The harness asserts the following.

* Each emitted head has the rank of the number of heads emitted before it in
  its walk. Heads therefore come in head order, with none skipped or repeated.
* Each head lies below the bound in force, has distinct parts from 9 to the
  cap listed largest first, sums to its weight, and comes only while the
  enumerator is busy.
* A walk ended by its bound has emitted every head below the bound of its
  last cycle.
* A walk whose bound is LIM + 1 in every cycle emits exactly H heads, and a
  walk whose bound never exceeds LIM + 1 is busy for at most H + G + 1 cycles.
  H is the number of sets of distinct parts from 9 to min(n, LIM) with a sum
  of at most LIM, and G is the number of weights from 9 to LIM below the
  heaviest head that have no such set. Both come from a partition count that
  the harness runs at elaboration, apart from the rank table.

Induction of length 2 closes on invariants that tie each level record of the
enumerator, its copies and the prepared start of the next weight to the
parts, the weight and the cap. The proof is therefore unbounded and covers
every LIM up to 127, the nine-part head of n = 17 (weight 117) included. The
unit harness (``grand_search_formal.sv``) replaces the enumerator by a free
head source (``grand_enum_abstract.sv``) that emits heads only while busy,
below the bound and of the shape above, and ends its walk within H + G + 1
cycles. The bank and s0 of the job being searched hold still from its
acceptance. The harness asserts the following.

* The start pulse equals the token handshake, at most two jobs are inside,
  and a record comes only for a job inside and carries the oldest token, so
  every accepted token gets exactly one record, in order.
* A waiting record is held, and no record follows a flush.
* Each head syndrome at stage 3 equals s0 XOR the bank columns of the head's
  parts, formed from the head by a shadow in the harness.
* Each job ends within H + G + 7 cycles of its acceptance, not counting the
  cycles in which its record waits for the one ahead. At n = 16, G is at most
  12. The cover task reaches this bound exactly, and a bound one cycle lower
  fails.

A third harness (``grand_search_reset.sv``) keeps the real enumerator in the
search unit at n = 16, r = 4, leaves every input free in every cycle, the
reset included, and starts from any state. It asserts the following, which
the equivalence chain of section 9.4 rests on.

* While the reset is low, the enumerator's start and running are low.
* In a cycle in which start and running are both low, the enumerator's
  registers without reset (the level records, their copies and the prepared
  table entry of the next weight) keep their value.

The tool reads the asynchronous reset as a reset value shown at the flop's
output while the reset is low. Two deliberate faults, each applied to a copy,
made the task fail: the prepared entry loaded while not running, and a
synchronous reset of running.

The tasks are listed in the following table, with the times of one run of
the proof file after the block's control registers were given a reset, its
five tasks on two jobs on a shared machine. Each time includes waits for the
processor, and about half of each task with the real enumerator goes to
building its model.

============  ====================  =============  ===========  ============
Task          Environment           Proof          Engine       Result
============  ====================  =============  ===========  ============
enum16_rank   Start, flush, LIM     Unbounded,     smtbmc       Pass, 369 s
              and bound free in     induction      yices
              every cycle           length 2
enum17_rank   As enum16_rank,       Unbounded,     smtbmc       Pass, 454 s
              n = 17                induction      yices
                                    length 2
unit16_prove  Free head source,     Unbounded,     smtbmc       Pass, 269 s
              tokens, banks and     induction      yices
              ready free            length 12
unit16_cover  As unit16_prove       Cover,         smtbmc       Pass, 275 s
                                    depth 16       yices
unit16_reset  Real enumerator,      Unbounded,     smtbmc       Pass, 506 s
              every input and the   induction      yices
              reset free            length 2
============  ====================  =============  ===========  ============

The rank tasks leave the following open. A head is held in the harness as a
mask of the parts 9 to 17, so the proof covers n of 17 and less, and longer
codes are checked in simulation only. Reset is applied in the first cycle
only, so a reset in the middle of a walk is not covered, and the asynchronous
reset is taken as synchronous. The cap logic of the search unit lies outside
the enumerator proof. The invariants read the enumerator's internal signals
and tables by name, so a change of the enumerator's records makes the proof
fail until the harness follows it. The unit proof rests on the enumerator
properties as proved at n = 16. Two deliberate faults, each applied to a
copy, made the rank proof fail: a heaviest-head table summed over 8 parts,
which ends the walk at weight 108 at n = 17, and a rank of the nine-part head
one too high in the harness.

``hdo_grand_search_enum_chk`` asserts the rank of every head, the end of
every walk and the two properties of the reset task in the simulator, the
first two from partition counts at any n, and
``hdo_grand_search_chk`` asserts order, bound, count and walk length, with H
and G worked out for the n and LIM of each job. The search unit testbench ran
both with every job passing, including full walks at LIM 127 for n = 16 and
17, with the nine-part heads, and at LIM 64 for n = 256.

8.3 Mutants
-----------

The mutant table of the block, ``dv/mutants/grand_table.tsv``, holds 30 rows
(g01 to g30) drawn by ``dv/mutants/draw.py`` over the design files of the
block. The draw, the operators, the copy of the tree and the verdicts are
those of the decoder's table (Hondo-OSD verification, section 6.3). Each row
names the test expected to catch it, which is the search or ranking unit
testbench or one top-level folder. The rows fall on nine units, as listed in
the following table.

=====================  ====  ============
Unit                   Rows  Control rows
=====================  ====  ============
hdo_grand_search_enum  6     1
hdo_grand_search       4     1
hdo_grand_gather       6     3
hdo_grand_rank         4     3
hdo_grand_ctrl_regs    4     2
hdo_grand_ctrl_seq     2     2
hdo_grand_ingest       2     1
hdo_grand_ctrl_mem     1     1
hdo_grand_ctrl_result  1     1
Total                  30    15
=====================  ====  ============

``make mutants`` runs this table after the decoder's, each row on its own copy
of the tree in the build folder. A run of the whole table
(``dv/mutants/run.sh dv/mutants/grand_table.tsv``, the command of
``make mutants``) ended with 27 rows killed, 1 proved equivalent and 2 waived,
and so did a run after the control registers were given a reset.
The rows that the first run left alive were settled as given in the
following table.

=====  =========================================  ===================================
Row    Fault                                      Verdict
=====  =========================================  ===================================
g10    Gather marks a row valid in the cycle      Killed by ``directed_abort``, whose
       after an abort                             aborts meet a gather; the gather and
                                                  sequencer checkers see a done pulse
                                                  without a job
g22,   A constant table of the enumerator         Killed by the search unit test,
g25    leaves its first entry undefined           which checks that no entry of the
                                                  enumerator's and the search's
                                                  constant tables is unknown. The
                                                  entries are never selected, so the
                                                  decoding results do not change
g26    The read range of a head level starts      Proved equivalent: the elaborated
       its count at 1 instead of 0                netlists of the unit are identical,
                                                  because every level can hold a part
                                                  of rank 1
g05    The register file leaves its busy flag     Waived: busy is read only when a
       low when a transfer starts                 transfer starts, and the next cycle
                                                  ends the transfer, so only a master
                                                  that breaks the APB protocol could
                                                  tell
g18    The bank clear of gather is set, not       Waived: it only clears both contexts
       clear, in reset                            in the first cycle after reset, and
                                                  every job clears its context before
                                                  it writes or reads it
=====  =========================================  ===================================

The equivalence step first elaborates the original and the mutated module and
compares the two netlists, and only when they differ runs eqy. eqy does not
finish on the search units at full size, so a row there is proved only when
the netlists are identical.

When the control registers were given a reset and the stage names were
brought to the house style, rows g03 and g15 took the renamed text of their
line with the same fault. Rows g06, g10, g17, g20 and g27 fall on a line with
equal lines in its file, and took the new number of their line, so that the
runner still picks the same one.

9 Layout and netlist checks
===========================

9.1 Flow
--------

``make pnr`` takes the block whole at full size (NMAX = 256, RMAX = 32) after
the decoder, with no reduced configuration. Synthesis reads
``syn/hdo_grand_top.sdc``, which has the decoder's clock, setup margin and
port delays, with separate minimum and maximum delays on every port. It runs
at high effort and keeps the search enumerator (``hdo_grand_search_enum``) as
a module of its own, built in place with the timing of the whole block, so
that the equivalence proof can take it apart (section 9.4). The
router lays the netlist out from ``pnr/grand/config.mk`` at the slow (WC) and
fast (BC) corners, with the column memory as two 64 x 256 RAM macros, and
with the decoder's hold margin and hook scripts. Each step also runs alone
with ``TOP=hdo_grand_top`` (``make synth``, ``make layout``, ``make equiv``
and ``make gate-test``).

9.2 Netlist tests
-----------------

``make gate-test`` runs two tests on the netlist of make synth in the
simulator, in four states from X, with the ASAP7 cell models of the platform
and the decoder's RAM macro models (``dv/gate/gate_macros.sv``). The tests are
listed in the following table.

===========  ===================  =============================================
Test         Testbench            Passes when
===========  ===================  =============================================
reset        tb_grand_gate_reset  With every input idle and ``rst_n`` low for 8
                                  cycles, then high for 64, ``s_axis_tready``,
                                  ``m_axis_tvalid``, ``m_axis_tlast``,
                                  ``pready``, ``pslverr`` and ``irq`` are 0 or
                                  1 at every falling clock edge, and
                                  ``s_axis_tready``, ``m_axis_tvalid`` and
                                  ``pready`` are low in reset and in the two
                                  synchronizer cycles after it
case         tb_grand_gate        One case folder (``GATE_CASE``, by default
                                  ``grand/directed_codes``) passes with 20 %
                                  input gaps and 20 % random stalls of
                                  ``m_axis_tready``, every result equal to the
                                  model's
===========  ===================  =============================================

``tb_grand_gate`` replays a case with the components of ``tb_grand_top`` and
the port checker ``tb_grand_chk``, bound into the netlist. It runs APB, frame,
wait, IRQ and sink commands only, because memory bit flips and resets reach
into the RTL hierarchy or cut results, and it fails on any other command. It
measures no latency, because the search record that latency is timed from is
inside the netlist.

9.3 Results
-----------

The results of the following table were measured on the whole block after
the request state behind the RAM pins was moved to the RAM reset, by
``make pnr`` with ``PNR_TOPS=hdo_grand_top`` and NUM_CORES = 4, on a machine
shared with other runs.

=====================  ===============================================  ================
Check                  Result                                           Make target
=====================  ===============================================  ================
Synthesis              164,806 cells, 22,321 flops, 25,584 µm², worst   make synth
                       slack +10.0 ps by the layout estimate and
                       −54.5 ps with ideal clocks
Routed design          180,812 cells and 2 macros, 48.1 % utilization   make layout
                       of a 56,133 µm² core
Setup slack, WC, BC    +154.6 ps and +764.9 ps, no negative path        make layout
Hold slack, WC, BC     +64.3 ps and +16.5 ps, no negative path          make layout
Routing                0 of 182,550 nets unrouted, 0 router DRC         make layout
                       violations
Equivalence            Pass, every step of the chain of section 9.4     make equiv
Reset from X           Pass, every control output known in reset and    make gate-test
                       in the 64 cycles after it
Netlist case           Pass, 80 of 80 results of directed_codes         make gate-test
                       (n = 16 to 256) equal to the model's
=====================  ===============================================  ================

The ideal-clock slack is negative on the enumerator loop, from a rem flop
whose bit feeds about 40 loads through both the core and the spread fields of
a jump table, although that loop did not change. Two attempts were made on a
copy. A set of rem copies for the spread fields alone left −4.6 ps. Loading
each set from the select of its own group, which holds the same rem, gave
+3.0 ps by the layout estimate and +19.0 ps with ideal clocks, for 7,902 cells
and 599 flops more, and its layout met at both corners (+164.6 ps and
+16.4 ps at WC setup and BC hold). Step 2 of its equivalence chain had given
no answer after 23 minutes of its hour when it was stopped, so the block keeps
the enumerator of release 1.0 and the figures above. The flow's own logs add
up to 8.2 minutes of layout.

9.4 Equivalence
---------------

A proof of the whole block against its RTL in one job is out of reach. The
flat reference of the block has a size of 232,175,556, because the search
enumerator's constant tables are read at many places as wide multiplexers,
and with the checker's limit raised a run gave no answer after 30 minutes at
13.4 GB. Synthesis therefore keeps the enumerator as a module of its own, and
``make equiv`` proves the routed netlist in the five steps of the following
table. Each step must pass, and an undecided step fails.

====  ==========================================  ==========================  ==========
Step  Golden against candidate                    Mode                        Result
====  ==========================================  ==========================  ==========
1     Enumerator synthesized alone, with its own  (a synthesis run, not a     Built
      stages                                      proof)
2     Enumerator RTL against the netlist of       Replace, 1 reset cycle,     Pass, 191 s
      step 1, size limit raised to 2^30           registers free
3     Netlist of step 1 against the enumerator    Strict, register by         Pass, 23 s
      module in the block's netlist               register
4     Block RTL against the block's netlist,      Replace, 2 reset cycles,    Pass, 230 s
      the enumerator a black box in both          registers free
5     Block's synthesized netlist against the     Strict, register by         Pass, 8 s
      routed netlist                              register
====  ==========================================  ==========================  ==========

The claim of each replace step is one way: after the reset, every behavior of
the netlist is one that the RTL shows from some power-up state of its
registers that no reset sets (19,151 register bits of the golden of step 4, by
the checker's own list, such as the result FIFO entries and the column banks).
A proof after k reset cycles holds for every longer reset, because ``rst_n``
stays free afterwards, so step 4 covers the two cycles that the specification
asks for and step 2 any reset at all. Steps 2 and 3 show that the enumerator
of the block's netlist acts as the RTL enumerator does after its reset. Step 4
shows that the rest of the block agrees when both hold the same enumerator,
whose outputs the checker leaves free in every cycle while it compares the
enumerator's inputs, its reset pin among them. The link between them is that
the power-up state that step 2 chooses for the RTL enumerator can occur inside
the block. The enumerator's weight, head flag and prepared start flags have a
reset, so the registers that step 2 chooses are the level records, their
copies and the prepared table entry. The reset task of the search proofs
(section 8.2) proves that these hold their value through every cycle of a
reset of the search, whose reset pin is the enumerator's, so their value when
the reset ends is their power-up value and the chosen state can occur. A
stronger form of step 2, which proves both ways after the reset and requires
that the power-up value of no register without reset ever reaches a port, was
tried on a copy whose enumerator held its parts at zero while idle. It gave no
answer within 1,800 s, because the checker found no relation between the
registers. Step 5 ties the routed netlist to the synthesized one, flop by
flop. The routed netlist has 736 flops fewer than the synthesized one: copies
of the enumerator's level records whose outputs nothing reads, which layout
removed, and which step 5 leaves unpaired.

The checker looks for no glitch on clocks and resets (``control_rule: off``).
An unknown value of the RTL (1,026 of them, from case statements without a
default) passes only where it cannot reach a compared point. The RAM macros
are compared at their pins only, and the proof reads the macro branch of the
RAM wrapper, which only the netlist tests of section 9.2 run. The stages of
the whole block do not fit the boxed design of step 4, so that step runs
without their guidance. A proof of the enumerator inside the block's netlist
against its RTL directly, guided by the stages of the whole block, gave no
answer within 1,800 s, because those stages name the enumerator by its path
in the flat design, so step 3 goes through the netlist of step 1.

10 What was not run
===================

10.1 Checks not run
-------------------

After the control registers of the block were given a reset, its stage
names and derived sizes were brought to the house style and the request state
behind the RAM pins was moved to the RAM reset, the CI command
(``make -k lint test elab coverage mutants formal``) was run on a clean clone
and passed, with the figures of sections 7 and 8 (coverage 99.9 % of lines,
99.6 % of branches, 35 of 35 cover points). That run had the enumerator of
the second attempt of section 9.3, which was then taken back, and the block's
cases, unit tests and search proofs were run again on the kept enumerator.
``make pnr`` for the block passed with the results of section 9. The following checks were not run, or were run
in part only.

* Mutants. Two rows are waived with reasons and one is proved equivalent by
  identical netlists rather than by eqy (section 8.3).
* Proofs. The job flow proof is unbounded, but it covers the sequencer and the
  result unit alone, at 16 positions, and leaves out a reset after the first
  cycle, the register decoding of CONTROL, the column memory and the codeword
  contents. The enumerator proofs are unbounded but hold at n = 16 and 17
  only, from a reset in the first cycle, with the cap taken as min(n, LIM).
  Longer codes and a reset in mid-walk are checked by the assertions of
  ``hdo_grand_search_enum_chk`` and ``hdo_grand_search_chk`` in simulation
  only (section 8.2). The reset task frees the reset in every cycle, but
  proves only that the enumerator's records hold through a reset, at n = 16. No proof covers the ingest, ranking, gather, register
  or column memory units.
* Equivalence. The routed netlist is proved through the synthesized netlist
  and in parts, one way, from a reset of two cycles or more, with no check
  for glitches on clocks and resets. The link between the enumerator's proof
  and the block's rests on a proof of the RTL at n = 16 (section 9.4).
* Coverage of the search unit testbench, whose build under coverage is too
  slow (section 7.4).
* The top-level cases in four states. They start the design from two-state
  values, and only the netlist tests run four states.
* ``make test-verilator`` on every folder. The Verilator runs of
  ``make coverage`` cover the top-level cases, and the search unit testbench
  was built and passed in Verilator once, in a build of 27 minutes.

10.2 Known issues and limits
----------------------------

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
  run. The top-level cases start the design from two-state values, so it acts
  only in the netlist tests of section 9.2.
* ``irq`` is checked only where a case gives ``IRQ``, results lost to a reset
  are not compared, and outside ``RSTW`` no APB transfer is in progress when
  ``rst_n`` asserts.
