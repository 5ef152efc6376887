inr_pkg.sv
inr_pipe_pkg.sv
-f inr_macros.f
inr_ram_1r1w.sv
inr_fifo.sv
inr_skid.sv
inr_ctx.sv
