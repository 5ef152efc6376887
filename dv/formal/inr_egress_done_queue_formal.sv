// ==============================================================================
// inr_egress_done_queue_formal.sv : formal harness of the send-done queue
// ==============================================================================

module inr_egress_done_queue_formal
  import inr_pkg::*;
#(
    parameter  int DEPTH    = 4,
    localparam int COUNT_W  = $clog2(DEPTH + 1),
    localparam int SHADOW_W = COUNT_W + 1
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_drop_valid,
    input send_done_t i_drop,
    input logic       i_ctx_valid,
    input send_done_t i_ctx,
    input logic       i_ready,
    input logic       i_pick,
    input logic       i_pick_ctx
);

  logic                     o_valid;
  send_done_t               o_data;
  logic       [COUNT_W-1:0] o_count;

  // DEPTH is given to the unit when it is read
  inr_egress_done_queue u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_drop_valid(i_drop_valid),
      .i_drop      (i_drop),
      .i_ctx_valid (i_ctx_valid),
      .i_ctx       (i_ctx),
      .o_valid     (o_valid),
      .i_ready     (i_ready),
      .o_data      (o_data),
      .o_count     (o_count)
  );

  // ============================================================================
  // Reset and writer rules
  // ============================================================================

  logic in_reset;

  inr_formal_reset u_reset (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_started (),
      .o_in_reset(in_reset)
  );

  logic [SHADOW_W-1:0] expected_r;
  logic [SHADOW_W-1:0] pushes;
  logic                pop;

  assign pushes = SHADOW_W'(i_drop_valid) + SHADOW_W'(i_ctx_valid);
  assign pop    = o_valid && i_ready;

  // The queue has no ready. The egress keeps an entry for every busy
  // context and a reserve for drops, so its writes always find room.
  m_room :
  assume property (@(posedge i_clk) !i_rst_n || expected_r + pushes <= SHADOW_W'(DEPTH));

  // ============================================================================
  // Shadow count and tracked report
  // ============================================================================

  logic                      tracking_r;
  logic       [SHADOW_W-1:0] ahead_r;
  send_done_t                tracked_r;
  logic                      stalled_r;
  send_done_t                stalled_data_r;

  // Either write port may carry the tracked report. A drop goes in ahead of
  // a context report of the same cycle.
  inr_formal_order #(
      .COUNT_W(SHADOW_W),
      .T      (send_done_t)
  ) u_order (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pushes      (pushes),
      .i_pop         (pop),
      .i_track       (i_pick && (i_pick_ctx ? i_ctx_valid : i_drop_valid)),
      .i_pushed_ahead(SHADOW_W'(i_pick_ctx && i_drop_valid)),
      .i_track_data  (i_pick_ctx ? i_ctx : i_drop),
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

  a_count_matches :
  assert property (@(posedge i_clk) !i_rst_n || o_count == COUNT_W'(expected_r));
  a_count_bound :
  assert property (@(posedge i_clk) !i_rst_n || expected_r <= SHADOW_W'(DEPTH));
  a_valid_flag :
  assert property (@(posedge i_clk) !i_rst_n || o_valid == (expected_r != '0));
  a_tracked_inside :
  assert property (@(posedge i_clk) !i_rst_n || !tracking_r || ahead_r < expected_r);
  a_tracked_order :
  assert property (@(posedge i_clk)
      !i_rst_n || !tracking_r || ahead_r != '0 || o_data == tracked_r);
  a_output_held :
  assert property (@(posedge i_clk)
      !i_rst_n || !stalled_r || (o_valid && o_data == stalled_data_r));
  a_reset_empty :
  assert property (@(posedge i_clk) !i_rst_n || !in_reset || (o_count == '0 && !o_valid));

endmodule
