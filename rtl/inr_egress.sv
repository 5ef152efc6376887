// ==============================================================================
// inr_egress.sv : send contexts, read-back and the four egress ports
// ==============================================================================

module inr_egress
  import inr_pkg::*;
  import inr_egress_pkg::*;
#(
    parameter int WINDOW_BEATS    = 8,
    parameter int POLL_DELAY      = 16,
    parameter int DROP_RESERVE    = EVENT_FLIGHT,
    parameter int PENDING_RETRIES = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Event pipeline
    input  logic                                    i_send_valid,
    input  send_req_t                               i_send,
    input  logic                                    i_ctrl_valid,
    input  ctrl_pkt_t                               i_ctrl,
    output logic       [$clog2(CTRL_QUEUE_DEPTH):0] o_ctrl_free,
    output logic                                    o_done_valid,
    input  logic                                    i_done_ready,
    output send_done_t                              o_done,

    // Banks
    input  logic       [BANKS-1:0] i_final_valid,
    input  final_evt_t [BANKS-1:0] i_final,
    output logic       [BANKS-1:0] o_rd_valid,
    input  logic       [BANKS-1:0] i_rd_ready,
    output rdreq_t     [BANKS-1:0] o_rd,
    input  logic       [BANKS-1:0] i_rsp_valid,
    input  rdrsp_t     [BANKS-1:0] i_rsp,

    // Egress AXI4-Stream
    output logic [PORTS-1:0]                    o_tvalid,
    input  logic [PORTS-1:0]                    i_tready,
    output logic [PORTS-1:0][  AXIS_DATA_W-1:0] o_tdata,
    output logic [PORTS-1:0][  AXIS_KEEP_W-1:0] o_tkeep,
    output logic [PORTS-1:0]                    o_tlast,
    output logic [PORTS-1:0][EGRESS_USER_W-1:0] o_tuser,

    output egress_count_t o_count
);

  localparam int PENDING_DEPTH = SLOTS + PENDING_RETRIES;
  localparam int CTRL_COUNT_W = $clog2(CTRL_QUEUE_DEPTH) + 1;
  localparam int DONE_COUNT_W = $clog2(SEND_DONE_DEPTH + 1);
  localparam int PENDING_COUNT_W = $clog2(PENDING_DEPTH + 1);
  localparam int RETRY_COUNT_W = $clog2(PENDING_RETRIES + 1);
  localparam int BUSY_W = $clog2(SEND_CONTEXTS + 1);
  localparam int BIND_LIMIT = SEND_DONE_DEPTH - DROP_RESERVE;

  // Sends that can still arrive once a send-done waits
  localparam int LATE_SENDS = EVENT_FLIGHT;

  // Context view, indexed by context id = sel * PORTS + port
  logic       [  SEND_CONTEXTS-1:0] ctx_free;
  logic       [  SEND_CONTEXTS-1:0] ctx_busy;
  logic       [  SEND_CONTEXTS-1:0] ctx_open;
  slot_t      [  SEND_CONTEXTS-1:0] ctx_slot;
  gen_t       [  SEND_CONTEXTS-1:0] ctx_gen;
  logic       [  SEND_CONTEXTS-1:0] ctx_stale;
  logic       [  SEND_CONTEXTS-1:0] ctx_done_req;
  send_done_t [  SEND_CONTEXTS-1:0] ctx_done;
  logic       [  SEND_CONTEXTS-1:0] ctx_done_ack;
  logic       [  SEND_CONTEXTS-1:0] bind_valid;
  logic       [  SEND_CONTEXTS-1:0] crc_valid;
  logic       [   DONE_COUNT_W-1:0] done_count;

  // ============================================================================
  // Send intake
  // ============================================================================

  logic                             head_valid;
  send_req_t                        head;
  logic                             head_bind;
  logic                             send_bind;
  logic                             send_drop;
  logic                             send_push;
  logic                             retry_kind;
  logic                             room_r;
  logic       [  SEND_CONTEXTS-1:0] bind_free;
  logic       [     SEND_CTX_W-1:0] bind_ctx;
  logic                             bind_any;
  send_req_t                        bind_req;
  logic       [PENDING_COUNT_W-1:0] pending_count;
  logic       [  RETRY_COUNT_W-1:0] pending_retries;
  logic                             pending_retries_full;
  logic       [         BUSY_W-1:0] busy_count;

  always_comb begin
    busy_count = '0;
    for (int ctx = 0; ctx < SEND_CONTEXTS; ctx++) busy_count = busy_count + BUSY_W'(ctx_busy[ctx]);
  end

  // Every busy context keeps one done entry, DROP_RESERVE entries are kept
  // for drops, and one more covers a bind made while the room flag is a
  // cycle old. The pipeline grants no sending event while a send-done waits,
  // so at most LATE_SENDS requests arrive in that time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) room_r <= 1'b1;
    else room_r <= int'(done_count) + int'(busy_count) + 2 <= BIND_LIMIT;
  end

  assign bind_free = room_r ? ctx_free : '0;

  always_comb begin
    bind_ctx = '0;
    bind_any = 1'b0;
    for (int ctx = SEND_CONTEXTS - 1; ctx >= 0; ctx--) begin
      if (bind_free[ctx]) begin
        bind_ctx = SEND_CTX_W'(ctx);
        bind_any = 1'b1;
      end
    end
  end

  // The pending head is older, so it binds first. In the cycle after a head
  // binds the next is still being fetched, so a new send may bind ahead of
  // it. No order is lost, because a send that must follow another is
  // requested only after that one has left. A replay or resend that
  // finds no context is checked against the registered count, so a retry
  // leaving the queue in the same cycle does not make room for it yet.
  assign retry_kind = is_retry(i_send.kind);
  assign head_bind  = head_valid && bind_any;
  assign send_bind  = i_send_valid && bind_any && !head_bind;
  assign send_drop  = i_send_valid && !send_bind && retry_kind && pending_retries_full;
  assign send_push  = i_send_valid && !send_bind && !send_drop;
  assign bind_req   = head_bind ? head : i_send;

  always_comb begin
    bind_valid = '0;
    if (head_bind || send_bind) bind_valid[bind_ctx] = 1'b1;
  end

  // Events of the bind cycle itself have no context to match yet. Both
  // candidates are checked, so the pick only selects at the end.
  logic   [BEATS_PER_SLOT-1:0] head_known;
  flags_t                      head_flags;
  logic   [BEATS_PER_SLOT-1:0] send_known;
  flags_t                      send_flags;
  logic   [BEATS_PER_SLOT-1:0] bind_known;
  flags_t                      bind_flags;
  logic   [         BANKS-1:0] head_hit;
  logic   [         BANKS-1:0] send_hit;
  logic   [         BANKS-1:0] bind_hit;
  logic                        bind_resend;

  // Final beat of the request's operation inside its element count. The
  // function reads only the identifying fields of both records.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic beat_of(input final_evt_t event_in, input send_req_t request);
    return event_in.slot == request.slot && event_in.gen == request.gen &&
        ELEM_COUNT_W'({event_in.beat, LANE_IDX_W'(0)}) < request.elem_count;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    head_known = '0;
    head_flags = '0;
    send_known = '0;
    send_flags = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      head_hit[bank] = i_final_valid[bank] && beat_of(i_final[bank], head);
      send_hit[bank] = i_final_valid[bank] && beat_of(i_final[bank], i_send);
      if (head_hit[bank]) begin
        head_known[i_final[bank].beat] = 1'b1;
        head_flags = head_flags | i_final[bank].flags;
      end
      if (send_hit[bank]) begin
        send_known[i_final[bank].beat] = 1'b1;
        send_flags = send_flags | i_final[bank].flags;
      end
    end
  end

  assign bind_resend = bind_req.kind == SEND_RESEND;

  assign bind_known = head_bind ? head_known : send_known;
  assign bind_flags = head_bind ? head_flags : send_flags;
  assign bind_hit = bind_resend ? '0 : head_bind ? head_hit : send_bind ? send_hit : '0;

  inr_egress_pending #(
      .RETRIES(PENDING_RETRIES),
      .DEPTH  (PENDING_DEPTH)
  ) u_pending (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (send_push),
      .i_push_req    (i_send),
      .o_head_valid  (head_valid),
      .o_head        (head),
      .i_pop         (head_bind),
      .o_count       (pending_count),
      .o_retries     (pending_retries),
      .o_retries_full(pending_retries_full)
  );

  // ============================================================================
  // Header CRC
  // ============================================================================

  logic                       crc_stage_valid_r;
  logic      [SEND_CTX_W-1:0] crc_stage_ctx_r;
  send_req_t                  crc_stage_req_r;
  logic      [     CRC_W-1:0] bind_crc;
  wire_hdr_t                  bind_hdr;

  // The request and context are read only with the valid bit, so they load
  // in every cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) crc_stage_valid_r <= 1'b0;
    else crc_stage_valid_r <= head_bind || send_bind;
    crc_stage_ctx_r <= bind_ctx;
    crc_stage_req_r <= bind_req;
  end

  assign bind_hdr = data_header(crc_stage_req_r);
  assign bind_crc = header_crc(bind_hdr);

  always_comb begin
    crc_valid = '0;
    if (crc_stage_valid_r) crc_valid[crc_stage_ctx_r] = 1'b1;
  end

  // ============================================================================
  // Final-beat events
  // ============================================================================

  logic       [BANKS-1:0]                    evt_valid_r;
  final_evt_t [BANKS-1:0]                    evt_r;
  logic       [BANKS-1:0][SEND_CONTEXTS-1:0] evt_match;
  logic       [BANKS-1:0][SEND_CONTEXTS-1:0] evt_match_r;

  // A context whose last beat waits for TREADY takes no more events, so an
  // event for a later send of its slot is kept as an early event. A resend
  // takes none either, and neither does a resend being bound.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int ctx = 0; ctx < SEND_CONTEXTS; ctx++) begin
        evt_match[bank][ctx] = i_final_valid[bank] && ctx_open[ctx] &&
            i_final[bank].slot == ctx_slot[ctx] && i_final[bank].gen == ctx_gen[ctx];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= '0;
      evt_match_r <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        evt_valid_r[bank] <= |evt_match[bank];
      end
      evt_match_r <= evt_match;
    end
  end

  // Every reader of an event register is qualified by a valid bit loaded in
  // the same cycle, so the event is taken without an enable, which the
  // library would build as a mux per bit.
  always_ff @(posedge i_clk) begin
    evt_r <= i_final;
  end

  // ============================================================================
  // Early events
  // ============================================================================

  // A final-beat event that matches no context and no bind is remembered per
  // slot, and a send later bound to that slot and generation reads every
  // beat. An older entry that matches by chance only costs the reads.
  logic [SLOTS-1:0] orphan_valid_r;
  gen_t [SLOTS-1:0] orphan_gen_r;
  logic [BANKS-1:0] orphan;
  logic [BANKS-1:0] orphan_r;
  logic [BANKS-1:0] orphan_send;
  logic             send_orphan;
  logic             bind_late;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_orphan
    assign orphan[bank] = i_final_valid[bank] && !(|evt_match[bank]) && !bind_hit[bank];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) orphan_r <= '0;
    else orphan_r <= orphan;
  end

  // The table is written a cycle late, from the event register, to keep the
  // 512 slot decoders off the event path. A bind in that cycle clears its
  // slot after the write, and the lookup also checks the registered events.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      orphan_valid_r <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (orphan_r[bank]) orphan_valid_r[evt_r[bank].slot] <= 1'b1;
      end
      if (head_bind || send_bind) orphan_valid_r[bind_req.slot] <= 1'b0;
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (orphan_r[bank]) orphan_gen_r[evt_r[bank].slot] <= evt_r[bank].gen;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_orphan_send
    assign orphan_send[bank] = orphan_r[bank] && evt_r[bank].slot == i_send.slot &&
        evt_r[bank].gen == i_send.gen;
  end

  assign send_orphan = orphan_valid_r[i_send.slot] && orphan_gen_r[i_send.slot] == i_send.gen ||
      |orphan_send;
  assign bind_late = head_bind || send_orphan;

  // ============================================================================
  // Read-back arbitration
  // ============================================================================

  logic   [PORTS-1:0]                 port_rd_valid;
  rdreq_t [PORTS-1:0]                 port_rd;
  logic   [PORTS-1:0][BANK_SEL_W-1:0] port_rd_bank;
  logic   [PORTS-1:0]                 port_rd_grant;
  logic   [BANKS-1:0][     PORTS-1:0] rd_request;
  logic   [BANKS-1:0][     PORTS-1:0] rd_grant;

  // Each port holds one request in a register until its bank takes it, so
  // a port never has two reads accepted in one cycle. A request that the
  // bank stalls keeps its place, so o_rd stays stable.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_rd_bank
    logic [PORT_W-1:0] priority_r;
    logic              locked_r;
    logic [PORT_W-1:0] locked_port_r;
    logic [PORT_W-1:0] winner;
    logic              any;

    for (genvar port = 0; port < PORTS; port++) begin : g_request
      assign rd_request[bank][port] = port_rd_valid[port] &&
          port_rd_bank[port] == BANK_SEL_W'(bank);
    end

    always_comb begin
      winner = locked_port_r;
      any    = locked_r;
      if (!locked_r) begin
        for (int offset = PORTS - 1; offset >= 0; offset--) begin
          if (rd_request[bank][PORT_W'(priority_r+PORT_W'(offset))]) begin
            winner = PORT_W'(priority_r + PORT_W'(offset));
            any    = 1'b1;
          end
        end
      end
    end

    always_comb begin
      rd_grant[bank] = '0;
      if (any && i_rd_ready[bank]) rd_grant[bank][winner] = 1'b1;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        priority_r    <= '0;
        locked_r      <= 1'b0;
        locked_port_r <= '0;
      end else begin
        locked_r      <= any && !i_rd_ready[bank];
        locked_port_r <= winner;
        if (any && i_rd_ready[bank]) priority_r <= winner + 1'b1;
      end
    end

    assign o_rd_valid[bank] = any;
    assign o_rd[bank] = port_rd[winner];
  end

  always_comb begin
    port_rd_grant = '0;
    for (int bank = 0; bank < BANKS; bank++) port_rd_grant = port_rd_grant | rd_grant[bank];
  end

  // ============================================================================
  // Control queue
  // ============================================================================

  logic                          ctrl_queue_valid;
  ctrl_pkt_t                     ctrl_queue_head;
  logic                          ctrl_queue_pop;
  logic       [CTRL_COUNT_W-1:0] ctrl_queue_count;
  logic                          ctrl_build_valid_r;
  ctrl_pkt_t                     ctrl_build_r;
  logic                          ctrl_build_move;
  logic                          ctrl_staged_valid_r;
  ctrl_beat_t                    ctrl_staged_r;
  wire_hdr_t                     ctrl_hdr;
  logic       [       PORTS-1:0] ctrl_want;
  logic       [       PORTS-1:0] ctrl_grant;
  logic                          ctrl_taken;
  logic       [CTRL_COUNT_W-1:0] ctrl_used_nxt;
  logic       [CTRL_COUNT_W-1:0] ctrl_free_r;

  /* verilator lint_off PINCONNECTEMPTY */
  inr_fifo #(
      .DEPTH(CTRL_QUEUE_DEPTH),
      .T    (ctrl_pkt_t)
  ) u_ctrl_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ctrl_valid),
      .o_ready(),
      .i_data (i_ctrl),
      .o_valid(ctrl_queue_valid),
      .i_ready(ctrl_queue_pop),
      .o_data (ctrl_queue_head),
      .o_count(ctrl_queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Head, header build and staged beat
  assign ctrl_taken = ctrl_staged_valid_r && |ctrl_want;
  assign ctrl_build_move = ctrl_build_valid_r && (!ctrl_staged_valid_r || ctrl_taken);
  assign ctrl_queue_pop = ctrl_queue_valid && (!ctrl_build_valid_r || ctrl_build_move);

  always_comb begin
    ctrl_hdr     = ctrl_header(ctrl_build_r);
    ctrl_hdr.crc = header_crc(ctrl_hdr);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_build_valid_r  <= 1'b0;
      ctrl_staged_valid_r <= 1'b0;
    end else begin
      if (ctrl_queue_pop) ctrl_build_valid_r <= 1'b1;
      else if (ctrl_build_move) ctrl_build_valid_r <= 1'b0;
      if (ctrl_build_move) ctrl_staged_valid_r <= 1'b1;
      else if (ctrl_taken) ctrl_staged_valid_r <= 1'b0;
    end
    if (ctrl_queue_pop) ctrl_build_r <= ctrl_queue_head;
    if (ctrl_build_move) begin
      ctrl_staged_r.hdr   <= ctrl_hdr;
      ctrl_staged_r.tuser <= tuser_of(ctrl_build_r.multicast, ctrl_build_r.dest);
    end
  end

  // Lowest port first. A port wants the packet whether or not one is
  // staged, so only a staged packet is granted.
  always_comb begin
    ctrl_grant = '0;
    for (int port = PORTS - 1; port >= 0; port--) begin
      if (ctrl_staged_valid_r && ctrl_want[port]) ctrl_grant = PORTS'(1) << port;
    end
  end

  // Room counts the queue and both build stages
  assign ctrl_used_nxt = ctrl_queue_count + CTRL_COUNT_W'(i_ctrl_valid) +
      CTRL_COUNT_W'(ctrl_build_valid_r) + CTRL_COUNT_W'(ctrl_staged_valid_r) -
      CTRL_COUNT_W'(ctrl_taken);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ctrl_free_r <= CTRL_COUNT_W'(CTRL_QUEUE_DEPTH);
    else ctrl_free_r <= CTRL_COUNT_W'(CTRL_QUEUE_DEPTH) - ctrl_used_nxt;
  end

  assign o_ctrl_free = ctrl_free_r;

  // ============================================================================
  // Ports
  // ============================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic       [CTX_PER_PORT-1:0]                   bind_port;
    logic       [CTX_PER_PORT-1:0]                   crc_port;
    logic       [CTX_PER_PORT-1:0]                   free_port;
    logic       [CTX_PER_PORT-1:0]                   busy_port;
    logic       [CTX_PER_PORT-1:0]                   open_port;
    slot_t      [CTX_PER_PORT-1:0]                   slot_port;
    gen_t       [CTX_PER_PORT-1:0]                   gen_port;
    logic       [CTX_PER_PORT-1:0]                   stale_port;
    logic       [CTX_PER_PORT-1:0]                   done_req_port;
    send_done_t [CTX_PER_PORT-1:0]                   done_port;
    logic       [CTX_PER_PORT-1:0]                   done_ack_port;
    logic       [       BANKS-1:0][CTX_PER_PORT-1:0] match_port;

    for (genvar sel = 0; sel < CTX_PER_PORT; sel++) begin : g_sel
      localparam int CTX_INDEX = sel * PORTS + port;

      assign bind_port[sel]          = bind_valid[CTX_INDEX];
      assign crc_port[sel]           = crc_valid[CTX_INDEX];
      assign ctx_free[CTX_INDEX]     = free_port[sel];
      assign ctx_busy[CTX_INDEX]     = busy_port[sel];
      assign ctx_open[CTX_INDEX]     = open_port[sel];
      assign ctx_slot[CTX_INDEX]     = slot_port[sel];
      assign ctx_gen[CTX_INDEX]      = gen_port[sel];
      assign ctx_stale[CTX_INDEX]    = stale_port[sel];
      assign ctx_done_req[CTX_INDEX] = done_req_port[sel];
      assign ctx_done[CTX_INDEX]     = done_port[sel];
      assign done_ack_port[sel]      = ctx_done_ack[CTX_INDEX];

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_match
        assign match_port[bank][sel] = evt_match_r[bank][CTX_INDEX];
      end
    end

    inr_egress_port #(
        .WINDOW_BEATS(WINDOW_BEATS),
        .POLL_DELAY  (POLL_DELAY)
    ) u_port (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_port_id   (PORT_W'(port)),
        .i_bind_valid(bind_port),
        .i_bind_req  (bind_req),
        .i_bind_late (bind_late),
        .i_bind_known(bind_known),
        .i_bind_flags(bind_flags),
        .i_crc_valid (crc_port),
        .i_crc       (bind_crc),
        .o_ctx_free  (free_port),
        .o_ctx_busy  (busy_port),
        .o_ctx_open  (open_port),
        .o_ctx_slot  (slot_port),
        .o_ctx_gen   (gen_port),
        .o_ctx_stale (stale_port),
        .i_evt_valid (evt_valid_r),
        .i_evt       (evt_r),
        .i_evt_match (match_port),
        .o_rd_valid  (port_rd_valid[port]),
        .o_rd        (port_rd[port]),
        .o_rd_bank   (port_rd_bank[port]),
        .i_rd_grant  (port_rd_grant[port]),
        .i_rsp_valid (i_rsp_valid),
        .i_rsp       (i_rsp),
        .i_ctrl_valid(ctrl_staged_valid_r),
        .i_ctrl      (ctrl_staged_r),
        .o_ctrl_want (ctrl_want[port]),
        .i_ctrl_grant(ctrl_grant[port]),
        .o_done_req  (done_req_port),
        .o_done      (done_port),
        .i_done_ack  (done_ack_port),
        .o_tvalid    (o_tvalid[port]),
        .i_tready    (i_tready[port]),
        .o_tdata     (o_tdata[port]),
        .o_tkeep     (o_tkeep[port]),
        .o_tlast     (o_tlast[port]),
        .o_tuser     (o_tuser[port])
    );
  end

  // ============================================================================
  // Send-done queue
  // ============================================================================

  logic       [SEND_CTX_W-1:0] done_priority_r;
  logic       [SEND_CTX_W-1:0] done_winner;
  logic                        done_any;
  send_done_t                  drop_done;
  logic                        done_discard;

  always_comb begin
    done_winner = '0;
    done_any    = 1'b0;
    for (int offset = SEND_CONTEXTS - 1; offset >= 0; offset--) begin
      if (ctx_done_req[SEND_CTX_W'(done_priority_r+SEND_CTX_W'(offset))]) begin
        done_winner = SEND_CTX_W'(done_priority_r + SEND_CTX_W'(offset));
        done_any    = 1'b1;
      end
    end
  end

  always_comb begin
    ctx_done_ack = '0;
    if (done_any) ctx_done_ack[done_winner] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_priority_r <= '0;
    else if (done_any) done_priority_r <= done_winner + 1'b1;
  end

  always_comb begin
    drop_done       = '0;
    drop_done.kind  = i_send.kind;
    drop_done.slot  = i_send.slot;
    drop_done.gen   = i_send.gen;
    drop_done.group = i_send.group;
    drop_done.seq   = i_send.seq;
  end

  inr_egress_done_queue #(
      .DEPTH(SEND_DONE_DEPTH)
  ) u_done_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_drop_valid(send_drop),
      .i_drop      (drop_done),
      .i_ctx_valid (done_any),
      .i_ctx       (ctx_done[done_winner]),
      .o_valid     (o_done_valid),
      .i_ready     (i_done_ready),
      .o_data      (o_done),
      .o_count     (done_count)
  );

  // ============================================================================
  // Counters
  // ============================================================================

  // A stale resend is counted as a discarded packet without being poisoned
  assign done_discard = ctx_done[done_winner].poisoned || ctx_stale[done_winner];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_count <= '0;
    end else begin
      o_count.replay       <= i_send_valid && i_send.kind == SEND_REPLAY && !send_drop;
      o_count.resend       <= i_send_valid && i_send.kind == SEND_RESEND && !send_drop;
      o_count.send_dropped <= send_drop;
      o_count.discard      <= done_any && done_discard;
    end
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  if (DROP_RESERVE < LATE_SENDS) begin : g_reserve_check
    $error("inr_egress: DROP_RESERVE is below the sends in flight in the event pipeline");
  end

  if (BIND_LIMIT < SEND_CONTEXTS + 1) begin : g_bind_check
    $error("inr_egress: DROP_RESERVE leaves no done entry for some contexts");
  end

`ifndef SYNTHESIS
  a_bind_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      crc_stage_valid_r |-> bind_crc == crc32c_serial(
      bind_hdr[CRC_BYTES*8-1:0]
  ));

  a_ctrl_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctrl_build_valid_r |-> ctrl_hdr.crc == crc32c_serial(
      ctrl_hdr[CRC_BYTES*8-1:0]
  ));

  a_ctrl_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_valid |-> ctrl_free_r != '0);

  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(done_count) + int'(busy_count) <= SEND_DONE_DEPTH);

  a_pending_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send_push |-> int'(pending_count) < PENDING_DEPTH);

  // At most one send per slot ends a phase, so such a send always finds room
  a_phase_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send_push && !retry_kind |-> int'(pending_count) - int'(pending_retries) < SLOTS);

  a_one_bind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bind_valid));

  a_ctrl_one_taker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ctrl_grant));

  a_ctrl_grant_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |ctrl_grant |-> ctrl_staged_valid_r);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_rd_check
    a_rd_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rd_valid[bank] && !i_rd_ready[bank] |=> o_rd_valid[bank] && $stable(
        o_rd[bank]
    ));

    a_rd_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid[bank] |-> bank_of(
        o_rd[bank].slot, o_rd[bank].beat
    ) == BANK_SEL_W'(bank));

    a_one_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rd_grant[bank]));
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port_check
    logic [BANKS-1:0] grants;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_column
      assign grants[bank] = rd_grant[bank][port];
    end

    a_one_bank_per_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grants));
  end
`endif

endmodule
