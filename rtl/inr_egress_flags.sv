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

  // Only the flags are read, so synthesis keeps none of the data path
  /* verilator lint_off PINCONNECTEMPTY */
  inr_alu_narrow u_narrow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_dtype(i_dtype),
      .i_data (i_data),
      .i_lanes(i_lanes),
      .o_valid(),
      .o_data (),
      .o_flags(o_flags)
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
