// ==============================================================================
// inr_alu_minmax.sv : FP32 and INT32 minimum and maximum lane
// ==============================================================================

module inr_alu_minmax
  import inr_pkg::*;
(
    input  logic              i_int,
    input  logic              i_max,
    input  logic [LANE_W-1:0] i_a,
    input  logic [LANE_W-1:0] i_b,
    output logic [LANE_W-1:0] o_result,
    output logic              o_invalid
);

  localparam int EXP_W = 8;
  localparam int FRAC_W = 23;
  localparam int MAG_W = LANE_W - 1;

  localparam logic [EXP_W-1:0] EXP_ONES = '1;
  localparam logic [LANE_W-1:0] QUIET_NAN = 32'h7FC0_0000;

  // ============================================================================
  // Order
  // ============================================================================

  logic a_sign;
  logic b_sign;
  logic [MAG_W-1:0] a_mag;
  logic [MAG_W-1:0] b_mag;
  logic mag_less;
  logic mag_equal;
  logic a_less;

  assign a_sign    = i_a[LANE_W-1];
  assign b_sign    = i_b[LANE_W-1];
  assign a_mag     = i_a[MAG_W-1:0];
  assign b_mag     = i_b[MAG_W-1:0];
  assign mag_less  = a_mag < b_mag;
  assign mag_equal = a_mag == b_mag;

  // One magnitude compare serves both types, since two's complement words of
  // equal sign order like their low bits. Negative floats order the other
  // way, and -0 orders below +0.
  always_comb begin
    if (a_sign != b_sign) a_less = a_sign;
    else if (i_int || !a_sign) a_less = mag_less;
    else a_less = !mag_less && !mag_equal;
  end

  // ============================================================================
  // NaN
  // ============================================================================

  logic a_nan;
  logic b_nan;
  logic a_snan;
  logic b_snan;

  assign a_nan  = i_a[LANE_W-2-:EXP_W] == EXP_ONES && i_a[FRAC_W-1:0] != '0;
  assign b_nan  = i_b[LANE_W-2-:EXP_W] == EXP_ONES && i_b[FRAC_W-1:0] != '0;
  assign a_snan = a_nan && !i_a[FRAC_W-1];
  assign b_snan = b_nan && !i_b[FRAC_W-1];

  // ============================================================================
  // Select
  // ============================================================================

  always_comb begin
    if (!i_int && (a_nan || b_nan)) o_result = QUIET_NAN;
    else if (a_less ^ i_max) o_result = i_a;
    else o_result = i_b;
  end

  assign o_invalid = !i_int && (a_snan || b_snan);

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  always_comb begin
    assert final (o_result == i_a || o_result == i_b || (!i_int && o_result == QUIET_NAN));
  end
`endif

endmodule
