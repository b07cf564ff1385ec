==============================
hdo_grand design description
==============================

1 Design
========

hdo_grand is built as a front end that ranks and gathers one frame while a
search unit works on the older frame. Every frame passes four phases. Ingest
splits sign from magnitude and counts the ranking histogram as the beats
arrive. Ranking forms the level offsets and then places eight positions a
cycle. Gather reads the slot's columns in step with placement, checks them,
forms s0 and keeps the columns of ranks 1 to min(n, 127) in a bank indexed by
rank. The search walks the heads in order, one a cycle, and tests all 256
tails of each head in the same pipeline beat.

The units are listed in the following table.

===================  ===================================================  ==========================
Unit                 Job                                                  State it owns
===================  ===================================================  ==========================
hdo_grand_ingest     Stream input, job word, sign and magnitude split,    Two symbol banks
                     saturated count, frame and configuration checks,
                     histogram beats
hdo_grand_rank       Histogram, level offsets, placement of 8 positions   Histogram and offsets
                     a cycle, row reads of the column memory
hdo_grand_gather     SECDED check, masking of positions ≥ n, s0, column   Two column banks,
                     and permutation banks by rank, ECC events            syndromes, permutations
hdo_grand_search     Head enumeration, head syndromes, 256-way tail       Enumerator, best record
                     test, best guess
hdo_grand_ctrl       APB4 registers, column memory, admission, abort,     Job table, RAM, result
                     error log, interrupt, codeword rebuild, result       FIFO
                     FIFO and stream
hdo_grand_top        Wiring and bound checkers                            None
===================  ===================================================  ==========================

The control unit is split into a register file (hdo_grand_ctrl_regs), the
column memory (hdo_grand_ctrl_mem), a sequencer (hdo_grand_ctrl_seq) and a
result file (hdo_grand_ctrl_result). The reset synchronizer, the RAM wrapper
and its model, the SECDED codec and the delay line are the decoder's leaf
modules, shared unchanged. The RAM wrapper maps the 64 x 312-bit column memory
onto two 64 x 256-bit macros of the PDK. The sizes that follow from NMAX and
the fixed dimensions (the ranks of a bank, the rows and beats of a frame, the
slot count and the widths derived from them) are defined once, in
hdo_grand_pkg.

The ranking unit of this block is its own module, built on the design of the
decoder's ranking unit. A shared unit would need a histogram source, a lane
count, an order and a memory read port that the decoder does not have, and
each would be a parameter branch inside a unit whose proofs and timing are
closed, so the two are kept apart.

2 Tokens and banks
==================

A job travels from unit to unit as a token (grand_token_t in hdo_grand_pkg)
with its context, job word, slot parameters, saturation limit, saturated count
and error cause. A job that already has a cause passes the later units without
work and still returns one result in job order. The context alternates at
every admission, and a job is admitted only when fewer than two are in flight,
so the context of a new job is free: its previous job has committed its
result.

The banks of a context are written by one unit and read later by others, as
given in the following table.

=================  ===============  ===============================  ==============================
Bank               Writer           Readers                          Held until
=================  ===============  ===============================  ==============================
Hard decisions     Ingest           Gather (s0), result (rebuild)    Next admission of the context
Magnitudes         Ingest           Ranking (placement)              Next admission of the context
Columns by rank    Gather           Search                           Next gather of the context
s0                 Gather           Search                           Next gather of the context
Permutation        Gather           Result (rebuild)                 Next gather of the context
=================  ===============  ===============================  ==============================

Gather clears s0 and every column and permutation entry of the context in the
cycle after it takes a job with rows, and then writes the entries of ranks up
to min(n, 127), so nothing of an older job of the context remains. A job with a
configuration error leaves the banks alone.

3 Front end
===========

The front end is one job at a time. Ingest presents the eight magnitudes of
every in-frame beat to the ranking unit, which adds them to 32 level counts
while the frame arrives. When the token arrives the offsets are formed: level b
starts at n minus the number of positions at level b or above. On a whole frame
this is the number of positions below level b. A frame cut short by a length
error has fewer counted positions than n, and its positions that never arrived
read magnitude 0 from the cleared bank, so this form still gives every position
a distinct rank below n and no bank entry is written twice. Placement then reads
eight magnitudes a cycle from the symbol bank and gives each position the
offset of its level plus the number of earlier positions of the same level,
updating the offsets as it goes, so positions of equal magnitude keep their
order.

Placement and gather run in lockstep. When ranking takes a token it claims the
column memory, and the memory starts no APB access while the claim is held. An
APB access that has already started, a read-modify-write among them, is
finished first, and the memory signals ready once the port is free. Only then
does ranking request rows 0 to ceil(n/8) − 1 on consecutive cycles, and
each row arrives at gather exactly two cycles later, in the same cycle as the
ranks of its eight positions. Gather checks the eight columns, masks positions
at or above n, XORs the columns with hd = 1 into s0 and writes the columns and
positions of ranks up to min(n, 127) into the context's banks, eight writes a
cycle. After the last row the token goes to the search with the code-memory
cause when a column was uncorrectable.

4 Search
========

4.1 Head enumeration
--------------------

The enumerator holds the parts a_1 > a_2 > … > a_d of the current head and
emits one head a cycle in head order: by weight, then lexicographically.
Within a weight w the successor is found for every level l in parallel. Let
rem = w − (a_1 + … + a_(l−1)) be what level l and the levels below it hold, and
cap the largest value level l may take: a_(l−1) − 1, or min(n, LIM) on the top
level. The new value of level l is the least a > a_l among a = rem (when
a_l < rem ≤ cap, the head ends at level l) and, for j = 1 to 8 further parts,
a = max(a_l + 1, ceil((rem + j(j+1)/2)/(j + 1))) with
a ≤ min(cap, rem − 9j − j(j−1)/2). The first bound makes j distinct parts
below a able to hold rem − a, and the second leaves room for j parts of at
least 9. The divisions are by the constants 2 to 9 of a 7-bit value and are
held as constant tables. The deepest level that can grow wins, and the levels
below it are refilled with the minimal completion of rem − a, the
lexicographically smallest set of distinct parts from 9 up with that sum. The minimal completion depends on the
sum alone, so it is a constant table over 0 to 127. When no level can grow, the
next weight starts at its minimal completion, and a weight whose minimal
completion has a part above min(n, LIM) has no head.

The weight-major order matters for speed. A walk that is lexicographic over
all weights reaches head (18) only after 314 heads at LIM = 64, while the
weight-major walk reaches it after 10.

4.2 Head syndromes and tails
----------------------------

The head syndrome is s0 XOR the bank columns of its parts. Each level has its
own read port, and a part on level l is at most (127 − l(l−1)/2)/l, so the
deeper levels read only a short range of the bank. The XOR tree is pipelined
after the enumerator and holds no loop.

Once per job the search forms the 16 syndromes L_u of the subsets of ranks 1 to
4 and the 16 syndromes U_v of the subsets of ranks 5 to 8. For a head syndrome
s the guess (head, t) with t = u + 16v matches when s XOR U_v equals L_u, so the
256 tails are 256 compares of r bits. The tails are wired in the order of
(w(t), t), so the first hit of a priority encoder is the head's best tail, and
the limit test W + w(t) ≤ LIM is a prefix of that order.

4.3 Best guess and bound
------------------------

The head's best replaces the job's best only when its LW is strictly lower.
Heads arrive in head order, so a tie keeps the earlier head. The enumerator
stops when the next weight exceeds b = min(LIM, LWbest − 1).

b reaches the enumerator some cycles after the match that lowered it, so a few
heads beyond the final bound can still be emitted. Such a head has a weight of
at least LWbest, and every guess under it has LW ≥ W ≥ LWbest, so it cannot
replace the best, which needs a strictly lower LW. The lag therefore changes
the search time by a few cycles and never the result.

The search ends when the enumerator has no head left within the bound and the
pipeline is empty. The record holds the best head's parts, its tail index, LW
and HW. When nothing matched, and for a job that arrives with an error cause
and is not searched, every field of the guess is zero.

4.4 Search interface
--------------------

The search takes a token when it has no job of its own, and the record of a job
waits in an output register until the result unit takes it, so a second job
can be taken while a record waits. The column bank and s0 of a context must hold
still from the token until its record has been taken, which the admission rule
ensures. An abort clears the search in the cycle it takes effect: a token
offered in that cycle is not taken, no record is produced for a job inside, and
a waiting record is dropped, because the sequencer makes the aborted result.
The search takes no token in reset or in the first cycle after it.

The search spends one cycle on every head it emits. The enumerator goes from
the empty head straight to weight 9, so weights 1 to 8 cost nothing, but a
weight from 9 up that has no head below the top of the cap (a few when
min(n, LIM) is below 127) costs one cycle, and the enumerator stops at the
heaviest head that the cap allows. After the last head the record follows 8
cycles later, and a matched bound stops the enumerator about 7 heads after the
match, which is the lag of section 4.3.

5 Results
=========

The result file takes a record only when the result FIFO has room for a whole
result. It rebuilds the codeword from the hard decisions and the positions of
the guess's ranks, at most nine head parts and eight tail ranks, as a pipelined
OR of one-hot masks XORed into hd, and commits the status word and the
codeword beats. Error and aborted results are a status word alone.

6 Timing
========

The block runs at 600 MHz on the ASAP7 slow corner. The only one-cycle loop of
the search is the enumerator's successor. Each level holds in flops whether it
can grow, which move it would take and every table entry that the move needs,
all worked out a cycle ahead from registered values, and the start state of
the next weight is held the same way. The loop is then a pick of the deepest
level that can grow and one AND-OR select of the prepared next states, with no
table lookup after the pick. The cost is area, because the prepared entries
of every level are flops, and the search holds about half of the block's
cells. Every other stage
of the search, the 256 compares and the priority encoder included, is
pipelined. The histogram adds per-level increments formed from lane matches,
and the prefix sum takes at most two adders a cycle, as in the decoder's
ranking unit.

Synthesis keeps the enumerator as a module of its own, with the ports of the
text, built in place with the timing of the whole block. Its constant tables,
read at many places, make a flat reference of the whole block too large for
one equivalence proof, so the proof takes the enumerator apart. The block is
built at high effort, which keeps its slack with ideal clocks positive.

7 Latency budget
================

The budget at n = 256, from the later of the last input beat and the end of the
older job's search to the last result beat, is given in the following table.
The cycle counts of each unit are measured by ``make test`` and given in the
README.

==========================================  ===================
Step                                        Cycles
==========================================  ===================
Last beat to the token at ranking           about 4
Prefix sum, claim and first read            about 4
Placement and gather of 32 rows             32 + about 4
Search                                      H + about 12
Rebuild and commit                          about 6
Five result beats                           5
Total                                       about 67 + H
==========================================  ===================

The target is 200 + H, which leaves room for an older result ahead in the FIFO.

8 Reset
=======

Every unit takes the reset of hdo_grand_top through its synchronizer,
asserted asynchronously and released on a clock edge. The reset sets every
state, valid, counter, pointer, flag and bound, every lane enable, and the job
fields that steer a unit (the context and slot selects, n, the cap, LIM and the
last row), so that no decision rests on a power-up value. The enumerator's
weight, head flag and prepared start flags and the search's best flag and bound
are among them.

The column memory's pins must not move between clock edges, and neither may
any flop that reaches a pin flop through logic alone. The control flops among
them are reset synchronously from the synchronizer's RAM reset (rst_n_ram),
which falls two edges after ``rst_n`` and rises with the synchronized reset.
They are the pin flops, the access state and kind of hdo_grand_ctrl_mem, and
the memory claim and row-read valid of hdo_grand_rank. The others hold data
and have no reset: the row, lane and data of an access and the row-read slot
and row. The other seven columns of a write come from the RAM output, which
changes only at the edge of a read. An access under way when ``rst_n`` falls
runs on until rst_n_ram arrives, so a write that reaches the pins in that time
is performed whole. Row reads issued then are dropped, because the units that
take their data are in reset.

A register that holds only the payload of a valid or a state, or a table
entry that a job loads, has no reset. It is loaded in the cycle in which its
valid or state is set and read only while that holds, so its power-up value
is never seen. These registers are listed in the following table.

=====================  ============================================  =====================
Unit                   Registers without reset                       Read only while
=====================  ============================================  =====================
hdo_grand_ingest       Held beat and job word, token of the frame,   hold_valid,
                       beat index, data and tokens of stages 1 and   frame_open and the
                       2, output token, symbol banks                 stage valids, the
                                                                     job of the context
hdo_grand_rank         Output token, rows, magnitudes, levels,       out_valid and the
                       earlier-lane counts and ranks of stages 1 to  stage valids, the
                       3, row-read slot, bin increments, level       counting of a job
                       counts
hdo_grand_gather       Job token, r mask, data of stages 1 and 2,    A job in gather and
                       column, s0 and permutation banks              the stage valids,
                                                                     the job of the
                                                                     context
hdo_grand_search       Job token, tail syndromes, data of stages 1   job_active and the
                       to 6, best parts and tail, output record      stage valids,
                                                                     best_found, out_valid
hdo_grand_search_enum  Level records and their copies, prepared      running
                       table entry of the next weight
hdo_grand_ctrl_seq     Job table                                     A job in the table
hdo_grand_ctrl_mem     Row, lane and data of an access, read column  An access
hdo_grand_ctrl_result  Data of the rebuild stages, FIFO entries      The stage valids and
                                                                     the FIFO count
=====================  ============================================  =====================

The symbol banks are cleared at each admission and the column banks when
gather takes a job with rows (section 2), ahead of every read. The
enumerator's records load only on start or while it runs, and both are low
while the search is in reset, so they keep their power-up value through a
reset.
