// ==============================================================================
// inr_egress_pending_formal.sv : formal harness of the pending-send queue
// ==============================================================================

module inr_egress_pending_formal
  import inr_pkg::*;
  import inr_egress_pkg::*;
#(
    parameter  int RETRIES  = 2,
    parameter  int DEPTH    = 5,
    localparam int COUNT_W  = $clog2(DEPTH + 1),
    localparam int RETRY_W  = $clog2(RETRIES + 1),
    localparam int SHADOW_W = COUNT_W + 1,
    localparam int WAIT_W   = 2
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_push,
    input send_req_t i_push_req,
    input logic      i_pop,
    input logic      i_pick
);

  logic                    o_head_valid;
  send_req_t               o_head;
  logic      [COUNT_W-1:0] o_count;
  logic      [RETRY_W-1:0] o_retries;
  logic                    o_retries_full;

  // RETRIES and DEPTH are given to the unit when it is read
  inr_egress_pending u_pending (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (i_push),
      .i_push_req    (i_push_req),
      .o_head_valid  (o_head_valid),
      .o_head        (o_head),
      .i_pop         (i_pop),
      .o_count       (o_count),
      .o_retries     (o_retries),
      .o_retries_full(o_retries_full)
  );

  // ============================================================================
  // Reset and egress rules
  // ============================================================================

  logic in_reset;

  inr_formal_reset u_reset (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_started (),
      .o_in_reset(in_reset)
  );

  logic                push_retry;
  logic [SHADOW_W-1:0] expected_r;
  logic [SHADOW_W-1:0] retries_expected_r;

  assign push_retry = i_push && is_retry(i_push_req.kind);

  // The egress binds only a valid head
  m_pop_head :
  assume property (@(posedge i_clk) !i_rst_n || !i_pop || o_head_valid);

  // The egress drops a replay or resend that finds the retry count full
  m_retry_room :
  assume property (@(posedge i_clk)
      !i_rst_n || !push_retry || retries_expected_r < SHADOW_W'(RETRIES));

  // At most one waiting send per slot ends a phase, and DEPTH - RETRIES
  // stands for the slot count
  m_phase_room :
  assume property (@(posedge i_clk)
      !i_rst_n || !i_push || push_retry ||
      expected_r - retries_expected_r < SHADOW_W'(DEPTH - RETRIES));

  // ============================================================================
  // Reference queue
  // ============================================================================

  // Shadow count, the retry bit of every queued entry by place from the head,
  // and one tracked entry
  logic                     tracking_r;
  logic      [SHADOW_W-1:0] ahead_r;
  send_req_t                tracked_r;
  logic      [   DEPTH-1:0] retry_place_r;
  logic      [   DEPTH-1:0] retry_place_nxt;
  logic      [  WAIT_W-1:0] waiting_r;
  logic                     held_r;
  send_req_t                held_head_r;
  logic                     pop_retry;

  assign pop_retry = i_pop && retry_place_r[0];

  always_comb begin
    retry_place_nxt = i_pop ? retry_place_r >> 1 : retry_place_r;
    if (i_push) retry_place_nxt[expected_r-SHADOW_W'(i_pop)] = push_retry;
  end

  inr_formal_order #(
      .COUNT_W(SHADOW_W),
      .T      (send_req_t)
  ) u_order (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pushes      (SHADOW_W'(i_push)),
      .i_pop         (i_pop),
      .i_track       (i_push && i_pick),
      .i_pushed_ahead('0),
      .i_track_data  (i_push_req),
      .i_head_valid  (o_head_valid),
      .i_head        (o_head),
      .o_count       (expected_r),
      .o_tracking    (tracking_r),
      .o_ahead       (ahead_r),
      .o_tracked     (tracked_r),
      .o_held        (held_r),
      .o_held_head   (held_head_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retries_expected_r <= '0;
      retry_place_r      <= '0;
    end else begin
      retries_expected_r <= retries_expected_r + SHADOW_W'(push_retry) - SHADOW_W'(pop_retry);
      retry_place_r      <= retry_place_nxt;
    end
  end

  // Cycles in a row with entries queued and no head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) waiting_r <= '0;
    else if (expected_r != '0 && !o_head_valid && waiting_r != '1) waiting_r <= waiting_r + 1'b1;
    else if (expected_r == '0 || o_head_valid) waiting_r <= '0;
  end

  // ============================================================================
  // Properties
  // ============================================================================

  a_count_matches :
  assert property (@(posedge i_clk) !i_rst_n || o_count == COUNT_W'(expected_r));
  a_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !i_push || expected_r < SHADOW_W'(DEPTH));
  a_empty_idle :
  assert property (@(posedge i_clk) !i_rst_n || expected_r != '0 || !o_head_valid);

  // The RAM read takes a cycle and the fetch waits for the head register,
  // so an entry reaches the head within two cycles
  a_head_prompt :
  assert property (@(posedge i_clk)
      !i_rst_n || expected_r == '0 || o_head_valid || waiting_r < WAIT_W'(2));

  a_tracked_inside :
  assert property (@(posedge i_clk) !i_rst_n || !tracking_r || ahead_r < expected_r);
  a_tracked_order :
  assert property (@(posedge i_clk)
      !i_rst_n || !tracking_r || ahead_r != '0 || !o_head_valid || o_head == tracked_r);
  a_head_held :
  assert property (@(posedge i_clk) !i_rst_n || !held_r || (o_head_valid && o_head == held_head_r));

  a_retries_match :
  assert property (@(posedge i_clk) !i_rst_n || o_retries == RETRY_W'(retries_expected_r));
  a_retries_full :
  assert property (@(posedge i_clk)
      !i_rst_n || o_retries_full == (retries_expected_r >= SHADOW_W'(RETRIES)));

  a_reset_empty :
  assert property (@(posedge i_clk)
      !i_rst_n || !in_reset ||
      (o_count == '0 && !o_head_valid && o_retries == '0 && !o_retries_full));

endmodule
