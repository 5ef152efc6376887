// ==============================================================================
// inr_track_decide.sv : event decision over context and track entry
// ==============================================================================

module inr_track_decide
  import inr_pkg::*;
  import inr_pipe_pkg::*;
  import inr_track_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_valid,
    input  decide_in_t   i_in,
    input  track_entry_t i_track_rdata,
    // verilator lint_off UNUSEDSIGNAL
    // Only the write-back fields of the last decision feed the next one
    input  decide_t      i_last,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         i_prev_track_write,
    input  slot_t        i_prev_track_slot,
    input  track_entry_t i_prev_track,
    input  quota_t       i_unreserved,
    input  retry_count_t i_retry_budget,
    output decide_t      o_out,
    output quota_t       o_unreserved
);

  // ============================================================================
  // Newest context and track entry
  // ============================================================================

  evt_t                        incoming;
  logic                        same_group;
  logic                        created_now;
  ctx_entry_t                  group_context;
  cfg_check_t                  check;
  logic         [WINDOW_W-1:0] index;
  logic         [WINDOW_W-1:0] index4;
  logic                        alloc_hit;
  slot_t                       slot;
  logic                        hit_last;
  logic                        hit_prev;
  track_entry_t                track;
  child_count_t                last_child;

  // Comparisons against the last event were made a stage earlier, so only
  // the selects sit between its registered result and this decision
  assign incoming = i_in.evt;
  assign same_group = i_in.same_group;
  assign created_now = same_group && i_last.created;
  assign group_context = same_group ? i_last.ctx : i_in.ctx;
  assign check = created_now ? i_in.check_create : i_in.check;
  assign last_child = created_now ? i_in.last_child_create : i_in.last_child;
  assign index = incoming.seq[WINDOW_W-1:0];
  assign index4 = index ^ WINDOW_W'(WINDOW / 2);

  // A slot that the last event allocated is not yet in i_in.ctx
  assign alloc_hit = incoming.kind == EVT_HDR && same_group && i_in.same_index && i_last.alloc;
  assign slot = alloc_hit ? i_last.alloc_slot.slot : i_in.track_slot;
  assign hit_last = i_last.valid && i_last.track_write
      && (alloc_hit || i_last.track_slot == i_in.track_slot);

  // The track read was issued in the cycle that wrote the previous entry, so
  // on hit_prev the RAM data is undefined and i_prev_track is used instead
  assign hit_prev = i_prev_track_write && i_prev_track_slot == i_in.track_slot;

  // Track entry bypass
  always_comb begin
    if (hit_last) track = i_last.track;
    else if (hit_prev) track = i_prev_track;
    else track = i_track_rdata;
  end

  // ============================================================================
  // Window position
  // ============================================================================

  logic          [WINDOW_W-1:0] last_low;
  logic                         last_in_window;
  logic                         last_base_idle;
  logic                         last_any_below;
  logic          [         3:0] advance;
  logic          [WINDOW_W-1:0] position;
  logic                         in_window;
  logic                         older;
  logic                         has_prev4;
  logic                         past_base;
  logic                         base_idle;
  logic                         any_below;
  window_entry_t                entry;
  entry_state_e                 state4;
  slot_t                        slot4;

  assign last_low = i_last.ctx.base[WINDOW_W-1:0];

  // Equality against the base, so no subtraction sits in the loop
  always_comb begin
    if (index >= last_low) begin
      last_in_window = incoming.seq[SEQ_W-1:WINDOW_W] == i_last.ctx.base[SEQ_W-1:WINDOW_W];
    end else begin
      last_in_window = i_in.seq_hi_less == i_last.ctx.base[SEQ_W-1:WINDOW_W];
    end

    // Base and below flags
    last_base_idle = 1'b0;
    last_any_below = 1'b0;
    for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
      last_base_idle = last_base_idle || (last_low == WINDOW_W'(slot_index)
          && i_last.ctx.entries[slot_index].state == ENTRY_IDLE);
      last_any_below = last_any_below || i_last.ctx.entries[slot_index].below;
    end
  end

  // Newest window fields
  assign in_window = same_group ? last_in_window : i_in.in_window;
  assign entry     = same_group ? i_last.ctx.entries[index] : i_in.entry;
  assign state4    = same_group ? i_last.ctx.entries[index4].state : i_in.state4;
  assign slot4     = same_group ? i_last.ctx.entries[index4].slot : i_in.slot4;
  assign base_idle = same_group ? last_base_idle : i_in.base_idle;
  assign any_below = same_group ? last_any_below : i_in.any_below;

  // Taken against the newest base, because the last event may have moved the
  // base past s - 4, which puts s + 4 at that entry
  assign position  = index - group_context.base[WINDOW_W-1:0];
  assign has_prev4 = in_window && position[WINDOW_W-1];
  assign past_base = in_window && position != '0;

  // The last event can have advanced the base by up to eight since the
  // distance was taken
  assign advance   = same_group ? i_last.ctx.base[3:0] - i_in.ctx.base[3:0] : 4'd0;

  // Older than the window
  always_comb begin
    if (created_now) older = i_in.older_create;
    else
      older = i_in.dist_window || (i_in.dist_older && !(i_in.dist_far && i_in.dist_low < advance));
    older = older && !in_window;
  end

  // ============================================================================
  // Releases known ahead of the decision
  // ============================================================================

  // Timer releases need nothing from the decision, so the base advance can
  // start from them early. The release of s - 4 at completion comes late and
  // selects between two advances taken in parallel.
  logic              exists;
  logic              owns_slot;
  logic              slot_timer_hit;
  logic              retention_hit;
  logic              deadline_hit;
  logic              plain_group_timer;
  logic [WINDOW-1:0] timer_released;
  logic [WINDOW-1:0] released_keep;
  logic              prev4_open;

  // Slot ownership and timer hits
  assign exists = group_context.state != GROUP_FREE;

  // An event of a slot still belongs to the entry only with the same slot
  // and generation, so an event of a freed or reallocated slot is ignored
  assign owns_slot = exists && in_window && entry.slot == incoming.slot
      && track.gen == incoming.gen;
  assign slot_timer_hit = incoming.kind == EVT_TIMER && owns_slot;
  assign retention_hit = slot_timer_hit && incoming.timer == TIMER_RETENTION
      && entry.state == ENTRY_RETAIN;
  assign deadline_hit = slot_timer_hit && entry.state inside {ENTRY_COLLECT, ENTRY_UPWAIT};
  assign plain_group_timer = incoming.kind == EVT_TIMER && incoming.timer == TIMER_GROUP && exists
      && incoming.seq != CLOSED_MARKER;
  assign prev4_open = has_prev4 && state4 inside {ENTRY_RETAIN, ENTRY_ABORTED, ENTRY_IDLE};

  // Entries released by timers
  always_comb begin
    for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
      timer_released[slot_index] = (retention_hit && index == WINDOW_W'(slot_index))
          || (plain_group_timer && (group_context.entries[slot_index].state == ENTRY_ABORTED
          || (base_idle && any_below && group_context.base[WINDOW_W-1:0] == WINDOW_W'(slot_index))));
      released_keep[slot_index] = incoming.kind != EVT_CMD
          && (group_context.entries[slot_index].state == ENTRY_RELEASED || timer_released[slot_index]);
    end
  end

  // ============================================================================
  // Event view and defaults
  // ============================================================================

  decide_view_t event_view;
  verdict_t     start;
  logic         candidate;
  rank_t        down_rank;

  // The first remaining candidate was taken by the event one stage ahead
  // when that event allocated
  assign candidate = i_last.valid && i_last.alloc;
  assign down_rank = group_context.root ? '0 : group_context.up_rank;

  // Event view
  assign event_view = '{
          evt: incoming,
          ctx: group_context,
          track: track,
          entry: entry,
          check: check,
          index: index,
          slot: slot,
          exists: exists,
          in_window: in_window,
          older: older,
          owns_slot: owns_slot,
          down_rank: down_rank,
          cand_valid: i_in.cand_valid[candidate],
          cand: i_in.cand[candidate],
          unreserved: i_unreserved,
          retry_budget: i_retry_budget,
          base_idle: base_idle,
          any_below: any_below,
          retention_hit: retention_hit,
          deadline_hit: deadline_hit,
          timer_released: timer_released
      };

  // Default verdict
  always_comb begin
    start = '0;
    start.ctx = group_context;
    start.track = track;
    start.unreserved = i_unreserved;
    start.abort_fault = FAULT_ABORT_RECEIVED;

    // Write-back defaults
    start.out.valid = i_valid;
    start.out.group = incoming.group;
    start.out.ctx_write = incoming.kind != EVT_RELEASE;
    start.out.track_slot = slot;
    start.out.port = incoming.port;
    start.out.dec_valid = incoming.kind == EVT_HDR;
    start.out.dec.action = DEC_DROP;
    start.out.alloc_index = index;
    start.out.alloc_seq = incoming.seq;

    // Fault record
    start.out.fault.group = incoming.group;
    start.out.fault.seq = incoming.seq;
    start.out.fault.rank = incoming.kind == EVT_HDR ? incoming.rank : '0;

    // Control packet to the sender
    start.out.ctrl.pkt.group = incoming.group;
    start.out.ctrl.pkt.seq = incoming.seq;
    start.out.ctrl.pkt.dtype = group_context.dtype;
    start.out.ctrl.pkt.op = group_context.op;
    start.out.ctrl.pkt.nack_reason = NACK_NONE;
    start.out.ctrl.pkt.down = !incoming.down;
    start.out.ctrl.pkt.rank = incoming.down ? group_context.up_rank : down_rank;
    start.out.ctrl.pkt.dest = incoming.down ? port_dest(group_context.parent_port) :
        port_dest(incoming.rank);
    start.out.ctrl.parent_port = group_context.parent_port;
    start.out.ctrl.up_rank = group_context.up_rank;

    // Send request
    start.out.send.group = incoming.group;
    start.out.send.seq = incoming.seq;
    start.out.send.op = group_context.op;
    start.out.send.slot = slot;
    start.out.send.gen = track.gen;
    start.out.send.elem_count = track.elem_count;
  end

  // ============================================================================
  // Decision by event kind
  // ============================================================================

  verdict_t header_verdict;
  verdict_t slot_verdict;
  verdict_t timer_verdict;
  verdict_t command_verdict;
  verdict_t event_verdict;

  // Decoders per event kind
  inr_track_decide_header u_header (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_view   (event_view),
      .i_verdict(start),
      .o_verdict(header_verdict)
  );

  inr_track_decide_slot u_slot (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_view   (event_view),
      .i_verdict(start),
      .o_verdict(slot_verdict)
  );

  inr_track_decide_timer u_timer (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_view   (event_view),
      .i_verdict(start),
      .o_verdict(timer_verdict)
  );

  inr_track_decide_command u_command (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_view   (event_view),
      .i_verdict(start),
      .o_verdict(command_verdict)
  );

  // Select by kind
  always_comb begin
    unique case (incoming.kind)
      EVT_HDR: event_verdict = header_verdict;
      EVT_DONE, EVT_SLOT, EVT_RELEASE: event_verdict = slot_verdict;
      EVT_TIMER, EVT_CHECK: event_verdict = timer_verdict;
      EVT_CMD: event_verdict = command_verdict;
      default: event_verdict = start;
    endcase
  end

  // ============================================================================
  // Steps shared by every kind
  // ============================================================================

  // Each step reads only some fields of the view and the context
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic send_req_t up_send(input send_req_t send, input ctx_entry_t ctx);
    send.dtype = is_int_type(ctx.dtype) ? DT_INT32 : DT_FP32;
    send.rank  = ctx.up_rank;
    send.dest  = port_dest(ctx.parent_port);
    return send;
  endfunction

  function automatic verdict_t resend_up(input decide_view_t view, input verdict_t verdict);
    verdict.out.send_valid   = 1'b1;
    verdict.out.send         = up_send(verdict.out.send, view.ctx);
    verdict.out.send.kind    = SEND_RESEND;
    verdict.track.sends      = view.track.sends + 1'b1;
    verdict.out.track_write  = 1'b1;
    verdict.out.count.resend = 1'b1;
    return verdict;
  endfunction

  function automatic verdict_t merge(input decide_view_t view, input verdict_t verdict);
    slot_t merge_slot;

    merge_slot = verdict.ctx.entries[view.index].slot;
    verdict.out.dec = '{
        action: DEC_MERGE,
        slot: merge_slot,
        gen: verdict.track.gen,
        child_count: view.ctx.child_count,
        dtype: view.ctx.dtype
    };
    verdict.track.bitmap[view.evt.rank] = 1'b1;
    verdict.track.arrived = verdict.track.arrived + 1'b1;
    verdict.out.track_write = 1'b1;
    verdict.out.track_slot = merge_slot;
    return verdict;
  endfunction

  // Root multicast or partial up
  function automatic verdict_t completion(input decide_view_t view, input verdict_t verdict);
    slot_t merge_slot;

    merge_slot                  = verdict.ctx.entries[view.index].slot;
    verdict.track.data_complete = 1'b0;
    verdict.track.sends         = verdict.track.sends + 1'b1;
    verdict.out.send_valid      = 1'b1;
    verdict.out.send.slot       = merge_slot;
    verdict.out.send.gen        = verdict.track.gen;
    verdict.out.send.elem_count = verdict.track.elem_count;
    if (view.ctx.root) begin
      verdict.ctx.entries[view.index].state = ENTRY_RETAIN;
      verdict.out.send = down_send(verdict.out.send, view.ctx, '0);
      verdict.out.send.kind = SEND_ROOT_MCAST;
      verdict.out.arm_valid = 1'b1;
      verdict.out.arm =
          slot_arm(TIMER_RETENTION, merge_slot, verdict.track.gen, view.evt.group, view.evt.seq);
    end else begin
      verdict.ctx.entries[view.index].state = ENTRY_UPWAIT;
      verdict.out.send = up_send(verdict.out.send, view.ctx);
      verdict.out.send.kind = SEND_UP_PARTIAL;
    end
    return verdict;
  endfunction

  function automatic verdict_t abort_operation(input decide_view_t view, input verdict_t verdict);
    logic held;

    held = holds_slot(view.entry.state);
    verdict.free_entry = held;
    verdict.ctx.entries[view.index].state = ENTRY_ABORTED;
    verdict.ctx.entries[view.index].below = view.entry.below || verdict.opened_below;
    verdict.out = children_packet(verdict.out, OPC_ABORT, view.down_rank, view.ctx.children);
    verdict.out.ctrl_abort = 1'b1;
    verdict.out.ctrl.with_up = verdict.abort_up && !view.ctx.root;
    verdict.out.fault_valid = 1'b1;
    verdict.out.fault.kind = verdict.abort_fault;
    verdict.out.fault.slot = held ? view.entry.slot : '0;
    verdict.out.arm_valid = 1'b1;
    verdict.out.arm = group_arm(view.evt.group, GROUP_MARKER);
    verdict.out.count.aborted = 1'b1;
    return verdict;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  verdict_t outcome;
  logic     complete;

  // The child count less one is compared, so no increment sits ahead of it
  assign complete = event_verdict.accept
      && (event_verdict.out.alloc ? last_child == '0 : track.arrived == last_child);

  // Shared steps in order
  always_comb begin
    outcome = event_verdict;
    if (outcome.resend) outcome = resend_up(event_view, outcome);
    if (outcome.accept) outcome = merge(event_view, outcome);
    if (complete) outcome = completion(event_view, outcome);
    if (outcome.abort_now) outcome = abort_operation(event_view, outcome);

    // An entry past an IDLE base that opens from below arms the group deadline,
    // unless an abort already did. A root completion holds the arm port for its
    // retention deadline, so a check event is requested to arm it later.
    if (outcome.opened_below && past_base && base_idle && !outcome.abort_now) begin
      if (outcome.out.arm_valid) begin
        outcome.out.check_valid = 1'b1;
      end else begin
        outcome.out.arm_valid = 1'b1;
        outcome.out.arm       = group_arm(incoming.group, GROUP_MARKER);
      end
    end

    outcome.out.track = outcome.track;
  end

  // ============================================================================
  // Quota accounting, base advance and closed period
  // ============================================================================

  // Every child has now proven receipt of the result of s - 4, or has closed
  // it without ever opening it here
  logic release4;
  logic free_prev4;

  assign release4   = complete && prev4_open;
  assign free_prev4 = release4 && state4 == ENTRY_RETAIN;

  logic                            release_any;
  logic                            apply;
  logic       [SEQ_W-WINDOW_W-1:0] base_high_next;
  ctx_entry_t                      settled;
  logic                            closed_start;
  decide_t                         final_out;

  // Releases and base advance
  assign release_any = outcome.free_entry || free_prev4;
  assign apply = incoming.kind != EVT_RELEASE && outcome.ctx.state != GROUP_FREE;
  assign base_high_next = same_group ? i_last.ctx.base[SEQ_W-1:WINDOW_W] + 1'b1
                                     : i_in.base_high_next;

  inr_track_window u_window (
      .i_apply         (apply),
      .i_ctx           (outcome.ctx),
      .i_own_left      (group_context.own_left),
      .i_shared_held   (group_context.shared_held),
      .i_unreserved    (i_unreserved),
      .i_unreserved_evt(outcome.unreserved),
      .i_alloc         (outcome.out.alloc),
      .i_release       (release_any),
      .i_release4      (release4),
      .i_index4        (index4),
      .i_released      (released_keep),
      .i_base_high_next(base_high_next),
      .o_ctx           (settled),
      .o_closed_start  (closed_start),
      .o_unreserved    (o_unreserved)
  );

  // Closed period and response
  always_comb begin
    final_out = outcome.out;
    final_out.release_valid = release_any;
    final_out.release_slot = outcome.free_entry ? entry.slot : slot4;
    final_out.ctx = settled;
    if (closed_start) begin
      final_out.ctx.closed = 1'b1;
      final_out.arm_valid  = 1'b1;
      final_out.arm        = group_arm(incoming.group, CLOSED_MARKER);
    end
    final_out.rsp.state = final_out.ctx.state;
  end

  assign o_out = final_out;

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  logic uses_entry_slot;

  assign uses_entry_slot = i_valid && incoming.kind == EVT_HDR && group_context.state != GROUP_FREE && in_window
      && holds_slot(
      entry.state
  );

  a_entry_slot_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) uses_entry_slot |-> entry.slot == slot);

  a_alloc_bypassed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && alloc_hit |-> hit_last);

  a_send_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && outcome.out.send_valid |-> outcome.track.sends != '0);

  a_quota_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && incoming.kind != EVT_RELEASE && outcome.ctx.state != GROUP_FREE
      |-> o_unreserved <= quota_t'(SLOTS) && settled.own_left <= outcome.ctx.quota);

  // One arm per event
  a_one_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && closed_start |-> !outcome.out.arm_valid && !outcome.out.check_valid);

  // Closed group keeps its marker
  a_closed_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && group_context.closed && outcome.out.arm_valid && outcome.out.arm.per_group
      |-> outcome.out.arm.seq == CLOSED_MARKER);

  // IDLE entries never below
  for (genvar slot_index = 0; slot_index < WINDOW; slot_index++) begin : g_below_assert
    a_idle_not_below :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && settled.state != GROUP_FREE && settled.entries[slot_index].state == ENTRY_IDLE
        |-> !settled.entries[slot_index].below);
  end

  // Released entries known early
  logic [WINDOW-1:0] released_state;

  always_comb begin
    for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
      released_state[slot_index] = outcome.ctx.entries[slot_index].state == ENTRY_RELEASED
          || (release4 && index4 == WINDOW_W'(slot_index));
    end
  end

  a_released_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && apply && incoming.kind != EVT_CMD |-> released_state == (released_keep
      | (release4 ? WINDOW'(1) << index4 : '0)));

  // Base entry never RELEASED
  a_base_not_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && exists |-> group_context.entries[group_context.base[WINDOW_W-1:0]].state != ENTRY_RELEASED);

  c_track_written_at_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && hit_prev && !hit_last);

  a_release_holds_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && outcome.free_entry |-> !free_prev4);
`endif

endmodule
