# ==============================================================================
# bench.py : ALU testbench build settings
# ==============================================================================

TOPLEVEL = "tb_alu"
FILELISTS = ["inr_alu.f"]
EXTRA_SOURCES = ["tb_alu.sv"]
TEST_MODULES = ["test_alu", "test_narrow"]
PARALLEL = True
