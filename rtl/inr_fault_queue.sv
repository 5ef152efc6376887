// ==============================================================================
// inr_fault_queue.sv : fault record queue in flops
// ==============================================================================

module inr_fault_queue
  import inr_pkg::*;
#(
    parameter  int DEPTH   = FAULT_QUEUE_DEPTH,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int LEVEL_W = $clog2(DEPTH) + 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_push,
    input  fault_t               i_record,
    input  logic                 i_pop,
    output logic                 o_full,
    output logic                 o_head_valid,
    output fault_t               o_head,
    output logic   [LEVEL_W-1:0] o_level
);

  fault_t               records_r [DEPTH];
  logic   [  PTR_W-1:0] head_r;
  logic   [  PTR_W-1:0] tail_r;
  logic   [LEVEL_W-1:0] level_r;
  logic   [LEVEL_W-1:0] level_nxt;

  // ============================================================================
  // Pointers and level
  // ============================================================================

  always_comb begin
    level_nxt = level_r;
    if (i_push && !i_pop) level_nxt = level_r + 1'b1;
    else if (i_pop && !i_push) level_nxt = level_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      level_r <= '0;
    end else begin
      if (i_pop) head_r <= head_r + 1'b1;
      if (i_push) tail_r <= tail_r + 1'b1;
      level_r <= level_nxt;
    end
  end

  // ============================================================================
  // Records
  // ============================================================================

  // A push into a full queue is allowed in the cycle of a pop. The head is
  // read before the edge, so the pop still takes the old record.
  always_ff @(posedge i_clk) begin
    if (i_push) records_r[tail_r] <= i_record;
  end

  assign o_full       = level_r == LEVEL_W'(DEPTH);
  assign o_head_valid = level_r != '0;
  assign o_head       = records_r[head_r];
  assign o_level      = level_r;

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_level_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_W'(DEPTH));

  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full || i_pop);

  a_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PTR_W'(tail_r - head_r) == PTR_W'(level_r));

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_valid && !i_pop |=> o_head_valid && $stable(
      o_head
  ));
`endif

endmodule
