// ==============================================================================
// inr_track_decide_formal.sv : decision stage harness over its own tables
// ==============================================================================

module inr_track_decide_formal
  import inr_pkg::*;
  import inr_pipe_pkg::*;
#(
    parameter  int TRACK_SLOTS = 4,
    localparam int SLOT_SEL_W  = $clog2(TRACK_SLOTS),
    localparam int USED_RANKS  = 4,
    localparam int RANK_SEL_W  = $clog2(USED_RANKS)
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_evt_valid,
    input evt_kind_e                       i_kind,
    input seq_t                            i_seq,
    input logic           [SLOT_SEL_W-1:0] i_slot,
    input gen_t                            i_gen,
    input ingress_t                        i_port,
    input logic           [RANK_SEL_W-1:0] i_rank,
    input opcode_e                         i_opcode,
    input logic                            i_down,
    input dtype_e                          i_dtype,
    input op_e                             i_op,
    input flags_t                          i_flags,
    input elem_count_t                     i_elem_count,
    input nack_reason_e                    i_nack_reason,
    input send_kind_e                      i_send_kind,
    input logic                            i_sent,
    input logic                            i_poisoned,
    input slot_evt_kind_e                  i_slot_evt,
    input timer_kind_e                     i_timer,
    input cmd_kind_e                       i_cmd,
    input rank_t                           i_parent_port,
    input rank_t                           i_up_rank,
    input logic                            i_root,
    input quota_t                          i_quota,
    input logic                            i_cand_valid,
    input logic           [SLOT_SEL_W-1:0] i_cand_slot,
    input retry_count_t                    i_retry_budget,
    input logic                            i_pick
);

  // ============================================================================
  // Reset
  // ============================================================================

  logic started;

  inr_formal_reset u_reset (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_started (started),
      .o_in_reset()
  );

  // Reset is taken once, at the start. A later reset returns every table to
  // the same reset state, so it adds no behavior, and leaving it out keeps
  // the induction step from passing through a reset.
  always_comb begin
    m_reset_once : assume (!started || i_rst_n);
  end

  // ============================================================================
  // Events and slot table
  // ============================================================================

  // One group, whose children mask is the same in every create
  logic                           issue;
  evt_t                           evt;
  logic         [ USED_RANKS-1:0] children_r;
  child_count_t                   child_total;
  logic                           alloc;
  logic                           free;
  logic         [ SLOT_SEL_W-1:0] alloc_index;
  logic         [ SLOT_SEL_W-1:0] free_index;
  logic         [TRACK_SLOTS-1:0] owned_r;
  gen_t         [TRACK_SLOTS-1:0] gen_r;
  logic         [TRACK_SLOTS-1:0] release_pending_r;
  decide_t                        decided;
  ctx_entry_t                     ctx_r;
  track_entry_t [TRACK_SLOTS-1:0] track_r;
  quota_t                         unreserved_r;

  assign issue       = i_rst_n && i_evt_valid;
  assign alloc       = issue && decided.alloc;
  assign free        = issue && decided.free_valid;
  assign alloc_index = decided.alloc_slot.slot[SLOT_SEL_W-1:0];
  assign free_index  = decided.free_slot.slot[SLOT_SEL_W-1:0];

  inr_track_table_model #(
      .TRACK_SLOTS(TRACK_SLOTS),
      .USED_GROUPS(1),
      .USED_RANKS (USED_RANKS)
  ) u_model (
      .*,
      .i_issue          (issue),
      .i_group          (1'b0),
      .i_alloc          (alloc),
      .i_alloc_index    (alloc_index),
      .i_free           (free),
      .i_free_index     (free_index),
      .i_release        (issue && decided.release_valid),
      .i_release_index  (decided.release_slot[SLOT_SEL_W-1:0]),
      .o_evt            (evt),
      .o_children       (children_r),
      .o_child_count    (child_total),
      .o_owned          (owned_r),
      .o_gen            (gen_r),
      .o_release_pending(release_pending_r)
  );

  // The retry budget is limited to the number of retry deadlines
  always_comb begin
    m_budget_bound : assume (i_retry_budget <= retry_count_t'(RETRY_DEADLINES));
  end

  // The free list offers only slots that are neither owned nor released and
  // still waiting for their release event
  always_comb begin
    m_cand_free :
    assume (!i_cand_valid || (!owned_r[i_cand_slot] && !release_pending_r[i_cand_slot]));
  end

  // ============================================================================
  // Decision input
  // ============================================================================

  // Assembled from the tables as the track stage does when no event is one
  // or two stages ahead, so no bypass applies
  function automatic window_pos_t window_pos(input seq_t seq, input seq_t base,
                                             input logic [SEQ_W-WINDOW_W-1:0] hi_less);
    window_pos_t result;
    seq_t        distance;
    distance           = seq - base;
    result.dist_window = distance < seq_t'(WINDOW);
    result.dist_older  = distance[SEQ_W-1];
    result.dist_far    = distance[SEQ_W-1:4] == {1'b1, (SEQ_W - 5)'(0)};
    result.dist_low    = distance[3:0];
    if (seq[WINDOW_W-1:0] >= base[WINDOW_W-1:0]) begin
      result.in_window = seq[SEQ_W-1:WINDOW_W] == base[SEQ_W-1:WINDOW_W];
    end else begin
      result.in_window = hi_less == base[SEQ_W-1:WINDOW_W];
    end
    return result;
  endfunction

  decide_in_t                  decide_in;
  window_pos_t                 pos;
  logic         [WINDOW_W-1:0] index;
  logic         [WINDOW_W-1:0] base_low;
  slot_t                       track_slot;
  track_entry_t                track_rdata;

  assign index       = evt.seq[WINDOW_W-1:0];
  assign base_low    = ctx_r.base[WINDOW_W-1:0];
  assign track_slot  = evt.kind == EVT_HDR ? ctx_r.entries[index].slot : evt.slot;
  assign track_rdata = track_r[track_slot[SLOT_SEL_W-1:0]];

  always_comb begin
    decide_in                = '0;
    decide_in.evt            = evt;
    decide_in.ctx            = ctx_r;
    decide_in.track_slot     = track_slot;
    decide_in.seq_hi_less    = evt.seq[SEQ_W-1:WINDOW_W] - 1'b1;
    pos                      = window_pos(evt.seq, ctx_r.base, decide_in.seq_hi_less);
    decide_in.in_window      = pos.in_window;
    decide_in.dist_window    = pos.dist_window;
    decide_in.dist_older     = pos.dist_older;
    decide_in.dist_far       = pos.dist_far;
    decide_in.dist_low       = pos.dist_low;
    decide_in.base_high_next = ctx_r.base[SEQ_W-1:WINDOW_W] + 1'b1;
    decide_in.entry          = ctx_r.entries[index];
    decide_in.state4         = ctx_r.entries[index^WINDOW_W'(WINDOW/2)].state;
    decide_in.slot4          = ctx_r.entries[index^WINDOW_W'(WINDOW/2)].slot;
    decide_in.base_idle      = ctx_r.entries[base_low].state == ENTRY_IDLE;
    for (int entry = 0; entry < WINDOW; entry++) begin
      decide_in.any_below = decide_in.any_below || ctx_r.entries[entry].below;
    end
    decide_in.last_child = ctx_r.child_count - 1'b1;
    decide_in.cand_valid[0] = i_cand_valid;
    decide_in.cand[0].slot = slot_t'(i_cand_slot);
    decide_in.cand[0].gen = gen_r[i_cand_slot];
    decide_in.check.member = ctx_r.children[evt.rank];
    decide_in.check.root = ctx_r.root;
    decide_in.check.type_ok = evt.dtype == ctx_r.dtype ||
        evt.dtype == (is_int_type(ctx_r.dtype) ? DT_INT32 : DT_FP32);
    decide_in.check.op_ok = evt.op == ctx_r.op;
  end

  // ============================================================================
  // Decision
  // ============================================================================

  quota_t unreserved_nxt;

  inr_track_decide u_decide (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (issue),
      .i_in              (decide_in),
      .i_track_rdata     (track_rdata),
      .i_last            (decide_t'('0)),
      .i_prev_track_write(1'b0),
      .i_prev_track_slot (slot_t'('0)),
      .i_prev_track      (track_entry_t'('0)),
      .i_unreserved      (unreserved_r),
      .i_retry_budget    (i_retry_budget),
      .o_out             (decided),
      .o_unreserved      (unreserved_nxt)
  );

  // ============================================================================
  // Write-back
  // ============================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r        <= '0;
      track_r      <= '0;
      unreserved_r <= quota_t'(TRACK_SLOTS);
    end else if (issue) begin
      if (decided.ctx_write) ctx_r <= decided.ctx;
      if (decided.track_write) track_r[decided.track_slot[SLOT_SEL_W-1:0]] <= decided.track;
      unreserved_r <= unreserved_nxt;
    end
  end

  // ============================================================================
  // Watched operation
  // ============================================================================

  // Any allocation may open the watched operation, which is followed until
  // its slot is freed
  logic                       watching_r;
  logic                       start;
  logic                       watching;
  slot_gen_t                  watch_slot_r;
  slot_gen_t                  watch_slot;
  seq_t                       watch_seq_r;
  seq_t                       watch_seq;
  logic      [USED_RANKS-1:0] merged_r;
  logic      [USED_RANKS-1:0] merged;
  logic      [USED_RANKS-1:0] merged_after;
  logic                       completed_r;
  logic                       completed;
  logic                       merge;
  logic                       merge_watched;
  logic                       completion;
  logic                       completion_watched;

  assign start = !watching_r && alloc && i_pick;
  assign watching = watching_r || start;
  assign watch_slot = start ? decided.alloc_slot : watch_slot_r;
  assign watch_seq = start ? decided.alloc_seq : watch_seq_r;
  assign merged = start ? '0 : merged_r;
  assign completed = start ? 1'b0 : completed_r;
  assign merged_after = merged | (USED_RANKS'(1) << i_rank);

  assign merge = issue && decided.dec_valid && decided.dec.action == DEC_MERGE;
  assign merge_watched = watching && merge && decided.dec.slot == watch_slot.slot
      && decided.dec.gen == watch_slot.gen;
  assign completion = issue && decided.send_valid
      && decided.send.kind inside {SEND_UP_PARTIAL, SEND_ROOT_MCAST};
  assign completion_watched = watching && completion && decided.send.slot == watch_slot.slot
      && decided.send.gen == watch_slot.gen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watching_r  <= 1'b0;
      merged_r    <= '0;
      completed_r <= 1'b0;
    end else begin
      if (start) begin
        watching_r   <= 1'b1;
        watch_slot_r <= watch_slot;
        watch_seq_r  <= watch_seq;
      end
      merged_r    <= merge_watched ? merged_after : merged;
      completed_r <= completed || completion_watched;
      if (watching && free && decided.free_slot.slot == watch_slot.slot) watching_r <= 1'b0;
    end
  end

  // ============================================================================
  // Properties
  // ============================================================================

  // Each decision's checks are registered and asserted from the register, so
  // every assertion is a function of the state and the induction step takes
  // exactly one decision
  typedef struct packed {
    logic merge_own;
    logic merge_member;
    logic merge_once;
    logic complete_full;
    logic complete_due;
    logic complete_once;
    logic merge_owned;
  } checks_t;

  checks_t checks;
  checks_t checks_r;

  always_comb begin
    // A contribution is counted only into its own operation, from a member,
    // and once per child
    checks.merge_own = !merge_watched
        || (evt.kind == EVT_HDR && evt.opcode == OPC_CONTRIBUTION && evt.seq == watch_seq);
    checks.merge_member = !merge_watched || children_r[i_rank];
    checks.merge_once = !merge_watched || !merged[i_rank];

    // Completion comes with the contribution that sets the last child's bit,
    // and with no other
    checks.complete_full = !completion_watched || (merge_watched && merged_after == children_r);
    checks.complete_due = !merge_watched || merged_after != children_r || completion_watched;
    checks.complete_once = !completion_watched || !completed;

    // Merges go only to owned slots of the current generation
    checks.merge_owned = !merge || (decided.dec.slot < slot_t'(TRACK_SLOTS)
        && (owned_r[decided.dec.slot[SLOT_SEL_W-1:0]]
        || (alloc && decided.alloc_slot.slot == decided.dec.slot))
        && decided.dec.gen == gen_r[decided.dec.slot[SLOT_SEL_W-1:0]]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) checks_r <= '1;
    else checks_r <= checks;
  end

  always_comb begin
    a_merge_own : assert (!i_rst_n || checks_r.merge_own);
    a_merge_member : assert (!i_rst_n || checks_r.merge_member);
    a_merge_once : assert (!i_rst_n || checks_r.merge_once);
    a_complete_full : assert (!i_rst_n || checks_r.complete_full);
    a_complete_due : assert (!i_rst_n || checks_r.complete_due);
    a_complete_once : assert (!i_rst_n || checks_r.complete_once);
    a_merge_owned : assert (!i_rst_n || checks_r.merge_owned);
  end

  // ============================================================================
  // Invariants
  // ============================================================================

  // These hold in every state reached from reset. They are asserted, so the
  // induction step starts only from states that satisfy them.
  logic [WINDOW-1:0]               holds;
  logic [WINDOW-1:0][WINDOW_W-1:0] offset;
  seq_t [WINDOW-1:0]               entry_seq;

  always_comb begin
    for (int entry = 0; entry < WINDOW; entry++) begin
      holds[entry] = ctx_r.entries[entry].state inside {ENTRY_COLLECT, ENTRY_UPWAIT, ENTRY_RETAIN};
      offset[entry] = WINDOW_W'(entry) - base_low;
      entry_seq[entry] = ctx_r.base + seq_t'(offset[entry]);
    end
  end

  always_comb begin
    a_group_known :
    assert (!i_rst_n || ctx_r.state inside {GROUP_FREE, GROUP_ACTIVE, GROUP_CLOSING});
    a_config :
    assert (!i_rst_n || ctx_r.state == GROUP_FREE
        || (ctx_r.children == rank_mask_t'(children_r) && ctx_r.child_count == child_total));
  end

  // Entries that hold a slot
  for (genvar entry = 0; entry < WINDOW; entry++) begin : g_entry
    slot_t        held_slot;
    track_entry_t held;
    child_count_t held_count;

    assign held_slot  = ctx_r.entries[entry].slot;
    assign held       = track_r[held_slot[SLOT_SEL_W-1:0]];
    assign held_count = child_count_t'($countones(held.bitmap[USED_RANKS-1:0]));

    always_comb begin
      a_entry_known : assert (!i_rst_n || 3'(ctx_r.entries[entry].state) <= 3'(ENTRY_RELEASED));
      a_held_slot :
      assert (!i_rst_n || ctx_r.state == GROUP_FREE || !holds[entry]
          || (held_slot < slot_t'(TRACK_SLOTS) && owned_r[held_slot[SLOT_SEL_W-1:0]]
          && !release_pending_r[held_slot[SLOT_SEL_W-1:0]] && held.seq == entry_seq[entry]
          && held.gen == gen_r[held_slot[SLOT_SEL_W-1:0]] && !held.free_pending));
      a_held_count :
      assert (!i_rst_n || ctx_r.state == GROUP_FREE || !holds[entry]
          || (held.bitmap == (held.bitmap & rank_mask_t'(children_r)) && held.arrived == held_count));
      a_held_phase :
      assert (!i_rst_n || ctx_r.state == GROUP_FREE || !holds[entry]
          || ((ctx_r.entries[entry].state == ENTRY_COLLECT)
          == (held.bitmap != rank_mask_t'(children_r))));
    end

    for (genvar other = entry + 1; other < WINDOW; other++) begin : g_other
      always_comb begin
        a_held_distinct :
        assert (!i_rst_n || ctx_r.state == GROUP_FREE || !holds[entry] || !holds[other]
            || ctx_r.entries[entry].slot != ctx_r.entries[other].slot);
      end
    end
  end

  // Track entry of the watched operation
  track_entry_t watched;

  assign watched = track_r[watch_slot_r.slot[SLOT_SEL_W-1:0]];

  always_comb begin
    a_watched_track :
    assert (!i_rst_n || !watching_r || (watch_slot_r.slot < slot_t'(TRACK_SLOTS)
        && owned_r[watch_slot_r.slot[SLOT_SEL_W-1:0]]
        && gen_r[watch_slot_r.slot[SLOT_SEL_W-1:0]] == watch_slot_r.gen
        && watched.gen == watch_slot_r.gen && watched.seq == watch_seq_r
        && watched.bitmap == rank_mask_t'(merged_r) && completed_r == (merged_r == children_r)));
  end

  // Reachability of a completion of more than one child
  always_comb begin
    c_complete : cover (i_rst_n && completion_watched && child_total > 1);
  end

endmodule
