inr_pkg.sv
inr_ingress_pkg.sv
inr_fifo.sv
-f inr_macros.f
inr_ram_1r1w.sv
inr_widen.sv
inr_ingress_parse.sv
inr_ingress_align.sv
inr_ingress_release.sv
inr_ingress.sv
