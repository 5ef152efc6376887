// ==============================================================================
// inr_alu_narrow_lane.sv : one FP32 to narrow-type rounding lane
// ==============================================================================

module inr_alu_narrow_lane
  import inr_pkg::*;
  import inr_alu_pkg::*;
(
    input  logic                i_clk,
    input  dtype_e              i_dtype,
    input  logic   [LANE_W-1:0] i_data,
    output logic   [LANE_W-1:0] o_data,
    output flags_t              o_flags
);

  localparam int FIELD_W = NARROW_FIELD_W;

  // ============================================================================
  // Stage 1: classify, shift to the target precision and place the exponent
  // ============================================================================

  logic          [LANE_W-1:0] word_r1;
  dtype_e                     dtype_r1;
  logic                       narrowing_r1;
  narrow_class_t              lane_r1;

  always_ff @(posedge i_clk) begin
    word_r1      <= i_data;
    dtype_r1     <= i_dtype;
    narrowing_r1 <= narrows(i_dtype);
    lane_r1      <= narrow_classify(i_dtype, i_data);
  end

  // ============================================================================
  // Stage 2: round and pack
  // ============================================================================

  // Stage 2 reads only its own fields of the format table
  /* verilator lint_off UNUSEDSIGNAL */
  format_t format_r1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic round_up;
  logic [FIELD_W-1:0] rounded;
  logic beyond;
  logic saturate;
  logic [FIELD_W-1:0] sign_bit;
  logic [FIELD_W-1:0] narrow;

  logic [LANE_W-1:0] data_r2;

  assign format_r1 = format_of(dtype_r1);

  // A fraction carry steps the exponent field, which also turns a subnormal
  // into a normal
  assign round_up = lane_r1.guard && (lane_r1.magnitude[0] || lane_r1.sticky);
  assign rounded = FIELD_W'(lane_r1.magnitude) + FIELD_W'(round_up);

  assign beyond = narrow_beyond(format_r1, lane_r1);
  assign saturate = narrow_saturate(format_r1, lane_r1);
  assign sign_bit = FIELD_W'(word_r1[LANE_W-1]) << (format_r1.byte_wide ? 7 : FIELD_W - 1);

  always_comb begin
    if (lane_r1.nan) narrow = format_r1.quiet_nan;
    else if (saturate) narrow = sign_bit | FIELD_W'(format_r1.largest);
    else if (beyond || lane_r1.infinity) narrow = sign_bit | (FIELD_W'(format_r1.largest) + 1'b1);
    else narrow = sign_bit | rounded;
  end

  always_ff @(posedge i_clk) begin
    data_r2 <= narrowing_r1 ? LANE_W'(narrow) : word_r1;
  end

  // Flags leave a stage ahead of the data, so the OR over the lanes can be
  // registered with it
  assign o_flags = narrow_flags(dtype_r1, lane_r1);
  assign o_data  = data_r2;

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  // Narrow results never reach the upper half of the lane
  assert property (@(posedge i_clk) narrowing_r1 |=> o_data[LANE_W-1:FIELD_W] == '0);

  assert property (@(posedge i_clk) !(o_flags.overflow && o_flags.saturated));
`endif

endmodule
