# ==============================================================================
# inr_fault_queue.sby : fault record order and level proofs
# ==============================================================================

[tasks]
depth2
depth4

[options]
mode prove

[engines]
abc pdr

[script]
# The unit is read alone and without its own assertions, whose implications
# read_slang rejects, and the harness read next instantiates it
depth2: read_slang --ignore-assertions -G DEPTH=2 --top inr_fault_queue inr_pkg.sv inr_fault_queue.sv
depth4: read_slang --ignore-assertions -G DEPTH=4 --top inr_fault_queue inr_pkg.sv inr_fault_queue.sv
depth2: read_slang -G DEPTH=2 --top inr_fault_queue_formal inr_pkg.sv inr_formal_reset.sv inr_formal_order.sv inr_fault_queue_formal.sv
depth4: read_slang -G DEPTH=4 --top inr_fault_queue_formal inr_pkg.sv inr_formal_reset.sv inr_formal_order.sv inr_fault_queue_formal.sv
prep -top inr_fault_queue_formal

[files]
../../rtl/inr_pkg.sv
../../rtl/inr_fault_queue.sv
inr_formal_reset.sv
inr_formal_order.sv
inr_fault_queue_formal.sv
