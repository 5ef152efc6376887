# ==============================================================================
# bench.py : register file testbench build settings
# ==============================================================================

TOPLEVEL = "inr_csr"
FILELISTS = ["inr_csr.f"]
EXTRA_SOURCES = ["../formal/inr_csr_check.sv"]
TEST_MODULES = ["test_csr"]
