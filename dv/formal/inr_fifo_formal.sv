// ==============================================================================
// inr_fifo_formal.sv : formal harness of inr_fifo
// ==============================================================================

module inr_fifo_formal #(
    parameter  int DEPTH   = 3,
    localparam int DATA_W  = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int SHADOW_W = COUNT_W + 1
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_valid,
    input logic [DATA_W-1:0] i_data,
    input logic              i_ready,
    input logic              i_pick
);

  logic               o_ready;
  logic               o_valid;
  logic [ DATA_W-1:0] o_data;
  logic [COUNT_W-1:0] o_count;

  inr_fifo #(
      .DEPTH(DEPTH),
      .T    (logic [DATA_W-1:0])
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(o_count)
  );

  // ============================================================================
  // Reset
  // ============================================================================

  logic in_reset;

  inr_formal_reset u_reset (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_started (),
      .o_in_reset(in_reset)
  );

  // ============================================================================
  // Shadow count and tracked entry
  // ============================================================================

  logic                push;
  logic                pop;
  logic [SHADOW_W-1:0] expected_r;
  logic                tracking_r;
  logic [SHADOW_W-1:0] ahead_r;
  logic [  DATA_W-1:0] tracked_r;
  logic                stalled_r;
  logic [  DATA_W-1:0] stalled_data_r;

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  inr_formal_order #(
      .COUNT_W(SHADOW_W),
      .T      (logic [DATA_W-1:0])
  ) u_order (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pushes      (SHADOW_W'(push)),
      .i_pop         (pop),
      .i_track       (push && i_pick),
      .i_pushed_ahead('0),
      .i_track_data  (i_data),
      .i_head_valid  (o_valid),
      .i_head        (o_data),
      .o_count       (expected_r),
      .o_tracking    (tracking_r),
      .o_ahead       (ahead_r),
      .o_tracked     (tracked_r),
      .o_held        (stalled_r),
      .o_held_head   (stalled_data_r)
  );

  // ============================================================================
  // Properties
  // ============================================================================

  a_count_matches : assert property (@(posedge i_clk) !i_rst_n || o_count == COUNT_W'(expected_r));
  a_count_bound : assert property (@(posedge i_clk) !i_rst_n || expected_r <= SHADOW_W'(DEPTH));
  a_full_refuses : assert property (@(posedge i_clk) !i_rst_n || expected_r != SHADOW_W'(DEPTH) || !o_ready);
  a_room_accepts : assert property (@(posedge i_clk) !i_rst_n || expected_r == SHADOW_W'(DEPTH) || o_ready);
  a_empty_idle : assert property (@(posedge i_clk) !i_rst_n || expected_r != '0 || !o_valid);
  a_data_offered : assert property (@(posedge i_clk) !i_rst_n || expected_r == '0 || o_valid);
  a_tracked_inside : assert property (@(posedge i_clk) !i_rst_n || !tracking_r || ahead_r < expected_r);
  a_tracked_order : assert property (@(posedge i_clk)
      !i_rst_n || !tracking_r || ahead_r != '0 || o_data == tracked_r);
  a_output_held : assert property (@(posedge i_clk)
      !i_rst_n || !stalled_r || (o_valid && o_data == stalled_data_r));
  a_reset_empty : assert property (@(posedge i_clk)
      !i_rst_n || !in_reset || (o_count == '0 && !o_valid && o_ready));

endmodule
