// ==============================================================================
// tb_alu.sv : testbench top holding the merge and narrowing units
// ==============================================================================

module tb_alu
  import inr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Merge
    input  logic                           i_valid,
    input  op_e                            i_op,
    input  logic                           i_int,
    input  logic                           i_store,
    input  logic                           i_forward_next,
    input  logic   [LANES-1:0][LANE_W-1:0] i_acc,
    input  logic   [LANES-1:0][LANE_W-1:0] i_data,
    input  dtype_e                         i_dtype,
    input  logic   [LANES-1:0]             i_lanes,
    output logic                           o_valid,
    output logic   [LANES-1:0][LANE_W-1:0] o_result,
    output flags_t                         o_flags,
    output flags_t                         o_merge_narrow_flags,

    // Narrowing
    input  logic                           i_narrow_valid,
    input  dtype_e                         i_narrow_dtype,
    input  logic   [LANES-1:0][LANE_W-1:0] i_narrow_data,
    output logic                           o_narrow_valid,
    output logic   [LANES-1:0][LANE_W-1:0] o_narrow_data,
    output flags_t                         o_narrow_flags
);

  inr_alu u_alu (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_op          (i_op),
      .i_int         (i_int),
      .i_store       (i_store),
      .i_forward_next(i_forward_next),
      .i_acc         (i_acc),
      .i_data        (i_data),
      .i_dtype       (i_dtype),
      .i_lanes       (i_lanes),
      .o_valid       (o_valid),
      .o_result      (o_result),
      .o_flags       (o_flags),
      .o_narrow_flags(o_merge_narrow_flags)
  );

  inr_alu_narrow u_narrow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_narrow_valid),
      .i_dtype(i_narrow_dtype),
      .i_data (i_narrow_data),
      .i_lanes('1),
      .o_valid(o_narrow_valid),
      .o_data (o_narrow_data),
      .o_flags(o_narrow_flags)
  );

endmodule
