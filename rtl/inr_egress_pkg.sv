// ==============================================================================
// inr_egress_pkg.sv : egress internal types and header builders
// ==============================================================================

package inr_egress_pkg;

  import inr_pkg::*;

  // ============================================================================
  // Sizes
  // ============================================================================

  localparam int CTX_PER_PORT = SEND_CONTEXTS / PORTS;
  localparam int CTX_SEL_W = $clog2(CTX_PER_PORT);
  localparam int PORT_W = $clog2(PORTS);
  localparam int BEAT_COUNT_W = BEAT_IDX_W + 1;
  localparam int KEEP_IDX_W = $clog2(AXIS_KEEP_W);

  // ============================================================================
  // Types
  // ============================================================================

  typedef enum logic [2:0] {
    CTX_IDLE   = 3'd0,
    CTX_WAIT   = 3'd1,
    CTX_ACTIVE = 3'd2,
    CTX_DRAIN  = 3'd3,
    CTX_FINISH = 3'd4
  } ctx_state_e;

  typedef enum logic [1:0] {
    ENTRY_EMPTY     = 2'd0,
    ENTRY_REQUESTED = 2'd1,
    ENTRY_VALID     = 2'd2
  } entry_state_e;

  typedef enum logic [1:0] {
    TOKEN_FIRST = 2'd0,
    TOKEN_MID   = 2'd1,
    TOKEN_FLUSH = 2'd2,
    TOKEN_CTRL  = 2'd3
  } token_e;

  // Output beat with the context whose send it ends, if any. TKEEP is kept
  // as the index of its last byte.
  typedef struct packed {
    logic                     send_last;
    logic [CTX_SEL_W-1:0]     send_sel;
    logic [EGRESS_USER_W-1:0] tuser;
    logic                     tlast;
    logic [KEEP_IDX_W-1:0]    last_byte;
    logic [AXIS_DATA_W-1:0]   tdata;
  } out_beat_t;

  // Control packet with its header CRC in place
  typedef struct packed {
    wire_hdr_t                hdr;
    logic [EGRESS_USER_W-1:0] tuser;
  } ctrl_beat_t;

  // ============================================================================
  // Header builders
  // ============================================================================

  // Each builder reads only the request fields that reach the header
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic is_upward(input send_kind_e kind);
    return kind == SEND_UP_PARTIAL || kind == SEND_RESEND;
  endfunction

  function automatic logic is_retry(input send_kind_e kind);
    return kind == SEND_REPLAY || kind == SEND_RESEND;
  endfunction

  // Bytes per payload element on the wire, as a power of two
  function automatic logic [2:0] size_log2(input send_req_t req);
    return is_upward(req.kind) ? 3'd2 : elem_bytes_log2(req.dtype);
  endfunction

  // Data packet header with the flags and CRC left at zero
  function automatic wire_hdr_t data_header(input send_req_t req);
    wire_hdr_t hdr;
    logic      upward;
    upward         = is_upward(req.kind);
    hdr            = '0;
    hdr.opcode     = upward ? OPC_CONTRIBUTION : OPC_RESULT;
    hdr.dtype      = upward ? (is_int_type(req.dtype) ? DT_INT32 : DT_FP32) : req.dtype;
    hdr.op         = req.op;
    hdr.down       = !upward;
    hdr.group      = 16'(req.group);
    hdr.seq        = req.seq;
    hdr.rank       = 8'(req.rank);
    hdr.elem_count = 16'(req.elem_count);
    return hdr;
  endfunction

  // Control packet header with the CRC left at zero
  function automatic wire_hdr_t ctrl_header(input ctrl_pkt_t pkt);
    wire_hdr_t hdr;
    hdr             = '0;
    hdr.opcode      = pkt.opcode;
    hdr.dtype       = pkt.dtype;
    hdr.op          = pkt.op;
    hdr.down        = pkt.down;
    hdr.group       = 16'(pkt.group);
    hdr.seq         = pkt.seq;
    hdr.rank        = 8'(pkt.rank);
    hdr.flags       = pkt.flags;
    hdr.elem_count  = 16'(pkt.elem_count);
    hdr.nack_reason = pkt.nack_reason;
    return hdr;
  endfunction

  // ============================================================================
  // Header CRC
  // ============================================================================

  function automatic logic [CRC_W-1:0] header_crc(input wire_hdr_t hdr);
    return crc32c_header(hdr[CRC_IN_W-1:0]);
  endfunction

  // A unicast destination is the port number in the low bits of dest
  function automatic logic [EGRESS_USER_W-1:0] tuser_of(input logic multicast,
                                                        input rank_mask_t dest);
    logic [EGRESS_USER_W-1:0] tuser;
    tuser                        = '0;
    tuser[TUSER_DEST_LSB+:RANKS] = multicast ? dest : RANKS'(dest[RANK_W-1:0]);
    tuser[TUSER_MCAST_BIT]       = multicast;
    return tuser;
  endfunction

  // ============================================================================
  // Header flags
  // ============================================================================

  // The CRC is affine in its input, so the flags of a root multicast, known
  // only once every beat is final, are folded into a CRC computed with zero
  // flags by XOR with one constant per flag bit. The constants use the serial
  // form because Verilator rebuilds CRC_MATRIX on every constant call of the
  // parity form, which costs minutes of elaboration.
  function automatic logic [CRC_W-1:0] flag_bit_crc(input logic [1:0] flag_bit);
    wire_hdr_t hdr;
    hdr                 = '0;
    hdr.flags[flag_bit] = 1'b1;
    return crc32c_serial(hdr[CRC_IN_W-1:0]) ^ crc32c_serial('0);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [CRC_W-1:0] FLAG_CRC_0 = flag_bit_crc(0);
  localparam logic [CRC_W-1:0] FLAG_CRC_1 = flag_bit_crc(1);
  localparam logic [CRC_W-1:0] FLAG_CRC_2 = flag_bit_crc(2);
  localparam logic [CRC_W-1:0] FLAG_CRC_3 = flag_bit_crc(3);

  function automatic logic [CRC_W-1:0] flags_crc(input flags_t flags);
    logic [3:0] bits;
    bits = flags;
    return (bits[0] ? FLAG_CRC_0 : '0) ^ (bits[1] ? FLAG_CRC_1 : '0) ^
        (bits[2] ? FLAG_CRC_2 : '0) ^ (bits[3] ? FLAG_CRC_3 : '0);
  endfunction

endpackage
