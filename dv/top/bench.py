# ==============================================================================
# bench.py : top-level testbench of inr_top
# ==============================================================================

TOPLEVEL      = "inr_top"
FILELISTS     = ["inr_top.f"]
EXTRA_SOURCES = ["../env/memory.vlt"]
TEST_MODULES  = ["test_top", "test_control", "test_reset", "test_perf", "test_recovery", "test_cases"]
PARALLEL      = True
