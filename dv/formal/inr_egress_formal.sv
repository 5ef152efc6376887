// ==============================================================================
// inr_egress_formal.sv : formal harness of the egress send bookkeeping
// ==============================================================================

module inr_egress_formal
  import inr_pkg::*;
  import inr_egress_pkg::*;
#(
    parameter  int   PENDING_RETRIES = 2,
    parameter  int   DROP_RESERVE    = EVENT_FLIGHT,
    parameter  seq_t MARK            = 16'h5a5a,
    localparam int   PENDING_COUNT_W = $clog2(SLOTS + PENDING_RETRIES + 1),
    localparam int   DONE_COUNT_W    = $clog2(SEND_DONE_DEPTH + 1),
    localparam int   BUSY_W          = $clog2(SEND_CONTEXTS + 1),
    localparam int   FLOW_W          = PENDING_COUNT_W + 2,
    localparam int   LATE_W          = $clog2(EVENT_FLIGHT + 1),
    localparam int   BIND_LIMIT      = SEND_DONE_DEPTH - DROP_RESERVE
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_send_valid,
    input send_req_t              i_send,
    input logic                   i_ctrl_valid,
    input ctrl_pkt_t              i_ctrl,
    input logic                   i_done_ready,
    input logic       [BANKS-1:0] i_final_valid,
    input final_evt_t [BANKS-1:0] i_final,
    input logic       [BANKS-1:0] i_rd_ready,
    input logic       [BANKS-1:0] i_rsp_valid,
    input rdrsp_t     [BANKS-1:0] i_rsp,
    input logic       [PORTS-1:0] i_tready
);

  logic                             o_done_valid;
  send_done_t                       o_done;
  logic                             o_send_bind;
  logic                             o_send_push;
  logic                             o_send_drop;
  logic                             o_head_bind;
  logic                             o_head_marked;
  logic                             o_head_valid;
  send_req_t                        o_head;
  send_req_t                        o_bind_req;
  logic                             o_room;
  logic       [PENDING_COUNT_W-1:0] o_pending_retries;
  logic       [  SEND_CONTEXTS-1:0] o_bind_valid;
  logic       [  SEND_CONTEXTS-1:0] o_ctx_free;
  logic       [  SEND_CONTEXTS-1:0] o_ctx_done_req;
  logic       [  SEND_CONTEXTS-1:0] o_ctx_done_ack;
  logic                             o_ctx_settled;
  logic                             o_drop_valid;
  send_done_t                       o_drop_done;
  logic                             o_ack_valid;
  send_done_t                       o_ack_done;
  send_done_t                       o_acked_done;
  logic       [PENDING_COUNT_W-1:0] o_pending_count;
  logic       [         BUSY_W-1:0] o_busy_count;
  logic       [         BUSY_W-1:0] o_ctx_marked;
  logic       [   DONE_COUNT_W-1:0] o_done_count;
  logic       [   DONE_COUNT_W-1:0] o_done_pushes;
  logic       [   DONE_COUNT_W-1:0] o_done_marked;

  // The sizes and the mark are given to the probe when it is read
  inr_egress_probe u_probe (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_send_valid     (i_send_valid),
      .i_send           (i_send),
      .i_ctrl_valid     (i_ctrl_valid),
      .i_ctrl           (i_ctrl),
      .o_done_valid     (o_done_valid),
      .i_done_ready     (i_done_ready),
      .o_done           (o_done),
      .i_final_valid    (i_final_valid),
      .i_final          (i_final),
      .i_rd_ready       (i_rd_ready),
      .i_rsp_valid      (i_rsp_valid),
      .i_rsp            (i_rsp),
      .i_tready         (i_tready),
      .o_send_bind      (o_send_bind),
      .o_send_push      (o_send_push),
      .o_send_drop      (o_send_drop),
      .o_head_bind      (o_head_bind),
      .o_head_marked    (o_head_marked),
      .o_head_valid     (o_head_valid),
      .o_head           (o_head),
      .o_bind_req       (o_bind_req),
      .o_room           (o_room),
      .o_pending_retries(o_pending_retries),
      .o_bind_valid     (o_bind_valid),
      .o_ctx_free       (o_ctx_free),
      .o_ctx_done_req   (o_ctx_done_req),
      .o_ctx_done_ack   (o_ctx_done_ack),
      .o_ctx_settled    (o_ctx_settled),
      .o_drop_valid     (o_drop_valid),
      .o_drop_done      (o_drop_done),
      .o_ack_valid      (o_ack_valid),
      .o_ack_done       (o_ack_done),
      .o_acked_done     (o_acked_done),
      .o_pending_count  (o_pending_count),
      .o_busy_count     (o_busy_count),
      .o_ctx_marked     (o_ctx_marked),
      .o_done_count     (o_done_count),
      .o_done_pushes    (o_done_pushes),
      .o_done_marked    (o_done_marked)
  );

  // ============================================================================
  // Reset and pipeline rules
  // ============================================================================

  inr_formal_reset u_reset (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_started (),
      .o_in_reset()
  );

  logic              marked_in;
  logic              report;
  logic              marked_out;
  logic              retry_in;
  logic              phase_room;
  logic              seen_r;
  logic [LATE_W-1:0] late_retries_r;

  assign marked_in  = i_send_valid && i_send.seq == MARK;
  assign report     = o_done_valid && i_done_ready;
  assign marked_out = report && o_done.seq == MARK;
  assign retry_in   = i_send_valid && is_retry(i_send.kind);
  assign phase_room = int'(o_pending_count) - int'(o_pending_retries) < SLOTS;

  // The egress never branches on the sequence number, so one request with
  // the mark stands for any request, and no other request carries it
  m_one_marked :
  assume property (@(posedge i_clk) !i_rst_n || !marked_in || !seen_r);

  // Each slot has at most one waiting send that ends a phase
  m_phase_room :
  assume property (@(posedge i_clk) !i_rst_n || !i_send_valid || retry_in || phase_room);

  // The pipeline grants no event that can make a send while a send-done
  // waits, so only the EVENT_FLIGHT events already past its grant stage can
  // send in that time. The count restarts once the done queue is empty. Only
  // replays and resends are counted, because no other send is dropped, and
  // their timing within the wait is left free, which covers the pipeline.
  m_late_sends :
  assume property (@(posedge i_clk)
      !i_rst_n || !retry_in || !o_done_valid || late_retries_r < LATE_W'(EVENT_FLIGHT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) late_retries_r <= '0;
    else late_retries_r <= o_done_valid ? late_retries_r + LATE_W'(retry_in) : '0;
  end

  // ============================================================================
  // Pending queue history
  // ============================================================================

  logic                       after_reset_r;
  logic [PENDING_COUNT_W-1:0] pending_count_r;
  logic                       pushed_r;
  logic                       popped_r;

  always_ff @(posedge i_clk) begin
    after_reset_r   <= i_rst_n;
    pending_count_r <= o_pending_count;
    pushed_r        <= o_send_push;
    popped_r        <= o_head_bind;
  end

  // ============================================================================
  // Request counts and the marked request
  // ============================================================================

  logic      [FLOW_W-1:0] accepted_r;
  logic      [FLOW_W-1:0] reported_r;
  send_req_t              marked_r;
  logic                   marked_done_r;
  logic                   marked_waiting_r;
  logic                   marked_pushed_r;
  logic                   marked_bound_r;
  logic                   marked_dropped_r;
  logic      [       2:0] marked_places;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r       <= '0;
      reported_r       <= '0;
      seen_r           <= 1'b0;
      marked_done_r    <= 1'b0;
      marked_waiting_r <= 1'b0;
      marked_pushed_r  <= 1'b0;
      marked_bound_r   <= 1'b0;
      marked_dropped_r <= 1'b0;
    end else begin
      accepted_r <= accepted_r + FLOW_W'(i_send_valid);
      reported_r <= reported_r + FLOW_W'(report);
      if (marked_in) begin
        seen_r           <= 1'b1;
        marked_waiting_r <= o_send_push;
        marked_pushed_r  <= o_send_push;
        marked_bound_r   <= o_send_bind;
        marked_dropped_r <= o_send_drop;
      end
      if (o_head_bind && o_head_marked && marked_waiting_r) begin
        marked_waiting_r <= 1'b0;
        marked_bound_r   <= 1'b1;
      end
      if (marked_out) marked_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (marked_in) marked_r <= i_send;
  end

  assign marked_places = 3'(marked_waiting_r) + 3'(o_ctx_marked) + 3'(o_done_marked);

  // ============================================================================
  // Properties
  // ============================================================================

  function automatic logic one_hot(input logic [SEND_CONTEXTS-1:0] bits);
    return bits != '0 && (bits & (bits - 1'b1)) == '0;
  endfunction

  logic bind_target_ok;
  logic ack_one;
  logic ack_target_ok;

  assign bind_target_ok = o_head_bind || o_send_bind ? one_hot(o_bind_valid) : o_bind_valid == '0;
  assign ack_one = o_ctx_done_req != '0 ? one_hot(o_ctx_done_ack) : o_ctx_done_ack == '0;
  assign ack_target_ok = ack_one && (o_ctx_done_ack & ~o_ctx_done_req) == '0;

  // Each request binds, waits or is dropped, and every request taken in and
  // not yet reported is in the pending queue, a context or the done queue
  a_one_path :
  assert property (@(posedge i_clk)
      !i_rst_n || (32'(o_send_bind) + 32'(o_send_push) + 32'(o_send_drop)) == 32'(i_send_valid));
  a_flow :
  assert property (@(posedge i_clk)
      !i_rst_n || accepted_r - reported_r ==
      FLOW_W'(o_pending_count) + FLOW_W'(o_busy_count) + FLOW_W'(o_done_count));

  // A bind goes to exactly one free context and carries the pending head
  // when there is one
  a_bind_target :
  assert property (@(posedge i_clk) !i_rst_n || bind_target_ok);
  a_bind_free :
  assert property (@(posedge i_clk) !i_rst_n || (o_bind_valid & ~o_ctx_free) == '0);
  a_bind_request :
  assert property (@(posedge i_clk)
      !i_rst_n || (o_head_bind ? o_head_valid && o_bind_req == o_head : o_bind_req == i_send));

  // Every cycle with a finished context moves exactly one send-done into
  // the done queue, from a context that offers one
  a_ack_target :
  assert property (@(posedge i_clk) !i_rst_n || ack_target_ok);

  // A drop writes the request's own send-done, marked as not sent, and an
  // acknowledgement writes the send-done that the context offers
  a_drop_write :
  assert property (@(posedge i_clk)
      !i_rst_n || o_drop_valid == o_send_drop && (!o_send_drop ||
      (o_drop_done.kind == i_send.kind && o_drop_done.slot == i_send.slot &&
       o_drop_done.gen == i_send.gen && o_drop_done.group == i_send.group &&
       o_drop_done.seq == i_send.seq && !o_drop_done.sent)));
  a_ack_write :
  assert property (@(posedge i_clk)
      !i_rst_n || o_ack_valid == (o_ctx_done_ack != '0) &&
      (!o_ack_valid || o_ack_done == o_acked_done));

  // The done queue never overflows. Binds keep BIND_LIMIT entries for the
  // busy contexts and their send-dones, with one more for the bind that the
  // registered room flag allows, and the drops of one wait use the reserve.
  a_done_room :
  assert property (@(posedge i_clk)
      !i_rst_n || 32'(o_done_count) + 32'(o_done_pushes) <= SEND_DONE_DEPTH);
  a_reserve_bound :
  assert property (@(posedge i_clk) !i_rst_n || 32'(late_retries_r) <= DROP_RESERVE);
  a_room_bound :
  assert property (@(posedge i_clk)
      !i_rst_n || 32'(o_done_count) + 32'(o_busy_count) <= BIND_LIMIT + 32'(late_retries_r));
  a_room_flag :
  assert property (@(posedge i_clk)
      !i_rst_n || !o_room ||
      32'(o_done_count) + 32'(o_busy_count) < BIND_LIMIT + 32'(late_retries_r));

  // The egress keeps the pending queue's own rules: it binds only a valid
  // head and queues a replay or resend only below the retry limit
  a_pending_rules :
  assert property (@(posedge i_clk)
      !i_rst_n || (!o_head_bind || o_head_valid) &&
      (!o_send_push || !retry_in || int'(o_pending_retries) < PENDING_RETRIES));

  // Under those rules the pending queue's own proof shows that it counts
  // every entry from push to bind and every waiting replay and resend. The
  // bounded task checks these here, and the induction assumes them, because
  // they rest on the content of every entry.
  a_pending_count :
  assert property (@(posedge i_clk)
      !i_rst_n || !after_reset_r || o_pending_count ==
      pending_count_r + PENDING_COUNT_W'(pushed_r) - PENDING_COUNT_W'(popped_r));
  a_pending_bounds :
  assert property (@(posedge i_clk)
      !i_rst_n || int'(o_pending_retries) <= PENDING_RETRIES &&
      int'(o_pending_retries) <= int'(o_pending_count) &&
      int'(o_pending_count) - int'(o_pending_retries) <= SLOTS &&
      (o_pending_count != '0 || !o_head_valid));

  // The context states hold their five codes
  a_ctx_settled :
  assert property (@(posedge i_clk) !i_rst_n || o_ctx_settled);

  // The marked request is in exactly one place from its arrival to its
  // send-done, which is reported once, and in no place after that
  a_marked_place :
  assert property (@(posedge i_clk) !i_rst_n || marked_places == 3'(seen_r && !marked_done_r));
  a_marked_head :
  assert property (@(posedge i_clk) !i_rst_n || !o_head_bind || !o_head_marked || marked_waiting_r);
  a_marked_once :
  assert property (@(posedge i_clk) !i_rst_n || !marked_out || (seen_r && !marked_done_r));

  // Its send-done names it, and reports it as not sent only if it was a
  // replay or resend that was dropped
  a_marked_names :
  assert property (@(posedge i_clk)
      !i_rst_n || !marked_out ||
      (o_done.kind == marked_r.kind && o_done.slot == marked_r.slot &&
       o_done.gen == marked_r.gen && o_done.group == marked_r.group));
  a_marked_sent :
  assert property (@(posedge i_clk)
      !i_rst_n || !marked_out || (o_done.sent ? marked_bound_r : marked_dropped_r));
  a_drop_retry :
  assert property (@(posedge i_clk) !i_rst_n || !marked_dropped_r || is_retry(marked_r.kind));

  // Reachability of each path within the depth
  c_marked_bound :
  cover property (@(posedge i_clk) i_rst_n && marked_out && o_done.sent && !marked_pushed_r);
  c_marked_unqueued :
  cover property (@(posedge i_clk) i_rst_n && o_head_bind && o_head_marked);
  c_marked_dropped :
  cover property (@(posedge i_clk) i_rst_n && marked_out && !o_done.sent);

endmodule
