// ==============================================================================
// inr_track_table_model.sv : event source and slot table of track harnesses
// ==============================================================================

module inr_track_table_model
  import inr_pkg::*;
  import inr_pipe_pkg::*;
#(
    parameter  int TRACK_SLOTS = 4,
    parameter  int USED_GROUPS = 1,
    parameter  int USED_RANKS  = 4,
    localparam int SLOT_SEL_W  = $clog2(TRACK_SLOTS),
    localparam int RANK_SEL_W  = $clog2(USED_RANKS),
    localparam int GROUP_SEL_W = USED_GROUPS > 1 ? $clog2(USED_GROUPS) : 1
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_issue,
    input  evt_kind_e                                        i_kind,
    input  logic           [GROUP_SEL_W-1:0]                 i_group,
    input  seq_t                                             i_seq,
    input  logic           [ SLOT_SEL_W-1:0]                 i_slot,
    input  gen_t                                             i_gen,
    input  ingress_t                                         i_port,
    input  logic           [ RANK_SEL_W-1:0]                 i_rank,
    input  opcode_e                                          i_opcode,
    input  logic                                             i_down,
    input  dtype_e                                           i_dtype,
    input  op_e                                              i_op,
    input  flags_t                                           i_flags,
    input  elem_count_t                                      i_elem_count,
    input  nack_reason_e                                     i_nack_reason,
    input  send_kind_e                                       i_send_kind,
    input  logic                                             i_sent,
    input  logic                                             i_poisoned,
    input  slot_evt_kind_e                                   i_slot_evt,
    input  timer_kind_e                                      i_timer,
    input  cmd_kind_e                                        i_cmd,
    input  rank_t                                            i_parent_port,
    input  rank_t                                            i_up_rank,
    input  logic                                             i_root,
    input  quota_t                                           i_quota,
    input  logic                                             i_alloc,
    input  logic           [ SLOT_SEL_W-1:0]                 i_alloc_index,
    input  logic                                             i_free,
    input  logic           [ SLOT_SEL_W-1:0]                 i_free_index,
    input  logic                                             i_release,
    input  logic           [ SLOT_SEL_W-1:0]                 i_release_index,
    output evt_t                                             o_evt,
    output logic           [USED_GROUPS-1:0][USED_RANKS-1:0] o_children,
    output child_count_t   [USED_GROUPS-1:0]                 o_child_count,
    output logic           [TRACK_SLOTS-1:0]                 o_owned,
    output gen_t           [TRACK_SLOTS-1:0]                 o_gen,
    output logic           [TRACK_SLOTS-1:0]                 o_release_pending
);

  // ============================================================================
  // Group configuration
  // ============================================================================

  // Each group keeps one children mask over the trace, so the mask that an
  // operation is measured against is known without reading the design. The
  // register has no reset and holds, so it starts at any value and keeps it.
  logic [USED_GROUPS-1:0][USED_RANKS-1:0] children_r;

  always_ff @(posedge i_clk) children_r <= children_r;

  always_comb begin
    for (int group = 0; group < USED_GROUPS; group++) begin
      o_child_count[group] = child_count_t'($countones(children_r[group]));
    end
  end

  assign o_children = children_r;

  // ============================================================================
  // Event
  // ============================================================================

  evt_t   evt;
  group_t group;
  slot_t  slot;

  assign group = group_t'(i_group);
  assign slot  = slot_t'(i_slot);

  // Fields that a source does not carry are zero, as the context unit grants
  // them
  always_comb begin
    evt      = '0;
    evt.kind = i_kind;
    unique case (i_kind)
      EVT_RELEASE: evt.slot = slot;
      EVT_CHECK:   evt.group = group;
      EVT_DONE: begin
        evt.group     = group;
        evt.seq       = i_seq;
        evt.slot      = slot;
        evt.gen       = i_gen;
        evt.send_kind = i_send_kind;
        evt.sent      = i_sent;
        evt.poisoned  = i_poisoned;
        evt.flags     = i_flags;
      end
      EVT_SLOT: begin
        evt.group    = group;
        evt.seq      = i_seq;
        evt.slot     = slot;
        evt.gen      = i_gen;
        evt.slot_evt = i_slot_evt;
      end
      EVT_TIMER: begin
        evt.group = group;
        evt.seq   = i_seq;
        evt.slot  = slot;
        evt.gen   = i_gen;
        evt.timer = i_timer;
      end
      EVT_CMD: begin
        evt.group       = group;
        evt.seq         = i_seq;
        evt.cmd         = i_cmd;
        evt.children    = rank_mask_t'(children_r[i_group]);
        evt.child_count = o_child_count[i_group];
        evt.parent_port = i_parent_port;
        evt.up_rank     = i_up_rank;
        evt.root        = i_root;
        evt.dtype       = i_dtype;
        evt.op          = i_op;
        evt.quota       = i_quota;
      end
      EVT_HDR: begin
        evt.port        = i_port;
        evt.group       = group;
        evt.seq         = i_seq;
        evt.rank        = rank_t'(i_rank);
        evt.opcode      = i_opcode;
        evt.down        = i_down;
        evt.dtype       = i_dtype;
        evt.op          = i_op;
        evt.flags       = i_flags;
        evt.elem_count  = i_elem_count;
        evt.nack_reason = i_nack_reason;
      end
      default:     ;
    endcase
  end

  assign o_evt = evt;

  // ============================================================================
  // Slot ownership, generations and release requests
  // ============================================================================

  logic [TRACK_SLOTS-1:0] owned_r;
  gen_t [TRACK_SLOTS-1:0] gen_r;
  logic [TRACK_SLOTS-1:0] release_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r           <= '0;
      gen_r             <= '0;
      release_pending_r <= '0;
    end else begin
      if (i_issue && i_kind == EVT_RELEASE) release_pending_r[i_slot] <= 1'b0;
      if (i_release) release_pending_r[i_release_index] <= 1'b1;
      if (i_alloc) owned_r[i_alloc_index] <= 1'b1;
      if (i_free) begin
        owned_r[i_free_index] <= 1'b0;
        gen_r[i_free_index]   <= gen_r[i_free_index] + 1'b1;
      end
    end
  end

  assign o_owned           = owned_r;
  assign o_gen             = gen_r;
  assign o_release_pending = release_pending_r;

  // ============================================================================
  // Source rules
  // ============================================================================

  // Sources send only their own codes. The ingress drops unknown opcodes and
  // types. A release event names a slot that a write-back released.
  always_comb begin
    m_kind_known :
    assume (!i_issue || i_kind inside {EVT_RELEASE, EVT_DONE, EVT_SLOT, EVT_TIMER, EVT_CMD, EVT_HDR, EVT_CHECK});
    m_opcode_known :
    assume (!i_issue || i_kind != EVT_HDR
        || i_opcode inside {OPC_CONTRIBUTION, OPC_RESULT, OPC_RETX_REQUEST, OPC_ABORT, OPC_NACK});
    m_dtype_known : assume (!i_issue || i_kind != EVT_HDR || 3'(i_dtype) <= 3'(DT_INT32));
    m_send_kind_known :
    assume (!i_issue || i_kind != EVT_DONE || 3'(i_send_kind) <= 3'(SEND_RESEND));
    m_slot_evt_known :
    assume (!i_issue || i_kind != EVT_SLOT || i_slot_evt inside {SLOT_EVT_POISON, SLOT_EVT_TRUNCATED});
    m_timer_known : assume (!i_issue || i_kind != EVT_TIMER || 3'(i_timer) <= 3'(TIMER_GROUP));
    m_cmd_known :
    assume (!i_issue || i_kind != EVT_CMD || i_cmd inside {CMD_CREATE, CMD_DESTROY, CMD_QUERY});
    m_release_known : assume (!i_issue || i_kind != EVT_RELEASE || release_pending_r[i_slot]);
  end

endmodule
