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
     - Flops that drive RAM pins, and every flop that reaches their inputs
       through logic, are reset synchronously from a reset that is
       synchronized in both directions, or hold data without a reset, so
       neither a pin nor a pin flop's input changes between edges (section 6).
     - RAM pin checkers (``hdo_ram_sp_chk`` on the pins, ``hdo_ram_pin_chk``
       on the pin flops' inputs) in every test; ``reset_mem_write``,
       ``reset_write_load``, ``reset_write_pattern``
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

4 ORBGRAND block review
=======================

The ORBGRAND block (hdo_grand) was reviewed in the same way as the decoder,
first as a plan and then as written in its interface specification and its
design description.

4.1 Plan review
---------------

The first review of the plan worked cases through it and recomputed its
budgets. The head order, a bound lagging by up to six cycles and the tail
priority matched a brute-force reference on 3,000 random small cases, and the
head and guess counts of the plan were exact. The faults it found are listed in
the following table with the fix that the design now has.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - n = 256, LIM = 64 and one flip at rank 18, so the result is head (18)
       at LW 18 with H = 11. A head walk that is lexicographic over all
       weights keeps the bound at LIM until that match, so the 313 heads whose
       parts are all 17 or less come first. The job takes about 380 cycles
       where the target allows 211.
     - High
     - Heads are walked by weight and lexicographically within a weight, and
       guesses are ordered by LW, then head, then tail index. The successor
       within a weight comes from a closed form per level and a constant table
       of minimal completions, and the head syndrome is an XOR of up to nine
       bank columns with no loop.
     - ``directed_single_flips`` (ranks 16 and 18), the latency check
       against H of every n = 256 folder, and the enumerator proofs of order
       and count (``formal/grand_search``, bounded)
   * - G2
     - n = 256 frames with H = 8 sent back to back. Ranking that starts after
       the last beat and gather that starts after ranking give 32 + 70 + 32
       cycles plus pipeline, about 139 cycles a frame, because the next frame
       is admitted only when the older one is searched.
     - High
     - The histogram is counted as the beats arrive, and gather reads one
       memory row a cycle in step with placement, which ranks eight
       consecutive positions a cycle. The front end takes about 76 cycles.
     - ``rate_random256`` (74.0 cycles a frame against 100)
   * - G3
     - Job A at LIM = 64 is abandoned after 3,126 heads. Job B, a codeword
       frame admitted as A's search starts, returns about 3,130 cycles after
       its last beat against a limit of 200.
     - High
     - Latency is counted from the later of the job's last input beat and the
       end of the older job's search.
     - ``worst_random256`` (a codeword frame behind an abandoned job) and the
       latency check of the acceptance folders
   * - G4
     - BCH (127,113). Memory row 15 holds positions 120 to 127, but software
       loads 127 columns, so column 127 keeps its power-up contents. A random
       39-bit word is uncorrectable with probability 88/128, about 69 %, and
       then every job on the slot fails with a memory error. Otherwise, but
       for 1 case in 128, every job logs a spurious corrected event.
     - High
     - Gather masks positions at or above n. They get no ECC check, no event,
       no s0 term and no bank write.
     - ``directed_unused_columns`` (codes with n not a multiple of 8 from
       random memory contents, no ECC event expected)
   * - G5
     - Column 3 of slot 0 holds a double-bit error, and a job has failed on
       it. Software then writes column 5 of the same row. A write that passes
       all eight columns through the encoder gives column 3 fresh check bits,
       so later jobs decode against a wrong column with no event, and a
       single-bit error elsewhere in the row is cleaned without being logged.
     - High
     - A column write reads its row and writes the seven other columns back
       exactly as read, check bits included.
     - ``directed_ecc_rmw`` (two flips in column 3, a write of another column
       of the row, and a later job that still fails at column 3)
   * - G6
     - The plan claimed 256 guesses a cycle. At LIM = 64 only 50.8 of the 256
       (head, tail) pairs of a head are within the limit on average (158,745
       guesses over 3,126 heads).
     - Low
     - The rate is stated as one head and its 256 tails a cycle.
     - No test needed
   * - G7
     - At n = 16 the parts 9 to 16 allow at most eight parts, so a proof at
       n = 16 never reaches the ninth level. The only nine-part head at n = 17
       is (17 16 15 14 13 12 11 10 9), of weight 117.
     - Low
     - The enumerator proof is also run at n = 17.
     - The enumerator proof at n = 17 (``formal/grand_search``) holds the
       whole walk only up to LIM 27 and does not reach the nine-part head,
       which the search unit testbench and ``directed_nine_parts`` run
   * - G8
     - The decoder's 8-bit N cannot hold n = 256, and a frame of 256 saturated
       symbols would report a count of 0.
     - Low
     - N and SATURATED are 9 bits wide.
     - ``directed_saturated`` (an n = 256 slot and an all-saturated frame)

4.2 Design review
-----------------

The interface specification and the design description were then read against
the requirements and the plan, and cases were worked through them by hand and
with short scripts that are not kept in the repository. The RTL was not read,
and no timing of the enumerator loop was estimated. The closed-form successor,
with a new part bounded by the part above less one, agreed with a brute-force
successor for every a_l from 9 to 127 and every cap and rem up to 127. An
enumerator built from it reproduced the reference head order at n = 16, 17,
18, 20, 24 and 40 for every LIM, and at n = 127 and 256 for 20 values of LIM.
At n = 16 and 17 the minimal completion table marks exactly the weights that
have no head, which at n = 16 are 1 to 8, 17, 18, 82, 83, 92 to 99 and 101 to
127. Bounds lagging by 0 to 10 heads gave the reference result, LW, HW and
abandoned flag on 600 random cases at n = 16 to 24 and r = 3 to 6. The budgets were recomputed, and the
front end of an n = 256 frame takes about 76 cycles, so the rate of one frame
per 100 cycles holds for H ≤ 32. The faults found are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - GD1
     - n = 256, LIM = 64 and one flip at rank 64, so the result is head (64)
       with an empty tail at LW 64. H counts the 2,829 heads of weight 63 or
       less, but (64) is the last of the 297 heads of weight 64, so the search
       emits all 3,126 heads before it matches. The job takes about
       67 + 3,126 = 3,193 cycles against a limit of 200 + 2,829 = 3,029. A
       single flip at rank 60 misses by about 70 cycles, and flips at ranks 30
       and 34 emit 239 heads beyond H.
     - High
     - None in the design, because those heads are guesses that come before
       the result in the specified order. H is corrected in the
       specification. For a decoded job it is now the number of heads of
       weight at most min(LIM, LW − 1) or, when the result's tail is empty,
       the number of heads up to and including the result's head, whichever
       is more. The flip at rank 64 then has H = 3,126, the flip at rank 60
       H = 2,090 and the flips at ranks 30 and 34 H = 3,068. The target stays
       200 + H.
     - ``directed_late_head`` (flips at ranks 64, 60 and 40 against
       200 + H), the latency check of every n = 256 folder, and the model
       tests of H (a hand-worked count at n = 16 and the rank-64 case)
   * - GD2
     - The design description takes the head successor from the plan without
       stating it. The plan bounds a new part by the part above, as it bounds
       the top level by min(n, LIM), which is inclusive. Read that way, head
       (12 11 10) of weight 33 is followed by (12 12 9), with a repeated part,
       instead of (13 11 9).
     - Medium
     - The design description states the closed form itself, with a new part
       at most a_(l−1) − 1 below the top level and at most min(n, LIM) on it.
     - Search unit testbench (every record against a partition reference at
       n = 16, 17 and 256) and the head counts of abandoned jobs
   * - GD3
     - An APB write of a slot 1 column issues its row read in cycle c − 1, so
       its write-back falls in cycle c + 1 or later. Ranking claims the memory
       in cycle c and, as the front end is described, reads slot 0 rows on
       consecutive cycles from c + 1. The write-back meets a row read on the
       single port, and either the column write or that row is lost.
     - Medium
     - Placement and the row reads start only when the memory grants the
       claim, after an access already started has written back, as the
       specification requires. The design description states the handshake.
     - Memory checker assertions (no access starts under a claim, no row read
       before the grant) in every top-level test; ``directed_reload``
   * - GD4
     - Slot 0 column 3 has two flipped bits and column 5 has one. Row 0 gives
       an uncorrectable and a corrected event in one cycle, and ECC_LOG keeps
       column 5, the higher position, with UNCORRECTABLE clear. Software
       follows the repair sequence, rewrites column 5 and enables the slot,
       and the next job fails again at column 3. A corrected event in a later
       row, for example at column 200, hides the uncorrectable one the same
       way.
     - Medium
     - An uncorrectable event is kept in ECC_LOG over a corrected one, in the
       same cycle and until VALID is cleared. When ECC_UNCORRECTABLE counted
       more than one event, the repair sequence reads every column of the slot
       over APB and rewrites each one that is not clean.
     - ``directed_ecc_log``, ``directed_ecc_rmw``
   * - GD5
     - The latency limit is counted from the end of the older job's search,
       which no port shows. A testbench written from the specification cannot
       find that cycle without probing the search unit, so the case of a short
       job queued behind an abandoned one cannot be measured as specified.
     - Medium
     - None. The target is kept as specified. The testbench finds the end of
       the older job's search from the record handshake between the search
       and the result unit, a net of the top level, and says so in its
       documentation.
     - ``worst_random256`` (a codeword frame behind an abandoned job) and the
       latency check of every n = 256 folder
   * - GD6
     - A codeword frame matches at LW 0, so the bound is min(LIM, −1). If
       LWbest − 1 is formed in the 7-bit LW width of the package, it reads 127
       and the bound stays at LIM. At n = 256 and LIM = 64 the search then
       walks all 3,126 heads with H = 1, about 3,190 cycles against 201. The
       result is unchanged, so only the latency measurement can show it.
     - Low
     - No fault in the design, which holds the bound as LWbest, starting at
       LIM + 1 in 8 bits, and stops when the next weight is at least that.
     - ``smoke_codeword`` and ``worst_random256`` (codeword frames with
       latency checked against 200 + H)
   * - GD7
     - n = 256 and TLAST on beat 0, after a frame whose magnitudes were all 5.
       The eight received values are 31, so every level offset is 0, and
       placement ranks the 248 stale magnitudes of the bank from 1 as well.
       Positions 0 to 7 and 8 to 15 both get ranks 1 to 8, and ranks 249 to
       256 are never given. The job fails with a length error, but its banks
       are not rewritten as the design description states, and a permutation
       or one-write-per-entry checker fires on a legal frame.
     - Low
     - Level b starts at n minus the number of positions at level b or above,
       and the positions a short frame never sent read magnitude 0 from the
       cleared bank, so the ranks of a short frame are still a permutation
       and no bank entry is written twice. The checkers apply to every job.
     - ``directed_frame_errors`` with every checker bound; the ranking unit
       testbench (short frames)
   * - GD8
     - An abort is written a fixed number of cycles after a job's last beat,
       and row 10 of its slot holds a corrected column. If an APB access had
       started just before the claim, gather reaches row 10 a few cycles later
       and the event is not logged, otherwise it is. The specification also
       leaves open whether a row requested before the abort takes effect, but
       delivered after, is checked.
     - Low
     - The specification states that an aborted job logs the events of a
       prefix of its rows in row order, of any length.
     - Not covered: no case flips a bit in a job that an abort can reach
   * - GD9
     - m_axis_tready is held low and every frame has a configuration error.
       A FIFO of two results admits four jobs before the fifth first beat
       waits, and a FIFO with room for two five-beat results holds ten
       one-beat results and admits twelve. The specification allows both.
       It also gives the beat count only for decoded and abandoned jobs, which
       leaves a saturated result open.
     - Low
     - The FIFO holds two results of any length, and every result without an
       error cause, a saturated one included, has 1 + ceil(n/64) beats.
     - ``directed_fifo_full``, ``directed_saturated_beats``
   * - GD10
     - The proof that each job ends within a stated bound runs at n = 16 and
       r = 4, and the abort tests need a limit for ABORT_DONE. The
       specification gives a latency limit only at n = 256 and no time for an
       abort to complete with the result stream ready.
     - Low
     - The specification states the abort completion time with
       ``m_axis_tready`` held high (11 cycles). The latency target stays the
       plan's, at n = 256, and the acceptance folders of smaller codes check
       the same 200 + H as a measurement.
     - Abort bound assertion of the control checker in every test;
       ``directed_abort_jobs``; ``acceptance_short``, ``acceptance_golay24``
       and ``acceptance_bch127``

5 Combining buffer review
=========================

The plan of the soft-combining buffer (hdo_comb) was reviewed by working cases
through it, partly with a cycle model of the bank schedule, and its budgets
were recomputed. The memory size, the same-process bound, the value ranges,
the tuser widths and the measurability of the compression-loss target were
found sound. The specification and the design description were then reviewed
as written (section 5.2).

5.1 Plan review
---------------

The faults found in the plan are listed in the following table with the fix in
the design and the test that covers each. Case folders are those of
``dv/tests/cases/comb``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Read issue in one stage and write issue four stages later give an even
       read-to-write distance D = 4. A COMBINE packet of NB = 32 then meets a
       write of its own bank every fifth cycle and loses 7 cycles, and each
       later packet 8, against none for even NB.
     - High
     - The stages are fixed with D = 3 (decompression and combining in the
       read-data stage, compression and parity in the next), and D must stay
       odd.
     - ``phase_rate_even`` (no idle cycle for even NB); the store checker's
       ``a_read_write_apart`` in every test
   * - C2
     - With D = 3, COMBINE packets of NB = 3 for distinct processes behind one
       idle input cycle: beat 2 of each packet meets the writes of earlier
       beats twice, and a rule that only waits on a met write settles at 3
       beats in 5 cycles instead of 3 in 4.
     - High
     - A beat that reads or writes memory is accepted only in a cycle whose
       phase equals its bank, so a bank is read in cycles of one phase and
       written in the other, and each phase slip costs one cycle.
     - ``phase`` (odd NB with input gaps behind an NB = 1 packet),
       ``phase_rate_odd``; the ingest checker's ``a_bank_phase`` and the
       store checker's ``a_read_write_apart`` in every test
   * - C3
     - A STORE of NB = 4 stops after beat 1 and a table write follows. Whether
       it is refused depends on input not yet arrived, committing early mixes
       two tables in one entry, and waiting for the next beat deadlocks when
       the cutting SOF is a COMBINE of the same process.
     - Medium
     - A packet commits when its end is known (beat NB − 1, TLAST, or the
       cutting SOF in the input register) and its last write is issued, and
       ingest closes the cut packet before the SOF's interlock check.
     - ``frames`` (a STORE cut by the SOF of a COMBINE of its own process),
       ``table`` (a table write refused while a packet waits for its next
       beat)
   * - C4
     - Two STOREs of process p in flight and a RELEASE of p between their
       admissions, or a release in the cycle of a commit or of an admission:
       the entry could end valid or invalid, and random releases in the
       exactness run would make model and RTL disagree.
     - Medium
     - A release takes effect at the commit of the youngest packet of its
       process admitted up to and including the release cycle, or at once; a
       commit in the same cycle counts as earlier; later packets commit
       normally.
     - ``release_sweep_one`` and ``release_sweep_all`` (each meeting hit and
       checked), ``release``, and releases in the ``exact_*`` folders
   * - C5
     - After reset, a STORE of NB = 2 and a COMBINE of NB = 4 give MISMATCH,
       but fixed stages would still read beats 2 and 3, whose random contents
       fail parity about half the time and raise false PARITY events.
     - Low
     - Memory is read only for COMBINE and FINAL on a valid entry with equal
       NB, and only for beats below NB.
     - ``no_copy_mismatch`` from random RAM contents, with PARITY_EVENTS read
       as zero

5.2 Design review
-----------------

The interface specification and the design description were read against the
requirements and the decoders' input stream format, and cases were worked
through them by hand and with a short cycle script that is not kept in the
repository. The RTL and the tests were not read. The script follows the
stages, the bank phase, the credits, the busy bits and the commits as the
design description gives them, without the values. On 400 random streams over
four processes, with input gaps, output backpressure, early and missing TLAST,
cutting SOFs and releases, it found no bank read and write in one cycle, no
read of a word before an older packet's write to it or after a younger
packet's, no read of a word never written, no FIFO overflow and no hang, and
the commit queue never held more than five packets. With ``m_axis_tready``
high the latency was 4 cycles, a FIFO of 5 beats kept one beat a cycle where
one of 4 beats did not, and a COMBINE behind a packet of its own process was
accepted 5 to 7 cycles after that packet's last beat. The compression-loss
target and the delays of the s0 and s2 paths were not checked. The faults
found are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CD1
     - A STORE of process 3 with NB = 1 is accepted in cycle t and commits in
       t + 4, and a write to RELEASE for process 3 has its access cycle in
       t + 4. The specification counts the commit as earlier and then makes
       the entry invalid at once. The design description has the release mark
       the youngest queued packet of the process, which is the one leaving
       the queue in that cycle. A mark stored at the end of the cycle is never
       seen by that commit, so entry 3 stays valid and the next COMBINE of
       process 3 adds the released packet's values. The description also has
       no path for a release that finds no packet of its process queued.
     - Medium
     - The design description states that the commit of the queue head in
       the access cycle is applied first and is not marked, and that a
       release that finds no other packet of its process queued or being
       pushed makes the entry invalid at the end of the access cycle, after
       that cycle's commit. The design does so.
     - ``release_sweep_one`` and ``release_sweep_all``, which sweep the
       release over the admissions and commits of two STOREs of one process
       and hit a release in a commit cycle; the control checker's
       ``c_release_with_commit``
   * - CD2
     - No entry is valid. A STORE of process 3 with NB = 4 has beats 0 and 1
       accepted, the source pauses, and 20 cycles later the SOF of a COMBINE
       of process 3 reaches the input register in cycle c. Section 6.2 of
       the specification commits the STORE in the first cycle in which its
       end is known and its last write has been issued, which is c. The
       design closes it with a close token in c, commits it in c + 4 and
       admits the COMBINE in c + 5. A QTHRESH0 write with its access cycle in
       c + 2 is accepted by a model written from the specification, which
       then runs the COMBINE with the new table, while the design refuses the
       write with PSLVERR. For a packet that ends normally the specification
       gives no commit cycle at all, so a table write after a FINAL, reads of
       STATUS and ENTRY, and clearing writes around the commit events and
       PARITY cannot be predicted either. If a packet is taken as no longer
       in flight in its commit cycle, a table write in the commit cycle of a
       STORE is accepted while the entry turns valid with codes of the old
       table.
     - Medium
     - Done as proposed: the specification gives the commit cycle as four
       cycles after the acceptance of the packet's last beat or close, the
       close in the first cycle the cutting SOF is in the input register, a
       packet in flight through its commit cycle, and the cycles of PARITY
       and BEATS_PASSED.
     - The top-level testbench checks the commit cycle and the close timing
       of every packet in every case; the ingest checker's
       ``a_close_at_once``. No case sweeps a table write over a commit
       cycle
   * - CD3
     - QLEVEL1 sets R5 = 127, which the table allows, and the thresholds keep
       their reset values. A STORE with v = 31 stores q = 5, and a COMBINE
       with v = 31 then forms d + v' = 158. The design gives the s2 combine
       as an 8-bit add with clip. An 8-bit sum wraps to −98, so at SHIFT 0
       the lane leaves as −31 instead of 31 and the stored copy changes sign.
       With v = −32 the sum −158 wraps to 98. The reset table keeps every sum
       within ±99, so the exactness run cannot show it.
     - Medium
     - The sum of d and v' is formed in 9 bits ahead of the clip, and the
       design description says so. The design does so.
     - ``values`` (sums clipped at ±127 with a wide table); the merge
       checker's ``a_sum_range``. The exactness run keeps the reset table
   * - CD4
     - COMBINE packets with NB = 2 alternate between processes 0 and 1, with
       both streams held ready. Each packet's process differs from the one
       before, but the third packet's SOF waits for the first packet's
       commit, so two idle cycles come before every second packet against
       none in the rate target. With NB = 1 the script measured 1 and 3 idle
       cycles in turn, two a packet against at most one.
     - Low
     - None in the design, because the same-process bound applies. The rate
       target is stated for packets whose process differs from those of the
       four packets before it.
     - ``phase_rate_even`` and ``phase_rate_odd``, whose processes follow
       that rule. No case alternates two processes
   * - CD5
     - The same-process target holds only while ``m_axis`` is ready. With
       ``m_axis_tready`` held low, a COMBINE of process 3 with NB = 8 takes
       all eight credits, and the next COMBINE of process 3, sent back to
       back, is not accepted until the output moves. The target does not
       state the condition, and it names D, which the specification does not
       define. The design description gives L + 5 or L + 6, but a COMBINE
       whose SOF cuts a packet of its own process after two beats is
       accepted in L + 7 (close token in L + 1, commit in L + 5 and a phase
       slip), exactly on the target.
     - Low
     - The target is stated with ``m_axis_tready`` held high, as 7 cycles
       with D defined, and counted from the close when the COMBINE cuts the
       earlier packet. The design description gives the cut case.
     - ``same_process`` (back-to-back COMBINEs of one process, bound checked
       at 7 cycles). The cut case is checked for data in ``frames`` but not
       timed

6 RAM pin reset review
======================

The reset rule for the RAM pins of the three blocks was reviewed before it
was built, from the requirements and the design documents. The RTL and the
tests were not read, and no tool was run. Under the rule the request state
behind the pins is reset synchronously from ``rst_n_ram``, and a write's
address and data wait in data registers without reset. Edges are counted from
e0, the first rising edge after ``rst_n`` falls, and the RAM reset is at the
pins from e2, or from e3 when the RAM chain's first flop misses the fall at e0.

Cases were worked edge by edge with ``rst_n`` falling a quarter cycle after an
edge and just before one. They were a decoder MEM_CMD write on each slot while
the other slot loads rows, a pattern write while candidates read, a MEM_CMD
read in flight, back-to-back MEM_CMD writes, an ORBGRAND column write while a
gather reads the other slot, and a bank write of the combining buffer beside a
read of the other bank and in the middle of a packet's write-back. A write
whose access had started before ``rst_n`` fell is taken whole at e0 or e1, or
not at all, in every case. An ORBGRAND column write reaches its write-back at
least two edges after its row read, so an access that starts at e0 is never
written back. Reads at e0 and e1 are dropped, and their ECC events are not
logged. The held address and data registers keep the last values loaded and
are read only after an access loads them. A reset of two cycles, the minimum
of all three specifications, gives the pin flops at least one edge of RAM
reset. A reset that asserts again while the RAM reset releases
gives the request state at most two edges out of reset while the rest of the
block stays in it, and with the fix of RP1 no access starts in them. A pulse
shorter than the specified minimum can clear the rest of the block and leave
the request state running, which the specifications exclude. A request flop
that goes metastable at e0 has nearly a cycle to resolve before the pin flops
sample it at e1, as in a two-flop synchronizer, so it is not listed.
hdo_ram_pin_chk covers the rule's own claim, and it can fire only in tests
that drop ``rst_n`` between edges. The faults found are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RP1
     - Decoder, a MEM_CMD write of slot 1 row 37 with data Y, and ``rst_n``
       falls a quarter cycle into its first access cycle with the APB inputs
       held. MEM_ADDR and MEM_DATA clear at once. At e0 the request state,
       still out of reset, starts the access, and the held registers load
       slot 0 row 0 and zero from the cleared registers. At e1 the pins write
       zero with valid check bits to slot 0 row 0 whenever slot 0's port is
       free (no load, a load that stopped at e0, or the APB port cycle). After
       reset row 0 reads zero with MEM_STATUS clean, row 37 is unchanged, and
       the next slot 0 job ends with a rank shortfall and no ECC event. With
       ``rst_n`` just before e0 the held registers take a mix of old and
       cleared bits, so a mixed word can land at a mixed address. The pins
       change only at edges, so hdo_ram_pin_chk cannot show it.
     - High
     - Fixed by keeping the start of an access on the asynchronous reset.
       The register file's command phase and the decoder's pending flag are
       cleared at once, so no command is issued and no take is requested
       while ``rst_n`` is low. The held address and data load only when a
       command is issued, and a take follows at least one edge later, so a
       take at e0 uses registers loaded before the fall. An ORBGRAND column
       write reaches its write-back at least two edges after its start, by
       which time the RAM reset holds the access state.
     - ``reset_write_load`` and ``reset_write_pattern`` with reset a quarter
       cycle after every edge of a transfer and the words of the slots and
       the pattern table read back after reset;
       ``grand/directed_reset_write_load``. A capture near an edge needs gate
       delays and is not covered
   * - RP2
     - The request state keeps running for two edges after ``rst_n`` falls.
       A MEM_CMD write started one edge before the fall is taken at e0 and
       finishes, so a PREADY formed from the access state is high before e2
       while ``rst_n`` is low. In the combining buffer the input register's
       state feeds the read request of s0 and moves to ``rst_n_ram``, so
       ``s_axis_tready``, which is formed from it, stays high until e2 and
       beats are taken in reset. All three specifications require both to be
       low while ``rst_n`` is low.
     - Medium
     - Fixed by forming PREADY and ``s_axis_tready`` only from state that the
       asynchronous reset clears (the register file's transfer state and the
       input register's ready flag), so no transfer completes and no beat is
       taken while the block is in reset.
     - The testbenches' port checkers, which require ``s_axis_tready``,
       ``m_axis_tvalid`` and ``pready`` low in reset and in the two cycles
       after it, in ``reset_write_load``, ``grand/directed_reset_write_load``
       and ``comb/reset_write_bank``
   * - RP3
     - ``rst_n_sync`` and ``rst_n_ram`` come from two chains on ``rst_n``.
       When ``rst_n`` rises near an edge, the synchronizer's first flop can
       take it at that edge while the RAM chain's first flop takes it one
       edge later, because their recovery and setup windows differ. The
       request state then leaves reset one edge after the rest of the block.
       A MEM_CMD write whose access cycle is the first cycle after reset ends
       is dropped by the request flop, which is still in reset, so the write
       is lost or PREADY never rises. In the combining buffer the phase bit,
       which feeds the read request and moves to ``rst_n_ram``, starts one
       cycle off the count that the specification gives.
     - Medium
     - Fixed in the synchronizer: ``rst_n_ram`` is ``rst_n`` through two
       flops, and the flop that gives ``rst_n_sync`` is cleared by ``rst_n``
       at once and released from the first of those two flops, so both
       resets leave reset at the same edge.
     - Not covered, because a simulation without metastability releases both
       chains at one edge
   * - RP4
     - Combining buffer, a write taken at e0 or e1 lands on a wrong word of a
       bank. After reset every entry is invalid and no word is read before it
       is written again, so the outputs, registers and later packets equal
       those of a run without the fault, and a check at the ports cannot
       fail.
     - Low
     - None in the design, because the specification promises only that no
       other word is disturbed. The test compares both banks of the RAM model
       word for word with their contents before reset, and only the words of
       the writes in flight may differ.
     - ``comb/reset_write_bank`` (bank contents compared through the RAM
       model)
   * - RP5
     - Power-up from random flop values with ``rst_n`` low from time 0. The
       request state and the held registers keep random values until the RAM
       reset reaches them, so the pins can write a random word with valid
       check bits at e0 or e1. A test that loads a memory through the RAM
       model before its first reset ends then decodes from a wrong row with
       no ECC event.
     - Low
     - None in the design, because memory contents at power-up are undefined.
       Tests load the memories only after the first reset has ended.
     - Testbench rule for every test that starts from random flop values

As built, the rule reads as follows. Every flop whose output reaches the D
input of a RAM pin flop through logic alone is either reset synchronously
from ``rst_n_ram`` or holds data and has no reset. ``rst_n_ram`` is ``rst_n``
through two flops, and ``rst_n_sync`` is released from the first of them.
Accesses start only from state that the asynchronous reset clears, and a
write's address and data are held in registers loaded before its take. CE,
WE and the address select come from request state reset from ``rst_n_ram``,
and PREADY and ``s_axis_tready`` come from state that the asynchronous reset
clears. A write that has started when ``rst_n`` falls is then performed whole
at its own address with its own data, or not at all, and a read issued before
the RAM reset reaches the pins may read any word, whose data is dropped.
Outside reset every block keeps its cycle behavior. A pulse on ``rst_n`` that
spans no rising clock edge, shorter than the minimum of every specification,
clears the logic but not the state on ``rst_n_ram``, and can leave the
decoder's load sequencer waiting until an abort.
