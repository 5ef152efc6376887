// ==============================================================================
// inr_ctx.sv : event arbitration and group context table
// ==============================================================================

module inr_ctx
  import inr_pkg::*;
  import inr_pipe_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    output logic                                    o_init_done,
    input  logic       [                 PORTS-1:0] i_hdr_valid,
    output logic       [                 PORTS-1:0] o_hdr_ready,
    input  hdr_t       [                 PORTS-1:0] i_hdr,
    input  logic                                    i_done_valid,
    output logic                                    o_done_ready,
    input  send_done_t                              i_done,
    input  logic                                    i_owned_evt_valid,
    output logic                                    o_owned_evt_ready,
    input  owned_evt_t                              i_owned_evt,
    input  logic                                    i_timer_valid,
    output logic                                    o_timer_ready,
    input  timer_evt_t                              i_timer,
    input  logic                                    i_cmd_valid,
    output logic                                    o_cmd_ready,
    input  cmd_t                                    i_cmd,
    input  logic       [$clog2(CTRL_QUEUE_DEPTH):0] i_ctrl_free,
    output logic                                    o_pipe_valid,
    output pipe_ctx_t                               o_pipe,
    input  logic                                    i_wb_valid,
    input  ctx_wb_t                                 i_wb
);

  // Local sizes
  localparam int RELEASE_DEPTH = 8;
  localparam int CHECK_DEPTH = 8;
  localparam int ROOM_W = CTRL_COUNT_W + 2;
  localparam int BYTES = RANKS / 8;
  localparam int BYTE_COUNT_W = 4;
  localparam int EMIT_COUNTS = 2 ** EMIT_W;

  typedef logic signed [ROOM_W-1:0] room_t;

  // ============================================================================
  // Initialization sweep
  // ============================================================================

  logic   sweep_r;
  group_t sweep_group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r       <= 1'b1;
      sweep_group_r <= '0;
    end else if (sweep_r) begin
      sweep_group_r <= sweep_group_r + 1'b1;
      if (sweep_group_r == group_t'(GROUPS - 1)) sweep_r <= 1'b0;
    end
  end

  assign o_init_done = !sweep_r;

  // ============================================================================
  // Release requests
  // ============================================================================

  logic release_valid;
  logic release_pop;
  logic release_push_ready;
  slot_t release_slot;
  logic [$clog2(RELEASE_DEPTH+1)-1:0] release_level;

  inr_fifo #(
      .DEPTH(RELEASE_DEPTH),
      .T    (slot_t)
  ) u_release_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_wb_valid && i_wb.release_slot),
      .o_ready(release_push_ready),
      .i_data (i_wb.slot),
      .o_valid(release_valid),
      .i_ready(release_pop),
      .o_data (release_slot),
      .o_count(release_level)
  );

  // ============================================================================
  // Group checks
  // ============================================================================

  logic check_valid;
  logic check_pop;
  logic check_push_ready;
  group_t check_group;
  logic [$clog2(CHECK_DEPTH+1)-1:0] check_level;

  inr_fifo #(
      .DEPTH(CHECK_DEPTH),
      .T    (group_t)
  ) u_check_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_wb_valid && i_wb.check_group),
      .o_ready(check_push_ready),
      .i_data (i_wb.group),
      .o_valid(check_valid),
      .i_ready(check_pop),
      .o_data (check_group),
      .o_count(check_level)
  );

  // ============================================================================
  // Source buffers
  // ============================================================================

  // Every source is taken through a skid buffer, so each ready is a flop and
  // no input reaches an output in the same cycle. The readies stay low during
  // the sweep, as the grants do.
  logic                   enable;
  logic       [PORTS-1:0] hdr_valid;
  logic       [PORTS-1:0] hdr_free;
  logic       [PORTS-1:0] hdr_take;
  hdr_t       [PORTS-1:0] hdr_head;
  logic                   done_valid;
  logic                   done_free;
  send_done_t             done_head;
  logic                   owned_valid;
  logic                   owned_free;
  owned_evt_t             owned_head;
  logic                   timer_valid;
  logic                   timer_free;
  timer_evt_t             timer_head;
  logic                   cmd_valid;
  logic                   cmd_free;
  cmd_t                   cmd_head;
  logic                   take_done;
  logic                   take_owned;
  logic                   take_timer;
  logic                   take_cmd;

  assign enable = !sweep_r;

  for (genvar port = 0; port < PORTS; port++) begin : g_hdr_skid
    inr_skid #(
        .T(hdr_t)
    ) u_hdr_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_hdr_valid[port] && enable),
        .o_ready(hdr_free[port]),
        .i_data (i_hdr[port]),
        .o_valid(hdr_valid[port]),
        .i_ready(hdr_take[port]),
        .o_data (hdr_head[port])
    );
  end

  inr_skid #(
      .T(send_done_t)
  ) u_done_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_done_valid && enable),
      .o_ready(done_free),
      .i_data (i_done),
      .o_valid(done_valid),
      .i_ready(take_done),
      .o_data (done_head)
  );

  inr_skid #(
      .T(owned_evt_t)
  ) u_owned_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_owned_evt_valid && enable),
      .o_ready(owned_free),
      .i_data (i_owned_evt),
      .o_valid(owned_valid),
      .i_ready(take_owned),
      .o_data (owned_head)
  );

  inr_skid #(
      .T(timer_evt_t)
  ) u_timer_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_timer_valid && enable),
      .o_ready(timer_free),
      .i_data (i_timer),
      .o_valid(timer_valid),
      .i_ready(take_timer),
      .o_data (timer_head)
  );

  inr_skid #(
      .T(cmd_t)
  ) u_cmd_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cmd_valid && enable),
      .o_ready(cmd_free),
      .i_data (i_cmd),
      .o_valid(cmd_valid),
      .i_ready(take_cmd),
      .o_data (cmd_head)
  );

  // Readies
  assign o_hdr_ready       = enable ? hdr_free : '0;
  assign o_done_ready      = enable && done_free;
  assign o_owned_evt_ready = enable && owned_free;
  assign o_timer_ready     = enable && timer_free;
  assign o_cmd_ready       = enable && cmd_free;

  // ============================================================================
  // Control queue room for timer events
  // ============================================================================

  // The room is taken a cycle ahead from the free count, less the packets
  // that the events in flight (two at most each) and this cycle's grant may
  // still emit. It is never overstated, because the event leaving the flight
  // window pushes no more than its own count.
  emit_t [EVENT_FLIGHT-1:0] emit_r;
  emit_t                    grant_emit;
  room_t                    in_flight_r;
  room_t [ EMIT_COUNTS-1:0] in_flight_nxt;
  room_t                    room_base;
  room_t                    room_left;
  logic  [ EMIT_COUNTS-1:0] retry_room_nxt;
  logic  [ EMIT_COUNTS-1:0] abort_room_nxt;
  logic                     retry_room_r;
  logic                     abort_room_r;
  logic                     timer_room;

  assign room_base = room_t'(i_ctrl_free) - room_t'(i_wb.ctrl_used) - in_flight_r;

  // The grant's emit count arrives late in the cycle, so the room and the
  // flight count are formed for every count and the grant selects one
  always_comb begin
    for (int emit = 0; emit < EMIT_COUNTS; emit++) begin
      room_left            = room_base - room_t'(emit);
      retry_room_nxt[emit] = room_left >= room_t'(1 + CTRL_ABORT_RESERVE);
      abort_room_nxt[emit] = room_left >= room_t'(2);
      in_flight_nxt[emit]  = in_flight_r + room_t'(emit) - room_t'(emit_r[EVENT_FLIGHT-1]);
    end
  end

  // Retry requests leave the abort reserve free and aborts may use it. Both
  // compares are registered, so a timer grant waits on one select.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_room_r <= 1'b0;
      abort_room_r <= 1'b0;
    end else begin
      retry_room_r <= retry_room_nxt[grant_emit];
      abort_room_r <= abort_room_nxt[grant_emit];
    end
  end

  // Room by timer kind
  always_comb begin
    unique case (timer_head.kind)
      TIMER_RETRY: timer_room = retry_room_r;
      TIMER_ABORT: timer_room = abort_room_r;
      default:     timer_room = 1'b1;
    endcase
  end

  // ============================================================================
  // Arbitration
  // ============================================================================

  logic                 inject;
  logic                 take_release;
  logic                 take_check;
  logic                 take_hdr;
  logic     [PORTS-1:0] hdr_after_r;
  logic     [PORTS-1:0] hdr_masked;
  logic     [PORTS-1:0] hdr_candidates;
  logic     [PORTS-1:0] hdr_first;
  logic     [PORTS-1:0] hdr_after_nxt;
  logic     [PORTS-1:0] hdr_lower;
  ingress_t             hdr_pick;
  hdr_t                 hdr;
  logic                 grant;
  evt_t                 grant_evt;

  // Header round robin
  assign hdr_masked     = hdr_valid & hdr_after_r;
  assign hdr_candidates = (|hdr_masked) ? hdr_masked : hdr_valid;

  always_comb begin
    hdr_pick = '0;
    hdr      = '0;
    for (int port = 0; port < PORTS; port++) begin
      hdr_lower           = PORTS'((1 << port) - 1);
      hdr_first[port]     = hdr_candidates[port] && !(|(hdr_candidates & hdr_lower));
      hdr_after_nxt[port] = |(hdr_first & hdr_lower);
      if (hdr_first[port]) begin
        hdr_pick = ingress_t'(port);
        hdr      = hdr_head[port];
      end
    end
  end

  // Releases and checks come from events already decided and add no further
  // ones, so they go first and their queues stay within the events in flight
  assign inject = release_valid || check_valid;

  // Source priority
  always_comb begin
    take_release = enable && release_valid;
    take_check = enable && !release_valid && check_valid;
    take_done = enable && !inject && done_valid;
    take_owned = enable && !inject && !done_valid && owned_valid;
    take_timer = enable && !inject && !done_valid && !owned_valid && timer_valid && timer_room;
    take_cmd = enable && !inject && !done_valid && !owned_valid && !take_timer && cmd_valid;
    take_hdr     = enable && !inject && !done_valid && !owned_valid
        && !take_timer && !cmd_valid && (|hdr_valid);
  end

  // Grant and pops
  assign grant = take_release | take_check | take_done | take_owned | take_timer | take_cmd
      | take_hdr;
  assign release_pop = take_release;
  assign check_pop = take_check;
  assign hdr_take = take_hdr ? hdr_first : '0;

  // Round robin pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hdr_after_r <= '1;
    else if (take_hdr) hdr_after_r <= hdr_after_nxt;
  end

  // ============================================================================
  // Event of the granted source
  // ============================================================================

  always_comb begin
    grant_evt  = '0;
    grant_emit = '0;

    if (take_release) begin
      grant_evt.kind = EVT_RELEASE;
      grant_evt.slot = release_slot;
    end else if (take_check) begin
      grant_evt.kind  = EVT_CHECK;
      grant_evt.group = check_group;
    end else if (take_done) begin
      grant_evt.kind      = EVT_DONE;
      grant_evt.group     = done_head.group;
      grant_evt.seq       = done_head.seq;
      grant_evt.slot      = done_head.slot;
      grant_evt.gen       = done_head.gen;
      grant_evt.send_kind = done_head.kind;
      grant_evt.sent      = done_head.sent;
      grant_evt.poisoned  = done_head.poisoned;
      grant_evt.flags     = done_head.flags;
      grant_emit          = done_head.poisoned ? emit_t'(2) : emit_t'(0);
    end else if (take_owned) begin
      grant_evt.kind     = EVT_SLOT;
      grant_evt.group    = owned_head.group;
      grant_evt.seq      = owned_head.seq;
      grant_evt.slot     = owned_head.evt.slot;
      grant_evt.gen      = owned_head.evt.gen;
      grant_evt.slot_evt = owned_head.evt.kind;
      grant_emit         = emit_t'(2);
    end else if (take_timer) begin
      grant_evt.kind  = EVT_TIMER;
      grant_evt.group = timer_head.group;
      grant_evt.seq   = timer_head.seq;
      grant_evt.slot  = timer_head.slot;
      grant_evt.gen   = timer_head.gen;
      grant_evt.timer = timer_head.kind;
      unique case (timer_head.kind)
        TIMER_RETRY: grant_emit = emit_t'(1);
        TIMER_ABORT: grant_emit = emit_t'(2);
        default:     grant_emit = '0;
      endcase
    end else if (take_cmd) begin
      grant_evt.kind        = EVT_CMD;
      grant_evt.group       = cmd_head.group;
      grant_evt.seq         = cmd_head.base;
      grant_evt.cmd         = cmd_head.kind;
      grant_evt.children    = cmd_head.children;
      grant_evt.parent_port = cmd_head.parent_port;
      grant_evt.up_rank     = cmd_head.up_rank;
      grant_evt.root        = cmd_head.root;
      grant_evt.dtype       = cmd_head.dtype;
      grant_evt.op          = cmd_head.op;
      grant_evt.quota       = quota_t'(cmd_head.quota);
    end else if (take_hdr) begin
      grant_evt.kind        = EVT_HDR;
      grant_evt.port        = hdr_pick;
      grant_evt.group       = hdr.group;
      grant_evt.seq         = hdr.seq;
      grant_evt.rank        = hdr.rank;
      grant_evt.opcode      = hdr.opcode;
      grant_evt.down        = hdr.down;
      grant_evt.dtype       = hdr.dtype;
      grant_evt.op          = hdr.op;
      grant_evt.flags       = hdr.flags;
      grant_evt.elem_count  = hdr.elem_count;
      grant_evt.nack_reason = hdr.nack_reason;
      grant_emit            = hdr.opcode == OPC_ABORT ? emit_t'(2) : emit_t'(1);
    end
  end

  // Packets in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_r      <= '0;
      in_flight_r <= '0;
    end else begin
      emit_r      <= {emit_r[EVENT_FLIGHT-2:0], grant_emit};
      in_flight_r <= in_flight_nxt[grant_emit];
    end
  end

  // ============================================================================
  // P1 context read
  // ============================================================================

  logic                                     p1_valid_r;
  evt_t                                     p1_evt_r;
  logic       [BYTES-1:0][BYTE_COUNT_W-1:0] p1_byte_count;
  ctx_entry_t                               ctx_rdata;
  logic                                     ctx_write;
  group_t                                   ctx_write_group;
  ctx_entry_t                               ctx_write_data;

  // P1 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) p1_valid_r <= 1'b0;
    else p1_valid_r <= grant;
    p1_evt_r <= grant_evt;
  end

  // Sweep or write-back
  assign ctx_write       = sweep_r || (i_wb_valid && i_wb.ctx_write);
  assign ctx_write_group = sweep_r ? sweep_group_r : i_wb.group;
  assign ctx_write_data  = sweep_r ? ctx_entry_t'('0) : i_wb.ctx;

  inr_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH($bits(ctx_entry_t))
  ) u_ctx_ram (
      .i_clk    (i_clk),
      .i_rd_en  (p1_valid_r),
      .i_rd_addr(p1_evt_r.group),
      .o_rd_data(ctx_rdata),
      .i_wr_en  (ctx_write),
      .i_wr_addr(ctx_write_group),
      .i_wr_data(ctx_write_data)
  );

  // Children popcount, first half
  always_comb begin
    for (int index = 0; index < BYTES; index++) begin
      p1_byte_count[index] = '0;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        p1_byte_count[index] = p1_byte_count[index]
            + BYTE_COUNT_W'(p1_evt_r.children[8*index+bit_index]);
      end
    end
  end

  // ============================================================================
  // P2 context data
  // ============================================================================

  logic                                     p2_valid_r;
  evt_t                                     p2_evt_r;
  logic       [BYTES-1:0][BYTE_COUNT_W-1:0] p2_byte_count_r;
  logic                                     last_write_r;
  group_t                                   last_group_r;
  ctx_entry_t                               last_ctx_r;
  logic                                     ctx_written_at_read;
  logic                                     ctx_written_now;
  ctx_entry_t                               p2_ctx;
  evt_t                                     p2_evt;

  // P2 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r   <= 1'b0;
      last_write_r <= 1'b0;
    end else begin
      p2_valid_r   <= p1_valid_r;
      last_write_r <= i_wb_valid && i_wb.ctx_write;
    end
    p2_evt_r        <= p1_evt_r;
    p2_byte_count_r <= p1_byte_count;
    last_group_r    <= i_wb.group;
    last_ctx_r      <= i_wb.ctx;
  end

  // A read of the row written in the same cycle returns undefined data, so
  // that write is taken from last_ctx_r. The write of this cycle is not in
  // the RAM yet and is taken from the write-back port.
  assign ctx_written_at_read = last_write_r && last_group_r == p2_evt_r.group;
  assign ctx_written_now     = i_wb_valid && i_wb.ctx_write && i_wb.group == p2_evt_r.group;

  // Context bypass
  always_comb begin
    p2_ctx = ctx_rdata;
    if (ctx_written_at_read) p2_ctx = last_ctx_r;
    if (ctx_written_now) p2_ctx = i_wb.ctx;
  end

  // Children popcount, second half
  always_comb begin
    p2_evt             = p2_evt_r;
    p2_evt.child_count = '0;
    for (int index = 0; index < BYTES; index++) begin
      p2_evt.child_count = p2_evt.child_count + child_count_t'(p2_byte_count_r[index]);
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_pipe_valid <= 1'b0;
    else o_pipe_valid <= p2_valid_r;
    o_pipe <= '{evt: p2_evt, ctx: p2_ctx};
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {take_release, take_check, take_done, take_owned, take_timer, take_cmd, hdr_take}
  ));

  a_hdr_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hdr_take & ~hdr_valid) == '0);

  a_release_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wb_valid && i_wb.release_slot |-> release_push_ready);

  a_check_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wb_valid && i_wb.check_group |-> check_push_ready);

  a_no_grant_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !grant && !i_wb_valid);

  a_no_ready_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_r |-> o_hdr_ready == '0 && !o_done_ready && !o_owned_evt_ready && !o_timer_ready
      && !o_cmd_ready);

  // Flight window sum
  function automatic room_t emit_sum(input emit_t [EVENT_FLIGHT-1:0] emits);
    room_t sum = '0;
    for (int stage = 0; stage < EVENT_FLIGHT; stage++) sum = sum + room_t'(emits[stage]);
    return sum;
  endfunction

  a_in_flight_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r == emit_sum(emit_r));

  // Sources hold until taken
  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid && !o_done_ready |=> i_done_valid && $stable(
      i_done
  ));

  a_owned_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_owned_evt_valid && !o_owned_evt_ready |=> i_owned_evt_valid && $stable(
      i_owned_evt
  ));

  a_timer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_timer_valid && !o_timer_ready |=> i_timer_valid && $stable(
      i_timer
  ));

  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ));

  for (genvar port = 0; port < PORTS; port++) begin : g_hdr_assert
    a_hdr_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_hdr_valid[port] && !o_hdr_ready[port] |=> i_hdr_valid[port] && $stable(
        i_hdr[port]
    ));
  end

  // Cover points
  c_ctx_written_at_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) p2_valid_r && ctx_written_at_read);

  c_release_backlog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) release_level > 1);

  c_check_backlog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) check_level > 1);
`endif

endmodule
