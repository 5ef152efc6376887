// ==============================================================================
// inr_alu.sv : 32-lane accumulation ALU beside a bank
// ==============================================================================

module inr_alu
  import inr_pkg::*;
  import inr_alu_pkg::*;
#(
    parameter int NUM_LANES = LANES
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_valid,
    input  op_e                                i_op,
    input  logic                               i_int,
    input  logic                               i_store,
    input  logic                               i_forward_next,
    input  logic   [NUM_LANES-1:0][LANE_W-1:0] i_acc,
    input  logic   [NUM_LANES-1:0][LANE_W-1:0] i_data,
    input  dtype_e                             i_dtype,
    input  logic   [NUM_LANES-1:0]             i_lanes,
    output logic                               o_valid,
    output logic   [NUM_LANES-1:0][LANE_W-1:0] o_result,
    output flags_t                             o_flags,
    output flags_t                             o_narrow_flags
);

  // ============================================================================
  // Valid pipeline
  // ============================================================================

  logic [ALU_LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[ALU_LATENCY-2:0], i_valid};
  end

  assign o_valid = valid_r[ALU_LATENCY-1];

  // ============================================================================
  // Accumulator operand
  // ============================================================================

  // A forwarded merge takes the result of its predecessor, one pass ahead,
  // from the result registers. The bank marks it a cycle early, so the select
  // leaves a register here and fans out to the lanes before i_acc arrives.
  logic                             forward_r;
  logic [NUM_LANES-1:0][LANE_W-1:0] acc;

  always_ff @(posedge i_clk) begin
    forward_r <= i_forward_next;
  end

  assign acc = forward_r ? o_result : i_acc;

  // ============================================================================
  // Lanes
  // ============================================================================

  flags_t [NUM_LANES-1:0] lane_flags;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    inr_alu_lane u_lane (
        .i_clk   (i_clk),
        .i_op    (i_op),
        .i_int   (i_int),
        .i_store (i_store),
        .i_acc   (acc[lane]),
        .i_data  (i_data[lane]),
        .o_result(o_result[lane]),
        .o_flags (lane_flags[lane])
    );
  end

  // ============================================================================
  // Flags
  // ============================================================================

  // Every lane counts. The ingress fills the lanes past the element count
  // with +0, which raises no flag.
  inr_alu_flags #(
      .NUM_LANES(NUM_LANES)
  ) u_flags (
      .i_clk  (i_clk),
      .i_lanes('1),
      .i_flags(lane_flags),
      .o_flags(o_flags)
  );

  // ============================================================================
  // Narrowing flags of the result
  // ============================================================================

  localparam int TYPE_STAGES = ALU_LATENCY - 1;

  dtype_e                  dtype_r        [TYPE_STAGES];
  logic    [NUM_LANES-1:0] lanes_r        [TYPE_STAGES];
  // The classifiers read only their own fields of the format
  /* verilator lint_off UNUSEDSIGNAL */
  format_t                 format_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [NUM_LANES-1:0] narrow_lanes_r;
  flags_t                  narrow_any;
  flags_t                  narrow_flags_r;

  always_ff @(posedge i_clk) begin
    dtype_r[0] <= i_dtype;
    lanes_r[0] <= i_lanes;
    for (int stage = 1; stage < TYPE_STAGES; stage++) begin
      dtype_r[stage] <= dtype_r[stage-1];
      lanes_r[stage] <= lanes_r[stage-1];
    end
  end

  // The type is decoded a stage early, beside the result registers, so that
  // each format bit drives the 32 classifiers without a decode in the path.
  always_ff @(posedge i_clk) begin
    format_r       <= format_of(dtype_r[TYPE_STAGES-1]);
    narrow_lanes_r <= narrows(dtype_r[TYPE_STAGES-1]) ? lanes_r[TYPE_STAGES-1] : '0;
  end

  // Only the flag logic of each lane is built
  always_comb begin
    narrow_any = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (narrow_lanes_r[lane]) begin
        narrow_any = narrow_any |
            narrow_flags_of(format_r, narrow_class_of(format_r, o_result[lane]));
      end
    end
  end

  // The OR over the lanes is registered here, so the flags leave one cycle
  // after the result and no path runs from the lanes into the bank
  always_ff @(posedge i_clk) begin
    narrow_flags_r <= narrow_any;
  end

  assign o_narrow_flags = narrow_flags_r;

  // ============================================================================
  // Assertions
  // ============================================================================

  // Five-stage adder only
  if (ALU_LATENCY != 5) begin : g_latency_check
    $error("inr_alu is built for ALU_LATENCY = 5");
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_op inside {OP_SUM, OP_MIN, OP_MAX});

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  // Fixed latency
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##ALU_LATENCY o_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##ALU_LATENCY !o_valid);

  // A forwarded merge finds its predecessor's result at the output
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && forward_r |-> o_valid);

  // Merges never narrow, and a store raises nothing
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_flags.saturated);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_store |-> ##ALU_LATENCY o_flags == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_int |-> ##ALU_LATENCY o_flags == '0);

  // Narrowing flags follow the result by one cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !narrows(
      i_dtype
  ) |-> ##(ALU_LATENCY+1) o_narrow_flags == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_lanes == '0 |-> ##(ALU_LATENCY + 1) o_narrow_flags == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> !$isunknown(o_narrow_flags));
`endif

endmodule
