// ==============================================================================
// inr_slot_owner.sv : slot owner table and slot-event lookup
// ==============================================================================

module inr_slot_owner
  import inr_pkg::*;
  import inr_pipe_pkg::*;
#(
    parameter int SLOT_COUNT = SLOTS
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_enable,
    input  logic                   i_sweep,
    input  slot_t                  i_sweep_slot,
    input  logic                   i_alloc,
    input  slot_t                  i_alloc_slot,
    input  group_t                 i_alloc_group,
    input  seq_t                   i_alloc_seq,
    input  logic                   i_free,
    input  slot_gen_t              i_free_slot,
    input  logic       [PORTS-1:0] i_trunc_valid,
    output logic       [PORTS-1:0] o_trunc_ready,
    input  slot_evt_t  [PORTS-1:0] i_trunc,
    input  logic       [BANKS-1:0] i_poison_valid,
    input  slot_evt_t  [BANKS-1:0] i_poison,
    output logic                   o_evt_valid,
    input  logic                   i_evt_ready,
    output owned_evt_t             o_evt
);

  localparam int SOURCES = PORTS + 1;
  // Proof sizes below 64 slots use two words, so the word index keeps a bit
  localparam int WORD = SLOT_COUNT < 64 ? SLOT_COUNT / 2 : 32;
  localparam int WORDS = SLOT_COUNT / WORD;
  localparam int WORD_INDEX_W = $clog2(WORDS);
  localparam int BIT_INDEX_W = $clog2(WORD);

  typedef logic [WORD_INDEX_W-1:0] word_index_t;
  typedef logic [BIT_INDEX_W-1:0] bit_index_t;

  // Owner of a slot
  typedef struct packed {
    group_t group;
    seq_t   seq;
  } owner_t;

  // ============================================================================
  // Slot generations
  // ============================================================================

  // Generation of the slot's current or next operation. It moves on at the
  // free, in step with the generation that the return queue hands out.
  gen_t [SLOT_COUNT-1:0] slot_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_gen_r <= '0;
    else if (i_free) slot_gen_r[i_free_slot.slot] <= i_free_slot.gen + 1'b1;
  end

  // ============================================================================
  // Poison pending bits
  // ============================================================================

  // Only a poison event of the slot's current generation sets its pending bit,
  // and a free clears it. Other generations are dropped because the pipeline
  // would ignore them.
  logic      [     BANKS-1:0] poison_valid_r;
  slot_evt_t [     BANKS-1:0] poison_r;
  logic      [     BANKS-1:0] poison_current;
  logic      [SLOT_COUNT-1:0] pending_r;
  logic      [SLOT_COUNT-1:0] pending_nxt;
  logic      [SLOT_COUNT-1:0] pending_set;
  logic      [SLOT_COUNT-1:0] pending_clear;
  logic      [     WORDS-1:0] summary_r;

  // Poison input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) poison_valid_r <= '0;
    else poison_valid_r <= i_poison_valid;
    poison_r <= i_poison;
  end

  // Set and merge
  always_comb begin
    pending_set = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      poison_current[bank] = poison_valid_r[bank]
          && slot_gen_r[poison_r[bank].slot] == poison_r[bank].gen;
      if (poison_current[bank]) pending_set[poison_r[bank].slot] = 1'b1;
    end
    pending_nxt = (pending_r | pending_set) & ~pending_clear;
  end

  // The word summary is taken from the registered bits, so it trails them by
  // a cycle and keeps the OR tree off the set path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      summary_r <= '0;
    end else begin
      pending_r <= pending_nxt;
      for (int word = 0; word < WORDS; word++) begin
        summary_r[word] <= |pending_r[word*WORD+:WORD];
      end
    end
  end

  // ============================================================================
  // Poison drain
  // ============================================================================

  // Round robin word pick
  word_index_t             word_r;
  word_index_t             word_nxt;
  logic        [WORDS-1:0] word_after_r;
  logic        [WORDS-1:0] word_after_nxt;
  logic        [WORDS-1:0] word_masked;
  logic        [WORDS-1:0] word_candidates;
  logic        [WORDS-1:0] word_lower;
  logic        [WORDS-1:0] word_first;

  assign word_masked     = summary_r & word_after_r;
  assign word_candidates = (|word_masked) ? word_masked : summary_r;

  always_comb begin
    word_nxt = word_r;
    for (int word = 0; word < WORDS; word++) begin
      word_lower           = WORDS'((1 << word) - 1);
      word_first[word]     = word_candidates[word] && !(|(word_candidates & word_lower));
      word_after_nxt[word] = |(word_first & word_lower);
      if (word_first[word]) word_nxt = word_index_t'(word);
    end
  end

  // Word pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r       <= '0;
      word_after_r <= '1;
    end else if (|summary_r) begin
      word_r       <= word_nxt;
      word_after_r <= word_after_nxt;
    end
  end

  // First pending bit of the picked word. The word was picked a cycle ago,
  // so it can have emptied since, which only costs a cycle.
  logic       [WORD-1:0] word_bits;
  gen_t       [WORD-1:0] word_gens;
  logic       [WORD-1:0] bit_first;
  logic       [WORD-1:0] bit_lower;
  bit_index_t            bit_index;
  gen_t                  drain_gen;
  logic                  drain;
  logic                  poison_head_valid_r;
  logic                  poison_head_valid_nxt;
  logic                  poison_pop;
  slot_evt_t             poison_head_r;

  // Bits of the picked word
  assign word_bits = pending_r[word_r*WORD+:WORD];
  assign word_gens = slot_gen_r[word_r*WORD+:WORD];

  always_comb begin
    bit_index = '0;
    drain_gen = '0;
    for (int bit_pos = 0; bit_pos < WORD; bit_pos++) begin
      bit_lower          = WORD'((1 << bit_pos) - 1);
      bit_first[bit_pos] = word_bits[bit_pos] && !(|(word_bits & bit_lower));
      if (bit_first[bit_pos]) begin
        bit_index = bit_index_t'(bit_pos);
        drain_gen = drain_gen | word_gens[bit_pos];
      end
    end
  end

  // Drain and clear
  assign drain = (|word_bits) && (!poison_head_valid_r || poison_pop);

  always_comb begin
    pending_clear = '0;
    if (drain) pending_clear[{word_r, bit_index}] = 1'b1;
    if (i_free) pending_clear[i_free_slot.slot] = 1'b1;
  end

  // Poison head
  assign poison_head_valid_nxt = drain || (poison_head_valid_r && !poison_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) poison_head_valid_r <= 1'b0;
    else poison_head_valid_r <= poison_head_valid_nxt;
    if (drain) begin
      poison_head_r <= '{kind: SLOT_EVT_POISON, slot: {word_r, bit_index}, gen: drain_gen};
    end
  end

  // ============================================================================
  // Source arbitration
  // ============================================================================

  logic      [SOURCES-1:0] grant_r;
  logic      [SOURCES-1:0] grant_nxt;
  logic      [SOURCES-1:0] request_nxt;
  logic      [SOURCES-1:0] take;
  slot_evt_t [SOURCES-1:0] source_evt;
  logic      [SOURCES-1:0] after_r;
  logic      [SOURCES-1:0] masked;
  logic      [SOURCES-1:0] candidates;
  logic      [SOURCES-1:0] first;
  logic      [SOURCES-1:0] after_nxt;
  logic      [SOURCES-1:0] lower;
  logic      [  PORTS-1:0] trunc_taken;
  logic                    poison_spare;
  slot_evt_t               picked;
  logic                    issue;
  logic                    move;
  logic                    room;
  logic                    room_nxt;
  logic                    lookup_valid_r;
  logic                    lookup_valid_nxt;
  logic                    evt_valid_nxt;
  slot_evt_t               lookup_evt_r;

  // Truncations and poison head
  assign source_evt       = {poison_head_r, i_trunc};

  // Lookup and output stages
  assign move             = lookup_valid_r && (!o_evt_valid || i_evt_ready);
  assign room             = !lookup_valid_r || move;
  assign lookup_valid_nxt = issue || (lookup_valid_r && !move);
  assign evt_valid_nxt    = move || (o_evt_valid && !i_evt_ready);

  // The grant is registered, so no input reaches o_trunc_ready. It is made
  // only when one of the two stages will be empty, because a truncation on a
  // granted port is taken whatever inr_ctx does in that cycle.
  assign o_trunc_ready    = grant_r[PORTS-1:0];
  assign trunc_taken      = grant_r[PORTS-1:0] & i_trunc_valid;

  // The poison head also takes a free cycle in which no truncation waits
  assign poison_spare     = i_enable && grant_r == '0 && i_trunc_valid == '0 && room;
  assign poison_pop       = poison_head_valid_r && (grant_r[PORTS] || poison_spare);

  assign take             = {poison_pop, trunc_taken};
  assign issue            = |take;

  always_comb begin
    picked = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (take[source]) picked = picked | source_evt[source];
    end
  end

  // Sources still offering in the next cycle. A port that is taken now is
  // left out, because its next event is not known yet.
  assign request_nxt = {poison_head_valid_nxt, i_trunc_valid & ~trunc_taken} & {SOURCES{i_enable}};
  assign room_nxt    = !lookup_valid_nxt || !evt_valid_nxt;

  // Source round robin
  assign masked      = request_nxt & after_r;
  assign candidates  = (|masked) ? masked : request_nxt;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      lower             = SOURCES'((1 << source) - 1);
      first[source]     = candidates[source] && !(|(candidates & lower));
      after_nxt[source] = |(first & lower);
    end
  end

  assign grant_nxt = room_nxt ? first : '0;

  // Grant and lookup registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r        <= '0;
      after_r        <= '1;
      lookup_valid_r <= 1'b0;
    end else begin
      grant_r        <= grant_nxt;
      lookup_valid_r <= lookup_valid_nxt;
      if (|grant_nxt) after_r <= after_nxt;
    end
    if (issue) lookup_evt_r <= picked;
  end

  // ============================================================================
  // Owner table
  // ============================================================================

  logic   owner_write;
  slot_t  owner_write_slot;
  owner_t owner_write_data;
  owner_t owner_rdata;
  logic   owner_fresh_r;
  logic   owner_bypass_r;
  owner_t owner_hold_r;
  logic   owner_held;
  owner_t owner;

  // Sweep or allocation write
  assign owner_write      = i_sweep || i_alloc;
  assign owner_write_slot = i_sweep ? i_sweep_slot : i_alloc_slot;

  always_comb begin
    owner_write_data = '{group: i_alloc_group, seq: i_alloc_seq};
    if (i_sweep) owner_write_data = '0;
  end

  inr_ram_1r1w #(
      .DEPTH(SLOT_COUNT),
      .WIDTH($bits(owner_t))
  ) u_owner_ram (
      .i_clk    (i_clk),
      .i_rd_en  (issue),
      .i_rd_addr(picked.slot),
      .o_rd_data(owner_rdata),
      .i_wr_en  (owner_write),
      .i_wr_addr(owner_write_slot),
      .i_wr_data(owner_write_data)
  );

  // owner_hold_r takes the row being written when a lookup reads it, because
  // that RAM read is undefined. In every other cycle it keeps the RAM output,
  // which is valid only in the cycle after the read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_fresh_r  <= 1'b0;
      owner_bypass_r <= 1'b0;
    end else begin
      owner_fresh_r  <= issue;
      owner_bypass_r <= issue && owner_write && owner_write_slot == picked.slot;
    end
    owner_hold_r <= issue ? owner_write_data : owner;
  end

  assign owner_held = !owner_fresh_r;
  assign owner      = owner_held || owner_bypass_r ? owner_hold_r : owner_rdata;

  // ============================================================================
  // Output
  // ============================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_evt_valid <= 1'b0;
    else o_evt_valid <= evt_valid_nxt;
    if (move) o_evt <= '{evt: lookup_evt_r, group: owner.group, seq: owner.seq};
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  // Summary reference
  function automatic logic [WORDS-1:0] summary_of(input logic [SLOT_COUNT-1:0] bits);
    logic [WORDS-1:0] summary;
    for (int word = 0; word < WORDS; word++) summary[word] = |bits[word*WORD+:WORD];
    return summary;
  endfunction

  a_evt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid && !i_evt_ready |=> o_evt_valid && $stable(
      o_evt
  ));

  a_ready_only_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_trunc_ready & ~i_trunc_valid) == '0);

  a_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 summary_r == summary_of(
      $past(pending_r)
  ));

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_poison_assert
    a_poison_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        poison_current[bank] && !(i_free && i_free_slot.slot == poison_r[bank].slot)
        |=> pending_r[$past(
        poison_r[bank].slot
    )] || poison_head_valid_r);
  end

  a_drain_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain |-> pending_r[{word_r, bit_index}] && $onehot(
      bit_first
  ));

  c_poison_merge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(pending_set & pending_r));

  c_poison_stale :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(poison_valid_r & ~poison_current));

  c_poison_backlog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(pending_r) > BANKS);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant_r));

  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take));

  a_grant_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_r != '0 |-> !lookup_valid_r || !o_evt_valid);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (grant_r & ~{poison_head_valid_r, i_trunc_valid}) == '0);

  a_issue_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> room);

  c_owner_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move && !owner_held && owner_bypass_r);

  c_owner_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move && owner_held);

  a_no_lookup_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep |-> !issue && !i_alloc);
`endif

endmodule
