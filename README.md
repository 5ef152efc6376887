# Coonoor-INR

Coonoor-INR is an in-network reduction engine for a 51.2 Tb/s AI-fabric
switch, written in SystemVerilog. It is one node of a reduction tree: it adds
its children's contributions element by element into SECDED-protected
accumulator slots, sends the partial to its parent (or keeps it as final at
the root), and multicasts the final result back to the children. The block
has four ingress and four egress AXI4-Stream ports of 1,024 bits, an AXI4-Lite
register port and one interrupt, on one clock specified at 575 MHz.

```
            AXI4-Lite                                            o_irq
                |                                                  ^
            inr_csr ---- commands ----+                        inr_fault
                                      |                            ^
 rx0..3 --> inr_ingress x4 --headers--> inr_ctx -> inr_slot -> inr_track --+--> faults, timer arms
               |      ^                 (event pipeline, one event/cycle)  |
               |      +----------------------- decisions <-----------------+
               |                                   ^              |   send requests,
          element beats                  inr_retx timers          |   control packets
               v                                                  v
           inr_xbar --> inr_bank x4 (+ inr_alu x4) --final beats--> inr_egress --> tx0..3
                              ^                    <--read-back---
```

## Features

The following are built and exercised by the tests named in the results
below.

- Header parse with CRC-32C, length, opcode, type, operator, element-count and
  membership checks, each with a fault record and a counter.
- Realignment of the payload into a 32-lane element stream, widening of BF16,
  FP16, E4M3 and E5M2 to FP32, padding of truncated packets with poisoned
  beats.
- A 4x4 crossbar with one queue per (ingress, bank) pair and round-robin
  arbitration per bank.
- Four banks of 512 slots, (72,64) Hsiao SECDED per lane pair with a separate
  code over the metadata, beat-valid bits, generations checked at entry and at
  write-back, and a read-modify-write pipeline that forwards results to
  colliding beats from a 16-entry collision queue.
- A 32-lane ALU: FP32 sum (round to nearest even, subnormals kept), FP32 min
  and max, INT32 wrapping sum, min and max, and FP32 narrowing lanes to BF16,
  FP16, E4M3 and E5M2 with FP8 saturation.
- The event pipeline over 1,024 group contexts and 512 slots: windows of eight
  operations, exactly-once acceptance, duplicates, replays, stale and window
  NACKs, no-slot NACKs, quotas and the shared pool, completion with cut-through
  upward partials and root multicasts, RESULT store and multicast, aborts,
  draining destroy with the closed period.
- Send contexts with a pending-send queue, read-back, control packets.
- Timer wheels for retention and group deadlines, the fault queue, 25 event
  counters and the AXI4-Lite register file, with a C register header in
  `sw/inr_regs.h`.

## Documents

- `doc/interface.rst`: the specification of everything seen at the ports and
  registers.
- `doc/design.rst`: the microarchitecture by unit.
- `doc/design_review.rst`: the review findings, their fixes and the tests that
  cover them.
- `model/README.rst`: the Murphi models of the protocol and the event pipeline.

## Running

The test command is

```
make lint elab test
```

`make test BENCH=bank`, `make test TESTCASE=test_root_reduction SEED=11` and
`make model` run a subset, one test with a seed, and the Murphi models. The
benches need Verilator 5.052, slang, Yosys with read_slang and the Python
packages in `dv/requirements.txt`.

## Results

The figures below were measured by the make targets named beside them, in a
run of `make test` on this release before its last two changes (the stream
ports closed in the first cycle of reset, and the create check of type and
operator codes), which touch neither the data path nor the event timing. The throughput tests use the load of
the requirements: 64 children on ports 0 to 63 in 16 groups of four, each
group's children on four slices, 4 KiB FP32 contributions on every ingress,
egress always ready, averaged over 20,000 cycles.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| FP32 throughput at the root, children in lockstep | at least 2,783 payload bits per cycle | 3,113 | `make test TESTCASE=test_throughput` |
| FP32 throughput at the root, random start offsets | at least 2,783 payload bits per cycle | 3,208 | `make test TESTCASE=test_throughput` |
| FP32 throughput at a node that is not the root | reported only, bounded by the parent's slice | 2,706 | `make test TESTCASE=test_throughput_nonroot` |
| Latency, completing contribution's first beat to first upstream beat | at most 48 cycles | 34 | `make test TESTCASE=test_latency` |
| Crossbar, four ingresses in lockstep, banks always ready | at least 2.72 beats per cycle | 3.859 | `make test BENCH=xbar` |
| Bank, four beats per word in lockstep | one beat per cycle | 1.000 | `make test BENCH=bank` |

Each unit has its own bench under `dv/`: `alu`, `bank`, `ingress`, `xbar`,
`egress`, `pipe` (inr_ctx, inr_slot and inr_track together), `retx`, `fault`
and `csr`. `dv/top` holds the top-level tests against the reference model in
`dv/model`, whose own self-tests run under pytest. `make lint` runs Verilator
`-Wall` and slang on the full design and on every unit, with the waivers in
`rtl/inr_lint.vlt`, and `make elab` checks the whole design in Yosys for
latches, combinational loops, undriven and multiply driven nets.

Not run for this release: layout (`make pnr`) and full-size synthesis
(`make synth`), which have no target yet, coverage and formal proofs. `make
mutants` runs the mutant table in `dv/mutants/mutants.tsv` (deliberate test
bugs, each applied to a copy of the tree); it is not part of CI yet. `make
model` ran both Murphi models to completion, with the figures in
`model/README.rst`.

## Known issues

Each line is a test that fails, a target that is missed, or a feature that is
not built yet. Tests are named as `bench::test`. The test runner reads this
table and reports a listed test that fails as a known issue.

| Item | Reason |
|---|---|
| `top::test_narrow_types` | The egress does not yet narrow results to BF16, FP16, E4M3 or E5M2. Downward packets of a narrow group carry FP32 data, and FP8 saturation is not flagged. The narrowing lanes exist in `inr_alu_narrow` but are not wired in |
| `top::test_retry_deadlines` | Retransmission is not built: the event pipeline arms no retry or abort deadline, so no retransmit request, upward resend or timeout abort is sent, and a NACK for no slot or window in UPWAIT is not followed by a resend. The timer wheels support these deadlines |
| Model counterexamples | The scenarios in `dv/tests/cases/model_*.yaml` are recorded but not yet replayed by top-level tests |
| Throughput of CI | `make test` takes about an hour here, most of it `top::test_sequence_wraparound` (about 745,000 cycles) and the top-level build |
| RAM macros | `inr_ram_1r1w` is a behavioral model only. Its mapping to the platform's 128x64 register-file macros is not written, so the banks and the other large tables cannot go through the layout flow yet |
| Layout and synthesis | `make pnr` and `make synth` do not exist yet. `syn/pnr.sh inr_csr` routed inr_csr with positive setup and hold slack at WC and BC and no DRC. Every unit with a memory over 4,096 bits is refused by the flow until the RAM wrapper maps to macros, inr_xbar synthesizes to about 225,000 cells and needs a reduced layout size, and the 575 MHz clock is not yet shown after placement for any other unit |
| Coverage and formal | Not yet built. cocotb-coverage is not installed yet, because no test defines cover points |
| Mutants in CI | The table holds 30 rows (two proved equivalent or re-pointed after a first run). Its complete run on the final tree has not been made, so it is not part of CI |
| Stored marker in read-back | A read-back of a word written by a RESULT store reports the marker as the saturated flag alone, because the read-back response has no field for it. A field of its own is the intended form |
| Reorder of final-beat events | A final-beat event that reaches the egress before its send request is lost, and the packet would wait for it. The bank pipeline makes this impossible today (about 12 cycles of margin), but nothing asserts it |
| `retx::test_rearm_races` | On some seeds (42, 101, 102) its random stimulus never produces the race it checks, and it fails its own coverage check. The default seed reaches it |
| Egress drop reserve | No test drives the send-done queue's reserve for dropped sends to its limit. The assertion `a_done_room` guards it |
| Slot allocation when the free list is nearly empty | A freed slot becomes usable about three cycles after its free, so whether a contribution gets it or a NACK depends on cycle timing. Tests avoid that window |
| Free-list candidates | The pipeline model requires the slot allocation at P5 to pass over the candidates taken by the events in both P6 and the write of the cycle before, and P3 to leave out the slot taken at P6 in the same cycle. The RTL skips the P6 taker only. This has not been checked against the free list's timing, and no test targets it |
| RETENTION versus TIMEOUT | The specification requires RETENTION of at least four times TIMEOUT, but the register file does not enforce it |
| Poison events | Each bank's poison events wait in a four-entry queue, and an event that finds it full is lost. The poisoned beats still abort the operation through the send-done |
