// ==============================================================================
// inr_handshake_check.sv : valid and ready rules of one channel
// ==============================================================================

module inr_handshake_check #(
    parameter int    PAYLOAD_W = 1,
    parameter bit    RESET_LOW = 1'b0,
    parameter string NAME      = "channel"
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_valid,
    input logic                 i_ready,
    input logic [PAYLOAD_W-1:0] i_payload
);

  // ============================================================================
  // Assertions
  // ============================================================================

  // Valid known outside reset. Verilator is two-state and never sees X, so
  // there an unreset valid register shows only through the valid-low rule.
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("%s: valid is X or Z", NAME);

  // Valid low in reset, for the channels that the design drives
  if (RESET_LOW) begin : g_reset_low
    a_valid_low_in_reset :
    assert property (@(posedge i_clk) !i_rst_n |-> !i_valid)
    else $error("%s: valid high in reset", NAME);
  end

  // Valid held until ready
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_ready |=> i_valid)
  else $error("%s: valid dropped without a handshake", NAME);

  // Payload stable while stalled
  a_payload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_ready |=> $stable(i_payload))
  else $error("%s: payload changed while valid and not ready", NAME);

endmodule
