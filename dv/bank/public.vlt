// ==============================================================================
// public.vlt : RAM arrays open to the error-injection tests
// ==============================================================================

`verilator_config

public_flat_rw -module "inr_ram_1r1w" -var "mem_r"
