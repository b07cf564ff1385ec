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
make -k lint test elab coverage mutants
```

It takes about 9 minutes on two cores. The other targets are
`make test-verilator`, `make accept`, `make formal`, `make synth` (optionally
`TOP=<module>` for one unit) and `make cases`. Coverage, proofs and mutants are
described in doc/verification.rst.
Every build product goes to build/. The reference model needs Python 3 with
NumPy, galois and pytest, and synthesis finds the ASAP7 platform through
`FLOW_HOME`. The tools that run each step, their versions and the commands are
given in tools/README.rst.

## 4 Measured results

The results are listed in the following table with the target that measures
each one.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Latency, (128,64), 1,024 patterns, stop off | ≤ 640 cycles | Not yet measured | make test |
| Sustained rate, (128,64) | ≤ 300 cycles a frame | Not yet measured | make test |
| Worst slack at 1,667 ps, slow corner | ≥ 0 ps | Not yet measured | make synth |
| Cells and flops | | Not yet measured | make synth |
| Line and branch coverage | ≥ 90 % | 100.0 % of lines, 100.0 % of branches, 23 points excluded | make coverage |
| Cover points hit | All | 19 of 20 | make coverage |
| Golay frame errors against exhaustive ML | ≤ 1.05 times | Not yet measured | |
| Mutants killed | 30 drawn, at most 2 waived | 23 killed, 7 survived | make mutants |

## 5 Known issues

The known issues are listed in the following table. Failing tests that do not
fail make test are listed in dv/known_failures.txt.

| Issue | Reason |
|---|---|
| Layout and equivalence checking are not yet present | Not yet built |
| make coverage fails | Cover point cover_close_jobs of hdo_cand_chk is never hit |
| make mutants fails | Mutants m02, m05, m13, m17, m18, m23 and m25 survive their named tests |
| make formal is not part of CI | The ranking proof does not finish within minutes |
