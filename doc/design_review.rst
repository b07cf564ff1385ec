==========================
Hondo-OSD design review
==========================

1 Findings
==========

The plan was reviewed against the requirements before design work started, by
working concrete cases through it. Every finding that could be shown with a
failing case is listed in the following table with the fix now in the design
and the test or run that covers it. Names in the last column are make targets
or case folders of ``dv/tests/cases``, which ``make test`` runs.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - With one forwarded pivot, the reduction loop holds a 128-to-1 column
       select, a 64-row bit select, the correction and a find-first, about
       2.5 to 3.5 ns at the slow corner. Two cycles a column push the rate to
       about 338 cycles a frame.
     - High
     - Column extract, correction for the two outstanding pivots, and a last
       stage that computes the find-first for both values of the late bit, so
       the loop is one find-first and a mux. The loop is synthesized alone.
     - Loop synthesis (``make synth TOP=hdo_gje_pivot``); one column a cycle
       in the reduction unit test
   * - R2
     - Back-to-back APB pattern commands take one port cycle in two, so a
       search takes 512 cycles and the latency reaches about 1,030 cycles.
     - Medium
     - Decoder reads have priority and APB gets a port cycle at most once in
       16 cycles, with PREADY low until then.
     - ``accept_ebch128_apb`` (latency and rate limits with continuous APB
       memory reads)
   * - R3
     - The working array (8,192 bits) and the window banks (2 x 3,200 bits)
       must be flops, so the block holds about 25,000 flops and is past
       40,000 cells.
     - Medium
     - Listed as flop arrays; layout runs at a reduced size or unit by unit.
     - ``make synth`` cell and flop report
   * - R4
     - Patterns 0 to 3 give λ = 30, 45, 40, 80. A compare that takes the group
       minimum first reports no runner-up instead of 40.
     - High
     - The compare works in pattern order and keeps the runner-up as of each
       lane.
     - ``golay_runner``; model test of the rule
   * - R5
     - Pattern 0 is certified, but groups 1 and 2 have already passed the
       compare and set a runner-up before the verdict returns.
     - High
     - Each new best carries its own runner-up to the stop unit, and a stop
       freezes the job at that pattern.
     - ``golay_runner`` (certification at pattern 0, mid-group and in the
       last group), ``corner_ebch128_late_stop``
   * - R6
     - BGWG for frame N used the pivot list of frame N+1, which is being
       reduced, and certified a candidate that the rule rejects.
     - High
     - Re-encoding stores a 128-bit MRB mask per context.
     - ``mixed_codes``, ``corner_mixed_codes``
   * - R7
     - At B = 3 the coarse metric prefers a codeword that is not ML on the
       delivered values, so a certified frame differs from exhaustive ML.
     - Medium
     - Only ranking uses B bits. Metric and stop rules use the full magnitude,
       and BGWG sums floor values over its tail.
     - ``golay_mag_bits``; ``cert_golay_*`` and ``cert_bch15_*`` checked
       against exhaustive ML at B = 3, 4, 5
   * - R8
     - A corrected pattern error read just before a stop is logged in one run
       and not in another, depending on APB timing.
     - Medium
     - Pattern ECC events travel with their group and commit in pattern order,
       only up to the stop point.
     - ``fault_commit``
   * - R9
     - Reset after beat 6 of 16 while the source goes on makes beat 7 a first
       beat and returns a result for a job nobody sent.
     - Medium
     - Start of frame on TUSER; beats are discarded until one after reset.
     - ``reset_traffic``, ``reset_mid``, ``reset_sweep``
   * - R10
     - A persistent double-bit error also fails the next job on the same word,
       although the next job must decode correctly without reset.
     - Medium
     - No state survives the failed job, and the specification gives the
       software repair sequence.
     - ``fault_double``

2 Second review
===============

A second reading of the plan against the requirements gave the cases in the
following table. Each held for the plan, and each is settled in the
specification.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A start of frame inside a frame while job Z reprocesses and frame A is
       being received is either lost or takes Z's context and overwrites the
       symbols that Z is scored against.
     - High
     - The beat is held in a one-beat register with ``s_axis_tready`` low until
       the admission rule allows it. The older frame ends with a length error.
     - ``sof_while_busy`` case
   * - S2
     - An asynchronous reset clears the flops behind a RAM's address and write
       enable with different delays, so a valid word with valid check bits can
       land in another row.
     - High
     - Flops that drive RAM pins are reset synchronously from a reset that is
       synchronized in both directions, so they never change between edges.
     - RAM pin checker (``hdo_ram_sp_chk``) in every test;
       ``reset_mem_write``
   * - S3
     - A job with a double-bit generator error and an early TLAST reports the
       cause that was detected first, which depends on input gaps.
     - Medium
     - Causes have a fixed priority, and a job always completes its load, so
       its ECC events are always logged.
     - ``fault_two_causes``
   * - S4
     - A corrected error in the certifying pattern is never logged, because
       events are committed only before the stop point.
     - Medium
     - Events are committed for patterns 0 to s inclusive when s is certified.
     - ``fault_commit``

3 Closure review
================

3.1 GMD scale and result rebuild
--------------------------------

Two changes were checked against the requirements and the plan before their
RTL was written: the GMD test on a scale below 31 and the removal of the
candidate codewords from the metric and stop pipelines. The GMD bound holds
with the frame's largest magnitude A, because corr(c) + corr(c′) ≤ 2A(n − d)
for any two codewords. The window bank of a context is not rewritten before
its job's result is committed, because the next job in that context is
admitted only after that commit. The findings are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R11
     - (15,7,5) with every m = 31, so M = 465 and A(n − d) = 310. Pattern 0
       disagrees on all eight non-MRB positions, λ = 248, and M − 2λ = −31
       wraps in 12 bits to 4,065, so the frame is falsely certified.
     - Low
     - The test is A·(n − d) + 2λ < M on 14-bit values.
     - ``gmd_pad_lane``, ``gmd_scale``; model test of the rule
   * - R12
     - A rebuild queued behind the next job's pattern issue waits up to 273
       cycles, which breaks the latency limit, and a Golay job in a context
       last used by (128,64) XORs in window rows 12 to 23 if mask bits at or
       above W are used.
     - Low
     - The rebuild has its own read of the window bank and ignores mask bits
       at or above W.
     - ``accept_ebch128_full_*`` latency, ``corner_mixed_codes``

3.2 Metric and stop boundary
----------------------------

The new boundary between the metric and stop units was reviewed from the
requirements and the microarchitecture document alone, with concrete cases: a
new best and a certification in one group, a later new best in the certifying
group, a stop in the last group, a budget of one, stopping off, an
uncorrectable pattern in mid-search, an abort in mid-group, and two contexts
interleaved with the result FIFO full. The faults it showed in the document
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Budget of one, certified at pattern 0. The halt for context 0 reaches
       candidate generation while it issues the next job of context 1. A
       second last beat for context 0 would end that job's compare state and
       give a result with no FIFO place, and a halt kept per context would cut
       the next job of context 0.
     - High
     - A halt is acted on only while the named context's job is issued, and
       the stop unit ignores every beat from the ending lane through the
       job's own last beat. Checkers assert one last beat and one result per
       job.
     - ``halt_last_beat``, ``corner_ebch128_budget1``,
       ``corner_ebch128_late_stop``
   * - B2
     - A job error or an uncorrectable pattern after a decoded job of the
       same context. The rebuild XORs the stale best mask into the non-zero
       base codeword and sends another frame's message with error status.
     - Medium
     - A result with an error cause is not rebuilt and carries an all-zero
       codeword.
     - ``error_same_context``, ``fault_double``, ``error_mix``
   * - B3
     - GMD on (15,7,5) with ±31 in the pad lane and every real magnitude 10.
       Taking A over the pad gives A(n − d) = 310 and misses a certification
       that the rule gives.
     - Medium
     - A and M are taken over the clipped magnitudes below n, the values that
       the symbol bank holds, and the compare has 14 bits.
     - ``gmd_pad_lane``
   * - B4
     - A certifying pattern with a corrected error, and a flush in the cycle
       after the verdict. The event is logged while the job is returned as
       aborted, and a flush one cycle earlier logs nothing.
     - Low
     - ECC events leave the stop unit through the rebuild stage together with
       the result, and a flush drops both.
     - ``abort_ecc_commit``
   * - B5
     - The position test and the tail sum start a cycle after the bank read,
       so 512 bits per beat must be held in that stage, which the flop budget
       left out.
     - Low
     - The difference vector of each lane is registered in the first stage
       and counted in the flop figures.
     - ``make synth`` flop count
