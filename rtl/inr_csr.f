inr_pkg.sv
inr_csr.sv
