// ==============================================================================
// inr_bank_pkg.sv : accumulator bank word layout and pipeline types
// ==============================================================================

package inr_bank_pkg;

  import inr_pkg::*;

  // ============================================================================
  // Word layout
  // ============================================================================

  localparam int PAIRS = LANES / 2;
  localparam int PAIR_DATA_W = 2 * LANE_W;
  localparam int PAIR_CHECK_W = 8;
  localparam int META_CHECK_W = 6;
  localparam int WORD_SEL_W = BEAT_IDX_W - BANK_SEL_W;
  localparam int WORD_ADDR_W = SLOT_W + WORD_SEL_W;

  typedef struct packed {
    logic         stored;
    logic         final_beat;
    logic         poison;
    flags_t       flags;
    merge_count_t count;
  } word_meta_t;

  localparam int META_DATA_W = $bits(word_meta_t);

  typedef struct packed {
    logic [PAIR_CHECK_W-1:0] check;
    logic [PAIR_DATA_W-1:0]  data;
  } pair_t;

  // Pair p holds lanes 2p and 2p+1 with its check byte above them
  typedef struct packed {
    logic [META_CHECK_W-1:0] meta_check;
    word_meta_t              meta;
    pair_t [PAIRS-1:0]       pairs;
  } word_t;

  localparam int WORD_W = $bits(word_t);

  // Check fields are read through the syndrome
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lanes_t word_data(input word_t word);
    logic [PAIRS-1:0][PAIR_DATA_W-1:0] data;
    for (int pair = 0; pair < PAIRS; pair++) data[pair] = word.pairs[pair].data;
    return data;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic [META_CHECK_W-1:0]            meta;
    logic [PAIRS-1:0][PAIR_CHECK_W-1:0] pairs;
  } syndrome_t;

  // A merge whose metadata cannot be decoded sees a poisoned, final word.
  // It also reads as stored, so a result multicast never waits for it.
  localparam word_meta_t META_LOST = '{
      stored: 1'b1,
      final_beat: 1'b1,
      poison: 1'b1,
      flags: '0,
      count: '0
  };

  // ============================================================================
  // Pipeline ages, counted in cycles from the issue stage
  // ============================================================================

  // Age 2 computes the syndromes
  localparam int AGE_ISSUE = 0;
  localparam int AGE_MACRO = 1;
  localparam int AGE_CORRECT = 3;
  localparam int AGE_ALU_IN = 4;
  localparam int AGE_ALU_OUT = AGE_ALU_IN + ALU_LATENCY;
  localparam int AGE_WRITE = AGE_ALU_OUT + 1;
  localparam int STAGES = AGE_WRITE + 1;

  // The compare stage looks at ages 0 to 8. An op older than that at the
  // priority stage has written before a new read can issue.
  localparam int HAZARD_AGES = AGE_WRITE - 1;

  // A read-back answers from the ALU input stage
  localparam int RSP_LATENCY = AGE_ALU_IN + 1;

  // Beat data waits here from the port to the ALU. The queue and both entry
  // stages hold at most COLLISION_DEPTH beats and four more are past issue,
  // so four of the extra entries are spare.
  localparam int BUFFER_EXTRA = 8;
  localparam int BUFFER_DEPTH = COLLISION_DEPTH + BUFFER_EXTRA;
  localparam int BUFFER_INDEX_W = $clog2(BUFFER_DEPTH);
  localparam int DELAY_W = $clog2(AGE_WRITE + 1);

  // Cycles in a row that a ready collision-queue entry, or a beat at the
  // port, gives way before the next free issue slot is taken for merges
  localparam int QUEUE_YIELD_LIMIT = 4;
  localparam int YIELD_COUNT_W = $clog2(QUEUE_YIELD_LIMIT + 1);

  typedef logic [BUFFER_INDEX_W-1:0] buffer_index_t;
  typedef logic [YIELD_COUNT_W-1:0] yield_count_t;
  typedef logic [DELAY_W-1:0] delay_t;
  typedef logic [STAGES-1:0] stage_set_t;
  typedef logic [LANE_IDX_W-1:0] lane_index_t;
  typedef logic [LANES-1:0] lane_mask_t;

  // ============================================================================
  // Operation record carried through the pipeline
  // ============================================================================

  typedef struct packed {
    logic          read_back;
    logic          forward;
    logic          kill;
    logic          shadow;
    slot_t         slot;
    gen_t          gen;
    beat_idx_t     beat;
    op_e           op;
    logic          is_int;
    dtype_e        dtype;
    lane_index_t   endi;
    logic          store;
    child_count_t  child_count;
    logic          poison;
    send_ctx_t     tag;
    buffer_index_t buffer_index;
    logic          word_valid;
    logic          err_single;
    logic          err_double;
    logic          final_event;
    word_meta_t    meta;
  } bank_op_t;

  // Beat held at the port while a read-back takes the entry cycle
  typedef struct packed {
    bank_op_t op;
    logic     empty;
  } port_beat_t;

  // The helpers below read a few fields of the record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WORD_ADDR_W-1:0] word_addr(input bank_op_t op);
    return {op.slot, op.beat[BEAT_IDX_W-1:BANK_SEL_W]};
  endfunction

  function automatic logic same_word(input bank_op_t a, input bank_op_t b);
    return word_addr(a) == word_addr(b) && a.gen == b.gen;
  endfunction

  // A free of the slot under a new generation ends the op
  function automatic logic freed(input bank_op_t op, input logic free_valid,
                                 input slot_free_t free);
    return free_valid && free.slot == op.slot && free.gen != op.gen;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef enum logic [1:0] {
    PRED_NONE   = 2'd0,
    PRED_FLIGHT = 2'd1,
    PRED_QUEUE  = 2'd2
  } pred_kind_e;

  typedef enum logic [2:0] {
    ISSUE_NONE        = 3'd0,
    ISSUE_QUEUE_DUE   = 3'd1,
    ISSUE_READ_BACK   = 3'd2,
    ISSUE_BEAT        = 3'd3,
    ISSUE_QUEUE_READY = 3'd4
  } issue_source_e;

  // ============================================================================
  // SECDED parity-check columns
  // ============================================================================

  // Data bit i takes the i-th odd-weight column of weight three or more,
  // ordered by weight and then by value. Check bits own the unit columns.
  function automatic logic [PAIR_CHECK_W-1:0] secded_column(input int check_w, input int index);
    int found;
    found = 0;
    for (int weight = 3; weight <= check_w; weight += 2) begin
      for (int value = 0; value < (1 << check_w); value++) begin
        if ($countones(value) == weight) begin
          if (found == index) return PAIR_CHECK_W'(value);
          found++;
        end
      end
    end
    return '0;
  endfunction

endpackage
