=====================================
Coonoor-INR Interface Specification
=====================================

.. sectnum::

Overview
========

Coonoor-INR is one node of an in-network reduction tree inside a 64-port
switch. Children send contributions for an operation of a group. The engine
reduces them element by element into an accumulator slot and sends the
partial result to its parent, or, at the root, keeps it as final. The final
result comes back from the parent (or is final at once at the root), is stored
in the slot and is multicast to the children. The slot is then retained so
that a child that lost the result can be answered with a replay.

The block has one clock, ``i_clk``, specified at 575 MHz, and one synchronous
active-low reset, ``i_rst_n``. Every transfer uses a valid/ready handshake.

Ports
=====

The ports of ``inr_top`` are listed in the following table. Ingress and egress
ports exist once per switch pipeline slice, with n from 0 to 3.

=====================  =====  ===========  ==================================================
Port                   Dir    Width        Description
=====================  =====  ===========  ==================================================
``i_clk``              in     1            Clock
``i_rst_n``            in     1            Synchronous reset, active low
``i_rxn_tvalid``       in     1            Ingress n AXI4-Stream TVALID
``o_rxn_tready``       out    1            Ingress n TREADY
``i_rxn_tdata``        in     1024         Ingress n TDATA, byte 0 in bits 7:0
``i_rxn_tkeep``        in     128          Ingress n TKEEP
``i_rxn_tlast``        in     1            Ingress n TLAST
``o_txn_tvalid``       out    1            Egress n TVALID
``i_txn_tready``       in     1            Egress n TREADY
``o_txn_tdata``        out    1024         Egress n TDATA
``o_txn_tkeep``        out    128          Egress n TKEEP
``o_txn_tlast``        out    1            Egress n TLAST
``o_txn_tuser``        out    66           Egress n TUSER (section 3.4)
``i_axil_awvalid``     in     1            AXI4-Lite write address valid
``o_axil_awready``     out    1            AXI4-Lite write address ready
``i_axil_awaddr``      in     12           AXI4-Lite write address
``i_axil_wvalid``      in     1            AXI4-Lite write data valid
``o_axil_wready``      out    1            AXI4-Lite write data ready
``i_axil_wdata``       in     32           AXI4-Lite write data
``i_axil_wstrb``       in     4            AXI4-Lite write strobes
``o_axil_bvalid``      out    1            AXI4-Lite write response valid
``i_axil_bready``      in     1            AXI4-Lite write response ready
``o_axil_bresp``       out    2            AXI4-Lite write response
``i_axil_arvalid``     in     1            AXI4-Lite read address valid
``o_axil_arready``     out    1            AXI4-Lite read address ready
``i_axil_araddr``      in     12           AXI4-Lite read address
``o_axil_rvalid``      out    1            AXI4-Lite read data valid
``i_axil_rready``      in     1            AXI4-Lite read data ready
``o_axil_rdata``       out    32           AXI4-Lite read data
``o_axil_rresp``       out    2            AXI4-Lite read response
``o_irq``              out    1            Level interrupt, high while the fault queue holds
                                           a record and the interrupt is enabled
=====================  =====  ===========  ==================================================

The AXI4-Lite port has no AWPROT or ARPROT. WSTRB is ignored and every write
is a full 32-bit write. Addresses are byte addresses, and bits 1:0 are
ignored. ``o_irq`` is a register, so it follows the fault queue and
IRQ_ENABLE one cycle late.

Switch port p belongs to pipeline slice p / 16. The testbench sends a packet
from switch port p on ingress p / 16. The engine may place any outgoing packet
on any egress port, because the traffic manager routes by TUSER. A packet
never changes egress port part way through.

Packets
=======

Header
------

Every packet starts with a 32-byte aggregation header. Byte 0 of a packet is
TDATA[7:0] of its first beat, and multi-byte fields are little-endian. The
fields are listed in the following table.

======  ======  ==================  ===========================================================
Byte    Bits    Field               Values
======  ======  ==================  ===========================================================
0       7:0     opcode              1 CONTRIBUTION, 2 RESULT, 3 RETRANSMIT_REQUEST, 4 ABORT,
                                    5 NACK. Others are invalid
1       2:0     type                0 FP32, 1 BF16, 2 FP16, 3 E4M3, 4 E5M2, 5 INT32.
                                    6 and 7 are invalid
1       3       reserved            0
1       5:4     operator            0 sum, 1 min, 2 max. 3 is invalid
1       6       direction           0 upward (child to parent), 1 downward (parent to child)
1       7       reserved            0
2-3     15:0    group               0 to 1,023
4-5     15:0    sequence            Operation sequence number, serial-number arithmetic
6       7:0     sender rank         0 to 63
7       3:0     exception flags     bit 0 saturated, bit 1 inexact, bit 2 overflow,
                                    bit 3 invalid
7       7:4     reserved            0
8-9     15:0    element count       1 to 1,024 for CONTRIBUTION and RESULT
10      7:0     NACK reason         0 none, 1 no slot, 2 window, 3 stale
11-27           reserved            0
28-31   31:0    CRC-32C             Over bytes 0 to 27
======  ======  ==================  ===========================================================

Reserved fields are sent as zero and ignored on receipt.

The CRC is CRC-32C (Castagnoli polynomial 0x1EDC6F41, used reflected as
0x82F63B78) over header bytes 0 to 27 in order, each byte least significant
bit first, with initial value 0xFFFFFFFF and a final XOR of 0xFFFFFFFF. The
32-bit result is stored little-endian in bytes 28 to 31. The string
"123456789" gives 0xE3069283.

The sender rank of an upward packet is the sender's switch port at this node,
and it must be a member of the group's children mask. The engine sends
upward with the rank that the control plane wrote into the group context.
Downward packets carry the sending node's upward rank (0 at the root), and a
receiver checks only that it is below 64.

Payload
-------

CONTRIBUTION and RESULT packets carry a payload after the header. Element i
lies at byte 32 + i times the element size, which is 4 bytes for FP32 and
INT32, 2 for BF16 and FP16, and 1 for E4M3 and E5M2. A packet of n elements is
therefore 32 + n times the size bytes long. TKEEP is all ones on every beat
but the last and contiguous from byte 0 on the last. RETRANSMIT_REQUEST (RETX_REQUEST in
tables), ABORT and NACK are header-only packets of one beat.

A contribution carries either the group's type or its accumulation type
(FP32 for the floating-point types, INT32 for INT32). An engine always sends
its upward partial in the accumulation type and its RESULT in the group's
type, and it accepts a RESULT in either. The engine accumulates every
floating-point type in FP32 and narrows the final result to the group's type
when it multicasts it. FP32 min and max are the minimum and maximum operations
of IEEE 754-2019, in which a NaN operand gives the canonical NaN and -0 is
below +0. A NaN in a reduction result is the canonical NaN 0x7FC00000,
whatever its operands.

Narrowing rounds to nearest, ties to even, and keeps subnormals. The rules
at the edges of each format are listed in the following table, where the
largest finite values are 3.3895e38 (BF16), 65,504 (FP16), 448 (E4M3) and
57,344 (E5M2).

.. list-table::
   :header-rows: 1
   :widths: 43 26 31

   * - FP32 value
     - BF16 and FP16
     - E4M3 and E5M2
   * - Finite, rounds beyond the largest finite value
     - Infinity of its sign, flags overflow and inexact
     - Largest finite of its sign, flags saturated and inexact
   * - Infinity
     - Infinity of its sign
     - E5M2: infinity of its sign. E4M3: 448 of its sign, flag saturated
   * - NaN
     - Canonical NaN
     - Canonical NaN
   * - Finite, not exact in the type
     - Rounded, flag inexact
     - Rounded, flag inexact

The canonical NaNs are 0x7FC0 (BF16), 0x7E00 (FP16), 0x7F (E4M3) and 0x7E
(E5M2), and a narrowed NaN raises flag invalid. The header of a root
multicast, and of its replays, carries the OR of the flags of the FP32 result
and those raised by narrowing its elements. A result multicast and its
replays carry the flags of the parent's RESULT unchanged, because the header
leaves before the data is narrowed. A RESULT received in a narrow type is
widened exactly, stored in FP32 and narrowed again for its multicast, so its
elements come back with the bits they arrived with. A NaN is the exception,
because it comes back as the canonical NaN of the type.

Header and length errors
------------------------

Each ingress checks every header in the order of the following table. The
first check that fails drops the packet with its payload, increments the
named counter and writes a fault record of the named kind (section 6).

=====  ============================================================  ==============
Order  Check                                                         Fault kind
=====  ============================================================  ==============
1      First beat has 32 or more bytes, every non-last beat is        HDR_LENGTH
       full, and TKEEP on the last beat is contiguous from byte 0
2      CRC-32C matches                                               HDR_CRC
3      Opcode is 1 to 5                                              HDR_OPCODE
4      Group is below 1,024 and sender rank below 64                  HDR_MEMBERSHIP
5      Type is 0 to 5 (CONTRIBUTION and RESULT only)                 HDR_TYPE
6      Operator is 0 to 2 (CONTRIBUTION and RESULT only)             HDR_OPERATOR
7      Element count is 1 to 1,024 (CONTRIBUTION and RESULT only)    HDR_COUNT
=====  ============================================================  ==============

The event pipeline then checks the header against the group context. These
checks are listed in the following table.

==============================================================  ==============
Check                                                           Fault kind
==============================================================  ==============
The group exists (state ACTIVE or CLOSING)                      HDR_MEMBERSHIP
An upward packet's sender rank is in the children mask          HDR_MEMBERSHIP
A downward packet's group is not the root                       HDR_MEMBERSHIP
The type is the group's type or its accumulation type           HDR_TYPE
The operator is the group's operator                            HDR_OPERATOR
The element count equals the operation's element count          COUNT_MISMATCH
==============================================================  ==============

A framing error after the first beat (a beat other than the last that is not
full, or TKEEP not contiguous on the last beat) is found after the header has
been handled. A packet that passed the ingress checks is counted and recorded
as HDR_LENGTH, cut before that beat, and then truncated if the bytes it kept
end before its element count. A packet that failed them gets no second record.

The element count of an operation is set by its first accepted
contribution, and it is checked only while the operation holds a slot
(COLLECT, UPWAIT or RETAIN). Type, operator and count are checked only for
CONTRIBUTION and RESULT.

A packet whose payload ends before its element count is truncated. The
ingress pads the operation up to its element count with beats marked as
poisoned, so every word of the slot still reaches its expected merge count,
and it raises a truncation event for the slot (section 4.7). An element
that arrived only in part counts as missing. Received lanes keep their values
and missing lanes are +0. A payload longer
than its element count is accepted, the excess bytes are ignored, and the
OVERLENGTH counter is incremented once per packet. A header-only packet longer
than 32 bytes is handled the same way.

Egress packets and TUSER
------------------------

The engine sends the packets listed in the following table. Upward data
packets are in the accumulation type. Downward data packets are in the
group's type.

=====================  ============  =========  =====================  ====================
Packet                 Opcode        Direction  Destination            Exception flags
=====================  ============  =========  =====================  ====================
Upward partial         CONTRIBUTION  up         Parent port            0
Upward resend          CONTRIBUTION  up         Parent port            0
Root multicast         RESULT        down       Children mask          OR over the result
Result multicast       RESULT        down       Children mask          From the parent's
                                                                       RESULT
Replay                 RESULT        down       Sender's port          As multicast
NACK                   NACK          reverse    Sender's port          0
ABORT down             ABORT         down       Children mask          0
ABORT to one child     ABORT         down       Sender's port          0
ABORT up               ABORT         up         Parent port            0
Retransmit request     RETX_REQUEST  down       Missing children       0
Forwarded request      RETX_REQUEST  down       Children mask          0
=====================  ============  =========  =====================  ====================

Every outgoing header carries the group, the operation's sequence number and
the group's operator. Data packets carry the element count of the operation.
Header-only packets carry the group's type and an element count of 0.

A retransmit request is one multicast packet. Its replication bitmap is the
children mask with the bits of the children whose contributions have arrived
cleared, so every missing child gets one copy and no other child gets one.
An upward resend reads the partial back from the slot and is sent as the
upward partial was. The parent's RESULT can be stored while a resend waits for
a send context or is being read back. A beat read back after its store holds
the result, not the partial, so such a resend ends with the discard flag.

TUSER is constant for a packet except for the discard flag. Its fields are
listed in the following table.

=======  ================  ==================================================================
Bits     Field             Meaning
=======  ================  ==================================================================
63:0     destination       Replication bitmap when bit 64 is set, otherwise the destination
                           switch port in bits 5:0 with bits 63:6 zero
64       multicast         Set for a multicast
65       discard           Valid on TLAST. Set when the packet carried a poisoned beat, or
                           an upward resend read back a beat of the stored RESULT, so the
                           traffic manager drops it
=======  ================  ==================================================================

Groups and Operations
=====================

Group context
-------------

The control plane creates a group with the configuration listed in the
following table (register map in section 5).

===============  ==========================================================
Field            Meaning
===============  ==========================================================
children         64-bit mask of the switch ports of the group's children
parent port      Switch port toward the parent (not used at the root)
upward rank      Sender rank written into upward packets
root             This node is the root of the tree
type             Element type of the group
operator         Sum, min or max
quota            Slots reserved for the group, 0 to CONFIG 15:0 (slots)
===============  ==========================================================

A created group starts with its window base at the sequence written in
GRP_BASE, normally 0. A control plane that restarts a group on a running tree
writes the sequence its children will send next. Its state is
ACTIVE until a destroy command, then CLOSING, and then FREE again.

Window
------

Each group has a window of eight operations, from its base to base + 7.
Sequence numbers are 16-bit and compared in serial-number arithmetic: a packet
with sequence q has distance d = (q - base) mod 65,536. If d is below 8 the
packet belongs to window entry q mod 8. If d is 8 or more and below 32,768 the
packet is past the window. If d is 32,768 or more the packet is older than
the base.

A child has at most four operations of a group outstanding. It contributes to
operation s + 4 only after it has received the result of s. The same holds
for an engine as a child of its parent.

Operation states
----------------

Each window entry has one of the states listed in the following table.

=========  ========================================================================
State      Meaning
=========  ========================================================================
IDLE       No packet seen, no slot
COLLECT    Slot allocated, waiting for children
UPWAIT     Partial sent to the parent (not at the root)
RETAIN     Result stored and multicast to the children
ABORTED    Operation aborted, slot freed
RELEASED   Operation finished and released while an older entry is still open,
           no slot
=========  ========================================================================

Each entry with a slot also has an arrival bitmap, the element count, a
data-complete bit, the exception flags of the result and a poison bit.

When the bitmap of an operation in COLLECT equals the children mask, the
operation is complete. At a node that is not the root it enters UPWAIT and the
partial is sent upward. At the root it enters RETAIN and the result is
multicast. In both cases entry s - 4, if it is in RETAIN or ABORTED, is
released: it becomes RELEASED and its slot is freed, because every child has
proven receipt of s - 4 by contributing to s.

An entry in RETAIN is also released when its retention time expires, and an
ABORTED entry when the group's deadline expires (section 4.6). When the entry
at the base is RELEASED, the base advances past every consecutive RELEASED
entry, and each entry passed becomes IDLE for the sequence number eight
higher.

An entry whose base operation never opened can also block the window, when
every child aborted it on its own and moved on. Completion of s + 4 therefore
also releases an IDLE entry s. Each entry has an opened-from-below bit, set
when a child's contribution or a child's ABORT opens it. When an entry past
the base is opened from below while the base entry is IDLE, the group's
deadline is armed, and at its expiry the IDLE base entry is released. One
expiry releases at most one IDLE entry, and the next opening from below arms
the deadline again. An entry opened only by the parent's ABORT proves nothing
about the children, and its opened-from-below bit stays clear. The deadline
that such an abort arms therefore releases the IDLE base entry only when
another entry was opened from below. Nothing arms the deadline during a
closed period.

The data-complete bit is cleared when the entry enters UPWAIT or RETAIN. It is
set when the egress reports that the send that ends the phase has finished:
the upward partial in UPWAIT, the root multicast, or the multicast of a
stored RESULT. A send has finished when its egress port has transferred its
last beat (TLAST with TREADY), so the bit stays clear while that beat waits
for TREADY. Replays and upward resends are sent only once it is set.

Packet handling
---------------

A packet that passes the header checks is handled according to the state of
its operation, as listed in the following table. "Fault" means a fault record
of the named kind (section 6).

.. list-table::
   :header-rows: 1
   :widths: 19 29 52

   * - Packet
     - State
     - Action
   * - CONTRIBUTION
     - IDLE
     - Allocate a slot, own quota first, then the shared pool. Enter COLLECT and accept.
       With no slot, NACK (no slot) and drop. A CLOSING group NACKs (stale) with fault
       STALE instead. Slots that a group holds beyond its quota count against the shared
       pool, so a freed slot returns to the pool first
   * - CONTRIBUTION
     - COLLECT, bit clear
     - Accept and set the bit. A full bitmap completes the operation
   * - CONTRIBUTION
     - COLLECT or UPWAIT, bit set
     - Drop and count as a duplicate
   * - CONTRIBUTION
     - RETAIN, data complete
     - Replay the result to the sender. If the slot is poisoned, ABORT to the sender and
       fault POISONED_RETAIN instead
   * - CONTRIBUTION
     - RETAIN, not data complete
     - Drop and count as a duplicate
   * - CONTRIBUTION
     - ABORTED
     - ABORT to the sender
   * - CONTRIBUTION
     - RELEASED
     - NACK (stale) and fault STALE
   * - CONTRIBUTION
     - Older than the base
     - NACK (stale) and fault STALE
   * - CONTRIBUTION
     - Past the window
     - NACK (window)
   * - RESULT
     - UPWAIT
     - Store the payload, multicast it to the children, enter RETAIN with the RESULT's
       flags
   * - RESULT
     - Any other
     - Drop and count as unexpected
   * - RETX_REQUEST
     - UPWAIT, data complete
     - Resend the partial upward
   * - RETX_REQUEST
     - IDLE inside the window
     - Forward the request to all children
   * - RETX_REQUEST
     - Any other
     - Drop and count as unexpected
   * - NACK
     - UPWAIT
     - Stale: abort down (not up), fault ABORT_RECEIVED. Any other reason: resend at the
       next retry
   * - NACK
     - Any other
     - Drop and count as unexpected
   * - ABORT
     - IDLE inside the window, COLLECT or UPWAIT
     - Abort down to the children, and up unless it came from the parent or this is the
       root. Fault ABORT_RECEIVED, free the slot, enter ABORTED
   * - ABORT
     - Any other
     - Drop and count as unexpected
   * - Other than CONTRIBUTION
     - Older than the base or past the window
     - Drop and count as unexpected

A CONTRIBUTION must be upward, and a RESULT, RETX_REQUEST or NACK downward.
Outside a closed period, a packet in the other direction is dropped and
counted as unexpected. Replies (NACK and ABORT to one sender) go back to the
sender's port in the opposite direction, which is the parent port for a
downward packet. In a CLOSING group's closed period every packet that passes
the header checks, in either direction, gets a stale NACK and fault STALE.

An accepted CONTRIBUTION or RESULT has its payload released into the banks.
Every other packet's payload is dropped. A contribution that finds no slot is
NACKed and never held, so the ingress never waits for a slot.

Completion, cut-through and multicast
-------------------------------------

The completing contribution's header fills the bitmap before its payload is
merged. At a node that is not the root the upward partial is sent at once:
its header leaves first, and each beat follows as soon as every child's beat
of that index has been merged. At the root the result is multicast once every
beat is final, with the OR of the exception flags of the whole result in its
header. A stored RESULT is multicast as it is written, with the RESULT's
flags, and only words written by that store are sent.

Every send request ends in exactly one send-done report from the egress. A
send-done changes the operation only if its entry still holds that operation
in the phase that started the send (same slot and generation, UPWAIT for an
upward partial, RETAIN for a multicast). Otherwise it only returns the send's
reference to the slot, which may then be freed.

A packet that carries a poisoned beat ends with the discard flag. When the
send that ends a phase (upward partial, root multicast or result multicast)
carried a poisoned beat, the operation is aborted: ABORT down to the children,
and up unless this is the root or the operation was in RETAIN, fault POISON,
slot freed, ABORTED. An uncorrectable memory error found while the operation
is in COLLECT or UPWAIT aborts it the same way at once. In RETAIN such an
error marks the slot poisoned, so later duplicates get an ABORT.

When no send context is free at completion, the send waits in a pending-send
queue and the payload is still released. The send then reads the slot back
when a context frees. A replay or resend that finds no free context waits in
the same queue while fewer than 64 replays and resends wait there, and is
otherwise dropped and counted, and its sender retries. The queue has room for
512 sends that end a phase (one per slot of the full size, in every build) and
the 64 replays and resends, because the slot of a replay or resend has already
finished its phase. Sends leave the queue in the order in which they entered
it.

Timers
------

The TIMEOUT, RETRIES and RETENTION registers set the retransmission timeout,
the retry budget and the retention time, in cycles. Deadlines are checked by a
wheel that visits every slot once per 512 cycles and every group once per
1,024 cycles, whatever the build's slot count. Each deadline is armed one
visit period plus the event latency early, so its event reaches the event
pipeline at most one visit period before the nominal deadline, and no later
than it while the timer's event output is free. Every cycle in which that
output is held by the event pipeline or carries an event of the other wheel
can delay the event by up to three more cycles, because the wheel steps back
to the entry that could not leave. These cycles are counted from one visit
period plus the event latency before the nominal deadline until the event. A
value of 2^31 cycles or more is treated as 2^31 - 1. A retry deadline that
fires is re-armed at the previous deadline plus the timeout in force when it
fires, unless an arm or disarm of the same slot replaces it in that cycle.
Group deadlines never re-arm.

RETENTION must be at least four times TIMEOUT. A shorter retention can
release a result before a child that lost it has exhausted its retries, and
that child then gets a stale NACK and aborts an operation that its siblings
completed. The register file therefore refuses a write that would break the
rule: a write of TIMEOUT above a quarter of RETENTION, or of RETENTION below
four times TIMEOUT, leaves the register unchanged and answers SLVERR. The
comparison uses the values after the lower limit of 1,024 is applied. To
raise both, software writes RETENTION first.

An operation entering RETAIN arms its slot's retention deadline. At expiry the
entry is released if it is still in RETAIN with the same slot.

Each abort, each entry into the closed period and each opening from below past
an IDLE base arms the group's deadline one retention time ahead. A group has
one deadline, and each arm replaces the one pending. At expiry every ABORTED
entry of the group is released, and a CLOSING group whose closed period has
run becomes FREE.

Each operation has one retry budget, taken from RETRIES when it opens and
shared by COLLECT and UPWAIT, and one abort deadline four timeouts after its
first accepted contribution. Retry deadlines fall at one, two and three
timeouts after that contribution. In COLLECT a retry sends a
RETRANSMIT_REQUEST to the children whose bits are clear, and in UPWAIT it
resends the partial upward. A retry in UPWAIT that fires before the last beat
of the upward partial has left its egress port sends nothing and leaves the
retry budget unchanged. At the abort deadline the operation is aborted
down, and up unless this is the root, with fault ABORT_TIMEOUT. Every
accepted contribution therefore ends in a result or a reported abort within
four timeouts plus one wheel period.

On egress ports that are ready in every cycle, the first beat of a
retransmit request or ABORT sent at a deadline leaves 13 cycles after the
event reaches the event pipeline when nothing is ahead of it. It leaves one
cycle later for each control packet ahead of it in the control queue, and
later still by the data packets that the turns of its port place ahead of
those control packets (section 6). The event waits for room in the queue, so
at most 11 control packets are ahead of a retransmit request and 14 ahead of
an ABORT. A data packet delays the control packet that follows it on its
port until the cycle after its last beat. An upward resend leaves 17 cycles
after its event when the egress has nothing else to send. Otherwise it also
waits for the sends ahead of it in the pending-send queue, for a free send
context and for the turn of its port, and its read-back can wait for merges
in the banks. A data packet that is sent as its payload arrives holds its
port and its context until its last beat has been merged (section 4.5), so
neither delay has a bound while such a packet waits for payload.

Slot events
-----------

A truncation event aborts an operation in COLLECT or UPWAIT (ABORT down and,
unless root, up, fault TRUNCATED, slot freed, ABORTED). In RETAIN it writes a
fault record only, because the padded beats poison the multicast, which then
aborts the operation as in section 4.5. An event whose slot has been freed or
reallocated since is ignored.

Group commands
--------------

Create, destroy and query are written to the command register and pass
through the event pipeline with traffic, in the order given in section 7. Their outcomes are listed
in the following table.

=======  ===============  ==================================================================
Command  Group state      Outcome
=======  ===============  ==================================================================
Create   FREE             Quota reserved, base GRP_BASE, every entry IDLE, ACTIVE, status OK.
                          BAD_CONFIG if the children mask is zero or the type or operator
                          code is invalid, else NO_QUOTA if the quota exceeds the
                          unreserved slots
Create   ACTIVE           Status EXISTS
Create   CLOSING          Status CLOSING
Destroy  ACTIVE           CLOSING, status OK
Destroy  FREE             Status NOT_FOUND
Destroy  CLOSING          Status CLOSING
Query    any              Status OK with the group state
=======  ===============  ==================================================================

A CLOSING group opens no operation for a contribution. An ABORT for an IDLE
entry is handled as in section 4.4, and its ABORTED entry delays the closed
period until it is released. Open operations finish or abort under the normal
retry bound, and retained and aborted entries run to their normal release.
When no entry holds a slot or is ABORTED, the closed period starts. For one
retention time every packet for the group that passes the header checks is
answered with a stale NACK and fault STALE. The group then becomes FREE, and
its quota returns to the pool.

Register Map
============

Registers are 32 bits wide. The map is listed in the following table.
Unlisted addresses read as 0 and answer SLVERR. Writes to read-only registers
are ignored and answer OKAY.

=======  ================  ======  ============  ==================================================
Offset   Name              Access  Reset         Fields
=======  ================  ======  ============  ==================================================
0x000    ID                RO      0x494E5201    Block identifier and version
0x004    CONFIG            RO      0x04000200    15:0 slots, 31:16 groups. The slots are those
                                                 of the build (SLOT_COUNT), and the reset value
                                                 is that of the 512-slot build
0x008    STATUS            RO      0             0 initialization done
0x010    TIMEOUT           RW      4096          Retransmission timeout in cycles. Writes below
                                                 1,024 store 1,024
0x014    RETRIES           RW      3             3:0 retry budget. Values above 3 act as 3
0x018    RETENTION         RW      16384         Retention time in cycles. Writes below four
                                                 times TIMEOUT are refused (Timers)
0x020    IRQ_STATUS        RO      0             0 fault queue not empty
0x024    IRQ_ENABLE        RW      0             0 interrupt enable
0x100    GRP_ID            RW      0             9:0 group
0x104    GRP_CHILDREN_LO   RW      0             Children mask bits 31:0
0x108    GRP_CHILDREN_HI   RW      0             Children mask bits 63:32
0x10C    GRP_CONFIG        RW      0             5:0 parent port, 13:8 upward rank, 16 root,
                                                 22:20 type, 25:24 operator
0x110    GRP_QUOTA         RW      0             9:0 quota
0x114    GRP_CMD           WO      0             1:0 command: 1 create, 2 destroy, 3 query.
                                                 A write while busy, of any code, answers
                                                 SLVERR and is ignored
0x118    GRP_STATUS        RO      0             0 busy, 7:4 status, 9:8 group state. The
                                                 group state is that after the command
0x11C    GRP_BASE          RW      0             15:0 window base of a created group
0x200    FAULT_HEAD0       RO      0             31 valid, 28:24 kind, 9:0 group
0x204    FAULT_HEAD1       RO      0             15:0 sequence, 24:16 slot
0x208    FAULT_HEAD2       RO      0             5:0 rank
0x20C    FAULT_POP         WO      0             Any write removes the head record
0x210    FAULT_LEVEL       RO      0             Records in the queue
0x214    FAULT_OVERFLOW    RO      0             Records lost to a full fault or ingress queue
0x300+   COUNTER[i]        RO      0             Event counter i at 0x300 + 4i (section 6)
=======  ================  ======  ============  ==================================================

Bits outside a register's listed fields are not stored and read as 0.
Write-only registers read as 0. FAULT_HEAD0 to FAULT_HEAD2 read as 0 while the
queue is empty, and IRQ_STATUS does not depend on IRQ_ENABLE. A write of
command code 0 while no command is busy is ignored. A new command clears the
status and state fields of GRP_STATUS.

Command status codes are 0 OK, 1 EXISTS, 2 CLOSING, 3 NO_QUOTA, 4 NOT_FOUND
and 5 BAD_CONFIG. Group states are 0 FREE, 1 ACTIVE and 2 CLOSING. The staging
registers are read at the write of GRP_CMD, so they can be rewritten while
the command is busy. GRP_STATUS keeps the outcome of the last command until
the next one is written.

Faults and Counters
===================

The fault queue holds 64 records. Each has a kind, group, sequence, slot and
rank. The group and sequence are those of the packet or operation that caused
the record. The rank is the sender rank of the packet, and it is 0 in a record
of a timer, a slot event or a send-done. The slot is set only in records of
kinds TRUNCATED, POISON, ABORT_RECEIVED, ABORT_TIMEOUT and POISONED_RETAIN
whose operation held a slot, and it is 0 in every other record. A
header-error record of an ingress carries the low 10 bits of the group field
and the low 6 bits of the rank field as they were received.

Header-error records from each ingress wait in six places in front of the
fault queue, four in the ingress's queue and two in the fault unit. A record
that finds the fault queue full, or all six places of its ingress taken, is
lost, and a lost header-error record still steps its error counter.
Every lost record increments FAULT_OVERFLOW, and up to five can be counted in
one cycle (one at the fault queue and one at each ingress queue).
FAULT_OVERFLOW is 32 bits, wraps and is cleared only by reset, as the counters
are. The fault kinds are listed in the following table.

====  ===================  ===========================================================
Kind  Name                 Cause
====  ===================  ===========================================================
1     HDR_CRC              Header CRC mismatch
2     HDR_LENGTH           Length or TKEEP error
3     HDR_OPCODE           Invalid opcode
4     HDR_TYPE             Invalid type, or neither the group's type nor its
                           accumulation type
5     HDR_OPERATOR         Invalid operator, or not the group's operator
6     HDR_COUNT            Element count outside 1 to 1,024
7     HDR_MEMBERSHIP       Group or rank out of range, group not created, rank not a
                           child, or a downward packet at the root
8     COUNT_MISMATCH       Element count differs from the operation's
9     STALE                Contribution older than the base, to a released operation
                           or opening one in a CLOSING group, or any packet in the
                           closed period
10    TRUNCATED            Payload ended before the element count
11    POISON               Uncorrectable memory error in an open operation, or a
                           poisoned beat in the send that ends a phase
12    ABORT_RECEIVED       ABORT or stale NACK received
13    ABORT_TIMEOUT        Abort deadline reached
14    POISONED_RETAIN      Duplicate to a retained operation whose slot is poisoned
====  ===================  ===========================================================

The counters are 32 bits, wrap, and are cleared only by reset. They are
listed in the following table.

=====  ==================  ============================================================
Index  Name                Counts
=====  ==================  ============================================================
0      ECC_CORRECTED       Words with a corrected single-bit error
1      ECC_UNCORRECTABLE   Words with an uncorrectable error
2      STALE_BEATS         Element beats dropped because their operation freed its slot
3      HDR_CRC             Fault kind 1
4      HDR_LENGTH          Fault kind 2
5      HDR_OPCODE          Fault kind 3
6      HDR_TYPE            Fault kind 4
7      HDR_OPERATOR        Fault kind 5
8      HDR_COUNT           Fault kind 6
9      HDR_MEMBERSHIP      Fault kind 7
10     COUNT_MISMATCH      Fault kind 8
11     TRUNCATED           Truncated packets
12     OVERLENGTH          Packets with bytes past their element count
13     NACK_NO_SLOT        NACKs sent, no slot
14     NACK_WINDOW         NACKs sent, window
15     NACK_STALE          NACKs sent, stale
16     DUPLICATES          Duplicates dropped
17     CTRL_DROPPED        Control packets dropped for lack of room in the queue
18     UNEXPECTED          Packets dropped because their state does not expect them
19     REPLAYS             Replays sent, not counting those dropped
20     ABORTS              Operations aborted
21     RETX_REQUESTS       Retransmit requests sent
22     RESENDS             Upward resends sent, not counting those dropped
23     SEND_DROPPED        Replays or resends dropped for want of a send context
24     DISCARDS            Packets sent with the discard flag
=====  ==================  ============================================================

STALE_BEATS counts every element beat (one word of 32 lanes) of an accepted
contribution that reaches its bank after the operation has freed its slot by
an abort, a truncation or the end of retention. The count starts at the free,
not at the slot's return to the free list. A word whose last byte the ingress
takes less than 128 cycles after the free can be merged instead, and is then
not counted.

Control packets (NACK, ABORT and retransmit requests) pass through a
16-entry control queue, in which four entries are reserved for aborts. A NACK
or a retransmit request that would enter the reserve is dropped, and so is an
ABORT that finds the queue full. The ABORT to the parent that follows an
ABORT down needs an entry of its own and is dropped alone when only one is
left. Every dropped packet is counted in CTRL_DROPPED, so the ingress never
waits for the egress. Retry and abort deadlines are held back until the queue
has room for their packets. An abort held back this way lets its slot go when
it is taken, and the slot release figures of the Ordering table count from
that cycle.

Every egress port takes turns at packet boundaries between its two send
contexts and the control queue, and the packet at the head of the queue
leaves on the lowest port whose turn it is. On a port that is ready, the head
of the control queue therefore leaves after at most two data packets.

Ordering
========

The outcome wherever two requests can meet on one address or resource is
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 52 48

   * - Requests
     - Outcome
   * - Two children's beats of one word, in any cycles
     - Both are merged. Merges are applied in the order the bank receives them. Integer
       results and exact FP sums do not depend on it, and other FP sums lie within
       (n-1)·2^-24·Σ|x| of the exact sum
   * - Beats of one index from two ingresses in one cycle
     - The crossbar passes one and the other waits at least one cycle. Order free
   * - Two headers of one operation on different ingresses in one cycle
     - The event pipeline takes them in its arbitration order (round robin). Each sees
       every effect of the one before it
   * - A timer event and a packet for one operation
     - Handled in event pipeline order. A timer event that finds its operation changed is
       ignored
   * - An upward resend and the parent's RESULT for its operation
     - The resend carries the partial, or ends with the discard flag if it read back a
       beat of the stored RESULT. Order free. Neither aborts
   * - A command and traffic for one group
     - Handled in event pipeline order. A command reaches the pipeline two cycles after
       the write of GRP_CMD and goes ahead of waiting headers. The event pipeline takes
       one event a cycle, shared by the headers of the four ingresses and the internal
       events that go ahead of them. A header reaches it four cycles after its first
       beat is accepted when nothing waits ahead of it, and at most 35 cycles after plus
       one cycle for every event of another kind that the pipeline takes from the fourth
       cycle on. The 35 cycles allow for seven headers of its own ingress ahead of it
       and three of the other ingresses before each of those eight, because an ingress
       holds at most eight headers that the pipeline has not taken and the pipeline
       takes the ingresses in turn. Commands, timer events, send-done reports, slot
       events and the slot release and group deadline events that some decisions add all
       go ahead of headers, so the wait has no bound while they keep arriving. A packet
       whose first beat is accepted after GRP_STATUS shows the command done sees its
       effect. One accepted three or more cycles before GRP_CMD is written, while no
       other packet is in any ingress, does not. Otherwise the order is free
   * - A timer event and a command of one group in one cycle
     - The timer event is taken first and the command in a later cycle, so the command
       sees the timer event's effect. A create that meets the end of the closed period
       finds the group FREE and its quota back in the pool, a destroy then answers
       NOT_FOUND and a query returns state FREE. A retry or abort deadline that waits for
       room in the control queue lets the command go first, and it then sees the command's
       effect
   * - An AXI4-Lite write and read of one register in one cycle
     - The read returns the value before the write. A write is accepted in the cycle in
       which the later of its address and data is accepted. A read accepted after the
       write response returns the value after the write, and one accepted two or more
       cycles before the write returns the value before it. Otherwise the order is free
   * - A counter read and an increment in the same cycle
     - The read returns the value before or after the increment. Order free, no increment
       is lost
   * - A fault record and a pop in the same cycle
     - Both take effect
   * - Fault records from the event pipeline and from ingresses in one cycle
     - The queue takes one a cycle: the pipeline's first, then the ingresses' in round
       robin. A record not taken waits in one of its ingress's six places in front of
       the fault queue
   * - A replay and a later merge into the same slot
     - Cannot meet, because replays wait for the data-complete bit and the bitmap is full
   * - Packets of one operation on one or more egress ports
     - A replay follows the multicast of its result, an upward resend follows the upward
       partial, and an ABORT that a poisoned send causes follows that send, because each
       is requested only after the port has transferred the last beat of the packet it
       follows. On one port, control packets leave in the order in which the event
       pipeline decided them, an ABORT down before its ABORT to the parent, and no packet
       is interleaved with another. The order of any other two packets is free, for
       example a retransmit request and an upward partial, or an upward resend and a
       result multicast
   * - A contribution that opens an operation and a slot release, with no other slot free
     - The contribution gets the slot if the event pipeline takes its header 14 or more
       cycles after the event that let the slot go, and a no-slot NACK if earlier. When no
       other header waits, that is a first beat accepted 14 or more cycles after the first
       beat of the packet that let the slot go (an ABORT, for example). A slot with a send
       outstanding is freed by the send-done of its last send instead, and the header must
       then be taken 7 or more cycles after that send-done. Either figure grows while
       other release events wait. While an ingress has still to deliver the payload of a
       packet that it accepted before the slot was freed, the header must also be taken
       2 or more cycles after the last beat of every such packet has left its ingress

Reset
=====

``i_rst_n`` is the only reset, and it is synchronous and active low. Asserting
it for at least one clock cycle returns every control state to its reset
value. Memories keep their contents, and nothing read from them is used
before it has been written again. After reset ends, an initialization sweep
of 1,024 cycles clears the group context and slot tables and fills the free
list, and STATUS bit 0 is set when it finishes.

The ports behave as listed in the following table in every cycle in which
reset is asserted, the first one included, during the sweep, and at the
first access after it.

=============  ================================  =====================================================
Port           Reset and sweep                   First access after reset ends
=============  ================================  =====================================================
Ingress        TREADY low                        Held until the sweep finishes, then accepted
Egress         TVALID low                        No packet until one is produced
AXI4-Lite      AWREADY, WREADY, ARREADY low      Accepted in the first cycle after reset. Registers
               during reset only. BVALID and     read their reset values. A group command written
               RVALID low during reset           during the sweep stays busy until it finishes
``o_irq``      Low                               Low until a fault is recorded with IRQ_ENABLE set
=============  ================================  =====================================================

A reset in mid-traffic discards every packet in flight. Groups must be
created again.
