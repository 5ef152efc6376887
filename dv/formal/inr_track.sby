# ==============================================================================
# inr_track.sby : exactly-once acceptance and completion proofs
# ==============================================================================

# decide is unbounded. It takes inr_track_decide, with its event parts and
# the window advance, over tables that the harness holds: one group context
# and four track entries. Every event is decided from the written tables, as
# the track stage does when no event is one or two stages ahead. The harness
# asserts the invariants that tie the window entries, track entries and the
# watched operation together, so one-step induction closes. abc pdr ran for
# eight minutes and smtbmc with yices for ten without a result, and bitwuzla
# closes the induction step in about a minute.
#
# reach shows that a completion of more than one child is reachable under the
# decide harness's assumptions, and pipe_reach shows the same and the window
# move under the pipe harness's.
#
# pipe is bounded. It takes the whole track stage with its table RAM, so the
# bypasses of the event one stage ahead and of the track write two stages
# ahead are in the proof, at two slots and two groups. Twelve steps are a
# reset, the two-cycle sweep and nine cycles in which events enter back to
# back, and the first six events reach write-back. That covers a create and
# contributions from every child with each bypass taken, and a window move in
# which an entry is released and the next sequence number opens at the same
# entry (pipe_reach reaches it with four events). Each of the last steps took
# two to five times as long as the one before. Thirteen steps took four to
# seven minutes on a loaded machine, over the time that a proof may take.

[tasks]
decide
reach
pipe
pipe_reach

[options]
decide: mode prove
decide: depth 1
reach: mode cover
reach: depth 8
pipe: mode bmc
pipe: depth 12
pipe_reach: mode cover
pipe_reach: depth 12

[engines]
smtbmc bitwuzla

[script]
# The units are read alone and without their own assertions, whose
# implications read_slang rejects, and the harness read next instantiates them
decide: read_slang --ignore-assertions --top inr_track_decide inr_pkg.sv inr_pipe_pkg.sv inr_track_pkg.sv inr_track_window.sv inr_track_decide_header.sv inr_track_decide_slot.sv inr_track_decide_timer.sv inr_track_decide_command.sv inr_track_decide.sv
reach: read_slang --ignore-assertions --top inr_track_decide inr_pkg.sv inr_pipe_pkg.sv inr_track_pkg.sv inr_track_window.sv inr_track_decide_header.sv inr_track_decide_slot.sv inr_track_decide_timer.sv inr_track_decide_command.sv inr_track_decide.sv
decide: read_slang -G TRACK_SLOTS=4 --top inr_track_decide_formal inr_pkg.sv inr_pipe_pkg.sv inr_formal_reset.sv inr_track_table_model.sv inr_track_decide_formal.sv
reach: read_slang -G TRACK_SLOTS=4 --top inr_track_decide_formal inr_pkg.sv inr_pipe_pkg.sv inr_formal_reset.sv inr_track_table_model.sv inr_track_decide_formal.sv
decide: prep -top inr_track_decide_formal
reach: prep -top inr_track_decide_formal
pipe: read_slang --ignore-assertions -G TRACK_SLOTS=2 --top inr_track inr_pkg.sv inr_pipe_pkg.sv inr_track_pkg.sv inr_ram_1r1w.sv inr_fifo.sv inr_track_window.sv inr_track_decide_header.sv inr_track_decide_slot.sv inr_track_decide_timer.sv inr_track_decide_command.sv inr_track_decide.sv inr_track_ctrl.sv inr_track.sv
pipe_reach: read_slang --ignore-assertions -G TRACK_SLOTS=2 --top inr_track inr_pkg.sv inr_pipe_pkg.sv inr_track_pkg.sv inr_ram_1r1w.sv inr_fifo.sv inr_track_window.sv inr_track_decide_header.sv inr_track_decide_slot.sv inr_track_decide_timer.sv inr_track_decide_command.sv inr_track_decide.sv inr_track_ctrl.sv inr_track.sv
pipe: read_slang -G TRACK_SLOTS=2 --top inr_track_formal inr_pkg.sv inr_pipe_pkg.sv inr_formal_reset.sv inr_track_table_model.sv inr_track_formal.sv
pipe_reach: read_slang -G TRACK_SLOTS=2 --top inr_track_formal inr_pkg.sv inr_pipe_pkg.sv inr_formal_reset.sv inr_track_table_model.sv inr_track_formal.sv
pipe: prep -top inr_track_formal
pipe_reach: prep -top inr_track_formal

[files]
../../rtl/inr_pkg.sv
../../rtl/inr_pipe_pkg.sv
../../rtl/inr_track_pkg.sv
inr_ram_1r1w.sv
../../rtl/inr_fifo.sv
../../rtl/inr_track_window.sv
../../rtl/inr_track_decide_header.sv
../../rtl/inr_track_decide_slot.sv
../../rtl/inr_track_decide_timer.sv
../../rtl/inr_track_decide_command.sv
../../rtl/inr_track_decide.sv
../../rtl/inr_track_ctrl.sv
../../rtl/inr_track.sv
inr_formal_reset.sv
inr_track_table_model.sv
inr_track_formal.sv
inr_track_decide_formal.sv
