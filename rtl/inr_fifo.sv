// ==============================================================================
// inr_fifo.sv : synchronous flop FIFO with ready/valid on both sides
// ==============================================================================

module inr_fifo #(
    parameter  int  DEPTH   = 4,
    parameter  type T       = logic                           [7:0],
    localparam int  COUNT_W = $clog2(DEPTH + 1),
    localparam int  PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  T                   i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output T                   o_data,
    output logic [COUNT_W-1:0] o_count
);

  // The entries are one packed vector, so synthesis keeps them in flops
  // however wide the entry is
  T     [  DEPTH-1:0] entry_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               push;
  logic               pop;

  assign o_ready = count_r != COUNT_W'(DEPTH);
  assign o_valid = count_r != '0;
  assign o_data  = entry_r[rd_ptr_r];
  assign o_count = count_r;
  assign push    = i_valid & o_ready;
  assign pop     = o_valid & i_ready;

  // Pointers
  always_comb begin
    rd_ptr_nxt = rd_ptr_r;
    wr_ptr_nxt = wr_ptr_r;
    count_nxt  = count_r;
    if (pop) rd_ptr_nxt = (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
    if (push) wr_ptr_nxt = (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
    if (push && !pop) count_nxt = count_r + 1'b1;
    else if (pop && !push) count_nxt = count_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Storage
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge i_clk) begin
      if (push && wr_ptr_r == PTR_W'(entry)) entry_r[entry] <= i_data;
    end
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  // The bound is only checkable when DEPTH leaves spare count values
  if (2 ** COUNT_W - 1 > DEPTH) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  end

  // Written with $past instead of an implication, so the proofs can read the
  // unit with this assertion in place
  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && o_valid && !i_ready
  ) -> o_valid && o_data == $past(
      o_data
  ));

endmodule
