// ==============================================================================
// inr_fault_queue_check.sv : record order checker for inr_fault_queue
// ==============================================================================

module inr_fault_queue_check
  import inr_pkg::*;
#(
    parameter  int DEPTH   = FAULT_QUEUE_DEPTH,
    localparam int LEVEL_W = $clog2(DEPTH) + 1
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_push,
    input fault_t               i_record,
    input logic                 i_pop,
    input logic                 o_full,
    input logic                 o_head_valid,
    input fault_t               o_head,
    input logic   [LEVEL_W-1:0] o_level
);

  // ============================================================================
  // Reference queue
  // ============================================================================

  fault_t model_q[$];
  fault_t model_head;
  int     model_size;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_q.delete();
    end else begin
      if (i_pop && model_q.size() != 0) model_q.pop_front();
      if (i_push) model_q.push_back(i_record);
    end
  end

  always_comb begin
    model_size = model_q.size();
    model_head = model_size != 0 ? model_q[0] : fault_t'(0);
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  a_level_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_level) == model_size)
  else $error("inr_fault_queue: level %0d, %0d records expected", o_level, model_size);

  a_full_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full == (model_size == DEPTH))
  else $error("inr_fault_queue: full flag wrong at %0d records", model_size);

  a_head_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      model_size != 0 |-> o_head_valid && o_head == model_head)
  else $error("inr_fault_queue: head is not the oldest record");

  a_empty_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_size == 0 |-> !o_head_valid)
  else $error("inr_fault_queue: head valid while empty");

endmodule

bind inr_fault_queue inr_fault_queue_check #(.DEPTH(DEPTH)) u_fault_queue_check (.*);
