# ==============================================================================
# bench.py : top-level testbench of inr_top
# ==============================================================================

TOPLEVEL     = "inr_top"
FILELISTS    = ["inr_top.f"]
TEST_MODULES = ["test_top", "test_control", "test_reset", "test_perf", "test_formats", "test_faults", "test_ecc"]
PARALLEL     = True
