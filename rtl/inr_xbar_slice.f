inr_pkg.sv
inr_fifo.sv
inr_xbar_slice.sv
