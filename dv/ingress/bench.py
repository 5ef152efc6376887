# ==============================================================================
# bench.py : ingress slice unit testbench
# ==============================================================================

TOPLEVEL = "inr_ingress"
FILELISTS = ["inr_ingress.f"]
TEST_MODULES = ["test_ingress"]
