inr_pkg.sv
inr_pipe_pkg.sv
inr_track_pkg.sv
-f inr_macros.f
inr_ram_1r1w.sv
inr_fifo.sv
inr_skid.sv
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
