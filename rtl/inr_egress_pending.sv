// ==============================================================================
// inr_egress_pending.sv : pending-send queue in RAM with a head register
// ==============================================================================

module inr_egress_pending
  import inr_pkg::*;
  import inr_egress_pkg::*;
#(
    parameter  int RETRIES = 64,
    parameter  int DEPTH   = SLOTS + RETRIES,
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int RETRY_W = $clog2(RETRIES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_push,
    input send_req_t i_push_req,

    output logic      o_head_valid,
    output send_req_t o_head,
    input  logic      i_pop,

    output logic [COUNT_W-1:0] o_count,
    output logic [RETRY_W-1:0] o_retries,
    output logic               o_retries_full
);

  logic      [ ADDR_W-1:0] wr_ptr_r;
  logic      [ ADDR_W-1:0] rd_ptr_r;
  logic      [COUNT_W-1:0] stored_r;
  logic                    fetch;
  logic                    fetch_r;
  logic                    head_valid_r;
  send_req_t               head_r;
  send_req_t               ram_data;
  logic      [RETRY_W-1:0] retries_r;
  logic                    push_retry;
  logic                    pop_retry;

  // ============================================================================
  // Storage
  // ============================================================================

  inr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(send_req_t))
  ) u_ram (
      .i_clk    (i_clk),
      .i_rd_en  (fetch),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_data),
      .i_wr_en  (i_push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_push_req)
  );

  // ============================================================================
  // Head prefetch
  // ============================================================================

  // RAM data are defined only in the cycle after a read, so a fetch starts
  // only when the head register will be free to take the word then. A fetch
  // never reads the word being written, because the pointers meet only when
  // the RAM is empty or full and a push never meets a full queue.
  assign fetch = stored_r != '0 && !fetch_r && (!head_valid_r || i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      stored_r     <= '0;
      fetch_r      <= 1'b0;
      head_valid_r <= 1'b0;
    end else begin
      fetch_r <= fetch;
      if (i_push) wr_ptr_r <= (wr_ptr_r == ADDR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      if (fetch) rd_ptr_r <= (rd_ptr_r == ADDR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      stored_r <= stored_r + COUNT_W'(i_push) - COUNT_W'(fetch);
      if (fetch_r) head_valid_r <= 1'b1;
      else if (i_pop) head_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_r) head_r <= ram_data;
  end

  assign o_head_valid = head_valid_r;
  assign o_head = head_r;
  assign o_count = stored_r + COUNT_W'(fetch_r) + COUNT_W'(head_valid_r);

  // ============================================================================
  // Waiting replays and resends
  // ============================================================================

  // Counted from push to pop, wherever the entry sits in between
  assign push_retry = i_push && is_retry(i_push_req.kind);
  assign pop_retry = i_pop && is_retry(head_r.kind);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) retries_r <= '0;
    else retries_r <= retries_r + RETRY_W'(push_retry) - RETRY_W'(pop_retry);
  end

  assign o_retries = retries_r;
  assign o_retries_full = int'(retries_r) >= RETRIES;

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  // A fetch of the word pushed at the edge before, the nearest that a read
  // comes to a write
  logic push_r;
  logic fetch_fresh;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) push_r <= 1'b0;
    else push_r <= i_push;
  end

  assign fetch_fresh = fetch && push_r && stored_r == COUNT_W'(1);

  c_fetch_fresh :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fetch_fresh);

  a_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch && i_push |-> rd_ptr_r != wr_ptr_r);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> int'(o_count) < DEPTH);

  a_pop_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> head_valid_r);

  a_fetch_lands_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_r |-> !head_valid_r);

  a_retries_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(retries_r) <= RETRIES);

  a_retries_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_retry |-> !o_retries_full);

  a_retries_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(retries_r) <= int'(o_count));
`endif

endmodule
