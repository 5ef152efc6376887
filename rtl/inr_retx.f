inr_pkg.sv
inr_retx_pkg.sv
-f inr_macros.f
inr_ram_1r1w.sv
inr_retx_wheel.sv
inr_retx.sv
