// ==============================================================================
// inr_alu_lane.sv : one ALU lane with its result delay line
// ==============================================================================

module inr_alu_lane
  import inr_pkg::*;
(
    input  logic                i_clk,
    input  op_e                 i_op,
    input  logic                i_int,
    input  logic                i_store,
    input  logic   [LANE_W-1:0] i_acc,
    input  logic   [LANE_W-1:0] i_data,
    output logic   [LANE_W-1:0] o_result,
    output flags_t              o_flags
);

  // ============================================================================
  // FP32 sum
  // ============================================================================

  logic [LANE_W-1:0] fp_sum;
  flags_t fp_flags;

  inr_alu_fp32_add u_fp32_add (
      .i_clk  (i_clk),
      .i_a    (i_acc),
      .i_b    (i_data),
      .o_sum  (fp_sum),
      .o_flags(fp_flags)
  );

  // ============================================================================
  // Store, INT32 sum, min and max
  // ============================================================================

  logic [LANE_W-1:0] minmax_result;
  logic minmax_invalid;
  logic [LANE_W-1:0] early_result;
  logic early_invalid;
  logic fp_sum_select;

  inr_alu_minmax u_minmax (
      .i_int    (i_int),
      .i_max    (i_op == OP_MAX),
      .i_a      (i_acc),
      .i_b      (i_data),
      .o_result (minmax_result),
      .o_invalid(minmax_invalid)
  );

  always_comb begin
    if (i_store) early_result = i_data;
    else if (i_op == OP_SUM) early_result = i_acc + i_data;
    else early_result = minmax_result;
  end

  assign early_invalid = !i_store && i_op != OP_SUM && minmax_invalid;
  assign fp_sum_select = !i_store && !i_int && i_op == OP_SUM;

  // ============================================================================
  // Delay to the adder's latency
  // ============================================================================

  logic [LANE_W-1:0] early_result_r[1:ALU_LATENCY-1];
  logic early_invalid_r[1:ALU_LATENCY-1];
  logic fp_sum_select_r[1:ALU_LATENCY-1];
  logic [LANE_W-1:0] result_r;

  always_ff @(posedge i_clk) begin
    early_result_r[1]  <= early_result;
    early_invalid_r[1] <= early_invalid;
    fp_sum_select_r[1] <= fp_sum_select;
    for (int stage = 2; stage < ALU_LATENCY; stage++) begin
      early_result_r[stage]  <= early_result_r[stage-1];
      early_invalid_r[stage] <= early_invalid_r[stage-1];
      fp_sum_select_r[stage] <= fp_sum_select_r[stage-1];
    end
    result_r <= fp_sum_select_r[ALU_LATENCY-1] ? fp_sum : early_result_r[ALU_LATENCY-1];
  end

  assign o_result = result_r;

  // Flags leave a stage ahead of the result, so the OR over the lanes can be
  // registered with it
  assign o_flags = fp_sum_select_r[ALU_LATENCY-1] ? fp_flags : '{
          invalid: early_invalid_r[ALU_LATENCY-1],
          overflow: 1'b0,
          inexact: 1'b0,
          saturated: 1'b0
      };

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) i_store |-> ##ALU_LATENCY o_result == $past(
      i_data, ALU_LATENCY
  ));

  assert property (@(posedge i_clk) !o_flags.saturated);
`endif

endmodule
