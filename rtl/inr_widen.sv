// ==============================================================================
// inr_widen.sv : 32-lane widening of narrow types to FP32
// ==============================================================================

module inr_widen
  import inr_pkg::*;
(
    input  logic                     i_clk,
    input  dtype_e                   i_dtype,
    input  logic   [BEAT_DATA_W-1:0] i_data,
    output lanes_t                   o_lanes
);

  // ============================================================================
  // Conversions
  // ============================================================================

  // NaNs widen to quiet NaNs with their sign and payload kept at the top of
  // the fraction. E4M3 has no infinity and only S.1111.111 is NaN.

  // Subnormals are normalized with constant shifts picked by the leading
  // one. A variable shift per lane gives 32 alike shifters, and the
  // resource-sharing pass of synthesis then runs a SAT check on every pair.

  function automatic logic [LANE_W-1:0] from_bf16(input logic [15:0] value);
    logic is_nan;
    is_nan = value[14:7] == 8'hFF && value[6:0] != '0;
    return {value[15:7], value[6] | is_nan, value[5:0], 16'h0000};
  endfunction

  function automatic logic [LANE_W-1:0] from_fp16(input logic [15:0] value);
    logic        sign;
    logic [ 4:0] exponent;
    logic [ 9:0] fraction;
    logic [ 3:0] zeros;
    logic [ 9:0] shifted;
    logic [31:0] result;
    sign     = value[15];
    exponent = value[14:10];
    fraction = value[9:0];
    zeros    = 4'd9;
    shifted  = '0;
    for (int bit_index = 0; bit_index < 10; bit_index++) begin
      if (fraction[bit_index]) begin
        zeros   = 4'(9 - bit_index);
        shifted = 10'(fraction << (10 - bit_index));
      end
    end
    if (exponent == '0 && fraction == '0) result = {sign, 31'h0};
    else if (exponent == '0) result = {sign, 8'(112 - zeros), shifted, 13'h0};
    else if (exponent == 5'h1F && fraction == '0) result = {sign, 8'hFF, 23'h0};
    else if (exponent == 5'h1F) result = {sign, 8'hFF, 1'b1, fraction[8:0], 13'h0};
    else result = {sign, 8'(exponent) + 8'd112, fraction, 13'h0};
    return result;
  endfunction

  function automatic logic [LANE_W-1:0] from_e4m3(input logic [7:0] value);
    logic        sign;
    logic [ 3:0] exponent;
    logic [ 2:0] fraction;
    logic [ 1:0] zeros;
    logic [ 2:0] shifted;
    logic [31:0] result;
    sign     = value[7];
    exponent = value[6:3];
    fraction = value[2:0];
    zeros    = fraction[2] ? 2'd0 : fraction[1] ? 2'd1 : 2'd2;
    shifted  = fraction[2] ? {fraction[1:0], 1'b0} : fraction[1] ? {fraction[0], 2'b00} : 3'b000;
    if (exponent == '0 && fraction == '0) result = {sign, 31'h0};
    else if (exponent == '0) result = {sign, 8'(120 - zeros), shifted, 20'h0};
    else if (exponent == 4'hF && fraction == 3'h7)
      result = {sign, 8'hFF, 1'b1, fraction[1:0], 20'h0};
    else result = {sign, 8'(exponent) + 8'd120, fraction, 20'h0};
    return result;
  endfunction

  function automatic logic [LANE_W-1:0] from_e5m2(input logic [7:0] value);
    logic        sign;
    logic [ 4:0] exponent;
    logic [ 1:0] fraction;
    logic        zeros;
    logic [ 1:0] shifted;
    logic [31:0] result;
    sign     = value[7];
    exponent = value[6:2];
    fraction = value[1:0];
    zeros    = !fraction[1];
    shifted  = fraction[1] ? {fraction[0], 1'b0} : 2'b00;
    if (exponent == '0 && fraction == '0) result = {sign, 31'h0};
    else if (exponent == '0) result = {sign, 8'(112 - 32'(zeros)), shifted, 21'h0};
    else if (exponent == 5'h1F && fraction == '0) result = {sign, 8'hFF, 23'h0};
    else if (exponent == 5'h1F) result = {sign, 8'hFF, 1'b1, fraction[0], 21'h0};
    else result = {sign, 8'(exponent) + 8'd112, fraction, 21'h0};
    return result;
  endfunction

  // ============================================================================
  // Lanes
  // ============================================================================

  lanes_t widened;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      unique case (i_dtype)
        DT_BF16: widened[lane] = from_bf16(i_data[lane*16+:16]);
        DT_FP16: widened[lane] = from_fp16(i_data[lane*16+:16]);
        DT_E4M3: widened[lane] = from_e4m3(i_data[lane*8+:8]);
        DT_E5M2: widened[lane] = from_e5m2(i_data[lane*8+:8]);
        default: widened[lane] = i_data[lane*LANE_W+:LANE_W];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    o_lanes <= widened;
  end

endmodule
