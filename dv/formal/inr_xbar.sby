# ==============================================================================
# inr_xbar.sby : crossbar ordering and bank selection checks
# ==============================================================================

# Bounded. abc pdr ran for ten minutes on the order and bank properties
# without a result, and k-induction needs invariants on the queue registers,
# which the harness cannot name while the unit is read on its own. The
# depths are the largest that finished in about a minute each on a shared
# machine. Eight steps are a reset and seven cycles of traffic, enough for a
# watched beat to reach its bank behind full ingress and bank queues, for
# every queue pointer to wrap and for every round-robin pointer to take each
# value. The delivery task stops at seven steps, because its beat count makes
# each further step several times slower. Longer sequences of these events
# are not covered. Of lanes 1 to 30 the lanes task compares bit 0 alone,
# which puts compared bits in every one of the five slices of the crossbar,
# and the other bits are compared only in simulation.

[tasks]
order
route
lanes
delivery

[options]
mode bmc
order: depth 8
route: depth 8
lanes: depth 8
delivery: depth 7

# scorr merges the slices' copies of the queue and arbiter state, which the
# zero start below makes equal from the first step, before the unrolling
[engines]
abc scorr; bmc3

[script]
# The unit is read alone and without its own assertions, whose implications
# read_slang rejects, and the harness read next instantiates it
read_slang --ignore-assertions -G QUEUE_DEPTH=2 --top inr_xbar inr_pkg.sv inr_fifo.sv inr_xbar_slice.sv inr_xbar.sv
order: read_slang -G QUEUE_DEPTH=2 --top inr_xbar_formal inr_pkg.sv inr_formal_reset.sv inr_xbar_formal.sv
route: read_slang -G QUEUE_DEPTH=2 -G CHECK_META=1 --top inr_xbar_formal inr_pkg.sv inr_formal_reset.sv inr_xbar_formal.sv
lanes: read_slang -G QUEUE_DEPTH=2 -G CHECK_EDGES=1 --top inr_xbar_formal inr_pkg.sv inr_formal_reset.sv inr_xbar_formal.sv
delivery: read_slang -G QUEUE_DEPTH=2 --top inr_xbar_formal inr_pkg.sv inr_formal_reset.sv inr_xbar_formal.sv
prep -top inr_xbar_formal

# The unit's registers start at zero in every task but delivery. Each slice
# keeps its own copy of the queue state and stored bank fields, and while
# the copies started from different values BMC solved them apart, which took
# the order task 27 minutes. The first cycle is a reset, so an initial value
# shows only in an entry read before it is written, and such a beat breaks
# the beat count of the delivery task, which keeps arbitrary initial values.
~delivery: setundef -zero -init inr_xbar

# Each task keeps its own group of properties
order: chformal -remove */a_flight_bound */a_progress */g_check[*].a_bank_selected */g_check[*].a_beat_intact
route: chformal -remove */a_flight_bound */a_progress */g_check[*].a_first_once */g_check[*].a_second_after */g_check[*].a_tag_known
lanes: chformal -remove */a_flight_bound */a_progress */g_check[*].a_first_once */g_check[*].a_second_after */g_check[*].a_tag_known */g_check[*].a_bank_selected
delivery: chformal -remove */g_check[*].*

[files]
../../rtl/inr_pkg.sv
../../rtl/inr_fifo.sv
../../rtl/inr_xbar_slice.sv
../../rtl/inr_xbar.sv
inr_formal_reset.sv
inr_xbar_formal.sv
