// ==============================================================================
// inr_egress_send_check.sv : send request to send-done checker for the egress
// ==============================================================================

module inr_egress_send_check
  import inr_pkg::*;
  import inr_egress_pkg::*;
#(
    parameter  int PENDING_RETRIES = 64,
    localparam int PENDING_COUNT_W = $clog2(SLOTS + PENDING_RETRIES + 1),
    localparam int DONE_COUNT_W    = $clog2(SEND_DONE_DEPTH + 1),
    localparam int BUSY_W          = $clog2(SEND_CONTEXTS + 1)
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_send_valid,
    input send_req_t                        i_send,
    input logic                             o_done_valid,
    input logic                             i_done_ready,
    input send_done_t                       o_done,
    input logic                             send_bind,
    input logic                             send_push,
    input logic                             send_drop,
    input logic                             head_valid,
    input logic                             head_bind,
    input send_req_t                        head,
    input send_req_t                        bind_req,
    input logic       [  SEND_CONTEXTS-1:0] bind_valid,
    input logic       [  SEND_CONTEXTS-1:0] ctx_free,
    input logic       [  SEND_CONTEXTS-1:0] ctx_done_req,
    input logic       [  SEND_CONTEXTS-1:0] ctx_done_ack,
    input logic                             done_any,
    input logic       [PENDING_COUNT_W-1:0] pending_count,
    input logic       [         BUSY_W-1:0] busy_count,
    input logic       [   DONE_COUNT_W-1:0] done_count
);

  // ============================================================================
  // Requests awaiting their send-done
  // ============================================================================

  typedef struct packed {
    send_kind_e kind;
    slot_t      slot;
    gen_t       gen;
    group_t     group;
    seq_t       seq;
    logic       dropped;
  } open_send_t;

  open_send_t open_q       [$];
  int         accepted;
  int         reported;
  logic       report;
  logic       report_known;
  int         report_index;
  open_send_t report_key;
  open_send_t send_key;

  assign report = o_done_valid && i_done_ready;

  always_comb begin
    report_key = '{o_done.kind, o_done.slot, o_done.gen, o_done.group, o_done.seq, !o_done.sent};
    send_key = '{i_send.kind, i_send.slot, i_send.gen, i_send.group, i_send.seq, send_drop};

    report_known = 1'b0;
    report_index = 0;
    for (int entry = 0; entry < open_q.size(); entry++) begin
      if (!report_known && open_q[entry] == report_key) begin
        report_known = 1'b1;
        report_index = entry;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_q.delete();
      accepted <= 0;
      reported <= 0;
    end else begin
      accepted <= accepted + int'(i_send_valid);
      reported <= reported + int'(report);
      if (report && report_known) open_q.delete(report_index);
      if (i_send_valid) open_q.push_back(send_key);
    end
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  a_one_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(send_bind) + int'(send_push) + int'(send_drop) == int'(i_send_valid))
  else $error("inr_egress: send request neither bound, queued nor dropped exactly once");

  a_flow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accepted - reported == int'(pending_count) + int'(busy_count) + int'(done_count))
  else
    $error(
        "inr_egress: %0d requests open, %0d queued, %0d bound, %0d done waiting",
        accepted - reported,
        pending_count,
        busy_count,
        done_count
    );

  a_bind_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_bind || send_bind ? $onehot(
      bind_valid
  ) && (bind_valid & ~ctx_free) == '0 : bind_valid == '0)
  else $error("inr_egress: bind not to exactly one free context");

  a_bind_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_bind ? head_valid && bind_req == head : bind_req == i_send)
  else $error("inr_egress: bind carries neither the pending head nor the new request");

  a_ack_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      ctx_done_ack
  ) && (ctx_done_ack & ~ctx_done_req) == '0 && (ctx_done_ack != '0) == (ctx_done_req != '0))
  else $error("inr_egress: send-done acknowledgement not to exactly one finished context");

  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(done_count) + int'(send_drop) + int'(done_any) <= SEND_DONE_DEPTH)
  else $error("inr_egress: send-done queue overflow");

  a_report_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report |-> report_known)
  else
    $error(
        "inr_egress: send-done of slot %0d seq %0d matches no open request", o_done.slot, o_done.seq
    );

endmodule

bind inr_egress inr_egress_send_check #(.PENDING_RETRIES(PENDING_RETRIES)) u_send_check (.*);
