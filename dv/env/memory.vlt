// ==============================================================================
// memory.vlt : register-file model arrays open to error injection
// ==============================================================================

`verilator_config

public_flat_rw -module "fakeregfile_*" -var "mem"

// Keep one class per macro model instead of a copy of its code per tile, so
// that benches with hundreds of tiles build faster
no_inline -module "fakeregfile_*"
