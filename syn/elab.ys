# ==============================================================================
# elab.ys : whole-design elaboration checks
# ==============================================================================

read_slang --ignore-assertions --top inr_top -f inr_top.f
hierarchy -check -top inr_top
proc
opt_clean

# No latch anywhere in the design
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# No combinational loop, undriven or multiply driven net
check -assert
