# ==============================================================================
# bench.py : register file testbench build settings
# ==============================================================================

TOPLEVEL = "inr_csr"
FILELISTS = ["inr_csr.f"]
TEST_MODULES = ["test_csr"]
