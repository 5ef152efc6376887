// ==============================================================================
// inr_fifo_check.sv : order, count and handshake checker for inr_fifo
// ==============================================================================

module inr_fifo_check #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_valid,
    input logic               o_ready,
    input logic [  WIDTH-1:0] i_data,
    input logic               o_valid,
    input logic               i_ready,
    input logic [  WIDTH-1:0] o_data,
    input logic [COUNT_W-1:0] o_count
);

  // ============================================================================
  // Reference queue
  // ============================================================================

  logic [WIDTH-1:0] model_q   [$];
  logic [WIDTH-1:0] model_head;
  int               model_size;
  logic             push;
  logic             pop;

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_q.delete();
    end else begin
      if (pop && model_q.size() != 0) model_q.pop_front();
      if (push) model_q.push_back(i_data);
    end
  end

  always_comb begin
    model_size = model_q.size();
    model_head = model_size != 0 ? model_q[0] : '0;
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_count) == model_size)
  else $error("inr_fifo: count %0d, %0d entries expected", o_count, model_size);

  a_full_refuses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_size == DEPTH |-> !o_ready)
  else $error("inr_fifo: ready while full");

  a_room_accepts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_size < DEPTH |-> o_ready)
  else $error("inr_fifo: not ready with room");

  a_empty_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_size == 0 |-> !o_valid)
  else $error("inr_fifo: valid while empty");

  a_head_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_size != 0 |-> o_valid && o_data == model_head)
  else $error("inr_fifo: head is not the oldest entry");

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(o_data))
  else $error("inr_fifo: head dropped or changed while stalled");

  a_reset_empty :
  assert property (@(posedge i_clk) !i_rst_n |=> o_count == '0 && !o_valid)
  else $error("inr_fifo: not empty after reset");

endmodule

// The entry type goes over as a width, because it may be a type declared
// inside the unit that instantiates the FIFO
bind inr_fifo inr_fifo_check #(
    .DEPTH(DEPTH),
    .WIDTH($bits(T))
) u_fifo_check (.*);
