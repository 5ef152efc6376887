// ==============================================================================
// inr_shift_queue.sv : flop queue that shifts toward its head
// ==============================================================================

module inr_shift_queue #(
    parameter  int  DEPTH   = 4,
    parameter  type T       = logic             [7:0],
    localparam int  COUNT_W = $clog2(DEPTH + 1)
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

  T     [  DEPTH-1:0] entry_r;
  logic [  DEPTH-1:0] shift;
  logic [  DEPTH-1:0] load;
  logic [COUNT_W-1:0] count_r;
  logic               pop;

  assign pop     = o_valid && i_ready;
  assign o_ready = count_r != COUNT_W'(DEPTH);
  assign o_valid = count_r != '0;
  assign o_data  = entry_r[0];
  assign o_count = count_r;

  // A push is taken without o_ready, so the writer must keep its own credits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= '0;
    else count_r <= count_r + COUNT_W'(i_valid) - COUNT_W'(pop);
  end

  // Entry 0 is the head, and a pop moves every entry down by one. Each entry
  // takes the one above it, the new item or its own value, so the queue needs
  // neither an enable nor a read select.
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    T above;

    if (entry < DEPTH - 1) begin : g_above
      assign shift[entry] = pop && COUNT_W'(entry + 1) < count_r;
      assign above        = entry_r[entry+1];
    end else begin : g_top
      assign shift[entry] = 1'b0;
      assign above        = '0;
    end

    assign load[entry] = i_valid && COUNT_W'(entry) == count_r - COUNT_W'(pop);

    inr_select_reg #(
        .SOURCES(2),
        .T      (T)
    ) u_entry (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_select({shift[entry], load[entry]}),
        .i_data  ({above, i_data}),
        .o_data  (entry_r[entry])
    );
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready);

  if (2 ** COUNT_W - 1 > DEPTH) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  end

  a_head_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
