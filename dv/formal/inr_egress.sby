# ==============================================================================
# inr_egress.sby : send request to send-done bookkeeping of the egress
# ==============================================================================

# The glue task proves the bookkeeping by k-induction, with the pending
# queue's counts taken from its own proof. The done task follows one marked
# request from its arrival to its send-done and is bounded, because its place
# in the pending queue would need the content of every entry. Ten steps are a
# reset and nine cycles, enough for a request bound at once to be reported
# (seven steps). The paths task shows a drop reported at step 13 and the
# marked request leaving the pending queue at step 13. A request that waited
# is first reported at step 18, which a cover run of depth 20 reached after
# 40 minutes, so it is left out here. Those paths rest on the induction and
# the unit proofs.

[tasks]
glue
done
paths

[options]
glue: mode prove
glue: depth 3
done: mode bmc
done: depth 10
paths: mode cover
paths: depth 14

[engines]
smtbmc yices

[script]
# The RTL is read without its own assertions, whose implications read_slang
# rejects, with the formal models of the RAM and of the ports, and the probe
# that brings out the bookkeeping. The harness read next states the
# properties.
read_slang --ignore-assertions -G PENDING_RETRIES=2 --top inr_egress_probe inr_pkg.sv inr_egress_pkg.sv inr_ram_1r1w.sv inr_fifo.sv inr_egress_pending.sv inr_egress_ctx.sv inr_egress_done_queue.sv inr_egress_port.sv inr_egress.sv inr_egress_probe.sv
read_slang -G PENDING_RETRIES=2 --top inr_egress_formal inr_pkg.sv inr_egress_pkg.sv inr_formal_reset.sv inr_egress_formal.sv
prep -top inr_egress_formal

# The induction takes the pending queue's counts as given
glue: chformal -remove */a_marked_* */a_drop_retry
glue: chformal -assert2assume */a_pending_count */a_pending_bounds

# The bounded task keeps the marked request's properties and checks the
# pending queue's counts that the induction takes as given
done: chformal -remove */a_one_path */a_flow */a_bind_* */a_ack_* */a_drop_write */a_done_room */a_reserve_bound */a_room_* */a_pending_rules */a_ctx_settled

[files]
../../rtl/inr_pkg.sv
../../rtl/inr_egress_pkg.sv
../../rtl/inr_fifo.sv
../../rtl/inr_egress_pending.sv
../../rtl/inr_egress_ctx.sv
../../rtl/inr_egress_done_queue.sv
../../rtl/inr_egress.sv
inr_ram_1r1w.sv
inr_egress_port.sv
inr_egress_probe.sv
inr_formal_reset.sv
inr_egress_formal.sv
