inr_pkg.sv
inr_alu_pkg.sv
inr_select_reg.sv
inr_shift_queue.sv
inr_alu_narrow_lane.sv
inr_alu_flags.sv
inr_alu_narrow.sv
inr_egress_pkg.sv
inr_egress_ctx.sv
inr_egress_window.sv
inr_egress_pack.sv
inr_egress_port.sv
