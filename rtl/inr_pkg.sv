// ==============================================================================
// inr_pkg.sv : shared parameters, types and helper functions
// ==============================================================================

package inr_pkg;

  // ============================================================================
  // Sizes
  // ============================================================================

  localparam int PORTS = 4;
  localparam int BANKS = 4;
  localparam int BANK_SEL_W = 2;

  localparam int AXIS_DATA_W = 1024;
  localparam int AXIS_KEEP_W = AXIS_DATA_W / 8;
  localparam int EGRESS_USER_W = 66;

  localparam int LANES = 32;
  localparam int LANE_W = 32;
  localparam int LANE_IDX_W = 5;
  localparam int BEAT_DATA_W = LANES * LANE_W;

  localparam int GROUPS = 1024;
  localparam int GROUP_W = 10;
  localparam int SLOTS = 512;
  localparam int SLOT_W = 9;
  localparam int BEATS_PER_SLOT = 32;
  localparam int BEAT_IDX_W = 5;
  localparam int WORDS_PER_SLOT_BANK = BEATS_PER_SLOT / BANKS;
  localparam int GEN_W = 4;

  localparam int RANKS = 64;
  localparam int RANK_W = 6;
  localparam int SEQ_W = 16;
  localparam int WINDOW = 8;
  localparam int WINDOW_W = 3;
  localparam int MAX_ELEMENTS = 1024;
  localparam int ELEM_COUNT_W = 11;
  localparam int CHILD_COUNT_W = 7;
  localparam int MERGE_COUNT_W = 7;

  localparam int SEND_CONTEXTS = 8;
  localparam int SEND_CTX_W = 3;

  localparam int ALU_LATENCY = 5;
  localparam int HDR_BYTES = 32;
  localparam int CRC_BYTES = 28;
  localparam int TIME_W = 32;

  // Queue depths and timeout floor
  localparam int COLLISION_DEPTH = 16;
  localparam int SEND_DONE_DEPTH = 16;
  localparam int CTRL_QUEUE_DEPTH = 16;
  localparam int CTRL_ABORT_RESERVE = 4;
  localparam int FAULT_QUEUE_DEPTH = 64;
  localparam int MIN_TIMEOUT = 1024;

  // An event can drop two control packets, its ABORT down and the ABORT up
  localparam int CTRL_DROPS_W = 2;

  // Retry deadlines of an operation, one timeout apart, before its abort
  localparam int RETRY_DEADLINES = 3;

  // Cycles from an event pipeline grant to its write-back stage
  localparam int EVENT_FLIGHT = 6;

  // ============================================================================
  // Scalar types
  // ============================================================================

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [BEAT_IDX_W-1:0] beat_idx_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [ELEM_COUNT_W-1:0] elem_count_t;
  typedef logic [CHILD_COUNT_W-1:0] child_count_t;
  typedef logic [MERGE_COUNT_W-1:0] merge_count_t;
  typedef logic [SEND_CTX_W-1:0] send_ctx_t;
  typedef logic [RANKS-1:0] rank_mask_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [LANES-1:0][LANE_W-1:0] lanes_t;

  // ============================================================================
  // Wire encodings
  // ============================================================================

  typedef enum logic [7:0] {
    OPC_CONTRIBUTION = 8'd1,
    OPC_RESULT       = 8'd2,
    OPC_RETX_REQUEST = 8'd3,
    OPC_ABORT        = 8'd4,
    OPC_NACK         = 8'd5
  } opcode_e;

  typedef enum logic [2:0] {
    DT_FP32  = 3'd0,
    DT_BF16  = 3'd1,
    DT_FP16  = 3'd2,
    DT_E4M3  = 3'd3,
    DT_E5M2  = 3'd4,
    DT_INT32 = 3'd5
  } dtype_e;

  typedef enum logic [1:0] {
    OP_SUM = 2'd0,
    OP_MIN = 2'd1,
    OP_MAX = 2'd2
  } op_e;

  typedef enum logic [7:0] {
    NACK_NONE    = 8'd0,
    NACK_NO_SLOT = 8'd1,
    NACK_WINDOW  = 8'd2,
    NACK_STALE   = 8'd3
  } nack_reason_e;

  typedef struct packed {
    logic invalid;
    logic overflow;
    logic inexact;
    logic saturated;
  } flags_t;

  // Aggregation header as it lies in TDATA[255:0] of the first beat. Byte 0
  // is TDATA[7:0] and multi-byte fields are little-endian.
  typedef struct packed {
    logic [31:0]  crc;
    logic [127:0] reserved_hi;
    logic [7:0]   reserved_lo;
    logic [7:0]   nack_reason;
    logic [15:0]  elem_count;
    logic [3:0]   reserved_flags;
    flags_t       flags;
    logic [7:0]   rank;
    logic [15:0]  seq;
    logic [15:0]  group;
    logic         reserved_type_hi;
    logic         down;
    logic [1:0]   op;
    logic         reserved_type_lo;
    logic [2:0]   dtype;
    logic [7:0]   opcode;
  } wire_hdr_t;

  // Egress TUSER holds the destination port or replication bitmap, then flags
  localparam int TUSER_DEST_LSB = 0;
  localparam int TUSER_MCAST_BIT = 64;
  localparam int TUSER_DISCARD_BIT = 65;

  // ============================================================================
  // Header stream (ingress to event pipeline)
  // ============================================================================

  typedef struct packed {
    opcode_e      opcode;
    logic         down;
    dtype_e       dtype;
    op_e          op;
    group_t       group;
    seq_t         seq;
    rank_t        rank;
    flags_t       flags;
    elem_count_t  elem_count;
    nack_reason_e nack_reason;
  } hdr_t;

  typedef enum logic [1:0] {
    DEC_DROP  = 2'd0,
    DEC_MERGE = 2'd1,
    DEC_STORE = 2'd2
  } decision_e;

  typedef struct packed {
    decision_e    action;
    slot_t        slot;
    gen_t         gen;
    child_count_t child_count;
    dtype_e       dtype;
  } decision_t;

  // ============================================================================
  // Element stream (ingress to crossbar to banks)
  // ============================================================================

  // Tydi element stream of 32 lanes and two dimensions, in which last[0]
  // closes the packet and last[1] the operation. strb low marks an empty
  // transfer.
  typedef struct packed {
    slot_t                 slot;
    gen_t                  gen;
    beat_idx_t             beat;
    op_e                   op;
    logic                  is_int;
    dtype_e                dtype;
    logic                  store;
    child_count_t          child_count;
    logic                  poison;
    logic                  strb;
    logic [LANE_IDX_W-1:0] stai;
    logic [LANE_IDX_W-1:0] endi;
    logic [1:0]            last;
  } beat_meta_t;

  typedef struct packed {
    beat_meta_t meta;
    lanes_t     data;
  } beat_t;

  // Crossbar slices of the beat, each laid out alone
  localparam int XBAR_SLICES = 5;
  localparam int XBAR_SLICE_W = ($bits(beat_t) + XBAR_SLICES - 1) / XBAR_SLICES;

  // ============================================================================
  // Bank events and read-back
  // ============================================================================

  typedef struct packed {
    slot_t     slot;
    gen_t      gen;
    beat_idx_t beat;
    logic      poison;
    flags_t    flags;
    lanes_t    data;
  } final_evt_t;

  typedef struct packed {
    slot_t     slot;
    beat_idx_t beat;
    send_ctx_t tag;
  } rdreq_t;

  typedef struct packed {
    send_ctx_t tag;
    beat_idx_t beat;
    logic      final_beat;
    logic      stored;
    logic      poison;
    flags_t    flags;
    lanes_t    data;
  } rdrsp_t;

  typedef struct packed {
    slot_t slot;
    gen_t  gen;
  } slot_free_t;

  typedef enum logic [1:0] {
    SLOT_EVT_POISON    = 2'd0,
    SLOT_EVT_TRUNCATED = 2'd1
  } slot_evt_kind_e;

  typedef struct packed {
    slot_evt_kind_e kind;
    slot_t          slot;
    gen_t           gen;
  } slot_evt_t;

  // ============================================================================
  // Event pipeline to egress
  // ============================================================================

  typedef enum logic [2:0] {
    SEND_UP_PARTIAL   = 3'd0,
    SEND_ROOT_MCAST   = 3'd1,
    SEND_RESULT_MCAST = 3'd2,
    SEND_REPLAY       = 3'd3,
    SEND_RESEND       = 3'd4
  } send_kind_e;

  typedef struct packed {
    send_kind_e  kind;
    slot_t       slot;
    gen_t        gen;
    group_t      group;
    seq_t        seq;
    dtype_e      dtype;
    op_e         op;
    elem_count_t elem_count;
    rank_t       rank;
    logic        multicast;
    rank_mask_t  dest;
    flags_t      flags;
  } send_req_t;

  typedef struct packed {
    send_kind_e kind;
    slot_t      slot;
    gen_t       gen;
    group_t     group;
    seq_t       seq;
    logic       sent;
    logic       poisoned;
    flags_t     flags;
  } send_done_t;

  typedef struct packed {
    opcode_e      opcode;
    logic         down;
    group_t       group;
    seq_t         seq;
    dtype_e       dtype;
    op_e          op;
    elem_count_t  elem_count;
    rank_t        rank;
    nack_reason_e nack_reason;
    flags_t       flags;
    logic         multicast;
    rank_mask_t   dest;
  } ctrl_pkt_t;

  // ============================================================================
  // Commands, timers and faults
  // ============================================================================

  typedef enum logic [1:0] {
    CMD_CREATE  = 2'd1,
    CMD_DESTROY = 2'd2,
    CMD_QUERY   = 2'd3
  } cmd_kind_e;

  // base sits at the top, so a packing without it leaves it zero
  typedef struct packed {
    seq_t            base;
    cmd_kind_e       kind;
    group_t          group;
    rank_mask_t      children;
    rank_t           parent_port;
    rank_t           up_rank;
    logic            root;
    dtype_e          dtype;
    op_e             op;
    logic [SLOT_W:0] quota;
  } cmd_t;

  typedef enum logic [3:0] {
    CMD_OK         = 4'd0,
    CMD_EXISTS     = 4'd1,
    CMD_CLOSING    = 4'd2,
    CMD_NO_QUOTA   = 4'd3,
    CMD_NOT_FOUND  = 4'd4,
    CMD_BAD_CONFIG = 4'd5
  } cmd_status_e;

  typedef enum logic [1:0] {
    GROUP_FREE    = 2'd0,
    GROUP_ACTIVE  = 2'd1,
    GROUP_CLOSING = 2'd2
  } group_state_e;

  typedef struct packed {
    cmd_status_e  status;
    group_state_e state;
  } cmd_rsp_t;

  typedef enum logic [2:0] {
    TIMER_RETRY     = 3'd0,
    TIMER_ABORT     = 3'd1,
    TIMER_RETENTION = 3'd2,
    TIMER_GROUP     = 3'd3
  } timer_kind_e;

  typedef struct packed {
    timer_kind_e kind;
    slot_t       slot;
    gen_t        gen;
    group_t      group;
    seq_t        seq;
  } timer_evt_t;

  typedef struct packed {
    timer_kind_e kind;
    logic        per_group;
    slot_t       slot;
    gen_t        gen;
    group_t      group;
    seq_t        seq;
    logic        disarm;
  } timer_arm_t;

  typedef enum logic [4:0] {
    FAULT_HDR_CRC         = 5'd1,
    FAULT_HDR_LENGTH      = 5'd2,
    FAULT_HDR_OPCODE      = 5'd3,
    FAULT_HDR_TYPE        = 5'd4,
    FAULT_HDR_OPERATOR    = 5'd5,
    FAULT_HDR_COUNT       = 5'd6,
    FAULT_HDR_MEMBERSHIP  = 5'd7,
    FAULT_COUNT_MISMATCH  = 5'd8,
    FAULT_STALE           = 5'd9,
    FAULT_TRUNCATED       = 5'd10,
    FAULT_POISON          = 5'd11,
    FAULT_ABORT_RECEIVED  = 5'd12,
    FAULT_ABORT_TIMEOUT   = 5'd13,
    FAULT_POISONED_RETAIN = 5'd14
  } fault_kind_e;

  typedef struct packed {
    fault_kind_e kind;
    group_t      group;
    seq_t        seq;
    slot_t       slot;
    rank_t       rank;
  } fault_t;

  // Counter increments, one bit per event per source and cycle
  typedef struct packed {
    logic crc;
    logic length;
    logic opcode;
    logic dtype;
    logic op;
    logic count;
    logic membership;
    logic truncated;
    logic overlength;
  } ingress_count_t;

  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    logic stale_beat;
  } bank_count_t;

  typedef struct packed {
    logic membership;
    logic dtype;
    logic op;
    logic count_mismatch;
    logic nack_no_slot;
    logic nack_window;
    logic nack_stale;
    logic duplicate;
    logic [CTRL_DROPS_W-1:0] ctrl_dropped;
    logic unexpected;
    logic replay;
    logic aborted;
    logic retx_request;
    logic resend;
  } pipe_count_t;

  // replay and resend mark the sends of those kinds that the egress takes
  typedef struct packed {
    logic replay;
    logic resend;
    logic send_dropped;
    logic discard;
  } egress_count_t;

  // ============================================================================
  // Helpers
  // ============================================================================

  function automatic logic [LANE_W-1:0] identity(input op_e op, input logic is_int);
    logic [LANE_W-1:0] value;
    unique case ({
      is_int, op
    })
      {1'b0, OP_SUM} : value = 32'h8000_0000;
      {1'b0, OP_MIN} : value = 32'h7F80_0000;
      {1'b0, OP_MAX} : value = 32'hFF80_0000;
      {1'b1, OP_SUM} : value = 32'h0000_0000;
      {1'b1, OP_MIN} : value = 32'h7FFF_FFFF;
      {1'b1, OP_MAX} : value = 32'h8000_0000;
      default:         value = 32'h0000_0000;
    endcase
    return value;
  endfunction

  // Only the low bits of slot and beat select the bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] bank_of(input slot_t slot, input beat_idx_t beat);
    return BANK_SEL_W'(slot) + BANK_SEL_W'(beat);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_int_type(input dtype_e dtype);
    return dtype == DT_INT32;
  endfunction

  function automatic logic [2:0] elem_bytes_log2(input dtype_e dtype);
    unique case (dtype)
      DT_FP32, DT_INT32: return 3'd2;
      DT_BF16, DT_FP16:  return 3'd1;
      default:           return 3'd0;
    endcase
  endfunction

  // ============================================================================
  // Header CRC
  // ============================================================================

  localparam int CRC_W = 32;
  localparam int CRC_IN_W = CRC_BYTES * 8;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'h82F6_3B78;

  typedef logic [CRC_W-1:0][CRC_IN_W-1:0] crc_matrix_t;

  // Bit-serial CRC-32C over the first 28 header bytes. Use it only for
  // constants and assertions, because it synthesizes to a 224-deep chain.
  function automatic logic [CRC_W-1:0] crc32c_serial(input logic [CRC_IN_W-1:0] bytes);
    logic [CRC_W-1:0] crc;
    crc = '1;
    for (int bit_index = 0; bit_index < CRC_IN_W; bit_index++) begin
      if (crc[0] ^ bytes[bit_index]) crc = (crc >> 1) ^ CRC_POLY;
      else crc = crc >> 1;
    end
    return ~crc;
  endfunction

  // Row k lists the header bits whose parity gives CRC bit k
  function automatic crc_matrix_t crc_matrix();
    crc_matrix_t                rows;
    logic        [CRC_IN_W-1:0] feedback;
    rows = '0;
    for (int in_bit = 0; in_bit < CRC_IN_W; in_bit++) begin
      feedback         = rows[0];
      feedback[in_bit] = !feedback[in_bit];
      for (int out_bit = 0; out_bit < CRC_W - 1; out_bit++) begin
        rows[out_bit] = rows[out_bit+1] ^ (CRC_POLY[out_bit] ? feedback : '0);
      end
      rows[CRC_W-1] = CRC_POLY[CRC_W-1] ? feedback : '0;
    end
    return rows;
  endfunction

  localparam crc_matrix_t CRC_MATRIX = crc_matrix();
  localparam logic [CRC_W-1:0] CRC_OF_ZERO = crc32c_serial('0);

  // The same CRC as parity trees, which is what the logic uses
  function automatic logic [CRC_W-1:0] crc32c_header(input logic [CRC_IN_W-1:0] bytes);
    logic [CRC_W-1:0] crc;
    for (int out_bit = 0; out_bit < CRC_W; out_bit++) begin
      crc[out_bit] = CRC_OF_ZERO[out_bit] ^ (^(bytes & CRC_MATRIX[out_bit]));
    end
    return crc;
  endfunction

endpackage
