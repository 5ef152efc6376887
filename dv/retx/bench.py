# ==============================================================================
# bench.py : timer wheel testbench build settings
# ==============================================================================

TOPLEVEL = "inr_retx"
FILELISTS = ["inr_retx.f"]
TEST_MODULES = ["test_retx"]
