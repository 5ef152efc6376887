// ==============================================================================
// inr_pipe_pkg.sv : event pipeline stage types
// ==============================================================================

package inr_pipe_pkg;

  import inr_pkg::*;

  // ============================================================================
  // Sizes
  // ============================================================================

  localparam int INGRESS_W = $clog2(PORTS);
  localparam int QUOTA_W = SLOT_W + 1;
  // Up to 64 waiting retries, 8 contexts and one phase send per slot
  localparam int SENDS_W = 7;
  localparam int EMIT_W = 2;
  localparam int CTRL_COUNT_W = $clog2(CTRL_QUEUE_DEPTH) + 1;
  localparam int RETRY_W = $clog2(RETRY_DEADLINES + 1);

  // Free slots offered to the decision stage, one per decision still ahead
  localparam int CANDIDATES = 3;

  // Field types
  typedef logic [QUOTA_W-1:0] quota_t;
  typedef logic [SENDS_W-1:0] sends_t;
  typedef logic [EMIT_W-1:0] emit_t;
  typedef logic [CTRL_COUNT_W-1:0] ctrl_count_t;
  typedef logic [INGRESS_W-1:0] ingress_t;
  typedef logic [RETRY_W-1:0] retry_count_t;

  // ============================================================================
  // Table entries
  // ============================================================================

  // Window entry states
  typedef enum logic [2:0] {
    ENTRY_IDLE     = 3'd0,
    ENTRY_COLLECT  = 3'd1,
    ENTRY_UPWAIT   = 3'd2,
    ENTRY_RETAIN   = 3'd3,
    ENTRY_ABORTED  = 3'd4,
    ENTRY_RELEASED = 3'd5
  } entry_state_e;

  // below is set when a child's contribution or a child's ABORT opens the
  // entry, and it is clear in every IDLE entry
  typedef struct packed {
    entry_state_e state;
    logic         below;
    slot_t        slot;
  } window_entry_t;

  // Group context, one per group
  typedef struct packed {
    group_state_e               state;
    logic                       closed;
    rank_mask_t                 children;
    child_count_t               child_count;
    rank_t                      parent_port;
    rank_t                      up_rank;
    logic                       root;
    dtype_e                     dtype;
    op_e                        op;
    quota_t                     quota;
    quota_t                     own_left;
    quota_t                     shared_held;
    seq_t                       base;
    window_entry_t [WINDOW-1:0] entries;
  } ctx_entry_t;

  // Operation tracking, one per slot
  typedef struct packed {
    group_t       group;
    seq_t         seq;
    gen_t         gen;
    rank_mask_t   bitmap;
    child_count_t arrived;
    elem_count_t  elem_count;
    logic         data_complete;
    flags_t       flags;
    logic         poison;
    retry_count_t retries_left;
    sends_t       sends;
    logic         free_pending;
  } track_entry_t;

  // Slot with generation
  typedef struct packed {
    slot_t slot;
    gen_t  gen;
  } slot_gen_t;

  // ============================================================================
  // Events
  // ============================================================================

  // Event sources
  typedef enum logic [2:0] {
    EVT_RELEASE = 3'd0,
    EVT_DONE    = 3'd1,
    EVT_SLOT    = 3'd2,
    EVT_TIMER   = 3'd3,
    EVT_CMD     = 3'd4,
    EVT_HDR     = 3'd5,
    EVT_CHECK   = 3'd6
  } evt_kind_e;

  // Event of any source. A create command carries its window base in seq.
  typedef struct packed {
    evt_kind_e      kind;
    ingress_t       port;
    group_t         group;
    seq_t           seq;
    slot_t          slot;
    gen_t           gen;
    rank_t          rank;
    opcode_e        opcode;
    logic           down;
    dtype_e         dtype;
    op_e            op;
    flags_t         flags;
    elem_count_t    elem_count;
    nack_reason_e   nack_reason;
    send_kind_e     send_kind;
    logic           sent;
    logic           poisoned;
    slot_evt_kind_e slot_evt;
    timer_kind_e    timer;
    cmd_kind_e      cmd;
    rank_mask_t     children;
    child_count_t   child_count;
    rank_t          parent_port;
    rank_t          up_rank;
    logic           root;
    quota_t         quota;
  } evt_t;

  // ============================================================================
  // Stage interfaces
  // ============================================================================

  // Context stage to slot stage
  typedef struct packed {
    evt_t       evt;
    ctx_entry_t ctx;
  } pipe_ctx_t;

  // Slot stage to track stage. cand[0] is the head of the free list after
  // the allocation that inr_slot sees in the same cycle.
  typedef struct packed {
    evt_t                       evt;
    ctx_entry_t                 ctx;
    logic [CANDIDATES-1:0]      cand_valid;
    slot_gen_t [CANDIDATES-1:0] cand;
  } pipe_slot_t;

  // Write-back to the context stage. ctrl_used is valid in every cycle.
  typedef struct packed {
    logic        ctx_write;
    group_t      group;
    ctx_entry_t  ctx;
    logic        release_slot;
    slot_t       slot;
    logic        check_group;
    ctrl_count_t ctrl_used;
  } ctx_wb_t;

  // Requests to the slot unit
  typedef struct packed {
    logic   alloc;
    logic   free;
    slot_t  slot;
    gen_t   gen;
    group_t group;
    seq_t   seq;
  } slot_op_t;

  // ============================================================================
  // Track stage internals
  // ============================================================================

  // Configuration header checks
  typedef struct packed {
    logic member;
    logic root;
    logic type_ok;
    logic op_ok;
  } cfg_check_t;

  // Sequence position against a base
  typedef struct packed {
    logic       in_window;
    logic       dist_window;
    logic       dist_older;
    logic       dist_far;
    logic [3:0] dist_low;
  } window_pos_t;

  // Decision stage input. ctx and the window fields lack only the write of
  // the event one stage ahead, which same_group and same_index compare with.
  // last_child is the child count less one, also for a create one stage ahead.
  typedef struct packed {
    evt_t                      evt;
    ctx_entry_t                ctx;
    logic                      same_group;
    logic                      same_index;
    logic                      in_window;
    window_entry_t             entry;
    entry_state_e              state4;
    slot_t                     slot4;
    logic [1:0]                cand_valid;
    slot_gen_t [1:0]           cand;
    slot_t                     track_slot;
    logic [SEQ_W-WINDOW_W-1:0] seq_hi_less;
    logic [SEQ_W-WINDOW_W-1:0] base_high_next;
    logic                      dist_window;
    logic                      dist_older;
    logic                      dist_far;
    logic [3:0]                dist_low;
    logic                      base_idle;
    logic                      any_below;
    child_count_t              last_child;
    child_count_t              last_child_create;
    logic                      older_create;
    cfg_check_t                check;
    cfg_check_t                check_create;
  } decide_in_t;

  // Control packet queued toward the egress. with_up adds an ABORT to the
  // parent after the packet.
  typedef struct packed {
    ctrl_pkt_t pkt;
    logic      with_up;
    rank_t     parent_port;
    rank_t     up_rank;
  } ctrl_entry_t;

  // Result of one decision
  typedef struct packed {
    logic                valid;
    group_t              group;
    logic                ctx_write;
    ctx_entry_t          ctx;
    logic                created;
    logic                track_write;
    slot_t               track_slot;
    track_entry_t        track;
    logic                alloc;
    slot_gen_t           alloc_slot;
    logic [WINDOW_W-1:0] alloc_index;
    seq_t                alloc_seq;
    logic                release_valid;
    slot_t               release_slot;
    logic                check_valid;
    logic                free_valid;
    slot_gen_t           free_slot;
    logic                dec_valid;
    ingress_t            port;
    decision_t           dec;
    logic                send_valid;
    send_req_t           send;
    logic                ctrl_valid;
    logic                ctrl_abort;
    ctrl_entry_t         ctrl;
    logic                arm_valid;
    timer_arm_t          arm;
    logic                fault_valid;
    fault_t              fault;
    logic                rsp_valid;
    cmd_rsp_t            rsp;
    pipe_count_t         count;
  } decide_t;

  // Slot event with its owner
  typedef struct packed {
    slot_evt_t evt;
    group_t    group;
    seq_t      seq;
  } owned_evt_t;

endpackage
