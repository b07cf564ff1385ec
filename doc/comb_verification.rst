==============================================
hdo_comb soft-combining buffer: verification
==============================================

1 Testbench
===========

1.1 Structure
-------------

The top-level testbench ``tb_comb_top`` (file list ``dv/tb_comb/tb.f``)
replays one case folder of ``dv/tests/cases/comb`` against ``hdo_comb_top``
with the block's checkers (``rtl/hdo_comb_sva.f``) compiled in, and scores
each output beat in order. Besides the ports, it reads the acceptance of a
token (``ingest_all_token_valid_s0``), the commit of a packet
(``merge_ctrl_commit_valid_s4``) and the two RAM models. The specification
cited is the hdo_comb interface specification.

``tb_comb_bench.svh`` holds the ports, the design, the port assertions and
the run of a case, ``tb_comb_track_pkg.sv`` the packet tracker and
``tb_comb_timing.svh`` the measurements and the release sweep. The source,
sink and APB master are shared with the decoder's testbench. The design
starts from random two-state values drawn from the seed, which the simulator
options of ``make test`` provide, while the testbench keeps four states.

1.2 Case files
--------------

A folder holds ``stim.txt``, ``expect.txt`` and, optionally,
``plusargs.txt``. The commands of ``stim.txt`` are listed in the following
table. Numbers are hexadecimal, except the counts of D and X and the bank and
bit of F.

=====================  =======================================================
Line                   Meaning
=====================  =======================================================
B tuser tdata tlast    One input beat. Consecutive B lines form one run.
W, WS, WE              Write, with PSTRB for WS, that must get PSLVERR for WE
R addr data mask       Read that must match under the mask
RE addr                Read that must get PSLVERR and zero data
S                      Wait until every beat has left ``m_axis`` and no APB
                       transfer is pending (sync point)
D n                    Wait n cycles
T 1, T 0               Hold ``m_axis_tready`` high, or return to random stalls
F bank word bit        Invert one bit of a word of a RAM model
X n                    Assert ``rst_n`` for n cycles, at least 2
XE packet edge n       Assert ``rst_n`` for n cycles (at least 3) a quarter
                       cycle after the given rising edge, counted from the
                       admission of the given packet since the last reset
M bank word value      One bank write that the traffic ahead of the next XE
                       may perform
=====================  =======================================================

``expect.txt`` holds ``O tuser tdata tlast`` for every output beat and ``X``
at each reset. A line that does not parse fails the case before reset.

1.3 Options
-----------

The options are plusargs, listed in the following table. The command line
overrides ``plusargs.txt``, whose unknown names fail the case. A measurement
counts only in a T 1 window, which opens once ``m_axis_tready`` is held high
and no accepted beat is on its way out, and closes at T 0 or a reset.

====================  =======  ==============================================
Plusarg               Default  Meaning
====================  =======  ==============================================
+seed=n               1        Seed of the gap, stall and sweep streams
+src_gap=p            0        Percent of cycles in which the source idles
+sink_stall=p         0        Percent of cycles with ``m_axis_tready`` low
+watchdog=n           5000     Cycles without progress before a fail
+drain=n              200      Cycles watched for extra beats at the end
+max_latency=n        none     Acceptance to presentation
+max_idle=n           none     Idle accepting cycles after odd NB
+max_same_process=n   none     End of a packet to a COMBINE of its process
+release_sweep=m      0        Sweep after the stim, 1 one process, 2 ALL
====================  =======  ==============================================

1.4 Checks and verdict
----------------------

The scoreboard compares TDATA, TLAST and the 22-bit TUSER of each ``m_axis``
handshake with the next O line. An extra beat, a beat ahead of a reset mark
and an expected beat missing after the drain fail the case. APB responses
must give the expected PSLVERR and read data.

The tracker follows each packet from the input stream and the two probes.
Each token must be the next beat taken on ``s_axis``. A close token must come
exactly one cycle after the transfer of the SOF that cuts its packet. No
COMBINE or FINAL may be admitted while a packet of its process is in flight.
Each commit must be the oldest packet in flight, with its job, 4 cycles after
the acceptance of its end. From these cycles the tracker keeps the entry table
that sections 5 and 6 of the specification give.

The bench asserts that ``s_axis_tready``, ``m_axis_tvalid`` and ``pready`` are
low in reset and for two cycles after it, that an APB access phase has no wait
state except in the cycle after those, and that a stalled ``m_axis_tuser`` is
held. The watchdog fails a case in which nothing moves for ``+watchdog``
cycles while work is pending. A run prints ``CASE <name> PASS`` or
``CASE <name> FAIL: <first error>``, and ``dv/run/results.py`` requires the
pass line and a zero exit status.

1.5 Latency, rate and same process
----------------------------------

The latency runs from the acceptance of a beat to its first cycle on
``m_axis``, within one window. The flow checker also asserts a latency of at
most 4 cycles in all cases while ``m_axis_tready`` has been high since the
output was last empty (section 4).

The rate is measured at the admission of a STORE or COMBINE packet behind a
STORE or COMBINE packet without frame error or trailing beats, when
``s_axis_tvalid`` stayed high since the earlier admission and the new process
differs from those of the four packets before. The idle cycles are the cycles
between the two admissions less the tokens accepted. The limit is 0 after
even NB and ``+max_idle`` after odd NB.

The same-process time is measured for a COMBINE whose SOF was taken no later
than the acceptance of the end of the packet ahead of it, of the same process.
It runs from that end, a last beat or a close token, to the COMBINE's
admission. A limit that is given but measures nothing fails the case.

1.6 Release sweep
-----------------

With ``+release_sweep`` the testbench sends traffic of its own after the stim.
From a state with no valid entry, it sends two STORE packets of NB 2 on one
process and places the access cycle of a RELEASE at each offset from −2 to 12
cycles after the first SOF's transfer, twice, one cycle apart (30 releases, of
ALL with ``+release_sweep=2``). With ``+release_sweep=1`` it then releases a
process at offsets 3 to 10 while a STORE of another process commits (16
releases). Each release is followed by reads of ENTRY and STATUS, compared with
the tracker's entry table. The sweep fails unless releases met a SOF
acceptance, a commit of their process, two packets of their process in flight
and, in the second form, another process's commit.

1.7 Reset
---------

X asserts ``rst_n`` at a falling edge, drops the expected beats ahead of its X
line that have not left the block, empties the source and clears the tracker.
The next command starts in the first cycle after ``rst_n`` rises, so an APB
transfer or a beat is presented inside the synchronizer cycles.

Before each command other than B the testbench waits until every earlier
beat has been taken on ``s_axis``, reading the source's queue directly. An X
right after beats therefore resets the block while those beats are in its
pipeline and output FIFO, under the case's output stalls. In ``reset`` the two
resets in traffic drop 9 and 8 expected beats that had not left the block.

XE asserts ``rst_n`` a quarter cycle after a rising edge instead, so the
asynchronous reset lands between edges while a packet's write-back is in the
pipeline. The testbench copies both banks of the RAM models when XE starts,
and once the RAM reset holds, every word that changed must equal one of the
M lines ahead of it. The model checks that the M lines are exactly its bank
writes since the last sync point.

1.8 Chain and unit testbenches
------------------------------

``tb_comb_chain_top`` (``dv/tb_comb_chain/tb.f``) runs the system cases.
``tb_comb_chain_dut`` holds ``hdo_comb_top``, ``hdo_top`` and
``hdo_grand_top`` with the checkers of all three, and ``+decoder`` selects the
decoder behind the buffer. CW and CR access the buffer's registers, and S
waits for the results so far. The decoder's scoreboard scores its results
against ``expect.txt``. The buffer's output beats are not compared one by one.

``tb_comb_ingest`` checks each token of ``hdo_comb_ingest`` and its bank read
request against an admission model, with the unit's resets taken from the
reset synchronizer as in the block. It measures the even and odd rate and a
same-process stream, then sends each frame kind, 2,500 random frames and 20
resets in mid-traffic, each followed by beats from its first cycle.
``tb_comb_ctrl`` compares ``hdo_comb_ctrl`` with a cycle model at each edge,
through table writes in a commit cycle and an admission cycle, each release
meeting, clearing writes against events at offsets −2 to 1, counter
saturation, random traffic and a reset in it followed by an ID read. Both fail
unless each listed case was reached.

2 Reference model
=================

2.1 Structure
-------------

The reference model is the Python package ``dv/model/comb``, built on NumPy.
``values.py`` holds the value rules, the parity words and the reset table.
``block.py`` holds the block model and the replay of a case, and
``cases.py``, ``system.py`` and ``loss.py`` write the cases and run the loss
check. The block model keeps both banks. A word not written since reset is
marked unknown, and a case that reads one stops the model. The model has no
clock, so it leaves out credits, the bank phase, interlock waits, the commit
queue and the order of events within a cycle, and STATUS.IN_FLIGHT counts
only a packet whose frame is still open.

2.2 Sync points
---------------

Reads of STATUS, IRQ_STATUS, PARITY_LOG, the counters and ENTRY, writes to
RELEASE, the table, IRQ_STATUS, PARITY_LOG and the counters, and bit flips
depend on where the traffic stands. The model refuses each of them unless a
sync point follows the last beat. After S all packets have committed except
one whose frame waits for its next beat, so a release applies to that packet
or at once, and the model stays untimed. The cost is that no generated case
gives these commands while traffic moves. Releases against admissions and
commits are left to the sweep, and clearing and table writes against events
and commits to ``tb_comb_ctrl``.

2.3 Model tests
---------------

``test_comb_values.py``, ``test_comb_block.py`` and ``test_comb_system.py``
run under ``make test``. They check worked values, the reset table against
the specification's register words, register rules, frame errors, parity and
the log, releases, refused table writes, reset and the sync rule. Each
generated folder is replayed and must give its ``expect.txt``. For the
system cases, 40 copies of each case file are recomputed apart, and
combining must lower the frame errors. ``python3 -m pytest -q`` on the three
files passed 129 tests in 17 s.

3 Test cases
============

3.1 Generation
--------------

``make cases`` runs ``python3 -m dv.model.comb.cases``, which writes the 19
generated folders from fixed seeds, then ``dv.model.comb.system`` and
``dv.model.comb.loss``. Each generated file says that it is generated, and
the generator replays the written stim on a fresh model before it keeps a
folder. release_sweep_one and release_sweep_all are written by hand and hold
only an ID read, a STATUS read and a sync point.

3.2 Case list
-------------

The 21 folders are listed in the following table. A pair such as 20/20 gives
source gaps and sink stalls in percent. The others run without either.

==================  ======  ================================================
Case                Beats   Content
==================  ======  ================================================
smoke               12      STORE, COMBINE and FINAL of one packet
values              144     Input values, SHIFT, threshold edges, clip, 20/20
table               159     Table writes refused and accepted, 20/20
lengths             1,718   NB 1, odd and 32 on all processes, 20/20
no_copy_mismatch    512     Invalid and mismatched entries, 20/20
interlock           92      COMBINE held by the interlock, 0/30
frames              98      Frame errors, beats outside a frame, PASS, 20/20
faults              52      Bit flips, parity log, limit of parity, 20/20
registers           15      Register map, strobes, interrupt, counters
release             102     Releases with and without a packet, 20/20
release_sweep_one   sweep   Section 1.6, one process, 46 releases
release_sweep_all   sweep   Section 1.6, ALL, 30 releases
reset               93      Resets, accesses and beats after them, 10/60
reset_write_bank    275     Reset after each edge of a write-back, 0/30
phase               448     Odd-NB COMBINE streams with input gaps
phase_rate_even     636     Even-NB COMBINE packets, distinct processes
phase_rate_odd      564     Odd-NB COMBINE packets, distinct processes
same_process        440     COMBINE chains on seven processes, NB 1 to 32
exact_0 to exact_2  30,535  1,000 random packets each, 25/25
==================  ======  ================================================

The folders phase, phase_rate_even, phase_rate_odd and same_process set a
latency limit of 6 cycles. The rate folders set idle limits of 0 and 1, and
same_process a same-process limit of 7. The random folders keep most COMBINE
and FINAL packets on their stored NB, give about 4 % of packets a frame error
or trailing beats, and add RELEASE writes (20, 25 and 18), bit flips in valid
entries (11, 7 and 17), clearing writes and one new table halfway. Every 60
packets and at the end they read all entries, STATUS, the counters, the log and
the table, so the 3,000 packets meet the exactness target of section 11 of the
specification.

3.3 System cases
----------------

The folders of ``dv/tests/cases/comb_chain`` send 100 frames twice, a STORE
and later a FINAL on process frame mod 16, with 10/30 gaps and stalls. The
decoder's expected results come from its model fed by the buffer model, and
the case reads PACKETS (200), COMBINED (100) and the event counters (0) at
the end. The two cases are listed in the following table.

=========  =============  ====================================  =============
Case       Decoder        Code and copies                       Errors after
                                                                STORE, FINAL
=========  =============  ====================================  =============
golay_hdo  hdo_top        Extended Golay, budget 128, BGWG,     8, 1
                          1 dB per copy, NB 3, SHIFT 1
grand_hdo  hdo_grand_top  ebch256, LIM 64, 4 dB per copy,       16, 0
                          NB 32, SHIFT 0 then 1
=========  =============  ====================================  =============

3.4 Compression loss
--------------------

``python3 -m dv.model.comb.loss``, run by ``make cases``, decodes 20,000
extended Golay frames by exhaustive ML over all 4,096 codewords, from the
block's output after two copies (SHIFT 1) and four copies (SHIFT 2), each
quantized by the decoders' channel quantizer. It compares the frame errors at
the per-copy Eb/No x with exact storage at x − 0.1 dB on the same noise, with
seed 8100, and printed the following lines.

.. code-block:: text

   case         copies SHIFT  Eb/No x  table at x  exact at x-0.1 result
   two copies        2     1     0.15         207             223   PASS
   four copies       4     2    -2.80         198             215   PASS

The run uses the model alone, and the hardware's agreement with it rests on
the exactness folders. The model's comments state that the table and the two
points were chosen in runs on other seeds, which were not repeated.

4 Assertions and cover points
=============================

Each checker of ``rtl/hdo_comb_sva.f`` is bound into its unit or into
``hdo_comb_top`` and runs in all top-level cases, and each unit testbench
compiles the checker of its unit. The checkers are listed in the following
table.

====================  =======================================================
Checker               Holds
====================  =======================================================
hdo_comb_ingest_chk   Input register, admission, bank phase, credits,
                      interlock, entry decision, close tokens, read request
hdo_comb_store_chk    Bank pins, enables on request only, parity, read data,
                      pin flop inputs move only at clock edges until the RAM
                      reset reaches the pins
hdo_comb_merge_chk    Reads and writes by operation, stage timing, lane
                      format, sum range, PASS data, table stable in use,
                      thresholds of each write
hdo_comb_ctrl_chk     APB protocol, ``irq`` rule, commit queue, busy bits,
                      entry changes, counters, parity log
hdo_comb_egress_chk   FIFO bounds, TVALID rules, payload held and known
hdo_comb_flow_chk     Every beat once and in order, credits, stream rules,
                      no read of a pending write, latency of 4
hdo_comb_rules_chk    Entry table shadowed from the ports, interlock, bank
                      accesses, in single clocked expressions
====================  =======================================================

The test plan's 33 cover points are in ``tb_comb_cov``, and the checkers hold
35 more (12 ingest, 8 ctrl, 7 rules, 3 merge, 3 egress, 2 flow). The test
plan's points and their hits in the coverage run of section 5 are given in
the following table.

=============================================  =============================
Cover points                                   Hits
=============================================  =============================
PASS on a valid, invalid, other-NB entry       198, 88, 24
STORE on the same three                        332, 831, 20
COMBINE on the same three                      1,441, 194, 92
FINAL on the same three                        509, 90, 45
Release meetings of section 1.6                8, 10, 12, 2
Phase slip, credits out, parity half 0 and 1   4,118, 1, 13, 14
NB 1, NB 32, TLAST early, no TLAST, cut        360, 90, 43, 47, 36
SHIFT 0 to 3, then each at its largest output  8,547, 9,445, 7,695, 6,835,
                                               5,303, 2,423, 557, 362
=============================================  =============================

5 Coverage
==========

``make coverage`` builds the top-level and both unit testbenches in Verilator
with ``--coverage-line --coverage-user``, runs all folders of
``dv/tests/cases/comb`` and both unit tests with the seed of ``make test``,
and counts the files of ``rtl/hdo_comb.f`` without those of ``rtl/hdo.f``.
The RAM wrapper and the reset synchronizer are counted with the decoder, and
the system cases are not run. ``dv/cover/comb_exclusions.tsv`` holds no row.
The figures of ``make coverage`` with SEED = 1 are given in the following
table.

==========================  =================================================
Figure                      Measured
==========================  =================================================
Lines                       100.0 % (463 of 463)
Branches                    100.0 % (189 of 189)
Points excluded             0
Cover points hit            68 of 68, the 33 of the test plan and 35 of the
                            checkers
==========================  =================================================

Each of the six counted files reached 100.0 % alone. The run was made on the
release RTL with the checkers of rtl/hdo_comb_sva.f, the seven cover points of
``hdo_comb_rules_chk`` among them.

6 Mutants
=========

``dv/mutants/comb_table.tsv`` holds 30 deliberate test bugs (c01 to c30)
drawn by ``dv/mutants/draw.py`` over the block's design files, 15 in control
logic and 15 in the datapath. Each row gives the old and new text of a line
and the top-level folder that must catch it, and ``dv/mutants/run.sh`` runs
it on a copy of the tree. The rows are listed by unit in the following table.

====================  ====  =======  ========================================
Unit                  Rows  Control  Folders named
====================  ====  =======  ========================================
hdo_comb_ctrl_entry   9     4        release, table, exact_0
hdo_comb_ingest       8     4        exact_0, frames
hdo_comb_ctrl_regs    8     4        registers, table
hdo_comb_merge        2     1        values
hdo_comb_egress       2     2        lengths
hdo_comb_store        1     0        faults
====================  ====  =======  ========================================

``make mutants`` ended with 29 rows killed and 1 waived. Rows c09, c10, c18
and c19 survived the folder first named and now name the folders that catch
them (table, frames, exact_0 and table). Row c30 changes the reset value of
``hold_op_write`` in ingest and is waived in ``dv/mutants/waivers.txt``. The
flag is read only while the input register holds a beat, and each load sets
it, so no port can observe it. eqy at the unit fails on the flag itself.

7 Formal proofs
===============

The block is proved at 2 processes and 4 beats (``PROCS`` = 2,
``BEATS_MAX`` = 4, banks of 4 words) by formal/comb_flow, with its checkers
bound, from a reset in the first cycles. The harness assumes only legal
AXI4-Stream and APB4 traffic and, on a start-of-frame beat, a process below 2
and NB_M1 below 4. It keeps its own shadow state: the beats taken and left
per packet, the expected order of TLAST and tuser, the pending writes of the
tokens in s1 to s3, and an entry table updated by the specification's
commit, release and interlock rules. The tasks are given in the following
table (``make formal``).

===================  =========================  ==================================
Task                 Result                     Properties
===================  =========================  ==================================
comb_flow_rules      Unbounded, k-induction of  Close at once and only on a cut,
                     length 6                   interlock, queue room, no read of
                                                a pending write, entry rules, a
                                                bank never read and written in
                                                one cycle, no write lost, parity
                                                of every write
comb_flow_flow       Unbounded, k-induction of  Input and credit bounds, beats
                     length 12                  out equal beats in, in order,
                                                forwarded beats unchanged, at
                                                most 4 cycles from acceptance to
                                                output and 11 from the take on
                                                ``s_axis`` to the output while
                                                ``m_axis_tready`` is high
comb_flow_cover      Depth 24                   Full FIFO, a COMBINE held behind
                                                its own process, a release that
                                                meets a commit, each bound at its
                                                value
===================  =========================  ==================================

Each property of the rules task is a single clocked expression in
rtl/sva/hdo_comb_rules_chk.sv, which every top-level test binds as well. Each
property of the flow task has its twin in rtl/sva/hdo_comb_flow_chk.sv
(``a_input_bound``, ``a_credit_bound``, ``a_accept_after_take``,
``a_no_phantom``, ``a_out_order``, ``a_accept_order``, ``a_out_pass_data``,
``a_latency_bound``, ``a_output_not_idle`` and ``a_leave_bound``). The
k-induction rests on lemmas that tie the design's state to the shadow
models, and these lemmas hold in the proof only. The bound of 11 cycles is
tight: a bounded check to depth 24 breaks a bound of 10, and the cover reaches
11, for a COMBINE that cuts a packet of its own process.

The proofs do not cover a reset in mid-traffic, the values of processed
beats (which the exactness cases check against the model), or any size other
than 2 processes and 4 beats.

8 Netlist checks
================

The block was synthesized, laid out, proved and run as a netlist by the steps
of ``make pnr`` (``make synth``, ``make layout``, ``make equiv`` and ``make
gate-test``, each with ``TOP=hdo_comb_top``). The results are given in the
following table.

==========================  ==================================================
Check                       Result
==========================  ==================================================
Synthesis                   9,442 cells, 2,094 flops, two fakeram7_256x34
                            macros, worst slack +11.0 ps by the layout
                            estimate and +155.7 ps with ideal clocks
Layout                      11,170 cells and 2 macros, 48.4 % utilization,
                            0 of 11,498 nets unrouted, 0 router DRC
                            violations
Setup slack, WC and BC      +284.8 ps and +839.2 ps
Hold slack, WC and BC       +65.3 ps and +19.2 ps
Equivalence                 Routed netlist against the RTL, flat, 214 compare
                            points (124 output bits and 90 macro pins)
Netlist reset from X        Every control output known in 8 reset cycles and
                            the 64 after them
Netlist case                ``exact_0`` with its gaps, stalls and bit flips,
                            9,178 beats equal
==========================  ==================================================

These figures are from the RTL in which the request state behind the bank
pins takes the RAM reset, with the ID of release 1.0 (0x48444310).

The equivalence is one way: every power-up state of the netlist behaves as
some state of the RTL, with no reset cycles assumed. Registers are not paired
one to one, the macros are compared at their pins, and the checker's control
rule is off, so glitches on clock and clear nets are not checked. The netlist
case waits for 64 quiet output cycles at each sync point instead of reading
the block's internal state, and it runs no reset or release sweep, which need
the RTL's probe nets. Bit flips reach the macros through the instance names
that synthesis writes. Hold at BC keeps +12.4 ps with the RAM macros timed from
their single Liberty corner.

9 What was run and what was not
===============================

9.1 Runs
--------

``make test`` with SEED = 1 passed the 21 folders of section 3.2 and both
system cases. The unit testbenches, run alone with the simulator command of
``make test``, and the model tests of section 2.3 passed as well. The figures
that ``make test`` measured are given in the following table. The figures of
``make coverage``, ``make mutants`` and ``make cases`` are those of sections
5, 6 and 3.4.

==============================  ==========================  ================
Figure                          Measured                    Limit
==============================  ==========================  ================
Exactness, exact_0 to exact_2   3,000 packets equal         Every beat, read
Latency                         4 cycles worst              6 cycles
Rate, even NB                   0 idle cycles worst         0
Rate, odd NB                    1 idle cycle worst          1
Same process                    6 cycles worst              7 cycles
Release meetings                All four hit                All four
==============================  ==========================  ================

9.2 Not run
-----------

* The system cases under coverage, and the top-level cases in four states.
  The design starts from two-state values, so the known-output assertions
  cannot fail in ``make test``.
* ``pprot`` other than 0, which no testbench of the block drives.
* ``make pnr`` for the decoder and the ORBGRAND block together with this
  block. Their layouts were not run again for this block (section 8).

9.3 Known weaknesses
--------------------

* reset_write_bank asserts reset a quarter cycle after an edge only, over two
  traffic shapes with no stalls, and holds it for at least 3 cycles, so the
  2-cycle minimum is exercised by X only. In a simulation without delays a
  flop never captures a moving input, so the bank check cannot see a torn
  write, and the RAM pin checker on the pin flops' inputs is the check of
  the reset rule.
* A beat that was in the block when a reset asserted is dropped from the
  expectation without a check, because the specification does not say which
  of them leave before the reset.
* The random folders give releases, clearing writes, table writes and bit
  flips only with traffic at rest (section 2.2). The sweep's expected entries
  come from the testbench's reading of the release rule.
* No top-level folder sweeps a table write over a commit. ``tb_comb_ctrl``
  gives one in a commit cycle and one in an admission cycle.
* The system cases send STORE and FINAL only, with no COMBINE, PASS, reset,
  release, bit flip or frame error, and see the buffer's output only through
  the decoder's results.
* No folder with a T 1 window has a COMBINE that cuts a packet of the same
  process, so the same-process bound after a close token is not measured.
* ``irq`` is not compared with the model. The cases note its level in
  comments, and only the ctrl checker's rule ties it to IRQ_STATUS and
  IRQ_ENABLE.
* The loss check at 20,000 frames has margins of 16 and 17 frames and comes
  from the model alone.
* c_credits_exhausted was hit once and c_release_at_other_commit twice.
* Two flips in one half of a stored word pass unseen, as parity allows.
* SHIFT 3 never saturates, because its largest output magnitude is 16, so the
  test plan's saturation point for SHIFT 3 counts a lane at 16 instead.
