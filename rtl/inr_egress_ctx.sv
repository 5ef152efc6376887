// ==============================================================================
// inr_egress_ctx.sv : one send context and its final-beat map
// ==============================================================================

module inr_egress_ctx
  import inr_pkg::*;
  import inr_egress_pkg::*;
#(
    parameter int POLL_DELAY = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Binding
    input logic                           i_bind_valid,
    input send_req_t                      i_bind_req,
    input logic                           i_bind_late,
    input logic      [BEATS_PER_SLOT-1:0] i_bind_known,
    input flags_t                         i_bind_flags,
    input logic                           i_crc_valid,
    input logic      [         CRC_W-1:0] i_crc,

    // Final beats seen in events and read-back
    input logic      [BANKS-1:0] i_evt_valid,
    input beat_idx_t [BANKS-1:0] i_evt_beat,
    input flags_t    [BANKS-1:0] i_evt_flags,
    input logic                  i_rsp_valid,
    input beat_idx_t             i_rsp_beat,
    input logic                  i_rsp_final,
    input logic                  i_rsp_stored,
    input flags_t                i_rsp_flags,

    // Reads
    input  logic      i_rd_issue,
    input  logic      i_probe_grant,
    output logic      o_probe_valid,
    output beat_idx_t o_probe_beat,

    // Port sequencing
    input logic i_activate,
    input logic i_finish,
    input logic i_finish_poisoned,
    input logic i_sent,
    input logic i_done_ack,

    // Status
    output ctx_state_e                      o_state,
    output logic                            o_free,
    output logic                            o_eligible,
    output send_req_t                       o_req,
    output logic                            o_late,
    output logic       [         CRC_W-1:0] o_crc,
    output logic       [  BEAT_COUNT_W-1:0] o_beats,
    output logic                            o_flush,
    output logic       [BEATS_PER_SLOT-1:0] o_known,
    output flags_t                          o_flags,
    output logic                            o_stale,
    output send_done_t                      o_done
);

  localparam int OUTSTANDING_W = 5;
  localparam int POLL_W = $clog2(POLL_DELAY + 1);

  ctx_state_e                      state_r;
  ctx_state_e                      state_nxt;
  send_req_t                       req_r;
  logic                            late_r;
  logic       [         CRC_W-1:0] crc_r;
  logic       [  BEAT_COUNT_W-1:0] beats_r;
  logic                            flush_r;
  logic       [BEATS_PER_SLOT-1:0] known_r;
  logic       [BEATS_PER_SLOT-1:0] known_nxt;
  logic       [BEATS_PER_SLOT-1:0] in_range;
  flags_t                          flags_r;
  flags_t                          flags_nxt;
  logic                            full_r;
  logic                            poisoned_r;
  logic                            stale_r;
  logic       [ OUTSTANDING_W-1:0] outstanding_r;
  beat_idx_t                       probe_r;
  logic       [        POLL_W-1:0] probe_wait_r;
  logic                            collecting;
  logic                            probing;
  logic                            probe_step;
  logic       [  BEAT_COUNT_W-1:0] bind_beats;
  logic       [    LANE_IDX_W-1:0] bind_rem;
  logic       [               2:0] bind_size;
  logic       [               1:0] bind_quarter;
  logic       [               8:0] bind_end;

  assign collecting = state_r == CTX_WAIT || state_r == CTX_ACTIVE;

  // ============================================================================
  // Binding
  // ============================================================================

  // A slot beat fills 1, 2 or 4 of the 32-byte quarters of an output beat,
  // after the header's quarter. When the last slot beat runs past its output
  // beat, one more output beat is needed for the carried bytes.
  assign bind_rem = i_bind_req.elem_count[LANE_IDX_W-1:0];
  assign bind_beats = BEAT_COUNT_W'(i_bind_req.elem_count >> LANE_IDX_W) +
      BEAT_COUNT_W'(bind_rem != '0);
  assign bind_size = size_log2(i_bind_req);
  assign bind_quarter = 2'd1 + 2'((bind_beats - 1'b1) << bind_size);
  assign bind_end = 9'({bind_quarter, 5'd0}) + (9'({bind_rem == '0, bind_rem}) << bind_size);

  always_ff @(posedge i_clk) begin
    if (i_bind_valid) begin
      req_r   <= i_bind_req;
      beats_r <= bind_beats;
      flush_r <= bind_end > 9'(AXIS_KEEP_W);
    end
    if (i_crc_valid) crc_r <= i_crc;
  end

  // ============================================================================
  // Final-beat map
  // ============================================================================

  for (genvar beat = 0; beat < BEATS_PER_SLOT; beat++) begin : g_range
    assign in_range[beat] = BEAT_COUNT_W'(beat) < beats_r;
  end

  always_comb begin
    known_nxt = known_r;
    flags_nxt = flags_r;

    for (int bank = 0; bank < BANKS; bank++) begin
      if (i_evt_valid[bank] && collecting && in_range[i_evt_beat[bank]]) begin
        known_nxt[i_evt_beat[bank]] = 1'b1;
        flags_nxt                   = flags_nxt | i_evt_flags[bank];
      end
    end

    if (i_rsp_valid && i_rsp_final && collecting && in_range[i_rsp_beat]) begin
      known_nxt[i_rsp_beat] = 1'b1;
      flags_nxt             = flags_nxt | i_rsp_flags;
    end

    if (i_bind_valid) begin
      known_nxt = i_bind_known;
      flags_nxt = i_bind_flags;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
      flags_r <= '0;
      full_r  <= 1'b0;
    end else begin
      known_r <= known_nxt;
      flags_r <= flags_nxt;
      full_r  <= !i_bind_valid && &(known_r | ~in_range);
    end
  end

  // ============================================================================
  // Probing
  // ============================================================================

  // A root multicast bound from the pending queue has missed the events of
  // beats that were already final, so it reads each unknown beat once per pass
  // and waits between passes to leave the bank read port to the merges.
  assign probing = state_r == CTX_WAIT && req_r.kind == SEND_ROOT_MCAST && late_r && !full_r &&
      probe_wait_r == '0;
  assign o_probe_valid = probing && !known_r[probe_r];
  assign o_probe_beat = probe_r;
  assign probe_step = probing && (known_r[probe_r] || i_probe_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_r      <= '0;
      probe_wait_r <= '0;
    end else if (i_bind_valid) begin
      probe_r      <= '0;
      probe_wait_r <= '0;
    end else if (probe_step) begin
      if (BEAT_COUNT_W'(probe_r) == beats_r - 1'b1) begin
        probe_r      <= '0;
        probe_wait_r <= POLL_W'(POLL_DELAY);
      end else begin
        probe_r <= probe_r + 1'b1;
      end
    end else if (probe_wait_r != '0) begin
      probe_wait_r <= probe_wait_r - 1'b1;
    end
  end

  // ============================================================================
  // Outstanding reads
  // ============================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outstanding_r <= '0;
    else outstanding_r <= outstanding_r + OUTSTANDING_W'(i_rd_issue) - OUTSTANDING_W'(i_rsp_valid);
  end

  // ============================================================================
  // State
  // ============================================================================

  // The send-done is held in DRAIN until the port has transferred the last
  // beat, because the event pipeline takes a reported send as gone.
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      CTX_IDLE:   if (i_bind_valid) state_nxt = CTX_WAIT;
      CTX_WAIT:   if (i_activate) state_nxt = CTX_ACTIVE;
      CTX_ACTIVE: if (i_finish) state_nxt = CTX_DRAIN;
      CTX_DRAIN:  if (i_sent) state_nxt = CTX_FINISH;
      CTX_FINISH: if (i_done_ack) state_nxt = CTX_IDLE;
      default:    state_nxt = CTX_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= CTX_IDLE;
      late_r     <= 1'b0;
      poisoned_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (i_bind_valid) begin
        late_r     <= i_bind_late;
        poisoned_r <= 1'b0;
      end
      if (i_finish) poisoned_r <= i_finish_poisoned;
    end
  end

  // ============================================================================
  // Stale resend
  // ============================================================================

  // The parent's RESULT can be stored over the partial while a resend waits
  // or reads back, and a beat read after that ends the packet with discard.
  // It is not a poisoned send and must not abort the operation, so it stays
  // out of the send-done.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stale_r <= 1'b0;
    else if (i_bind_valid) stale_r <= 1'b0;
    else if (i_rsp_valid && i_rsp_stored && collecting && req_r.kind == SEND_RESEND)
      stale_r <= 1'b1;
  end

  // ============================================================================
  // Status
  // ============================================================================

  // Stray read-back responses of an earlier send carry this context's tag,
  // so the context is not rebound until all of them have returned.
  assign o_free = state_r == CTX_IDLE && outstanding_r == '0;
  assign o_eligible = state_r == CTX_WAIT &&
      (req_r.kind != SEND_ROOT_MCAST || (full_r && outstanding_r == '0));

  assign o_state = state_r;
  assign o_req = req_r;
  assign o_late = late_r;
  assign o_crc = crc_r;
  assign o_beats = beats_r;
  assign o_flush = flush_r;
  assign o_known = known_r;
  assign o_flags = flags_r;
  assign o_stale = stale_r;

  always_comb begin
    o_done          = '0;
    o_done.kind     = req_r.kind;
    o_done.slot     = req_r.slot;
    o_done.gen      = req_r.gen;
    o_done.group    = req_r.group;
    o_done.seq      = req_r.seq;
    o_done.sent     = 1'b1;
    o_done.poisoned = poisoned_r;
    o_done.flags    = flags_r;
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_bind_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bind_valid |-> o_free);

  a_bind_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bind_valid |-> i_bind_req.elem_count != '0 &&
      i_bind_req.elem_count <= ELEM_COUNT_W'(MAX_ELEMENTS));

  a_crc_follows_bind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bind_valid |=> i_crc_valid);

  a_activate_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_activate |-> o_eligible);

  a_finish_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_finish |-> state_r == CTX_ACTIVE);

  a_sent_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sent |-> state_r == CTX_DRAIN);

  a_ack_finished :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_ack |-> state_r == CTX_FINISH);

  a_outstanding_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_rsp_valid && outstanding_r == '0) &&
      !(i_rd_issue && !i_rsp_valid && outstanding_r == '1));

  a_stale_resend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_r |-> req_r.kind == SEND_RESEND);

  a_probe_while_probing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_probe_grant |-> o_probe_valid);
`endif

endmodule
