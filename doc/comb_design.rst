=======================================
hdo_comb soft-combining buffer: design
=======================================

1 Units
=======

The block is a fixed pipeline of five stages with one token a cycle at most.
A token is a beat, or a close token that ends a packet cut by a start of
frame. Every token passes every stage, whatever its operation, so the output
order equals the input order and the read-to-write distance is the same for
every beat. The pipeline never stalls. Backpressure on ``m_axis`` reaches
``s_axis_tready`` through a credit count instead.

The units are listed in the following table.

================  ==============================================  ==========================
Unit              Job                                             State it owns
================  ==============================================  ==========================
hdo_comb_ingest   Input register, frame tracking, admission       Input register, frame
                  (credits, bank phase, interlock, cut close),    state, credit count,
                  entry decision, tokens with bank and address    phase
hdo_comb_store    Two 256 x 34 banks behind the RAM wrapper,      RAM pin flops, banks
                  read and write issue, parity check and
                  generation
hdo_comb_merge    Eight lanes a cycle: decompress, combine,       Stage registers
                  output scaling, compress; events and commits
hdo_comb_ctrl     APB registers, quantizer table, entry file,     Entries, commit queue,
                  commit queue and release, counters, log, irq    counters, log
hdo_comb_egress   Output FIFO and ``m_axis``                      FIFO
hdo_comb_top      Wiring and the reset synchronizer               None
================  ==============================================  ==========================

The RAM wrapper, its simulation model, the reset synchronizer and the register
conventions are shared with the decoders. The wrapper maps a 256 x 34 array to
one fakeram7_256x34 macro.

2 Pipeline
==========

2.1 Stages
----------

The stages of a token are given in the following table. Stage s0 is the cycle
of acceptance, in which the token leaves the input register.

=====  ===========  =============================================================
Stage  Unit         Work
=====  ===========  =============================================================
s0     ingest       Admission checks and entry decision; the token and the read
                    request are formed combinationally from registered state
s1     store        Read issue: the bank's address and enable are driven from
                    flops loaded at the end of s0
s2     store,       Read data, parity check per half, decompression, combining
       merge        with clip to ±127
s3     merge        Output scaling, compression, parity generation; the output
                    beat is pushed into the FIFO at the end of s3
s4     store,       Write issue from flops loaded at the end of s3; the packet
       ctrl         of an end token commits
=====  ===========  =============================================================

The read-to-write distance D is 3 cycles (s1 to s4). The output beat of a token
accepted in cycle t is presented on ``m_axis`` in cycle t + 4 at the earliest,
which leaves two cycles of the 6-cycle latency target unused. The s_axis
transfer comes at least one cycle before acceptance, because every beat passes
the input register.

2.2 Bank phase
--------------

A free-running phase bit toggles every cycle from the end of reset. A token
that reads or writes memory for beat b is accepted only when phase + b is even.
Its bank is b mod 2, so bank 0 is read-issued in cycles of one phase and bank 1
in the other. Because D is odd, every write of a bank falls in a cycle of the
opposite phase to its reads, so a read never meets a write and no write waits.
With an even D, a bank's reads and writes would share a phase, and waiting on a
met write alone does not bound the loss: with D = 3 and no phase rule, packets
of NB = 3 behind one input gap settle at 3 beats in 5 cycles. Each phase slip,
after an input gap or a packet of odd NB, costs one input cycle.

Tokens that neither read nor write (PASS, the beats after a packet, beats
outside a frame, FINAL without a stored copy, close tokens) are accepted in any
phase.

2.3 Credits and FIFO depth
--------------------------

Ingest keeps a credit count, the free FIFO entries less the beats in s0 to s3.
A beat is accepted only with a credit, and a credit returns when a beat leaves
``m_axis``. A close token needs no credit. With ``m_axis_tready`` high, a beat
accepted in cycle t is pushed at the end of t + 3 and leaves in t + 4, so four
beats are in the loop and the credit returned by a pop is seen one cycle later.
One beat a cycle therefore needs a FIFO of at least 5 entries, and the FIFO
holds 8.

2.4 Packet tracking and commit
------------------------------

Ctrl keeps a commit queue of the packets in flight in admission order, each
with its process, operation, NB, entry decision and a release mark. A packet is
pushed when its SOF token is accepted. The token that ends a packet (its beat
NB − 1, a beat with TLAST, or a close token) carries the end flag and the frame
error, and the packet commits when that token is in s4. Every packet has at
least one token, and no packet can be admitted while another is open in its
frame, so at most five packets are in flight (one per stage), and the queue
holds 8.

The interlock uses a busy bit per process, set when a packet of the process is
pushed and cleared at the commit of the last such packet. The entry decision of
a COMBINE or FINAL is then taken from an entry that no packet in flight can
change. A release marks the youngest queued packet of its process, or the one
being pushed in the same cycle, and the commit of a marked packet leaves its
entry invalid. The commit of the queue head in the access cycle of a release is
applied first and is not marked. When no other packet of the process is queued
or being pushed, the release invalidates the entry at the end of the access
cycle, after that cycle's commit.

2.5 Reset
---------

The reset synchronizer gives two resets that are released at the same edge.
``rst_n_sync`` asserts at once, and it clears the valid flag of the input
register, the valid bits of the stages, ctrl and egress, so admission and the
ports stop in that cycle. ``rst_n_ram`` asserts at the second edge after
``rst_n`` falls and acts only at clock edges. It resets the bank pin flops and
the ingest and merge flops that reach their inputs through logic: the beat
kind and job of the input register, the packet state, the phase, the credits,
the write request of s3, a copy of the input register's valid flag that
stands in for it in the read request, and the entry file and busy bits of
ctrl, which the read request of a SOF beat looks up. Addresses and write data come from stage
registers without reset, and s3 takes a copy of the thresholds with its token,
because the table registers are cleared at once. The requests of the cycle in
which reset asserts therefore reach the pins whole at the next edge, and later
requests are empty, because the stages that feed them are in reset.

3 Budgets
=========

3.1 Latency
-----------

The latency from acceptance to presentation is 4 cycles (s0 to s3, then one
cycle through the FIFO register), against a target of 6.

3.2 Rate
--------

For COMBINE packets of distinct processes, every beat reads and writes memory.
Beat b must be accepted in a cycle of phase b mod 2. Packets of even NB end on
an odd beat, and the next packet's beat 0 falls in the following phase, so they
run at one beat a cycle. A packet of odd NB leaves the phase wrong for the next
packet, which loses one cycle, and an input gap loses at most one more.

3.3 Same process
----------------

A COMBINE that follows a packet of its own process is held until that packet
commits. When the earlier packet's last beat is accepted in cycle L, it commits
in L + 4, the busy bit is clear from L + 5, and the new SOF is accepted in
L + 5, or in L + 6 after a phase slip. When the COMBINE cuts the earlier
packet, L is the cycle of the close, which is accepted in the first cycle the
SOF is in the input register, and the same bounds hold. The target is L + 7
(D + 4).

3.4 Timing
----------

The longest paths are the admission decision in s0 (entry and busy lookup by
process, phase and credit check, into the pipeline enables and
``s_axis_tready``), and the s2 combine (RAM read data, parity, table lookup and
an add with clip). The sum d + v' reaches ±158 with a legal table, so it is
formed in 9 bits ahead of the clip. ``s_axis_tready`` is formed from registered state only.
