# ==============================================================================
# bench.py : fault unit testbench build settings
# ==============================================================================

TOPLEVEL = "inr_fault"
FILELISTS = ["inr_fault.f"]
TEST_MODULES = ["test_fault"]
