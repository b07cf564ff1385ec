# Hondo-OSD

## 1 Design

Hondo-OSD is an ordered-statistics soft-decision decoder for binary linear
block codes up to n = 128 and k = 64. It ranks the positions of a frame by
reliability, reduces the generator of the selected code to the most reliable
basis by a Gauss-Jordan reduction without row swaps, re-encodes the hard
decisions and then tests up to 1,024 error patterns from an ordered table. The
best candidate leaves with its metric, the margin to the runner-up and a status
word that says whether a stop rule certified it.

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
| Stop rules | BGWG and GMD, selected per frame |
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

On a clean clone with two jobs on an eight-core machine it took 20.6 minutes.

The other targets are `make test-verilator`, `make accept`,
`make accept-ml`, `make sizing`, `make formal`, `make synth` (optionally
`TOP=<module>` for one unit) and `make cases`. Coverage, proofs and mutants are
described in doc/verification.rst.
Every build product goes to build/. The reference model needs Python 3 with
NumPy, galois and pytest, and synthesis finds the ASAP7 platform through
`FLOW_HOME`. The tools that run each step, their versions and the commands are
given in tools/README.rst.

## 4 Measured results

The results are listed in the following table with the target that measured
each one. Timing figures are from synthesis at 1,667 ps with an 83 ps setup
margin, on the ASAP7 slow corner. Layout has not been run.

| Result | Requirement | Measured | Make target |
|---|---|---|---|
| Latency, (128,64), 1,024 patterns, stop off | ≤ 640 cycles | 516 cycles worst, 1,000 frames (``accept_ebch128_full_*``) | make test |
| Sustained rate, (128,64), 1,024 patterns, stop off | ≤ 300 cycles a frame | 257.0 cycles a frame | make test |
| Latency and rate with continuous APB memory reads | ≤ 640, ≤ 300 | 532 cycles, 264.3 cycles a frame (``accept_ebch128_apb``) | make test |
| (128,64) results equal to the model | 3,000 frames, 1 to 5 dB | 3,000 of 3,000, random backpressure | make test |
| Golay frame errors, 128 patterns, 3 dB, 20,000 frames | ≤ 1.05 times exhaustive ML | 250 against 247 (1.012) | make accept-ml |
| Certified frames differing from exhaustive ML | 0 | 0 of 11,729 (Golay and (15,7,5), BGWG and GMD, B = 3, 4, 5) | make accept-ml |
| Worst setup slack, whole design | ≥ 0 ps | +5.0 ps by the layout estimate, −55.4 ps with ideal clocks | make synth |
| Worst setup slack, reduction loop alone | ≥ 0 ps | +38.0 ps by the layout estimate, +105.0 ps with ideal clocks | make synth TOP=hdo_gje_pivot |
| Cells, flops and area | | 187,910 cells, 36,847 flops, 32,619 µm² | make synth |
| Ranking time, 128 symbols | about 70 cycles | 71 cycles | make test (rank unit test) |
| Reduction time | one column a cycle | columns processed plus 6 cycles | make test (reduction unit test) |
| Line and branch coverage | ≥ 90 % | 100.0 % of lines, 100.0 % of branches, 23 points excluded with reasons | make coverage |
| Cover points hit | All | 20 of 20 | make coverage |
| Mutants | 30 drawn, at most 2 waived | 28 killed, 1 proved equivalent, 1 waived | make mutants |
| Proofs at NMAX = 16, KMAX = 8 | Ranking, reduction, job flow | Reduction and job flow unbounded; ranking bounded for job lengths 1 to 3 only | make formal |

Each unit synthesized alone gives the figures in the following table
(``make synth TOP=<unit>``). Unit runs charge a fifth of the period as delay on
every input and output, including those that a flop drives in the full design.

| Unit | Slack, layout estimate | Slack, ideal clocks | Cells | Flops |
|---|---|---|---|---|
| hdo_ingest | +33.0 ps | +118.2 ps | 7,124 | 2,010 |
| hdo_rank | +17.0 ps | +36.0 ps | 17,496 | 4,075 |
| hdo_gje | +62.0 ps | −15.2 ps | 54,515 | 9,778 |
| hdo_reenc | +68.0 ps | +170.0 ps | 34,136 | 7,182 |
| hdo_cand | +29.0 ps | +363.9 ps | 27,351 | 1,111 |
| hdo_metric | +27.0 ps | +51.4 ps | 21,820 | 4,487 |
| hdo_stop | +59.0 ps | +36.6 ps | 31,457 | 6,255 |
| hdo_ctrl | +115.0 ps | +102.1 ps | 9,781 | 2,162 |

The pattern budget of each code, chosen against a loss of 1 % of the coding
gain of the full table (thesis section 3.2), is given in the following table.

| Code | Budget | Make target |
|---|---|---|
| BCH (15,7,5) | 8 | make sizing |
| Extended Golay (24,12,8) | 24 | make sizing |
| (48,24,12) | 208 | make sizing |
| Extended BCH (128,64,22) | 1,024 | make sizing |

## 5 Known issues

The known issues are listed in the following table. No test in the suite
fails, so dv/known_failures.txt is empty.

| Issue | Reason |
|---|---|
| Layout, routed timing at both corners, equivalence of the routed netlist and the netlist test from X are not yet run | make pnr is not yet built |
| Whole-design slack with ideal clocks is −55.4 ps, and hdo_gje alone −15.2 ps | The worst whole-design path is the select of the ranking's suffix-sum step, which drives 256 multiplexers before buffering; the layout estimate, which includes repair, meets in every run |
| 36,847 flops against about 25,000 in the plan | Pipeline copies of the four 128-bit candidate codewords in the metric and stop units |
| (128,64) is not shown to be within a loss of ML | Exhaustive ML is out of reach and the lower bound on ML errors is too weak, so the sizing keeps the full table |
| GMD almost never certifies between 1 and 5 dB at the quantizer scale | The GMD cases add frames at 9 to 13 dB so that the stop path is exercised |
| The near-ML figure depends on the ML tie rule | Ties go to the lowest message; counting every tie against the sent word as an ML success gives 234 errors and a ratio of 1.068 |
| ``abort_sweep`` accepts either the decoded or the aborted result for jobs near the abort | Which jobs an abort reaches depends on timing that the ports do not show; ``abort_stages`` checks the stage-controlled aborts exactly |
| The ranking proof covers job lengths 1 to 3 of 16 | Length 4 took 30 minutes and longer jobs gave no verdict, as bounded checks and as k-induction; the ranking checker covers every length in simulation |
| No test of an ECC event meeting a clearing write or a generator event in the same cycle, nor of 32-bit counter wrap | Not yet written |
