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

The return paths are left out of the drawing: send-done reports from the
egress to the event pipeline, slot frees to the banks, poison and truncation
events to inr_slot, command responses to inr_csr, the timer settings to
inr_retx, and the faults and counters of every unit to inr_fault.

## Release 1.0

This tree is release 1.0 of Coonoor-INR. It contains:

- the RTL of inr_top and its eleven units in `rtl`, with one file list per
  build and the simulation models of the ASAP7 register-file macros
- a testbench for each of the ALU, bank, ingress, crossbar, egress, event
  pipeline, retransmission, fault and register units, the top-level tests,
  and the transaction-level reference model of the tree node, in `dv`
- the SymbiYosys proofs and their bound checkers, the mutant table and its
  runner, and the counterexample cases of the protocol models, in `dv`
- the Murphi models of the retransmission protocol and the event pipeline, in
  `model`
- the interface specification, the design description and the design review
  findings, in `doc`
- the register header `sw/inr_regs.h`
- the OpenROAD flow settings (one config and one SDC) and the scripts of the
  synthesis, layout and netlist targets, in `syn`

Every feature listed below is built and tested. Sparse reduction, a
fixed-order FP mode, FP64 and INT64 lanes, reduce-scatter and bandwidth
shaping between groups are not part of this release. The sign-off results
follow under Results, and every check that missed its target or was not run
on this tree is listed with its reason under Known issues.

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
- 512 slots of 32 beats, each slot striped by beat over four banks, (72,64)
  Hsiao SECDED per lane pair with a separate code over the metadata, beat-valid bits, generations checked at entry and at
  write-back, and a read-modify-write pipeline that forwards results to
  colliding beats from a 16-entry collision queue.
- Every RAM over 4,096 bits tiled from the ASAP7 register-file macros
  (fakeregfile 128x64, 64x64 and 32x46) inside `inr_ram_1r1w`, whose read
  data is defined only in the cycle after a read and undefined for a read of
  the row written in the same cycle. The project's simulation models of the
  macros in `rtl/macros` return random data in both cases, and every unit
  meets the rule with its own bypass, hold register or issue rule. The egress
  keeps its beat windows, output queues and final-beat events in flops.
- A 32-lane ALU: FP32 sum (round to nearest even, subnormals kept), FP32 min
  and max, INT32 wrapping sum, min and max.
- Downward results narrowed at the egress to BF16, FP16, E4M3 and E5M2 with
  FP8 saturation, packed into full 1,024-bit beats. The narrowing flags of a
  word are computed once, by the bank's ALU in the group's type as the word
  becomes final, kept in its SECDED-protected metadata, and ORed into the
  result header by the egress.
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
- Eight send contexts with a 576-entry pending-send queue, in which up to 64
  replays and resends wait for a context, read-back, control packets, early
  final-beat events kept per slot. An upward resend that reads back the
  parent's stored RESULT ends with the discard flag.

## Documents

- Coonoor-INR Interface Specification (`doc/interface.rst`): everything seen
  at the ports and registers.
- Coonoor-INR Design Description (`doc/design.rst`): the microarchitecture by
  unit, and the test plan.
- Coonoor-INR Design Review Findings (`doc/design_review.rst`): the review
  findings, their fixes and the tests that cover them.
- Coonoor-INR Protocol and Pipeline Models (`model/README.rst`): the Murphi
  models of the protocol and the event pipeline.
- `sw/inr_regs.h`: the register map for software, checked against the
  specification by the csr bench.
- `dv/tests/cases`: the models' counterexamples, replayed by
  `top::test_model_cases`.

## Running

The test command is

```
make lint elab test coverage-report formal mutants COVERAGE=1
```

`.ci/run` installs the Python packages of `dv/requirements.txt` into a private
environment and runs it with one job per core (`JOBS` overrides). `make test
BENCH=bank`, `make test TESTCASE=test_loss_recovery SEED=11`, `make mutants`,
`make formal`, `make coverage`, `make model`, `make synth` (full design, or
`UNIT=inr_bank`) and `make pnr` run a subset, one test with a
seed, the mutant table, the SymbiYosys proofs, line, branch and cover-point
coverage, the Murphi models, synthesis with timing before placement, and the
layout flow of every layout build in turn (`make pnr UNIT=inr_csr` takes one). `make netlist UNIT=inr_top TOP_SIZE=reduced`
synthesizes inr_top with 64 slots and four-beat egress windows for `make
xstart` and `make netlist-test`. The checks need Verilator 5.052, slang,
Yosys with read_slang, SymbiYosys, eqy and the Python packages in
`dv/requirements.txt`. `make model` needs rumur and a C compiler, and the
netlist runs need Icarus Verilog and the ASAP7 cell models. Synthesis and
layout use OpenROAD-flow-scripts in `$FLOW_HOME`.

## Results

The figures below were measured by the make targets named beside them, on
this tree unless the row says otherwise. The throughput tests use the load of the requirements: 64
children on ports 0 to 63 in 16 groups of four, each group's children on four
slices, 4 KiB FP32 contributions (2 KiB of BF16) on every ingress, egress
always ready, averaged over 20,000 cycles.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| FP32 throughput at the root, children in lockstep | at least 2,783 payload bits per cycle | 3,178 | `make test BENCH=top TESTCASE=test_throughput` |
| FP32 throughput at the root, random start offsets | at least 2,783 payload bits per cycle | 3,173 | `make test BENCH=top TESTCASE=test_throughput` |
| BF16 throughput at the root, random start offsets | at least 1,392 payload bits per cycle | 1,583 | `make test BENCH=top TESTCASE=test_throughput` |
| FP32 throughput at a node that is not the root | reported only, bounded by the parent's slice | 2,790 | `make test BENCH=top TESTCASE=test_throughput_nonroot` |
| Latency, completing contribution's first beat to first upstream beat | at most 48 cycles | 35 | `make test BENCH=top TESTCASE=test_latency` |
| Recovery, 2,000 operations over 32 groups, 24 of two children and 8 of three, one element per contribution, four operations open per group (a child sends operation s + 4 once every child of its group has ended s), a child's resend 1,024 cycles after its last send, TIMEOUT 1,024, 1% contribution and result loss, 0.5% duplication, three retries | at least 99.5% complete in the network, the rest reported aborts within four timeouts | 2,000 of 2,000 (100.00%) completed | `make test TESTCASE=test_loss_recovery SEED=11` |
| Crossbar, four ingresses in lockstep, banks always ready | at least 2.72 beats per cycle | 3.656 | `make test BENCH=xbar TESTCASE=test_throughput_lockstep` |
| Crossbar, random start offsets | at least 2.72 beats per cycle | 3.737 | `make test BENCH=xbar TESTCASE=test_throughput_random_offsets` |
| Bank, four beats per word in lockstep | one beat per cycle | 1.000 | `make test BENCH=bank TESTCASE=test_lockstep_rate` |

The sign-off checks of the requirements gave the results in the following
table.

| Check | Make target | Result |
|---|---|---|
| Lint | `make lint` | Verilator `-Wall` and slang pass on the full design, its 11 units and the 10 submodules laid out alone or assembled, with the waivers and their reasons in `rtl/inr_lint.vlt` |
| Elaboration | `make elab` | Yosys finds no latch, combinational loop, undriven or multiply driven net in the full design |
| Tests | `make test` | 290 bench tests and 128 model tests pass, none fail, every simulation starting from random flop and memory contents drawn from its seed |
| Coverage | `make coverage-report` | 99.1% of line points (786 of 793) and 99.7% of branch points (993 of 996), all 202 cover-point bins hit |
| Formal | `make formal` | 34 SymbiYosys tasks pass (30 proofs and four cover runs), at the sizes, modes and bounded depths given in the test plan of the Coonoor-INR Design Description |
| Mutants | `make mutants` | 36 of the 38 rows of `dv/mutants/mutants.tsv` (deliberate test bugs) are killed, m05 is proved equivalent by eqy, and m50 is waived because the reset value that it changes is never used (reason in the table) |
| Full-design synthesis | `make synth` | 2,191,394 cells after buffering, 2,795 RAM macros, -6,279.4 ps setup before buffering, and +243.5 ps setup and +69.6 ps hold at WC before placement once buffered, with the reset timed and no timing exception |
| Layout | `make pnr` | Fails. Of its 19 builds, the 16 units and parts other than inr_bank were routed under the port budgets with no open net, no router DRC violation and positive setup and hold slack at WC and BC (below), inr_xbar as its slice and inr_ingress with every cell. inr_bank at 64 slots meets setup and hold in global routing but its detailed routing needs more than the machine's memory, and the two builds that assemble the egress from its laid-out parts have not been run to completion (see known issues) |
| Netlist test | `make netlist-test NETLIST=...` | `top::test_short_reduction` passes on the netlist of `make netlist UNIT=inr_top TOP_SIZE=reduced` made from this tree (64 slots, four-beat egress windows, 1,449,753 cells including 649 RAM macros, 38 minutes and 5.7 GB on four threads), in Icarus with the ASAP7 cell models and the project's macro models. Its 3,276 ns of simulated time (1,884 clock periods) took 390 s to compile and 1,054 s to simulate, with a peak of 15.9 GB. `top::test_root_reduction` (3,768 cycles) ran on an earlier netlist for 1 hour 42 minutes without reaching its end and was stopped. The csr and fault unit tests passed on those units' netlists of an earlier tree and failed on a netlist with every AND2 changed to an OR2 |
| X-start reset | `make xstart NETLIST=... UNIT=...` | Passes on the same netlist of inr_top: started with every flop and memory at X in Icarus and held in reset for one cycle, every TVALID, TREADY, AXI4-Lite ready, valid and response signal and the interrupt is known in the 16 cycles that follow (9 minutes, 15.9 GB). On the netlist of an earlier tree it failed with `RESET_CYCLES=0`, with all 16 of them unknown, and that run was not repeated on this tree. It also passes on the inr_csr netlist of an earlier tree, and fails there when reset is held for no cycle |
| Protocol models | `make model` | Both Murphi models pass on this tree with no counterexample: the protocol model in 2,440,078 states (98 s) and the pipeline model in 2,755,075 states (28 s), on two threads each. The sizes and what the models leave out are in Coonoor-INR Protocol and Pipeline Models |

`make test` runs each unit's bench under `dv/` (`alu`, `bank`, `ingress`,
`xbar`, `egress`, `pipe` for inr_ctx, inr_slot and inr_track together,
`retx`, `fault`, `csr`, and `csr_slots` for inr_csr built with 64 slots) and the top-level tests of `dv/top` against the
reference model in `dv/model`, with checkers of the AXI4-Stream and
AXI4-Lite handshake rules bound to every port of `inr_top`. `make formal`
proves ordering, exclusive slot ownership, exactly-once acceptance and
completion, no lost update in the bank, deadline progress and one send-done
per send request at small sizes, each property also a concurrent assertion
that the unit's bench binds. The test plan of the Coonoor-INR Design
Description lists the
tests, cover points, proofs and their bounded depths, and the coverage
exclusions with their reasons. `make mutants` applies each row of
`dv/mutants/mutants.tsv` (deliberate test bugs) to a copy of the tree and
runs its named test, and `dv/mutants/run.py --record` also writes each
outcome into the table.

`.ci/run` runs `make elab` beside lint and the tests, then the coverage
report, `make formal` and `make mutants`, all on the coverage builds. On a
clean clone of this tree with an empty HOME, on eight cores with no other build running,
it took about 1,430 s: `make lint` 36 s, `make elab` 114 s (in
parallel), `make test` 549 s (290 bench tests and 128 model tests passed,
none failed), `make coverage-report` 7 s, `make formal` 618 s (34 tasks
passed) and `make mutants` 196 s (36 of 38 killed, m05 proved equivalent,
m50 waived). A run limited to
two cores (`JOBS=2 taskset -c 0,1 .ci/run`), on a clean clone of an earlier
release with 55 fewer bench tests and 53 fewer model tests, took 3,587 s (59.8
minutes).

The unit figures of `make coverage-report` in that run are listed in the
following table.

| Unit in `make coverage-report` | Line points hit | Branch points hit |
|---|---|---|
| inr_alu | 65 of 69 (94.2%) | 48 of 48 (100.0%) |
| inr_bank | 105 of 105 (100.0%) | 111 of 112 (99.1%) |
| inr_ingress | 90 of 90 (100.0%) | 148 of 148 (100.0%) |
| inr_xbar | 7 of 7 (100.0%) | 6 of 6 (100.0%) |
| inr_egress | 164 of 164 (100.0%) | 245 of 246 (99.6%) |
| inr_ctx | 34 of 34 (100.0%) | 38 of 38 (100.0%) |
| inr_slot | 42 of 42 (100.0%) | 80 of 80 (100.0%) |
| inr_track | 143 of 143 (100.0%) | 161 of 162 (99.4%) |
| inr_retx | 28 of 28 (100.0%) | 40 of 40 (100.0%) |
| inr_fault | 29 of 29 (100.0%) | 34 of 34 (100.0%) |
| inr_csr | 58 of 58 (100.0%) | 60 of 60 (100.0%) |
| shared (inr_fifo, inr_skid, inr_ram_1r1w, inr_secded_*, inr_pkg) | 21 of 24 (87.5%) | 22 of 22 (100.0%) |
| whole design | 786 of 793 (99.1%) | 993 of 996 (99.7%) |

`make synth` synthesized the full design of this tree at 512 slots with the
flow's area script, on two threads beside the layouts of inr_xbar_slice and
inr_ingress_parse. Yosys took 56 minutes (peak 6.4 GB) and the timing step
about 27 minutes. The resizer inserted 283,557 buffers in 641,434
high-fanout nets, the reset among them. Before placement at the slow corner
with a 1,739 ps clock and no wire load, the worst setup slack is -6,279.4 ps
before buffering and +243.5 ps after it, and the worst hold slack is +69.6 ps
at registers and +1.4 ps at outputs, so the design meets 575 MHz at this
stage. The reset is timed with every other input, with no exception. The
worst paths run from each egress port's `i_txN_tready` to its output queue
(+243.5 ps, 19 levels), then come the reset gating of `o_axil_bvalid`
(+357.1 ps, 5 levels) and the other AXI4-Lite handshakes, and the ingresses'
`i_rxN_tkeep` to the parse stage's ready register (+390.3 ps, 12 levels).
The outputs are not padded for the hold margin of the port budgets, because
the resizer's hold repair ran for more than half an hour on the full design
without finishing its first pass and was stopped.

The cells of each unit in the buffered netlist are listed in the following
table.

| Unit in `make synth` | Instances | Cells | RAM macros |
|---|---|---|---|
| inr_bank | 4 | 703,101 | 2,524 |
| inr_egress | 1 | 469,878 | 15 |
| inr_alu | 4 | 469,428 | 0 |
| inr_ingress | 4 | 313,082 | 184 |
| inr_xbar | 1 | 97,181 | 0 |
| inr_slot | 1 | 39,092 | 12 |
| inr_retx | 1 | 29,204 | 20 |
| inr_track | 1 | 26,327 | 8 |
| inr_fault | 1 | 26,224 | 0 |
| inr_ctx | 1 | 12,229 | 32 |
| inr_csr | 1 | 3,032 | 0 |
| inr_top (buffers between units) | 1 | 2,616 | 0 |
| Total | | 2,191,394 | 2,795 |

Every unit and the full design are constrained by the one
`syn/constraint.sdc`. A data input and an output each have a maximum delay of
half the 1,739 ps period. The constraints set no driving cell, input
transition or output load, so each unit is timed with an ideal edge at its
inputs and no load on its outputs. The budgets therefore compose only for
paths with ideal port slews, no output load and no wire between the units, and
for those a path from a register in one unit to a register in the next fits in
one period when both units meet their budgets (see known issues). The minimum
delay is +5% of the period (87 ps) at inputs and -5% at outputs, so a unit
pads its outputs to supply the hold margin that the inputs of its neighbours
assume. The reset has a maximum delay of 20% of the period, the time taken
above the unit by the reset register and its distribution, which leaves most
of the period for the unit's own reset tree and the reset gating of its
handshake outputs. These budgets give a combinational path from a data input
to an output no time at all, so a unit with such a path misses setup by the
path's own delay.

Each unit synthesized alone under these budgets gives the figures of the
following table, before placement at WC with no wire load. Setup is given
before and after the resizer's buffering and hold padding, and hold after
padding. inr_ingress_parse, inr_xbar_slice and inr_bank were measured on
this tree, and the other units on earlier trees in which their own logic was
the same as in this one.

| Unit synthesized by `make synth UNIT=...` | Size | Cells | RAM macros | Setup before buffering | Setup | Hold | Worst path |
|---|---|---|---|---|---|---|---|
| inr_csr | full | 3,491 | 0 | +352.7 ps | +288.6 ps | +81.7 ps | `i_rst_n` to `o_rvalid` |
| inr_fault | full | 26,465 | 0 | +292.1 ps | +266.1 ps | +90.3 ps | queue head pointer to `o_head` |
| inr_ctx | full | 12,614 | 32 | -221.8 ps | +235.7 ps | +69.6 ps | `i_ctrl_free` to the abort room register |
| inr_slot | full | 38,942 | 12 | +259.3 ps | +203.5 ps | +69.6 ps | `i_dec_valid` to the return RAM |
| inr_track | full | 27,025 | 8 | +39.0 ps | +9.4 ps | +69.6 ps | register to `o_count` |
| inr_retx | full | 29,171 | 20 | +545.0 ps | +538.9 ps | +69.6 ps | `i_timer_ready` to the group wheel |
| inr_ingress_parse | full | 23,815 | 0 | +404.9 ps | +305.1 ps | +69.1 ps | header queue read pointer to `o_hdr` |
| inr_ingress_align | full | 20,869 | 46 | +68.5 ps | +334.7 ps | +60.9 ps | register to `o_head_meta` |
| inr_ingress_release | full | 41,545 | 0 | +284.8 ps | +283.6 ps | +61.7 ps | read pointer to `o_read` |
| inr_xbar_slice | full | 22,538 | 0 | +560.3 ps | +470.1 ps | +98.5 ps | queue count to `o_beat_ready` |
| inr_bank | NUM_SLOTS 64 | 53,589 | 99 | +209.5 ps | +151.5 ps | +37.0 ps | `i_rst_n` to `o_rd_ready` |
| inr_alu | NUM_LANES 4 | 15,220 | 0 | +152.2 ps | +102.9 ps | +69.6 ps | `i_acc` to a lane's early result |
| inr_egress_window | WINDOW_BEATS 4 | 32,238 | 0 | +343.6 ps | +228.3 ps | +36.7 ps | back-off count to `o_rd_beat` |
| inr_egress_pack | full | 34,377 | 0 | +477.7 ps | +341.0 ps | +69.6 ps | narrowing output register to `o_beat` |
| inr_egress_ctx | full | 2,335 | 0 | +386.0 ps | +359.6 ps | +93.9 ps | state register to `o_probe_valid` |
| inr_egress_pending | full | 2,264 | 15 | +524.0 ps | +309.0 ps | +37.0 ps | `o_head_valid` register to `o_count` |
| inr_egress_done_queue | full | 5,207 | 0 | +431.8 ps | +265.0 ps | +82.5 ps | read pointer to `o_data` |

Every unit passes. No output follows a data input of the same unit in the same
cycle: the unit holds such an input in a skid buffer whose ready is a flop
(the event pipeline's sources in inr_ctx, the bank's beat port), decides a
cycle ahead (inr_slot's truncation grant), keeps a registered copy of its
neighbour's state (inr_ingress_release's queue level and end flags,
inr_egress_window's head, known bits and back-off), or leaves the multiplexer
to the unit that holds the data (the ALU forward, chosen in inr_alu). The hold
figures are those of the slow corner alone. At the fast corner the padding
left small negative hold in inr_ingress_align and inr_egress_done_queue, which
clock tree synthesis pads again in a layout, and the fast corner of the other
units was not read.

`make pnr` lays out every build in `PNR_BUILDS` of the Makefile in turn,
each through the OpenROAD flow from the one `syn/config.mk` and
`syn/constraint.sdc`. It goes on past a build that fails, prints each build's
row of the following table from its final report (`syn/layout_table.py`),
and fails at the end if any build failed or left no report. `make pnr
UNIT=...` lays out one build, and `make layout-table UNITS=...` writes rows
into this file. The slack is given at the slow (WC) and fast (BC) corners on
extracted parasitics. Units past 40,000 cells are laid out at a reduced size
or by part, as set in `syn/config.mk`: inr_bank at 64 slots, inr_alu at 4
lanes, inr_xbar as inr_xbar_slice (each of its five identical slices holds
the whole crossbar for a fifth of the beat), inr_ingress as
inr_ingress_parse (which holds the header and fault queues),
inr_ingress_align and inr_ingress_release, and inr_egress as
inr_egress_window (4 beats), inr_egress_pack, inr_egress_ctx,
inr_egress_pending and inr_egress_done_queue. The own logic of the egress
is laid out by two assembled builds that follow the parts:
inr_egress_port takes its window, pack and two send contexts as hard blocks,
and inr_egress takes its four ports, the pending sends and the send-done
queue. Each hard block is read from the abstract that its own layout writes
(a LEF, and a Liberty model per corner from the routed block), so the paths
through the glue are timed with the blocks' own arcs, and an assembled build
stops at once if an abstract it needs is missing. Every cell of inr_xbar,
inr_ingress and inr_egress is in one of these builds. The 64-slot bank's
macros are placed as an array by `syn/bank_macros.tcl`. `syn/pnr.sh` runs the flow
on every core unless `NUM_CORES` is set, with jemalloc preloaded where it is
installed, because the detailed router of inr_fault on eight threads held
6.8 GB at 30% of its first iteration under glibc's allocator, which keeps
the memory that the router's workers free, and 3.0 GB under jemalloc. At
present `make pnr` fails on inr_bank, and the assembled egress builds have
not been run to completion. Every row below was laid out under the
port budgets above, on this tree or on an earlier one in which the unit's
own logic was the same. inr_xbar_slice and inr_ingress_parse were laid out on
this tree on four threads each, side by side and beside the full-design
synthesis, and the other rows on eight threads (inr_alu on four), one layout
at a time except that inr_alu and inr_egress_pack began while another unit
was being routed.

| Unit laid out by `make pnr UNIT=...` | Size | Cells | Area (um²) | Utilization | Open nets | Router DRC | WC setup | WC hold | BC setup | BC hold | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| inr_csr | full | 3,996 | 473.3 | 49.8% | 0 | 0 | +272.0 ps | +99.7 ps | +393.4 ps | +12.1 ps | pass |
| inr_egress_ctx | full | 3,334 | 344.8 | 59.6% | 0 | 0 | +212.4 ps | +99.3 ps | +584.5 ps | +17.1 ps | pass |
| inr_fault | full | 24,512 | 3,625.0 | 41.0% | 0 | 0 | +54.5 ps | +91.6 ps | +382.2 ps | +12.8 ps | pass |
| inr_egress_done_queue | full | 4,856 | 693.5 | 40.5% | 0 | 0 | +196.1 ps | +99.6 ps | +552.7 ps | +15.5 ps | pass |
| inr_ingress_align | full | 25,072 | 7,766.2 | 27.2% | 0 | 0 | +124.4 ps | +67.3 ps | +445.0 ps | +20.0 ps | pass |
| inr_alu | NUM_LANES 4 | 14,784 | 2,035.6 | 42.2% | 0 | 0 | +36.0 ps | +57.9 ps | +490.5 ps | +16.2 ps | pass |
| inr_ingress_parse | full | 26,151 | 3,702.5 | 47.8% | 0 | 0 | +177.6 ps | +99.7 ps | +493.5 ps | +8.2 ps | pass |
| inr_track | full | 27,237 | 5,829.4 | 42.6% | 0 | 0 | +28.7 ps | +58.0 ps | +441.4 ps | +3.6 ps | pass |
| inr_retx | full | 28,804 | 9,278.3 | 25.6% | 0 | 0 | +95.2 ps | +79.5 ps | +478.1 ps | +15.1 ps | pass |
| inr_egress_pending | full | 4,162 | 4,596.6 | 26.0% | 0 | 0 | +385.1 ps | +69.4 ps | +595.3 ps | +8.9 ps | pass |
| inr_ingress_release | full | 38,996 | 5,349.7 | 44.0% | 0 | 0 | +30.2 ps | +80.0 ps | +455.4 ps | +15.0 ps | pass |
| inr_ctx | full | 15,339 | 10,887.8 | 26.2% | 0 | 0 | +51.1 ps | +55.9 ps | +460.9 ps | +4.2 ps | pass |
| inr_slot | full | 36,172 | 8,037.5 | 26.1% | 0 | 0 | +46.7 ps | +51.9 ps | +459.2 ps | +4.0 ps | pass |
| inr_egress_window | WINDOW_BEATS 4 | 39,518 | 4,713.8 | 31.1% | 0 | 0 | +21.1 ps | +86.8 ps | +413.3 ps | +10.3 ps | pass |
| inr_egress_pack | full | 33,596 | 4,457.0 | 42.7% | 0 | 0 | +108.5 ps | +66.4 ps | +526.0 ps | +13.6 ps | pass |
| inr_xbar_slice | full | 23,805 | 3,164.6 | 45.9% | 0 | 0 | +166.9 ps | +92.7 ps | +507.6 ps | +13.2 ps | pass |

inr_ctx, inr_slot, inr_retx, inr_ingress_align and inr_egress_pending are laid
out at 25% utilization with the bank's 6 by 4 um macro halos and routing up to
M9, because macros take most of their area, and inr_egress_window at 25%
because it has few cells for its port bits.

## Known issues

Each line is a target that is missed, a part not laid out or synthesized, or
a limit of a check. A failing test would be listed with `bench::test` as its
item, which the test runner reads to report it as a known issue, and none is
listed now.

| Item | Reason |
|---|---|
| Layout of inr_bank | `make pnr` fails, because inr_bank at 64 slots is not laid out. Its macros are placed as an array by `syn/bank_macros.tcl` (each column's four rows stacked, on a 340 by 422 um die), and on this tree `make pnr UNIT=inr_bank` finished global routing with no overflow and, after repair, +0.03 ps of WC setup slack and +11.2 ps of WC hold slack, the worst setup path ending at an ALU output port (`o_alu_data`). With the macro placer's floorplan the same step had left -151.9 ps, 1,110 ps of it on the one wire from a macro's read data to its row multiplexer. Detailed routing does not fit the machine. On four threads under jemalloc it held 17.9 GB at a tenth of its first iteration and 21.3 GB near a third, and was stopped with 1.8 GB of memory left. On two threads, alone on the machine, it held 17.5 GB at a tenth and 20.1 GB near a third, and was stopped past 40% of its first iteration at 21.2 GB with 2.4 GB left and 8,872 violations open, so the memory does not come from the router's threads. No extracted figure exists, so the best figure is +0.03 ps of WC setup slack on global-routing parasitics |
| Layout of the egress glue | The builds inr_egress_port and inr_egress, which assemble the egress from its laid-out parts, have not been run to completion, because the 64-slot bank's layout took the machine's memory and time. One trial ran on an earlier form of this tree: inr_egress_port (19,052 cells besides its four blocks) was synthesized and placed on two threads in 87 minutes with a peak of 1.6 GB, against the abstract of a routed inr_egress_ctx and abstracts of inr_egress_window and inr_egress_pack taken after pin placement, before their cells were placed. Its synthesis check failed with -255.6 ps of WC setup slack. The failing paths run from the port's inputs through its own logic into a block's input pin: the read-back responses through the response select into the window's response pins (-240.6 ps, 8 levels), the event match into the window's event valid pins (-133.4 ps), and the control valid to `o_ctrl_want` (-193.3 ps), which no longer exists on this tree. A path from `i_evt` straight to the window's pin, with no logic between, missed by 91.9 ps, so these early abstracts make a block's input pins slower than its routed layout does, and the figures show where the glue lies on a budgeted path rather than its final margin. Closing the rest needs the response select and event match moved into the blocks or registered, which would change the egress's cycle timing |
| Output hold before placement | `make synth` pads the outputs of a unit for the hold margin of the port budgets but not those of the full design, because the resizer's hold repair had not finished its first pass after more than half an hour on its 2.2 million cells. The full design is judged on the hold of the paths that end at registers and macros (+69.6 ps at WC), and its unpadded output hold (+1.4 ps at WC) is printed beside it. Synthesis checks hold at WC alone, and the BC hold of inr_ingress_align and inr_egress_done_queue was still negative after padding (the BC hold of the units synthesized again on this tree was not read), which the layout pads again at clock tree synthesis |
| Clock skew, route and load between units | The port budgets compose when the clocks of two neighbouring units arrive together, because each unit takes its port delays from the clock at one of its own registers. The skew between units is not budgeted. Neither are the route between two units, the transition at a unit's inputs and the load on its outputs. The two half-period budgets add up to the whole period and leave nothing for the wire between units, and every unit is laid out with a zero-slew edge at each input and no load on each output, so a unit's layout counts neither the driver's delay into that wire nor the receiver's slower first stage (for example `o_timeout` of inr_csr into inr_retx, or `o_final` of inr_bank into inr_egress). `make synth` times the register-to-register paths across units in the full design with the receiving pins as load, but before placement, with ideal clocks and no wire load. No run measures the skew or the route between units, and no layout of the assembled design exists |
| Port delay reference | Port delays are taken from the clock pin of the unit's first flop by name, so that after clock tree synthesis ports see the registers' insertion delay. If that flop's clock arrives early or late compared with the others, port slack is off by the difference |
| Egress area | inr_egress is 475,598 cells before buffering (503,120 after), 78,438 of them flops (`make synth UNIT=inr_egress`, run before the egress port was split into submodules), down from 573,700 and 86,386 when the egress still computed the narrowing flags. Its four ports hold 420,085 of the cells, most of their flops in the eight-beat windows and output queues, and it is still too large to lay out whole on these machines |
| inr_bank timing at 512 slots | The 512-slot bank is timed only before placement and without wire load, by `make synth UNIT=inr_bank` with the 64-slot setting taken out of `syn/config.mk`, on a tree before the narrowing flags, the RAM bypass and the merge turn were added. Its issue-stage address drives 4,096 beat-valid flops, 512 generations, the collision compare and the 608 word macros (631 macros in all), and no 512-slot layout exists. Those paths kept +829.7 ps or more after buffering, and their margin after placement is not known |
| Cover-point sampling | The collision age is taken at the ingress handshakes, so a crossbar wait shifts it. Memory-error bins are sampled when the bench flips a bit, not when the design finds it. Retries used are read from the model. Each test writes its bins when cocotb cancels the test's tasks at its end, as cocotb 2.1 does for a passed and a failed test alike. A simulator that crashes writes no bins, and the cover-point report then fails on the missing file |
| Verilator case-item coverage | Verilator 5.052 never counts a case item whose statement is a `return`, so the items of `format_of` and `elem_bytes_log2` stay unhit in the line figures although every type passes through them |
| Formal depth | Twelve proofs are bounded (see Formal Proofs in the test plan of the Coonoor-INR Design Description), because PDR and k-induction did not close on them within ten to twenty minutes. The FIFO proofs cover depths 2 to 4, the fault-queue and send-done proofs depths 2 and 4, and the pending-send proofs depths 2 to 4, not the shipped depths, and of lanes 1 to 30 of the crossbar the proofs compare bit 0 alone, the other bits only in simulation |
| Formal scope | The proofs take small sizes and narrower inputs than the specification in places, each stated in its harness: the track proof uses ranks 0 to 3 and one children mask per group, the retx proofs a 5- or 7-bit clock with fixed TIMEOUT and RETENTION, the bank proof an INT32 adder in place of lane 0 of the ALU, chains of at most two merges and no slot reuse, and the egress proofs a model of the ports. Most harnesses read the units with their own assertions left out, because read_slang rejects their implications. The retx harness's lateness check counts every cycle of a deadline's window in which an event is shown and keeps its count across re-arms, so its proofs allow more lateness than the specification. The exact bound is checked only in simulation, by the checker that the retx bench binds |
| Words after a memory error | The flags and data of a word after an uncorrectable memory error are not specified, because the operation ends with the discard flag, and no bench checks them |
| Send binding in the flag tests | The ports do not show when a send is bound. `top::test_flags_bound_during_merge` relies on stalled replays holding all eight send contexts, and no check confirms that a given trial's bind fell inside the merge |
| Flag faults unseen at the ports | Eight kinds of fault were planted in a scratch copy against the top-level flag tests (`top::test_flag_*`), and four were caught. Dropping the flags on the bank's forward path, ignoring the lane mask of the narrowing flags, ORing read-back flags into every send context and zeroing the flags at a context bind passed every top-level flag test. The first of them fails `bank::test_final_merge_forwarded_successor`. Planted again in a scratch copy of this tree and run on the unit benches, ignoring the lane mask fails `alu::test_narrow_flags_directed` and `bank::test_narrow_flags_past_endi`, and zeroing the flags at a bind fails `egress::test_random_traffic` and `egress::test_narrow_root_flags`. A broader form of the third, in which every collecting context of a port ORs in the flags on the port's read-back response bus in every cycle, fails 16 egress tests (among them `egress::test_random_traffic`). Excess bytes never reach the ALU as values that would raise a flag, and the ports do not show when a merge is forwarded or a send is bound |
| Order-dependent flags | For three or more contributions the reference model leaves free the exception flags that depend on the merge order, so those are not checked |
| Short group retention | The group wheel's lead is 1,026 cycles. With a retention of 1,027 cycles or less, a group deadline armed within three cycles of its visit fires up to four cycles late. The register file keeps RETENTION at 4,096 or more, so the top level cannot reach it, and the retx testbench runs only at retentions that the register file allows |
| Replay against the end of retention | The loss test's children resend once per timeout until a RESULT, a replay, an ABORT or a stale NACK ends their operation. A resend whose header meets the retention deadline of its result can get either a replay or a stale NACK, and the reference model accepts only the replay when the header waited in the ingress longer than its race windows allow (see Header wait in the model). Reaching it needs a lost multicast and three lost replays to one child, or a long ingress queue, and no seed run shows it (`make test BENCH=top TESTCASE=test_loss_recovery SEED=...` completed 2,000 of 2,000 at seeds 1, 5 and 13). A child that ends with a stale NACK after its siblings completed fails the test, which names the group, sequence and child |
| Header wait in the model | The reference model takes a header as reaching the event pipeline at most 35 cycles after its first beat plus one cycle for every event of another kind that it knows the pipeline takes meanwhile, as the Ordering table of the Coonoor-INR Interface Specification gives. It counts its own commands, the events of the deadlines it tracks, a send-done for every data packet, truncation events, and a release or group event for every decision that frees a slot or arms a group deadline. Because no send-done latency is specified, a send-done is counted over the 35 cycles after its packet's last beat, and for cycles not yet reached every owed send, pending deadline and command in progress is counted, so the count is an upper bound. The retention, group-deadline and timer races use this bound. A deadline armed by a header is taken as armed up to that wait plus the six pipeline stages of the Coonoor-INR Design Description. The wait has no bound while other events keep arriving, and the model stops counting at 4,096 cycles |
| Memory-error model cases | `top::test_model_cases` replays the model's memory-error cases with a truncated contribution, because the ports do not show the slot that a bit flip would need |
| Owner at a poison lookup | A poison event has no handshake, so the pipe bench bounds its owner lookup to a window of cycles and accepts any owner that the table held in it. When the slot's owner is written inside that window, either owner passes, so a lookup one or two cycles off would not be caught there |
| Allocation race window | The slot return offset is checked exactly only with no other release event waiting: at the ports by `top::test_slot_return_offset` (14 cycles after an ABORT's first beat), and at the pipe bench by `pipe::test_alloc_boundary` (14 cycles after a retention expiry, 7 after a late send-done). With release events queued the specification gives no figure, and `pipe::test_alloc_meets_release` accepts either outcome up to about 15 cycles after the release |
| Retry bound after an egress hold | After `Inr.hold_egress()` ends, the reference model lets a retry or abort packet that the hold kept back start up to (16 + n) × 67 + 96 cycles after every egress port is ready again, n being the timer packets still owed, from the control queue's depth and the two data packets of up to 33 beats that a port may send ahead of a control packet. Deadlines after that keep the normal bound. A cut-through packet that waits for its beats can hold a port longer than 33 cycles, which the specification does not bound, and a result multicast that a hold kept back gets the same drain time, although it can also wait in the pending-send queue, whose wait the specification gives in sends and not in cycles. Without a hold, a deadline's event may reach the event pipeline three cycles late for every cycle in which the model counts an event that holds the timer's output, and a retransmit request or ABORT then starts within 13 cycles plus one per control packet still owed, plus two of the longest expected data packets for each of those and for itself (Timers, Coonoor-INR Interface Specification). Backpressure below 1 on any port counts as a hold, because the specification bounds these packets only on ports that are ready in every cycle. The 96-cycle tail of the drain after a hold has no figure in the specification |
| Handshake X rule | The checker's valid-known assertion cannot fire under Verilator, which has two states. The assertion that the design's valid outputs are low in reset stands in for it |
