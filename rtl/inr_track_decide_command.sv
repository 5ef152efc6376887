// ==============================================================================
// inr_track_decide_command.sv : decision on group create and destroy
// ==============================================================================

module inr_track_decide_command
  import inr_pkg::*;
  import inr_pipe_pkg::*;
  import inr_track_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_valid,
    input  decide_view_t i_view,
    input  verdict_t     i_verdict,
    output verdict_t     o_verdict
);

  // Each function reads only the view fields of its own event
  /* verilator lint_off UNUSEDSIGNAL */

  // ============================================================================
  // Create
  // ============================================================================

  function automatic verdict_t create(input decide_view_t view, input verdict_t verdict);
    // Refusals first
    if (view.ctx.state == GROUP_ACTIVE) begin
      verdict.out.rsp.status = CMD_EXISTS;
    end else if (view.ctx.state == GROUP_CLOSING) begin
      verdict.out.rsp.status = CMD_CLOSING;
    end else if (view.evt.children == '0 || 3'(view.evt.dtype) > 3'(DT_INT32)
                 || 2'(view.evt.op) > 2'(OP_MAX)) begin
      verdict.out.rsp.status = CMD_BAD_CONFIG;
    end else if (view.evt.quota > view.unreserved) begin
      verdict.out.rsp.status = CMD_NO_QUOTA;
    end else begin
      // Fresh context at base
      verdict.ctx             = '0;
      verdict.ctx.state       = GROUP_ACTIVE;
      verdict.ctx.children    = view.evt.children;
      verdict.ctx.child_count = view.evt.child_count;
      verdict.ctx.parent_port = view.evt.parent_port;
      verdict.ctx.up_rank     = view.evt.up_rank;
      verdict.ctx.root        = view.evt.root;
      verdict.ctx.dtype       = view.evt.dtype;
      verdict.ctx.op          = view.evt.op;
      verdict.ctx.quota       = view.evt.quota;
      verdict.ctx.own_left    = view.evt.quota;
      verdict.ctx.base        = view.evt.seq;
      verdict.unreserved      = view.unreserved - view.evt.quota;
      verdict.out.created     = 1'b1;
    end
    return verdict;
  endfunction

  // ============================================================================
  // Destroy and dispatch
  // ============================================================================

  function automatic verdict_t command(input decide_view_t view, input verdict_t verdict);
    verdict.out.rsp_valid  = 1'b1;
    verdict.out.rsp.status = CMD_OK;
    unique case (view.evt.cmd)
      CMD_CREATE: verdict = create(view, verdict);
      CMD_DESTROY: begin
        if (view.ctx.state == GROUP_ACTIVE) verdict.ctx.state = GROUP_CLOSING;
        else if (view.ctx.state == GROUP_CLOSING) verdict.out.rsp.status = CMD_CLOSING;
        else verdict.out.rsp.status = CMD_NOT_FOUND;
      end
      default: ;
    endcase
    return verdict;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Commands only
  always_comb begin
    if (i_view.evt.kind == EVT_CMD) o_verdict = command(i_view, i_verdict);
    else o_verdict = i_verdict;
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_create_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && o_verdict.out.created
      |-> i_view.ctx.state == GROUP_FREE && i_view.evt.quota <= i_view.unreserved);
`endif

endmodule
