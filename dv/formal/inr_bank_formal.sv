// ==============================================================================
// inr_bank_formal.sv : formal harness of the bank's merge loop
// ==============================================================================

module inr_bank_formal
  import inr_pkg::*;
  import inr_bank_pkg::*;
#(
    parameter  int BANK_ID      = 1,
    parameter  int NUM_SLOTS    = 2,
    parameter  int QUEUE_DEPTH  = 4,
    localparam int SLOT_INDEX_W = $clog2(NUM_SLOTS),
    localparam int WORD_INDEX_W = SLOT_INDEX_W + WORD_SEL_W
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_beat_valid,
    input beat_t      i_beat,
    input logic       i_rd_valid,
    input rdreq_t     i_rd,
    input logic       i_free_valid,
    input slot_free_t i_free,

    // Word watched for the whole run, taken in the first cycle
    input slot_t                  i_track_slot,
    input logic  [WORD_SEL_W-1:0] i_track_sel
);

  // ============================================================================
  // Bank and ALU lane
  // ============================================================================

  logic                    beat_ready;
  logic                    alu_in_valid;
  op_e                     alu_in_op;
  logic                    alu_in_int;
  logic                    alu_in_store;
  logic                    alu_forward_next;
  lanes_t                  alu_in_acc;
  lanes_t                  alu_in_data;
  dtype_e                  alu_in_dtype;
  logic        [LANES-1:0] alu_in_lanes;
  logic                    alu_out_valid;
  lanes_t                  alu_out_result;
  flags_t                  alu_out_flags;
  flags_t                  alu_out_narrow_flags;
  logic                    final_valid;
  final_evt_t              final_evt;
  logic                    rd_ready;
  logic                    rsp_valid;
  rdrsp_t                  rsp;
  logic                    poison_valid;
  slot_evt_t               poison;
  bank_count_t             count;

  (* anyseq *)lanes_t                  free_lanes;

  inr_bank #(
      .BANK_ID    (BANK_ID),
      .NUM_SLOTS  (NUM_SLOTS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_bank (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_beat_valid      (i_beat_valid),
      .o_beat_ready      (beat_ready),
      .i_beat            (i_beat),
      .o_alu_valid       (alu_in_valid),
      .o_alu_op          (alu_in_op),
      .o_alu_int         (alu_in_int),
      .o_alu_store       (alu_in_store),
      .o_alu_forward_next(alu_forward_next),
      .o_alu_acc         (alu_in_acc),
      .o_alu_data        (alu_in_data),
      .o_alu_dtype       (alu_in_dtype),
      .o_alu_lanes       (alu_in_lanes),
      .i_alu_valid       (alu_out_valid),
      .i_alu_result      (alu_out_result),
      .i_alu_flags       (alu_out_flags),
      .i_alu_narrow_flags(alu_out_narrow_flags),
      .o_final_valid     (final_valid),
      .o_final           (final_evt),
      .i_rd_valid        (i_rd_valid),
      .o_rd_ready        (rd_ready),
      .i_rd              (i_rd),
      .o_rsp_valid       (rsp_valid),
      .o_rsp             (rsp),
      .i_free_valid      (i_free_valid),
      .i_free            (i_free),
      .o_poison_valid    (poison_valid),
      .o_poison          (poison),
      .o_count           (count)
  );

  // ALU lane 0 as INT32 sum and store, the only operations of the tracked
  // word, with the ALU's choice of the forwarded result. The other lanes and
  // the flags reach only other words and the metadata, so they are left free.
  logic                alu_valid_r       [ALU_LATENCY];
  logic   [LANE_W-1:0] alu_result_r      [ALU_LATENCY];
  logic                alu_forward_r;
  logic   [LANE_W-1:0] alu_acc;

  (* anyseq *)flags_t              free_flags;
  (* anyseq *)flags_t              free_narrow_flags;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < ALU_LATENCY; stage++) alu_valid_r[stage] <= 1'b0;
    end else begin
      alu_valid_r[0] <= alu_in_valid;
      for (int stage = 1; stage < ALU_LATENCY; stage++) alu_valid_r[stage] <= alu_valid_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    alu_forward_r <= alu_forward_next;
  end

  assign alu_acc = alu_forward_r ? alu_result_r[ALU_LATENCY-1] : alu_in_acc[0];

  always_ff @(posedge i_clk) begin
    alu_result_r[0] <= alu_in_store ? alu_in_data[0] : alu_acc + alu_in_data[0];
    for (int stage = 1; stage < ALU_LATENCY; stage++) alu_result_r[stage] <= alu_result_r[stage-1];
  end

  always_comb begin
    alu_out_valid        = alu_valid_r[ALU_LATENCY-1];
    alu_out_result       = free_lanes;
    alu_out_result[0]    = alu_result_r[ALU_LATENCY-1];
    alu_out_flags        = free_flags;
    alu_out_narrow_flags = free_narrow_flags;
  end

  // ============================================================================
  // Tracked word
  // ============================================================================

  slot_t                    track_slot;
  logic  [  WORD_SEL_W-1:0] track_sel;

  logic  [WORD_INDEX_W-1:0] track_index;

  assign track_index = {track_slot[SLOT_INDEX_W-1:0], track_sel};

  function automatic logic tracked(input bank_op_t op);
    return op.slot == track_slot && op.beat[BEAT_IDX_W-1:BANK_SEL_W] == track_sel;
  endfunction

  // ============================================================================
  // Input rules
  // ============================================================================

  logic started;

  inr_formal_reset u_reset (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_started (started),
      .o_in_reset()
  );

  always_ff @(posedge i_clk) begin
    if (!started) begin
      track_slot <= i_track_slot;
      track_sel  <= i_track_sel;
    end
  end

  // Beats, read-backs and frees name slots of this bank, and each beat and
  // read-back a word that the bank holds
  m_beat_slot :
  assume property (@(posedge i_clk) !i_beat_valid || 32'(i_beat.meta.slot) < NUM_SLOTS);
  m_beat_bank :
  assume property (@(posedge i_clk) !i_beat_valid || 32'(bank_of(
      i_beat.meta.slot, i_beat.meta.beat
  )) == BANK_ID);
  m_rd_slot :
  assume property (@(posedge i_clk) !i_rd_valid || 32'(i_rd.slot) < NUM_SLOTS);
  m_rd_bank :
  assume property (@(posedge i_clk) !i_rd_valid || 32'(bank_of(i_rd.slot, i_rd.beat)) == BANK_ID);
  m_free_slot :
  assume property (@(posedge i_clk) !i_free_valid || 32'(i_free.slot) < NUM_SLOTS);

  // The property is an INT32 sum, so every beat of the tracked word is an
  // INT32 sum merge. Stores, min, max and FP keep the same hazard path.
  logic beat_tracked;

  assign beat_tracked = i_beat.meta.slot == track_slot &&
      i_beat.meta.beat[BEAT_IDX_W-1:BANK_SEL_W] == track_sel;

  m_track_sum :
  assume property (@(posedge i_clk)
      !i_beat_valid || !beat_tracked || (i_beat.meta.op == OP_SUM && i_beat.meta.is_int &&
      i_beat.meta.dtype == DT_INT32 && !i_beat.meta.store));

  m_track_slot :
  assume property (@(posedge i_clk) 32'(i_track_slot) < NUM_SLOTS);

  // ============================================================================
  // Expected and stored values of the tracked lane
  // ============================================================================

  // A free of the tracked slot ends the word's life, so the checks stop there.
  // Until then the slot keeps generation 0 and a beat of any other generation
  // is stale.
  logic                tracking_r;
  logic   [LANE_W-1:0] expected_r;
  logic   [LANE_W-1:0] merged_r;
  logic   [LANE_W-1:0] stored_r;
  logic                counted;
  logic                merging;
  lanes_t              written;

  assign counted = i_beat_valid && beat_ready && beat_tracked && i_beat.meta.strb &&
      i_beat.meta.gen == '0;
  assign merging = u_bank.stage_valid_r[AGE_ALU_IN] && tracked(
      u_bank.alu_in
  ) && !u_bank.alu_in.read_back;
  assign written = word_data(u_bank.ram_wr_data);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b1;
      expected_r <= '0;
      merged_r   <= '0;
      stored_r   <= '0;
    end else begin
      if (i_free_valid && i_free.slot == track_slot) tracking_r <= 1'b0;
      if (counted) expected_r <= expected_r + i_beat.data[0];
      if (merging) merged_r <= merged_r + alu_in_data[0];
      if (u_bank.ram_wr_en && u_bank.ram_wr_index == track_index) stored_r <= written[0];
    end
  end

  // ============================================================================
  // Ops of the tracked word in the bank
  // ============================================================================

  logic busy;

  always_comb begin
    busy = (!u_bank.port_ready && tracked(u_bank.intake.op)) ||
        (u_bank.u_collide.cmp_valid_r && tracked(u_bank.u_collide.cmp_r)) ||
        (u_bank.u_collide.pri_valid_r && tracked(u_bank.u_collide.pri_r));
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (u_bank.u_collide.queue_valid_r[entry] && tracked(
              u_bank.u_collide.queue_op_r[entry]
          )) begin
        busy = 1'b1;
      end
    end
    for (int age = 0; age < STAGES; age++) begin
      if (u_bank.stage_valid_r[age] && tracked(u_bank.stage_r[age])) busy = 1'b1;
    end
  end

  // ============================================================================
  // Properties
  // ============================================================================

  // Each merge of the word adds to the sum of every merge before it, and
  // once the word is idle every beat taken has been merged and stored
  a_merge_chain :
  assert property (@(posedge i_clk) !i_rst_n || !tracking_r || !merging || alu_acc == merged_r);
  a_sum_merged :
  assert property (@(posedge i_clk) !i_rst_n || !tracking_r || busy || merged_r == expected_r);
  a_sum_landed :
  assert property (@(posedge i_clk) !i_rst_n || !tracking_r || busy || stored_r == expected_r);

endmodule
