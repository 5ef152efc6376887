// ==============================================================================
// inr_fault.sv : fault queue, event counters and interrupt
// ==============================================================================

module inr_fault
  import inr_pkg::*;
#(
    localparam int LEVEL_W   = $clog2(FAULT_QUEUE_DEPTH) + 1,
    localparam int INDEX_W   = 6,
    localparam int COUNTER_W = 32
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic           [    PORTS-1:0] i_ing_fault_valid,
    output logic           [    PORTS-1:0] o_ing_fault_ready,
    input  fault_t         [    PORTS-1:0] i_ing_fault,
    input  logic           [    PORTS-1:0] i_ing_fault_lost,
    input  logic                           i_pipe_fault_valid,
    input  fault_t                         i_pipe_fault,
    input  ingress_count_t [    PORTS-1:0] i_ingress_count,
    input  bank_count_t    [    BANKS-1:0] i_bank_count,
    input  pipe_count_t                    i_pipe_count,
    input  egress_count_t                  i_egress_count,
    input  logic                           i_pop,
    output logic                           o_head_valid,
    output fault_t                         o_head,
    output logic           [  LEVEL_W-1:0] o_level,
    output logic           [COUNTER_W-1:0] o_overflow,
    input  logic           [  INDEX_W-1:0] i_counter_index,
    output logic           [COUNTER_W-1:0] o_counter_value,
    input  logic                           i_irq_enable,
    output logic                           o_irq
);

  localparam int PORT_W = $clog2(PORTS);

  // One record lost here and one at each ingress queue in the same cycle
  localparam int LOSS_W = $clog2(PORTS + 2);

  // ============================================================================
  // Ingress buffers
  // ============================================================================

  // Every ingress feeds a two-entry buffer, so ready comes from a flop. The
  // second entry takes the record accepted while the event pipeline holds the
  // queue, so one ingress can still deliver a record every cycle.
  logic   [PORTS-1:0] hold_valid_r;
  logic   [PORTS-1:0] hold_valid_nxt;
  fault_t [PORTS-1:0] hold_r;
  logic   [PORTS-1:0] spare_valid_r;
  logic   [PORTS-1:0] spare_valid_nxt;
  fault_t [PORTS-1:0] spare_r;
  logic   [PORTS-1:0] accept;
  logic   [PORTS-1:0] taken;

  assign o_ing_fault_ready = i_rst_n ? ~spare_valid_r : '0;
  assign accept            = i_ing_fault_valid & ~spare_valid_r;

  always_comb begin
    hold_valid_nxt  = hold_valid_r;
    spare_valid_nxt = spare_valid_r;
    for (int port = 0; port < PORTS; port++) begin
      if (taken[port]) begin
        hold_valid_nxt[port]  = spare_valid_r[port] || accept[port];
        spare_valid_nxt[port] = 1'b0;
      end else if (accept[port]) begin
        hold_valid_nxt[port]  = 1'b1;
        spare_valid_nxt[port] = hold_valid_r[port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r  <= '0;
      spare_valid_r <= '0;
    end else begin
      hold_valid_r  <= hold_valid_nxt;
      spare_valid_r <= spare_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (taken[port] && spare_valid_r[port]) hold_r[port] <= spare_r[port];
      else if (accept[port] && (taken[port] || !hold_valid_r[port]))
        hold_r[port] <= i_ing_fault[port];
      if (accept[port] && hold_valid_r[port] && !taken[port]) spare_r[port] <= i_ing_fault[port];
    end
  end

  // ============================================================================
  // Record arbitration
  // ============================================================================

  logic                queue_full;
  logic                room;
  logic                take;
  logic                push;
  fault_t              push_record;
  logic                lost;
  logic   [PORT_W-1:0] ing_index;
  logic                ing_any;
  logic   [PORT_W-1:0] last_port_r;

  // Round robin over the buffered records
  always_comb begin
    ing_index = '0;
    ing_any   = 1'b0;
    for (int offset = 1; offset <= PORTS; offset++) begin
      if (!ing_any && hold_valid_r[PORT_W'(last_port_r+PORT_W'(offset))]) begin
        ing_any   = 1'b1;
        ing_index = PORT_W'(last_port_r + PORT_W'(offset));
      end
    end
  end

  // The event pipeline has no ready, so it takes the cycle and the buffered
  // records wait. A record that meets a full queue is taken and counted as
  // lost in FAULT_OVERFLOW.
  always_comb begin
    taken = '0;
    if (ing_any && !i_pipe_fault_valid) taken[ing_index] = 1'b1;
  end

  assign room        = !queue_full || i_pop;
  assign take        = i_pipe_fault_valid || ing_any;
  assign push        = room && take;
  assign push_record = i_pipe_fault_valid ? i_pipe_fault : hold_r[ing_index];
  assign lost        = !room && take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_port_r <= '0;
    else if (|taken) last_port_r <= ing_index;
  end

  // ============================================================================
  // Queue
  // ============================================================================

  inr_fault_queue #(
      .DEPTH(FAULT_QUEUE_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (push),
      .i_record    (push_record),
      .i_pop       (i_pop),
      .o_full      (queue_full),
      .o_head_valid(o_head_valid),
      .o_head      (o_head),
      .o_level     (o_level)
  );

  // ============================================================================
  // Overflow and interrupt
  // ============================================================================

  logic [   LOSS_W-1:0] loss_count;
  logic [COUNTER_W-1:0] overflow_nxt;
  logic [COUNTER_W-1:0] overflow_r;
  logic                 irq_r;

  // Losses of the cycle
  always_comb begin
    loss_count = LOSS_W'(lost);
    for (int port = 0; port < PORTS; port++) begin
      loss_count += LOSS_W'(i_ing_fault_lost[port]);
    end
    overflow_nxt = overflow_r + COUNTER_W'(loss_count);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= '0;
      irq_r      <= 1'b0;
    end else begin
      overflow_r <= overflow_nxt;
      irq_r      <= o_head_valid && i_irq_enable;
    end
  end

  assign o_overflow = overflow_r;
  assign o_irq      = irq_r;

  // ============================================================================
  // Counters
  // ============================================================================

  inr_fault_counters u_counters (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ingress_count(i_ingress_count),
      .i_bank_count   (i_bank_count),
      .i_pipe_count   (i_pipe_count),
      .i_egress_count (i_egress_count),
      .i_index        (i_counter_index),
      .o_value        (o_counter_value)
  );

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_spare_behind_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (spare_valid_r & ~hold_valid_r) == '0);

  a_taken_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (taken & ~hold_valid_r) == '0);

  a_ingress_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_pipe_fault_valid && |hold_valid_r |-> $onehot(
      taken
  ));

  // Checked on the next value rather than across the edge, so a test can
  // load the count near the top to reach the wrap
  a_lost_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      overflow_nxt == o_overflow + COUNTER_W'(lost) + COUNTER_W'($countones(
      i_ing_fault_lost
  )));

  c_five_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lost && &i_ing_fault_lost);

  for (genvar port = 0; port < PORTS; port++) begin : g_ingress_protocol
    a_ing_fault_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ing_fault_valid[port] && !o_ing_fault_ready[port] |=>
        i_ing_fault_valid[port] && $stable(
        i_ing_fault[port]
    ));

    a_pipe_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_valid_r[port] && i_pipe_fault_valid |=> hold_valid_r[port] && $stable(
        hold_r[port]
    ));

    a_buffer_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        spare_valid_r[port] && taken[port] |=> hold_valid_r[port] && hold_r[port] == $past(
        spare_r[port]
    ));

    c_full_rate :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) taken[port] ##1 taken[port] ##1 taken[port]);
  end
`endif

endmodule
