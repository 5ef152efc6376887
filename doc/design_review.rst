===================================
Coonoor-INR Design Review Findings
===================================

.. sectnum::

Review
======

The architecture was reviewed before design work by reading it against the
requirements and working concrete cases through it: operations that meet on
the same state, full queues, errors and resets in mid-operation, and the
budgets. Findings 11 to 16 came from a second reading of the architecture, and
findings 17 to 20 from the Murphi model of the retransmission protocol.
Findings 21 to 27 came from the pipeline model, from the top-level tests of
retransmission, formats and faults, and from reading the changes of this
release against the specification. Findings 28 and 29 came from the
loss-recovery test, the second at a seed other than the bench's own.
Findings 30 to 33 came from running every bench on macro models that return
unknown data where the macros' views state no value, from a probe of the
bank and from a review of the egress's area. Findings 34 to 36 came from
reading the known limits of this release against the rule that a release has
no hang or lost operation. Findings 37 to 39 came from reading the full-design
synthesis, the size of the decision stage and the age of the protocol models'
last run. Findings 40 and 41 came from reading the specification against
the RTL, and from top-level tests of requests that meet, before the release.
Finding 42 came from a review of the fault counts under a burst of bad
headers. Each finding was shown with a failing case. The fix is
part of the specification (Coonoor-INR Interface Specification) or of the
microarchitecture (Coonoor-INR Design Description).

Findings
========

The findings are listed in the following table. The last column names the
bench and test, or the run, that covers the finding, in the form
``bench::test``. Where no such test exists yet, it says so.

.. list-table::
   :header-rows: 1
   :widths: 4 22 7 27 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A replay or upward resend reads a slot before its last store or merge
       has been written, and returns the old partial.
     - High
     - A data-complete bit per operation, set by the egress's send-done for
       the send that ends the phase. Replays and resends wait for it, and
       earlier duplicates are dropped and counted.
     - ``pipe::test_contribution_in_every_state``,
       ``pipe::test_other_packets_in_every_state``,
       ``top::test_resend_crosses_result``, ``top::test_parent_retx_every_state``
   * - 2
     - A double-bit error during the completing merge still sends the word to
       the parent as good data, and an error found by a replay aborts a result
       that every other child already holds.
     - High
     - Final-beat events and read-backs carry poison, and a packet with a
       poisoned beat ends with the discard flag. Memory-error events abort
       only from COLLECT and UPWAIT. A poisoned retained operation answers
       duplicates with an ABORT and a fault record.
     - ``bank::test_ecc_merge``, ``bank::test_ecc_read_back``, ``egress::test_poison``,
       ``pipe::test_poisoned_sends``, ``top::test_ecc_double_bit_last_merge``,
       ``top::test_ecc_poisoned_retain``
   * - 3
     - A group destroyed with a resend in flight and created again accepts the
       old contribution into its new operation of the same sequence.
     - High
     - Destroy drains, then the group stays closed for one retention time and
       answers every packet with a stale NACK. Create returns CLOSING
       meanwhile.
     - ``pipe::test_destroy_and_recreate``, ``top::test_group_lifecycle``
   * - 4
     - An aborted operation has no state. A late resend reopens it and the
       base never passes it, so the group stops after eight operations.
     - High
     - ABORTED state without a slot, released like RETAIN. A contribution to
       it gets an ABORT.
     - ``pipe::test_contribution_in_every_state``, ``pipe::test_release_and_base_advance``
   * - 5
     - Deadlines checked by the wheel are seen up to a turn late and slip a
       turn when the control queue is full, so aborts come well after four
       timeouts.
     - High
     - One retry budget and one abort deadline per operation, re-armed from
       the previous deadline, armed one wheel period plus the event latency
       early, held when they cannot be issued. Minimum timeout 1,024 cycles.
       Room in the control queue is reserved for aborts.
     - ``retx::test_deadline_windows``, ``retx::test_held_event``,
       ``retx::test_retry_and_abort``, ``pipe::test_timer_room``,
       ``top::test_retry_deadlines``, ``top::test_retry_budget``
   * - 6
     - A beat of an aborted operation writes back after its slot was freed and
       marks a word valid for the next owner.
     - High
     - The generation is checked again at write-back and gates the write, the
       valid bit and the final-beat event. It is also part of the hazard
       compare.
     - ``bank::test_free_under_traffic``, ``bank::test_free_near_write``
   * - 7
     - A completing header waits for a send context in the shared event
       pipeline while the send-done events that would free one wait behind it.
     - High
     - The event pipeline never waits for a context. A send that finds none
       waits in the egress's pending-send queue, and send-done events have a
       queue of their own that never fills.
     - ``egress::test_context_exhaustion``, ``egress::test_done_backpressure``
   * - 8
     - The throughput budget leaves out result traffic, so the non-root test
       cannot reach the target.
     - High
     - The throughput test runs at the root, in lockstep and at random
       offsets. The non-root figure is measured and reported.
     - ``top::test_throughput``, ``top::test_throughput_nonroot``
   * - 9
     - Four children of one slot in lockstep serialize on one word and cap the
       rate near 2,180 bits per cycle with a four-entry collision queue.
     - Medium
     - A collision queue of 16 entries, each compared with every incoming
       beat, with the lockstep pattern in the throughput test.
     - ``bank::test_lockstep_rate``, ``xbar::test_throughput_lockstep``, ``top::test_throughput``
   * - 10
     - A 64-slot bank with its ALU inside is too large for unit layout.
     - Medium
     - The ALU is a separate instance beside the bank, laid out on its own at
       a reduced lane count.
     - ``make pnr UNIT=inr_alu``, which routes the ALU at four lanes. The
       64-slot bank has not finished detailed routing
       (``make pnr UNIT=inr_bank``), so its side is not covered yet
   * - 11
     - A truncated contribution, or a lost merge count, leaves words that
       never become final, so a send context waits forever and the slot is
       never freed.
     - High
     - The ingress pads a truncated packet with poisoned beats up to its
       element count. A merge into a word whose metadata is uncorrectable
       always raises a poisoned final-beat event.
     - ``ingress::test_truncation_and_overlength``, ``bank::test_ecc_merge``,
       ``top::test_truncated_and_overlength``, ``top::test_ecc_double_bit_last_merge``
   * - 12
     - ABORTED entries and closing groups have no slot and so no timer, so the
       window and a destroy never finish.
     - High
     - A per-group deadline wheel, armed at each abort and at the start of
       the closed period, releases ABORTED entries and frees a closed group.
     - ``pipe::test_group_deadline_markers``, ``retx::test_deadline_windows``
   * - 13
     - An operation released by s + 4 while an older one is still open falls
       back to IDLE, so a late duplicate reopens it and the base stops on it.
     - High
     - RELEASED state without a slot, answered with a stale NACK. The base
       advances past consecutive RELEASED entries.
     - ``pipe::test_release_and_base_advance``, ``top::test_decision_cells``
   * - 14
     - Two child engines abort an operation that is still IDLE at their
       parent, which drops the ABORT, so the operation never closes and the
       group stops.
     - High
     - An ABORT for an IDLE operation inside the window enters ABORTED
       without a slot and is forwarded as in COLLECT.
     - ``pipe::test_other_packets_in_every_state``, ``pipe::test_parent_abort_opens_nothing``
   * - 15
     - At the root, an uncorrectable error during the last merge lands after
       the operation entered RETAIN, so nothing aborts it and no child is
       told.
     - High
     - A poisoned root multicast or result multicast aborts the operation:
       ABORT to every child, a fault record, ABORTED.
     - ``pipe::test_poisoned_sends``, ``top::test_ecc_double_bit_last_merge``
   * - 16
     - Egress backpressure that holds every send context stops every group on
       every ingress behind the shared event pipeline.
     - High
     - The pending-send queue in the egress (one entry per slot and 64 for
       replays and resends) takes the send, and the payload is released. A
       replay or resend that finds no context and 64 others waiting is
       dropped and counted.
     - ``egress::test_context_exhaustion``, ``egress::test_retry_queue_limit``,
       ``top::test_egress_backpressure``, ``top::test_replay_burst_busy_ports``,
       ``top::test_replay_waiting_limit``
   * - 17
     - An upward partial or a multicast finishes after its operation was
       aborted or released, and its send-done acts on an entry that has moved
       on.
     - High
     - A send-done changes the operation only if the entry still holds it in
       the phase that started the send. Otherwise it only returns the slot
       reference.
     - ``pipe::test_send_done_after_abort_and_release``,
       ``pipe::test_root_multicast_done_after_release``
   * - 18
     - An ABORT echoed back down, or a late stale NACK, arrives after its
       entry was released and the base moved on.
     - Medium
     - Packets other than contributions that are older than the base or past
       the window are dropped and counted. A NACK outside UPWAIT is dropped.
     - ``pipe::test_late_packets_outside_window``
   * - 19
     - Every child aborts the base operation on its own and moves on, so the
       base entry stays IDLE and the group stops after eight operations.
     - High
     - Completion of s + 4 also releases an IDLE s, and the group deadline
       releases an IDLE base entry once a later entry was opened from below.
     - ``pipe::test_idle_base_released_by_completion``,
       ``pipe::test_idle_base_group_deadline``
   * - 20
     - The parent's ABORT opens an IDLE entry, and the group deadline then
       releases the base operation before its children have contributed.
     - Medium
     - Only an entry opened by a child's contribution or ABORT sets its
       opened-from-below bit, and the group deadline releases an IDLE base
       entry only once such an entry exists. The parent's ABORT still arms
       the deadline, as every abort does.
     - ``pipe::test_parent_abort_opens_nothing``
   * - 21
     - Three contributions open operations one, two and three cycles apart
       with two slots left. The allocation at P5 can take a candidate that an
       event one stage ahead has already taken.
     - High
     - Every taker ahead of the reader is passed over at P3, P4 and P5. The
       checker bound into inr_slot asserts that no candidate and no
       allocation is a slot that has an owner or waits in the return queue.
     - ``pipe::test_alloc_near_empty``
   * - 22
     - Uncorrectable errors in five slots of one bank in one cycle burst.
       The four-entry poison queue drops the fifth event, and its operation
       waits until its own send-done.
     - Medium
     - A poison-pending bit per slot, with the slot's generation, drained
       one per cycle into the owner lookup. No event is lost.
     - ``pipe::test_poison_burst``, ``top::test_ecc_poison_burst``
   * - 23
     - The completing partial waits in the egress output queue with TREADY
       low, and the parent's RETRANSMIT_REQUEST arrives. The send-done has
       already set data complete, so a partial that never left is resent.
     - Medium
     - A send is reported finished when its last beat is transferred at
       TLAST, so data complete stays clear until then.
     - ``top::test_parent_retx_every_state``, ``egress::test_done_after_last_beat``
   * - 24
     - Forty duplicates of a retained operation meet an egress with every
       send context busy. Dropped replays are counted in REPLAYS as well as
       SEND_DROPPED.
     - Low
     - REPLAYS and RESENDS step when the egress takes the send.
     - ``top::test_faults_and_counters``, ``top::test_egress_backpressure``
   * - 25
     - A final-beat event reaches the egress before its send request, for
       example after a long stall of the event pipeline. The event is lost
       and the packet waits for a beat that has already passed.
     - Medium
     - The egress records early final events per slot and generation, and a
       send bound later to that slot reads its beats back.
     - ``egress::test_early_events``, ``egress::test_early_event_gap``
   * - 26
     - RETENTION is written below four times TIMEOUT. A child that lost the
       result exhausts its retries after the slot is released, gets a stale
       NACK and aborts an operation its siblings completed.
     - Medium
     - The register file refuses such a write with SLVERR and keeps both
       registers.
     - ``csr::test_retention_rule``, ``top::test_retention_rule``
   * - 27
     - An FP32 RESULT reaches a group of a narrow type. Its multicast header
       leaves before the data is narrowed, so the narrowing flags cannot be
       ORed into it.
     - Low
     - The specification gives a result multicast the RESULT's own flags.
     - ``top::test_wide_result_narrowed``
   * - 28
     - A replay waits only in an empty pending-send queue. Under 1% result
       loss a child that lost its result has every replay dropped behind
       busy contexts, gives up, and the operation ends with no result and
       no abort at that child.
     - High
     - Up to 64 replays and resends wait in the queue, which has room for
       576 entries. The per-slot count of outstanding sends is widened to
       seven bits for them.
     - ``top::test_loss_recovery``, ``top::test_replay_burst_stalled``,
       ``top::test_replay_waiting_limit``, ``egress::test_retry_queue_limit``
   * - 29
     - An upward resend waits for a context while the parent's RESULT is
       stored into the same slot. The RESULT's final-beat events match the
       resend's context by slot and generation, and the resend carries
       part of the result upward.
     - High
     - Resend contexts take no final-beat events and read every beat back.
       A resend that reads back a stored beat ends with the discard flag.
     - ``egress::test_resend_stored``, ``top::test_resend_waits_for_result``
   * - 30
     - The owner table's read data is used in cycles after its read, which
       the register-file macros do not promise. With a model that gives
       unknown data between reads, truncation and poison events are matched
       against a random owner.
     - High
     - The owner lookup keeps its result in a hold register, and an
       allocation of the looked-up slot in the lookup cycle is bypassed.
     - ``pipe::test_alloc_near_empty``, ``pipe::test_reads_that_meet_writes``
   * - 31
     - A read-back issues while a merge writes the same word, or a merge
       reads a word that a read-back is repairing. The macro returns
       undefined data, which decodes as wrong data or as an uncorrectable
       error, so partials leave with the discard flag.
     - High
     - The bank holds the written word for one cycle and replaces the read
       data with it when the addresses matched.
     - ``bank::test_read_back_meets_merge_write``,
       ``bank::test_read_back_meets_first_write``, ``bank::test_merge_meets_scrub_write``
   * - 32
     - A merge issued one to nine cycles behind a read-back that repairs the
       same word finds the same error, so the error is counted twice and the
       slot gets a second poison report.
     - Medium
     - The read-back is put in shadow and leaves the count and the repair to
       the merge.
     - ``bank::test_merge_behind_scrub``
   * - 33
     - Eight egress flag units narrow final-beat and read-back data again
       only for their flags, and a context waits while its flags are in
       flight. The narrowing logic is built three times.
     - Low
     - A word's narrowing flags are computed once by the bank's ALU as the
       word becomes final and stored in its metadata. The egress only ORs
       them into the send context.
     - ``top::test_flags_bound_at_completion``,
       ``top::test_flags_bound_during_merge``, ``bank::test_narrow_flags_random``
   * - 34
     - A read-back is offered to one bank in every cycle. A cycle that takes
       a read-back takes no beat at the port, and the lowest ready
       collision-queue entry always goes first, so new beats and a
       high-numbered ready entry can wait without bound.
     - High
     - After four cycles in a row in which a ready entry or a beat with queue
       room gives way, the next cycle with no due entry is a merge turn, in
       which read-backs are refused. Ready entries are picked round robin.
     - ``bank::test_merges_behind_read_backs``
   * - 35
     - Six replays or resends that find no send context and 64 retries
       already waiting reach the egress while a send-done waits at the
       event arbiter. Each drop writes its send-done at once, and a reserve
       of four entries leaves no proved room for the last two.
     - Medium
     - The reserve is sized from the depth of the event pipeline (six
       events), because the arbiter grants a waiting send-done ahead of
       every event that can make a send.
     - ``egress::test_drop_reserve_limit``, ``egress::test_drop_reserve_full``,
       ``make formal`` (``inr_egress.glue``)
   * - 36
     - Reset is asserted while a write and a read response are held. BVALID,
       RVALID and the interrupt are registers, so they stay high in the
       first cycle of reset.
     - Low
     - Both valids and the interrupt are gated with the reset, as the ready
       outputs are.
     - ``top::test_reset_with_responses_held``,
       ``csr::test_reset_with_responses_held``
   * - 37
     - At 32 lanes the path from an ALU's type and result registers through
       every lane's narrowing classification and their OR into the bank's
       final-event register has 39 levels, and no layout holds it. A 32-lane
       ALU synthesized alone fails setup by 53 ps at its flag output.
     - Medium
     - The ALU decodes the type into format fields a stage early and
       registers the OR of the lanes' flags. The bank ORs the flags into the
       metadata in the write stage, and the final-beat event leaves one cycle
       after the write.
     - ``alu::test_narrow_flags_directed``, ``bank::test_narrow_flags_adjacent``,
       ``bank::test_final_merge_forwarded_successor``,
       ``bank::test_poison_report_before_final_event``, ``top::test_flag_each_lane``,
       ``top::test_latency``,
       ``make synth UNIT=inr_alu VERILOG_TOP_PARAMS="NUM_LANES 32"``
   * - 38
     - The decision stage is one always_comb of about 560 lines over every
       opcode and entry state, in a file of about 665 lines of logic, so a
       slip in one opcode's arm is hard to find by reading.
     - Low
     - The decision is split into header, slot, timer and command parts,
       each a submodule of its own. A Yosys miter over every input found the
       old and new decision modules equivalent.
     - ``make formal`` (``inr_track.decide``), ``pipe::test_random_traffic``,
       ``top::test_decision_cells``, ``top::test_decision_cells_mixed``
   * - 39
     - The pipeline model gave a context or track read of the row written in
       the same cycle its old contents, checked timer and poison events
       against one generation for all copies, and had no stale event that
       meets a reallocation. The RAM read rule makes such a read undefined,
       and the RTL checks generations in the track copy, so the model no
       longer described the event pipeline that it checks.
     - Medium
     - The model follows the read rule, the track copy's generation, the
       free list's skips by position and stale events carrying the new
       owner. Removing any one of its ten forwarding and skip rules makes it
       fail.
     - ``make model``, ``top::test_model_cases``
   * - 40
     - At a node that is not the root, child ABORTs for open operations on
       consecutive events, with the control queue full, each drop two
       packets. The counter input took one drop a cycle and kept the rest in
       a three-bit backlog, which wrapped, so CTRL_DROPPED lost counts.
     - Low
     - The event pipeline passes the number of packets dropped, 0 to 2, to
       the counters, which add several pulses a cycle.
     - ``pipe::test_control_drops_in_a_burst``, ``fault::test_counters``
   * - 41
     - A contribution whose first beat is accepted one or two cycles before
       the write of GRP_CMD create was merged into the new group, and one
       ahead of a destroy got a stale NACK. The specification said that a
       packet accepted before the write never sees the command.
     - Low
     - None in the RTL, because ordering a command behind every header
       accepted before it would need a count of the headers in each ingress.
       The specification now gives the pipeline's timing (three cycles with
       no other packet in an ingress) and leaves the order free otherwise.
     - ``top::test_command_meets_traffic``
   * - 42
     - A burst of bad headers on all four ingresses, with the fault queue
       unread, filled the four-entry record queues of the ingresses. A record
       dropped there was not counted in FAULT_OVERFLOW, so the records read
       plus FAULT_OVERFLOW fell short of the header-error counters.
     - Low
     - Each ingress reports a drop as a registered one-cycle pulse. The fault
       unit adds its own loss and the four pulses to FAULT_OVERFLOW in one
       step, up to five a cycle.
     - ``top::test_header_error_burst``, ``fault::test_overflow_five_sources``
