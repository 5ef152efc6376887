# ==============================================================================
# bench.py : top-level testbench of inr_top
# ==============================================================================

TOPLEVEL      = "inr_top"
FILELISTS     = ["inr_top.f"]
EXTRA_SOURCES = ["public.vlt", "../env/memory.vlt", "inr_handshake_check.sv", "inr_top_check.sv", "../formal/inr_fifo_check.sv", "../formal/inr_fault_queue_check.sv",
                 "../formal/inr_slot_check.sv"]
TEST_MODULES  = ["test_top", "test_control", "test_reset", "test_perf", "test_formats", "test_faults",
                 "test_ecc", "test_backpressure", "test_recovery", "test_cases", "test_replay", "test_flags",
                 "test_decisions", "test_narrow_flags", "test_meetings", "test_requirements", "test_turns",
                 "test_crowds"]
PARALLEL      = True

# The tests reach the ports only, which public.vlt opens, and the RAM model
# arrays, which memory.vlt opens. Everything else stays private, so Verilator
# keeps its optimizations.
PUBLIC        = False
