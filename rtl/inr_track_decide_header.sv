// ==============================================================================
// inr_track_decide_header.sv : decision on packets from children and parent
// ==============================================================================

module inr_track_decide_header
  import inr_pkg::*;
  import inr_pipe_pkg::*;
  import inr_track_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_valid,
    input  decide_view_t i_view,
    input  verdict_t     i_verdict,
    output verdict_t     o_verdict
);

  // Each function reads only the view fields of its own event
  /* verilator lint_off UNUSEDSIGNAL */

  // ============================================================================
  // Helpers
  // ============================================================================

  function automatic decide_t nack_packet(input decide_t out, input nack_reason_e reason);
    out.ctrl_valid           = 1'b1;
    out.ctrl.pkt.opcode      = OPC_NACK;
    out.ctrl.pkt.nack_reason = reason;
    return out;
  endfunction

  function automatic decide_t stale_packet(input decide_t out);
    out             = nack_packet(out, NACK_STALE);
    out.fault_valid = 1'b1;
    out.fault.kind  = FAULT_STALE;
    return out;
  endfunction

  // ABORT back to the sender
  function automatic decide_t abort_reply(input decide_t out);
    out.ctrl_valid      = 1'b1;
    out.ctrl_abort      = 1'b1;
    out.ctrl.pkt.opcode = OPC_ABORT;
    return out;
  endfunction

  // ============================================================================
  // Contribution
  // ============================================================================

  function automatic verdict_t open_entry(input decide_view_t view, input verdict_t verdict);
    verdict.out.alloc = 1'b1;
    verdict.out.alloc_slot = view.cand;
    verdict.ctx.entries[view.index] = '{state: ENTRY_COLLECT, below: 1'b1, slot: view.cand.slot};

    // Fresh track entry
    verdict.track = '0;
    verdict.track.group = view.evt.group;
    verdict.track.seq = view.evt.seq;
    verdict.track.gen = view.cand.gen;
    verdict.track.elem_count = view.evt.elem_count;
    verdict.track.retries_left = view.retry_budget;
    verdict.accept = 1'b1;
    verdict.opened_below = 1'b1;

    // With no retry budget, the abort deadline is armed in place of the retry chain
    verdict.out.arm_valid = 1'b1;
    verdict.out.arm = slot_arm(
        view.retry_budget == '0 ? TIMER_ABORT : TIMER_RETRY,
        view.cand.slot,
        view.cand.gen,
        view.evt.group,
        view.evt.seq
    );
    return verdict;
  endfunction

  function automatic verdict_t idle_contribution(input decide_view_t view, input verdict_t verdict);
    if (view.ctx.state == GROUP_CLOSING) begin
      verdict.out = stale_packet(verdict.out);
    end else if ((view.ctx.own_left != '0 || view.unreserved != '0) && view.cand_valid) begin
      verdict = open_entry(view, verdict);
    end else begin
      verdict.out = nack_packet(verdict.out, NACK_NO_SLOT);
    end
    return verdict;
  endfunction

  // Replay the retained result
  function automatic verdict_t retained_contribution(input decide_view_t view,
                                                     input verdict_t verdict);
    if (!view.track.data_complete) begin
      verdict.out.count.duplicate = 1'b1;
    end else if (view.track.poison) begin
      verdict.out             = abort_reply(verdict.out);
      verdict.out.fault_valid = 1'b1;
      verdict.out.fault.kind  = FAULT_POISONED_RETAIN;
      verdict.out.fault.slot  = view.entry.slot;
    end else begin
      verdict.out.send_valid   = 1'b1;
      verdict.out.send.kind    = SEND_REPLAY;
      verdict.out.send.dtype   = view.ctx.dtype;
      verdict.out.send.rank    = view.down_rank;
      verdict.out.send.dest    = port_dest(view.evt.rank);
      verdict.out.send.flags   = view.track.flags;
      verdict.track.sends      = view.track.sends + 1'b1;
      verdict.out.track_write  = 1'b1;
      verdict.out.count.replay = 1'b1;
    end
    return verdict;
  endfunction

  function automatic verdict_t contribution(input decide_view_t view, input verdict_t verdict);
    if (view.evt.down) begin
      verdict.out.count.unexpected = 1'b1;
    end else if (!view.in_window) begin
      verdict.out             = nack_packet(verdict.out, view.older ? NACK_STALE : NACK_WINDOW);
      verdict.out.fault_valid = view.older;
      verdict.out.fault.kind  = FAULT_STALE;
    end else begin
      unique case (view.entry.state)
        ENTRY_IDLE: verdict = idle_contribution(view, verdict);
        ENTRY_COLLECT: begin
          if (view.track.bitmap[view.evt.rank]) verdict.out.count.duplicate = 1'b1;
          else verdict.accept = 1'b1;
        end
        ENTRY_UPWAIT: verdict.out.count.duplicate = 1'b1;
        ENTRY_RETAIN: verdict = retained_contribution(view, verdict);
        ENTRY_ABORTED: verdict.out = abort_reply(verdict.out);
        default: verdict.out = stale_packet(verdict.out);
      endcase
    end
    return verdict;
  endfunction

  // ============================================================================
  // Packets from the parent
  // ============================================================================

  // Store and forward RESULT
  function automatic verdict_t result(input decide_view_t view, input verdict_t verdict);
    if (view.evt.down && view.in_window && view.entry.state == ENTRY_UPWAIT) begin
      verdict.out.dec = '{
          action: DEC_STORE,
          slot: view.slot,
          gen: view.track.gen,
          child_count: view.ctx.child_count,
          dtype: view.ctx.dtype
      };
      verdict.out.send_valid = 1'b1;
      verdict.out.send = down_send(verdict.out.send, view.ctx, view.down_rank);
      verdict.out.send.kind = SEND_RESULT_MCAST;
      verdict.out.send.flags = view.evt.flags;
      verdict.ctx.entries[view.index].state = ENTRY_RETAIN;
      verdict.track.flags = view.evt.flags;
      verdict.track.data_complete = 1'b0;
      verdict.track.sends = view.track.sends + 1'b1;
      verdict.out.track_write = 1'b1;
      verdict.out.arm_valid = 1'b1;
      verdict.out.arm =
          slot_arm(TIMER_RETENTION, view.slot, view.track.gen, view.evt.group, view.evt.seq);
    end else begin
      verdict.out.count.unexpected = 1'b1;
    end
    return verdict;
  endfunction

  // The parent's request resends a complete partial at once, and one for an
  // operation that never opened here is passed on to the children
  function automatic verdict_t retransmit_request(input decide_view_t view,
                                                  input verdict_t verdict);
    if (!view.evt.down) begin
      verdict.out.count.unexpected = 1'b1;
    end else if (view.in_window && view.entry.state == ENTRY_UPWAIT
                 && view.track.data_complete) begin
      verdict.resend = 1'b1;
    end else if (view.in_window && view.entry.state == ENTRY_IDLE) begin
      verdict.out =
          children_packet(verdict.out, OPC_RETX_REQUEST, view.down_rank, view.ctx.children);
    end else begin
      verdict.out.count.unexpected = 1'b1;
    end
    return verdict;
  endfunction

  // No slot or window reasons wait for the next retry
  function automatic verdict_t nack(input decide_view_t view, input verdict_t verdict);
    if (view.evt.down && view.in_window && view.entry.state == ENTRY_UPWAIT) begin
      if (view.evt.nack_reason == NACK_STALE) begin
        verdict.abort_now   = 1'b1;
        verdict.abort_fault = FAULT_ABORT_RECEIVED;
      end
    end else begin
      verdict.out.count.unexpected = 1'b1;
    end
    return verdict;
  endfunction

  // Abort an open entry
  function automatic verdict_t abort_packet(input decide_view_t view, input verdict_t verdict);
    if (view.in_window && view.entry.state inside {ENTRY_IDLE, ENTRY_COLLECT, ENTRY_UPWAIT}) begin
      verdict.abort_now    = 1'b1;
      verdict.abort_up     = !view.evt.down;
      verdict.abort_fault  = FAULT_ABORT_RECEIVED;
      verdict.opened_below = !view.evt.down && view.entry.state == ENTRY_IDLE;
    end else begin
      verdict.out.count.unexpected = 1'b1;
    end
    return verdict;
  endfunction

  // ============================================================================
  // Header checks and opcode dispatch
  // ============================================================================

  function automatic verdict_t header(input decide_view_t view, input verdict_t verdict);
    logic is_data;
    logic count_ok;

    is_data = view.evt.opcode inside {OPC_CONTRIBUTION, OPC_RESULT};
    count_ok = !(view.in_window && holds_slot(view.entry.state)) ||
        view.evt.elem_count == view.track.elem_count;

    // Checks in priority order
    if (!view.exists || (!view.evt.down && !view.check.member)
        || (view.evt.down && view.check.root)) begin
      verdict.out.fault_valid = 1'b1;
      verdict.out.fault.kind = FAULT_HDR_MEMBERSHIP;
      verdict.out.count.membership = 1'b1;
    end else if (is_data && !view.check.type_ok) begin
      verdict.out.fault_valid = 1'b1;
      verdict.out.fault.kind  = FAULT_HDR_TYPE;
      verdict.out.count.dtype = 1'b1;
    end else if (is_data && !view.check.op_ok) begin
      verdict.out.fault_valid = 1'b1;
      verdict.out.fault.kind = FAULT_HDR_OPERATOR;
      verdict.out.count.op = 1'b1;
    end else if (is_data && !count_ok) begin
      verdict.out.fault_valid = 1'b1;
      verdict.out.fault.kind = FAULT_COUNT_MISMATCH;
      verdict.out.count.count_mismatch = 1'b1;
    end else if (view.ctx.state == GROUP_CLOSING && view.ctx.closed) begin
      verdict.out = stale_packet(verdict.out);
    end else begin
      unique case (view.evt.opcode)
        OPC_CONTRIBUTION: verdict = contribution(view, verdict);
        OPC_RESULT: verdict = result(view, verdict);
        OPC_RETX_REQUEST: verdict = retransmit_request(view, verdict);
        OPC_NACK: verdict = nack(view, verdict);
        OPC_ABORT: verdict = abort_packet(view, verdict);
        default: verdict.out.count.unexpected = 1'b1;
      endcase
    end
    return verdict;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Headers only
  always_comb begin
    if (i_view.evt.kind == EVT_HDR) o_verdict = header(i_view, i_verdict);
    else o_verdict = i_verdict;
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  // Slot only for IDLE
  a_alloc_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && o_verdict.out.alloc
      |-> i_view.evt.kind == EVT_HDR && i_view.entry.state == ENTRY_IDLE && i_view.cand_valid);

  // Child merged once
  a_accept_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && o_verdict.accept && !o_verdict.out.alloc
      |-> i_view.entry.state == ENTRY_COLLECT && !i_view.track.bitmap[i_view.evt.rank]);
`endif

endmodule
