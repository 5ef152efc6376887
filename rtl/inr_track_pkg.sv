// ==============================================================================
// inr_track_pkg.sv : decision stage types and packet builders
// ==============================================================================

package inr_track_pkg;

  import inr_pkg::*;
  import inr_pipe_pkg::*;

  // ============================================================================
  // Group deadline markers
  // ============================================================================

  // The seq field of a group deadline tells the plain deadline from the one
  // that ends the closed period
  localparam logic [SEQ_W-1:0] CLOSED_MARKER = 16'd1;
  localparam logic [SEQ_W-1:0] GROUP_MARKER = 16'd0;

  // ============================================================================
  // Context read
  // ============================================================================

  // View of one context source
  typedef struct packed {
    window_pos_t               pos;
    window_entry_t             entry;
    entry_state_e              state4;
    slot_t                     slot4;
    logic                      base_idle;
    logic                      any_below;
    logic [SEQ_W-WINDOW_W-1:0] base_high_next;
    child_count_t              last_child;
    cfg_check_t                check;
  } ctx_view_t;

  // ============================================================================
  // Decision types
  // ============================================================================

  // Decision view after bypasses
  typedef struct packed {
    evt_t                evt;
    ctx_entry_t          ctx;
    track_entry_t        track;
    window_entry_t       entry;
    cfg_check_t          check;
    logic [WINDOW_W-1:0] index;
    slot_t               slot;
    logic                exists;
    logic                in_window;
    logic                older;
    logic                owns_slot;
    rank_t               down_rank;
    logic                cand_valid;
    slot_gen_t           cand;
    quota_t              unreserved;
    retry_count_t        retry_budget;
    logic                base_idle;
    logic                any_below;
    logic                retention_hit;
    logic                deadline_hit;
    logic [WINDOW-1:0]   timer_released;
  } decide_view_t;

  // Verdict and shared step requests
  typedef struct packed {
    decide_t      out;
    ctx_entry_t   ctx;
    track_entry_t track;
    quota_t       unreserved;
    logic         free_entry;
    logic         accept;
    logic         opened_below;
    logic         resend;
    logic         abort_now;
    logic         abort_up;
    fault_kind_e  abort_fault;
  } verdict_t;

  // ============================================================================
  // Helpers
  // ============================================================================

  function automatic logic holds_slot(input entry_state_e state);
    return state inside {ENTRY_COLLECT, ENTRY_UPWAIT, ENTRY_RETAIN};
  endfunction

  function automatic rank_mask_t port_dest(input rank_t port);
    return rank_mask_t'(port);
  endfunction

  function automatic timer_arm_t group_arm(input group_t group, input seq_t marker);
    timer_arm_t arm;
    arm           = '0;
    arm.kind      = TIMER_GROUP;
    arm.per_group = 1'b1;
    arm.group     = group;
    arm.seq       = marker;
    return arm;
  endfunction

  function automatic timer_arm_t slot_arm(input timer_kind_e kind, input slot_t slot,
                                          input gen_t gen, input group_t group, input seq_t seq);
    timer_arm_t arm;
    arm       = '0;
    arm.kind  = kind;
    arm.slot  = slot;
    arm.gen   = gen;
    arm.group = group;
    arm.seq   = seq;
    return arm;
  endfunction

  // ============================================================================
  // Packet builders
  // ============================================================================

  function automatic decide_t children_packet(input decide_t out, input opcode_e opcode,
                                              input rank_t rank, input rank_mask_t dest);
    out.ctrl_valid         = 1'b1;
    out.ctrl.pkt.opcode    = opcode;
    out.ctrl.pkt.down      = 1'b1;
    out.ctrl.pkt.rank      = rank;
    out.ctrl.pkt.multicast = 1'b1;
    out.ctrl.pkt.dest      = dest;
    return out;
  endfunction

  // Only the type and the children mask of the context reach a multicast
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic send_req_t down_send(input send_req_t send, input ctx_entry_t ctx,
                                          input rank_t rank);
    send.dtype     = ctx.dtype;
    send.rank      = rank;
    send.multicast = 1'b1;
    send.dest      = ctx.children;
    return send;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
