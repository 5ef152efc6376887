=================================
Coonoor-INR Design Description
=================================

.. sectnum::

Structure
=========

The engine is split into the units listed in the following table. Every unit
is one module with its own submodules, and inr_top connects them by name.

================  =====  ==================================================================
Unit              Count  Role
================  =====  ==================================================================
inr_ingress       4      Header parse and checks, payload queue, realignment, widening
inr_xbar          1      4x4 beat crossbar into the banks
inr_bank          4      Accumulator memory, SECDED, read-modify-write pipeline
inr_alu           4      32-lane merge and its narrowing flags, beside each bank
inr_egress        1      Send contexts, cut-through, read-back, narrowing, control packets
inr_ctx           1      Front of the event pipeline and the group context table
inr_slot          1      Free list, generations, slot return, owner lookup
inr_track         1      Slot track table, decisions and outputs of the pipeline
inr_retx          1      Slot and group deadline wheels
inr_fault         1      Fault queue, counters and interrupt
inr_csr           1      AXI4-Lite register file and group commands
================  =====  ==================================================================

All RAMs are instances of ``inr_ram_1r1w``, a two-port wrapper with a
registered read. Its rule is the same whether it is built from flops or from
register-file macros: the read data is defined only in the cycle after a read,
and a read of the address written in the same cycle returns undefined data.
The macros' Liberty views state nothing stronger, so the project's models of
the macros return unknown data in both cases (fresh random bits under
Verilator). A unit that reads a word while it may be written takes the new
value through a bypass of its own, and a unit that needs read data for longer
than one cycle keeps it in a register. Flop FIFOs are instances of
``inr_fifo``, except the fault queue, which takes a push into a full queue in
the cycle of a pop, the send-done queue, which takes two pushes in one cycle,
and the egress output queue (``inr_shift_queue``). The event pipeline's
sources and a bank's held beat wait in one-entry skid buffers (``inr_skid``),
and the fault unit's ingress records in two-entry buffers of its own, so that
no ready of those units follows a valid of the same cycle. Types shared by
units are in ``inr_pkg``. Each unit that needs types of its own has a package
beside it (``inr_alu_pkg``, ``inr_bank_pkg``, ``inr_ingress_pkg``,
``inr_egress_pkg``, ``inr_pipe_pkg``, ``inr_retx_pkg``, ``inr_track_pkg``).

Element Stream
==============

Payload moves from the ingress to the banks as a Tydi stream of 32 lanes of 32
bits with two dimensions. The fields of a transfer (``beat_t``) are listed in
the following table.

=============  ==========================================================
Field          Meaning
=============  ==========================================================
data           32 lanes. Lane l of beat j holds element 32j + l
strb           Low for an empty transfer, which the bank drops
stai, endi     First and last valid lane. stai is always 0
last[0]        Closes the packet
last[1]        Closes the operation. The ingress sets both bits on the
               beat of the last element
slot, gen      Accumulator slot and its generation
beat           Beat index within the slot, 0 to 31
op, is_int     Operator and accumulation type
dtype          Group's type, in which a final word's narrowing flags are
               computed
store          Overwrite (RESULT) instead of merge
child_count    Number of children whose merges make a word final
poison         Padding of a truncated packet
=============  ==========================================================

The header stream is the parent of this stream. An ingress hands a header to
the event pipeline before any of its payload moves on, and it never holds a
header back to wait for payload. A header-only packet makes no transfer, so
the ingress never sends an empty one.

Ingress
=======

Each ingress checks the header of the first beat in two stages. The first
computes the CRC-32C over 224 bits and the field range compares, and the
second compares the CRC and picks the first failing check. The header reaches
the event pipeline about four cycles after the first beat's handshake.
Meanwhile the payload is realigned and kept in a payload queue of 32 entries
of 128 bytes, held in two 16-entry RAMs for even and odd entries so that the
last beat of a packet can close two entries in one cycle. The queue covers
the decision latency, the header arbitration and crossbar waits, which come
to about 20 cycles, and holds one full FP32 operation.

The pipeline returns exactly one decision per header, in order. The release
stage then stamps each beat with slot, generation and child count, or drops
the packet. A BF16 or FP16 queue entry makes two internal beats and an FP8
entry four, so the ingress back-pressures narrow sources. Widening is exact
and one stage deep. A narrow NaN becomes a quiet FP32 NaN with the same sign
and its payload at the top of the fraction.

TREADY is registered. It is high once the initialization sweep is done, while
at least two queue entries are free and, at the start of a packet, a
descriptor is free. Descriptors, decisions and the header queue are eight
deep, the fault-record queue four and the truncation-event queue two. The
header and fault-record queues are placed in ``inr_ingress_parse`` behind its
output registers, and ``inr_ingress`` only connects the parse, realignment and
release stages.

An entry is written to its payload queue RAM one cycle after its beat reaches
the realignment stage, and it is counted, and so can be read, from the cycle
after that write. The entry credits keep every write off the entries still
queued, so a read never meets a write of its own row and no bypass is needed.
The release uses read data only in the cycle after the read, and an entry
that makes several internal beats is read once for each. The assertions
a_read_row_not_written and a_read_data_fresh check the two rules.

The release keeps a copy of the queue level and of the last and truncation
flags of every entry, built from the same write plans and counted with the
queue's own timing. Its read, pop and descriptor-free outputs are decided from
this copy and so start from flops. Of the queue head, which reaches the release
late in the cycle, only the missing-quarter flags are used, and they go to a
register. The assertion a_head_in_step compares the copy with the queue head in
every cycle.

Crossbar
========

The crossbar keeps one queue of two beats per ingress and a two-entry output
queue per bank, for about two cycles of latency. The bank of a beat is
computed as it enters the queue and is stored beside it. Each bank grants one
ingress per cycle, round robin from the ingress after the last winner, and
the granted head leaves its queue. A head that waits for a busy bank blocks
the beats behind it.

The beat is split into five slices of 214 bits (``inr_xbar_slice``), and
inr_xbar only wires them together. Each slice holds its own copy of the
queue pointers and arbiters and computes the bank from the slot and beat
fields, which every slice receives, so no select signal leaves a slice. The
copies stay in lockstep because they see the same valid, ready, slot and
beat inputs. The handshake outputs of inr_xbar are taken from slice 0, and
the assertions a_ready_lockstep and a_valid_lockstep compare every other
slice with it. A slice has 1,786 port bits, against 8,578 for the whole
crossbar, and is laid out alone.

The throughput was measured in the crossbar bench, with four ingresses
sending 32-beat operations of random slots and the banks always ready. The
figures are listed in the following table (make test BENCH=xbar).

=======================================  ===================
Traffic                                  Throughput
=======================================  ===================
Four children of a slot in lockstep      3.656 beats/cycle
Random start offsets                     3.737 beats/cycle
=======================================  ===================

Both clear the 2.72 beats per cycle that the throughput target needs. One
queue per (ingress, bank) pair reached 3.859 and 3.875 beats per cycle in the
same bench, about 5% more, for four times the queue registers, and was
dropped. A slice synthesizes to 22,538 cells, with 470.1 ps of setup slack
at the slow corner before placement (make synth UNIT=inr_xbar_slice).

Bank
====

Word layout
-----------

A bank holds NUM_SLOTS times 8 words at address {slot, beat[4:2]}, because
beat j of slot s lives in bank (j + s) mod 4. A word is 1,172 bits, laid out
as listed in the following table.

==============  ===========  ==============================================
Bits            Field        Code
==============  ===========  ==============================================
72p to 72p+63   Lane pair p  Data of lanes 2p and 2p + 1
72p+64 to +71   Check p      Hsiao (72,64) over pair p
1152 to 1165    Metadata     Merge count (7), flags (4), poison, final, stored
1166 to 1171    Check        Hsiao (20,14) over the metadata
==============  ===========  ==============================================

The Hsiao columns of the data bits are the odd-weight vectors of weight three
or more, in order of weight and then value. The check bits take the unit
columns.

The words are placed in a grid of 32 rows by 19 columns of 128x64 macros.
Word w = {slot, beat[4:2]} is line w mod 128 of macro row w / 128, and bit b
of the word is bit b mod 64 of macro column b / 64. The upper 44 bits of the
last column are pad.

Beat-valid bits (one flop per word) and the generation of every slot are kept
in flops. A free clears the slot's eight valid bits in each bank and loads
the new generation one cycle after ``i_free``. A merge into a word whose
valid bit is clear takes the operator's identity, count 0 and no flags. A
read-back of such a word returns zero data, count 0 and no flags, because a
read-back request carries no operator.

The flags field holds the OR of the exception flags of every merge into the
word. The merge whose count reaches the child count, and so makes the word
final, also adds the flags of narrowing its result to the beat's type
(``dtype``) over lanes 0 to ``endi``. The final-beat event and every
read-back therefore carry the complete flags of a root multicast, and the
egress only ORs them. A store writes flags 0, because a result multicast
carries the flags of the RESULT from the track entry.

Pipeline
--------

The stages of the read-modify-write pipeline are listed in the following
table.

=====  ===================  =======================================================
Stage  Name                 Work
=====  ===================  =======================================================
0      Port                 Handshake, beat buffer write, port register
1      Compare              Generation check at entry, and word address and
                            generation against the beat in stage 2, the ops in
                            stages 3 to 11 and the collision queue
2      Priority             Youngest match, drop of a stale or empty beat, queue or
                            issue
3      Issue                RAM read, none for a forwarded op or a store
4      Macro output         Registered read data
5      Syndrome             SECDED syndromes of 16 pairs and the metadata
6      Correct              Correction, identity for clear words, ALU operands
7-11   ALU                  Five stages in inr_alu
12     ALU output           New metadata from the ALU output registers
13     Write                Narrowing flags from inr_alu, encode, write, poison
                            report
14     Event                Final-beat event of the word written
=====  ===================  =======================================================

The cycle figures of a merge in this section count from its handshake, or,
for a beat that a read-back held in the port register, from the cycle in
which it leaves that register.
A merge with nothing ahead of it writes its word 13 cycles after its handshake
and raises its final-beat event 14 cycles after it. The generation check for
the write is made as the op enters stage 13, against every free up to the one
that takes effect on the write cycle, and its result is registered. An op is
therefore dropped, and counted in STALE_BEATS, when ``i_free`` of its slot is
asserted at least one cycle before its write. The bank's error counts reach
the fault counters one cycle after the write. A stale count leaves one cycle
after its drop, at entry or at the write, and waits in a backlog when two
drops meet in a cycle. A beat that matches an op in flight issues exactly one
ALU pass behind its predecessor, taking the predecessor's result from the ALU
output instead of the RAM. It waits for that cycle in the collision queue (16
entries of control, with the beat data in a 24-entry RAM), or issues from the
priority stage if the cycle has come. If it reaches the priority stage too
late, or loses its cycle there to a read-back or a merge turn, it reads the
word again once the predecessor has written. The forward path runs from the
ALU output registers into the ALU's first stage without a register of its
own, because one more cycle would stretch a word's merge loop to six cycles
and break the lockstep rate. The choice between ``acc_r`` and the ALU's
result registers is therefore made inside ``inr_alu``, and the bank sends
only the flag of a forwarded merge (``o_alu_forward_next``), one cycle ahead
of the merge, so the forward path stays inside the ALU.

The new metadata of a word is formed from the ALU output registers and
loaded into the write stage. ``inr_alu`` registers the narrowing flags of its
result, so they arrive one cycle after the result, while the op is in the
write stage. There they are ORed into the metadata ahead of the encoder if
the op is the merge that made its word final (``write_narrow_r``). A
colliding successor forwarded from the ALU output is then one stage past the
ALU input, and its record takes the same flags there (``forward_narrow_r``),
so the forward path carries no flag logic. No path runs from the ALU lanes
through the flag OR into a bank register in one cycle. The assertions
a_write_narrow and a_forward_narrow check that the flags are taken only for
the merge in the write stage and for a forwarded successor of the same word.

Each beat takes the lowest free entry of the beat buffer at its handshake.
The entry for the next beat is found a cycle ahead from the registered free
map, once with the entry that the port may take and once without it, and the
handshake selects one of the two. The valid input from the crossbar
therefore reaches the allocation through the handshake and a 2:1 multiplexer
alone.

The port takes a beat while the collision queue has room and the one-entry
port register (``inr_skid``) is empty, so ``o_beat_ready`` depends on flops
and the reset alone. A beat taken in a cycle that takes a read-back is
written to the beat buffer at once, and its record waits in the port
register until the next cycle without a read-back. The port refuses beats
while the register is full. Room cannot shrink while no beat enters, so a
held beat always has room (assertion a_held_room), and the queue, both entry
stages and the port register together hold at most 16 beats. Without
read-backs the register stays empty and adds no cycle.

The poison output is driven by registers of its own, loaded as an op enters
the write stage, and changes in the write cycle. The final-beat event waits
for the narrowing flags and leaves one cycle after the write. Its slot,
generation and beat are a second rank behind the poison registers. Its flags,
poison and data are read from ``ram_bypass_word_r``, which holds the word
written in the previous cycle, so the event needs no register of its own over
the 1,024 data bits (assertion a_final_fields). The slot bits of the
write-stage record load only the RAM write address and the compare that puts
a read-back at the issue stage in shadow. An ``i_free`` asserted in the write
cycle drops neither the write nor the event.

The bank bench drives the lockstep pattern, four beats per word on
consecutive cycles, at full rate. It measured 512 beats in 512 cycles (make
test BENCH=bank). The second, third and fourth beats of a word then wait 4, 8
and 12 cycles in the collision queue, so it holds six of its 16 entries.

The synthesized bank is timed at the slow corner with a 1,739 ps clock,
before placement and with ideal clocks, after the resizer has buffered
high-fanout nets by fanout alone. The results are listed in the following
table, with the cell count of the netlist before buffering.

=====  =======  ======  ==========  ==========  ====================================
Slots  Cells    Macros  Unbuffered  Buffered    Worst path after buffering
                        setup (ps)  setup (ps)
=====  =======  ======  ==========  ==========  ====================================
64     42,244   99      +209.5      +151.5      ``i_rst_n`` to ``o_rd_ready``
512    131,933  631     -5,554.7    +528.3      ``i_rd_valid`` to the collision
                                                queue
=====  =======  ======  ==========  ==========  ====================================

The 64-slot row was measured by make synth UNIT=inr_bank with the port
register and the forward choice in the ALU, under the port budgets of the flow
settings (half of the clock at every data input and output, a fifth at the
reset). No output follows a data input in the same cycle. The worst data path
runs from ``i_rd_valid`` through the issue choice to the issue-stage record in
23 levels with +155.5 ps of slack. Hold slack is +37.0 ps. The path from
``i_alu_narrow_flags`` through the metadata encoder to the RAM write data is 8
levels with +498.1 ps of slack. The 512-slot row was measured by the same flow
with the reduced size removed from the flow settings, before the narrowing
flags, the RAM bypass and the merge turn were added, so it lacks the 1,172
flops of the bypass register. Both use the flow's area script. At 512 slots
the issue-stage address drives 4,096 beat-valid flops, 512 generations, the
collision compare and the 608 word macros. Its paths keep at least 829.7 ps of
slack after buffering, but wire load is not included, so their margin after
placement is not known.

Read-back and errors
--------------------

A read-back takes the slot of a merge at the issue stage, and its response
leaves five cycles after its handshake. It is not ordered against merges.
Apart from the merge turns below, only a collision-queue entry that is due
outranks it, and no beat leaves stage 0 in a cycle that takes a read-back. A
beat that the port takes in such a cycle waits in the port register.

To keep read-backs from holding merges back, the bank counts the cycles in a
row in which a ready queue entry is passed over, or a beat at stage 0 is
held back for a read-back while the queue has room. After four such cycles
the next cycle without a due entry is a merge turn. In a merge turn
read-backs are refused, a ready entry issues ahead of the beat at the
priority stage, and the beat at stage 0 enters. Ready entries are taken
round robin. A beat with room therefore waits for read-backs at most four
cycles in a row, and a ready entry issues within 80 cycles (16 entries of
five cycles each), not counting cycles in which a due entry issues. Without
due entries, a merge that has no other op of its word in the bank raises its
final-beat event at most 94 cycles after it leaves stage 0. That is at most
98 cycles after its handshake, because a held beat leaves the port register
within four cycles. The assertions a_port_wait and a_ready_wait check both
limits. The turn is held in a register, so ``o_rd_ready`` still depends on
flops alone.

A read-back that finds a correctable error writes the corrected word back in
the write slot of the merge it displaced, and one that finds an uncorrectable
error writes the word back with poison set and reports the slot. When an op
of the same word is in flight, the read-back returns corrected data without
counting or repairing, because the op will write the word. A merge that
reads the word after the read-back and before its write-back finds the same
error, so the read-back is then put in shadow in the same way and the error
is counted once, by the merge (bank::test_merge_behind_scrub).

A double-bit error in the metadata makes the word read as final, stored,
poisoned and count 0, so every later merge raises a poisoned final-beat event
and the egress never waits for the word. Stores do not read the old word.

At a node that is not the root every word is already final from the upward
partial when the parent's RESULT arrives. The store therefore also sets a
stored bit, and a result multicast takes a read-back only from a word that is
final and stored, reading the word again otherwise. The read-back response
carries the bit in a field of its own (``stored``).

RAM reads
---------

Both RAMs of the bank follow the read rule of ``inr_ram_1r1w``. The beat
buffer is written at the port into the entry that the allocation takes,
which is free, and read at the correct stage from an entry that an op holds.
No entry is therefore read in the cycle it is written (assertion
a_buffer_rule), and its read data is used only in the cycle after the read.

The accumulator words are read at the issue stage and written at the write
stage. Two ops of the same word never meet there, because the collision
queue issues a successor after its predecessor's write or forwards the
result. Read-backs are not waited on, which leaves the two cases listed in
the following table. In both, the word written in that cycle is kept for one
cycle in ``ram_bypass_word_r`` and replaces the read data, selected by
``ram_bypass``.

.. list-table::
   :header-rows: 1
   :widths: 46 37 17

   * - Read at the issue stage
     - Result
     - Cover property
   * - Read-back of a word that an op writes
     - The word as written, or zero data with count 0 if the write is the first since the
       slot was freed
     - c_bypass_read_back
   * - Merge into a word that a read-back writes back after an error
     - Merge into the repaired word, with no second error count
     - c_bypass_merge

The bank bench drives both cases in bank::test_read_back_meets_merge_write,
bank::test_read_back_meets_first_write and bank::test_merge_meets_scrub_write and checks that ``ram_bypass`` was
asserted in the issue cycle.

ALU
===

Each lane of ``inr_alu`` computes FP32 sum, min and max and INT32 sum, min and
max with a fixed latency of five cycles. The FP32 adder stages are: unpack and
magnitude compare, swap, alignment shift (with the exact difference of a
subtraction at exponent distance 0 or 1 beside it), add (with the leading-zero
count of that difference in parallel), and normalize and round, where three
framings of the sum are rounded in parallel. Overflow also raises inexact.
Invalid is raised only for a signalling NaN input or infinity minus infinity.
INT32 operations and stores raise no flags. The flags of an operation are the
OR over its 32 lanes.

A merge that the bank forwards takes the result of the merge one pass ahead
as its accumulator. The bank marks it on ``i_forward_next`` in the cycle
before its ``i_valid``. The ALU registers the flag (``forward_r``) and feeds
``o_result`` to the lanes in place of ``i_acc``, so the select fans out from a
register of the ALU and the loop from the result registers back into the
first stage gains one multiplexer level and no cycle.

``inr_alu_narrow``, which the egress places ahead of packing, narrows FP32
lanes to BF16, FP16, E4M3 or E5M2 with round to nearest even in two cycles. A
narrow result is right-aligned in its lane. The canonical NaNs are 0x7FC0
(BF16), 0x7E00 (FP16), 0x7F (E4M3) and 0x7E (E5M2). A finite FP8 value beyond
the format's range saturates with the saturated and inexact flags, and an
infinity narrowed to E4M3 gives 448 with the saturated flag. A lane checks the
range from the exponent and the leading fraction bits of its input, and takes
the sticky bit as an OR under a mask of the shift, so a lane whose data output
is left open synthesizes to the logic of its flags alone.

The merge also returns the narrowing flags of its result. The ports that
carry them are listed in the following table.

==================  ===============================================================
Port                Meaning
==================  ===============================================================
``i_dtype``         Group's type, sampled with ``i_valid``
``i_lanes``         One bit per lane inside the element count, sampled with
                    ``i_valid``
``o_narrow_flags``  OR over the lanes set in ``i_lanes`` of the flags that
                    narrowing that lane of ``o_result`` to ``i_dtype`` raises.
                    Valid in the cycle after ``o_valid``, and 0 for FP32 and
                    INT32
==================  ===============================================================

The type and the lane mask travel beside the merge for its first four
cycles. In the fifth the type is decoded into the fields of its format
(``format_r``) and FP32 and INT32 clear the lane mask, so that each field bit
loads the 32 classifiers in place of three type bits that load every lane
through the decode. The classification of a lane (NaN, infinity, guard,
sticky and range) and the flag rule are functions in ``inr_alu_pkg`` that
take either the type or its format. A narrowing lane registers the
classification and applies the rule and the rounding in its second stage.
The merge classifies the result registers, applies the rule and registers
the OR over the lanes in one cycle (``narrow_flags_r``), and it leaves the
magnitude unused, so no shifter is built for it.

The synthesized ALU was timed as the bank was. The results are listed in the
following table, with the cell count of the netlist before buffering. The
4-lane row was measured by make synth UNIT=inr_alu under the present port
budgets, with the forward choice in the ALU. The 32-lane row was measured by
make synth UNIT=inr_alu VERILOG_TOP_PARAMS="NUM_LANES 32" before that
choice moved into the ALU, with 30% of the clock as input and output delay,
the port budget of the flow settings at the time.

=====  =======  ==========  ==========  ==========  ==============================
Lanes  Cells    Unbuffered  Buffered    Flag path   Worst path after buffering
                setup (ps)  setup (ps)  (ps)
=====  =======  ==========  ==========  ==========  ==============================
4      14,234   +152.2      +102.9      +727.4      ``i_acc`` to a lane's early
                                                    result, 22 levels
32     106,893  +385.2      +336.2      +588.0      ``i_acc`` to a lane's early
                                                    result, 24 levels
=====  =======  ==========  ==========  ==========  ==============================

The flag path runs from ``format_r`` through the classification of a lane and
the OR over the lanes to ``narrow_flags_r``, in 26 levels at 4 lanes and 32
at 32 lanes, and its slack is given after buffering. Hold slack is +69.6 ps
at both sizes.

Event Pipeline
==============

Stages
------

One pipeline from inr_ctx through inr_slot to inr_track handles one event per
cycle and never stalls. Its stages are listed in the following table.

=====  ==========  ==============================================================
Stage  Unit        Work
=====  ==========  ==============================================================
P0     inr_ctx     Arbitration: slot release, group check, send-done, slot
                   events, timer events, commands, ingress headers (round
                   robin)
P1     inr_ctx     Context table read
P2     inr_ctx     Context data with bypass, child count of a create
P3     inr_slot    Three free-list candidates offered for allocation
P4     inr_track   Context data with bypass, checks against the context, window
                   classification, track table read
P5     inr_track   Decision with bypass of the previous event (one-cycle loop)
P6     inr_track   Write-back of both tables, outputs
=====  ==========  ==============================================================

Every source of P0 except the release and check queues reaches the arbitration
through a one-entry skid buffer (``inr_skid``). The ready to each source is a
flop that is high while its buffer is empty and the sweep is done. No output
of inr_ctx then depends on an input of the same cycle, which the port budgets
of a unit layout do not allow. An empty buffer passes its input straight to
the arbitration and adds no cycle. An event that is not granted in the cycle
of its handshake waits in the buffer, and the source's next event is taken
after the buffer has emptied. The priority order and the header round robin
apply to the buffer outputs.

A header's decision reaches its ingress six cycles after the header's
grant. Allocation and the quota decision are made at P5, where the state
is final. Timer events are granted only when the control queue has room for
everything that the events in flight may emit. A retry event needs one entry
beyond the abort reserve and an abort event needs two. A timer event goes
ahead of a command or header offered in the same cycle, except a retry or
abort event that waits for room. A create command carries the window base
from GRP_BASE in the event's sequence field, and the new context has that
base with every entry IDLE.

Decision stage
--------------

The P5 decision is made in ``inr_track_decide``. It selects the newest
context and track entry from the bypasses, places the event's sequence number
against the window, and finds the entries that a timer event releases. The
result is one view of the event (``decide_view_t`` in ``inr_track_pkg``),
from which a part of its own decides each event kind. The parts are listed
in the following table.

==========================  ==================================================
Module                      Events decided
==========================  ==================================================
inr_track_decide_header     Headers, after the membership, type, operator,
                            count and closed-group checks: contributions,
                            RESULT, RETRANSMIT_REQUEST, NACK and ABORT
inr_track_decide_slot       Send-done, truncation and memory-error events,
                            slot release
inr_track_decide_timer      Retry, abort, retention and group deadlines, group
                            check
inr_track_decide_command    Create, destroy and query
==========================  ==================================================

Every part starts from the same default outputs and returns a verdict
(``verdict_t``), which ``inr_track_decide`` selects by the event kind. A part
passes the defaults through for any other kind, so its line coverage counts
only its own events. An upward resend, a merge, a completion and an abort are
requested in the verdict and carried out in that order after the selection,
and the group deadline for an IDLE base entry comes last. A poisoned send-done, an abort deadline and a child's ABORT therefore
end an operation through the same logic. Quota accounting, the base advance
and the start of the closed period follow in ``inr_track_window``.

At P4 the context is bypassed from the two write-backs before it (``last_r``
and ``prev_ctx_r``), which are found by comparing their groups with the event
input. That input arrives late in the cycle, so the compares select only the
fields that P4 passes on (``ctx_view_t``, found against the table data and
each bypass in parallel), and the track table address is taken from these. The
whole context is merged at the start of P5 from the registered selects, where
the same contexts have each moved one register on. No cycle changes.

Retries and aborts
------------------

The contribution that allocates a slot also arms the slot's deadline in the
same event. The slot then carries a retry chain, or, when RETRIES is 0, the
abort deadline alone. The track entry holds a retry budget of two bits,
loaded at the allocation with RETRIES limited to 3, because no operation has
more than three retry deadlines. A completion at the root and a RESULT from
the parent arm the retention deadline, which replaces the chain. An
allocation that also opens an entry past an IDLE base therefore arms the
group deadline through a check event, as a root completion does.

A retry or abort event acts only if the window entry of its group and
sequence still holds its slot in COLLECT or UPWAIT and the track entry has
its generation. It is otherwise ignored, which covers events of slots that
were freed or reallocated since. The actions are listed in the following
table.

========  ==================================  =============================================
Event     State                               Action
========  ==================================  =============================================
Retry     COLLECT, budget left                One RETRANSMIT_REQUEST, multicast to the
                                              children mask less the arrival bitmap. The
                                              budget drops by one
Retry     UPWAIT, data complete, budget left  Upward resend (SEND_RESEND) read back from the
                                              slot. The budget drops by one
Retry     UPWAIT, not data complete           Nothing, and the budget is kept
Retry     No budget left                      Nothing
Abort     COLLECT or UPWAIT                   ABORT down, and up unless root, fault
                                              ABORT_TIMEOUT, slot freed, ABORTED
========  ==================================  =============================================

A RETRANSMIT_REQUEST from the parent and a NACK for no slot or window do not
touch the budget. The parent's request resends at once when data complete is
set, and the NACK leaves the resend to the next retry deadline.

An abort frees the slot, and the slot's release event disarms its deadline.
Retry events that arrive between the abort and the release find the entry
ABORTED and are ignored. A destroy leaves open operations armed, because they
must still finish or abort within the retry bound before the closed period
can start.

Retry and abort events share the slot and generation compare of the
retention event, so the budget decrement is their only logic in the P5 loop.
The request's bitmap and the resend fields feed only the write-back
registers.

Slot allocation
---------------

The free list is a ring of 512 entries in RAM, filled with slots 0 to 511 by
the initialization sweep, and its first six free entries are prefetched into
flops. An allocation at P5 pops the head of the prefetch one cycle later, in
the write-back stage P6.

Three candidates are read at P3, two cycles before the decision, so every
slot taken by an event ahead of the reader must be passed over on the way.
The takers and the stage that leaves each one out are listed in the following
table.

=====  =================================================  ====================
Stage  Left out                                           Taker
=====  =================================================  ====================
P3     The slot popped in the same cycle                  Event in P6
P4     The first remaining candidate, if that event       Event in P6, which is
       allocated                                          in P7 at the decision
P5     The first remaining candidate, if that event       Event in P6
       allocated
=====  =================================================  ====================

Each step is a one-place shift selected by an allocation flag that is
registered ahead of the stage, so no search enters the P5 loop. The
candidates never hold a slot that has an owner or waits in the return queue,
which the checker bound into inr_slot checks at every allocation and for every
valid candidate.

Slot return
-----------

A slot's quota returns to its group at the event that lets the slot go, and
that event queues an internal release event of the highest priority. The
release event frees the slot if it has no outstanding send, and otherwise the
last send-done frees it. A freed slot is written into the ring at the tail
with its next generation, and it joins the free entries when the return queue
passes it, once every ingress has delivered the packets that it had accepted
before the free (16-bit released and delivered counters per ingress, compared
with a snapshot of the released counters taken in the cycle of the free).
The slot return table keeps only the snapshot of each ring position (64
bits), because the ring row already names the slot. When the prefetch has
room, the slot is offered at P3 two cycles after it leaves the return queue.
With nothing ahead of it in the return queue, that is four cycles after the
free at P6, so a header granted seven or more cycles after the event that
frees the slot (its release event or its last send-done) can take it. The
release event itself is granted seven cycles after the event that let the
slot go, when no other release waits. The banks do not wait for the return.
They receive the slot's next generation on ``o_free`` one cycle after the
free, so every word that reaches the slot after that is dropped and counted
in STALE_BEATS.

A contribution that opens an operation while the last free slot is being
returned therefore gets the slot or a no-slot NACK, depending on the cycle in
which it is granted. In the pipeline bench, with the slot let go by a
retention expiry and nothing else in flight, a contribution offered 14 or
more cycles after the timer event got the slot and one offered earlier got
the NACK (make test BENCH=pipe, pipe::test_alloc_meets_release and
pipe::test_alloc_boundary).

Slot events
-----------

Truncation events wait in a two-entry queue at their ingress and are taken by
handshake. Poison events from the banks have no handshake. They are
registered, and an event that carries its slot's current generation sets the
slot's pending bit in a 512-bit flop array. The current generation of every
slot is kept in flops beside it and moves on at each free. Events of one slot
merge into one bit. An event of any other generation is dropped, and a free
clears the slot's bit, because the pipeline ignores an event whose slot has
been freed or reallocated. No event that the pipeline would act on is lost,
however many arrive at once.

The pending bits are drained in two steps. A round robin over the sixteen
32-bit words picks a word that holds a pending bit, and in the next cycle the
lowest pending bit of that word is cleared and its event is placed in a
one-entry holding register. A word that has emptied in between costs one
idle cycle. The holding register and the truncation sources are granted
round robin, and the granted event is looked up in an owner table that maps
a slot to its group and sequence before it enters arbitration.

The grant is made one cycle ahead from the requests that will still stand,
and it is registered, so no input of inr_slot reaches ``o_trunc_ready``. A
truncation is therefore taken one cycle after it is first offered at the
earliest, and an ingress whose event has just been taken is granted again two
cycles later at the earliest. A grant is made only when the lookup register
or the output register will be empty, because a granted truncation is taken
whatever inr_ctx does in that cycle. While inr_ctx takes an event every
cycle, truncations are looked up in at most two cycles of three. The poison
head also takes a cycle that no source was granted, provided that no
truncation is offered.

Table reads
-----------

Each table of the pipeline is read one cycle ahead of the stage that uses
the data, and the data is used in that stage only. A row that is written in
the cycle of its read is taken from a register beside the RAM, because the
RAM returns undefined data for it. The rule of each table is listed in the
following table.

=============  ============  ==========  ==========================================
Table          Read          Data used   Row written in the read cycle
=============  ============  ==========  ==========================================
Group context  P1            P2          Write-back of that cycle, registered
                                         (``ctx_written_at_read``)
Slot track     P4            P5          Write-back of the event two stages ahead
                                         (``hit_prev`` in ``inr_track_decide``)
Slot return    Every cycle   Next cycle  Pushed entry, registered (``head_bypass_r``)
Free ring      Prefetch      Next cycle  Does not occur. A push needs an owned slot
                                         or the sweep, so the ring is never full
                                         when it meets a read
Owner          Lookup        Next cycle  Owner of an allocation in that cycle,
                                         registered (``owner_bypass_r``)
=============  ============  ==========  ==========================================

An owner lookup can wait in its register while inr_ctx grants events of
higher priority. Its result is then kept in ``owner_hold_r`` from the cycle
after the read (``owner_held``), so an allocation of the slot during the wait
does not change it. An allocation writes the owner table in its write-back
stage P6, and a lookup in that cycle already sees the new owner. A
truncation event of an older generation therefore carries the slot's
previous or new owner depending on the cycle of its lookup, and the pipeline
ignores it in both cases because the track entry holds another generation.

The initialization sweeps of the context, track and owner tables run while
no event is granted. The prefetch can read the free ring during its sweep,
but only rows that were swept in earlier cycles. A destroy is a single context
write-back through the pipeline and has no sweep of its own. In the pipeline
bench, every bypass and the owner hold occur in
pipe::test_reads_that_meet_writes, which checks the outputs against the model
(make test BENCH=pipe).

Egress
======

Eight send contexts serve the four egress ports, two per port. A send request
takes a free context at once or waits in a pending-send queue of 576 entries.
Final-beat events from the banks are matched on slot and generation against
the bound contexts. An upward partial or a result multicast starts its
packet at once and sends each beat as its final event arrives, with an
eight-beat window per port, and reads back the beats that it missed. Its
header leaves in the first output beat, which waits for the slot beats that
fill it. A root multicast waits until every beat is final and then reads the
result back. One bound late from the pending-send queue has missed the events
of beats that were already final, so it reads each beat it does not know once
per pass, with a wait between passes that leaves the bank's read port to the
merges. Send-done reports go to the event pipeline through a 16-entry
queue.

Pending sends
-------------

The pending-send queue (``inr_egress_pending``) is a RAM with a head register
in front of it. The head binds ahead of a new request, so sends leave the
queue in the order in which they entered it. A new request that finds a free
context while the next entry is being fetched binds at once, ahead of the
entries still in the RAM. Because the RAM read takes a cycle and the next
entry is fetched only when the head register will be free, the queue binds
at most one send every second cycle.

The RAM data are defined only in the cycle after a read, so the head register
takes them in that cycle and holds them until the bind. A fetch reads only a
word pushed at an earlier edge. The read and write pointers are equal only
while the RAM holds no word or every word, and a push never meets a full
queue, so a fetch never reads the word being written (assertion
a_read_not_written). The nearest case, a fetch of the word pushed at the edge
before, is named ``fetch_fresh`` and covered by c_fetch_fresh. The egress
bench samples it and checks the head register two cycles later against the
request that was pushed.

Each slot has at most one waiting send that ends a phase, which 512 entries
cover. The other 64 entries hold replays and resends, whose slots have
already ended their phase. A registered count of the replays and resends in
the queue, from push to bind, is checked as each request arrives. A replay or
resend that finds no free context while 64 of them wait is dropped, counted
in SEND_DROPPED and reported at once as not sent. The count is read before
the bind of the same cycle, so a retry that leaves the queue then does not
yet make room. A send that ends a phase is never dropped.

Send-done room
--------------

Every busy context will write one send-done, and a dropped replay or resend
writes its own at once, so the send-done queue must hold every report that
is owed. The sizes that keep it from overflowing are listed in the following
table.

===============  =====  ========================================================
Name             Value  Meaning
===============  =====  ========================================================
SEND_DONE_DEPTH  16     Entries of the send-done queue
EVENT_FLIGHT     6      Events between the grant stage P0 and the write-back P6
DROP_RESERVE     6      Entries kept for drops, at least EVENT_FLIGHT
BIND_LIMIT       10     SEND_DONE_DEPTH less DROP_RESERVE
===============  =====  ========================================================

A context is bound only while the waiting send-dones and the busy contexts
number at most BIND_LIMIT - 2. The flag is registered, so the second entry
covers a bind made in the cycle in which it was computed, and binds alone
never owe more than BIND_LIMIT reports.

Drops cannot be held, because the event pipeline never stalls and the send
request has no ready. Only header and timer events make sends, and P0 grants
neither while a send-done waits. Once the queue holds a send-done, at most
EVENT_FLIGHT requests therefore reach the egress, those of the events already
past P0, before it is empty again. DROP_RESERVE takes its value from
EVENT_FLIGHT, and elaboration stops if it is smaller or if it leaves binds
fewer than SEND_CONTEXTS + 1 entries. The queue then never holds more than
BIND_LIMIT + EVENT_FLIGHT = 16 reports. The egress proof takes those
requests at any time during the wait, which the pipeline cannot do, and
proves a_done_room by k-induction.

Two egress tests drive the queue to these limits with 64 replays and resends
waiting and every context busy (make test BENCH=egress). In
egress::test_drop_reserve_limit, binds first fill the queue as far as the
room allows (nine reports owed), and six dropped requests then arrive back
to back, later in the wait than the pipeline could send them. In
egress::test_drop_reserve_full, the first drop meets the send-done of a
context in one cycle, as the pipeline can deliver it, and the queue fills all
16 entries. Both check that every request ends in exactly one send-done.

Beat window
-----------

Each port keeps its window in ``inr_egress_window``. Entry e of the window
holds the beat of the window whose low three bits are e. The data of an entry
are kept at a place whose upper bit is that of the entry and whose low two
bits are the bank of the beat, (slot + beat) mod 4. Every beat of one place
therefore comes from one bank, as a final-beat event or as a read-back
response, and a place selects only between the event and the response of its
own bank, with the event first. Each place is an ``inr_select_reg``, whose
select is a one-hot AND-OR that includes the held value, because the ASAP7
library has no flop with an enable and an enable would cost two more cells a
bit. The state, poison and beat number of an entry stay indexed by entry, and
the read at the head adds the slot to find the place. The assertions
a_evt_bank and a_rsp_bank check that each bank delivers only the beats that
it holds.

The window also picks the beat to read back. It takes the lowest beat of the
window whose entry is empty and which is known to be final, or, in a send
that polls (bound late, a replay or a resend), whose back-off has run out.
The port registers the request, and the entry is marked requested as the
request is loaded. The beat read at the head is registered in
``inr_egress_pack`` without an enable, because it is read only in the cycle
after a data issue.

The window is laid out alone, so none of its outputs may follow an input in
the same cycle. It keeps a copy of the head and of the place of the head's
data, loaded from the port's beat count and data issue, and a known bit per
entry, loaded with the bit that the context will hold in the next cycle. The
back-off of a polling send is counted in the window as well. The head beat
and the read pick are therefore read from flops and add no cycle of latency.
The assertions a_head_follows, a_place_follows and a_known_follows compare
the copies with the port and the context in every cycle. Because a packet
ends with every entry out of range, the range alone gates the pick
(assertion a_range_active).

Packing
-------

Beat select, narrowing and packing are placed in ``inr_egress_pack``. An
output beat holds four quarters of 32 bytes, and the header fills the first
quarter of a packet. A slot beat fills four quarters in FP32 and INT32, two in
BF16 and FP16 and one in E4M3 and E5M2. Each slot beat is placed after the
quarters held from the one before, and an output beat is pushed when its four
quarters are full or the packet ends. When the last slot beat runs past its
output beat, the port issues one more beat for the held quarters. A port
issues one slot beat per cycle in every type, so a 16-bit packet pushes an
output beat every second cycle and an 8-bit packet every fourth.

Downward packets of the narrow types pass through a two-stage
``inr_alu_narrow`` between beat select and packing. Upward packets and the
wide types bypass it, so the latency of an upward partial is unchanged. A
packet or control beat that follows narrow beats waits until they have left
the narrowing stages, because the shorter path would overtake them. The port
takes turns between its two contexts and the control queue at packet
boundaries, and a control turn that falls while narrow beats are in those
stages idles the port for up to two cycles rather than pass to a context.
Otherwise two contexts kept busy with narrow packets would take every turn,
and a timer packet could wait as long as the flood lasted. Credits
count the output beats that the beats in flight will push, so the four-entry
output queue sustains one slot beat per cycle.

The packing item and the source of each window quarter are registered a cycle
ahead, from the values that the beat select and narrowing registers will take,
so an output beat leaves the packing through one AND-OR of registers. The
sources of the four output quarters are kept in four copies, each of which
drives a 64-bit slice of every quarter.

The output queue is a shift queue (``inr_shift_queue``) whose entry 0 drives
the port. A pop moves every entry down by one, and each entry is an
``inr_select_reg`` that takes the entry above it, the new beat or its own
value, as the beat window does. The queue therefore needs no enable and no
read select, which a ring of four entries would. It takes a push without a
ready, so only the port's credits keep it from overflowing (assertion
a_push_room). TKEEP is queued as the index of the last byte of the beat and
decoded at the port. The hold register of the packing and the packet's header
and TUSER registers in ``inr_egress_pack`` are ``inr_select_reg`` instances as
well.

Send-done
---------

A send is done when its port transfers the last beat of the packet (TLAST
with TREADY), not when that beat enters the output queue. The last beat
carries the number of its context through the narrowing stages and the
output queue, and the context stays busy until the beat leaves. The report
carries the poison and flags gathered while the packet was issued.

Each port holds its two send contexts as instances of ``inr_egress_ctx``.
The states of a send context are listed in the following table.

======  =====================================================================
State   Meaning
======  =====================================================================
IDLE    Free once the responses of its earlier reads have returned
WAIT    Bound, gathering final beats and waiting for the port
ACTIVE  Issuing beats to the port
DRAIN   Last beat issued, waiting to be transferred
FINISH  Send-done offered to the done queue
======  =====================================================================

Resends
-------

A resend reads every beat of the partial back from its slot. The parent's
RESULT can be stored over the partial while the resend waits for a context or
reads back, and each store raises a final-beat event with the result's data.
A resend context therefore takes no final-beat events, so result data can only
reach it through a read-back response, whose ``stored`` bit marks it.

A response with ``stored`` set makes the context stale until its next bind,
and the port then ends the packet with the discard flag. The send-done of a
stale resend is not poisoned, because a resend ends no phase and the operation
must not be aborted for it. DISCARDS counts the packet at its send-done, in
the same way as a poisoned one.

Header flags
------------

The header flags of each downward packet are listed in the following table.

=================  ============  ==============================================
Packet             Payload       Header flags
=================  ============  ==============================================
Root multicast     Group type    The flags of its final beats, ORed
Result multicast   Group type    The RESULT's flags
Replay             Group type    The flags of the request
=================  ============  ==============================================

The bank gives the complete flags of a word with each final-beat event and
read-back response. These are the merge flags ORed with the flags of
narrowing the final value to the group's type, with the lanes past the
element count masked. A word stored from a RESULT carries none. A context ORs
the flags of every event and final response that it takes, so a root
multicast has its header flags once its last beat is known, and the header
leaves with its first output beat. The header CRC of every data packet is
computed at bind with zero flags, and the packet's flags are folded in when
it starts, by XOR with one constant per flag bit. The send-done of a root multicast carries the same
flags, so a later replay repeats them. The egress narrows only the data, and
the flags of its own narrowing stages are not used.

Early events
------------

A final-beat event that matches neither a bound context nor the send being
bound is recorded in a per-slot flag with its generation. A send bound later
to that slot and generation reads every beat, as a send bound from the
pending queue does, so the beat of the early event is not lost. An old entry
that matches by chance only costs the reads. Only contexts in WAIT or
ACTIVE take events, so an event for a later send of the slot of a context in
DRAIN is recorded here as well. Resends take no events, and an event that
arrives while a resend of its slot is bound is recorded in the same way.

The per-slot flags are written one cycle after the event, from the event
register, so the 512 slot decoders are not on the path from the banks. A bind
in that cycle clears its slot after the write, as it would have cleared a
flag written a cycle earlier. The lookup of a new send checks the registered
events beside the flags, so a send that arrives in that cycle still finds its
early event.

Flop storage
------------

The arrays of the egress that are kept in flops are listed in the following
table with the module that holds them. Each is declared as a packed vector,
because the layout flow maps unpacked arrays over 4,096 bits to memory
macros. Each beat of the window and of the output queue is a register of its
own (``inr_select_reg``).

==================  =====  ==========  ===================  =====================================
Array               Count  Size        Module               Reason
                           (bits)
==================  =====  ==========  ===================  =====================================
Beat window         4      8 x 1,024   inr_egress_window    Written by four banks and a response
                                                            in one cycle, each place by one bank.
                                                            Eight beats cover the read-back round
                                                            trip at one beat per cycle
Output queue        4      4 x 1,100   inr_shift_queue      Room for the beats of S1, both
                                                            narrowing stages and one leaving
Final-beat events   1      4 x 1,047   inr_egress           One registered event per bank, loaded
                                                            in every cycle without an enable
Early-event flags   1      512 x 5     inr_egress           One entry per slot, written by four
                                                            banks
==================  =====  ==========  ===================  =====================================

Cells
-----

The cells of the egress, as synthesized by make synth UNIT=inr_egress with
the ports and queues kept as modules, are listed in the following table. The
counts are before the resizer's buffers. They were measured on the tree
before the port was split into ``inr_egress_window``, ``inr_egress_pack`` and
``inr_shift_queue``, whose logic was then part of ``inr_egress_port``.

=======================================  =======  =======
Module                                   Cells    Flops
=======================================  =======  =======
inr_egress_port (four)                   420,085  68,148
inr_egress outside its submodules        37,148   7,177
inr_fifo (control queue)                 11,721   2,157
inr_egress_done_queue                    4,950    781
inr_egress_pending (with RAM)            1,694    175
Total                                    475,598  78,438
=======================================  =======  =======

The row of the ports includes the two send contexts (``inr_egress_ctx``) of
each port. The logic of ``inr_egress`` outside its submodules is the send intake
and binding, the final-beat event registers, the early-event flags, the
header CRC and the control packet build. Each port has about 17,000 flops,
most of them in its beat window of eight 1,024-bit beats and its four-entry
output queue. The tree before the flag move synthesized flat to 573,700
cells with 86,386 flops.

Timers
======

Each wheel of ``inr_retx`` visits one entry per cycle. The slot wheel has a
512-entry RAM of deadlines written only by arms, and a 512-entry RAM of
re-armed retry deadlines written only by re-arms, so that neither ever waits
for the other's write port. A flop per slot tells which of the two holds the
live deadline. The group wheel has a 1,024-entry RAM and never re-arms.
Deadlines are compared with a free-running 32-bit cycle counter in serial
arithmetic, and the two wheels alternate when both fire.

A slot holds one deadline at a time, so an operation's retry and abort
deadlines form one chain. The re-arm RAM stores a two-bit round with each
re-armed deadline. Rounds 0 to 2 fire as retry events and re-arm at the
previous deadline plus TIMEOUT. Round 3 fires as an abort event and disarms
the slot, so the abort falls four timeouts after the arm when TIMEOUT is
unchanged. An abort armed directly (RETRIES = 0) uses a delay of four times
TIMEOUT.

A due entry that cannot fire because the event register is still held makes
the wheel rewind to that entry and read it again. The wheel therefore waits
while the event pipeline takes no timer events, and no deadline is passed
over. The assertion a_due_held checks the rewind.

The RAMs of a wheel are read at the visit address in every cycle, and the
data is used only in the cycle after the read. An arm can write the visited
row at the read edge, which gives undefined data. Such a visit is dropped, as
is every visit whose entry is armed or re-armed while it is in flight, and
the entry is checked again on the next turn. Every delay that the register
file allows is longer than the lead of its wheel (514 cycles for slots and
1,026 for groups), so a dropped visit could not have fired its entry. A
re-arm is written three entries behind the visit and never meets a read of
its row. The assertions a_collided_visit_dropped and a_rearm_clear_of_visit
check both cases.

Register File and Faults
========================

``inr_csr`` registers the address and data of each AXI4-Lite channel and
handles one write and one read at a time, the two independently. A write of
GRP_CMD captures GRP_ID, the children mask, GRP_CONFIG, GRP_QUOTA and
GRP_BASE into the command, so the staging registers can be rewritten while
the command is busy.

A write of TIMEOUT or RETENTION is compared with the other register after the
lower limit of 1,024, in 34 bits so that four times a value of 2^31 or more
does not wrap. The compare against the limit and the compare against the
written value are made in parallel, and the written value selects between
them. A refused write answers SLVERR and leaves both registers unchanged.

The fault queue holds 64 records in flops. Each ingress hands its records to
a two-entry buffer in the fault unit. The ready to the ingress is a flop that
is high while the second entry is free, so no output of the unit depends on
an input in the same cycle. A record from the event pipeline goes first, and
the buffered records are served round robin in the cycles without one. The
second entry takes a record accepted while the first one waits, which lets a
single ingress deliver a record every cycle. An ingress record reaches the
queue one cycle after it is accepted at the earliest. A record of either
source that meets a full queue is taken and lost, and FAULT_OVERFLOW counts
it, so a buffer never waits on a full queue. A record and a pop in the same
cycle both take effect.

Each ingress keeps its header-error records in a four-entry queue in front of
the fault unit and drops a record that finds that queue full. The drop is
registered in the parse stage and leaves on ``o_fault_lost`` as a one-cycle
pulse in the cycle after the drop, so the path into the fault unit starts at
a flop. The fault unit sums its own loss and the four pulses into a 3-bit count
and adds it to FAULT_OVERFLOW in one step, up to five losses a cycle. A drop
at an ingress therefore reaches FAULT_OVERFLOW one cycle later than a loss at
the fault queue. The assertion a_lost_when_full checks the sum, and the
assertions a_fault_lost and a_fault_lost_only_on_drop of ``inr_ingress_parse``
tie each pulse to one drop.

Each counter adds the pulses of one cycle from every source, registered once
before the add. REPLAYS and RESENDS count the replays and resends that the
egress takes, because the pipeline decides a send before the egress knows
whether a context is free. One that is dropped counts only in SEND_DROPPED.

``o_irq`` is registered and is high from the cycle after the queue holds a
record with IRQ_ENABLE set until the cycle after the last record is popped or
the enable is cleared.

The registers behind ``o_irq`` and the ready and valid outputs of inr_top
clear only at the first reset edge. Each of these outputs is therefore ANDed
with ``i_rst_n`` (in inr_csr for the AXI4-Lite port, in inr_top for the
others), so it is low in every cycle of reset, the first one included.
The handshakes between units are not gated, except the ready outputs of the
banks and the fault unit's ready to the ingresses. Every unit is reset in the
same cycle, so a transfer that two units make in the first cycle of reset is
cleared at its end, and a RAM written in that cycle is swept after reset or
read only behind pointers or valid bits that reset clears. The pipeline bench offers every input in
every cycle of reset, checks that the units are quiet from the second cycle
on, and compares everything after reset with a model that never saw the
offered transfers.

Memories
========

Every array of more than 4,096 bits is built from the register-file macros
of the ASAP7 platform, tiled in depth and width inside ``inr_ram_1r1w``.
Smaller arrays are flop arrays with a registered read. The macros are listed
in the following table. The wrapper takes the kind that gives the smallest
total footprint for its size.

====================  ====  ====  ================
Macro                 Rows  Bits  Footprint (µm)
====================  ====  ====  ================
fakeregfile_128x64    128   64    8.36 x 33.60
fakeregfile_64x64     64    64    8.36 x 28.00
fakeregfile_32x46     32    46    6.08 x 16.80
====================  ====  ====  ================

Every macro has a read port (``rclk``, ``ren_in``, ``raddr_in``,
``rdata_out``) and a write port with a bit mask (``wclk``, ``wen_in``,
``waddr_in``, ``wdata_in``, ``wmask_in``). Both clocks are tied to the core
clock. The read address is sampled at the clock edge and the data leaves
0.218 ns after that edge, so the macro's read already has the wrapper's
one-cycle timing and no output register is added. The cost falls on the next
stage. A read of a tiled array passes the clock-to-output delay and a
row-select multiplexer (one level per doubling of the row count) before its
first register. The accumulator words have 32 rows, so five levels of
multiplexer sit in the bank's macro-output stage.

Only the macro row that holds the address is enabled for a read or a write.
The row select is registered in every cycle, because read data is defined
only in the cycle after a read. Pad bits of the last column are written with
their mask low and never read.

The Liberty view of the macros states no value for a read of the row written
at the same edge, and none for ``rdata_out`` after an edge without a read.
The wrapper's rule leaves both cases undefined for flops and macros alike
(section 1), and the models in ``rtl/macros`` return fresh random bits in
both cases under Verilator and X under a four-state simulator. How each
memory meets the rule is listed in the following table. Each bypass and hold
has a cover property, and the unit's bench asserts that the case occurred.

=====================  ======================================================  =====================
Memory                 Read of a row written in the same cycle                 Data kept past the
                                                                               read cycle
=====================  ======================================================  =====================
Accumulator words      A read-back that meets the write of a merge, or a       None
                       merge that meets a read-back's repair, takes the
                       written word from a one-cycle bypass register
                       (``ram_bypass``)
Beat buffer            Never happens, because an entry is written only after   None
                       it is free (``a_buffer_rule``)
Payload queue          Never happens, because the entry credits keep writes    None
                       off queued entries (``a_read_row_not_written``)
Group context table    Replaced by the bypass of the write-back                None
                       (``ctx_written_at_read``)
Slot track table       Replaced by the registered write-back (``hit_prev``)    None
Free list ring         Never happens, because a push needs an owned slot       None
                       (``a_ring_read_not_written``)
Slot return table      Replaced by the head bypass                             None
Owner table            An allocation of the looked-up slot is taken from a     Hold register
                       bypass (``owner_bypass_r``)                             (``owner_hold_r``)
Pending sends          See section 8.1                                         Head register
                                                                               (``head_r``)
Deadline wheels        A visit whose row is armed at its read edge is          None
                       dropped, and a re-arm writes three entries behind the
                       visit
=====================  ======================================================  =====================

The memories behind ``inr_ram_1r1w`` and their tiling are listed in the
following table.

==========================  =====  ==============  ==========  ========
Memory                      Count  Size            Macro       Tiles
==========================  =====  ==============  ==========  ========
Accumulator words           4      4,096 x 1,172   128x64      32 x 19
Beat buffer                 4      24 x 1,024      32x46       1 x 23
Payload queue               8      16 x 1,024      32x46       1 x 23
Group context table         1      1,024 x 242     128x64      8 x 4
Slot track table            1      512 x 128       128x64      4 x 2
Free list ring              1      512 x 13        128x64      4 x 1
Slot return table           1      512 x 64        128x64      4 x 1
Owner table                 1      512 x 26        128x64      4 x 1
Pending sends               1      576 x 133       128x64      5 x 3
Slot deadlines              1      512 x 65        128x64      4 x 2
Re-armed deadlines          1      512 x 34        128x64      4 x 1
Group deadlines             1      1,024 x 51      128x64      8 x 1
==========================  =====  ==============  ==========  ========

Tiles are given as rows by columns of macros per memory.

The project's own behavioral models of the macros are in ``rtl/macros``. They
are listed in ``inr_macros.f``, which the file lists of simulation and lint
include and the layout flow leaves out, because synthesis takes the macros
as black boxes from their Liberty views.

Test Plan
=========

Benches
-------

Every unit is checked by a cocotb bench of its own on Verilator, and the
whole design by a top-level bench that compares every egress packet, fault
record and counter with the reference model. The benches are listed in the
following table.

=========  ===================================  ===============================================
Bench      Design under test                    Reference
=========  ===================================  ===============================================
alu        inr_alu, inr_alu_narrow              ALU model (softfloatpy, NumPy, ml-dtypes)
bank       inr_bank with its ALU                Bank model (softfloatpy)
ingress    inr_ingress                          Ingress model (ml-dtypes for widening)
xbar       inr_xbar                             Beats sent, each expected once and in order
                                                at its bank
egress     inr_egress                           Egress model
pipe       inr_ctx, inr_slot and inr_track      Event pipeline model
retx       inr_retx                             Deadline model
fault      inr_fault                            Fault unit model
csr        inr_csr                              Register model
csr_slots  inr_csr built with 64 slots          CONFIG from the slot and group counts
top        inr_top                              Reference model of the node
=========  ===================================  ===============================================

The ALU and bank models take their E4M3 and E5M2 narrowing from an FP8
reference in integer arithmetic beside the node model, and the model's
self-tests compare it with ml-dtypes on every tie, the subnormals and the
saturation edges.

The top-level bench binds a checker of the AXI4-Stream and AXI4-Lite
handshake rules to every port. Every test runs with a fixed seed, which
``make test SEED=n`` changes. The seed also draws the start state: the
benches are built with ``--x-initial unique`` and run with
``+verilator+rand+reset+2``, so every flop and memory starts at random
values, and each bench holds reset from time 0. The adder lanes and the RAM
wrapper have no reset, so their assertions wait until their pipelines have
filled. Verilator fills each memory array with one random word repeated in
every entry, so memories start less random than flops.

Features and Tests
------------------

The features and the tests that check them are listed in the following
table. Tests are named as bench::test.

=================================  ==================================================================
Feature                            Tests
=================================  ==================================================================
Reduction at the root and below    top::test_root_reduction, top::test_nonroot_reduction,
                                   top::test_short_reduction, top::test_interleaved_groups,
                                   bank::test_merge_ops, alu::test_fp_sum_directed,
                                   alu::test_random_full_rate
Narrow types and narrowing flags   top::test_narrow_types, top::test_narrow_edges,
                                   top::test_narrow_result_multicast, top::test_flags_*,
                                   top::test_flag_*,
                                   ingress::test_narrow_types, alu::test_narrow_directed,
                                   alu::test_narrow_flags_directed, bank::test_narrow_flags_*,
                                   egress::test_narrow_saturation,
                                   egress::test_control_behind_narrow_tail
Final-beat event near its write    bank::test_final_merge_forwarded_successor,
                                   bank::test_final_words_consecutive,
                                   bank::test_read_back_near_final_write,
                                   bank::test_free_near_final_write,
                                   bank::test_poison_report_before_final_event,
                                   bank::test_store_and_corrected_final,
                                   bank::test_reset_near_final_event
Header and length checks           top::test_header_errors, top::test_length_errors_multibeat,
                                   ingress::test_header_errors, ingress::test_crc_every_bit,
                                   pipe::test_header_checks
Truncation and excess bytes        top::test_truncated_and_overlength,
                                   top::test_truncations_end_together,
                                   ingress::test_truncation_and_overlength,
                                   bank::test_truncated_words
Collisions on one word             top::test_same_beat_from_two_ingresses, bank::test_hazard_stress,
                                   bank::test_lockstep_rate
Merges behind read-backs           bank::test_merges_behind_read_backs, top::test_replays_meet_merges
Window, states and duplicates      top::test_window_edges, top::test_sequence_wraparound,
                                   top::test_duplicates, top::test_wrong_direction_every_state,
                                   pipe::test_contribution_in_every_state,
                                   pipe::test_other_packets_in_every_state
Decision table, cell by cell       top::test_decision_cells, top::test_decision_timed_cells,
                                   top::test_decision_cells_mixed
Slots, quotas and the shared pool  top::test_no_free_slot, top::test_quota_limits,
                                   pipe::test_quota_and_shared_pool, pipe::test_alloc_meets_release,
                                   pipe::test_free_ring_wrap
Group commands                     top::test_group_lifecycle, pipe::test_destroy_and_recreate,
                                   csr::test_group_commands, top::test_create_precedence,
                                   top::test_command_meets_traffic
Requests meeting in one cycle      top::test_headers_meet_in_one_cycle,
                                   top::test_same_beat_from_two_ingresses,
                                   top::test_egress_order_one_operation,
                                   top::test_resend_after_partial,
                                   top::test_abort_after_poisoned_send,
                                   pipe::test_timer_meets_command,
                                   pipe::test_deadline_waits_for_command,
                                   top::test_header_wait_ingresses_full,
                                   top::test_every_source_at_once
Slot release and allocation        top::test_release_meets_allocation, top::test_slot_return_offset,
                                   pipe::test_alloc_meets_release, pipe::test_alloc_boundary
Events on a reused slot            top::test_truncation_meets_reallocation,
                                   top::test_retention_meets_reuse,
                                   pipe::test_poison_meets_reallocation
Parent control packets             top::test_parent_control, top::test_root_control,
                                   top::test_parent_retx_every_state, top::test_nack_after_abort
Retries and abort deadlines        top::test_retry_deadlines, top::test_retry_budget,
                                   top::test_retry_while_freeing, retx::test_retry_and_abort,
                                   retx::test_deadline_windows, retx::test_lost_turn
Recovery from loss                 top::test_loss_recovery, top::test_resend_crosses_result,
                                   top::test_duplicate_crosses_parent_result
Replays and resends waiting        top::test_replay_burst_stalled, top::test_replay_waiting_limit,
                                   top::test_resend_burst_stalled, egress::test_retry_queue_limit,
                                   egress::test_drop_reserve_limit, egress::test_drop_reserve_full
Memory errors                      top::test_ecc_single_bit, top::test_ecc_double_bit_open,
                                   top::test_ecc_poisoned_retain, top::test_ecc_poison_burst,
                                   bank::test_ecc_merge, bank::test_ecc_read_back,
                                   pipe::test_poison_meets_reallocation
Faults, counters and interrupt     top::test_faults_and_counters, top::test_stale_beats,
                                   fault::test_overflow, fault::test_overflow_five_sources,
                                   fault::test_interrupt,
                                   csr::test_fault_head_and_pop, pipe::test_control_queue_full,
                                   pipe::test_control_drops_in_a_burst,
                                   top::test_counter_read_meets_increment,
                                   top::test_fault_record_meets_pop, top::test_header_errors_meet,
                                   top::test_header_error_burst, ingress::test_fault_lost
Registers and timer rule           top::test_registers, top::test_retention_rule,
                                   csr::test_reset_values, csr::test_retention_rule,
                                   csr::test_read_meets_write, csr_slots::test_config_slot_count
Register header                    csr::test_register_header, csr::test_register_header_fields,
                                   csr::test_register_header_codes
Egress back-pressure               top::test_egress_backpressure, top::test_abort_behind_stalled_sends,
                                   top::test_every_source_at_once, egress::test_done_backpressure
Reset                              top::test_reset_mid_traffic, top::test_access_after_reset,
                                   top::test_reset_with_responses_held,
                                   csr::test_reset_with_responses_held,
                                   and the reset test of every unit bench
Throughput and latency             top::test_throughput, top::test_throughput_nonroot,
                                   top::test_latency, xbar::test_throughput_lockstep
Model counterexamples              top::test_model_cases
RAM read rule                      bank::test_read_back_meets_merge_write,
                                   bank::test_read_back_meets_first_write,
                                   bank::test_merge_meets_scrub_write, pipe::test_reads_that_meet_writes,
                                   ingress::test_back_to_back, retx::test_arm_meets_visit,
                                   egress::test_context_exhaustion
=================================  ==================================================================

Cover Points
------------

The top-level environment samples the cover points listed in the following
table when ``INR_COVER_POINTS`` names an output file. Each test writes its
own file, and ``make coverage`` merges those of the passing tests and names
every bin that none of them hit. A bin counts as hit once, in any test.

===============  =====  ===================================================================
Point            Bins   Bins and where they are sampled
===============  =====  ===================================================================
opcode_state     60     Opcode by entry state (IDLE, COLLECT, UPWAIT, RETAIN, ABORTED,
                        RELEASED) by direction, from the model's state of every packet that
                        passes the header checks. Packets of a group in its closed period
                        are left out
nack_sent        3      NACK reasons of the engine's NACKs, as matched by the scoreboard
nack_received    3      NACK reasons of the NACKs that pass the header checks, from the
                        parent or a child
fault_kind       14     Every fault kind, from FAULT_HEAD0 reads
counter          25     Every counter read as nonzero
type_operator    18     Group type by operator of every accepted contribution
collision_age    13     Cycles between two children's beats of one word, 0 to 12, taken
                        at the ingress handshakes
retries_used     4      Retries that an ended operation used, 0 to 3, from the model
window           9      Distances 0, 7, 8, 32,767, 32,768 and 65,535 from the base, a
                        window across sequence 0, a base that passes 65,535 and a group
                        created with a base other than 0
send_kind        28     Upward partial, upward resend, root multicast, result multicast,
                        replay, retransmit request and ABORT, each on each egress port
backpressure     4      TREADY low while TVALID is high, on each egress port
command          2      Create and destroy while packets are in flight or operations open
memory_error     16     Single- and double-bit flips into the data and metadata codes of
                        the accumulator words, in each bank
reset            3      Reset with an ingress busy, an egress packet in progress and an
                        operation open
===============  =====  ===================================================================

The collision age is measured at the ingress. Two beats keep that distance
into the bank unless the crossbar holds one of them, so an age that the bank
sees can differ from the sampled one by the crossbar wait.

Formal Proofs
-------------

``make formal`` runs each proof of the following table under its own harness
in ``dv/formal`` with SymbiYosys. The harnesses read the unit at a small size,
set by parameters that default to the product's sizes, and state each
property as an assertion over a single cycle, without an implication. The
same properties are written as concurrent SVA in a checker module that the
unit's bench binds into the unit (the top-level bench for inr_fifo and
inr_fault_queue), so they also run with ``make test``. Every RAM is read
through a formal model of ``inr_ram_1r1w`` whose read data is free in every
cycle in which the wrapper's rule leaves it undefined.

The two differ for the lateness of inr_retx. The checker that the retx bench
binds holds each event to the exact bound of the interface specification. It
counts the cycles in which the output is held or carries an event of the
other wheel from one period plus the event latency before the deadline, also
for a retry round whose window opened before its re-arm, from a history of
the last 16,384 cycles that fails when a look-back runs past it. The
harness counts every cycle of the window in which an event is shown and
keeps its count across re-arms, so its proofs allow more lateness than the
specification.

.. list-table::
   :header-rows: 1
   :widths: 20 48 19 13

   * - Unit
     - Properties
     - Sizes
     - Mode
   * - inr_fifo
     - Nothing lost, duplicated or reordered, count and handshake rules
     - Depth 2 to 4
     - PDR
   * - inr_csr
     - AXI4-Lite handshake and response rules
     - Full
     - PDR
   * - inr_fault_queue
     - Nothing lost or reordered between record and read-out
     - Depth 2, 4
     - PDR
   * - inr_xbar
     - Order and integrity from each ingress to each bank, bank selection, lanes 0 and 31
       and bit 0 of every lane, delivery
     - Full
     - BMC, 8 (7 for delivery)
   * - inr_slot
     - Allocation and candidates never take an owned or returning slot, each release
       returns exactly one freed slot, owned plus free slots equal the slot count, a
       truncation carries its slot's owner at the lookup
     - 4 and 8 slots (free list), 8 slots (owner table)
     - k-induction (4 slots), BMC, 24 (8 slots), PDR (owner)
   * - inr_track
     - A contribution is merged only into its own operation, from a member, once per
       child, into an owned slot of the current generation. Completion comes exactly once,
       with the contribution that sets the last child's bit, each decision on the header's
       own ingress
     - Decision stage: 4 slots, 1 group, 4 ranks. Whole stage: 2 slots, 2 groups
     - k-induction (decision), BMC, 12 (whole stage)
   * - inr_retx
     - A disarmed or replaced deadline never fires, and events follow the retry chain.
       Each event comes no earlier than one period before its deadline, and no later than
       three cycles per busy output cycle after it
     - 4 slots, 2 groups, 7-bit clock (disarm). 2 slots, 2 groups, 5-bit clock
     - PDR (disarm), BMC, 36 (window, stall)
   * - inr_bank
     - No lost or doubled merge on one word. Each merge adds to the sum of those before
       it, and an idle word holds the INT32 sum of every beat taken
     - 2 slots, collision queue of 2, lane 0
     - BMC, 21
   * - inr_egress_pending
     - Nothing lost, duplicated or reordered, head within two cycles and held, count,
       waiting retries and their limit
     - Depth 2 to 4, one waiting retry
     - PDR
   * - inr_egress_ctx
     - Sequence of states, one send-done per bind that names the request, held to its
       acknowledgement
     - Full
     - PDR
   * - inr_egress_done_queue
     - Nothing lost, duplicated or reordered over both write ports
     - Depth 2, 4
     - PDR
   * - inr_egress, ports modelled
     - Every request bound, queued or dropped once, bind to one free context with the
       pending head first, requests conserved against send-dones, and one marked request
       in exactly one place until its single send-done
     - Two waiting retries
     - k-induction (bookkeeping), BMC, 10 (marked request)

The following table gives the reason why each bounded depth covers the
behaviour it checks. Note that Yosys checks a clocked assertion one step late,
so a depth of n checks n - 1 cycles.

=========================================  =====  ==============================================================
Bounded proof                              Depth  Why the depth covers the behaviour
=========================================  =====  ==============================================================
inr_xbar route, lanes, order               8      A reset and seven cycles of traffic take a watched beat to its
                                                  bank behind full ingress and bank queues, wrap every queue
                                                  pointer and take every round-robin pointer through each value
inr_xbar delivery                          7      The same traffic one cycle shorter, because the beat count
                                                  makes each further step several times slower. Longer sequences
                                                  are not covered
inr_slot free list, 8 slots                24     The reset, the eight-cycle sweep and 15 cycles of traffic.
                                                  Eight slots is the smallest size at which the six-entry
                                                  prefetch fills, and a returned slot is first allocated again
                                                  at step 22. Longer sequences rest on the unbounded proof at 4
                                                  slots
inr_track, whole stage                     12     A reset, the sweep and nine cycles of back-to-back events, so
                                                  that the first six events reach write-back through every
                                                  bypass and a window move reopens an entry. The decision logic
                                                  alone is proved unbounded
inr_retx window and stall, slot and group  36     With a 5-bit clock every delay is 6, 7 or 15 cycles, so the
                                                  longest deadline armed in the first cycle, one visit period,
                                                  the event latency and a whole retry chain of four timeouts fit
inr_bank                                   21     A merge takes 13 cycles from its handshake to its write, so a
                                                  first merge and a second merge to the same word up to seven
                                                  cycles later, forwarded from the priority stage or the
                                                  collision queue or reading the word after the write, reach the
                                                  ALU. Lane 0 of the ALU is an INT32 adder of the same latency
                                                  in the harness
inr_egress, marked request                 10     A request bound at once is reported by step 7. Requests that
                                                  wait or are dropped rest on the k-induction proof of the
                                                  bookkeeping and the unit proofs
=========================================  =====  ==============================================================

The egress proofs replace the four ports with a model that keeps the real
send contexts and takes its timing choices freely, so it allows more orders
than the ports can produce.

``make formal`` also runs four cover tasks with the harnesses and sizes of
the proofs above, and fails if any cover property is not reached.
inr_track.reach (depth 8) reaches a completion of more than one child in the
decision stage. inr_track.pipe_reach (depth 12) reaches the same through the
whole stage, and the next sequence number opening at the watched operation's
window entry. inr_retx.cover (depth 36) reaches a fire, a late fire, the
abort that ends a retry chain and the event of a deadline in the cycle after
the arm that replaces it. inr_egress.paths (depth 14) reaches the send-done
of a marked request bound at once (step 7), the marked request bound from
the head of the pending queue (step 13) and the send-done of a dropped
marked request (step 13).

Code Coverage
-------------

``make coverage`` builds every bench with Verilator line coverage, runs every
test and merges the data of the passing tests by place in the source over
all instances. A failing test is left out and named, because it shows that
code ran but not that it worked. CI runs the tests once on coverage builds
(``make test COVERAGE=1``), reads the figures and the cover points from that
run with ``make coverage-report``, and lets the mutants reuse those builds. A
test listed as a known issue runs in a simulator of its own in coverage mode,
so that only its own run is left out. Verilator 5.052 types each point as a line
point (procedural block entries, case items and some if arms) or a branch point (if and else arms,
including the else of an if that has none, and both arms of each
conditional operator). The target is 90% of line points and 90% of branch
points over every file in ``rtl``, and ``make coverage`` fails below it, on a
data line it cannot parse, or when a bench did not run or has no passing
run.

Code is excluded only when it is not built into the netlist or cannot be
reached in the design. Each exclusion is listed with its reason in
``dv/coverage/exclusions.txt``, and an entry that no longer matches a point
fails the report. The exclusions are summarized in the following table.

.. list-table::
   :header-rows: 1
   :widths: 39 61

   * - Code
     - Reason
   * - Macro models in ``rtl/macros``
     - Synthesis takes the macros as black boxes
   * - Blocks under ifndef SYNTHESIS
     - Assertion-only code
   * - tile_area, smallest_kind, row_mask, secded_column, flag_bit_crc, crc_matrix
     - Constant functions, evaluated only at elaboration
   * - Default arm of identity()
     - Operator code 3 is refused before it reaches a bank
   * - Default arm of the egress context state
     - The state register holds only the five defined codes
   * - Default arm of the header decision
     - The ingress drops every opcode outside 1 to 5

Verilator 5.052 leaves a case item whose statement is a ``return`` at a count
of zero even when it runs, which was checked on a small module. The items of
``format_of`` in inr_alu_pkg and of ``elem_bytes_log2`` in inr_pkg
therefore stay unhit although every type passes through them. They are kept
in the figures.

The two branch points that the suite leaves unhit cannot be reached in the
design and are kept in the figures, with the reasons listed in the following
table. The default item of the event verdict in inr_track_decide is hit only
while the random start state is evaluated before reset takes effect, because
the event kind has seven codes, each with its own item, and inr_ctx sets only
those seven.

.. list-table::
   :header-rows: 1
   :widths: 39 61

   * - Point
     - Reason
   * - Else arm of the arm check after an opening from below in
       inr_track_decide
     - An opening always arms the operation's deadline, and a child's ABORT on
       an IDLE entry aborts it, so the arm is always in use there
   * - Else arm of the write-age compare of a predecessor in
       inr_bank_collide
     - A predecessor in flight is found at an age of at most AGE_WRITE - 2,
       and is one age older at the priority stage, so the compare is always
       true

Five points were reached only by directed unit tests:
``ingress::test_packets_past_beat_count`` (the beat counter held past 63
beats), ``bank::test_ready_entry_full_queue`` (the ready pointer wrapping
from the last collision queue entry), ``pipe::test_abort_pair_one_room`` (a
parent ABORT dropped for want of its own control queue entry),
``pipe::test_closed_deadline_outside_period`` and
``pipe::test_phase_send_not_sent``. The last two drive inputs at the pipe
bench's ports that the neighbouring units never send (a closed-period
deadline for a group that is not closed, and an upward partial or multicast
reported as not sent), so their points are unreachable at the top level.

Mutants
-------

Deliberate one-line bugs in the RTL show whether the tests catch faults. Each
is a row of ``dv/mutants/mutants.tsv`` that gives its unit, file, drawn line,
class, old text, new text, the test that is to catch it, a status and the
outcome of the last recorded run. The rows are test bugs only. ``make
mutants`` applies each one to its own copy of ``rtl``, ``dv`` and ``sw`` in
the build folder, and the RTL itself is never changed.

The lines were drawn by ``dv/mutants/draw.py`` (``make mutants-draw``) with
seed 11. The lines of each unit that can take a fault are shuffled by
``shuf``, whose random source is the first MiB of SHAKE-256 of the string
``inr-mutants-11``, and are taken in that order until the unit's share is
met. Port lists, declarations, lines that name the reset, preprocessor lines
and assertion code are never drawn. The shares come to 15 control and 15 data
rows over the eleven units. Every line of inr_ctx, inr_slot, inr_track,
inr_retx, inr_fault and inr_csr and of their submodules counts as control,
and in the other units a line counts as control when it names a handshake or
state signal. The fault on a line is picked by SHA-256 of the seed and the
line, from those operators of the following fixed list that change it:

- ``==`` and ``!=``, ``&&`` and ``||``, ``&`` and ``|``, ``+`` and ``-``, and
  ``1'b0`` and ``1'b1``, each exchanged
- ``<`` to ``<=``, ``>`` to ``>=``, ``>=`` to ``>`` and ``'0`` to ``'1``
- a ``!`` dropped, or a constant bit index raised by one
- an ``if`` condition inverted, or the arms of a conditional operator swapped

The script names each row's test from a list by file name, and five rows name
a directed test instead. Rows are only added. A row is removed only when it
no longer builds or its line is gone, and a later draw leaves the existing
rows as they are. A draw with ``--since`` takes only the lines that are new
or changed since a given commit, ``--count`` rows per unit of either class.

``dv/mutants/run.py`` first copies the tree once and runs every named test on
the unchanged copy, at seed 1 as for the mutants. A failure counts as a kill
only when this baseline passes. Each mutant is then applied to a fresh copy,
at the line nearest the drawn line whose text equals the old text with
whitespace ignored. The text must lie within 300 lines of the drawn line, and
two matches at the same distance are refused. The bench is rebuilt from its
baseline build, and only the named test runs. The wall-clock limit of a
mutant is three times its bench's baseline run plus 300 s, with 1,800 s more
when the baselines reuse the builds of ``make test``, as under ``make
mutants``. The results of a row are listed in the following table.

=============  ==============================================================  =========
Result         Meaning                                                         Run
=============  ==============================================================  =========
killed         The named test failed. This includes an assertion that stops    Passes
               the simulator, a cycle limit of the bench and the test's
               simulated-time limit
survived       The named test passed                                           Fails
equivalent     eqy proved the mutated module equal to the original             Passes
not proved     eqy did not prove the row equivalent                            Fails
build error    The copy did not build. This is no kill, and the row is to be   Fails
               removed
time-out       The wall-clock limit ran out. This is no kill                   Fails
line gone      The old text is no longer found. The row is to be removed       Fails
no baseline    The named test does not pass on the unchanged tree, so the      Fails
               mutant is not run
known issue    As no baseline, for a test listed under Known issues in the     Passes
               repository overview
=============  ==============================================================  =========

A survivor fails every run until a new test that its row then names catches
it, eqy proves it equivalent or it is waived. A row proved equivalent reads
``equivalent`` in its status column, followed after a colon by the nets left
unmatched, and every run repeats the proof in place of a simulation. The
proof compares the module of the row's file, read with its unit's file list,
in the unchanged and the mutated copy, by k-induction with smtbmc to depth 5
within 1,800 s. At most two rows may be waived, each reading ``waived:`` and
its reason in the status column, and a run with more fails. ``make mutants``
runs every row, and ``dv/mutants/run.py --record`` also writes each result
into the outcome column.

The table holds 38 rows, 22 of control and 16 of data path. Thirty are from
the shares, the others were drawn later with ``--since``, and one ALU row was
removed when its line was gone. Row m09 had been removed as gone when only
the spacing of its line changed, and was put back once the run's
whitespace-blind match found its text. Row m05 is proved equivalent, with
node_any and node_count unmatched, m50 is waived for the reason in its row,
and every other row is killed by ``make mutants``. The outcome column was
last written before rows m47 to m52 were added, so it is blank for them.

Budgets
=======

The throughput and latency targets, and the figures measured for them, are
listed under Results in the repository overview. The latency is budgeted as
about 10 cycles for header checks and the event pipeline, 2 for the crossbar,
14 in the bank and 5 in the egress.
