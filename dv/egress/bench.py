# ==============================================================================
# bench.py : egress testbench build settings
# ==============================================================================

TOPLEVEL = "inr_egress"
FILELISTS = ["inr_egress.f"]
TEST_MODULES = ["test_egress", "test_egress_narrow"]
