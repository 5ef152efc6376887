# ==============================================================================
# bench.py : register file testbench built with 64 slots
# ==============================================================================

# The csr bench's settings are written out, because the mutant tools read
# TOPLEVEL and TEST_MODULES from this file as text
TOPLEVEL      = "inr_csr"
FILELISTS     = ["inr_csr.f"]
EXTRA_SOURCES = ["../formal/inr_csr_check.sv"]
TEST_MODULES  = ["test_csr_slots"]
PARAMETERS    = {"SLOT_COUNT": 64}
