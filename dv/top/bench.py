# ==============================================================================
# bench.py : top-level testbench of inr_top
# ==============================================================================

TOPLEVEL      = "inr_top"
FILELISTS     = ["inr_top.f"]
EXTRA_SOURCES = ["public.vlt", "inr_handshake_check.sv", "inr_top_check.sv"]
TEST_MODULES  = ["test_top", "test_control", "test_reset", "test_perf", "test_backpressure"]
PARALLEL      = True

# The tests reach the ports only, which public.vlt opens. Everything inside
# stays private, so Verilator keeps its optimizations.
PUBLIC        = False
