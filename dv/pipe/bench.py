# ==============================================================================
# bench.py : event pipeline testbench build settings
# ==============================================================================

TOPLEVEL = "inr_pipe_tb"
FILELISTS = ["inr_pipe.f"]
EXTRA_SOURCES = ["inr_pipe_tb.sv", "../formal/inr_slot_check.sv", "../formal/inr_track_check.sv"]
TEST_MODULES = ["test_pipe", "test_alloc", "test_ram_reads"]
