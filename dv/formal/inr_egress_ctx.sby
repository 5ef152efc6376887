# ==============================================================================
# inr_egress_ctx.sby : send context sequencing and send-done proofs
# ==============================================================================

[tasks]
sequence

[options]
mode prove

[engines]
abc pdr

[script]
# The unit is read alone and without its own assertions, whose implications
# read_slang rejects, and the harness read next instantiates it
read_slang --ignore-assertions --top inr_egress_ctx inr_pkg.sv inr_egress_pkg.sv inr_egress_ctx.sv
read_slang --top inr_egress_ctx_formal inr_pkg.sv inr_egress_pkg.sv inr_formal_reset.sv inr_egress_ctx_formal.sv
prep -top inr_egress_ctx_formal

[files]
../../rtl/inr_pkg.sv
../../rtl/inr_egress_pkg.sv
../../rtl/inr_egress_ctx.sv
inr_formal_reset.sv
inr_egress_ctx_formal.sv
