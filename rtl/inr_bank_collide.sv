// ==============================================================================
// inr_bank_collide.sv : hazard compare, collision queue and issue choice
// ==============================================================================

module inr_bank_collide
  import inr_pkg::*;
  import inr_bank_pkg::*;
#(
    parameter int DEPTH = COLLISION_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Beats taken at the port
    input  logic     i_enter_valid,
    input  bank_op_t i_enter,
    input  logic     i_enter_empty,
    output logic     o_room,

    // Generation of the slot at the compare stage
    output slot_t o_cmp_slot,
    input  gen_t  i_cmp_gen,

    // Beat offered at the port
    input logic i_port_valid,

    // Read-back requests
    input  logic     i_rd_valid,
    output logic     o_rd_ready,
    input  bank_op_t i_rd,

    // Registered slot free
    input logic       i_free_valid,
    input slot_free_t i_free,

    // Words between issue and write
    input logic     [HAZARD_AGES-1:0] i_flight_valid,
    input bank_op_t [HAZARD_AGES-1:0] i_flight,

    // Issue
    output logic     o_issue_valid,
    output bank_op_t o_issue,

    // Beats dropped before issue
    output logic          o_drop_valid,
    output buffer_index_t o_drop_index,
    output logic          o_drop_stale
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int INDEX_W = $clog2(DEPTH);

  typedef logic [INDEX_W-1:0] queue_index_t;

  // Predecessor age at the priority stage whose successor issues next cycle
  localparam int EXACT_AGE = ALU_LATENCY - 1;

  localparam delay_t DELAY_DUE = delay_t'(1);
  localparam delay_t DELAY_CHAIN = delay_t'(ALU_LATENCY);
  localparam delay_t DELAY_DISPLACED = delay_t'(AGE_WRITE - EXACT_AGE);

  // ============================================================================
  // Compare stage
  // ============================================================================

  logic                           cmp_valid_r;
  bank_op_t                       cmp_r;
  logic                           cmp_empty_r;

  logic                           pri_valid_r;
  bank_op_t                       pri_r;
  logic                           pri_stale_r;
  logic                           pri_empty_r;
  logic                           pri_match_last_r;
  logic         [      DEPTH-1:0] pri_match_queue_r;
  logic         [HAZARD_AGES-1:0] pri_match_flight_r;

  logic         [      DEPTH-1:0] queue_valid_r;
  bank_op_t                       queue_op_r         [DEPTH];
  logic         [      DEPTH-1:0] queue_tail_r;
  logic         [      DEPTH-1:0] queue_exact_r;
  logic         [      DEPTH-1:0] queue_wait_r;
  queue_index_t                   queue_pred_r       [DEPTH];
  delay_t                         queue_delay_r      [DEPTH];
  logic         [    COUNT_W-1:0] queue_count_r;

  logic                           match_last;
  logic         [      DEPTH-1:0] match_queue;
  logic         [HAZARD_AGES-1:0] match_flight;

  always_comb begin
    match_last = pri_valid_r && same_word(cmp_r, pri_r);
    for (int entry = 0; entry < DEPTH; entry++) begin
      match_queue[entry] = queue_valid_r[entry] && queue_tail_r[entry] &&
          same_word(cmp_r, queue_op_r[entry]);
    end
    for (int age = 0; age < HAZARD_AGES; age++) begin
      match_flight[age] = i_flight_valid[age] && same_word(cmp_r, i_flight[age]);
    end
  end

  assign o_cmp_slot = cmp_r.slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
      pri_valid_r <= 1'b0;
    end else begin
      cmp_valid_r <= i_enter_valid;
      pri_valid_r <= cmp_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cmp_r              <= i_enter;
    cmp_empty_r        <= i_enter_empty;
    pri_r              <= cmp_r;
    pri_r.kill         <= cmp_r.kill || freed(cmp_r, i_free_valid, i_free);
    pri_stale_r        <= cmp_r.gen != i_cmp_gen;
    pri_empty_r        <= cmp_empty_r;
    pri_match_last_r   <= match_last;
    pri_match_queue_r  <= match_queue;
    pri_match_flight_r <= match_flight;
  end

  // ============================================================================
  // Priority stage and predecessor search
  // ============================================================================

  logic         last_ok_r;
  logic         last_issued_r;
  queue_index_t last_entry_r;
  logic         last_pick_valid_r;
  queue_index_t last_pick_r;

  pred_kind_e   pred_kind;
  delay_t       pred_age;
  queue_index_t pred_entry;
  queue_index_t queue_hit;

  // The last beat at this stage and the entry picked last cycle have moved on
  // since the compare, so a hit on either is renamed to where it is now.
  always_comb begin
    pred_kind  = PRED_NONE;
    pred_age   = '0;
    pred_entry = '0;
    queue_hit  = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (pri_match_queue_r[entry]) queue_hit = queue_index_t'(entry);
    end

    if (pri_match_last_r && last_ok_r) begin
      if (last_issued_r) begin
        pred_kind = PRED_FLIGHT;
      end else begin
        pred_kind  = PRED_QUEUE;
        pred_entry = last_entry_r;
      end
    end else if (pri_match_queue_r != '0) begin
      if (last_pick_valid_r && last_pick_r == queue_hit) begin
        pred_kind = PRED_FLIGHT;
      end else begin
        pred_kind  = PRED_QUEUE;
        pred_entry = queue_hit;
      end
    end else begin
      for (int age = HAZARD_AGES - 1; age >= 0; age--) begin
        if (pri_match_flight_r[age]) begin
          pred_kind = PRED_FLIGHT;
          pred_age  = delay_t'(age + 1);
        end
      end
    end
  end

  // ============================================================================
  // Issue choice
  // ============================================================================

  // An entry may issue once its delay is down to one, and an exact entry must
  // issue in that very cycle because its predecessor is then forwarded from
  // the ALU. A waiting entry starts its delay when its predecessor issues.

  logic          [DEPTH-1:0] queue_due;
  logic          [DEPTH-1:0] queue_ready;
  queue_index_t              due_index;
  queue_index_t              ready_index;
  queue_index_t              ready_low;
  queue_index_t              ready_high;
  logic                      ready_wrap;
  queue_index_t              ready_start_r;
  logic                      turn_r;
  logic                      pri_drop;
  logic                      pri_ok;
  logic                      pri_exact_now;
  logic                      pri_free_now;
  issue_source_e             source;
  logic                      pick_valid;
  queue_index_t              pick_index;
  logic                      pri_issue;
  logic                      pri_enqueue;

  // Round robin over ready entries
  always_comb begin
    due_index  = '0;
    ready_low  = '0;
    ready_high = '0;
    ready_wrap = 1'b1;
    for (int entry = 0; entry < DEPTH; entry++) begin
      queue_due[entry] = queue_valid_r[entry] && queue_exact_r[entry] && !queue_wait_r[entry] &&
          queue_delay_r[entry] == DELAY_DUE;
      queue_ready[entry] = queue_valid_r[entry] && !queue_exact_r[entry] &&
          !queue_wait_r[entry] && queue_delay_r[entry] <= DELAY_DUE;
    end
    for (int entry = DEPTH - 1; entry >= 0; entry--) begin
      if (queue_due[entry]) due_index = queue_index_t'(entry);
      if (queue_ready[entry]) ready_low = queue_index_t'(entry);
      if (queue_ready[entry] && queue_index_t'(entry) >= ready_start_r) begin
        ready_high = queue_index_t'(entry);
        ready_wrap = 1'b0;
      end
    end
    ready_index = ready_wrap ? ready_low : ready_high;
  end

  assign pri_drop = pri_valid_r && (pri_stale_r || pri_empty_r || pri_r.kill || freed(
      pri_r, i_free_valid, i_free
  ));
  assign pri_ok = pri_valid_r && !pri_drop;
  assign pri_exact_now = pri_ok && pred_kind == PRED_FLIGHT && pred_age == delay_t'(EXACT_AGE);
  assign pri_free_now = pri_ok &&
      (pred_kind == PRED_NONE || (pred_kind == PRED_FLIGHT && pred_age >= delay_t'(AGE_WRITE)));

  // An entry that is due must issue in its own cycle, so it outranks the
  // read-back. In a merge turn the read-back is refused and a ready entry
  // goes ahead of the beat at the priority stage.
  assign o_rd_ready = queue_due == '0 && !turn_r;

  always_comb begin
    if (queue_due != '0) source = ISSUE_QUEUE_DUE;
    else if (turn_r && queue_ready != '0) source = ISSUE_QUEUE_READY;
    else if (i_rd_valid && !turn_r) source = ISSUE_READ_BACK;
    else if (pri_exact_now) source = ISSUE_BEAT;
    else if (queue_ready != '0) source = ISSUE_QUEUE_READY;
    else if (pri_free_now) source = ISSUE_BEAT;
    else source = ISSUE_NONE;
  end

  assign pick_valid  = source == ISSUE_QUEUE_DUE || source == ISSUE_QUEUE_READY;
  assign pick_index  = source == ISSUE_QUEUE_DUE ? due_index : ready_index;
  assign pri_issue   = source == ISSUE_BEAT;
  assign pri_enqueue = pri_ok && !pri_issue;

  always_comb begin
    o_issue_valid = source != ISSUE_NONE;
    unique case (source)
      ISSUE_QUEUE_DUE: begin
        o_issue         = queue_op_r[due_index];
        o_issue.forward = 1'b1;
      end
      ISSUE_READ_BACK: o_issue = i_rd;
      ISSUE_BEAT: begin
        o_issue         = pri_r;
        o_issue.forward = pri_exact_now;
      end
      ISSUE_QUEUE_READY: begin
        o_issue         = queue_op_r[ready_index];
        o_issue.forward = 1'b0;
      end
      default:         o_issue = pri_r;
    endcase

    // A read-back learns its generation at the issue stage
    if (!o_issue.read_back) o_issue.kill = o_issue.kill || freed(o_issue, i_free_valid, i_free);
  end

  assign o_drop_valid = pri_drop;
  assign o_drop_index = pri_r.buffer_index;
  assign o_drop_stale = pri_valid_r && (pri_stale_r || pri_r.kill || freed(
      pri_r, i_free_valid, i_free
  ));

  // ============================================================================
  // Merge turn
  // ============================================================================

  // After QUEUE_YIELD_LIMIT cycles in a row in which a ready entry is passed
  // over or a beat with room is refused for a read-back, the next cycle
  // without a due entry is a merge turn. The turn is registered to keep the
  // read-back ready free of the late valid inputs.
  logic         port_yield;
  logic         queue_yield;
  logic         turn_taken;
  yield_count_t yield_count_r;

  assign port_yield  = i_port_valid && o_room && i_rd_valid && o_rd_ready;
  assign queue_yield = queue_ready != '0 && source != ISSUE_QUEUE_READY;
  assign turn_taken  = turn_r && queue_due == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      yield_count_r <= '0;
      turn_r        <= 1'b0;
      ready_start_r <= '0;
    end else begin
      if (turn_taken || !(port_yield || queue_yield)) begin
        yield_count_r <= '0;
        turn_r        <= 1'b0;
      end else if (yield_count_r == yield_count_t'(QUEUE_YIELD_LIMIT - 1)) begin
        turn_r <= 1'b1;
      end else begin
        yield_count_r <= yield_count_r + 1'b1;
      end

      if (source == ISSUE_QUEUE_READY) begin
        ready_start_r <= ready_index == queue_index_t'(DEPTH - 1) ? '0 : ready_index + 1'b1;
      end
    end
  end

  // ============================================================================
  // Schedule of a beat that enters the queue
  // ============================================================================

  logic   sched_exact;
  logic   sched_wait;
  delay_t sched_delay;

  always_comb begin
    sched_exact = 1'b0;
    sched_wait  = 1'b0;
    sched_delay = '0;
    unique case (pred_kind)
      PRED_FLIGHT: begin
        if (pred_age == delay_t'(EXACT_AGE)) begin
          // Lost its cycle to a read-back or a merge turn, so it waits for
          // the write instead
          sched_delay = DELAY_DISPLACED;
        end else if (pred_age < delay_t'(EXACT_AGE)) begin
          sched_exact = 1'b1;
          sched_delay = delay_t'(EXACT_AGE) - pred_age;
        end else if (pred_age < delay_t'(AGE_WRITE)) begin
          sched_delay = delay_t'(AGE_WRITE) - pred_age;
        end
      end
      PRED_QUEUE: begin
        sched_exact = 1'b1;
        if (pick_valid && pick_index == pred_entry) sched_delay = DELAY_CHAIN;
        else sched_wait = 1'b1;
      end
      default: ;
    endcase
  end

  // ============================================================================
  // Collision queue
  // ============================================================================

  queue_index_t alloc_index;

  always_comb begin
    alloc_index = '0;
    for (int entry = DEPTH - 1; entry >= 0; entry--) begin
      if (!queue_valid_r[entry]) alloc_index = queue_index_t'(entry);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      queue_tail_r  <= '0;
      queue_exact_r <= '0;
      queue_wait_r  <= '0;
      queue_count_r <= '0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        queue_pred_r[entry]  <= '0;
        queue_delay_r[entry] <= '0;
      end
      last_ok_r         <= 1'b0;
      last_issued_r     <= 1'b0;
      last_pick_valid_r <= 1'b0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (pick_valid && pick_index == queue_index_t'(entry)) queue_valid_r[entry] <= 1'b0;

        if (pri_enqueue && alloc_index == queue_index_t'(entry)) begin
          queue_valid_r[entry] <= 1'b1;
          queue_tail_r[entry]  <= 1'b1;
          queue_exact_r[entry] <= sched_exact;
          queue_wait_r[entry]  <= sched_wait;
          queue_pred_r[entry]  <= pred_entry;
          queue_delay_r[entry] <= sched_delay;
        end else begin
          // The successor of a picked entry issues one ALU pass after it
          if (queue_wait_r[entry] && pick_valid && queue_pred_r[entry] == pick_index) begin
            queue_wait_r[entry]  <= 1'b0;
            queue_delay_r[entry] <= DELAY_CHAIN;
          end else if (!queue_wait_r[entry] && queue_delay_r[entry] != '0) begin
            queue_delay_r[entry] <= queue_delay_r[entry] - 1'b1;
          end

          if (pri_ok && pred_kind == PRED_QUEUE && pred_entry == queue_index_t'(entry)) begin
            queue_tail_r[entry] <= 1'b0;
          end
        end
      end
      queue_count_r     <= queue_count_r + COUNT_W'(pri_enqueue) - COUNT_W'(pick_valid);
      last_ok_r         <= pri_ok;
      last_issued_r     <= pri_issue;
      last_pick_valid_r <= pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    last_entry_r <= alloc_index;
    last_pick_r  <= pick_index;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (pri_enqueue && alloc_index == queue_index_t'(entry)) begin
        queue_op_r[entry] <= pri_r;
      end else begin
        queue_op_r[entry].kill <= queue_op_r[entry].kill ||
            freed(queue_op_r[entry], i_free_valid, i_free);
      end
    end
  end

  assign o_room = 32'(queue_count_r) + 32'(cmp_valid_r) + 32'(pri_valid_r) < DEPTH;

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  localparam int READY_WAIT_BOUND = DEPTH * (QUEUE_YIELD_LIMIT + 1);
  localparam int READY_WAIT_W = $clog2(READY_WAIT_BOUND + 1);

  logic [       DEPTH-1:0] queue_missed;
  logic [       DEPTH-1:0] queue_orphan;

  // Cycles that each ready entry was passed over, leaving out due issues
  logic [READY_WAIT_W-1:0] ready_wait_r [DEPTH];
  logic [       DEPTH-1:0] ready_late;
  logic [ YIELD_COUNT_W:0] port_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < DEPTH; entry++) ready_wait_r[entry] <= '0;
      port_wait_r <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (pri_enqueue && alloc_index == queue_index_t'(entry)) begin
          ready_wait_r[entry] <= '0;
        end else if (queue_ready[entry] && source != ISSUE_QUEUE_DUE &&
                     !(pick_valid && pick_index == queue_index_t'(entry)) &&
                     ready_wait_r[entry] != READY_WAIT_W'(READY_WAIT_BOUND)) begin
          ready_wait_r[entry] <= ready_wait_r[entry] + 1'b1;
        end
      end
      if (!port_yield) port_wait_r <= '0;
      else if (!(&port_wait_r)) port_wait_r <= port_wait_r + 1'b1;
    end
  end

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      ready_late[entry] = 32'(ready_wait_r[entry]) >= READY_WAIT_BOUND;
    end
  end

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      queue_missed[entry] = queue_valid_r[entry] && queue_exact_r[entry] &&
          !queue_wait_r[entry] && queue_delay_r[entry] == '0;
      queue_orphan[entry] = queue_valid_r[entry] && queue_wait_r[entry] &&
          (!queue_valid_r[queue_pred_r[entry]] || queue_pred_r[entry] == queue_index_t'(entry));
    end
  end

  a_one_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(queue_due));
  a_due_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_missed == '0);
  a_pred_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_orphan == '0);
  a_exact_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pri_exact_now |-> queue_due == '0);
  a_enqueue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pri_enqueue |-> !(&queue_valid_r));
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count_r) == $countones(
      queue_valid_r
  ));
  a_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(queue_count_r) + 32'(cmp_valid_r) + 32'(pri_valid_r) <= DEPTH);
  a_rd_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && o_rd_ready |-> o_issue_valid && o_issue.read_back);
  a_ready_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_late == '0);
  a_port_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(port_wait_r) <= QUEUE_YIELD_LIMIT);
  c_turn_read_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) turn_taken && i_rd_valid);
  c_turn_port :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      turn_taken && i_rd_valid && i_port_valid && o_room);
  a_issue_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_issue_valid, o_rd_ready, o_room, o_drop_valid}
  ));
`endif

endmodule
