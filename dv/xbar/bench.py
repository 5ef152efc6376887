# ==============================================================================
# bench.py : crossbar unit testbench, both queue organisations
# ==============================================================================

TOPLEVEL = "tb_xbar"
FILELISTS = ["inr_xbar.f"]
EXTRA_SOURCES = ["tb_xbar.sv"]
TEST_MODULES = ["test_xbar"]
