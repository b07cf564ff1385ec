# Hondo-OSD

## 1 Design

Hondo-OSD is an ordered-statistics soft-decision decoder for binary linear
block codes up to n = 128 and k = 64. It ranks the positions of a frame by
reliability, reduces the generator of the selected code to the most reliable
basis by a Gauss-Jordan reduction without row swaps, re-encodes the hard
decisions and then tests up to 1,024 error patterns from an ordered table. The
best candidate leaves with its metric, the margin to the runner-up and a status
word that says whether a stop rule certified it. This is release 1.0, which
the ID register reports as 0x48444F10.

The repository also holds hdo_grand, an ordered-reliability GRAND (ORBGRAND)
decoder for codes up to 256 bits, and hdo_comb, a soft-combining buffer for
short packets that sits in front of either decoder. Each has its own top, file
list, documents, register header and results, and they are described in
sections 6 and 7. Sections 1 to 5 speak of the decoder.

The block has one clock of 600 MHz and one asynchronous reset. Frames of 6-bit
soft values arrive on an AXI4-Stream slave, results leave on an AXI4-Stream
master, and software loads two code slots and the pattern table over APB4.
The ports, registers and decoding rules are specified in doc/interface.rst and
the units in doc/design.rst. The register header for software is
sw/hdo_regs.h.

The units and the streams between them are shown in the following diagram.

```
               +-----------------------------------------------------------------------+
 s_axis ------>| hdo_ingest --> hdo_rank --> hdo_gje --> hdo_reenc --> hdo_cand        |
 soft values   |    ^                           ^                       ^     |        |
               |    | admission       generator |              patterns |     v        |
               |    v                      rows |                       |  hdo_metric  |
               | hdo_ctrl ----------------------+-----------------------+     |        |
 APB4 <------->|   registers, SECDED RAMs,                                    v        |
 irq <---------|   job table, result FIFO <------------------------------ hdo_stop     |
 m_axis <------|                                                                       |
 results       +-----------------------------------------------------------------------+
```

## 2 Features

The features are listed in the following table.

| Feature | Value |
|---|---|
| Codes | Binary linear, n ≤ 128, k ≤ 64, generator systematic on columns 0 to k−1 |
| Code slots | 2, loadable over APB while the other slot decodes |
| Pattern table | 1,024 entries of 24 bits, read four a cycle |
| Ranking | Stable counting sort on 3 to 5 magnitude bits (CONFIG.MAG_BITS) |
| Reduction | One column a cycle, dependent columns deferred |
| Stop rules | BGWG and GMD (on the frame's largest magnitude), selected per frame |
| Outcomes | Certified, budget exhausted, input saturated, error |
| Memory protection | SECDED on the generators and the pattern table, with error log |
| Frames in flight | 2, with abort and interrupt |
| Latency target | 640 cycles from the last input beat, (128,64) at full budget, stop off |
| Throughput target | One (128,64) frame per 300 cycles |

## 3 Use

The command that CI runs is:

```
make -k lint test elab coverage mutants formal
```

On a machine of eight cores or more CI runs three of these targets at once,
each with `JOBS=3`, and elsewhere one after another with the default of two
jobs. Every proof task runs as a process of its own, JOBS at a time. Every
target covers all three blocks. A clean clone with an empty HOME took 9.2
minutes on an otherwise idle machine of eight cores. Its time on two cores
has not been measured. Before the combining buffer and the parallel targets,
the ORBGRAND release took 52 minutes held to two cores with two jobs, and 41
minutes with four jobs on eight cores, one target after another.

A release also passes `make pnr`, which runs outside CI. For each block it
synthesizes the whole block, lays it out at full size with its RAM macros by
the stock OpenROAD flow, proves the routed netlist equal to the RTL
(`make equiv`) and runs the synthesized netlist in the simulator from X
(`make gate-test`). The decoder's settings are in pnr/config.mk with the
constraints syn/hdo_top.sdc, and the ORBGRAND block's in pnr/grand/config.mk
with syn/hdo_grand_top.sdc, and the combining buffer's in pnr/comb/config.mk
with syn/hdo_comb_top.sdc. On eight cores shared with other runs, the flow's
own logs add up to 12.1 minutes of layout for the decoder with three layout
cores, 8.2 minutes for the ORBGRAND block with four and 0.9 minutes for the
combining buffer with two. The ORBGRAND block's routed netlist is proved in parts
through its synthesized netlist (doc/grand_verification.rst section 9.4).

The other targets are `make test-verilator`, `make accept`,
`make accept-ml`, `make sizing`, `make formal`, `make synth` (optionally
`TOP=<module>` for one unit, or `TOP=hdo_grand_top` for the ORBGRAND block),
`make layout` and `make cases`. Coverage,
proofs, mutants and the netlist checks are described in doc/verification.rst.
Every build product goes to build/. The reference model needs Python 3 with
NumPy, galois and pytest, and synthesis and layout find the ASAP7 platform
through `FLOW_HOME`. The tools that run each step, their versions and the
commands are given in tools/README.rst.

## 4 Measured results

The results are listed in the following table with the target that measured
each one. Synthesis figures are at 1,667 ps with an 83 ps setup margin on the
ASAP7 slow corner. Layout figures are from the routed block at full size, at
the slow (WC) and fast (BC) corners.

| Result | Requirement | Measured | Make target |
|---|---|---|---|
| Latency, (128,64), 1,024 patterns, stop off | ≤ 640 cycles | 514 cycles worst, 1,000 frames (``accept_ebch128_full_*``) | make test |
| Sustained rate, (128,64), 1,024 patterns, stop off | ≤ 300 cycles a frame | 257.0 cycles a frame | make test |
| Latency and rate with continuous APB memory reads | ≤ 640, ≤ 300 | 530 cycles, 264.3 cycles a frame (``accept_ebch128_apb``) | make test |
| (128,64) results equal to the model | 3,000 frames, 1 to 5 dB | 3,000 of 3,000, random backpressure | make test |
| Golay frame errors, 128 patterns, 3 dB, 20,000 frames | ≤ 1.05 times exhaustive ML | 250 against 247 with ML ties to the lowest message (1.0121), and against an expected 247.2 with ML ties broken at random (1.0115) | make accept-ml |
| Certified frames differing from exhaustive ML | 0 | 0 of 15,189 (Golay and (15,7,5), BGWG and GMD, B = 3, 4, 5) | make accept-ml |
| Worst setup slack after synthesis, whole design | ≥ 0 ps | +3.0 ps by the layout estimate, +99.7 ps with ideal clocks | make synth |
| Worst setup slack, reduction loop alone | ≥ 0 ps | +298.0 ps by the layout estimate, +355.5 ps with ideal clocks | make synth TOP=hdo_gje_pivot |
| Cells, flops and area after synthesis | | 181,201 cells, 31,691 flops, 31,032 µm² (187,910, 36,847 and 32,619 µm² with the candidate codewords in the metric and stop pipelines) | make synth |
| Worst setup slack, routed, WC and BC | ≥ 0 ps | +240.6 ps and +808.5 ps, no negative path | make pnr |
| Worst hold slack, routed, WC and BC | ≥ 0 ps | +52.6 ps and +17.7 ps, no negative path | make pnr |
| Routing | Every net, no DRC violation | 0 of 206,930 nets unrouted, 0 router DRC violations, 200,384 cells and 3 macros, 47.4 % utilization | make pnr |
| Routed netlist against the RTL | Proved equal | Equivalent on 771 compare points (outputs and macro pins) | make pnr (make equiv) |
| Synthesized netlist, Golay case with backpressure | Passes | ``golay_bgwg``, 100 of 100 results | make pnr (make gate-test) |
| Synthesized netlist from X | Every control output known out of reset | Both streams' valid and ready, TLAST, PREADY, PSLVERR and IRQ known from reset on | make pnr (make gate-test) |
| Reset a quarter cycle after each edge of a MEM_CMD write, on both slots while the other slot loads rows and on the pattern table while candidates read it | The write performed whole at its own address or not at all, no other word changed | Every step of ``reset_write_load`` and ``reset_write_pattern`` until the write had completed, every word read back as expected, and no RAM pin or pin-flop input moving between edges in any test | make test |
| Two aborts 2 to 8 cycles apart, the first with nothing in flight, ``m_axis_tready`` high | As specified in section 10, no checker firing | All 7 spacings (``abort_twice``) | make test |
| Ranking time, 128 symbols | about 70 cycles | 71 cycles | make test (rank unit test) |
| Reduction time | one column a cycle | columns processed plus 6 cycles | make test (reduction unit test) |
| Line and branch coverage | ≥ 90 % | 100.0 % of lines, 100.0 % of branches, 23 points excluded with reasons | make coverage |
| Cover points hit | All | 22 of 22 | make coverage |
| Mutants | 30 drawn, at most 2 waived | 28 killed, 1 proved equivalent, 1 waived (30 rows) | make mutants |
| Proofs at NMAX = 16, KMAX = 8 | Ranking, reduction, job flow | Reduction and job flow unbounded; ranking in six parts for job lengths 1 to 16 and MAG_BITS 3 to 5, bounded over one whole job, and three joins of their sums (order part and joins unbounded), with one exchange of sums argued by hand | make formal |

The layout run stands for the whole block at full size, with no reduced
configuration.

The certifications of each stop rule at 1, 3 and 5 dB, out of 600 frames a
point, are given in the following table (``make accept-ml``).

| Code and rule | B = 3 | B = 4 | B = 5 |
|---|---|---|---|
| Golay, BGWG | 237, 435, 582 | 267, 498, 583 | 290, 504, 578 |
| Golay, GMD | 0, 0, 1 | 0, 0, 1 | 0, 0, 2 |
| (15,7,5), BGWG | 261, 450, 560 | 293, 469, 569 | 300, 490, 580 |
| (15,7,5), GMD | 0, 6, 15 | 0, 1, 21 | 2, 6, 23 |

Each unit synthesized alone gives the figures in the following table
(``make synth TOP=<unit>``). Unit runs charge a fifth of the period as delay on
every input and output, including those that a flop drives in the full design.

| Unit | Slack, layout estimate | Slack, ideal clocks | Cells | Flops |
|---|---|---|---|---|
| hdo_ingest | +2.0 ps | +124.9 ps | 7,379 | 2,060 |
| hdo_rank | +67.0 ps | +79.1 ps | 17,782 | 4,087 |
| hdo_gje | +110.0 ps | +164.7 ps | 54,731 | 9,846 |
| hdo_reenc | +83.0 ps | +134.0 ps | 34,136 | 7,187 |
| hdo_cand | +5.0 ps | +147.7 ps | 27,822 | 1,254 |
| hdo_metric | +2.0 ps | +38.1 ps | 15,020 | 2,328 |
| hdo_stop | +35.0 ps | +346.5 ps | 28,319 | 3,115 |
| hdo_ctrl | +62.0 ps | +130.3 ps | 10,205 | 2,290 |

The pattern budget of each code, chosen against a loss of 1 % of the coding
gain of the full table (thesis section 3.2), is given in the following table.

| Code | Budget | Make target |
|---|---|---|
| BCH (15,7,5) | 8 | make sizing |
| Extended Golay (24,12,8) | 24 | make sizing |
| (48,24,12) | 208 | make sizing |
| Extended BCH (128,64,22) | 1,024 | make sizing |

## 5 Known issues

The known issues are listed in the following table. No test of the decoder
fails, and none of them is a data corruption or a hang.

| Issue | Reason |
|---|---|
| The ranking proof for lengths 5 to 16 rests on one step argued by hand, not by the solver: the histogram summed over the levels above a level L equals the number of positions at a level above L | No solver gave a verdict on this exchange of sums in the forms tried (Hondo-OSD verification, section 6.2), and whole-job checks of these lengths gave none in 45 minutes. The ranking checker (a_reference_ranks) checks the ranks in every simulation |
| Synthesis meets by the layout estimate with a margin of 3.0 ps, and hdo_metric and hdo_ingest alone by 2.0 ps | The routed block meets with +240.6 ps at WC |
| Hold slack at BC is +17.7 ps, and BC times the RAM macros with their single Liberty corner | The platform gives the macros one timing corner only |
| DRC is the router's count only | No separate DRC or LVS deck was run on the GDS |
| The equivalence proof runs with the control rule off, so glitches on clock and clear nets are not checked | With the rule on, the checker gives no answer on the reset synchronizer's last flop |
| The netlist testbench (dv/gate) is not part of make lint | It compiles only against a synthesized netlist and the kit's cell models |
| 31,691 flops against about 25,000 in the plan | The candidate codewords are gone from the metric and stop pipelines; the remaining difference was not broken down further |
| (128,64) is not shown to be within a loss of ML | Exhaustive ML is out of reach and the lower bound on ML errors is too weak, so the sizing keeps the full table |
| GMD seldom certifies between 1 and 5 dB, even on the frame's largest magnitude | At the quantizer scale the largest magnitude is at or near 31 in most frames; the GMD cases add frames at 7 to 13 dB so that the stop path is exercised |
| The near-ML figure depends on the ML tie rule | Counting every tie against the sent word as an ML success gives 234 errors and a ratio of 1.068 |
| ``abort_sweep`` and ``abort_ecc_commit`` accept either the decoded or the aborted result for jobs near the abort | Which jobs an abort reaches depends on timing that the ports do not show; ``abort_stages`` checks the stage-controlled aborts exactly |
| The testbench checks an erroring register read (RE) for PSLVERR only, not for the zero data that an unmapped read returns | The decoder's testbench is kept as released; the ORBGRAND block's testbench, which grew from it, checks both |
| A pulse on ``rst_n`` that spans no rising clock edge clears the logic but not the state reset from the RAM reset (the load sequencer, the port takes and the pattern request), and can leave the load sequencer waiting until an abort | Shorter than the specification's minimum reset of two cycles. The RAM reset is synchronous on both edges, so that no RAM pin or pin-flop input moves between edges |
| A reset that falls close to a clock edge is not simulated with gate delays, so a capture of a moving input by the request flops is argued, not tested | Every access starts from state that the asynchronous reset clears, and a write's address and data are held before its take (design review section 6) |
| The register checker checks an ECC counter's saturation only once the counter reads 0xFFFF, so a counter that wrapped in a cycle of several events would not fire it | Found in a reading of the checkers. ``regs_ecc_saturation`` reads both ECC counters, and ``long_run_jobs`` ECC_UNCORRECTABLE, against the model before and after they reach 0xFFFF |
| The register checker lets a job counter fall to 1 or less without a clearing write | Found in a reading of the checkers. The cases compare every counter they read with the model |

## 6 ORBGRAND block

### 6.1 Design

hdo_grand is an ordered-reliability GRAND (ORBGRAND) decoder for binary linear
codes with 16 ≤ n ≤ 256 and r = n − k ≤ 32, delivered in the same repository
and the same style as the decoder. It ranks the positions of a frame by
reliability and guesses the noise: it flips sets of the least reliable
positions in order of growing logistic weight and stops at the first guess
whose syndrome is zero, or abandons the frame at a logistic-weight limit (LIM)
given with each frame. It needs only the parity-check matrix, so any code that
fits can be loaded into one of its two slots. The search tests one head (the
part of a guess at ranks 9 and up) a cycle together with all 256 tails (ranks
1 to 8), in weight-major head order. This is release 1.0, which the ID
register reports as 0x48444710.

The block shares the decoder's input lane format, reset scheme, register
conventions and result-stream style, and has a top of its own,
`hdo_grand_top` (file list rtl/hdo_grand.f, checkers rtl/hdo_grand_sva.f).
Its ports, registers and decoding rules are specified in
doc/grand_interface.rst, its units in doc/grand_design.rst and its tests in
doc/grand_verification.rst. The register header is sw/hdo_grand_regs.h.

The units and the streams between them are shown in the following diagram.

```
               +-----------------------------------------------------------------+
 s_axis ------>| hdo_grand_ingest --> hdo_grand_rank --> hdo_grand_gather         |
 soft values   |   histogram beats      placement  ^        | columns by rank,     |
               |                        row reads  |        v s0                   |
               |                                   |   hdo_grand_search            |
               |                                   |     heads, 256 tails, best    |
               |                                   |        |                      |
 APB4 <------->| hdo_grand_ctrl: registers, SECDED column memory, admission, abort, |
 irq <---------|   error log, codeword rebuild, result FIFO <-+                     |
 m_axis <------|                                                                 |
 results       +-----------------------------------------------------------------+
```

### 6.2 Features

The features are listed in the following table.

| Feature | Value |
|---|---|
| Codes | Binary linear, 16 ≤ n ≤ 256, 1 ≤ r ≤ 32, r < n, given by the parity-check matrix |
| Code slots | 2, loadable over APB one column at a time while the other slot decodes |
| Guess order | Logistic weight, then head (by weight, then lexicographic), then tail index |
| Search | One head and its 256 tails a cycle, LIM of 0 to 127 per frame |
| Outcomes | Decoded, abandoned, saturated, error, with LW, HW and the saturated count |
| Memory protection | SECDED on every column, uncorrectable columns kept in the error log |
| Frames in flight | 2, one in the front end and one in the search, with abort and interrupt |
| Latency target, n = 256 | 200 + H cycles, H the heads that the search must visit, up to the result's own head when its tail is empty |
| Rate target, n = 256, H ≤ 32 | One frame per 100 cycles |

### 6.3 Measured results

The results are listed in the following table with the target that measured
each one. The case folders are those of dv/tests/cases/grand. Synthesis and
layout figures are taken as for the decoder (section 4). H is the head count
of the specification (doc/grand_interface.rst section 5.6), which the model
computes for every frame.

| Result | Requirement | Measured | Make target |
|---|---|---|---|
| Results equal to the model, five codes, several Eb/No points | 3,000 frames, random backpressure on both streams | 3,000 of 3,000 (``acceptance_*``) | make test |
| Latency, n = 256 | ≤ 200 + H cycles | at most 73 cycles over H in every n = 256 acceptance folder (``acceptance_ebch256``) | make test |
| Latency, result with an empty tail late in its weight | ≤ 200 + H cycles | 3,184 cycles against 3,326 at rank 64 and 2,154 against 2,290 at rank 60 (``directed_late_head``) | make test |
| Worst case, n = 256, LIM = 64, abandoned | ≤ 200 + 3,126 cycles | 3,186 cycles, and the codeword frame behind it within its limit (``worst_random256``) | make test |
| Sustained rate, n = 256, every job with H ≤ 32 | ≤ 100 cycles a frame | 74.0 cycles a frame (``rate_random256``) | make test |
| Latency, n of 16, 24 and 127 (no target) | | at most 27, 31 and 51 cycles over H | make test |
| Search rate | One head a cycle | 3,126 heads in 3,134 cycles, abandoned at LIM = 64 | make test (search unit test) |
| Golay frame errors, 3 dB, LIM = 64, 20,000 frames (no limit) | | 269 against 231 for exhaustive ML (1.165), in the model | make cases |
| Worst setup slack after synthesis | ≥ 0 ps | +10.0 ps by the layout estimate, −54.5 ps with ideal clocks (known issue) | make synth TOP=hdo_grand_top |
| Cells, flops and area after synthesis | | 164,806 cells, 22,321 flops, 25,584 µm² | make synth TOP=hdo_grand_top |
| Worst setup slack, routed, WC and BC | ≥ 0 ps | +154.6 ps and +764.9 ps | make pnr |
| Worst hold slack, routed, WC and BC | ≥ 0 ps | +64.3 ps and +16.5 ps | make pnr |
| Routing | Every net, no DRC violation | 0 of 182,550 nets unrouted, 0 router DRC violations, 180,812 cells and 2 macros, 48.1 % utilization | make pnr |
| Routed netlist against the RTL | Proved equal | Proved equivalent one way, after a reset of 2 cycles or more: every behavior of the routed netlist is one of the RTL's, by a chain of proofs through the synthesized netlist with the search enumerator proved apart | make pnr (make equiv TOP=hdo_grand_top) |
| Synthesized netlist, ``directed_codes`` with backpressure | Passes | 80 of 80 results | make pnr (make gate-test TOP=hdo_grand_top) |
| Synthesized netlist from X | Every control output known out of reset | Known from reset on | make pnr (make gate-test TOP=hdo_grand_top) |
| Reset a quarter cycle after each edge of a column write while the other slot's jobs read rows | The write performed whole or not at all, no other row changed | Every step of ``directed_reset_write_load`` until the write had completed, columns read back as expected, and no RAM pin or pin-flop input moving between edges in any test | make test |
| Two aborts 2 to 12 cycles apart, the first with nothing in flight, ``m_axis_tready`` high | As specified in section 10, no checker firing | All 11 spacings (``directed_abort_twice``) | make test |
| Line and branch coverage | ≥ 90 % | 99.9 % of lines, 99.6 % of branches, 88 points excluded with reasons | make coverage |
| Cover points of the test plan | All | 35 of 35 | make coverage |
| Proofs at n = 16, r = 4 (and n = 17) | Order, count, syndromes, jobs | Job flow unbounded; search syndromes and records unbounded; enumerator unbounded at n = 16 and 17 for every LIM up to 127, nine-part heads included: each head's rank equals the heads emitted before it, every head below the bound is emitted, the head count and the walk length; at n = 16, with the reset free in every cycle, the enumerator is idle in reset and its unreset registers hold | make formal |
| Mutants | 30 drawn over the block's units, at most 2 waived | 27 killed, 1 proved equivalent (identical elaborated netlists), 2 waived (30 rows) | make mutants |

### 6.4 Known issues

The known issues of the block are listed in the following table. None of them
is a data corruption or a hang.

| Issue | Reason |
|---|---|
| The routed netlist is proved equivalent to the RTL, not equal: one way, from a reset of 2 cycles or more, in parts through the synthesized netlist, with the link between the parts proved on the RTL at n = 16 only (the enumerator's unreset registers hold through a reset of the search), no check for glitches on clock and reset nets, and the RAM macros compared at their pins | The search enumerator's constant tables give a flat reference of the whole block of 232,175,556, over the checker's limit, so synthesis keeps the enumerator apart and each part is proved alone (doc/grand_verification.rst section 9.4) |
| The enumerator proof holds at n = 16 and 17 only, from a reset in the first cycle | Its harness holds a head as a mask of the parts 9 to 17; longer codes and a reset in mid-walk are checked by the simulation assertions only |
| Synthesis misses with ideal clocks: −54.5 ps on the enumerator loop, against +10.0 ps by the layout estimate, at high effort | The ideal-clock slack swings with changes outside the path, and fell from +33.0 ps when the request state behind the RAM pins moved to the RAM reset. Two attempts on the loop's rem flops, whose bits each fed about 40 loads: a set of rem copies for the tables' spread fields (−4.6 ps), and that set loaded from its own group's select (+19.0 ps, 7,902 cells more). The equivalence proof of the second attempt's enumerator had given no answer after 23 minutes of its hour when it was stopped to land the change, so the block keeps the enumerator of release 1.0. The routed block meets with +154.6 ps at WC |
| Hold slack at BC is +16.5 ps, with the RAM macros timed from their one Liberty corner | As for the decoder |
| The search unit holds about half of the block's cells | The enumerator keeps every table entry its one-cycle loop reads in flops, which closed the loop's timing |
| One line and two branch arms of ranking and ingest are not covered | They need a job of one row (n ≤ 8), which the slot check refuses |
| Four clauses of the specification are not exercised by a test and five only in part, among them the 32-bit counter wrap and the order of a clearing write against an event | They are out of reach of the case commands or of simulation time (doc/grand_verification.rst section 6) |
| The search unit testbench is not run under coverage | Its build with coverage did not finish in reasonable time; the search's figures come from the top-level cases |
| The latency start point is the record handshake between the search and the result unit | No port shows the end of the older job's search, so the testbench reads that top-level net |
| The block's ingest and register files repeat the structure of the decoder's (hold register, admission, frame state, byte merge, APB response) | Sharing them would change decoder files, which keep their behavior and netlist |
| DRC is the router's count only, and the netlist tests run on the synthesized netlist | As for the decoder |
| A pulse on ``rst_n`` that spans no rising clock edge clears the logic but not the column access state, the ranking unit's claim and its row-read request, which are reset from the RAM reset | Shorter than the specification's minimum reset of two cycles, as for the decoder |
| The search checker sums the parts of a guess or head in 9 bits, so the sum of a malformed one whose parts add up past 511 aliases to a small weight | Found in a reading of the checkers. The malformed guesses worked through in that reading also broke the result checker's part range (a_part_range); no test of this was run |
| The register checker lets a counter fall to 1 or less (8 or less for the ECC counters) without a clearing write | Found in a reading of the checkers. The cases compare every counter they read with the model |

## 7 Combining buffer

### 7.1 Design

hdo_comb is a soft-combining buffer for short packets that are sent more than
once. It sits on the soft-value stream in front of either decoder, adds each
new copy of a packet to the soft values stored for the earlier copies of its
process, and forwards the sum, scaled back to 6 bits, in the decoders' lane
format with their job word passed through. The stored values are compressed
to 4 bits by a quantizer table in registers, so 16 packets of up to 32 beats
fit in two 256 x 34 RAM macros. Each beat passes a fixed five-stage pipeline,
one beat a cycle, and the block never holds a whole packet. This is release
1.0, which the ID register reports as 0x48444310.

The block has a top of its own, `hdo_comb_top` (file list rtl/hdo_comb.f,
checkers rtl/hdo_comb_sva.f). Its ports, registers and packet rules are
specified in doc/comb_interface.rst and its units and pipeline in
doc/comb_design.rst. The register header is sw/hdo_comb_regs.h.

The units and the streams between them are shown in the following diagram.

```
               +------------------------------------------------------------+
 s_axis ------>| hdo_comb_ingest --> tokens --> hdo_comb_merge --> hdo_comb_  |--> m_axis
 soft values,  |  input register,     s0         decompress,       egress   |    sums in the
 job fields    |  admission: credit,   |         combine, scale,   output   |    decoders'
               |  bank phase,          v         compress          FIFO     |    lane format
               |  interlock      hdo_comb_store    ^   |                    |
               |                 two 256 x 34 -----+   | writes, commits,   |
               |                 banks, parity  <------+ events             |
 APB4 <------->| hdo_comb_ctrl: registers, quantizer table, entry file,     |
 irq <---------|   commit queue, releases, counters, parity log             |
               +------------------------------------------------------------+
```

### 7.2 Features

The features are listed in the following table.

| Feature | Value |
|---|---|
| Processes | 16 entries, each a packet of 1 to 32 beats (up to 256 soft values) |
| Operations | PASS, STORE, COMBINE, FINAL, chosen per packet in the input tuser |
| Stored values | 4-bit codes, 7 thresholds and 8 levels in registers, sums clipped to ±127 |
| Output | y = sign(c) · min(31, (abs(c) + h) >> SHIFT), SHIFT 0 to 3 per packet |
| Framing | Every beat forwarded once and in order, TLAST and the decoder's tuser copied |
| Memory protection | Even parity per half word; a failing half is erased and logged |
| Releases | Over APB, of one process or all, ordered against packets in flight |
| Rate | One beat a cycle for even-NB COMBINE packets of distinct processes |
| Latency target | At most 6 cycles from acceptance to the output |

### 7.3 Measured results

The results are listed in the following table with the target that measured
each one. The case folders are those of dv/tests/cases/comb. Synthesis figures
are taken as for the decoder (section 4).

| Result | Requirement | Measured | Make target |
|---|---|---|---|
| Output beats, entries, counters and log equal to the model | 3,000 packets, random processes, operations, NB and SHIFT, gaps and backpressure on both streams, random releases | 3,000 of 3,000 packets (``exact_0`` to ``exact_2``) | make test |
| Latency, acceptance to presentation, ``m_axis_tready`` high | ≤ 6 cycles | 4 cycles worst (``phase``, ``phase_rate_*``, ``same_process``) | make test |
| Rate, COMBINE packets of distinct processes | No idle cycle for even NB, at most one per packet otherwise | 0 for even NB (``phase_rate_even``), 1 for odd NB (``phase_rate_odd``) | make test |
| COMBINE behind its own process | First beat ≤ 7 cycles after the earlier packet's last beat | 6 cycles worst (``same_process``) | make test |
| Release meetings | Outcome of the specification's rule | Every meeting hit and checked: a release at a SOF acceptance, at a commit, with two packets in flight (``release_sweep_one``, ``release_sweep_all``) | make test |
| Compression loss, extended Golay by exhaustive ML, 20,000 frames | ≤ 0.1 dB: errors at x no more than uncompressed at x − 0.1 dB | two copies, SHIFT 1, x = 0.15 dB: 207 against 223; four copies, SHIFT 2, x = −2.80 dB: 198 against 215 | make cases (model) |
| Worst setup slack after synthesis | ≥ 0 ps | +11.0 ps by the layout estimate, +155.7 ps with ideal clocks | make synth TOP=hdo_comb_top |
| Cells, flops and area after synthesis | | 9,442 cells, 2,094 flops, 2,160 µm² and two fakeram7_256x34 macros | make synth TOP=hdo_comb_top |
| Worst setup slack, routed, WC and BC | ≥ 0 ps | +284.8 ps and +839.2 ps | make pnr |
| Worst hold slack, routed, WC and BC | ≥ 0 ps | +65.3 ps and +19.2 ps | make pnr |
| Routing | Every net, no DRC violation | 0 of 11,498 nets unrouted, 0 router DRC violations, 11,170 cells and 2 macros, 48.4 % utilization | make pnr |
| Routed netlist against the RTL | Proved equal | Proved equivalent one way, flat, on 214 compare points (outputs and macro pins), with no reset cycles assumed | make pnr (make equiv TOP=hdo_comb_top) |
| Synthesized netlist, ``exact_0`` with gaps, backpressure and bit flips | Passes | 9,178 of 9,178 beats | make pnr (make gate-test TOP=hdo_comb_top) |
| Synthesized netlist from X | Every control output known out of reset | Known from reset on | make pnr (make gate-test TOP=hdo_comb_top) |
| Reset a quarter cycle after each edge of a packet's bank write-back, on both banks | A write performed whole or not at all, no other word changed | 19 reset points (``reset_write_bank``), banks compared word for word through the RAM models, and no RAM pin or pin-flop input moving between edges in any test | make test |
| Line and branch coverage | ≥ 90 % | 100.0 % of lines (463), 100.0 % of branches (189), no point excluded | make coverage |
| Cover points of the test plan | All | 68 of 68 (the test plan's 33 and the checkers' 35) | make coverage |
| Mutants | 30 drawn over the block's units, at most 2 waived | 29 killed, 1 waived (30 rows) | make mutants |
| Proofs at 2 processes and 4 beats | Order, bounds, banks, pending writes, entry rules | Unbounded by k-induction (lengths 6 and 12): beats out equal beats in, in order, at most 4 cycles from acceptance and 11 from the take to the output with ``m_axis_tready`` high; a bank never read and written in one cycle, no write lost, no read of a pending write; the entry table follows the commit, release and interlock rules | make formal |

### 7.4 Known issues

The known issues of the block are listed in the following table. None of them
is a data corruption or a hang.

| Issue | Reason |
|---|---|
| Two flipped bits in one half of a stored word are not detected, and the wrong code is combined (``faults``) | Parity detects an odd number of flipped bits in a half only, as specified |
| The compression-loss check at 20,000 frames has a margin of 16 and 17 frames, and a table that loses about 0.11 dB also passed it at the default seed | The figure is a model run on fixed noise. In the runs that chose the table, on 400,000 frames of other seeds, it lost about 0.03 dB with two copies and 0.06 dB with four |
| No case sweeps a table write over a commit cycle, and no case alternates two processes in a COMBINE stream | The commit cycle is checked for every packet by the testbench, and the same-process bound covers the alternating stream |
| The proofs hold at 2 processes and 4 beats only, from a reset in the first cycles, and rest on lemmas that hold in the proof only | Larger sizes and a reset in mid-traffic are checked by the simulation assertions only |
| The routed netlist is proved equivalent one way, with no reset cycles assumed, the RAM macros compared at their pins and no check for glitches on clock and clear nets | As for the other blocks |
| Hold slack at BC is +19.2 ps, with the RAM macros timed from their one Liberty corner, and DRC is the router's count only | As for the other blocks |
| A pulse on ``rst_n`` that spans no rising clock edge clears the logic but not the input register's packet state, phase and credits, the write request or the entry file, which are reset from the RAM reset | Shorter than the specification's minimum reset of two cycles, as for the decoder |
