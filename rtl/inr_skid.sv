// ==============================================================================
// inr_skid.sv : one-entry skid buffer with a registered ready
// ==============================================================================

module inr_skid #(
    parameter type T = logic [7:0]
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_valid,
    output logic o_ready,
    input  T     i_data,
    output logic o_valid,
    input  logic i_ready,
    output T     o_data
);

  logic full_r;
  T     data_r;

  // An empty buffer passes the input through in the same cycle, so it adds no
  // latency, and its ready is a flop, so no input reaches o_ready
  assign o_ready = ~full_r;
  assign o_valid = full_r | i_valid;
  assign o_data  = full_r ? data_r : i_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) full_r <= 1'b0;
    else full_r <= o_valid & ~i_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!full_r) data_r <= i_data;
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  // Written with $past instead of an implication, so the proofs can read a
  // unit that holds this buffer
  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && o_valid && !i_ready
  ) -> o_valid && o_data == $past(
      o_data
  ));

endmodule
