// ==============================================================================
// inr_egress_ctx_check.sv : sequencing and send-done checker for a context
// ==============================================================================

module inr_egress_ctx_check
  import inr_pkg::*;
  import inr_egress_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_bind_valid,
    input send_req_t  i_bind_req,
    input logic       i_rd_issue,
    input logic       i_rsp_valid,
    input logic       i_activate,
    input logic       i_finish,
    input logic       i_finish_poisoned,
    input logic       i_sent,
    input logic       i_done_ack,
    input ctx_state_e o_state,
    input logic       o_free,
    input logic       o_eligible,
    input send_req_t  o_req,
    input send_done_t o_done
);

  // ============================================================================
  // Reference sequencing
  // ============================================================================

  ctx_state_e phase_r;
  logic       acked_r;
  send_req_t  bound_r;
  logic       poisoned_r;
  int         outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= CTX_IDLE;
      acked_r       <= 1'b0;
      outstanding_r <= 0;
    end else begin
      outstanding_r <= outstanding_r + int'(i_rd_issue) - int'(i_rsp_valid);
      if (i_bind_valid) acked_r <= 1'b0;
      else if (i_done_ack) acked_r <= 1'b1;

      case (phase_r)
        CTX_IDLE:   if (i_bind_valid) phase_r <= CTX_WAIT;
        CTX_WAIT:   if (i_activate) phase_r <= CTX_ACTIVE;
        CTX_ACTIVE: if (i_finish) phase_r <= CTX_DRAIN;
        CTX_DRAIN:  if (i_sent) phase_r <= CTX_FINISH;
        CTX_FINISH: if (i_done_ack) phase_r <= CTX_IDLE;
        default:    phase_r <= CTX_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bind_valid) begin
      bound_r    <= i_bind_req;
      poisoned_r <= 1'b0;
    end
    if (i_finish) poisoned_r <= i_finish_poisoned;
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  a_state_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_state == phase_r)
  else $error("inr_egress_ctx: state %s, %s expected", o_state.name(), phase_r.name());

  a_free_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free == (phase_r == CTX_IDLE && outstanding_r == 0))
  else $error("inr_egress_ctx: free flag wrong with %0d reads out", outstanding_r);

  a_eligible_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_eligible |-> phase_r == CTX_WAIT)
  else $error("inr_egress_ctx: eligible outside WAIT");

  a_offer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_state == CTX_FINISH |-> !acked_r)
  else $error("inr_egress_ctx: send-done offered again after its acknowledgement");

  a_done_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r != CTX_IDLE |-> o_done.kind == bound_r.kind && o_done.slot == bound_r.slot &&
      o_done.gen == bound_r.gen && o_done.group == bound_r.group && o_done.seq == bound_r.seq &&
      o_done.sent)
  else $error("inr_egress_ctx: send-done does not name the bound request");

  a_done_poison :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == CTX_FINISH |-> o_done.poisoned == poisoned_r)
  else $error("inr_egress_ctx: poison of the send-done differs from the finish");

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r != CTX_IDLE |-> o_req == bound_r)
  else $error("inr_egress_ctx: request changed while bound");

endmodule

bind inr_egress_ctx inr_egress_ctx_check u_ctx_check (.*);
