# ==============================================================================
# inr_retx.sby : deadline wheel disarm and progress proofs
# ==============================================================================

# Each task watches one slot or one group. Every entry of a wheel is handled
# alike and arms are free in time, so any trace of another entry is a trace
# of the watched one, shifted by some idle cycles. The disarm tasks are
# unbounded.
#
# The window and stall tasks are bounded. PDR gave no result on the window
# properties within 20 minutes at two slots with a 5-bit clock, nor within
# five to eight minutes at four slots with a 7-bit clock. With two slots, two
# groups, a 5-bit clock and a lower limit of 6, every delay is 6, 7 or 15
# cycles. Thirty-six steps are a reset and 35 cycles, which hold a deadline
# of the longest delay armed in the first cycle with one period, the event
# latency and 15 further cycles of allowance, and a whole retry chain of four
# timeouts armed in the first cycle. Longer sequences of deadlines are not
# covered.

[tasks]
disarm_slot  disarm
disarm_group disarm
window_slot  window
window_group window
stall_slot   stall
stall_group  stall
cover

[options]
disarm: mode prove
window: mode bmc
window: depth 36
stall: mode bmc
stall: depth 36
cover: mode cover
cover: depth 36

[engines]
disarm: abc pdr
window: abc bmc3
stall: abc bmc3
cover: smtbmc

[script]
# One read, because the harness gives the unit its small clock and entry
# types. read_slang defines SYNTHESIS, which leaves out the unit's own
# assertions.
disarm_slot: read_slang -G SLOT_DEPTH=4 -G GROUP_DEPTH=2 -G CLOCK_W=7 -G FLOOR=8 -G WATCH_SLOT=1 --top inr_retx_formal inr_pkg.sv inr_retx_pkg.sv inr_ram_1r1w.sv inr_retx_wheel.sv inr_retx.sv inr_formal_reset.sv inr_retx_formal.sv
disarm_group: read_slang -G SLOT_DEPTH=4 -G GROUP_DEPTH=2 -G CLOCK_W=7 -G FLOOR=8 -G WATCH_GROUP=1 --top inr_retx_formal inr_pkg.sv inr_retx_pkg.sv inr_ram_1r1w.sv inr_retx_wheel.sv inr_retx.sv inr_formal_reset.sv inr_retx_formal.sv
window_slot: read_slang -G SLOT_DEPTH=2 -G GROUP_DEPTH=2 -G CLOCK_W=5 -G FLOOR=6 -G WATCH_SLOT=1 --top inr_retx_formal inr_pkg.sv inr_retx_pkg.sv inr_ram_1r1w.sv inr_retx_wheel.sv inr_retx.sv inr_formal_reset.sv inr_retx_formal.sv
window_group: read_slang -G SLOT_DEPTH=2 -G GROUP_DEPTH=2 -G CLOCK_W=5 -G FLOOR=6 -G WATCH_GROUP=1 --top inr_retx_formal inr_pkg.sv inr_retx_pkg.sv inr_ram_1r1w.sv inr_retx_wheel.sv inr_retx.sv inr_formal_reset.sv inr_retx_formal.sv
stall_slot: read_slang -G SLOT_DEPTH=2 -G GROUP_DEPTH=2 -G CLOCK_W=5 -G FLOOR=6 -G STALLS=2 -G WATCH_SLOT=1 --top inr_retx_formal inr_pkg.sv inr_retx_pkg.sv inr_ram_1r1w.sv inr_retx_wheel.sv inr_retx.sv inr_formal_reset.sv inr_retx_formal.sv
stall_group: read_slang -G SLOT_DEPTH=2 -G GROUP_DEPTH=2 -G CLOCK_W=5 -G FLOOR=6 -G STALLS=2 -G WATCH_GROUP=1 --top inr_retx_formal inr_pkg.sv inr_retx_pkg.sv inr_ram_1r1w.sv inr_retx_wheel.sv inr_retx.sv inr_formal_reset.sv inr_retx_formal.sv
cover: read_slang -G SLOT_DEPTH=2 -G GROUP_DEPTH=2 -G CLOCK_W=5 -G FLOOR=6 -G WATCH_SLOT=1 --top inr_retx_formal inr_pkg.sv inr_retx_pkg.sv inr_ram_1r1w.sv inr_retx_wheel.sv inr_retx.sv inr_formal_reset.sv inr_retx_formal.sv
prep -top inr_retx_formal

# The disarm and kind properties hold whatever the event pipeline does, so
# those tasks drop the ready rule
disarm: chformal -remove */m_ready */a_not_early */a_not_late

[files]
../../rtl/inr_pkg.sv
../../rtl/inr_retx_pkg.sv
inr_ram_1r1w.sv
../../rtl/inr_retx_wheel.sv
../../rtl/inr_retx.sv
inr_formal_reset.sv
inr_retx_formal.sv
