// ==============================================================================
// inr_alu_pkg.sv : narrowing formats, lane classification and flag rule
// ==============================================================================

package inr_alu_pkg;

  import inr_pkg::*;

  // ============================================================================
  // Formats
  // ============================================================================

  localparam int NARROW_EXP_W = 8;
  localparam int NARROW_FRAC_W = 23;
  localparam int NARROW_SIG_W = NARROW_FRAC_W + 1;
  localparam int NARROW_SHIFT_W = 5;
  localparam int NARROW_KEEP_W = 11;
  localparam int NARROW_FIELD_W = 16;

  localparam logic [NARROW_EXP_W-1:0] NARROW_EXP_ONES = '1;
  localparam logic [NARROW_SHIFT_W-1:0] NARROW_SHIFT_ALL = '1;

  typedef logic [NARROW_FIELD_W-2:0] narrow_magnitude_t;

  // Target format fields
  typedef struct packed {
    logic [3:0]                man_w;
    logic [NARROW_EXP_W-1:0]   threshold;
    logic [NARROW_EXP_W-1:0]   top_field;
    logic [NARROW_FIELD_W-2:0] largest;
    logic [NARROW_FIELD_W-1:0] quiet_nan;
    logic                      has_infinity;
    logic                      saturates;
    logic                      byte_wide;
  } format_t;

  function automatic format_t format_of(input dtype_e dtype);
    unique case (dtype)
      DT_FP16: return '{4'd10, 8'd113, 8'd142, 15'h7BFF, 16'h7E00, 1'b1, 1'b0, 1'b0};
      DT_E4M3: return '{4'd3, 8'd121, 8'd135, 15'h007E, 16'h007F, 1'b0, 1'b1, 1'b1};
      DT_E5M2: return '{4'd2, 8'd113, 8'd142, 15'h007B, 16'h007E, 1'b1, 1'b1, 1'b1};
      default: return '{4'd7, 8'd1, 8'd254, 15'h7F7F, 16'h7FC0, 1'b1, 1'b0, 1'b0};
    endcase
  endfunction

  function automatic logic narrows(input dtype_e dtype);
    return dtype inside {DT_BF16, DT_FP16, DT_E4M3, DT_E5M2};
  endfunction

  // ============================================================================
  // Lane classification before rounding
  // ============================================================================

  typedef struct packed {
    logic              nan;
    logic              infinity;
    narrow_magnitude_t magnitude;
    logic              guard;
    logic              sticky;
    logic              over;
    logic              at_largest;
  } narrow_class_t;

  // A caller that needs only the flags leaves the magnitude unused, and
  // synthesis drops the shifter. Each function reads some fields of the format.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic narrow_class_t narrow_class_of(input format_t format,
                                                    input logic [LANE_W-1:0] data);
    logic              [  NARROW_EXP_W-1:0] exp_field;
    logic              [  NARROW_EXP_W-1:0] exp_eff;
    logic              [  NARROW_SIG_W-1:0] sig;
    logic                                   subnormal_out;
    logic              [  NARROW_EXP_W-1:0] below;
    logic              [    NARROW_EXP_W:0] shift_total;
    logic              [NARROW_SHIFT_W-1:0] shift;
    logic              [   NARROW_KEEP_W:0] keep_guard;
    logic              [  NARROW_SIG_W-1:0] sticky_mask;
    logic              [  NARROW_EXP_W-1:0] exp_out;
    narrow_magnitude_t                      fraction_mask;
    narrow_magnitude_t                      top_fraction;
    narrow_magnitude_t                      largest_fraction;
    logic                                   top_exp;
    narrow_class_t                          lane;

    exp_field = data[LANE_W-2-:NARROW_EXP_W];
    exp_eff = exp_field == '0 ? NARROW_EXP_W'(1) : exp_field;
    sig = {exp_field != '0, data[NARROW_FRAC_W-1:0]};

    lane.nan = exp_field == NARROW_EXP_ONES && data[NARROW_FRAC_W-1:0] != '0;
    lane.infinity = exp_field == NARROW_EXP_ONES && data[NARROW_FRAC_W-1:0] == '0;

    // Shift to the target precision
    subnormal_out = exp_eff < format.threshold;
    below = subnormal_out ? format.threshold - exp_eff : '0;
    shift_total = {1'b0, below} + (NARROW_EXP_W + 1)'(NARROW_FRAC_W - format.man_w);
    shift = shift_total >= (NARROW_EXP_W + 1)'(NARROW_SHIFT_ALL) ? NARROW_SHIFT_ALL :
        shift_total[NARROW_SHIFT_W-1:0];

    // Kept bits over the guard bit. The sticky bit is an OR under a mask, so
    // the shifter only has to produce the low bits of the result.
    keep_guard = (NARROW_KEEP_W + 1)'({sig, 1'b0} >> shift);
    sticky_mask = NARROW_SIG_W'(~({(NARROW_SIG_W + 1) {1'b1}} << shift) >> 1);
    lane.guard = keep_guard[0];
    lane.sticky = |(sig & sticky_mask);

    // Target exponent field before rounding. Only a normal input that stays in
    // the normal range keeps its hidden bit, and every other case has field 0.
    exp_out = subnormal_out || exp_field == '0 ? '0 : exp_eff - format.threshold + 1'b1;
    fraction_mask = ~((NARROW_FIELD_W - 1)'('1) << format.man_w);
    lane.magnitude = (NARROW_FIELD_W - 1)'(exp_out) << format.man_w
        | (NARROW_FIELD_W - 1)'(keep_guard[NARROW_KEEP_W:1]) & fraction_mask;

    // A value passes the largest one only from the top exponent, where the
    // shift is fixed. The range check therefore reads the input fraction and
    // not the shifter.
    top_fraction = (NARROW_FIELD_W - 1)'(data[NARROW_FRAC_W-1:0] >>
        (NARROW_FRAC_W - int'(format.man_w)));
    largest_fraction = format.largest & fraction_mask;
    top_exp = exp_field == format.top_field;
    lane.over = exp_field > format.top_field || top_exp && top_fraction > largest_fraction;
    lane.at_largest = top_exp && top_fraction == largest_fraction;
    return lane;
  endfunction

  function automatic narrow_class_t narrow_classify(input dtype_e dtype,
                                                    input logic [LANE_W-1:0] data);
    return narrow_class_of(format_of(dtype), data);
  endfunction

  // ============================================================================
  // Range and flag rule
  // ============================================================================

  // At the largest value its last fraction bit is the one that rounding reads
  function automatic logic narrow_beyond(input format_t format, input narrow_class_t lane);
    return !lane.nan && !lane.infinity &&
        (lane.over || lane.at_largest && lane.guard && (format.largest[0] || lane.sticky));
  endfunction

  // E4M3 has no infinity, so an infinite input saturates like a finite one
  function automatic logic narrow_saturate(input format_t format, input narrow_class_t lane);
    return format.saturates &&
        (narrow_beyond(format, lane) || lane.infinity && !format.has_infinity);
  endfunction

  // Flags of a lane whose type narrows
  function automatic flags_t narrow_flags_of(input format_t format, input narrow_class_t lane);
    logic   beyond;
    flags_t flags;

    beyond          = narrow_beyond(format, lane);
    flags.invalid   = lane.nan;
    flags.overflow  = beyond && !format.saturates;
    flags.inexact   = beyond || (!lane.nan && !lane.infinity && (lane.guard || lane.sticky));
    flags.saturated = narrow_saturate(format, lane);
    return flags;
  endfunction

  function automatic flags_t narrow_flags(input dtype_e dtype, input narrow_class_t lane);
    return narrows(dtype) ? narrow_flags_of(format_of(dtype), lane) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
