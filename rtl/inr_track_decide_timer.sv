// ==============================================================================
// inr_track_decide_timer.sv : decision on deadlines and group checks
// ==============================================================================

module inr_track_decide_timer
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
  // Timers
  // ============================================================================

  // Retries share one budget across COLLECT and UPWAIT. A retry in UPWAIT
  // before the partial has left keeps its unit.
  function automatic verdict_t retry(input decide_view_t view, input verdict_t verdict);
    if (view.entry.state == ENTRY_COLLECT) begin
      verdict.track.retries_left = view.track.retries_left - 1'b1;
      verdict.out.track_write = 1'b1;
      verdict.out = children_packet(verdict.out, OPC_RETX_REQUEST, view.down_rank,
                                    view.ctx.children & ~view.track.bitmap);
    end else if (view.track.data_complete) begin
      verdict.track.retries_left = view.track.retries_left - 1'b1;
      verdict.resend = 1'b1;
    end
    return verdict;
  endfunction

  // The group deadline releases every ABORTED entry, and an IDLE base entry
  // once an entry past it was opened from below
  function automatic verdict_t timer(input decide_view_t view, input verdict_t verdict);
    if (view.retention_hit) verdict.free_entry = 1'b1;

    // Abort deadline
    if (view.deadline_hit && view.evt.timer == TIMER_ABORT) begin
      verdict.abort_now   = 1'b1;
      verdict.abort_up    = 1'b1;
      verdict.abort_fault = FAULT_ABORT_TIMEOUT;
    end

    // Retry deadline
    if (view.deadline_hit && view.evt.timer == TIMER_RETRY && view.track.retries_left != '0) begin
      verdict = retry(view, verdict);
    end

    // End of the closed period
    if (view.evt.timer == TIMER_GROUP && view.exists && view.evt.seq == CLOSED_MARKER) begin
      if (view.ctx.state == GROUP_CLOSING && view.ctx.closed) begin
        verdict.ctx.state  = GROUP_FREE;
        verdict.unreserved = view.unreserved + view.ctx.quota;
      end
    end

    // Apply timer releases
    for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
      if (view.timer_released[slot_index]) verdict.ctx.entries[slot_index].state = ENTRY_RELEASED;
    end
    return verdict;
  endfunction

  // ============================================================================
  // Group check after a deadline that could not be armed at once
  // ============================================================================

  function automatic verdict_t group_check(input decide_view_t view, input verdict_t verdict);
    if (view.exists && !view.ctx.closed && view.base_idle && view.any_below) begin
      verdict.out.arm_valid = 1'b1;
      verdict.out.arm       = group_arm(view.evt.group, GROUP_MARKER);
    end
    return verdict;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ============================================================================
  // Dispatch
  // ============================================================================

  always_comb begin
    unique case (i_view.evt.kind)
      EVT_TIMER: o_verdict = timer(i_view, i_verdict);
      EVT_CHECK: o_verdict = group_check(i_view, i_verdict);
      default:   o_verdict = i_verdict;
    endcase
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  // Retry asks missing children
  a_request_missing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_view.evt.kind == EVT_TIMER && o_verdict.out.ctrl_valid
      |-> o_verdict.out.ctrl.pkt.dest != '0 && (o_verdict.out.ctrl.pkt.dest & i_view.track.bitmap) == '0);

  // Budget spent only when left
  a_budget_spent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_view.evt.kind == EVT_TIMER
      && o_verdict.track.retries_left != i_view.track.retries_left
      |-> i_view.track.retries_left != '0
      && o_verdict.track.retries_left == i_view.track.retries_left - 1'b1);
`endif

endmodule
