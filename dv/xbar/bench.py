# ==============================================================================
# bench.py : crossbar unit testbench
# ==============================================================================

TOPLEVEL = "inr_xbar"
FILELISTS = ["inr_xbar.f"]
TEST_MODULES = ["test_xbar"]
