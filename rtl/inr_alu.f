inr_pkg.sv
inr_alu_pkg.sv
inr_alu_minmax.sv
inr_alu_fp32_add.sv
inr_alu_lane.sv
inr_alu_flags.sv
inr_alu.sv
inr_alu_narrow_lane.sv
inr_alu_narrow.sv
