// ==============================================================================
// inr_formal_order.sv : shadow count and tracked entry of a queue
// ==============================================================================

module inr_formal_order #(
    parameter int  COUNT_W = 4,
    parameter type T       = logic
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [COUNT_W-1:0] i_pushes,
    input  logic               i_pop,
    input  logic               i_track,
    input  logic [COUNT_W-1:0] i_pushed_ahead,
    input  T                   i_track_data,
    input  logic               i_head_valid,
    input  T                   i_head,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_tracking,
    output logic [COUNT_W-1:0] o_ahead,
    output T                   o_tracked,
    output logic               o_held,
    output T                   o_held_head
);

  logic               start;
  logic [COUNT_W-1:0] count_r;
  logic               tracking_r;
  logic [COUNT_W-1:0] ahead_r;
  T                   tracked_r;
  logic               held_r;
  T                   held_head_r;

  assign start = !tracking_r && i_track;

  // Shadow count and place of the tracked entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      tracking_r <= 1'b0;
      ahead_r    <= '0;
    end else begin
      count_r <= count_r + i_pushes - COUNT_W'(i_pop);

      if (tracking_r && i_pop) begin
        if (ahead_r == '0) tracking_r <= 1'b0;
        else ahead_r <= ahead_r - 1'b1;
      end

      // Any push may be the one tracked. Its place is the entries left
      // ahead of it after this edge, counting the pushes of the same cycle
      // that go in before it.
      if (start) begin
        tracking_r <= 1'b1;
        ahead_r    <= count_r - COUNT_W'(i_pop) + i_pushed_ahead;
      end
    end
  end

  // Tracked entry and the head left waiting
  always_ff @(posedge i_clk) begin
    if (start) tracked_r <= i_track_data;
    held_r      <= i_rst_n && i_head_valid && !i_pop;
    held_head_r <= i_head;
  end

  assign o_count     = count_r;
  assign o_tracking  = tracking_r;
  assign o_ahead     = ahead_r;
  assign o_tracked   = tracked_r;
  assign o_held      = held_r;
  assign o_held_head = held_head_r;

endmodule
