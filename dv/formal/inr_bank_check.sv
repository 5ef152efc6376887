// ==============================================================================
// inr_bank_check.sv : merge sum checker for inr_bank
// ==============================================================================

module inr_bank_check
  import inr_pkg::*;
  import inr_bank_pkg::*;
#(
    parameter  int NUM_SLOTS    = SLOTS,
    parameter  int QUEUE_DEPTH  = COLLISION_DEPTH,
    localparam int WORDS        = NUM_SLOTS * WORDS_PER_SLOT_BANK,
    localparam int WORD_INDEX_W = $clog2(WORDS),
    localparam int SLOT_INDEX_W = $clog2(NUM_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       port_take,
    input beat_t      i_beat,
    input logic       i_free_valid,
    input slot_free_t i_free,
    input logic       o_poison_valid,
    input slot_evt_t  o_poison,

    input logic   o_alu_valid,
    input logic   o_alu_forward_next,
    input lanes_t o_alu_acc,
    input lanes_t o_alu_data,
    input lanes_t i_alu_result,

    input logic                     ram_wr_en,
    input logic  [WORD_INDEX_W-1:0] ram_wr_index,
    input word_t                    ram_wr_data,

    input logic                       held_valid,
    input bank_op_t                   held_op,
    input logic                       cmp_valid,
    input bank_op_t                   cmp_op,
    input logic                       pri_valid,
    input bank_op_t                   pri_op,
    input logic     [QUEUE_DEPTH-1:0] queue_valid,
    input bank_op_t                   queue_op     [QUEUE_DEPTH],
    input logic     [     STAGES-1:0] stage_valid_r,
    input bank_op_t                   stage_r      [     STAGES]
);

  typedef logic [WORD_INDEX_W-1:0] word_index_t;

  // Slot bits past the bank size are fixed for the bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_index_t index_of(input slot_t slot, input beat_idx_t beat);
    return {slot[SLOT_INDEX_W-1:0], beat[BEAT_IDX_W-1:BANK_SEL_W]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ============================================================================
  // Reference sums
  // ============================================================================

  // A word is checked while every beat into it is an INT32 sum merge of the
  // slot's first generation. A free or an uncorrectable error of its slot, or
  // any other operation, ends the check of the word until the next reset.
  lanes_t                  expected_r      [WORDS];
  lanes_t                  merged_r        [WORDS];
  lanes_t                  stored_r        [WORDS];
  logic        [WORDS-1:0] checked_r;
  logic                    written_r;
  word_index_t             written_index_r;
  lanes_t                  written_data;
  word_index_t             beat_index;
  logic                    beat_sum;
  bank_op_t                alu_op;
  word_index_t             alu_index;
  logic                    merging;
  logic                    alu_forward_r;
  lanes_t                  alu_acc;

  assign written_data = word_data(ram_wr_data);
  assign beat_index = index_of(i_beat.meta.slot, i_beat.meta.beat);
  assign beat_sum = i_beat.meta.op == OP_SUM && i_beat.meta.is_int &&
      i_beat.meta.dtype == DT_INT32 && !i_beat.meta.store;
  assign alu_op = stage_r[AGE_ALU_IN];
  assign alu_index = index_of(alu_op.slot, alu_op.beat);
  assign merging = o_alu_valid && !alu_op.read_back && !alu_op.err_double && checked_r[alu_index];

  // Accumulator operand as the ALU selects it
  always_ff @(posedge i_clk) begin
    alu_forward_r <= o_alu_forward_next;
  end

  assign alu_acc = alu_forward_r ? i_alu_result : o_alu_acc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_r <= '1;
      written_r <= 1'b0;
      for (int word = 0; word < WORDS; word++) begin
        expected_r[word] <= '0;
        merged_r[word]   <= '0;
        stored_r[word]   <= '0;
      end
    end else begin
      if (port_take && !beat_sum) checked_r[beat_index] <= 1'b0;
      if (port_take && beat_sum && i_beat.meta.strb && i_beat.meta.gen == '0) begin
        for (int lane = 0; lane < LANES; lane++) begin
          expected_r[beat_index][lane] <= expected_r[beat_index][lane] + i_beat.data[lane];
        end
      end

      if (merging) begin
        for (int lane = 0; lane < LANES; lane++) begin
          merged_r[alu_index][lane] <= merged_r[alu_index][lane] + o_alu_data[lane];
        end
      end
      if (o_alu_valid && !alu_op.read_back && alu_op.err_double) checked_r[alu_index] <= 1'b0;

      if (i_free_valid) begin
        checked_r[{i_free.slot[SLOT_INDEX_W-1:0], WORD_SEL_W'(0)}+:WORDS_PER_SLOT_BANK] <= '0;
      end
      if (o_poison_valid) begin
        checked_r[{o_poison.slot[SLOT_INDEX_W-1:0], WORD_SEL_W'(0)}+:WORDS_PER_SLOT_BANK] <= '0;
      end

      if (ram_wr_en) stored_r[ram_wr_index] <= written_data;
      written_r       <= ram_wr_en;
      written_index_r <= ram_wr_index;
    end
  end

  // ============================================================================
  // Ops of the word last written
  // ============================================================================

  function automatic logic on_word(input bank_op_t op, input word_index_t index);
    return index_of(op.slot, op.beat) == index;
  endfunction

  logic busy;

  always_comb begin
    busy = (held_valid && on_word(held_op, written_index_r)) ||
        (cmp_valid && on_word(cmp_op, written_index_r)) ||
        (pri_valid && on_word(pri_op, written_index_r));
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (queue_valid[entry] && on_word(queue_op[entry], written_index_r)) busy = 1'b1;
    end
    for (int age = 0; age < STAGES; age++) begin
      if (stage_valid_r[age] && on_word(stage_r[age], written_index_r)) busy = 1'b1;
    end
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  a_merge_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      merging |-> alu_acc == merged_r[alu_index])
  else $error("inr_bank: merge into word %0d misses an earlier merge", alu_index);

  // Nothing else changes a word between its writes, so the checks after each
  // write cover every cycle in which the word is idle
  a_sum_merged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      written_r && checked_r[written_index_r] && !busy |->
      merged_r[written_index_r] == expected_r[written_index_r])
  else $error("inr_bank: word %0d merged other beats than were taken", written_index_r);

  a_sum_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      written_r && checked_r[written_index_r] && !busy |->
      stored_r[written_index_r] == expected_r[written_index_r])
  else $error("inr_bank: word %0d holds a sum other than its merges", written_index_r);

  c_sum_landed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      written_r && checked_r[written_index_r] && !busy);

endmodule

bind inr_bank inr_bank_check #(
    .NUM_SLOTS  (NUM_SLOTS),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_bank_check (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .port_take         (port_take),
    .i_beat            (i_beat),
    .i_free_valid      (i_free_valid),
    .i_free            (i_free),
    .o_poison_valid    (o_poison_valid),
    .o_poison          (o_poison),
    .o_alu_valid       (o_alu_valid),
    .o_alu_forward_next(o_alu_forward_next),
    .o_alu_acc         (o_alu_acc),
    .o_alu_data        (o_alu_data),
    .i_alu_result      (i_alu_result),
    .ram_wr_en         (ram_wr_en),
    .ram_wr_index      (ram_wr_index),
    .ram_wr_data       (ram_wr_data),
    .held_valid        (!port_ready),
    .held_op           (intake.op),
    .cmp_valid         (u_collide.cmp_valid_r),
    .cmp_op            (u_collide.cmp_r),
    .pri_valid         (u_collide.pri_valid_r),
    .pri_op            (u_collide.pri_r),
    .queue_valid       (u_collide.queue_valid_r),
    .queue_op          (u_collide.queue_op_r),
    .stage_valid_r     (stage_valid_r),
    .stage_r           (stage_r)
);
