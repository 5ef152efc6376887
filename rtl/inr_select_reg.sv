// ==============================================================================
// inr_select_reg.sv : register loaded by one-hot select, no enable
// ==============================================================================

module inr_select_reg #(
    parameter int  SOURCES = 2,
    parameter type T       = logic [7:0]
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [SOURCES-1:0] i_select,
    input  T     [SOURCES-1:0] i_data,
    output T                   o_data
);

  T data_r;
  T data_nxt;

  // The held value is one more term of the AND-OR rather than a flop enable,
  // because the library has no enable flop and an enable costs two cells a bit
  always_comb begin
    data_nxt = {$bits(T) {~|i_select}} & data_r;
    for (int source = 0; source < SOURCES; source++) begin
      data_nxt = data_nxt | {$bits(T) {i_select[source]}} & i_data[source];
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= data_nxt;
  end

  assign o_data = data_r;

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_one_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_select));
`endif

endmodule
