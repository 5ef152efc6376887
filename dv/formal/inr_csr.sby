# ==============================================================================
# inr_csr.sby : AXI4-Lite handshake and response proofs
# ==============================================================================

[tasks]
axil

[options]
mode prove

[engines]
abc pdr

[script]
# The unit is read alone and without its own assertions, whose implications
# read_slang rejects, and the harness read next instantiates it
read_slang --ignore-assertions --top inr_csr inr_pkg.sv inr_csr.sv
read_slang --top inr_csr_formal inr_pkg.sv inr_formal_reset.sv inr_csr_formal.sv
prep -top inr_csr_formal

[files]
../../rtl/inr_pkg.sv
../../rtl/inr_csr.sv
inr_formal_reset.sv
inr_csr_formal.sv
