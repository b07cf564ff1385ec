==============================
Hondo-OSD microarchitecture
==============================

1 Units
=======

The decoder is a chain of eight units that pass a job token over valid/ready
handshakes. Each job takes one of two contexts, which alternate, and every data
bank exists once per context. A bank is written by its producing unit and read
by later units through the token's context bit. The units are listed in the
following table.

===========  ==================================================  =======================
Unit         Job                                                 State it owns
===========  ==================================================  =======================
hdo_ingest   Input stream, admission, job word, sign and         Symbol banks, held
             magnitude split, saturation count, frame checks     first beat
hdo_rank     Stable counting sort, four symbols a cycle          Permutation and rank
                                                                 banks
hdo_gje      Working array, one column a cycle                   Working array, pivots
hdo_reenc    Base codeword, window snapshot, MRB mask            Window banks
hdo_cand     Pattern fetch, four candidate lanes                 Issue state
hdo_metric   Discrepancy trees, best and runner-up               Running best
hdo_stop     BGWG and GMD tests, ECC event filter, results       Stop pipeline
hdo_ctrl     Registers, memories, admission, abort, results      Job table, RAMs, FIFO
===========  ==================================================  =======================

hdo_ctrl is split into hdo_ctrl_regs (APB registers and interrupt), hdo_ctrl_mem
(RAM wrappers, SECDED, APB arbitration, working-array load), hdo_ctrl_seq
(admission, job table, abort, result credit) and hdo_ctrl_result (formatter,
FIFO and serializer). Shared types are in hdo_pkg. RAMs sit behind hdo_ram_sp and
the reset synchronizer behind hdo_reset_sync.

2 Internal interfaces
=====================

2.1 Handshakes
--------------

Tokens move from ingest to rank, rank to reduction, reduction to re-encoding
and re-encoding to candidate generation on valid/ready pairs. A token is held
stable while valid is high and not accepted. Candidate generation, metric and
stop form a valid-only pipeline with no backpressure, because candidate
generation starts a job only when the result FIFO has a place reserved for
it (``ctrl_cand_credit``).

2.2 Banks
---------

Symbol banks (hard decision and 5-bit magnitude per position) are written by
hdo_ingest while a frame arrives, with positions at and above n cleared. The
permutation bank (rank to position) and the rank bank (position to rank) are
written by hdo_rank. Window banks (24 rows, base codeword) and the MRB mask are
written by hdo_reenc. A bank of context c is stable from the moment its token
leaves the writing unit until the job's result is committed, because the next
job of context c is admitted only after that.

2.3 Admission and load
----------------------

hdo_ctrl drives ``ctrl_ingest_admit_ok`` from registered state, so hdo_ingest
admits at most one first beat every two cycles. On admission hdo_ingest pulses
``ingest_ctrl_admit`` with the new token. Unless the token carries a
configuration error, hdo_ctrl pulses ``ctrl_gje_load_start``, which clears the
working array, and then writes rows 0 to k−1 with bits at and above n cleared.
For every admitted job it pulses ``ctrl_gje_load_done`` exactly once, in
admission order, with CAUSE_CODE_MEM when a row was uncorrectable. hdo_gje
accepts a token from hdo_rank only after the matching load is done.

The admission rule leaves at most one job between admission and the start of
reprocessing, so the working array has one owner at a time. hdo_reenc reads the
array and pivot list after it accepts a token and before it offers the token to
hdo_cand.

2.4 Pattern reads
-----------------

hdo_cand requests one pattern word a cycle with ``cand_ctrl_pat_req`` and the
word address. ``ctrl_cand_pat_gnt`` is driven from registered state. A granted
request returns the four corrected patterns and their ECC flags with
``ctrl_cand_pat_valid`` exactly PAT_RD_LATENCY cycles later.

2.5 Reprocessing stream
-----------------------

hdo_cand sends one beat per group of four patterns, tagged with the token and
the pattern number of lane 0, and a beat with ``last`` set ends every job. A
job that carries an error produces only that last beat. Each valid lane carries
its 24-bit mask (bits at and above W already cleared), its weight w, its ECC
flags and its candidate codeword. Beside the beat, hdo_stop alone gets the
first rank of each lane's tail T, n − max(d − w, 0), which hdo_cand forms from
the weight in its last stage. ``stop_cand_halt`` names a context whose search
has ended (certified or uncorrectable pattern). hdo_cand then stops issuing for
it and sends its last beat. hdo_cand acts on a halt only while it is issuing
the named context, so a halt that arrives after the job's last beat has left is
ignored, and every job sends exactly one last beat. Jobs follow one another
in the stream and never interleave, so hdo_stop ignores every beat from the
lane that ended a job up to and including that job's last beat.

The candidate codeword is read only by the first stage of hdo_metric and of
hdo_stop, which both take the beat from hdo_cand in the same cycle. From there
on a lane is carried by its mask, its weight, its ECC flags and the values
formed from the codeword, never by the codeword itself.

hdo_metric scores each valid lane, compares in pattern order and attaches, for
each lane, whether it is a new best and the runner-up as of that lane. A lane
with an uncorrectable pattern, and every later lane of the job, is not scored.
Its running state holds the best metric, runner-up, pattern number and the
best pattern's mask. On the last beat it adds this final state.

hdo_ingest forms M, the sum, and A, the largest, of the clipped 5-bit
magnitudes at positions below n, from the values written to the symbol bank,
and the token carries both from there on. hdo_stop tests GMD as
A·(n − d) + 2λ < M on 14-bit values, so no term can wrap.

hdo_stop forms each lane's stop terms from the beat while the discrepancy
trees of hdo_metric run. They are the BGWG position test (some position
outside the MRB and outside T where the codeword differs from hd and m > 0)
and the tail sum (the sum of f over T where the codeword agrees with hd), with
T taken from the lane's own weight. Whether a lane will be a new best is not
known yet, so the terms are formed for every valid lane and delayed to meet the
lane's compare record from hdo_metric. The position test and the GMD room
M − A·(n − d) travel beside the tail trees in a delay line (hdo_delay), and a
second delay of one stage holds the full term record while it waits. hdo_stop
then tests every new best in pattern order, filters ECC events by the rule of
the interface specification (section 9.2), and emits exactly one result per
job in order.

The result carries the mask of its pattern, and its codeword is rebuilt once,
in the last stage of hdo_stop, as the base codeword of the job's context XORed
with the window rows of that context named by the mask. The rebuild uses the
codeword module of the lanes of hdo_cand (hdo_cand_codeword) with its own read
port on the window and base banks, so it never waits for hdo_cand, and it uses
only mask bits below W. Both banks of a context stay unchanged until the
job's result is committed, because the next job of that context is admitted
only after the commit (section 2.2). Only a decoded result is rebuilt. A
result with an error cause, a pattern-memory error included, leaves with an
all-zero codeword, because the base bank of a failed job is not cleared.

The halt leaves in the cycle after the verdict, one cycle before its result.
The ECC events committed with the verdict pass the rebuild stage beside the
result, so they leave together, and a flush in that stage drops both, like
every other beat in flight.

The timing of one beat through both units, counted from the cycle in which it
leaves hdo_cand, is given in the following table.

=====  ============================================  ==========================================
Cycle  hdo_metric                                    hdo_stop
=====  ============================================  ==========================================
1      Mask and first adder stage of λ               Bank read (hd, f, rank, MRB), tail
                                                     membership, position test in groups of
                                                     eight positions
2      Second adder stage                            Position test completed, first adder
                                                     stage of tail sum
3      Third adder stage, λ per lane                 Second adder stage
4      Order within the group                        Third adder stage, tail sum per lane
5      Running best, compare record out              Terms wait for the compare record
6                                                    BGWG and GMD test per lane
7                                                    First ending lane, verdict, halt, ECC
                                                     commit, result fields
8                                                    Codeword rebuild, result and ECC events
                                                     out
=====  ============================================  ==========================================

2.6 Flush
---------

``ctrl_all_flush`` is a one-cycle pulse on abort. Every unit drops its jobs and
returns to idle. hdo_ingest discards the rest of a partly received frame
through its TLAST and keeps a held first beat. hdo_ctrl then returns the
aborted results itself from its job table.

3 Reset
=======

hdo_reset_sync gives two resets. ``rst_n_ram`` is ``rst_n`` passed through two
flops in both directions, so it falls two edges after ``rst_n`` falls and rises
two edges after ``rst_n`` rises. ``rst_n_sync`` asserts asynchronously and is
released from the first of those flops, so it rises at the same edge as
``rst_n_ram``. ``rst_n_sync`` resets all control state except the request
state that drives the RAMs, which ``rst_n_ram`` resets synchronously.

The flops on the RAM pins are reset synchronously from ``rst_n_ram``. Every
flop whose output reaches their inputs through logic alone is either reset in
the same way or holds data and has no reset, so neither a pin nor a pin flop
input moves between clock edges when ``rst_n`` falls. The request state is of
the first kind: the port takes of hdo_ctrl_mem, the state, slot and row of its
load sequencer, and the pattern read request of hdo_cand. The write flag,
address and data of a register access are held in data registers, loaded with
the request at least one edge before the access takes its port. A write that
is being taken when ``rst_n`` falls is therefore performed whole, at its own
address and with its own data, or not at all. Reads issued in the two cycles
before ``rst_n_ram`` falls may read any word, and their data is dropped because
the logic that takes it is already in reset.

4 Pipeline
==========

The latency of each unit is given in the following table for a (128,64) job.
The front end (ranking, reduction and re-encoding) of one job runs while the
previous job is searched, so the frame rate is set by the search at 256 cycles
for 1,024 patterns plus a few cycles between jobs.

============  ====================================  ===========================
Unit          Latency                               (128,64), full table
============  ====================================  ===========================
hdo_rank      2·ceil(n/4) + 7 cycles                71 cycles
hdo_gje       Columns processed + 6 cycles          At most 134 cycles
hdo_reenc     36 cycles at k = 64                   36 cycles
hdo_cand      One word a cycle, reads 3 cycles      256 cycles of issue
hdo_metric    5 cycles                              5 cycles
hdo_stop      3 cycles after hdo_metric              3 cycles
============  ====================================  ===========================

APB takes a memory port at most once in 16 cycles while the decoder reads it,
which stretches a search of 1,024 patterns to at most 274 cycles.

hdo_rank counts four symbols a cycle into 32 bins, turns the counts into
exclusive suffix sums in three steps, and then places four symbols a cycle at
the start of their level. Each bin takes its next value through one-hot selects
that come straight from flops (the count select and one select per suffix-sum
step), so no decoded state reaches the 256 bin multiplexers. The bins load zero
whenever no select is set, which clears them between jobs, and a held flag
keeps the finished sums in the first placement cycle.

hdo_gje issues one column a cycle in rank order through the five stages in the
following table. A job ends when k pivots are found or n columns have
retired.

=====  ==============================================================
Stage  Work
=====  ==============================================================
1      Column number from the permutation bank
2      One-hot column select
3      Column extract from the working array
4      Correction for the two older pivots in flight
5      Search for the first unmasked set bit, pivot row and row mask
=====  ==============================================================

A pivot found in stage 5 is XORed into the array one cycle later, so a column
meets up to three pivots that the array did not hold when the column was
extracted. Stage 4 applies the older two. The newest one lands too late for
that, so stage 5 searches both values of the column's bit in that pivot's row
and lets the bit select the result. The loop keeps its own copy of the newest
pivot row, zero when no pivot was found, so the late bit waits neither for the
valid bit nor for the fan-out to the array. The token, the column count and
the loop state are loaded in every idle cycle, and only the flops that start a
job depend on the token's valid.
