// ==============================================================================
// inr_egress_port.sv : one egress port with its two send contexts
// ==============================================================================

module inr_egress_port
  import inr_pkg::*;
  import inr_egress_pkg::*;
#(
    parameter int PORT_ID      = 0,
    parameter int WINDOW_BEATS = 8,
    parameter int POLL_DELAY   = 16
) (
    input logic i_clk,
    input logic i_rst_n,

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

  localparam int ENTRY_W = $clog2(WINDOW_BEATS);
  localparam int UPPER_W = BEAT_COUNT_W - ENTRY_W;
  localparam int OUT_DEPTH = 4;
  localparam int QUARTERS = 4;
  localparam int QUARTER_W = AXIS_DATA_W / QUARTERS;
  localparam int PAYLOAD_W = ELEM_COUNT_W + 2;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int POLL_W = $clog2(POLL_DELAY + 1);
  localparam int ARB_W = 2;
  localparam logic [ARB_W-1:0] ARB_CTRL = ARB_W'(CTX_PER_PORT);

  if (WINDOW_BEATS != 2 ** ENTRY_W || WINDOW_BEATS < BANKS || WINDOW_BEATS > BEATS_PER_SLOT)
  begin : g_window_check
    $error("inr_egress_port: WINDOW_BEATS must be a power of two from BANKS to BEATS_PER_SLOT");
  end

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
    // partial. So a resend takes no events and the read-back stored bit
    // decides.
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
  logic                           poll_mode;
  logic                           poll_ready;
  flags_t                         act_hdr_flags;
  wire_hdr_t                      act_hdr;
  logic      [  BEAT_COUNT_W-1:0] next_r;
  logic      [       ENTRY_W-1:0] head;
  logic      [        POLL_W-1:0] backoff_r;
  logic                           poison_acc_r;
  logic                           act_stale;

  assign act_req = ctx_req[active_sel_r];
  assign act_beats = ctx_beats[active_sel_r];
  assign act_flush = ctx_flush[active_sel_r];
  assign act_known = ctx_known[active_sel_r];
  assign head = next_r[ENTRY_W-1:0];

  // A stale resend ends with discard through the last beat's poison bit only,
  // so its send-done is not poisoned
  assign act_stale = o_ctx_stale[active_sel_r];

  // Sends bound late and replays read every beat without waiting for an event
  assign poll_mode = ctx_late[active_sel_r] || act_req.kind == SEND_REPLAY ||
      act_req.kind == SEND_RESEND;
  assign poll_ready = poll_mode && backoff_r == '0;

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
  // Beat window
  // ============================================================================

  // Entry e holds the beat of the window [next, next + WINDOW_BEATS) whose
  // low bits equal e
  entry_state_e                    entry_state_r    [WINDOW_BEATS];
  logic                            entry_poison_r   [WINDOW_BEATS];
  logic         [BEAT_COUNT_W-1:0] entry_beat       [WINDOW_BEATS];
  logic         [     UPPER_W-1:0] entry_upper_r    [WINDOW_BEATS];
  logic         [WINDOW_BEATS-1:0] entry_in_range_r;
  logic         [WINDOW_BEATS-1:0] entry_known;
  logic         [WINDOW_BEATS-1:0] entry_candidate;
  logic         [WINDOW_BEATS-1:0] evt_write;
  logic         [WINDOW_BEATS-1:0] rsp_write;
  logic         [       BANKS-1:0] evt_window;
  logic         [     ENTRY_W-1:0] evt_entry        [       BANKS];
  logic                            rsp_window;
  logic         [     ENTRY_W-1:0] rsp_entry;

  // Each entry keeps the upper bits of its beat, which step by one window
  // when the entry is consumed, so no adder sits in front of the read pick.
  for (genvar entry = 0; entry < WINDOW_BEATS; entry++) begin : g_entry_map
    assign entry_beat[entry] = {entry_upper_r[entry], ENTRY_W'(entry)};
    assign entry_known[entry] = act_known[entry_beat[entry][BEAT_IDX_W-1:0]];
    assign entry_candidate[entry] = active_r && entry_state_r[entry] == ENTRY_EMPTY &&
        entry_in_range_r[entry] && (entry_known[entry] || poll_ready);
  end

  // Events and responses that land in the window
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_evt_window
    assign evt_entry[bank] = i_evt[bank].beat[ENTRY_W-1:0];
    assign evt_window[bank] = active_r && evt_for_ctx[bank][active_sel_r] &&
        entry_beat[evt_entry[bank]] == BEAT_COUNT_W'(i_evt[bank].beat) &&
        entry_in_range_r[evt_entry[bank]] && entry_state_r[evt_entry[bank]] != ENTRY_VALID;
  end

  assign rsp_entry = rsp.beat[ENTRY_W-1:0];
  assign rsp_window = rsp_valid && active_r && rsp_sel == active_sel_r &&
      entry_beat[rsp_entry] == BEAT_COUNT_W'(rsp.beat) &&
      entry_state_r[rsp_entry] == ENTRY_REQUESTED;

  always_comb begin
    evt_write = '0;
    rsp_write = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (evt_window[bank]) evt_write[evt_entry[bank]] = 1'b1;
    end
    if (rsp_window) rsp_write[rsp_entry] = 1'b1;
  end

  // ============================================================================
  // Read-back requests
  // ============================================================================

  logic                         data_rd;
  logic      [     ENTRY_W-1:0] data_entry;
  logic      [WINDOW_BEATS-1:0] data_pick;
  logic      [     UPPER_W-1:0] data_upper;
  logic                         probe_rd;
  logic      [   CTX_SEL_W-1:0] probe_sel;
  logic      [   CTX_SEL_W-1:0] rd_sel;
  slot_t                        rd_slot;
  beat_idx_t                    rd_beat;
  logic                         rd_load;
  logic                         rd_take;
  logic                         rd_valid_r;
  rdreq_t                       rd_r;
  logic      [  BANK_SEL_W-1:0] rd_bank_r;

  // Lowest beat of the window first: entries at or above the head, then the
  // ones that wrapped
  always_comb begin
    logic [WINDOW_BEATS-1:0] above;
    logic [WINDOW_BEATS-1:0] pool;

    for (int entry = 0; entry < WINDOW_BEATS; entry++) begin
      above[entry] = entry_candidate[entry] && ENTRY_W'(entry) >= head;
    end
    pool = (above != '0) ? above : entry_candidate;

    data_pick = '0;
    for (int entry = WINDOW_BEATS - 1; entry >= 0; entry--) begin
      if (pool[entry]) data_pick = WINDOW_BEATS'(1) << entry;
    end
  end

  assign data_rd = |entry_candidate;

  always_comb begin
    data_entry = '0;
    data_upper = '0;
    for (int entry = 0; entry < WINDOW_BEATS; entry++) begin
      if (data_pick[entry]) begin
        data_entry = data_entry | ENTRY_W'(entry);
        data_upper = data_upper | entry_upper_r[entry];
      end
    end
  end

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

  assign rd_sel  = data_rd ? active_sel_r : probe_sel;
  assign rd_slot = ctx_req[rd_sel].slot;
  assign rd_beat = data_rd ? BEAT_IDX_W'({data_upper, data_entry}) : probe_beat[probe_sel];

  // The request waits here until its bank takes it, and its entry is marked
  // requested on the way in, so the next pick cannot choose the same beat.
  assign rd_load = !rd_valid_r || i_rd_grant;
  assign rd_take = rd_load && (data_rd || probe_rd);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_valid_r <= 1'b0;
    else if (rd_load) rd_valid_r <= data_rd || probe_rd;
    if (rd_take) begin
      rd_r.slot <= rd_slot;
      rd_r.beat <= rd_beat;
      rd_r.tag  <= {rd_sel, PORT_W'(PORT_ID)};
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
      if (!data_rd) probe_grant[probe_sel] = 1'b1;
    end
  end

  // Responses of this port, at most one per cycle
  logic [BANKS-1:0] rsp_hit;

  always_comb begin
    rsp = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      rsp_hit[bank] = i_rsp_valid[bank] && i_rsp[bank].tag[PORT_W-1:0] == PORT_W'(PORT_ID);
      if (rsp_hit[bank]) rsp = rsp | i_rsp[bank];
    end
  end

  assign rsp_valid = |rsp_hit;

  // ============================================================================
  // Beat issue and packet arbitration
  // ============================================================================

  logic                     s1_valid_r;
  token_e                   s1_token_r;
  logic   [  CTX_SEL_W-1:0] s1_sel_r;
  logic                     s1_last_r;
  logic                     s1_poison_r;
  logic                     s1_narrow_r;
  logic                     s1_emit_r;
  logic   [            1:0] s1_quarter_r;
  lanes_t                   s1_data_r;
  logic   [            1:0] narrow_valid_r;
  logic                     narrow_busy;
  logic   [            1:0] narrow_emits;
  logic   [OUT_COUNT_W-1:0] out_count;
  logic                     credit;
  logic   [            2:0] act_size;
  logic                     act_narrow;
  logic   [            1:0] quarter_r;
  logic   [            1:0] issue_quarter;
  logic   [            2:0] issue_fill;
  logic                     issue_emit;
  logic                     data_issue;
  logic                     flush_issue;
  logic                     last_issue;
  logic                     ctrl_issue;
  logic                     arb_ctx;
  logic   [  CTX_SEL_W-1:0] arb_sel;
  logic   [      ARB_W-1:0] arb_last_r;
  logic   [ CTX_PER_PORT:0] arb_request;
  logic   [      ARB_W-1:0] arb_winner;
  logic                     arb_any;
  logic   [  CTX_SEL_W-1:0] arb_ctx_winner;
  logic                     arb_ctx_any;

  // A slot beat of the packet fills 1, 2 or 4 quarters of an output beat,
  // starting after the header's quarter
  assign act_size = size_log2(act_req);
  assign act_narrow = act_size != 3'd2;
  assign issue_quarter = next_r == '0 ? 2'd1 : quarter_r;
  assign issue_fill = {1'b0, issue_quarter} + (3'd1 << act_size);
  assign issue_emit = issue_fill[2] || last_issue;

  // Narrow beats reach the output three cycles after issue and wide ones one
  // cycle after, so a new packet or control beat waits until the narrowing
  // stages can no longer overtake it
  assign narrow_busy = (s1_valid_r && s1_narrow_r) || narrow_valid_r[0];

  // Credits count the output beats that S1 and the narrowing stages will push
  assign credit = int'(out_count) + int'(s1_valid_r && s1_emit_r) + int'(narrow_emits[0]) +
      int'(narrow_emits[1]) < OUT_DEPTH;

  assign data_issue = active_r && entry_in_range_r[head] && entry_state_r[head] == ENTRY_VALID &&
      credit && (next_r != '0 || !narrow_busy);
  assign flush_issue = active_r && next_r == act_beats && act_flush && credit;
  assign last_issue = flush_issue || (data_issue && next_r == act_beats - 1'b1 && !act_flush);
  assign finish_poisoned = poison_acc_r || (data_issue && entry_poison_r[head]);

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
    arb_request[CTX_PER_PORT] = !active_r && i_ctrl_valid && credit && !narrow_busy;

    arb_winner                = '0;
    arb_any                   = 1'b0;
    arb_ctx_winner            = '0;
    arb_ctx_any               = 1'b0;
    candidate                 = arb_last_r;
    for (int step = 0; step <= CTX_PER_PORT; step++) begin
      candidate = (candidate == ARB_CTRL) ? '0 : candidate + 1'b1;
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

  assign o_ctrl_want = arb_any && arb_winner == ARB_CTRL;
  assign ctrl_issue = o_ctrl_want && i_ctrl_grant;
  assign arb_ctx = o_ctrl_want ? !i_ctrl_grant && arb_ctx_any : arb_any;
  assign arb_sel = o_ctrl_want ? arb_ctx_winner : arb_winner[CTX_SEL_W-1:0];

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
      backoff_r    <= '0;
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
          poison_acc_r <= poison_acc_r || entry_poison_r[head];
        end
        if (last_issue) active_r <= 1'b0;
      end

      if (arb_ctx) backoff_r <= '0;
      else if (rsp_window && !rsp_final) backoff_r <= POLL_W'(POLL_DELAY);
      else if (backoff_r != '0) backoff_r <= backoff_r - 1'b1;
    end
  end

  // ============================================================================
  // Window entries
  // ============================================================================

  for (genvar entry = 0; entry < WINDOW_BEATS; entry++) begin : g_entry
    logic [       BANKS-1:0] evt_hit;
    logic                    evt_poison;
    logic [BEAT_COUNT_W-1:0] next_beat;

    assign next_beat = {entry_upper_r[entry] + 1'b1, ENTRY_W'(entry)};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        entry_upper_r[entry]    <= '0;
        entry_in_range_r[entry] <= 1'b0;
      end else if (arb_ctx) begin
        entry_upper_r[entry]    <= '0;
        entry_in_range_r[entry] <= BEAT_COUNT_W'(entry) < ctx_beats[arb_sel];
      end else if (data_issue && head == ENTRY_W'(entry)) begin
        entry_upper_r[entry]    <= entry_upper_r[entry] + 1'b1;
        entry_in_range_r[entry] <= next_beat < act_beats;
      end
    end

    always_comb begin
      evt_poison = 1'b0;
      for (int bank = 0; bank < BANKS; bank++) begin
        evt_hit[bank] = evt_window[bank] && evt_entry[bank] == ENTRY_W'(entry);
        if (evt_hit[bank]) begin
          evt_poison = evt_poison | i_evt[bank].poison;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        entry_state_r[entry] <= ENTRY_EMPTY;
      end else if (arb_ctx) begin
        entry_state_r[entry] <= ENTRY_EMPTY;
      end else if (evt_write[entry]) begin
        entry_state_r[entry] <= ENTRY_VALID;
      end else if (rsp_write[entry]) begin
        entry_state_r[entry] <= rsp_final ? ENTRY_VALID : ENTRY_EMPTY;
      end else if (data_issue && head == ENTRY_W'(entry)) begin
        entry_state_r[entry] <= ENTRY_EMPTY;
      end else if (rd_take && data_pick[entry]) begin
        entry_state_r[entry] <= ENTRY_REQUESTED;
      end
    end

    always_ff @(posedge i_clk) begin
      if (evt_write[entry]) entry_poison_r[entry] <= evt_poison;
      else if (rsp_write[entry]) entry_poison_r[entry] <= rsp.poison;
    end
  end

  // ============================================================================
  // Window data
  // ============================================================================

  // The data of an entry are kept at a place that takes the upper entry bits
  // and, as its low bits, the bank of the beat. Every beat of one place then
  // comes from one bank, as an event or a read-back response, so a place
  // needs no select among the banks. The data are one flop vector, because
  // several banks write in one cycle and a RAM could not take it.
  lanes_t [WINDOW_BEATS-1:0] place_data_r;
  logic   [  BANK_SEL_W-1:0] head_bank;
  logic   [     ENTRY_W-1:0] head_place;

  assign head_bank  = bank_of(act_req.slot, BEAT_IDX_W'(next_r));
  assign head_place = ENTRY_W'(head >> BANK_SEL_W << BANK_SEL_W) | ENTRY_W'(head_bank);

  for (genvar place = 0; place < WINDOW_BEATS; place++) begin : g_place
    localparam int Bank = place % BANKS;
    localparam int Upper = place / BANKS;

    logic evt_place;
    logic rsp_place;
    logic rsp_take;
    logic hold;

    assign evt_place = evt_window[Bank] && (evt_entry[Bank] >> BANK_SEL_W) == ENTRY_W'(Upper);
    assign rsp_place = rsp_window && rsp_hit[Bank] && (rsp_entry >> BANK_SEL_W) == ENTRY_W'(Upper);
    assign rsp_take  = rsp_place && !evt_place;
    assign hold      = !evt_place && !rsp_place;

    // One-hot AND-OR with the hold term, not a flop enable, because the
    // library has no enable flop and an enable costs two cells a bit
    always_ff @(posedge i_clk) begin
      place_data_r[place] <= {LANES * LANE_W{evt_place}} & i_evt[Bank].data |
          {LANES * LANE_W{rsp_take}} & i_rsp[Bank].data |
          {LANES * LANE_W{hold}} & place_data_r[place];
    end
  end

  // ============================================================================
  // S1: beat select
  // ============================================================================

  wire_hdr_t                     pkt_hdr_r;
  logic      [EGRESS_USER_W-1:0] pkt_tuser_r;
  logic      [   KEEP_IDX_W-1:0] pkt_last_byte_r;
  dtype_e                        pkt_dtype_r;
  logic      [              2:0] pkt_size_r;
  logic      [   KEEP_IDX_W-1:0] act_last_byte;
  logic      [    PAYLOAD_W-1:0] act_bytes;
  logic                          pkt_start;
  logic                          pkt_keep;

  // Last byte of the packet within its last beat, (32 + n * size - 1) mod 128
  assign act_bytes = PAYLOAD_W'(act_req.elem_count) << act_size;
  assign act_last_byte = KEEP_IDX_W'(act_bytes + (HDR_BYTES - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= data_issue || flush_issue || ctrl_issue;
  end

  // The item fields are read only with s1_valid_r, so they load in every cycle
  always_ff @(posedge i_clk) begin
    s1_last_r    <= last_issue || ctrl_issue;
    s1_poison_r  <= (data_issue && entry_poison_r[head]) || (last_issue && act_stale);
    s1_narrow_r  <= !ctrl_issue && act_narrow;
    s1_emit_r    <= !data_issue || issue_emit;
    s1_quarter_r <= issue_quarter;
    s1_sel_r     <= active_sel_r;
    if (ctrl_issue) s1_token_r <= TOKEN_CTRL;
    else if (flush_issue) s1_token_r <= TOKEN_FLUSH;
    else if (next_r == '0) s1_token_r <= TOKEN_FIRST;
    else s1_token_r <= TOKEN_MID;
  end

  // Packet fields, held for the whole packet
  assign pkt_start = data_issue && next_r == '0;
  assign pkt_keep  = !ctrl_issue && !pkt_start;

  always_ff @(posedge i_clk) begin
    pkt_hdr_r <= {$bits(
        wire_hdr_t
    ) {ctrl_issue}} & i_ctrl.hdr | {$bits(
        wire_hdr_t
    ) {pkt_start}} & act_hdr | {$bits(
        wire_hdr_t
    ) {pkt_keep}} & pkt_hdr_r;
    pkt_tuser_r <= {EGRESS_USER_W{ctrl_issue}} & i_ctrl.tuser |
        {EGRESS_USER_W{pkt_start}} & tuser_of(
        act_req.multicast, act_req.dest
    ) | {EGRESS_USER_W{pkt_keep}} & pkt_tuser_r;
    if (pkt_start) begin
      pkt_last_byte_r <= act_last_byte;
      pkt_dtype_r     <= act_req.dtype;
      pkt_size_r      <= act_size;
    end
  end

  // The beat data are read only in the cycle after a data issue, so they load
  // in every cycle, without the two cells a bit of an enable
  always_ff @(posedge i_clk) begin
    s1_data_r <= place_data_r[head_place];
  end

  // ============================================================================
  // Narrowing
  // ============================================================================

  // Downward packets of the 16-bit and 8-bit types take two more stages. The
  // final beats bring the narrowing flags of a root multicast with them, so
  // the flags raised here are not used.
  typedef struct packed {
    token_e               token;
    logic                 last;
    logic                 poison;
    logic                 emit;
    logic [1:0]           quarter;
    logic [CTX_SEL_W-1:0] sel;
  } item_t;

  item_t  [1:0] narrow_item_r;
  lanes_t       narrow_data;
  logic         narrow_out_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  inr_alu_narrow u_narrow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s1_valid_r && s1_narrow_r),
      .i_dtype(pkt_dtype_r),
      .i_data (s1_data_r),
      .i_lanes('1),
      .o_valid(narrow_out_valid),
      .o_data (narrow_data),
      .o_flags()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) narrow_valid_r <= '0;
    else narrow_valid_r <= {narrow_valid_r[0], s1_valid_r && s1_narrow_r};
    narrow_item_r[0] <= '{s1_token_r, s1_last_r, s1_poison_r, s1_emit_r, s1_quarter_r, s1_sel_r};
    narrow_item_r[1] <= narrow_item_r[0];
  end

  for (genvar stage = 0; stage < 2; stage++) begin : g_narrow_emit
    assign narrow_emits[stage] = narrow_valid_r[stage] && narrow_item_r[stage].emit;
  end

  // ============================================================================
  // Packing
  // ============================================================================

  // Each item places its slot beat at its quarter, after the quarters already
  // held, and an item that completes an output beat pushes it. Quarters past
  // the output beat are held for the next one.
  item_t                                      pack_item;
  logic                                       pack_valid;
  logic                                       pack_narrow;
  logic      [            2:0]                pack_span;
  logic      [AXIS_DATA_W-1:0]                chunk;
  logic      [ 2*QUARTERS-1:0][QUARTER_W-1:0] window;
  logic      [   QUARTERS-1:0][QUARTER_W-1:0] base;
  logic      [   QUARTERS-1:0][QUARTER_W-1:0] hold_r;
  logic                                       hold_load;
  logic                                       hold_upper;
  logic                                       hold_lower;
  logic                                       discard_r;
  logic                                       discard;
  out_beat_t                                  out_beat;

  assign pack_narrow = narrow_valid_r[1];
  assign pack_valid = (s1_valid_r && !s1_narrow_r) || pack_narrow;
  assign pack_item = pack_narrow ? narrow_item_r[1] : '{
          s1_token_r,
          s1_last_r,
          s1_poison_r,
          s1_emit_r,
          s1_quarter_r,
          s1_sel_r
      };

  always_comb begin
    chunk = s1_data_r;
    if (pack_narrow) begin
      chunk = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (pkt_size_r == 3'd1) chunk[16*lane+:16] = narrow_data[lane][15:0];
        else chunk[8*lane+:8] = narrow_data[lane][7:0];
      end
    end
  end

  always_comb begin
    unique case (pack_item.token)
      TOKEN_FIRST, TOKEN_MID: pack_span = pack_narrow ? 3'd1 << pkt_size_r : 3'd4;
      default:                pack_span = '0;
    endcase
  end

  assign base = pack_item.token == TOKEN_FIRST ? (AXIS_DATA_W)'(pkt_hdr_r) : hold_r;

  always_comb begin
    window = '0;
    for (int quarter = 0; quarter < 2 * QUARTERS; quarter++) begin
      for (int start = 0; start < QUARTERS; start++) begin
        if (pack_item.quarter == 2'(start)) begin
          if (quarter < start) window[quarter] = base[quarter];
          else if (quarter - start < int'(pack_span))
            window[quarter] = chunk[QUARTER_W*(quarter-start)+:QUARTER_W];
        end
      end
    end
  end

  assign hold_load  = pack_valid && pack_item.token inside {TOKEN_FIRST, TOKEN_MID};
  assign hold_upper = hold_load && pack_item.emit;
  assign hold_lower = hold_load && !pack_item.emit;

  always_ff @(posedge i_clk) begin
    hold_r <= {AXIS_DATA_W{hold_upper}} & window[2*QUARTERS-1:QUARTERS] |
        {AXIS_DATA_W{hold_lower}} & window[QUARTERS-1:0] |
        {AXIS_DATA_W{!hold_load}} & hold_r;
  end

  assign discard = pack_item.poison || (pack_item.token != TOKEN_FIRST && discard_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) discard_r <= 1'b0;
    else if (pack_valid) discard_r <= discard;
  end

  always_comb begin
    out_beat           = '0;
    out_beat.tdata     = window[QUARTERS-1:0];
    out_beat.tlast     = pack_item.last;
    out_beat.last_byte = pack_item.last ? pkt_last_byte_r : '1;
    out_beat.tuser     = pkt_tuser_r;
    if (pack_item.token == TOKEN_CTRL) begin
      out_beat.tdata = (AXIS_DATA_W)'(pkt_hdr_r);
      out_beat.last_byte = KEEP_IDX_W'(HDR_BYTES - 1);
    end
    if (pack_item.last && pack_item.token != TOKEN_CTRL) begin
      out_beat.tuser[TUSER_DISCARD_BIT] = discard;
      out_beat.send_last                = 1'b1;
      out_beat.send_sel                 = pack_item.sel;
    end
  end

  // ============================================================================
  // Output queue
  // ============================================================================

  // Entry 0 is the head, and a pop moves every entry down by one. Each entry
  // takes the one above it, the new beat or its own value through a one-hot
  // AND-OR, so the queue needs neither an enable nor a read select.
  out_beat_t [  OUT_DEPTH-1:0] out_entry_r;
  logic      [OUT_COUNT_W-1:0] out_count_r;
  logic                        out_push;
  logic                        out_pop;
  logic                        out_ready;
  out_beat_t                   out_head;

  assign out_push  = pack_valid && pack_item.emit;
  assign out_pop   = o_tvalid && i_tready;
  assign out_ready = out_count_r != OUT_COUNT_W'(OUT_DEPTH);
  assign out_count = out_count_r;
  assign out_head  = out_entry_r[0];
  assign o_tvalid  = out_count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_count_r <= '0;
    else out_count_r <= out_count_r + OUT_COUNT_W'(out_push) - OUT_COUNT_W'(out_pop);
  end

  for (genvar entry = 0; entry < OUT_DEPTH; entry++) begin : g_out_entry
    logic      shift;
    logic      load;
    logic      keep;
    out_beat_t above;

    if (entry < OUT_DEPTH - 1) begin : g_above
      assign shift = out_pop && OUT_COUNT_W'(entry + 1) < out_count_r;
      assign above = out_entry_r[entry+1];
    end else begin : g_top
      assign shift = 1'b0;
      assign above = '0;
    end

    assign load = out_push && OUT_COUNT_W'(entry) == out_count_r - OUT_COUNT_W'(out_pop);
    assign keep = !shift && !load;

    always_ff @(posedge i_clk) begin
      out_entry_r[entry] <= {$bits(out_beat_t) {shift}} & above |
          {$bits(out_beat_t) {load}} & out_beat | {$bits(out_beat_t) {keep}} & out_entry_r[entry];
    end
  end

  assign o_tdata = out_head.tdata;
  assign o_tlast = out_head.tlast;
  assign o_tuser = out_head.tuser;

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
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_ready);

  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(out_count_r) <= OUT_DEPTH);

  for (genvar entry = 0; entry < OUT_DEPTH; entry++) begin : g_out_check
    a_out_one_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(g_out_entry[entry].shift && g_out_entry[entry].load));
  end

  a_pkt_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ctrl_issue && pkt_start));

  a_pack_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(s1_valid_r && !s1_narrow_r && narrow_valid_r[1]));

  a_narrow_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) narrow_valid_r[1] == narrow_out_valid);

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

  // Each bank must deliver only the beats that it holds, or a beat would
  // land at the place of another entry
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_check
    a_evt_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_window[bank] |-> bank_of(
        act_req.slot, i_evt[bank].beat
    ) == BANK_SEL_W'(bank));

    a_rsp_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rsp_window && rsp_hit[bank] |-> bank_of(
        act_req.slot, rsp.beat
    ) == BANK_SEL_W'(bank));
  end

  a_window_events_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      evt_window
  ) == $countones(
      evt_write
  ));

  a_tvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable(
      out_head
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
`endif

endmodule
