# ==============================================================================
# bench.py : bank and ALU testbench build settings
# ==============================================================================

TOPLEVEL = "inr_bank_tb"
FILELISTS = ["inr_bank_alu.f"]
EXTRA_SOURCES = ["../env/memory.vlt", "inr_bank_tb.sv", "../formal/inr_bank_check.sv"]
TEST_MODULES = ["test_bank", "test_bank_ram"]
PARAMETERS = {"BANK_ID": 1, "NUM_SLOTS": 512}
