// ==============================================================================
// inr_egress_flags.sv : narrowing flags of final beats for root multicasts
// ==============================================================================

module inr_egress_flags
  import inr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_valid,
    input dtype_e                     i_dtype,
    input logic   [        LANES-1:0] i_lanes,
    input lanes_t                     i_data,
    input logic   [SEND_CONTEXTS-1:0] i_match,
    input logic   [SEND_CONTEXTS-1:0] i_bind,

    output logic   [SEND_CONTEXTS-1:0] o_match,
    output flags_t                     o_flags,
    output logic   [SEND_CONTEXTS-1:0] o_busy
);

  localparam int LATENCY = 2;

  // ============================================================================
  // Narrowing
  // ============================================================================

  // Only the flags of the lanes are read, so synthesis keeps none of their
  // data path. Lanes past the element count would raise no flag as zeros,
  // so their flags are masked instead of their data.
  flags_t [LANES-1:0] lane_flags;
  logic   [LANES-1:0] lanes_r;
  flags_t             flags_any;
  flags_t             flags_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    /* verilator lint_off PINCONNECTEMPTY */
    inr_alu_narrow_lane u_lane (
        .i_clk  (i_clk),
        .i_dtype(i_dtype),
        .i_data (i_data[lane]),
        .o_data (),
        .o_flags(lane_flags[lane])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  always_ff @(posedge i_clk) begin
    lanes_r <= i_lanes;
  end

  always_comb begin
    flags_any = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lanes_r[lane]) flags_any = flags_any | lane_flags[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    flags_r <= flags_any;
  end

  assign o_flags = flags_r;

  // ============================================================================
  // Context match
  // ============================================================================

  // A context bound while its flags are in flight drops them, because they
  // belong to its previous send.
  logic [LATENCY-1:0][SEND_CONTEXTS-1:0] match_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= '0;
    end else begin
      match_r[0] <= i_valid ? i_match & ~i_bind : '0;
      match_r[1] <= match_r[0] & ~i_bind;
    end
  end

  assign o_match = match_r[LATENCY-1];
  assign o_busy  = (i_valid ? i_match : '0) | match_r[0] | match_r[1];

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_match_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> i_match == '0);
`endif

endmodule
