inr_pkg.sv
inr_ingress_pkg.sv
inr_fifo.sv
inr_ingress_parse.sv
