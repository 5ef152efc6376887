inr_pkg.sv
inr_fault_queue.sv
inr_fault_counters.sv
inr_fault.sv
