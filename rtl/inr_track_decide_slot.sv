// ==============================================================================
// inr_track_decide_slot.sv : decision on send-done, slot and release events
// ==============================================================================

module inr_track_decide_slot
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
  // Send-done
  // ============================================================================

  function automatic verdict_t send_done(input decide_view_t view, input verdict_t verdict);
    logic phase_send;

    // Return the reference
    verdict.out.track_write = 1'b1;
    verdict.track.sends     = view.track.sends - 1'b1;
    if (verdict.track.sends == '0 && view.track.free_pending) begin
      verdict.out.free_valid     = 1'b1;
      verdict.out.free_slot      = '{slot: view.slot, gen: view.track.gen};
      verdict.track.free_pending = 1'b0;
    end

    // A send-done changes the operation only while the entry still holds it in the phase
    // that started the send.
    phase_send = (view.evt.send_kind == SEND_UP_PARTIAL && view.entry.state == ENTRY_UPWAIT)
        || (view.evt.send_kind inside {SEND_ROOT_MCAST, SEND_RESULT_MCAST}
        && view.entry.state == ENTRY_RETAIN);
    if (view.owns_slot && phase_send) begin
      if (view.evt.poisoned) begin
        verdict.abort_now   = 1'b1;
        verdict.abort_up    = view.entry.state != ENTRY_RETAIN;
        verdict.abort_fault = FAULT_POISON;
      end else if (view.evt.sent) begin
        verdict.track.data_complete = 1'b1;
        if (view.evt.send_kind == SEND_ROOT_MCAST) verdict.track.flags = view.evt.flags;
      end
    end
    return verdict;
  endfunction

  // ============================================================================
  // Truncation and memory errors
  // ============================================================================

  // A retained result is only marked poisoned, so that the children that
  // ask for it again get an ABORT
  function automatic verdict_t slot_event(input decide_view_t view, input verdict_t verdict);
    if (view.owns_slot && holds_slot(view.entry.state)) begin
      if (view.entry.state == ENTRY_RETAIN) begin
        if (view.evt.slot_evt == SLOT_EVT_TRUNCATED) begin
          verdict.out.fault_valid = 1'b1;
          verdict.out.fault.kind  = FAULT_TRUNCATED;
          verdict.out.fault.slot  = view.evt.slot;
        end else begin
          verdict.track.poison    = 1'b1;
          verdict.out.track_write = 1'b1;
        end
      end else begin
        // Abort an operation in progress
        verdict.abort_now = 1'b1;
        verdict.abort_up = 1'b1;
        verdict.abort_fault = view.evt.slot_evt == SLOT_EVT_TRUNCATED ? FAULT_TRUNCATED :
            FAULT_POISON;
      end
    end
    return verdict;
  endfunction

  // ============================================================================
  // Slot release after the operation let go of it
  // ============================================================================

  function automatic verdict_t slot_release(input decide_view_t view, input verdict_t verdict);
    // Free now or after sends
    verdict.out.track_write = 1'b1;
    if (view.track.sends == '0) begin
      verdict.out.free_valid     = 1'b1;
      verdict.out.free_slot      = '{slot: view.slot, gen: view.track.gen};
      verdict.track.free_pending = 1'b0;
    end else begin
      verdict.track.free_pending = 1'b1;
    end

    // Disarm the retention deadline
    verdict.out.arm_valid  = 1'b1;
    verdict.out.arm        = slot_arm(TIMER_RETENTION, view.slot, view.track.gen, '0, '0);
    verdict.out.arm.disarm = 1'b1;
    return verdict;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ============================================================================
  // Dispatch
  // ============================================================================

  always_comb begin
    unique case (i_view.evt.kind)
      EVT_DONE: o_verdict = send_done(i_view, i_verdict);
      EVT_SLOT: o_verdict = slot_event(i_view, i_verdict);
      EVT_RELEASE: o_verdict = slot_release(i_view, i_verdict);
      default: o_verdict = i_verdict;
    endcase
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  // Send-done has a send
  a_send_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_view.evt.kind == EVT_DONE |-> i_view.track.sends != '0);

  // Free only when unsent
  a_free_unsent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && o_verdict.out.free_valid
      |-> o_verdict.track.sends == '0 && !o_verdict.track.free_pending);
`endif

endmodule
