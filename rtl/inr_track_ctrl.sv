// ==============================================================================
// inr_track_ctrl.sv : control packet queue toward the egress
// ==============================================================================

module inr_track_ctrl
  import inr_pkg::*;
  import inr_pipe_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_valid,
    input  logic                                     i_abort,
    input  ctrl_entry_t                              i_entry,
    input  logic        [$clog2(CTRL_QUEUE_DEPTH):0] i_ctrl_free,
    output logic                                     o_pushed,
    output logic        [          CTRL_DROPS_W-1:0] o_dropped,
    output ctrl_count_t                              o_used,
    output logic                                     o_ctrl_valid,
    output ctrl_pkt_t                                o_ctrl
);

  localparam int ROOM_W = CTRL_COUNT_W + 2;

  typedef logic signed [ROOM_W-1:0] room_t;
  typedef logic [CTRL_DROPS_W-1:0] drops_t;

  // ============================================================================
  // Room
  // ============================================================================

  // The free count is registered here to keep the port off the queue's
  // write enables. It then lags a packet sent to the egress by up to two
  // cycles, so the packet sent in the last cycle is counted as well.
  ctrl_count_t queued_r;
  ctrl_count_t free_r;
  logic        sent_r;
  ctrl_count_t used;
  room_t       room;
  logic        first_fits;
  logic        up_fits;
  ctrl_entry_t push_entry;
  drops_t      drops;

  // Room left at the egress
  assign used = queued_r + ctrl_count_t'(sent_r);
  assign room = room_t'(free_r) - room_t'(used);

  // Aborts may use the reserve
  always_comb begin
    if (i_abort) begin
      first_fits = room >= room_t'(1);
      up_fits    = room >= room_t'(2);
    end else begin
      first_fits = room >= room_t'(1 + CTRL_ABORT_RESERVE);
      up_fits    = 1'b0;
    end

    // Parent half if it fits
    push_entry         = i_entry;
    push_entry.with_up = i_entry.with_up && up_fits;

    // Drops per packet
    drops              = '0;
    if (i_valid && !first_fits) drops = drops_t'(1) + drops_t'(i_entry.with_up);
    else if (i_valid && i_entry.with_up && !up_fits) drops = drops_t'(1);
  end

  assign o_pushed  = i_valid && first_fits;
  assign o_dropped = drops;

  // ============================================================================
  // Queue
  // ============================================================================

  logic                                         head_valid;
  logic                                         pop;
  logic                                         push_ready;
  ctrl_entry_t                                  head;
  logic                                         up_half_r;
  logic        [$clog2(CTRL_QUEUE_DEPTH+1)-1:0] entries;
  logic                                         push_r;
  ctrl_entry_t                                  push_entry_r;

  // The push is registered before the queue, so the room compare does not
  // drive the write enables of every entry. The queue count covers it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) push_r <= 1'b0;
    else push_r <= o_pushed;
    push_entry_r <= push_entry;
  end

  inr_fifo #(
      .DEPTH(CTRL_QUEUE_DEPTH),
      .T    (ctrl_entry_t)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push_r),
      .o_ready(push_ready),
      .i_data (push_entry_r),
      .o_valid(head_valid),
      .i_ready(pop),
      .o_data (head),
      .o_count(entries)
  );

  // Down half, then parent half
  assign pop = head_valid && (!head.with_up || up_half_r);

  // Second half to the parent
  always_comb begin
    o_ctrl = head.pkt;
    if (up_half_r) begin
      o_ctrl.down      = 1'b0;
      o_ctrl.multicast = 1'b0;
      o_ctrl.dest      = rank_mask_t'(head.parent_port);
      o_ctrl.rank      = head.up_rank;
    end
  end

  assign o_ctrl_valid = head_valid;

  // Pair half and room counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_half_r <= 1'b0;
      queued_r  <= '0;
      free_r    <= '0;
      sent_r    <= 1'b0;
    end else begin
      if (head_valid && head.with_up) up_half_r <= !up_half_r;
      queued_r <= queued_r + ctrl_count_t'(o_pushed) + ctrl_count_t'(o_pushed && push_entry.with_up)
          - ctrl_count_t'(head_valid);
      free_r <= ctrl_count_t'(i_ctrl_free);
      sent_r <= head_valid;
    end
  end

  assign o_used = used;

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_r |-> push_ready);

  a_egress_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      room_t'(i_ctrl_free) >= room_t'(queued_r) - room_t'(o_ctrl_valid));

  a_room_conservative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      room_t'(free_r) - room_t'(used) <= room_t'(i_ctrl_free) - room_t'(queued_r));

  a_entries_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctrl_count_t'(entries) <= queued_r);

  a_pair_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_entry.with_up |-> i_abort);

  a_drops_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drops <= drops_t'(1) + drops_t'(i_valid && i_entry.with_up));

  a_drops_only_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> drops == '0);
`endif

endmodule
