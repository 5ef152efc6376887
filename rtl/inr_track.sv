// ==============================================================================
// inr_track.sv : operation tracking, decisions and write-back
// ==============================================================================

module inr_track
  import inr_pkg::*;
  import inr_pipe_pkg::*;
  import inr_track_pkg::*;
#(
    // Proofs take a smaller track table. Slot numbers stay SLOT_W wide.
    parameter int TRACK_SLOTS = SLOTS
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    output logic                                     o_init_done,
    input  logic                                     i_pipe_valid,
    input  pipe_slot_t                               i_pipe,
    output logic                                     o_wb_valid,
    output ctx_wb_t                                  o_wb,
    output logic                                     o_op_valid,
    output slot_op_t                                 o_op,
    output logic        [                 PORTS-1:0] o_dec_valid,
    output decision_t   [                 PORTS-1:0] o_dec,
    output logic                                     o_send_valid,
    output send_req_t                                o_send,
    output logic                                     o_ctrl_valid,
    output ctrl_pkt_t                                o_ctrl,
    input  logic        [$clog2(CTRL_QUEUE_DEPTH):0] i_ctrl_free,
    output logic                                     o_arm_valid,
    output timer_arm_t                               o_arm,
    output logic                                     o_fault_valid,
    output fault_t                                   o_fault,
    output logic                                     o_cmd_rsp_valid,
    output cmd_rsp_t                                 o_cmd_rsp,
    input  logic        [                       3:0] i_retries,
    output pipe_count_t                              o_count
);

  // ============================================================================
  // Initialization sweep
  // ============================================================================

  logic  sweep_r;
  slot_t sweep_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r      <= 1'b1;
      sweep_slot_r <= '0;
    end else if (sweep_r) begin
      sweep_slot_r <= sweep_slot_r + 1'b1;
      if (sweep_slot_r == slot_t'(TRACK_SLOTS - 1)) sweep_r <= 1'b0;
    end
  end

  assign o_init_done = !sweep_r;

  // ============================================================================
  // Stage registers
  // ============================================================================

  // last_r holds the write-back stage, the result of the event decided in
  // the previous cycle. prev_* hold the write-back stage of the cycle before,
  // and earlier_ctx_r the context written back the cycle before that.
  decide_t                           last_r;
  logic                              prev_ctx_write_r;
  group_t                            prev_group_r;
  ctx_entry_t                        prev_ctx_r;
  ctx_entry_t                        earlier_ctx_r;
  logic                              prev_track_write_r;
  slot_t                             prev_track_slot_r;
  track_entry_t                      prev_track_r;
  logic                              decide_valid_r;
  decide_in_t                        decide_in_r;
  logic                              ctx_from_last_r;
  logic                              ctx_from_prev_r;
  quota_t                            unreserved_r;
  retry_count_t                      retry_budget_r;

  // ============================================================================
  // P4 context view and track read
  // ============================================================================

  evt_t                              evt;
  logic                              from_last;
  logic                              from_prev;
  decide_in_t                        decide_in;
  slot_t                             track_slot;
  logic                              shift;
  logic         [SEQ_W-WINDOW_W-1:0] seq_hi_less;
  ctx_view_t                         ram_view;
  ctx_view_t                         prev_view;
  ctx_view_t                         last_view;
  ctx_view_t                         view;

  // Window position, entries and checks against one context source. They
  // read only some fields of the context and the event.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctx_view_t ctx_view(input ctx_entry_t ctx, input evt_t event_in,
                                         input logic [SEQ_W-WINDOW_W-1:0] hi_less);
    ctx_view_t                result;
    seq_t                     distance;
    logic      [WINDOW_W-1:0] index;
    logic      [WINDOW_W-1:0] base_low;

    // Window position
    distance = event_in.seq - ctx.base;
    result.pos.dist_window = distance < seq_t'(WINDOW);
    result.pos.dist_older = distance[SEQ_W-1];
    result.pos.dist_far = distance[SEQ_W-1:4] == {1'b1, (SEQ_W - 5)'(0)};
    result.pos.dist_low = distance[3:0];
    if (event_in.seq[WINDOW_W-1:0] >= ctx.base[WINDOW_W-1:0]) begin
      result.pos.in_window = event_in.seq[SEQ_W-1:WINDOW_W] == ctx.base[SEQ_W-1:WINDOW_W];
    end else begin
      result.pos.in_window = hi_less == ctx.base[SEQ_W-1:WINDOW_W];
    end

    // Entries at the index
    index            = event_in.seq[WINDOW_W-1:0];
    base_low         = ctx.base[WINDOW_W-1:0];
    result.entry     = ctx.entries[index];
    result.state4    = ctx.entries[index^WINDOW_W'(WINDOW/2)].state;
    result.slot4     = ctx.entries[index^WINDOW_W'(WINDOW/2)].slot;
    result.base_idle = ctx.entries[base_low].state == ENTRY_IDLE;
    result.any_below = 1'b0;
    for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
      result.any_below = result.any_below || ctx.entries[slot_index].below;
    end
    result.base_high_next = ctx.base[SEQ_W-1:WINDOW_W] + 1'b1;
    result.last_child = ctx.child_count - 1'b1;

    // Header checks
    result.check.member = ctx.children[event_in.rank];
    result.check.root = ctx.root;
    result.check.type_ok = event_in.dtype == ctx.dtype ||
        event_in.dtype == (is_int_type(ctx.dtype) ? DT_INT32 : DT_FP32);
    result.check.op_ok = event_in.op == ctx.op;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign evt         = i_pipe.evt;
  assign seq_hi_less = evt.seq[SEQ_W-1:WINDOW_W] - 1'b1;

  // Every field is found against each source in parallel, and only the
  // narrow views are selected by the group compares, which arrive late from
  // the input. The whole context is merged after the register.
  assign from_last   = last_r.valid && last_r.ctx_write && last_r.group == evt.group;
  assign from_prev   = prev_ctx_write_r && prev_group_r == evt.group;
  assign ram_view    = ctx_view(i_pipe.ctx, evt, seq_hi_less);
  assign prev_view   = ctx_view(prev_ctx_r, evt, seq_hi_less);
  assign last_view   = ctx_view(last_r.ctx, evt, seq_hi_less);

  // Newest context source
  always_comb begin
    view = ram_view;
    if (from_prev) view = prev_view;
    if (from_last) view = last_view;
  end

  // Track address and candidate shift
  assign track_slot = evt.kind == EVT_HDR ? view.entry.slot : evt.slot;
  assign shift = last_r.valid && last_r.alloc;

  always_comb begin
    decide_in = '0;
    decide_in.evt = evt;
    decide_in.ctx = i_pipe.ctx;
    decide_in.track_slot = track_slot;
    decide_in.seq_hi_less = seq_hi_less;

    // Fields of the selected view
    decide_in.in_window = view.pos.in_window;
    decide_in.dist_window = view.pos.dist_window;
    decide_in.dist_older = view.pos.dist_older;
    decide_in.dist_far = view.pos.dist_far;
    decide_in.dist_low = view.pos.dist_low;
    decide_in.base_high_next = view.base_high_next;
    decide_in.entry = view.entry;
    decide_in.state4 = view.state4;
    decide_in.slot4 = view.slot4;
    decide_in.base_idle = view.base_idle;
    decide_in.any_below = view.any_below;
    decide_in.last_child = view.last_child;
    decide_in.check = view.check;

    // Against a create ahead
    decide_in.last_child_create = decide_in_r.evt.child_count - 1'b1;
    decide_in.older_create = seq_t'(evt.seq - decide_in_r.evt.seq) >= seq_t'(1 << (SEQ_W - 1));

    // Against the event ahead
    decide_in.same_group = decide_valid_r && decide_in_r.evt.kind != EVT_RELEASE
        && decide_in_r.evt.group == evt.group;
    decide_in.same_index = decide_in_r.evt.seq[WINDOW_W-1:0] == evt.seq[WINDOW_W-1:0];

    // Skip the slot just allocated
    for (int index = 0; index < 2; index++) begin
      decide_in.cand_valid[index] = i_pipe.cand_valid[index+int'(shift)];
      decide_in.cand[index]       = i_pipe.cand[index+int'(shift)];
    end

    // Header checks against a create
    decide_in.check_create.member = decide_in_r.evt.children[evt.rank];
    decide_in.check_create.root = decide_in_r.evt.root;
    decide_in.check_create.type_ok = evt.dtype == decide_in_r.evt.dtype
        || evt.dtype == (is_int_type(decide_in_r.evt.dtype) ? DT_INT32 : DT_FP32);
    decide_in.check_create.op_ok = evt.op == decide_in_r.evt.op;
  end

  // Decision stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) decide_valid_r <= 1'b0;
    else decide_valid_r <= i_pipe_valid;
    decide_in_r     <= decide_in;
    ctx_from_last_r <= from_last;
    ctx_from_prev_r <= from_prev;
  end

  // Clamp the retry budget
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) retry_budget_r <= retry_count_t'(RETRY_DEADLINES);
    else if (i_retries > 4'(RETRY_DEADLINES)) retry_budget_r <= retry_count_t'(RETRY_DEADLINES);
    else retry_budget_r <= retry_count_t'(i_retries);
  end

  // Track table
  track_entry_t track_rdata;

  localparam int TRACK_ADDR_W = $clog2(TRACK_SLOTS);

  inr_ram_1r1w #(
      .DEPTH(TRACK_SLOTS),
      .WIDTH($bits(track_entry_t))
  ) u_track_ram (
      .i_clk    (i_clk),
      .i_rd_en  (i_pipe_valid),
      .i_rd_addr(TRACK_ADDR_W'(track_slot)),
      .o_rd_data(track_rdata),
      .i_wr_en  (sweep_r || (last_r.valid && last_r.track_write)),
      .i_wr_addr(TRACK_ADDR_W'(sweep_r ? sweep_slot_r : last_r.track_slot)),
      .i_wr_data(sweep_r ? track_entry_t'('0) : last_r.track)
  );

  // ============================================================================
  // P5 decision
  // ============================================================================

  decide_in_t decide_merged;
  decide_t    decided;
  quota_t     unreserved_nxt;

  // Context merge of P4, taken from the registered selects. The write-back
  // contexts that P4 saw have each moved one register on since.
  always_comb begin
    decide_merged = decide_in_r;
    if (ctx_from_prev_r) decide_merged.ctx = earlier_ctx_r;
    if (ctx_from_last_r) decide_merged.ctx = prev_ctx_r;
  end

  // Decision stage
  inr_track_decide u_decide (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (decide_valid_r),
      .i_in              (decide_merged),
      .i_track_rdata     (track_rdata),
      .i_last            (last_r),
      .i_prev_track_write(prev_track_write_r),
      .i_prev_track_slot (prev_track_slot_r),
      .i_prev_track      (prev_track_r),
      .i_unreserved      (unreserved_r),
      .i_retry_budget    (retry_budget_r),
      .o_out             (decided),
      .o_unreserved      (unreserved_nxt)
  );

  // Write-back stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r.valid       <= 1'b0;
      prev_ctx_write_r   <= 1'b0;
      prev_track_write_r <= 1'b0;
      unreserved_r       <= quota_t'(TRACK_SLOTS);
    end else begin
      last_r.valid       <= decided.valid;
      prev_ctx_write_r   <= last_r.valid && last_r.ctx_write;
      prev_track_write_r <= last_r.valid && last_r.track_write;
      if (decide_valid_r) unreserved_r <= unreserved_nxt;
    end
    last_r.group         <= decided.group;
    last_r.ctx_write     <= decided.ctx_write;
    last_r.ctx           <= decided.ctx;
    last_r.created       <= decided.created;
    last_r.track_write   <= decided.track_write;
    last_r.track_slot    <= decided.track_slot;
    last_r.track         <= decided.track;
    last_r.alloc         <= decided.alloc;
    last_r.alloc_slot    <= decided.alloc_slot;
    last_r.alloc_index   <= decided.alloc_index;
    last_r.alloc_seq     <= decided.alloc_seq;
    last_r.release_valid <= decided.release_valid;
    last_r.release_slot  <= decided.release_slot;
    last_r.check_valid   <= decided.check_valid;
    last_r.free_valid    <= decided.free_valid;
    last_r.free_slot     <= decided.free_slot;
    last_r.dec_valid     <= decided.dec_valid;
    last_r.port          <= decided.port;
    last_r.dec           <= decided.dec;
    last_r.send_valid    <= decided.send_valid;
    last_r.send          <= decided.send;
    last_r.ctrl_valid    <= decided.ctrl_valid;
    last_r.ctrl_abort    <= decided.ctrl_abort;
    last_r.ctrl          <= decided.ctrl;
    last_r.arm_valid     <= decided.arm_valid;
    last_r.arm           <= decided.arm;
    last_r.fault_valid   <= decided.fault_valid;
    last_r.fault         <= decided.fault;
    last_r.rsp_valid     <= decided.rsp_valid;
    last_r.rsp           <= decided.rsp;
    last_r.count         <= decided.count;

    // Older write-back stages
    prev_group_r         <= last_r.group;
    prev_ctx_r           <= last_r.ctx;
    earlier_ctx_r        <= prev_ctx_r;
    prev_track_slot_r    <= last_r.track_slot;
    prev_track_r         <= last_r.track;
  end

  // ============================================================================
  // P6 write-back and outputs
  // ============================================================================

  // Control queue
  logic                           ctrl_pushed;
  logic        [CTRL_DROPS_W-1:0] ctrl_dropped;
  ctrl_count_t                    ctrl_used;

  inr_track_ctrl u_ctrl (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (last_r.valid && last_r.ctrl_valid),
      .i_abort     (last_r.ctrl_abort),
      .i_entry     (last_r.ctrl),
      .i_ctrl_free (i_ctrl_free),
      .o_pushed    (ctrl_pushed),
      .o_dropped   (ctrl_dropped),
      .o_used      (ctrl_used),
      .o_ctrl_valid(o_ctrl_valid),
      .o_ctrl      (o_ctrl)
  );

  // Context write-back
  assign o_wb_valid = last_r.valid;

  always_comb begin
    o_wb              = '0;
    o_wb.ctx_write    = last_r.ctx_write;
    o_wb.group        = last_r.group;
    o_wb.ctx          = last_r.ctx;
    o_wb.release_slot = last_r.release_valid;
    o_wb.slot         = last_r.release_slot;
    o_wb.check_group  = last_r.check_valid;
    o_wb.ctrl_used    = ctrl_used;
  end

  // Slot requests
  assign o_op_valid = last_r.valid && (last_r.alloc || last_r.free_valid);

  always_comb begin
    o_op       = '0;
    o_op.alloc = last_r.alloc;
    o_op.free  = last_r.free_valid;
    o_op.group = last_r.group;
    o_op.seq   = last_r.alloc_seq;
    if (last_r.alloc) begin
      o_op.slot = last_r.alloc_slot.slot;
      o_op.gen  = last_r.alloc_slot.gen;
    end else begin
      o_op.slot = last_r.free_slot.slot;
      o_op.gen  = last_r.free_slot.gen;
    end
  end

  // Decisions per ingress
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      o_dec_valid[port] = last_r.valid && last_r.dec_valid && last_r.port == ingress_t'(port);
      o_dec[port]       = last_r.dec;
    end
  end

  // Sends, arms, faults and responses
  assign o_send_valid    = last_r.valid && last_r.send_valid;
  assign o_send          = last_r.send;
  assign o_arm_valid     = last_r.valid && last_r.arm_valid;
  assign o_arm           = last_r.arm;
  assign o_fault_valid   = last_r.valid && last_r.fault_valid;
  assign o_fault         = last_r.fault;
  assign o_cmd_rsp_valid = last_r.valid && last_r.rsp_valid;
  assign o_cmd_rsp       = last_r.rsp;

  // NACKs and requests count when they enter the control queue
  always_comb begin
    o_count = last_r.valid ? last_r.count : '0;
    if (ctrl_pushed && last_r.ctrl.pkt.opcode == OPC_NACK) begin
      o_count.nack_no_slot = last_r.ctrl.pkt.nack_reason == NACK_NO_SLOT;
      o_count.nack_window  = last_r.ctrl.pkt.nack_reason == NACK_WINDOW;
      o_count.nack_stale   = last_r.ctrl.pkt.nack_reason == NACK_STALE;
    end
    o_count.retx_request = ctrl_pushed && last_r.ctrl.pkt.opcode == OPC_RETX_REQUEST;
    o_count.ctrl_dropped = ctrl_dropped;
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_no_event_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !i_pipe_valid);

  a_header_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide_valid_r && decide_in_r.evt.kind == EVT_HDR |=> $onehot(
      o_dec_valid
  ));

  a_decision_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid != '0 && last_r.dec.action != DEC_DROP |-> last_r.dec.child_count != '0);

  a_free_unreferenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_valid && o_op.free |-> last_r.track.sends == '0 && !last_r.track.free_pending);

  a_alloc_or_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(last_r.alloc && last_r.free_valid));

  // Allocation arms its deadline
  a_alloc_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_valid && o_op.alloc |-> o_arm_valid && !o_arm.per_group && !o_arm.disarm
      && o_arm.slot == o_op.slot && o_arm.gen == o_op.gen);

  a_unreserved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unreserved_r <= quota_t'(TRACK_SLOTS));
`endif

endmodule
