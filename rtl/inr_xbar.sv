// ==============================================================================
// inr_xbar.sv : 4x4 beat crossbar into the banks
// ==============================================================================

module inr_xbar
  import inr_pkg::*;
#(
    parameter int QUEUE_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ingress element streams
    input  logic  [PORTS-1:0] i_beat_valid,
    output logic  [PORTS-1:0] o_beat_ready,
    input  beat_t [PORTS-1:0] i_beat,

    // Bank streams
    output logic  [BANKS-1:0] o_bank_valid,
    input  logic  [BANKS-1:0] i_bank_ready,
    output beat_t [BANKS-1:0] o_bank_beat
);

  localparam int BEAT_W = $bits(beat_t);
  localparam int PADDED_W = XBAR_SLICES * XBAR_SLICE_W;

  // ============================================================================
  // Slices
  // ============================================================================

  // Every slice keeps its own copy of the port queues, arbiters and pointers,
  // so that no select wire leaves a slice. The copies stay in lockstep
  // because every slice sees the same valid, ready, slot and beat inputs.
  logic      [      PORTS-1:0][PADDED_W-1:0] in_word;
  logic      [      BANKS-1:0][PADDED_W-1:0] out_word;
  slot_t     [      PORTS-1:0]               beat_slot;
  beat_idx_t [      PORTS-1:0]               beat_index;
  logic      [XBAR_SLICES-1:0][   PORTS-1:0] slice_ready;
  logic      [XBAR_SLICES-1:0][   BANKS-1:0] slice_valid;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    assign in_word[port]    = PADDED_W'(i_beat[port]);
    assign beat_slot[port]  = i_beat[port].meta.slot;
    assign beat_index[port] = i_beat[port].meta.beat;
  end

  for (genvar slice = 0; slice < XBAR_SLICES; slice++) begin : g_slice
    logic [PORTS-1:0][XBAR_SLICE_W-1:0] slice_in;
    logic [BANKS-1:0][XBAR_SLICE_W-1:0] slice_out;

    for (genvar port = 0; port < PORTS; port++) begin : g_in
      assign slice_in[port] = in_word[port][slice*XBAR_SLICE_W+:XBAR_SLICE_W];
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_out
      assign out_word[bank][slice*XBAR_SLICE_W+:XBAR_SLICE_W] = slice_out[bank];
    end

    inr_xbar_slice #(
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .WIDTH      (XBAR_SLICE_W)
    ) u_slice (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_beat_valid(i_beat_valid),
        .o_beat_ready(slice_ready[slice]),
        .i_beat_slot (beat_slot),
        .i_beat_index(beat_index),
        .i_beat_word (slice_in),
        .o_bank_valid(slice_valid[slice]),
        .i_bank_ready(i_bank_ready),
        .o_bank_word (slice_out)
    );
  end

  assign o_beat_ready = slice_ready[0];
  assign o_bank_valid = slice_valid[0];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign o_bank_beat[bank] = out_word[bank][BEAT_W-1:0];
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  for (genvar port = 0; port < PORTS; port++) begin : g_port_check
    a_input_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_beat_valid[port] && !o_beat_ready[port] |=> i_beat_valid[port] && $stable(
        i_beat[port]
    ));
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_output_check
    a_bank_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bank_valid[bank] |-> bank_of(
        o_bank_beat[bank].meta.slot, o_bank_beat[bank].meta.beat
    ) == BANK_SEL_W'(bank));

    a_bank_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_bank_valid[bank] && !i_bank_ready[bank] |=>
        o_bank_valid[bank] && $stable(
        o_bank_beat[bank]
    ));
  end

  for (genvar slice = 1; slice < XBAR_SLICES; slice++) begin : g_slice_check
    a_ready_lockstep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slice_ready[slice] == slice_ready[0]);

    a_valid_lockstep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slice_valid[slice] == slice_valid[0]);
  end
`endif

endmodule
