inr_pkg.sv
inr_bank_pkg.sv
inr_alu_pkg.sv
inr_ingress_pkg.sv
inr_egress_pkg.sv
inr_pipe_pkg.sv
inr_retx_pkg.sv
inr_track_pkg.sv
inr_alu_minmax.sv
inr_alu_fp32_add.sv
inr_alu_lane.sv
inr_alu_flags.sv
inr_alu.sv
inr_alu_narrow_lane.sv
inr_alu_narrow.sv
-f inr_macros.f
inr_ram_1r1w.sv
inr_secded_enc.sv
inr_secded_dec.sv
inr_bank_word_enc.sv
inr_bank_word_dec.sv
inr_skid.sv
inr_bank_collide.sv
inr_bank.sv
inr_fifo.sv
inr_select_reg.sv
inr_shift_queue.sv
inr_widen.sv
inr_ingress_parse.sv
inr_ingress_align.sv
inr_ingress_release.sv
inr_ingress.sv
inr_xbar_slice.sv
inr_xbar.sv
inr_egress_ctx.sv
inr_egress_pending.sv
inr_egress_done_queue.sv
inr_egress_window.sv
inr_egress_pack.sv
inr_egress_port.sv
inr_egress.sv
inr_ctx.sv
inr_slot_free.sv
inr_slot_owner.sv
inr_slot.sv
inr_track_window.sv
inr_track_decide_header.sv
inr_track_decide_slot.sv
inr_track_decide_timer.sv
inr_track_decide_command.sv
inr_track_decide.sv
inr_track_ctrl.sv
inr_track.sv
inr_retx_wheel.sv
inr_retx.sv
inr_fault_queue.sv
inr_fault_counters.sv
inr_fault.sv
inr_csr.sv
inr_top.sv
