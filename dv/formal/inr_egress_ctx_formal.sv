// ==============================================================================
// inr_egress_ctx_formal.sv : formal harness of one send context
// ==============================================================================

module inr_egress_ctx_formal
  import inr_pkg::*;
  import inr_egress_pkg::*;
#(
    localparam int OUTSTANDING_W = 5
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_bind_valid,
    input send_req_t                      i_bind_req,
    input logic                           i_bind_late,
    input logic      [BEATS_PER_SLOT-1:0] i_bind_known,
    input flags_t                         i_bind_flags,
    input logic                           i_crc_valid,
    input logic      [         CRC_W-1:0] i_crc,
    input logic      [         BANKS-1:0] i_evt_valid,
    input beat_idx_t [         BANKS-1:0] i_evt_beat,
    input flags_t    [         BANKS-1:0] i_evt_flags,
    input logic                           i_rsp_valid,
    input beat_idx_t                      i_rsp_beat,
    input logic                           i_rsp_final,
    input logic                           i_rsp_stored,
    input flags_t                         i_rsp_flags,
    input logic                           i_rd_issue,
    input logic                           i_probe_grant,
    input logic                           i_activate,
    input logic                           i_finish,
    input logic                           i_finish_poisoned,
    input logic                           i_sent,
    input logic                           i_done_ack
);

  // The unit, read apart, exports its state as bits
  logic       [               2:0] o_state;
  logic                            o_free;
  logic                            o_eligible;
  send_req_t                       o_req;
  logic                            o_late;
  logic       [         CRC_W-1:0] o_crc;
  logic       [  BEAT_COUNT_W-1:0] o_beats;
  logic                            o_flush;
  logic       [BEATS_PER_SLOT-1:0] o_known;
  flags_t                          o_flags;
  logic                            o_stale;
  send_done_t                      o_done;
  logic                            o_probe_valid;
  beat_idx_t                       o_probe_beat;

  inr_egress_ctx u_ctx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_bind_valid     (i_bind_valid),
      .i_bind_req       (i_bind_req),
      .i_bind_late      (i_bind_late),
      .i_bind_known     (i_bind_known),
      .i_bind_flags     (i_bind_flags),
      .i_crc_valid      (i_crc_valid),
      .i_crc            (i_crc),
      .i_evt_valid      (i_evt_valid),
      .i_evt_beat       (i_evt_beat),
      .i_evt_flags      (i_evt_flags),
      .i_rsp_valid      (i_rsp_valid),
      .i_rsp_beat       (i_rsp_beat),
      .i_rsp_final      (i_rsp_final),
      .i_rsp_stored     (i_rsp_stored),
      .i_rsp_flags      (i_rsp_flags),
      .i_rd_issue       (i_rd_issue),
      .i_probe_grant    (i_probe_grant),
      .o_probe_valid    (o_probe_valid),
      .o_probe_beat     (o_probe_beat),
      .i_activate       (i_activate),
      .i_finish         (i_finish),
      .i_finish_poisoned(i_finish_poisoned),
      .i_sent           (i_sent),
      .i_done_ack       (i_done_ack),
      .o_state          (o_state),
      .o_free           (o_free),
      .o_eligible       (o_eligible),
      .o_req            (o_req),
      .o_late           (o_late),
      .o_crc            (o_crc),
      .o_beats          (o_beats),
      .o_flush          (o_flush),
      .o_known          (o_known),
      .o_flags          (o_flags),
      .o_stale          (o_stale),
      .o_done           (o_done)
  );

  // ============================================================================
  // Reset and neighbour rules
  // ============================================================================

  logic in_reset;

  inr_formal_reset u_reset (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_started (),
      .o_in_reset(in_reset)
  );

  logic [OUTSTANDING_W-1:0] outstanding_r;

  // The egress binds only a free context and acknowledges only an offered
  // send-done. The port activates only a waiting context (an eligible one,
  // which is less), finishes only its active one and reports a transfer only
  // for a draining one.
  m_bind_free :
  assume property (@(posedge i_clk) !i_rst_n || !i_bind_valid || o_free);
  m_ack_offered :
  assume property (@(posedge i_clk) !i_rst_n || !i_done_ack || o_state == CTX_FINISH);
  m_activate_waiting :
  assume property (@(posedge i_clk) !i_rst_n || !i_activate || o_state == CTX_WAIT);
  m_finish_active :
  assume property (@(posedge i_clk) !i_rst_n || !i_finish || o_state == CTX_ACTIVE);
  m_sent_draining :
  assume property (@(posedge i_clk) !i_rst_n || !i_sent || o_state == CTX_DRAIN);

  // Responses carry the tags of issued reads, and the port's window keeps
  // far fewer than 31 reads in flight
  m_rsp_issued :
  assume property (@(posedge i_clk) !i_rst_n || !i_rsp_valid || outstanding_r != '0 || i_rd_issue);
  m_rd_bound :
  assume property (@(posedge i_clk) !i_rst_n || !i_rd_issue || i_rsp_valid || outstanding_r != '1);

  // ============================================================================
  // Reference sequencing
  // ============================================================================

  ctx_state_e phase_r;
  logic       acked_r;
  send_req_t  bound_r;
  logic       poisoned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= CTX_IDLE;
      acked_r       <= 1'b0;
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(i_rd_issue) - OUTSTANDING_W'(i_rsp_valid);
      if (i_bind_valid) acked_r <= 1'b0;
      else if (i_done_ack) acked_r <= 1'b1;

      case (phase_r)
        CTX_IDLE:   if (i_bind_valid) phase_r <= CTX_WAIT;
        CTX_WAIT:   if (i_activate) phase_r <= CTX_ACTIVE;
        CTX_ACTIVE: if (i_finish) phase_r <= CTX_DRAIN;
        CTX_DRAIN:  if (i_sent) phase_r <= CTX_FINISH;
        CTX_FINISH: if (i_done_ack) phase_r <= CTX_IDLE;
        default:    phase_r <= CTX_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bind_valid) begin
      bound_r    <= i_bind_req;
      poisoned_r <= 1'b0;
    end
    if (i_finish) poisoned_r <= i_finish_poisoned;
  end

  // ============================================================================
  // Properties
  // ============================================================================

  // A bind leads to one send-done offer, made once the port has transferred
  // the last beat and held until its acknowledgement, and the context is
  // rebound only after that and after its reads have returned
  a_state_matches :
  assert property (@(posedge i_clk) !i_rst_n || o_state == phase_r);
  a_free_flag :
  assert property (@(posedge i_clk)
      !i_rst_n || o_free == (phase_r == CTX_IDLE && outstanding_r == '0));
  a_eligible_waiting :
  assert property (@(posedge i_clk) !i_rst_n || !o_eligible || phase_r == CTX_WAIT);
  a_offer_once :
  assert property (@(posedge i_clk) !i_rst_n || o_state != CTX_FINISH || !acked_r);

  a_done_request :
  assert property (@(posedge i_clk)
      !i_rst_n || phase_r == CTX_IDLE ||
      (o_done.kind == bound_r.kind && o_done.slot == bound_r.slot && o_done.gen == bound_r.gen &&
       o_done.group == bound_r.group && o_done.seq == bound_r.seq && o_done.sent));
  a_done_poison :
  assert property (@(posedge i_clk)
      !i_rst_n || phase_r != CTX_FINISH || o_done.poisoned == poisoned_r);
  a_req_held :
  assert property (@(posedge i_clk) !i_rst_n || phase_r == CTX_IDLE || o_req == bound_r);

  a_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n || !in_reset || (o_state == CTX_IDLE && o_free));

endmodule
