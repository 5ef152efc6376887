// ==============================================================================
// tb_xbar.sv : both crossbar queue organisations side by side
// ==============================================================================

module tb_xbar
  import inr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // One queue per port
    input  logic  [PORTS-1:0] i_shared_beat_valid,
    output logic  [PORTS-1:0] o_shared_beat_ready,
    input  beat_t [PORTS-1:0] i_shared_beat,
    output logic  [BANKS-1:0] o_shared_bank_valid,
    input  logic  [BANKS-1:0] i_shared_bank_ready,
    output beat_t [BANKS-1:0] o_shared_bank_beat,

    // One queue per (port, bank) pair
    input  logic  [PORTS-1:0] i_split_beat_valid,
    output logic  [PORTS-1:0] o_split_beat_ready,
    input  beat_t [PORTS-1:0] i_split_beat,
    output logic  [BANKS-1:0] o_split_bank_valid,
    input  logic  [BANKS-1:0] i_split_bank_ready,
    output beat_t [BANKS-1:0] o_split_bank_beat
);

  inr_xbar #(
      .PORT_QUEUES(1)
  ) u_shared (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(i_shared_beat_valid),
      .o_beat_ready(o_shared_beat_ready),
      .i_beat      (i_shared_beat),
      .o_bank_valid(o_shared_bank_valid),
      .i_bank_ready(i_shared_bank_ready),
      .o_bank_beat (o_shared_bank_beat)
  );

  inr_xbar #(
      .PORT_QUEUES(BANKS)
  ) u_split (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(i_split_beat_valid),
      .o_beat_ready(o_split_beat_ready),
      .i_beat      (i_split_beat),
      .o_bank_valid(o_split_bank_valid),
      .i_bank_ready(i_split_bank_ready),
      .o_bank_beat (o_split_bank_beat)
  );

endmodule
