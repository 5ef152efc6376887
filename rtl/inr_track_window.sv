// ==============================================================================
// inr_track_window.sv : window base advance and closed-period start
// ==============================================================================

module inr_track_window
  import inr_pkg::*;
  import inr_pipe_pkg::*;
(
    input  logic                            i_apply,
    input  ctx_entry_t                      i_ctx,
    input  logic       [SEQ_W-WINDOW_W-1:0] i_base_high_next,
    output ctx_entry_t                      o_ctx,
    output logic                            o_closed_start
);

  localparam int HIGH_W = SEQ_W - WINDOW_W;

  logic [WINDOW_W-1:0] base_low;
  logic [  HIGH_W-1:0] base_high;
  logic [  WINDOW-1:0] released;
  logic [  WINDOW-1:0] passed;
  logic [  WINDOW_W:0] count;
  logic [  WINDOW_W:0] low_sum;
  logic                any_busy;

  assign base_low  = i_ctx.base[WINDOW_W-1:0];
  assign base_high = i_ctx.base[SEQ_W-1:WINDOW_W];

  // ============================================================================
  // Released entries from the base on
  // ============================================================================

  always_comb begin
    for (int offset = 0; offset < WINDOW; offset++) begin
      released[offset] = i_ctx.entries[WINDOW_W'(base_low+WINDOW_W'(offset))].state
          == ENTRY_RELEASED;
    end

    passed = '0;
    count  = '0;
    for (int offset = 0; offset < WINDOW; offset++) begin
      passed[offset] = (offset == 0) ? released[0] : passed[offset-1] && released[offset];
      count = count + (WINDOW_W + 1)'(passed[offset]);
    end
  end

  // ============================================================================
  // Advance
  // ============================================================================

  // The base is kept as high and low parts, so the advance is a three-bit
  // add. The incremented high part comes in ready, taken before the loop.
  assign low_sum = {1'b0, base_low} + count;

  always_comb begin
    o_ctx = i_ctx;
    if (i_apply) begin
      for (int offset = 0; offset < WINDOW; offset++) begin
        if (passed[offset]) o_ctx.entries[WINDOW_W'(base_low+WINDOW_W'(offset))].state = ENTRY_IDLE;
      end
      o_ctx.base = {low_sum[WINDOW_W] ? i_base_high_next : base_high, low_sum[WINDOW_W-1:0]};
    end
  end

  // ============================================================================
  // Closed period
  // ============================================================================

  // Released entries are not busy, so the check does not wait for the advance
  always_comb begin
    any_busy = 1'b0;
    for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
      any_busy = any_busy || i_ctx.entries[slot_index].state inside
          {ENTRY_COLLECT, ENTRY_UPWAIT, ENTRY_RETAIN, ENTRY_ABORTED};
    end
  end

  assign o_closed_start = i_apply && i_ctx.state == GROUP_CLOSING && !i_ctx.closed && !any_busy;

endmodule
