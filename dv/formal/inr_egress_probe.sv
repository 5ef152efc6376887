// ==============================================================================
// inr_egress_probe.sv : egress with its send bookkeeping brought out
// ==============================================================================

// The egress proof reads this wrapper with the RTL, because the RTL is read
// without its own assertions and hierarchical references reach only within
// one read. The harness, read next, states the properties on these outputs.
module inr_egress_probe
  import inr_pkg::*;
  import inr_egress_pkg::*;
#(
    parameter  int   PENDING_RETRIES = 2,
    parameter  int   DROP_RESERVE    = EVENT_FLIGHT,
    parameter  seq_t MARK            = 16'h5a5a,
    localparam int   PENDING_COUNT_W = $clog2(SLOTS + PENDING_RETRIES + 1),
    localparam int   DONE_COUNT_W    = $clog2(SEND_DONE_DEPTH + 1),
    localparam int   BUSY_W          = $clog2(SEND_CONTEXTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_send_valid,
    input  send_req_t              i_send,
    input  logic                   i_ctrl_valid,
    input  ctrl_pkt_t              i_ctrl,
    output logic                   o_done_valid,
    input  logic                   i_done_ready,
    output send_done_t             o_done,
    input  logic       [BANKS-1:0] i_final_valid,
    input  final_evt_t [BANKS-1:0] i_final,
    input  logic       [BANKS-1:0] i_rd_ready,
    input  logic       [BANKS-1:0] i_rsp_valid,
    input  rdrsp_t     [BANKS-1:0] i_rsp,
    input  logic       [PORTS-1:0] i_tready,

    // Intake
    output logic                            o_send_bind,
    output logic                            o_send_push,
    output logic                            o_send_drop,
    output logic                            o_head_bind,
    output logic                            o_head_marked,
    output logic                            o_head_valid,
    output send_req_t                       o_head,
    output send_req_t                       o_bind_req,
    output logic                            o_room,
    output logic      [PENDING_COUNT_W-1:0] o_pending_count,
    output logic      [PENDING_COUNT_W-1:0] o_pending_retries,
    output logic                            o_pending_settled,

    // Contexts and done queue
    output logic       [SEND_CONTEXTS-1:0] o_bind_valid,
    output logic       [SEND_CONTEXTS-1:0] o_ctx_free,
    output logic       [SEND_CONTEXTS-1:0] o_ctx_done_req,
    output logic       [SEND_CONTEXTS-1:0] o_ctx_done_ack,
    output logic                           o_ctx_settled,
    output logic                           o_drop_valid,
    output send_done_t                     o_drop_done,
    output logic                           o_ack_valid,
    output send_done_t                     o_ack_done,
    output send_done_t                     o_acked_done,
    output logic       [       BUSY_W-1:0] o_busy_count,
    output logic       [       BUSY_W-1:0] o_ctx_marked,
    output logic       [ DONE_COUNT_W-1:0] o_done_count,
    output logic       [ DONE_COUNT_W-1:0] o_done_pushes,
    output logic       [ DONE_COUNT_W-1:0] o_done_marked
);

  localparam int DONE_PTR_W = $clog2(SEND_DONE_DEPTH);

  /* verilator lint_off PINCONNECTEMPTY */
  inr_egress #(
      .PENDING_RETRIES(PENDING_RETRIES),
      .DROP_RESERVE   (DROP_RESERVE)
  ) u_egress (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_send_valid (i_send_valid),
      .i_send       (i_send),
      .i_ctrl_valid (i_ctrl_valid),
      .i_ctrl       (i_ctrl),
      .o_ctrl_free  (),
      .o_done_valid (o_done_valid),
      .i_done_ready (i_done_ready),
      .o_done       (o_done),
      .i_final_valid(i_final_valid),
      .i_final      (i_final),
      .o_rd_valid   (),
      .i_rd_ready   (i_rd_ready),
      .o_rd         (),
      .i_rsp_valid  (i_rsp_valid),
      .i_rsp        (i_rsp),
      .o_tvalid     (),
      .i_tready     (i_tready),
      .o_tdata      (),
      .o_tkeep      (),
      .o_tlast      (),
      .o_tuser      (),
      .o_count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ============================================================================
  // Intake
  // ============================================================================

  assign o_send_bind       = u_egress.send_bind;
  assign o_send_push       = u_egress.send_push;
  assign o_send_drop       = u_egress.send_drop;
  assign o_head_bind       = u_egress.head_bind;
  assign o_head_marked     = u_egress.head.seq == MARK;
  assign o_head_valid      = u_egress.head_valid;
  assign o_head            = u_egress.head;
  assign o_bind_req        = u_egress.bind_req;
  assign o_room            = u_egress.room_r;
  assign o_pending_count   = u_egress.pending_count;
  assign o_pending_retries = PENDING_COUNT_W'(u_egress.pending_retries);

  // ============================================================================
  // Contexts
  // ============================================================================

  logic [SEND_CONTEXTS-1:0] ctx_marked;
  logic [SEND_CONTEXTS-1:0] ctx_settled;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    for (genvar sel = 0; sel < CTX_PER_PORT; sel++) begin : g_sel
      assign ctx_marked[sel*PORTS+port] =
          u_egress.g_port[port].u_port.ctx_state[sel] != CTX_IDLE &&
          u_egress.g_port[port].u_port.ctx_req[sel].seq == MARK;

      // The state holds one of its five codes
      assign ctx_settled[sel*PORTS+port] =
          u_egress.g_port[port].u_port.ctx_state[sel] inside
          {CTX_IDLE, CTX_WAIT, CTX_ACTIVE, CTX_DRAIN, CTX_FINISH};
    end
  end

  assign o_bind_valid   = u_egress.bind_valid;
  assign o_ctx_free     = u_egress.ctx_free;
  assign o_ctx_done_req = u_egress.ctx_done_req;
  assign o_ctx_done_ack = u_egress.ctx_done_ack;
  assign o_ctx_settled  = &ctx_settled;

  always_comb begin
    o_ctx_marked = '0;
    for (int ctx = 0; ctx < SEND_CONTEXTS; ctx++) begin
      o_ctx_marked = o_ctx_marked + BUSY_W'(ctx_marked[ctx]);
    end
  end

  assign o_busy_count = u_egress.busy_count;

  // ============================================================================
  // Done queue
  // ============================================================================

  logic [DONE_PTR_W-1:0] done_entry;

  always_comb begin
    o_done_marked = '0;
    done_entry    = '0;
    for (int place = 0; place < SEND_DONE_DEPTH; place++) begin
      done_entry = u_egress.u_done_queue.rd_ptr_r + DONE_PTR_W'(place);
      if (place < int'(u_egress.u_done_queue.count_r) &&
          u_egress.u_done_queue.mem_r[done_entry].seq == MARK) begin
        o_done_marked = o_done_marked + 1'b1;
      end
    end
  end

  // Writes of the done queue, and the offer of the context acknowledged
  assign o_drop_valid = u_egress.u_done_queue.i_drop_valid;
  assign o_drop_done  = u_egress.u_done_queue.i_drop;
  assign o_ack_valid  = u_egress.u_done_queue.i_ctx_valid;
  assign o_ack_done   = u_egress.u_done_queue.i_ctx;

  always_comb begin
    o_acked_done = '0;
    for (int ctx = 0; ctx < SEND_CONTEXTS; ctx++) begin
      if (u_egress.ctx_done_ack[ctx]) o_acked_done = u_egress.ctx_done[ctx];
    end
  end

  assign o_done_count  = u_egress.done_count;
  assign o_done_pushes = DONE_COUNT_W'(u_egress.send_drop) + DONE_COUNT_W'(u_egress.done_any);

endmodule
