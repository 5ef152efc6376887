// ==============================================================================
// inr_egress_port.sv : one egress port with its two send contexts
// ==============================================================================

module inr_egress_port
  import inr_pkg::*;
  import inr_egress_pkg::*;
#(
    parameter int WINDOW_BEATS = 8,
    parameter int POLL_DELAY   = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // The port number is a pin rather than a parameter, so that one layout
    // of the port serves all four. inr_egress ties it to a constant.
    input logic [PORT_W-1:0] i_port_id,

    // Binding
    input  logic      [  CTX_PER_PORT-1:0] i_bind_valid,
    input  send_req_t                      i_bind_req,
    input  logic                           i_bind_late,
    input  logic      [BEATS_PER_SLOT-1:0] i_bind_known,
    input  flags_t                         i_bind_flags,
    input  logic      [  CTX_PER_PORT-1:0] i_crc_valid,
    input  logic      [         CRC_W-1:0] i_crc,
    output logic      [  CTX_PER_PORT-1:0] o_ctx_free,
    output logic      [  CTX_PER_PORT-1:0] o_ctx_busy,
    output logic      [  CTX_PER_PORT-1:0] o_ctx_open,
    output slot_t     [  CTX_PER_PORT-1:0] o_ctx_slot,
    output gen_t      [  CTX_PER_PORT-1:0] o_ctx_gen,
    output logic      [  CTX_PER_PORT-1:0] o_ctx_stale,

    // Matched final-beat events
    input logic       [BANKS-1:0]                   i_evt_valid,
    input final_evt_t [BANKS-1:0]                   i_evt,
    input logic       [BANKS-1:0][CTX_PER_PORT-1:0] i_evt_match,

    // Read-back
    output logic                    o_rd_valid,
    output rdreq_t                  o_rd,
    output logic   [BANK_SEL_W-1:0] o_rd_bank,
    input  logic                    i_rd_grant,
    input  logic   [     BANKS-1:0] i_rsp_valid,
    input  rdrsp_t [     BANKS-1:0] i_rsp,

    // Control packets
    input  logic       i_ctrl_valid,
    input  ctrl_beat_t i_ctrl,
    output logic       o_ctrl_want,
    input  logic       i_ctrl_grant,

    // Send-done
    output logic       [CTX_PER_PORT-1:0] o_done_req,
    output send_done_t [CTX_PER_PORT-1:0] o_done,
    input  logic       [CTX_PER_PORT-1:0] i_done_ack,

    // AXI4-Stream
    output logic                     o_tvalid,
    input  logic                     i_tready,
    output logic [  AXIS_DATA_W-1:0] o_tdata,
    output logic [  AXIS_KEEP_W-1:0] o_tkeep,
    output logic                     o_tlast,
    output logic [EGRESS_USER_W-1:0] o_tuser
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int ARB_W = 2;
  localparam logic [ARB_W-1:0] ARB_CTRL = ARB_W'(CTX_PER_PORT);

  // ============================================================================
  // Send contexts
  // ============================================================================

  ctx_state_e                                        ctx_state       [CTX_PER_PORT];
  logic                                              ctx_eligible    [CTX_PER_PORT];
  send_req_t                                         ctx_req         [CTX_PER_PORT];
  logic                                              ctx_late        [CTX_PER_PORT];
  logic       [         CRC_W-1:0]                   ctx_crc         [CTX_PER_PORT];
  logic       [  BEAT_COUNT_W-1:0]                   ctx_beats       [CTX_PER_PORT];
  logic                                              ctx_flush       [CTX_PER_PORT];
  logic       [BEATS_PER_SLOT-1:0]                   ctx_known       [CTX_PER_PORT];
  flags_t                                            ctx_flags       [CTX_PER_PORT];
  logic       [  CTX_PER_PORT-1:0]                   probe_valid;
  beat_idx_t                                         probe_beat      [CTX_PER_PORT];
  logic       [  CTX_PER_PORT-1:0]                   probe_grant;
  logic       [  CTX_PER_PORT-1:0]                   rd_issue;
  logic       [  CTX_PER_PORT-1:0]                   rsp_to_ctx;
  logic       [  CTX_PER_PORT-1:0]                   activate;
  logic       [  CTX_PER_PORT-1:0]                   finish;
  logic       [  CTX_PER_PORT-1:0]                   sent;
  logic       [         BANKS-1:0][CTX_PER_PORT-1:0] evt_for_ctx;
  beat_idx_t  [         BANKS-1:0]                   evt_beat;
  flags_t     [         BANKS-1:0]                   evt_flags;
  logic                                              finish_poisoned;

  // Active packet and read-back response, used by the contexts
  logic                                              active_r;
  logic       [     CTX_SEL_W-1:0]                   active_sel_r;
  logic                                              rsp_valid;
  rdrsp_t                                            rsp;
  logic       [     CTX_SEL_W-1:0]                   rsp_sel;
  logic                                              rsp_stored;
  logic                                              rsp_final;
  flags_t                                            rsp_flags;

  assign rsp_sel = rsp.tag[SEND_CTX_W-1-:CTX_SEL_W];

  // At a node that is not the root every word is already final from the
  // upward partial, so a result multicast takes only words that its RESULT
  // has stored. Anything else is read again.
  assign rsp_stored = rsp.stored;
  assign rsp_final = rsp.final_beat && (rsp_stored || ctx_req[rsp_sel].kind != SEND_RESULT_MCAST);
  assign rsp_flags = rsp.flags;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_evt_fields
    assign evt_beat[bank]    = i_evt[bank].beat;
    assign evt_flags[bank]   = i_evt[bank].flags;
    assign evt_for_ctx[bank] = i_evt_valid[bank] ? i_evt_match[bank] : '0;
  end

  for (genvar sel = 0; sel < CTX_PER_PORT; sel++) begin : g_ctx
    logic [BANKS-1:0] evt_valid;
    logic             resend;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_evt
      assign evt_valid[bank] = evt_for_ctx[bank][sel];
    end

    assign rsp_to_ctx[sel] = rsp_valid && rsp_sel == CTX_SEL_W'(sel);

    // Resends read every beat back, and the only event they could see is the
    // parent's RESULT being stored, whose data must never go up as the
    // partial. A resend therefore takes no events and the stored bit of the
    // read-back decides.
    assign resend = ctx_req[sel].kind == SEND_RESEND;

    inr_egress_ctx #(
        .POLL_DELAY(POLL_DELAY)
    ) u_ctx (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_bind_valid     (i_bind_valid[sel]),
        .i_bind_req       (i_bind_req),
        .i_bind_late      (i_bind_late),
        .i_bind_known     (i_bind_known),
        .i_bind_flags     (i_bind_flags),
        .i_crc_valid      (i_crc_valid[sel]),
        .i_crc            (i_crc),
        .i_evt_valid      (evt_valid),
        .i_evt_beat       (evt_beat),
        .i_evt_flags      (evt_flags),
        .i_rsp_valid      (rsp_to_ctx[sel]),
        .i_rsp_beat       (rsp.beat),
        .i_rsp_final      (rsp_final),
        .i_rsp_stored     (rsp_stored),
        .i_rsp_flags      (rsp_flags),
        .i_rd_issue       (rd_issue[sel]),
        .i_probe_grant    (probe_grant[sel]),
        .o_probe_valid    (probe_valid[sel]),
        .o_probe_beat     (probe_beat[sel]),
        .i_activate       (activate[sel]),
        .i_finish         (finish[sel]),
        .i_finish_poisoned(finish_poisoned),
        .i_sent           (sent[sel]),
        .i_done_ack       (i_done_ack[sel]),
        .o_state          (ctx_state[sel]),
        .o_free           (o_ctx_free[sel]),
        .o_eligible       (ctx_eligible[sel]),
        .o_req            (ctx_req[sel]),
        .o_late           (ctx_late[sel]),
        .o_crc            (ctx_crc[sel]),
        .o_beats          (ctx_beats[sel]),
        .o_flush          (ctx_flush[sel]),
        .o_known          (ctx_known[sel]),
        .o_flags          (ctx_flags[sel]),
        .o_stale          (o_ctx_stale[sel]),
        .o_done           (o_done[sel])
    );

    assign o_ctx_busy[sel] = ctx_state[sel] != CTX_IDLE;
    assign o_ctx_open[sel] = ctx_state[sel] inside {CTX_WAIT, CTX_ACTIVE} && !resend;
    assign o_ctx_slot[sel] = ctx_req[sel].slot;
    assign o_ctx_gen[sel]  = ctx_req[sel].gen;
    assign o_done_req[sel] = ctx_state[sel] == CTX_FINISH;
  end

  // ============================================================================
  // Active packet
  // ============================================================================

  send_req_t                      act_req;
  logic      [  BEAT_COUNT_W-1:0] act_beats;
  logic                           act_flush;
  logic      [BEATS_PER_SLOT-1:0] act_known;
  flags_t                         act_hdr_flags;
  wire_hdr_t                      act_hdr;
  logic      [  BEAT_COUNT_W-1:0] next_r;
  logic                           poison_acc_r;
  logic                           act_stale;
  logic                           head_valid;
  logic                           head_poison;
  lanes_t                         head_data;
  logic                           window_rd;
  beat_idx_t                      window_beat;

  assign act_req   = ctx_req[active_sel_r];
  assign act_beats = ctx_beats[active_sel_r];
  assign act_flush = ctx_flush[active_sel_r];
  assign act_known = ctx_known[active_sel_r];

  // A stale resend ends with discard through the last beat's poison bit only,
  // so its send-done is not poisoned
  assign act_stale = o_ctx_stale[active_sel_r];

  always_comb begin
    unique case (act_req.kind)
      SEND_ROOT_MCAST:                act_hdr_flags = ctx_flags[active_sel_r];
      SEND_RESULT_MCAST, SEND_REPLAY: act_hdr_flags = act_req.flags;
      default:                        act_hdr_flags = '0;
    endcase
  end

  always_comb begin
    act_hdr       = data_header(act_req);
    act_hdr.flags = act_hdr_flags;
    act_hdr.crc   = ctx_crc[active_sel_r] ^ flags_crc(act_hdr_flags);
  end

  // ============================================================================
  // Read-back requests
  // ============================================================================

  logic                       probe_rd;
  logic      [ CTX_SEL_W-1:0] probe_sel;
  logic      [ CTX_SEL_W-1:0] rd_sel;
  slot_t                      rd_slot;
  beat_idx_t                  rd_beat;
  logic                       rd_load;
  logic                       rd_valid_r;
  rdreq_t                     rd_r;
  logic      [BANK_SEL_W-1:0] rd_bank_r;
  logic                       rd_take;
  logic      [     BANKS-1:0] rsp_hit;

  always_comb begin
    probe_rd  = 1'b0;
    probe_sel = '0;
    for (int sel = CTX_PER_PORT - 1; sel >= 0; sel--) begin
      if (probe_valid[sel]) begin
        probe_rd  = 1'b1;
        probe_sel = CTX_SEL_W'(sel);
      end
    end
  end

  assign rd_sel  = window_rd ? active_sel_r : probe_sel;
  assign rd_slot = ctx_req[rd_sel].slot;
  assign rd_beat = window_rd ? window_beat : probe_beat[probe_sel];

  // The request waits here until its bank takes it, and its entry is marked
  // requested on the way in, so the next pick cannot choose the same beat.
  assign rd_load = !rd_valid_r || i_rd_grant;
  assign rd_take = rd_load && (window_rd || probe_rd);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_valid_r <= 1'b0;
    else if (rd_load) rd_valid_r <= window_rd || probe_rd;
    if (rd_take) begin
      rd_r.slot <= rd_slot;
      rd_r.beat <= rd_beat;
      rd_r.tag  <= {rd_sel, i_port_id};
      rd_bank_r <= bank_of(rd_slot, rd_beat);
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd = rd_r;
  assign o_rd_bank = rd_bank_r;

  always_comb begin
    rd_issue    = '0;
    probe_grant = '0;
    if (rd_take) begin
      rd_issue[rd_sel] = 1'b1;
      if (!window_rd) probe_grant[probe_sel] = 1'b1;
    end
  end

  // Responses of this port, at most one per cycle
  always_comb begin
    rsp = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      rsp_hit[bank] = i_rsp_valid[bank] && i_rsp[bank].tag[PORT_W-1:0] == i_port_id;
      if (rsp_hit[bank]) rsp = rsp | i_rsp[bank];
    end
  end

  assign rsp_valid = |rsp_hit;

  // ============================================================================
  // Beat issue and packet arbitration
  // ============================================================================

  logic                   narrow_busy;
  logic [            2:0] pack_emits;
  logic [OUT_COUNT_W-1:0] out_count;
  logic                   credit;
  logic [            2:0] act_size;
  logic [            1:0] quarter_r;
  logic [            1:0] issue_quarter;
  logic [            2:0] issue_fill;
  logic                   issue_emit;
  logic                   data_issue;
  logic                   flush_issue;
  logic                   last_issue;
  logic                   ctrl_issue;
  logic                   arb_ctx;
  logic [  CTX_SEL_W-1:0] arb_sel;
  logic [      ARB_W-1:0] arb_last_r;
  logic [ CTX_PER_PORT:0] arb_request;
  logic [      ARB_W-1:0] arb_winner;
  logic                   arb_any;
  logic [  CTX_SEL_W-1:0] arb_ctx_winner;
  logic                   arb_ctx_any;
  logic                   ctrl_first;
  logic                   ctrl_offer;
  logic                   ctrl_turn;

  // A slot beat of the packet fills 1, 2 or 4 quarters of an output beat,
  // starting after the header's quarter
  assign act_size = size_log2(act_req);
  assign issue_quarter = next_r == '0 ? 2'd1 : quarter_r;
  assign issue_fill = {1'b0, issue_quarter} + (3'd1 << act_size);
  assign issue_emit = issue_fill[2] || last_issue;

  // Credits count the output beats that S1 and the narrowing stages will push
  assign credit = int'(out_count) + int'(pack_emits[0]) + int'(pack_emits[1]) +
      int'(pack_emits[2]) < OUT_DEPTH;

  assign data_issue = active_r && head_valid && credit && (next_r != '0 || !narrow_busy);
  assign flush_issue = active_r && next_r == act_beats && act_flush && credit;
  assign last_issue = flush_issue || (data_issue && next_r == act_beats - 1'b1 && !act_flush);
  assign finish_poisoned = poison_acc_r || (data_issue && head_poison);

  always_comb begin
    finish = '0;
    if (last_issue) finish[active_sel_r] = 1'b1;
  end

  // Round robin over both contexts and the control queue, at packet boundaries.
  // The control packet goes to the lowest port that wants it, and a port that
  // loses it falls back to the pick among its contexts alone.
  always_comb begin
    logic [ARB_W-1:0] candidate;

    for (int sel = 0; sel < CTX_PER_PORT; sel++) begin
      arb_request[sel] = !active_r && ctx_eligible[sel];
    end
    arb_request[CTX_PER_PORT] = !active_r && i_ctrl_valid && credit;

    arb_winner                = '0;
    arb_any                   = 1'b0;
    arb_ctx_winner            = '0;
    arb_ctx_any               = 1'b0;
    ctrl_first                = 1'b0;
    candidate                 = arb_last_r;
    for (int step = 0; step <= CTX_PER_PORT; step++) begin
      candidate = (candidate == ARB_CTRL) ? '0 : candidate + 1'b1;
      if (candidate == ARB_CTRL && !arb_ctx_any) ctrl_first = 1'b1;
      if (arb_request[candidate] && !arb_any) begin
        arb_winner = candidate;
        arb_any    = 1'b1;
      end
      if (arb_request[candidate] && candidate != ARB_CTRL && !arb_ctx_any) begin
        arb_ctx_winner = CTX_SEL_W'(candidate);
        arb_ctx_any    = 1'b1;
      end
    end
  end

  // A control turn that falls while the narrowing stages are busy idles the
  // port until they drain. A context started in its place would take the turn
  // at every boundary after a narrow packet and starve the control queue.
  // The want is the turn that a control packet would have if one were
  // offered, so that it does not follow i_ctrl_valid in the same cycle.
  // inr_egress grants only an offered packet, and with one offered the
  // offer and the turn are the same.
  assign ctrl_offer = !active_r && credit && ctrl_first;
  assign ctrl_turn = arb_any && arb_winner == ARB_CTRL;
  assign o_ctrl_want = ctrl_offer && !narrow_busy;
  assign ctrl_issue = o_ctrl_want && i_ctrl_grant;
  assign arb_ctx = ctrl_turn ? o_ctrl_want && !i_ctrl_grant && arb_ctx_any : arb_any;
  assign arb_sel = ctrl_turn ? arb_ctx_winner : arb_winner[CTX_SEL_W-1:0];

  always_comb begin
    activate = '0;
    if (arb_ctx) activate[arb_sel] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      active_sel_r <= '0;
      next_r       <= '0;
      poison_acc_r <= 1'b0;
      arb_last_r   <= ARB_CTRL;
      quarter_r    <= '0;
    end else begin
      if (data_issue) quarter_r <= issue_fill[1:0];

      if (ctrl_issue) arb_last_r <= ARB_CTRL;
      else if (arb_ctx) arb_last_r <= ARB_W'(arb_sel);

      if (arb_ctx) begin
        active_r     <= 1'b1;
        active_sel_r <= arb_sel;
        next_r       <= '0;
        poison_acc_r <= 1'b0;
      end else begin
        if (data_issue) begin
          next_r       <= next_r + 1'b1;
          poison_acc_r <= poison_acc_r || head_poison;
        end
        if (last_issue) active_r <= 1'b0;
      end
    end
  end

  // ============================================================================
  // Beat window
  // ============================================================================

  logic [BANKS-1:0] evt_active;
  logic [BANKS-1:0] evt_start;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_evt_active
    assign evt_active[bank] = evt_for_ctx[bank][active_sel_r];
    assign evt_start[bank]  = evt_for_ctx[bank][arb_sel];
  end

  inr_egress_window #(
      .WINDOW_BEATS(WINDOW_BEATS),
      .POLL_DELAY  (POLL_DELAY)
  ) u_window (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_active         (active_r),
      .i_slot           (act_req.slot),
      .i_beats          (act_beats),
      .i_known          (act_known),
      .i_next           (BEAT_IDX_W'(next_r)),
      .i_issue          (data_issue),
      .i_start          (arb_ctx),
      .i_start_slot     (ctx_req[arb_sel].slot),
      .i_start_beats    (ctx_beats[arb_sel]),
      .i_start_known    (ctx_known[arb_sel][WINDOW_BEATS-1:0]),
      .i_start_late     (ctx_late[arb_sel]),
      .i_start_kind     (ctx_req[arb_sel].kind),
      .i_start_evt_valid(evt_start),
      .i_evt_valid      (evt_active),
      .i_evt            (i_evt),
      .o_rd_valid       (window_rd),
      .o_rd_beat        (window_beat),
      .i_rd_take        (rd_take),
      .i_rsp_valid      (rsp_valid && rsp_sel == active_sel_r),
      .i_rsp_beat       (rsp.beat),
      .i_rsp_poison     (rsp.poison),
      .i_rsp_final      (rsp_final),
      .i_rsp_hit        (rsp_hit),
      .i_bank_rsp       (i_rsp),
      .o_head_valid     (head_valid),
      .o_head_poison    (head_poison),
      .o_head_data      (head_data)
  );

  // ============================================================================
  // Beat select, narrowing and packing
  // ============================================================================

  logic      out_push;
  out_beat_t out_beat;

  inr_egress_pack u_pack (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_data_issue (data_issue),
      .i_flush_issue(flush_issue),
      .i_last_issue (last_issue),
      .i_ctrl_issue (ctrl_issue),
      .i_first      (next_r == '0),
      .i_emit       (issue_emit),
      .i_quarter    (issue_quarter),
      .i_sel        (active_sel_r),
      .i_head_poison(head_poison),
      .i_stale      (act_stale),
      .i_data       (head_data),
      .i_elem_count (act_req.elem_count),
      .i_dtype      (act_req.dtype),
      .i_size       (act_size),
      .i_hdr        (act_hdr),
      .i_tuser      (tuser_of(act_req.multicast, act_req.dest)),
      .i_ctrl       (i_ctrl),
      .o_narrow_busy(narrow_busy),
      .o_emits      (pack_emits),
      .o_valid      (out_push),
      .o_beat       (out_beat)
  );

  // ============================================================================
  // Output queue
  // ============================================================================

  out_beat_t out_head;

  /* verilator lint_off PINCONNECTEMPTY */
  inr_shift_queue #(
      .DEPTH(OUT_DEPTH),
      .T    (out_beat_t)
  ) u_out_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(),
      .i_data (out_beat),
      .o_valid(o_tvalid),
      .i_ready(i_tready),
      .o_data (out_head),
      .o_count(out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_tdata = out_head.tdata;
  assign o_tlast = out_head.tlast;
  assign o_tuser = out_head.tuser;

  // TKEEP is queued as the index of the last byte
  assign o_tkeep[0] = 1'b1;
  for (genvar byte_index = 1; byte_index < AXIS_KEEP_W; byte_index++) begin : g_keep
    assign o_tkeep[byte_index] = KEEP_IDX_W'(byte_index) <= out_head.last_byte;
  end

  // Send-done on the last beat
  always_comb begin
    sent = '0;
    if (o_tvalid && i_tready && out_head.send_last) sent[out_head.send_sel] = 1'b1;
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid && !i_rd_grant |=> o_rd_valid && $stable(
      o_rd
  ));

  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rsp_hit));

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {data_issue, flush_issue, ctrl_issue}
  ));

  a_active_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r |-> ctx_state[active_sel_r] == CTX_ACTIVE);

  a_ctrl_grant_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_grant |-> o_ctrl_want);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_grant |-> o_rd_valid);

  a_sent_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && out_head.send_last |-> o_tlast);

  a_ctrl_one_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_issue |-> !active_r);

  a_ctrl_offer_is_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_valid |-> ctrl_offer == ctrl_turn);

  a_ctrl_behind_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctrl_want |-> !narrow_busy);

  // A context starts ahead of a waiting control packet only in its own turn
  // or after the port lost the control packet to a lower port
  a_ctrl_turn_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arb_ctx && i_ctrl_valid && credit |->
      arb_last_r == ARB_CTRL || ARB_W'(arb_sel) > arb_last_r || (o_ctrl_want && !i_ctrl_grant));
`endif

endmodule
