// ==============================================================================
// inr_bank.sv : accumulator bank with SECDED and read-modify-write pipeline
// ==============================================================================

module inr_bank
  import inr_pkg::*;
  import inr_bank_pkg::*;
#(
    parameter int BANK_ID     = 0,
    parameter int NUM_SLOTS   = SLOTS,
    parameter int QUEUE_DEPTH = COLLISION_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Contribution and result beats
    input  logic  i_beat_valid,
    output logic  o_beat_ready,
    input  beat_t i_beat,

    // ALU beside the bank
    output logic       o_alu_valid,
    output op_e        o_alu_op,
    output logic       o_alu_int,
    output logic       o_alu_store,
    output logic       o_alu_forward_next,
    output lanes_t     o_alu_acc,
    output lanes_t     o_alu_data,
    output dtype_e     o_alu_dtype,
    output lane_mask_t o_alu_lanes,
    input  logic       i_alu_valid,
    input  lanes_t     i_alu_result,
    input  flags_t     i_alu_flags,
    input  flags_t     i_alu_narrow_flags,

    // Final beats to the egress
    output logic       o_final_valid,
    output final_evt_t o_final,

    // Read-back
    input  logic   i_rd_valid,
    output logic   o_rd_ready,
    input  rdreq_t i_rd,
    output logic   o_rsp_valid,
    output rdrsp_t o_rsp,

    // Slot free and poison report
    input  logic       i_free_valid,
    input  slot_free_t i_free,
    output logic       o_poison_valid,
    output slot_evt_t  o_poison,

    output bank_count_t o_count
);

  localparam int SLOT_INDEX_W = $clog2(NUM_SLOTS);
  localparam int WORDS = NUM_SLOTS * WORDS_PER_SLOT_BANK;
  localparam int WORD_INDEX_W = $clog2(WORDS);
  localparam int PENDING_W = 6;
  localparam int BUFFER_ENTRIES = QUEUE_DEPTH + BUFFER_EXTRA;
  localparam int BUFFER_ADDR_W = $clog2(BUFFER_ENTRIES);

  typedef logic [WORD_INDEX_W-1:0] word_index_t;

  // Slot bits past the bank size and the bank-select bits of the beat are
  // fixed for every word of this bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_index_t word_index(input bank_op_t op);
    return {op.slot[SLOT_INDEX_W-1:0], op.beat[BEAT_IDX_W-1:BANK_SEL_W]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ============================================================================
  // Slot free, generations and beat-valid bits
  // ============================================================================

  logic                                 free_valid_r;
  slot_free_t                           free_r;
  gen_t                                 gen_r        [NUM_SLOTS];
  logic       [              WORDS-1:0] word_valid_r;
  logic                                 valid_set;
  logic       [          NUM_SLOTS-1:0] valid_slot_r;
  logic       [WORDS_PER_SLOT_BANK-1:0] valid_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) free_valid_r <= 1'b0;
    else free_valid_r <= i_free_valid;
    free_r <= i_free;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) gen_r[slot] <= '0;
    end else if (free_valid_r) begin
      gen_r[free_r.slot[SLOT_INDEX_W-1:0]] <= free_r.gen;
    end
  end

  // One loop level per slot keeps the elaboration under the unroll limits of
  // the synthesis front end at 512 slots
  logic [WORDS-1:0] valid_set_mask;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      valid_set_mask[slot*WORDS_PER_SLOT_BANK+:WORDS_PER_SLOT_BANK] =
          (valid_set && valid_slot_r[slot]) ? valid_word_r : '0;
    end
  end

  // A free in the same cycle as a write-back clears the bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= '0;
    end else begin
      word_valid_r <= word_valid_r | valid_set_mask;
      if (free_valid_r) begin
        word_valid_r[{free_r.slot[SLOT_INDEX_W-1:0], WORD_SEL_W'(0)}+:WORDS_PER_SLOT_BANK] <= '0;
      end
    end
  end

  // ============================================================================
  // Port stage and beat buffer
  // ============================================================================

  logic                               room;
  logic                               collide_rd_ready;
  logic                               rd_take;
  logic                               port_ready;
  logic                               port_take;
  port_beat_t                         port_beat;
  logic                               intake_valid;
  logic                               intake_ready;
  port_beat_t                         intake;
  logic                               beat_take;
  bank_op_t                           enter;
  bank_op_t                           rd_op;
  slot_t                              cmp_slot;
  gen_t                               cmp_gen;

  logic          [BUFFER_ENTRIES-1:0] buffer_free_r;
  logic          [BUFFER_ENTRIES-1:0] buffer_free_nxt;
  buffer_index_t                      alloc_index_r;
  buffer_index_t                      alloc_index_nxt;
  logic          [BUFFER_ENTRIES-1:0] buffer_back;
  logic          [BUFFER_ENTRIES-1:0] buffer_open;
  logic          [BUFFER_ENTRIES-1:0] buffer_open_taken;
  buffer_index_t                      alloc_keep;
  buffer_index_t                      alloc_take;
  logic                               buffer_release;
  buffer_index_t                      buffer_release_index;
  logic                               drop_valid;
  buffer_index_t                      drop_index;
  logic                               drop_stale;
  lanes_t                             buffer_data;

  logic          [        STAGES-1:0] stage_valid_r;
  bank_op_t                           stage_r              [STAGES];

  assign o_rd_ready   = i_rst_n && collide_rd_ready;
  assign rd_take      = i_rd_valid && o_rd_ready;
  assign o_beat_ready = i_rst_n && room && port_ready;
  assign port_take    = i_beat_valid && o_beat_ready;
  assign intake_ready = i_rst_n && room && !rd_take;
  assign beat_take    = intake_valid && intake_ready;

  // The beat data goes to the beat buffer at the port handshake, and only
  // the record waits in the port register
  always_comb begin
    port_beat                 = '0;
    port_beat.op.slot         = i_beat.meta.slot;
    port_beat.op.gen          = i_beat.meta.gen;
    port_beat.op.beat         = i_beat.meta.beat;
    port_beat.op.op           = i_beat.meta.op;
    port_beat.op.is_int       = i_beat.meta.is_int;
    port_beat.op.dtype        = i_beat.meta.dtype;
    port_beat.op.endi         = i_beat.meta.endi;
    port_beat.op.store        = i_beat.meta.store;
    port_beat.op.child_count  = i_beat.meta.child_count;
    port_beat.op.poison       = i_beat.meta.poison;
    port_beat.op.buffer_index = alloc_index_r;
    port_beat.empty           = !i_beat.meta.strb;
  end

  // A beat taken in a cycle that takes a read-back waits here for the next
  // cycle without one, which keeps i_rd_valid out of o_beat_ready. The port
  // takes a beat only with room, and room cannot shrink while nothing enters,
  // so a held beat always has room.
  inr_skid #(
      .T(port_beat_t)
  ) u_port (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(port_take),
      .o_ready(port_ready),
      .i_data (port_beat),
      .o_valid(intake_valid),
      .i_ready(intake_ready),
      .o_data (intake)
  );

  // Frees seen while the beat was held reach it through the generation check
  always_comb begin
    enter      = intake.op;
    enter.kill = freed(intake.op, free_valid_r, free_r);
  end

  // A free presented last cycle is already the current generation
  always_comb begin
    if (free_valid_r && free_r.slot == cmp_slot) cmp_gen = free_r.gen;
    else cmp_gen = gen_r[cmp_slot[SLOT_INDEX_W-1:0]];
  end

  always_comb begin
    rd_op           = '0;
    rd_op.read_back = 1'b1;
    rd_op.slot      = i_rd.slot;
    rd_op.beat      = i_rd.beat;
    rd_op.tag       = i_rd.tag;
    rd_op.op        = OP_SUM;
    rd_op.is_int    = 1'b1;
  end

  // Buffer entry return
  assign buffer_release       = stage_valid_r[AGE_CORRECT] && !stage_r[AGE_CORRECT].read_back;
  assign buffer_release_index = stage_r[AGE_CORRECT].buffer_index;

  // The lowest free entry is found twice, with and without the entry taken
  // this cycle, so that the late port handshake only picks one of the two
  always_comb begin
    buffer_back = '0;
    if (buffer_release) buffer_back[buffer_release_index] = 1'b1;
    if (drop_valid) buffer_back[drop_index] = 1'b1;

    buffer_open = buffer_free_r | buffer_back;
    buffer_open_taken = buffer_free_r;
    buffer_open_taken[alloc_index_r] = 1'b0;
    buffer_open_taken = buffer_open_taken | buffer_back;
    alloc_keep = '0;
    alloc_take = '0;
    for (int entry = BUFFER_ENTRIES - 1; entry >= 0; entry--) begin
      if (buffer_open[entry]) alloc_keep = buffer_index_t'(entry);
      if (buffer_open_taken[entry]) alloc_take = buffer_index_t'(entry);
    end
  end

  assign buffer_free_nxt = port_take ? buffer_open_taken : buffer_open;
  assign alloc_index_nxt = port_take ? alloc_take : alloc_keep;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_free_r <= '1;
      alloc_index_r <= '0;
    end else begin
      buffer_free_r <= buffer_free_nxt;
      alloc_index_r <= alloc_index_nxt;
    end
  end

  inr_ram_1r1w #(
      .DEPTH(BUFFER_ENTRIES),
      .WIDTH(BEAT_DATA_W)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_rd_en  (buffer_release),
      .i_rd_addr(buffer_release_index[BUFFER_ADDR_W-1:0]),
      .o_rd_data(buffer_data),
      .i_wr_en  (port_take),
      .i_wr_addr(alloc_index_r[BUFFER_ADDR_W-1:0]),
      .i_wr_data(i_beat.data)
  );

  // ============================================================================
  // Hazard compare, collision queue and issue
  // ============================================================================

  logic     [HAZARD_AGES-1:0] flight_valid;
  bank_op_t [HAZARD_AGES-1:0] flight;
  logic                       issue_valid;
  bank_op_t                   issue;

  // Read-backs are not waited on. A merge that follows one reads the word
  // again and repairs it itself.
  always_comb begin
    for (int age = 0; age < HAZARD_AGES; age++) begin
      flight_valid[age] = stage_valid_r[age] && !stage_r[age].read_back;
      flight[age]       = stage_r[age];
    end
  end

  inr_bank_collide #(
      .DEPTH(QUEUE_DEPTH)
  ) u_collide (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enter_valid (beat_take),
      .i_enter       (enter),
      .i_enter_empty (intake.empty),
      .o_room        (room),
      .o_cmp_slot    (cmp_slot),
      .i_cmp_gen     (cmp_gen),
      .i_port_valid  (intake_valid && i_rst_n),
      .i_rd_valid    (i_rd_valid && i_rst_n),
      .o_rd_ready    (collide_rd_ready),
      .i_rd          (rd_op),
      .i_free_valid  (free_valid_r),
      .i_free        (free_r),
      .i_flight_valid(flight_valid),
      .i_flight      (flight),
      .o_issue_valid (issue_valid),
      .o_issue       (issue),
      .o_drop_valid  (drop_valid),
      .o_drop_index  (drop_index),
      .o_drop_stale  (drop_stale)
  );

  // ============================================================================
  // Accumulator memory
  // ============================================================================

  logic        ram_rd_en;
  word_index_t ram_rd_index;
  word_t       ram_rd_data;
  logic        ram_wr_en;
  word_index_t ram_wr_index;
  word_t       ram_wr_data;
  logic        ram_bypass;
  logic        ram_bypass_r;
  word_t       ram_bypass_word_r;
  word_t       ram_word;

  assign ram_rd_en = stage_valid_r[AGE_ISSUE] && !stage_r[AGE_ISSUE].forward &&
      !stage_r[AGE_ISSUE].store;
  assign ram_rd_index = word_index(stage_r[AGE_ISSUE]);
  assign ram_wr_index = word_index(stage_r[AGE_WRITE]);

  inr_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_index),
      .o_rd_data(ram_rd_data),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_index),
      .i_wr_data(ram_wr_data)
  );

  // A read of the word written in the same cycle returns undefined data, so
  // the written word is held for a cycle and replaces it. Two merges of one
  // word never meet here, but a merge and an unwaited read-back can.
  assign ram_bypass = ram_rd_en && ram_wr_en && ram_rd_index == ram_wr_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ram_bypass_r <= 1'b0;
    else ram_bypass_r <= ram_bypass;
    ram_bypass_word_r <= ram_wr_data;
  end

  assign ram_word = ram_bypass_r ? ram_bypass_word_r : ram_rd_data;

  // ============================================================================
  // Read and decode
  // ============================================================================

  logic       shadow;
  stage_set_t issue_word_match;
  logic       merge_reads_word;
  stage_set_t read_back_yield;
  word_t      read_word_r;
  // Only the check fields of the re-encoded word are new
  /* verilator lint_off UNUSEDSIGNAL */
  word_t      fresh_word;
  /* verilator lint_on UNUSEDSIGNAL */
  lanes_t     check_data_r;
  word_meta_t check_meta_r;
  syndrome_t  syndrome_r;
  lanes_t     decoded_data;
  word_meta_t decoded_meta;
  logic       data_single;
  logic       data_double;
  logic       meta_single;
  logic       meta_double;
  logic       reads_ram;
  logic       word_present;
  lanes_t     acc_r;

  // A read-back neither counts nor repairs a word that an earlier op will
  // still write, whatever its generation
  always_comb begin
    issue_word_match = '0;
    for (int age = AGE_ISSUE + 1; age < STAGES; age++) begin
      issue_word_match[age] = stage_valid_r[age] &&
          word_addr(stage_r[age]) == word_addr(stage_r[AGE_ISSUE]);
    end
  end

  assign shadow = issue_word_match != '0;

  // A read-back is put in shadow when a merge reads its word before the
  // read-back writes back, so that the merge alone counts and repairs the
  // error. The valid bit is left out for timing, since an invalid or freed
  // word counts nothing anyway.
  assign merge_reads_word = ram_rd_en && !stage_r[AGE_ISSUE].read_back && !stage_r[AGE_ISSUE].kill;

  always_comb begin
    read_back_yield = '0;
    for (int age = AGE_ISSUE + 1; age < AGE_WRITE; age++) begin
      read_back_yield[age] = merge_reads_word && issue_word_match[age] && stage_r[age].read_back;
    end
  end

  always_ff @(posedge i_clk) begin
    read_word_r <= ram_word;
  end

  inr_bank_word_enc u_syndrome_enc (
      .i_data(word_data(read_word_r)),
      .i_meta(read_word_r.meta),
      .o_word(fresh_word)
  );

  always_ff @(posedge i_clk) begin
    check_data_r    <= word_data(read_word_r);
    check_meta_r    <= read_word_r.meta;
    syndrome_r.meta <= fresh_word.meta_check ^ read_word_r.meta_check;
    for (int pair = 0; pair < PAIRS; pair++) begin
      syndrome_r.pairs[pair] <= fresh_word.pairs[pair].check ^ read_word_r.pairs[pair].check;
    end
  end

  inr_bank_word_dec u_dec (
      .i_data       (check_data_r),
      .i_meta       (check_meta_r),
      .i_syndrome   (syndrome_r),
      .o_data       (decoded_data),
      .o_meta       (decoded_meta),
      .o_data_single(data_single),
      .o_data_double(data_double),
      .o_meta_single(meta_single),
      .o_meta_double(meta_double)
  );

  assign reads_ram = !stage_r[AGE_CORRECT].forward && !stage_r[AGE_CORRECT].store;
  assign word_present = reads_ram && stage_r[AGE_CORRECT].word_valid;

  always_ff @(posedge i_clk) begin
    if (word_present) acc_r <= decoded_data;
    else acc_r <= {LANES{identity(stage_r[AGE_CORRECT].op, stage_r[AGE_CORRECT].is_int)}};
  end

  // ============================================================================
  // ALU
  // ============================================================================

  bank_op_t   alu_in;
  bank_op_t   alu_out;
  word_meta_t result_meta;
  word_meta_t forward_meta;
  logic       result_event;
  logic       result_narrow;
  logic       write_narrow_r;
  logic       forward_narrow_r;
  lanes_t     result_r;

  assign alu_in             = stage_r[AGE_ALU_IN];
  assign alu_out            = stage_r[AGE_ALU_OUT];

  // A forwarded op takes its accumulator from the ALU's own output
  // registers. A register on that path would stretch the merge loop of one
  // word to six cycles and break the lockstep rate, so the ALU makes the
  // choice itself, from a flag that leaves here a cycle ahead of the op.
  assign o_alu_valid        = stage_valid_r[AGE_ALU_IN];
  assign o_alu_op           = alu_in.op;
  assign o_alu_int          = alu_in.is_int;
  assign o_alu_store        = alu_in.store || alu_in.read_back;
  assign o_alu_forward_next = stage_r[AGE_ALU_IN-1].forward;
  assign o_alu_acc          = acc_r;
  assign o_alu_data         = alu_in.read_back ? acc_r : buffer_data;
  assign o_alu_dtype        = alu_in.dtype;

  // Lanes 0 to endi, since stai is always 0
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_alu_lanes[lane] = lane_index_t'(lane) <= alu_in.endi;
    end
  end

  // New metadata
  always_comb begin
    logic [MERGE_COUNT_W-1:0] count;
    logic                     reached;
    count         = alu_out.meta.count + 1'b1;
    reached       = count == alu_out.child_count;
    result_meta   = alu_out.meta;
    result_event  = 1'b0;
    result_narrow = 1'b0;
    if (alu_out.read_back) begin
      result_meta.poison = alu_out.meta.poison || alu_out.err_double;
    end else if (alu_out.store) begin
      result_meta.stored     = 1'b1;
      result_meta.final_beat = 1'b1;
      result_meta.poison     = alu_out.poison;
      result_meta.flags      = '0;
      result_meta.count      = alu_out.child_count;
      result_event           = 1'b1;
    end else begin
      result_meta.count      = count;
      result_meta.poison     = alu_out.meta.poison || alu_out.poison || alu_out.err_double;
      result_meta.flags      = alu_out.meta.flags | i_alu_flags;
      result_meta.final_beat = alu_out.meta.final_beat || reached;
      result_event           = alu_out.meta.final_beat ? result_meta.poison : reached;
      result_narrow          = reached;
    end
    forward_meta = result_meta;
  end

  // The ALU registers the narrowing flags, so they arrive with the op in the
  // write stage. The write stage and a forwarded successor, then one stage
  // past the ALU input, OR them in there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_narrow_r   <= 1'b0;
      forward_narrow_r <= 1'b0;
    end else begin
      write_narrow_r   <= i_alu_valid && result_narrow;
      forward_narrow_r <= i_alu_valid && result_narrow && o_alu_valid && alu_in.forward;
    end
  end

  always_ff @(posedge i_clk) begin
    result_r <= i_alu_result;
  end

  // ============================================================================
  // Pipeline records
  // ============================================================================

  bank_op_t stage_nxt[STAGES];

  always_comb begin
    stage_nxt[AGE_ISSUE] = issue;
    for (int age = 1; age < STAGES; age++) stage_nxt[age] = stage_r[age-1];

    // Word state seen at the issue stage. The table generation leaves a
    // read-back that meets a free here to be killed below.
    stage_nxt[AGE_MACRO].word_valid = word_valid_r[word_index(stage_r[AGE_ISSUE])];
    stage_nxt[AGE_MACRO].shadow     = stage_r[AGE_ISSUE].read_back && shadow;
    if (stage_r[AGE_ISSUE].read_back) begin
      stage_nxt[AGE_MACRO].gen = gen_r[stage_r[AGE_ISSUE].slot[SLOT_INDEX_W-1:0]];
    end
    for (int age = AGE_ISSUE + 1; age < AGE_WRITE; age++) begin
      if (read_back_yield[age]) stage_nxt[age+1].shadow = 1'b1;
    end

    // Decoded metadata and errors
    stage_nxt[AGE_ALU_IN].err_single = word_present && (data_single || meta_single);
    stage_nxt[AGE_ALU_IN].err_double = word_present && (data_double || meta_double);
    if (!word_present) stage_nxt[AGE_ALU_IN].meta = '0;
    else if (meta_double) stage_nxt[AGE_ALU_IN].meta = META_LOST;
    else stage_nxt[AGE_ALU_IN].meta = decoded_meta;

    // Forwarded metadata travels with the forwarded data
    if (alu_in.forward) stage_nxt[AGE_ALU_IN+1].meta = forward_meta;

    // Narrowing flags of the forwarded predecessor
    if (forward_narrow_r) begin
      stage_nxt[AGE_ALU_IN+2].meta.flags = stage_r[AGE_ALU_IN+1].meta.flags | i_alu_narrow_flags;
    end

    stage_nxt[AGE_WRITE].meta        = result_meta;
    stage_nxt[AGE_WRITE].final_event = result_event;

    for (int age = 0; age < STAGES; age++) begin
      if (age != AGE_ISSUE || !stage_nxt[age].read_back) begin
        stage_nxt[age].kill = stage_nxt[age].kill || freed(stage_nxt[age], free_valid_r, free_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stage_valid_r <= '0;
    else stage_valid_r <= {stage_valid_r[STAGES-2:0], issue_valid};
    stage_r <= stage_nxt;
  end

  // ============================================================================
  // Write-back
  // ============================================================================

  // The write stage reads only some fields of the record
  /* verilator lint_off UNUSEDSIGNAL */
  bank_op_t   write_op;
  /* verilator lint_on UNUSEDSIGNAL */
  word_meta_t write_meta;
  logic       write_kill_nxt;
  logic       write_kill_r;
  logic       write_merge;
  logic       write_scrub;
  logic       write_counted;

  // The free that reaches free_r next cycle is compared here against the op
  // entering the write stage. This keeps the slot compare and its wide fanout
  // out of the write enables, the events and the counters.
  assign write_kill_nxt = stage_nxt[AGE_WRITE].kill || freed(
      stage_nxt[AGE_WRITE], i_free_valid, i_free
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_kill_r <= 1'b0;
    end else begin
      write_kill_r <= write_kill_nxt;
    end
  end

  // Beat-valid decode registered apart from the write address, to avoid
  // loading the write-stage slot bits with every valid flop
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      valid_slot_r[slot] <= stage_nxt[AGE_WRITE].slot[SLOT_INDEX_W-1:0] == SLOT_INDEX_W'(slot);
    end
    for (int word = 0; word < WORDS_PER_SLOT_BANK; word++) begin
      valid_word_r[word] <= stage_nxt[AGE_WRITE].beat[BEAT_IDX_W-1:BANK_SEL_W] == WORD_SEL_W'(word);
    end
  end

  assign write_op = stage_r[AGE_WRITE];
  assign write_merge = stage_valid_r[AGE_WRITE] && !write_op.read_back && !write_kill_r;
  assign write_scrub = stage_valid_r[AGE_WRITE] && write_op.read_back && !write_kill_r &&
      !write_op.shadow && write_op.word_valid && (write_op.err_single || write_op.err_double);
  assign write_counted = stage_valid_r[AGE_WRITE] && !write_kill_r &&
      !(write_op.read_back && write_op.shadow);

  always_comb begin
    write_meta = write_op.meta;
    if (write_narrow_r) write_meta.flags = write_op.meta.flags | i_alu_narrow_flags;
  end

  inr_bank_word_enc u_write_enc (
      .i_data(result_r),
      .i_meta(write_meta),
      .o_word(ram_wr_data)
  );

  assign ram_wr_en = write_merge || write_scrub;
  assign valid_set = write_merge;

  // ============================================================================
  // Final-beat and poison events
  // ============================================================================

  logic      poison_valid_r;
  slot_t     event_slot_r;
  gen_t      event_gen_r;
  beat_idx_t event_beat_r;
  logic      final_valid_r;
  slot_t     final_slot_r;
  gen_t      final_gen_r;
  beat_idx_t final_beat_r;

  // The poison port has registers of its own, loaded as the op enters the
  // write stage, so that the write-stage slot bits only load the RAM address.
  // The enable keeps synthesis from merging them with the stage record.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poison_valid_r <= 1'b0;
    end else begin
      poison_valid_r <= stage_valid_r[AGE_WRITE-1] && !write_kill_nxt &&
          !(stage_nxt[AGE_WRITE].read_back && stage_nxt[AGE_WRITE].shadow) &&
          stage_nxt[AGE_WRITE].err_double;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[AGE_WRITE-1]) begin
      event_slot_r <= stage_nxt[AGE_WRITE].slot;
      event_gen_r  <= stage_nxt[AGE_WRITE].gen;
      event_beat_r <= stage_nxt[AGE_WRITE].beat;
    end
  end

  // The final-beat event waits for the narrowing flags and leaves one cycle
  // after the write. Its flags, poison and data are those of the word just
  // written, which the bypass register holds in that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) final_valid_r <= 1'b0;
    else final_valid_r <= write_merge && write_op.final_event;
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[AGE_WRITE]) begin
      final_slot_r <= event_slot_r;
      final_gen_r  <= event_gen_r;
      final_beat_r <= event_beat_r;
    end
  end

  assign o_final_valid = final_valid_r;
  assign o_final = '{
          slot: final_slot_r,
          gen: final_gen_r,
          beat: final_beat_r,
          poison: ram_bypass_word_r.meta.poison,
          flags: ram_bypass_word_r.meta.flags,
          data: word_data(ram_bypass_word_r)
      };

  assign o_poison_valid = poison_valid_r;
  assign o_poison = '{kind: SLOT_EVT_POISON, slot: event_slot_r, gen: event_gen_r};

  // ============================================================================
  // Read-back response
  // ============================================================================

  assign o_rsp_valid = stage_valid_r[AGE_ALU_IN] && alu_in.read_back;
  assign o_rsp = '{
          tag: alu_in.tag,
          beat: alu_in.beat,
          final_beat: alu_in.meta.final_beat,
          stored: alu_in.meta.stored,
          poison: alu_in.meta.poison || alu_in.err_double,
          flags: alu_in.meta.flags,
          data: acc_r
      };

  // ============================================================================
  // Counters
  // ============================================================================

  // A beat dropped at entry and one freed at write-back can meet in a cycle,
  // so the stale pulses pass through a small backlog.
  logic [PENDING_W-1:0] stale_pending_r;
  logic [PENDING_W-1:0] stale_total;
  logic                 write_stale;

  assign write_stale = stage_valid_r[AGE_WRITE] && !write_op.read_back && write_kill_r;
  assign stale_total = stale_pending_r + PENDING_W'(drop_stale) + PENDING_W'(write_stale);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stale_pending_r <= '0;
    else if (stale_total != '0) stale_pending_r <= stale_total - 1'b1;
  end

  // Counts leave one cycle after the write-back, so no port sees the
  // write-stage logic directly
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_count <= '0;
    end else begin
      o_count.corrected     <= write_counted && write_op.err_single;
      o_count.uncorrectable <= write_counted && write_op.err_double;
      o_count.stale_beat    <= stale_total != '0;
    end
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  logic       [STAGES-1:0] overlap;
  final_evt_t              final_written_r;

  // Event of the word written in the previous cycle
  always_ff @(posedge i_clk) begin
    final_written_r <= '{
        slot: write_op.slot,
        gen: write_op.gen,
        beat: write_op.beat,
        poison: write_meta.poison,
        flags: write_meta.flags,
        data: result_r
    };
  end

  // Other live ops on the word at issue. A forwarded op may only see its
  // predecessor one ALU pass ahead and the op before that, which writes now.
  always_comb begin
    overlap = '0;
    for (int age = AGE_ISSUE + 1; age < STAGES; age++) begin
      overlap[age] = stage_valid_r[age] && !stage_r[age].read_back && !stage_r[age].kill &&
          same_word(stage_r[age], stage_r[AGE_ISSUE]);
    end
  end

  a_bank_of :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> 32'(bank_of(
      i_beat.meta.slot, i_beat.meta.beat
  )) == BANK_ID);
  a_beat_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> 32'(i_beat.meta.slot) < NUM_SLOTS);
  a_rd_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> 32'(i_rd.slot) < NUM_SLOTS &&
      32'(bank_of(
      i_rd.slot, i_rd.beat
  )) == BANK_ID);
  a_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> 32'(i_free.slot) < NUM_SLOTS);
  a_beat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && !o_beat_ready |=> i_beat_valid && $stable(
      i_beat
  ));
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && !o_rd_ready |=> i_rd_valid && $stable(
      i_rd
  ));
  a_rd_excludes_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_take && beat_take));
  a_rsp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_take |-> ##RSP_LATENCY o_rsp_valid);
  a_buffer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_take |-> buffer_free_r[alloc_index_r]);
  a_held_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !port_ready |-> room);
  a_alu_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alu_valid == stage_valid_r[AGE_ALU_OUT]);
  a_forward_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[AGE_ALU_IN] && alu_in.forward |->
      stage_valid_r[AGE_ALU_OUT] && same_word(
      alu_out, alu_in
  ) && !alu_out.read_back);
  a_no_lost_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[AGE_ISSUE] && !stage_r[AGE_ISSUE].read_back && !stage_r[AGE_ISSUE].kill |->
      (stage_r[AGE_ISSUE].forward ?
      overlap[ALU_LATENCY] && (overlap & ~(STAGES'(1) << ALU_LATENCY) &
      ~(STAGES'(1) << AGE_WRITE)) == '0 : overlap == '0));
  a_stale_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&stale_pending_r));
  a_final_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_merge && write_op.final_event |=> o_final_valid);
  a_final_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_final_valid |-> $past(
      write_merge && write_op.final_event
  ));
  a_final_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_final_valid |-> o_final == final_written_r);
  a_poison_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_poison_valid == (write_counted && write_op.err_double));
  a_poison_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_poison_valid |-> event_slot_r == write_op.slot && event_gen_r == write_op.gen);
  a_buffer_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      buffer_release && port_take |-> buffer_release_index != alloc_index_r);
  a_bypass_merge_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_bypass && !stage_r[AGE_ISSUE].read_back && !stage_r[AGE_ISSUE].kill |-> write_scrub);
  // The narrowing flags that the ALU presents belong to the op in the write
  // stage, the merge that made its word final
  a_write_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_narrow_r |-> stage_valid_r[AGE_WRITE] && !write_op.read_back && !write_op.store &&
      write_op.meta.final_beat && write_op.meta.count == write_op.child_count);
  a_forward_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      forward_narrow_r |-> write_narrow_r && stage_valid_r[AGE_ALU_IN+1] &&
      stage_r[AGE_ALU_IN+1].forward && same_word(
      stage_r[AGE_ALU_IN+1], write_op
  ));
  c_bypass_read_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_bypass && stage_r[AGE_ISSUE].read_back);
  c_bypass_merge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_bypass && !stage_r[AGE_ISSUE].read_back);
  c_read_back_yield :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) read_back_yield != '0);
  c_forward_narrow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) forward_narrow_r && i_alu_narrow_flags != '0);
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_beat_ready, o_rd_ready, o_final_valid, o_rsp_valid, o_poison_valid, o_alu_valid, o_count}
  ));
  a_forward_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[AGE_ALU_IN-1] |-> !$isunknown(
      o_alu_forward_next
  ));
`endif

endmodule
