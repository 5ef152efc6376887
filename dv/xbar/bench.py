# ==============================================================================
# bench.py : crossbar unit testbench
# ==============================================================================

TOPLEVEL = "inr_xbar"
FILELISTS = ["inr_xbar.f"]
EXTRA_SOURCES = ["../formal/inr_xbar_check.sv"]
TEST_MODULES = ["test_xbar"]
