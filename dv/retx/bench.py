# ==============================================================================
# bench.py : timer wheel testbench build settings
# ==============================================================================

TOPLEVEL = "inr_retx"
FILELISTS = ["inr_retx.f"]
EXTRA_SOURCES = ["../formal/inr_retx_check.sv"]
TEST_MODULES = ["test_retx"]
