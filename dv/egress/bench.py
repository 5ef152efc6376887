# ==============================================================================
# bench.py : egress testbench build settings
# ==============================================================================

TOPLEVEL = "inr_egress"
FILELISTS = ["inr_egress.f"]
TEST_MODULES = ["test_egress", "test_egress_narrow"]
EXTRA_SOURCES = [
    "../formal/inr_egress_pending_check.sv",
    "../formal/inr_egress_ctx_check.sv",
    "../formal/inr_egress_done_queue_check.sv",
    "../formal/inr_egress_send_check.sv",
]
