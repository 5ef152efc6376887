// ==============================================================================
// inr_formal_reset.sv : reset-first rule of the formal harnesses
// ==============================================================================

module inr_formal_reset (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_started,
    output logic o_in_reset
);

  logic started_r = 1'b0;
  logic in_reset_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    in_reset_r <= !i_rst_n;
  end

  assign o_started  = started_r;
  assign o_in_reset = in_reset_r;

  // Every trace starts in reset
  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

endmodule
