// ==============================================================================
// memory.vlt : register-file model arrays open to error injection
// ==============================================================================

`verilator_config

public_flat_rw -module "fakeregfile_*" -var "mem"
