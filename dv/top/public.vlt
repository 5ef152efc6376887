// ==============================================================================
// public.vlt : top-level ports open to the testbench
// ==============================================================================

`verilator_config

public_flat_rw -module "inr_top" -var "i_*"
public_flat_rw -module "inr_top" -var "o_*"
