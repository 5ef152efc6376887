// ==============================================================================
// inr_egress_pending_check.sv : order and retry count checker for the pending queue
// ==============================================================================

module inr_egress_pending_check
  import inr_pkg::*;
  import inr_egress_pkg::*;
#(
    parameter  int RETRIES = 64,
    parameter  int DEPTH   = SLOTS + RETRIES,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int RETRY_W = $clog2(RETRIES + 1)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_push,
    input send_req_t               i_push_req,
    input logic                    o_head_valid,
    input send_req_t               o_head,
    input logic                    i_pop,
    input logic      [COUNT_W-1:0] o_count,
    input logic      [RETRY_W-1:0] o_retries,
    input logic                    o_retries_full
);

  // ============================================================================
  // Reference queue
  // ============================================================================

  send_req_t model_q       [$];
  send_req_t model_head;
  int        model_size;
  int        model_retries;
  int        waiting;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_q.delete();
      waiting <= 0;
    end else begin
      if (i_pop && model_q.size() != 0) model_q.pop_front();
      if (i_push) model_q.push_back(i_push_req);
      waiting <= model_size != 0 && !o_head_valid ? waiting + 1 : 0;
    end
  end

  always_comb begin
    model_size    = model_q.size();
    model_head    = model_size != 0 ? model_q[0] : send_req_t'(0);
    model_retries = 0;
    for (int entry = 0; entry < model_size; entry++) begin
      if (is_retry(model_q[entry].kind)) model_retries++;
    end
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_count) == model_size)
  else $error("inr_egress_pending: count %0d, %0d entries expected", o_count, model_size);

  a_head_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_valid |-> model_size != 0 && o_head == model_head)
  else $error("inr_egress_pending: head is not the oldest entry");

  // The RAM read and the head load take two cycles
  a_head_prompt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_size != 0 && !o_head_valid |-> waiting < 2)
  else $error("inr_egress_pending: no head for %0d cycles", waiting + 1);

  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_valid && !i_pop |=> o_head_valid && $stable(
      o_head
  ))
  else $error("inr_egress_pending: head changed without a bind");

  a_retries_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_retries) == model_retries)
  else $error("inr_egress_pending: %0d retries counted, %0d queued", o_retries, model_retries);

  a_retries_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retries_full == (model_retries >= RETRIES))
  else $error("inr_egress_pending: retry full flag wrong at %0d", model_retries);

  a_reset_empty :
  assert property (@(posedge i_clk) !i_rst_n |=> o_count == '0 && !o_head_valid && o_retries == '0)
  else $error("inr_egress_pending: not empty after reset");

endmodule

bind inr_egress_pending inr_egress_pending_check #(
    .RETRIES(RETRIES),
    .DEPTH  (DEPTH)
) u_pending_check (.*);
