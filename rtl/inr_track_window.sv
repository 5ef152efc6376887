// ==============================================================================
// inr_track_window.sv : quota accounting, base advance and closed-period start
// ==============================================================================

module inr_track_window
  import inr_pkg::*;
  import inr_pipe_pkg::*;
(
    input  logic                            i_apply,
    input  ctx_entry_t                      i_ctx,
    input  quota_t                          i_own_left,
    input  quota_t                          i_shared_held,
    input  quota_t                          i_unreserved,
    input  quota_t                          i_unreserved_evt,
    input  logic                            i_alloc,
    input  logic                            i_release,
    input  logic                            i_release4,
    input  logic       [      WINDOW_W-1:0] i_index4,
    input  logic       [        WINDOW-1:0] i_released,
    input  logic       [SEQ_W-WINDOW_W-1:0] i_base_high_next,
    output ctx_entry_t                      o_ctx,
    output logic                            o_closed_start,
    output quota_t                          o_unreserved
);

  // ============================================================================
  // Quota accounting
  // ============================================================================

  // Allocation takes the own quota first and a release gives to the shared
  // pool first. Both ends are taken in parallel and selected, because the
  // allocation and release decisions come last.
  logic   alloc_own;
  logic   alloc_shared;
  logic   release_shared;
  logic   release_own;
  quota_t own_less;
  quota_t own_more;
  quota_t shared_less;
  quota_t shared_more;
  quota_t unreserved_less;
  quota_t unreserved_more;
  quota_t own_left;
  quota_t shared_held;

  // Own or shared quota
  assign alloc_own       = i_alloc && i_own_left != '0;
  assign alloc_shared    = i_alloc && i_own_left == '0;
  assign release_shared  = i_release && (i_shared_held != '0 || alloc_shared);
  assign release_own     = i_release && !release_shared;

  // Both ends in parallel
  assign own_less        = i_own_left - 1'b1;
  assign own_more        = i_own_left + 1'b1;
  assign shared_less     = i_shared_held - 1'b1;
  assign shared_more     = i_shared_held + 1'b1;
  assign unreserved_less = i_unreserved - 1'b1;
  assign unreserved_more = i_unreserved + 1'b1;

  // Select by decision
  always_comb begin
    own_left    = i_ctx.own_left;
    shared_held = i_ctx.shared_held;
    if (alloc_own && !release_own) own_left = own_less;
    else if (release_own && !alloc_own) own_left = own_more;
    if (alloc_shared && !release_shared) shared_held = shared_more;
    else if (release_shared && !alloc_shared) shared_held = shared_less;

    // Unreserved pool
    o_unreserved = i_unreserved_evt;
    if (alloc_shared && !release_shared) o_unreserved = unreserved_less;
    else if (release_shared && !alloc_shared) o_unreserved = unreserved_more;
  end

  // ============================================================================
  // Entry order from the base
  // ============================================================================

  // ahead[i][j] is set when entry j lies between the base and entry i. It
  // depends on the base alone, so it is ready before the released entries.
  logic [WINDOW_W-1:0]               base_low;
  logic [  WINDOW-1:0][WINDOW_W-1:0] offset;
  logic [  WINDOW-1:0][  WINDOW-1:0] ahead;

  assign base_low = i_ctx.base[WINDOW_W-1:0];

  // Offsets from the base
  always_comb begin
    for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
      offset[slot_index] = WINDOW_W'(slot_index) - base_low;
    end
    for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
      for (int other = 0; other < WINDOW; other++) begin
        ahead[slot_index][other] = offset[other] < offset[slot_index];
      end
    end
  end

  // ============================================================================
  // Advance
  // ============================================================================

  // The base moves to the first entry that is not released, and a run that
  // passes the last entry carries into the high part. The incremented high
  // part comes in ready, taken before the decision.
  function automatic ctx_entry_t advance(input ctx_entry_t ctx, input logic [WINDOW-1:0] released);
    ctx_entry_t                result;
    logic       [  WINDOW-1:0] passed;
    logic       [  WINDOW-1:0] first;
    logic       [WINDOW_W-1:0] new_low;
    result  = ctx;
    new_low = base_low;

    // Passed and first entries
    for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
      passed[slot_index] = released[slot_index] && (&(released | ~ahead[slot_index]));
      first[slot_index]  = !released[slot_index] && (&(released | ~ahead[slot_index]));
    end

    // Move the base
    for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
      if (first[slot_index]) new_low = WINDOW_W'(slot_index);
      if (passed[slot_index]) begin
        result.entries[slot_index].state = ENTRY_IDLE;
        result.entries[slot_index].below = 1'b0;
      end
    end
    result.base = {passed[WINDOW-1] ? i_base_high_next : ctx.base[SEQ_W-1:WINDOW_W], new_low};
    return result;
  endfunction

  // ============================================================================
  // With and without the release of s - 4
  // ============================================================================

  ctx_entry_t              drop_ctx;
  logic       [WINDOW-1:0] released_drop;
  ctx_entry_t              settled_keep;
  ctx_entry_t              settled_drop;
  logic                    busy_keep;
  logic                    busy_drop;

  // Drop entry s - 4
  always_comb begin
    drop_ctx                         = i_ctx;
    drop_ctx.entries[i_index4].state = ENTRY_RELEASED;
    released_drop                    = i_released;
    released_drop[i_index4]          = 1'b1;
  end

  // Released entries are not busy, so the closed period does not wait for
  // the advance
  always_comb begin
    busy_keep = 1'b0;
    busy_drop = 1'b0;
    for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
      busy_keep = busy_keep || i_ctx.entries[slot_index].state inside
          {ENTRY_COLLECT, ENTRY_UPWAIT, ENTRY_RETAIN, ENTRY_ABORTED};
      busy_drop = busy_drop || drop_ctx.entries[slot_index].state inside
          {ENTRY_COLLECT, ENTRY_UPWAIT, ENTRY_RETAIN, ENTRY_ABORTED};
    end
  end

  // Advance both ways
  assign settled_keep = i_apply ? advance(i_ctx, i_released) : i_ctx;
  assign settled_drop = i_apply ? advance(drop_ctx, released_drop) : drop_ctx;

  // Pick by the late release
  always_comb begin
    o_ctx = i_release4 ? settled_drop : settled_keep;
    o_ctx.own_left = own_left;
    o_ctx.shared_held = shared_held;
    o_closed_start    = i_apply && i_ctx.state == GROUP_CLOSING && !i_ctx.closed
        && !(i_release4 ? busy_drop : busy_keep);
  end

endmodule
