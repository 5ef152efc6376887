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
  // Record arbitration
  // ============================================================================

  logic                queue_full;
  logic                room;
  logic                push;
  fault_t              push_record;
  logic                lost;
  logic   [ PORTS-1:0] ing_grant;
  logic   [PORT_W-1:0] ing_index;
  logic                ing_any;
  logic   [PORT_W-1:0] last_port_r;

  assign room = !queue_full || i_pop;

  // Round robin over the ingresses
  always_comb begin
    ing_grant = '0;
    ing_index = '0;
    ing_any   = 1'b0;
    for (int offset = 1; offset <= PORTS; offset++) begin
      if (!ing_any && i_ing_fault_valid[PORT_W'(last_port_r+PORT_W'(offset))]) begin
        ing_any   = 1'b1;
        ing_index = PORT_W'(last_port_r + PORT_W'(offset));
      end
    end
    if (ing_any) ing_grant[ing_index] = 1'b1;
  end

  // The event pipeline has no ready, so it takes the cycle and the ingress
  // record waits. A record that meets a full queue is taken and counted as
  // lost in FAULT_OVERFLOW, and ready is held low during reset.
  assign o_ing_fault_ready = (i_rst_n && !i_pipe_fault_valid) ? ing_grant : '0;
  assign push              = room && (i_pipe_fault_valid || ing_any);
  assign push_record       = i_pipe_fault_valid ? i_pipe_fault : i_ing_fault[ing_index];
  assign lost              = !room && (i_pipe_fault_valid || ing_any);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_port_r <= '0;
    else if (|o_ing_fault_ready) last_port_r <= ing_index;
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

  // The ingress drops come from flops, so the queue's own loss is the only
  // deep input to the add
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
  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ing_fault_ready));

  a_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ing_fault_ready & ~i_ing_fault_valid) == '0);

  a_pipe_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pipe_fault_valid |-> o_ing_fault_ready == '0);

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
  end
`endif

endmodule
