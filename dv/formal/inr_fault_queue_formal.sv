// ==============================================================================
// inr_fault_queue_formal.sv : formal harness of the fault record queue
// ==============================================================================

module inr_fault_queue_formal
  import inr_pkg::*;
#(
    parameter  int DEPTH    = 4,
    localparam int LEVEL_W  = $clog2(DEPTH) + 1,
    localparam int SHADOW_W = LEVEL_W + 1
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_push,
    input fault_t i_record,
    input logic   i_pop,
    input logic   i_pick
);

  logic               o_full;
  logic               o_head_valid;
  fault_t             o_head;
  logic [LEVEL_W-1:0] o_level;

  // DEPTH is given to the unit when it is read
  inr_fault_queue u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .i_record    (i_record),
      .i_pop       (i_pop),
      .o_full      (o_full),
      .o_head_valid(o_head_valid),
      .o_head      (o_head),
      .o_level     (o_level)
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

  // The queue has no ready. Its writer pushes into a full queue only with a
  // pop, and pops only a valid head.
  m_no_overrun : assume property (@(posedge i_clk) !i_rst_n || !i_push || !o_full || i_pop);
  m_no_underrun : assume property (@(posedge i_clk) !i_rst_n || !i_pop || o_head_valid);

  // ============================================================================
  // Shadow level and tracked record
  // ============================================================================

  logic [SHADOW_W-1:0] expected_r;
  logic                tracking_r;
  logic [SHADOW_W-1:0] ahead_r;
  fault_t              tracked_r;
  logic                held_r;
  fault_t              held_head_r;

  inr_formal_order #(
      .COUNT_W(SHADOW_W),
      .T      (fault_t)
  ) u_order (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pushes      (SHADOW_W'(i_push)),
      .i_pop         (i_pop),
      .i_track       (i_push && i_pick),
      .i_pushed_ahead('0),
      .i_track_data  (i_record),
      .i_head_valid  (o_head_valid),
      .i_head        (o_head),
      .o_count       (expected_r),
      .o_tracking    (tracking_r),
      .o_ahead       (ahead_r),
      .o_tracked     (tracked_r),
      .o_held        (held_r),
      .o_held_head   (held_head_r)
  );

  // ============================================================================
  // Properties
  // ============================================================================

  a_level_matches : assert property (@(posedge i_clk) !i_rst_n || o_level == LEVEL_W'(expected_r));
  a_level_bound : assert property (@(posedge i_clk) !i_rst_n || expected_r <= SHADOW_W'(DEPTH));
  a_full_flag : assert property (@(posedge i_clk)
      !i_rst_n || o_full == (expected_r == SHADOW_W'(DEPTH)));
  a_valid_flag : assert property (@(posedge i_clk) !i_rst_n || o_head_valid == (expected_r != '0));
  a_tracked_inside : assert property (@(posedge i_clk) !i_rst_n || !tracking_r || ahead_r < expected_r);
  a_tracked_order : assert property (@(posedge i_clk)
      !i_rst_n || !tracking_r || ahead_r != '0 || o_head == tracked_r);
  a_head_held : assert property (@(posedge i_clk)
      !i_rst_n || !held_r || (o_head_valid && o_head == held_head_r));
  a_reset_empty : assert property (@(posedge i_clk)
      !i_rst_n || !in_reset || (o_level == '0 && !o_head_valid && !o_full));

endmodule
