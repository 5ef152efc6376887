# Coonoor-INR

Coonoor-INR is an in-network reduction engine for a 51.2 Tb/s AI-fabric
switch, written in SystemVerilog. It is one node of a reduction tree: it adds
its children's contributions element by element into SECDED-protected
accumulator slots, sends the partial to its parent (or keeps it as final at
the root), and multicasts the final result back to the children. Lost
contributions and lost results are recovered by selective retransmission.
The block has four ingress and four egress AXI4-Stream ports of 1,024 bits, an
AXI4-Lite register port and one interrupt, on one clock specified at 575 MHz.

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
- A 4x4 crossbar with one queue per ingress and round-robin arbitration per
  bank.
- Four banks of 512 slots, (72,64) Hsiao SECDED per lane pair with a separate
  code over the metadata, beat-valid bits, generations checked at entry and at
  write-back, and a read-modify-write pipeline that forwards results to
  colliding beats from a 16-entry collision queue.
- Every memory over 4,096 bits tiled from the ASAP7 register-file macros
  (fakeregfile 128x64, 64x64 and 32x46) inside `inr_ram_1r1w`, with the
  project's own simulation models of the macros in `rtl/macros`.
- A 32-lane ALU: FP32 sum (round to nearest even, subnormals kept), FP32 min
  and max, INT32 wrapping sum, min and max.
- Downward results narrowed at the egress to BF16, FP16, E4M3 and E5M2 with
  FP8 saturation and the exception flags in the result header, packed into
  full 1,024-bit beats.
- The event pipeline over 1,024 group contexts and 512 slots: windows of eight
  operations with a settable base, exactly-once acceptance, duplicates,
  replays, stale and window NACKs, no-slot NACKs, quotas and the shared pool,
  completion with cut-through upward partials and root multicasts, RESULT
  store and multicast, aborts, draining destroy with the closed period.
- Retransmission: per-operation retry and abort deadlines on the slot wheel,
  retransmit requests to exactly the missing children, upward resends read
  back from the slot, timeout aborts down and up, and the replies to the
  parent's retransmit requests, NACKs and ABORTs.
- Uncorrectable memory errors abort the open operation or poison the retained
  slot, with every poison event kept in a pending bit per slot.
- Send contexts with a pending-send queue, read-back, control packets, early
  final-beat events kept per slot.
- Timer wheels, the fault queue, 25 event counters and the AXI4-Lite register
  file, with a C register header in `sw/inr_regs.h`.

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
make lint elab test mutants
```

`.ci/run` installs the Python packages of `dv/requirements.txt` into a private
environment and runs it with one job per core (`JOBS` overrides). `make test
BENCH=bank`, `make test TESTCASE=test_loss_recovery SEED=11`, `make mutants`,
`make model`, `make synth` (full design, or `UNIT=inr_bank`) and `make pnr
UNIT=inr_csr` run a subset, one test with a seed, the mutant table, the Murphi
models, synthesis with timing before placement, and the layout flow of one
unit. The benches need Verilator 5.052, slang, Yosys with read_slang, eqy and
the Python packages in `dv/requirements.txt`. Synthesis and layout use
OpenROAD-flow-scripts in `$FLOW_HOME`.

## Results

The figures below were measured on this release by the make targets named
beside them. The throughput tests use the load of the requirements: 64
children on ports 0 to 63 in 16 groups of four, each group's children on four
slices, 4 KiB FP32 contributions (2 KiB of BF16) on every ingress, egress
always ready, averaged over 20,000 cycles.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| FP32 throughput at the root, children in lockstep | at least 2,783 payload bits per cycle | 3,167 | `make test TESTCASE=test_throughput` |
| FP32 throughput at the root, random start offsets | at least 2,783 payload bits per cycle | 3,176 | `make test TESTCASE=test_throughput` |
| BF16 throughput at the root, random start offsets | at least 1,392 payload bits per cycle | 1,563 | `make test TESTCASE=test_throughput` |
| FP32 throughput at a node that is not the root | reported only, bounded by the parent's slice | 2,696 | `make test TESTCASE=test_throughput_nonroot` |
| Latency, completing contribution's first beat to first upstream beat | at most 48 cycles | 34 | `make test TESTCASE=test_latency` |
| Recovery, 2,000 operations over 32 groups, 1% contribution and result loss, 0.5% duplication, three retries | at least 99.5% complete in the network, the rest reported aborts within four timeouts | 1,994 of 2,000 (99.70%) completed, 1 reported abort, 5 neither (missed, see known issues) | `make test TESTCASE=test_loss_recovery SEED=11` |
| Crossbar, four ingresses in lockstep, banks always ready | at least 2.72 beats per cycle | 3.656 | `make test BENCH=xbar` |
| Crossbar, random start offsets | at least 2.72 beats per cycle | 3.737 | `make test BENCH=xbar` |
| Bank, four beats per word in lockstep | one beat per cycle | 1.000 | `make test BENCH=bank` |

Synthesis figures were measured before placement at the slow corner with a
1,739 ps clock, data pins only, on the units as they stood during this
release's work. inr_bank was synthesized before its word-valid mask was
rewritten for the front end's unroll limit, a change of form only, and the
others before the last merges. Each unit is reported with its setup slack
against the target of no negative slack at 575 MHz.

| Unit synthesized by `make synth UNIT=...` | Cells | RAM macros | Worst setup slack |
|---|---|---|---|
| inr_bank, 64 slots | 41,524 | 99 | +204.1 ps (BC +590.2 ps, hold +37.0 ps at WC) |
| inr_xbar | 98,638 | 0 | +902.2 ps |
| inr_ingress | 69,720 | 46 | +266.9 ps |
| inr_track, 512 slots | 21,579 | 8 | +311.8 ps |
| inr_ctx | 8,258 | 32 | +77.9 ps |
| inr_alu, 4 lanes | 11,098 | 0 | +480.7 ps |
| inr_egress, flop-array limit raised to 8,192 bits | 463,709 | 12 | +419.9 ps |

Each unit has its own bench under `dv/`: `alu`, `bank`, `ingress`, `xbar`,
`egress`, `pipe` (inr_ctx, inr_slot and inr_track together), `retx`, `fault`
and `csr`. `dv/top` holds the top-level tests against the reference model in
`dv/model`, whose own self-tests run under pytest, and binds a checker of the
AXI4-Stream and AXI4-Lite handshake rules to every port of `inr_top`. `make
lint` runs Verilator `-Wall` and slang on the full design and on every unit,
with the waivers in `rtl/inr_lint.vlt`, and `make elab` checks the whole
design in Yosys for latches, combinational loops, undriven and multiply
driven nets. `make mutants` applies each row of `dv/mutants/mutants.tsv` (34
deliberate test bugs) to a copy of the tree and runs its named test. In the run of `.ci/run` on this release, 33 of the 34
were killed and m05 was proved equivalent by eqy, with the outcome of each row
recorded in the table.

`.ci/run` took about 20 minutes on an 8-core machine for this release: `make
lint` 37 s, `make elab` 96 s, `make test` 386 s (185 tests passed and
`top::test_loss_recovery` failed as listed) and `make mutants` 612 s, each on
eight jobs. A run limited to two cores was not made on the final tree. On an
earlier tree of this release, `make test` limited to two cores took 13
minutes, and the mutants are estimated from their CPU time at about 40
minutes on two cores.

Not run for this release: coverage and formal proofs, which are not built
yet, and the layout flow (`make pnr`), which is outside the per-landing CI.
`make model` ran both Murphi models to completion on an earlier release, with
the figures in `model/README.rst`.

## Known issues

Each line is a test that fails, a target that is missed, or a feature that is
not built yet. Tests are named as `bench::test`. The test runner reads this
table and reports a listed test that fails as a known issue.

| Item | Reason |
|---|---|
| `top::test_loss_recovery` | 99.70% of the operations complete in the network (target 99.5%), but 5 of the other 6 end without a reported abort. A replay that finds both send contexts of its port busy, and the pending-send queue not empty, is dropped, and a child that lost its result can lose all three of its replays and give up. The engine counts the drops in SEND_DROPPED but reports no abort. A replay that finds the queue empty now waits in it, which did not close the gap |
| Full-design synthesis | `make synth` on the full design at 512 slots did not finish in the time of this release. It passed elaboration and was in technology mapping of the banks after about 50 minutes, so no full-design cell count or timing is reported, and the units are reported one by one in the results |
| Layout | `make pnr` runs one unit through the stock flow. No unit was laid out on this release. inr_csr routed with positive setup and hold slack at WC and BC and no DRC on an earlier release. A layout of inr_fault was started on this release and stopped in detailed routing to free memory |
| Macro read-during-write | The register-file Liberty views state no rule for a read and a write of one row at the same edge. The simulation models return the old contents, which the accumulator words, the group context, slot track and slot return tables and both deadline wheels rely on |
| Macro output between reads | The simulation models hold `rdata_out` while `ren_in` is low, which the Liberty views do not state. The wrapper relies on it |
| Egress area | inr_egress synthesizes to 463,709 cells before placement (`make synth UNIT=inr_egress`, with the flop-array limit raised to 8,192 bits), about four times the crossbar, most of it the beat windows and the twelve 32-lane narrowing units |
| Coverage and formal | Not yet built. cocotb-coverage is not installed, because no test defines cover points |
| Memory-error model cases | `top::test_model_cases` replays the model's memory-error cases with a truncated contribution, because the ports do not show the slot that a bit flip would need |
| Allocation race window | `pipe::test_alloc_meets_release` accepts either outcome for a contribution offered up to about 15 cycles after the release of the last slot, wider than the cycles in which the outcome depends on timing. It checks that outcomes are monotonic in the offset and that both occur |
| Handshake X rule | The checker's valid-known assertion cannot fire under Verilator, which has two states. The assertion that the design's valid outputs are low in reset stands in for it |
| STALE_BEATS at the top level | The reference model does not predict STALE_BEATS, so `top::test_faults_and_counters` leaves that counter unchecked |
| Egress drop reserve | No test drives the send-done queue's reserve for dropped sends to its limit. The assertion `a_done_room` guards it |
