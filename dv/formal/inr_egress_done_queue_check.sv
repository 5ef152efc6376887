// ==============================================================================
// inr_egress_done_queue_check.sv : order checker for the send-done queue
// ==============================================================================

module inr_egress_done_queue_check
  import inr_pkg::*;
#(
    parameter  int DEPTH   = SEND_DONE_DEPTH,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_drop_valid,
    input send_done_t               i_drop,
    input logic                     i_ctx_valid,
    input send_done_t               i_ctx,
    input logic                     o_valid,
    input logic                     i_ready,
    input send_done_t               o_data,
    input logic       [COUNT_W-1:0] o_count
);

  // ============================================================================
  // Reference queue
  // ============================================================================

  send_done_t model_q    [$];
  send_done_t model_head;
  int         model_size;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_q.delete();
    end else begin
      if (o_valid && i_ready && model_q.size() != 0) model_q.pop_front();
      if (i_drop_valid) model_q.push_back(i_drop);
      if (i_ctx_valid) model_q.push_back(i_ctx);
    end
  end

  always_comb begin
    model_size = model_q.size();
    model_head = model_size != 0 ? model_q[0] : send_done_t'(0);
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_count) == model_size)
  else $error("inr_egress_done_queue: count %0d, %0d reports expected", o_count, model_size);

  a_valid_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (model_size != 0))
  else $error("inr_egress_done_queue: valid flag wrong at %0d reports", model_size);

  a_head_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_size != 0 |-> o_data == model_head)
  else $error("inr_egress_done_queue: head is not the oldest report");

endmodule

bind inr_egress_done_queue inr_egress_done_queue_check #(.DEPTH(DEPTH)) u_done_queue_check (.*);
