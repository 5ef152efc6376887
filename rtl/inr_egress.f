inr_pkg.sv
inr_alu_pkg.sv
inr_fifo.sv
inr_select_reg.sv
inr_shift_queue.sv
-f inr_macros.f
inr_ram_1r1w.sv
inr_alu_narrow_lane.sv
inr_alu_flags.sv
inr_alu_narrow.sv
inr_egress_pkg.sv
inr_egress_ctx.sv
inr_egress_pending.sv
inr_egress_done_queue.sv
inr_egress_window.sv
inr_egress_pack.sv
inr_egress_port.sv
inr_egress.sv
