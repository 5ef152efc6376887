// ==============================================================================
// inr_slot.sv : slot free list, generations and owner table
// ==============================================================================

module inr_slot
  import inr_pkg::*;
  import inr_pipe_pkg::*;
#(
    parameter int SLOT_COUNT = SLOTS,
    parameter int DELIVERY_W = 16
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    output logic                   o_init_done,
    input  logic                   i_pipe_valid,
    input  pipe_ctx_t              i_pipe,
    output logic                   o_pipe_valid,
    output pipe_slot_t             o_pipe,
    input  logic                   i_op_valid,
    input  slot_op_t               i_op,
    input  logic       [PORTS-1:0] i_dec_valid,
    input  decision_t  [PORTS-1:0] i_dec,
    input  logic       [PORTS-1:0] i_delivered,
    input  logic       [PORTS-1:0] i_trunc_valid,
    output logic       [PORTS-1:0] o_trunc_ready,
    input  slot_evt_t  [PORTS-1:0] i_trunc,
    input  logic       [BANKS-1:0] i_poison_valid,
    input  slot_evt_t  [BANKS-1:0] i_poison,
    output logic                   o_owned_evt_valid,
    input  logic                   i_owned_evt_ready,
    output owned_evt_t             o_owned_evt,
    output logic                   o_free_valid,
    output slot_free_t             o_free
);

  // ============================================================================
  // Initialization sweep
  // ============================================================================

  logic  sweep_r;
  slot_t sweep_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r      <= 1'b1;
      sweep_slot_r <= '0;
    end else if (sweep_r) begin
      sweep_slot_r <= sweep_slot_r + 1'b1;
      if (sweep_slot_r == slot_t'(SLOT_COUNT - 1)) sweep_r <= 1'b0;
    end
  end

  assign o_init_done = !sweep_r;

  // ============================================================================
  // Free list
  // ============================================================================

  logic                       alloc;
  logic                       free;
  logic      [     PORTS-1:0] released;
  logic      [CANDIDATES-1:0] cand_valid;
  slot_gen_t [CANDIDATES-1:0] cand;

  // Slot operations
  assign alloc = i_op_valid && i_op.alloc;
  assign free  = i_op_valid && i_op.free;

  // Released decisions per ingress
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      released[port] = i_dec_valid[port] && i_dec[port].action != DEC_DROP;
    end
  end

  inr_slot_free #(
      .SLOT_COUNT(SLOT_COUNT),
      .DELIVERY_W(DELIVERY_W)
  ) u_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_sweep     (sweep_r),
      .i_sweep_slot(sweep_slot_r),
      .i_alloc     (alloc),
      .i_alloc_slot(i_op.slot),
      .i_free      (free),
      .i_free_slot ('{slot: i_op.slot, gen: i_op.gen}),
      .i_released  (released),
      .i_delivered (i_delivered),
      .o_cand_valid(cand_valid),
      .o_cand      (cand)
  );

  // The banks take the next generation at the free rather than at the
  // return, which waits on the ingresses and can be held off by a stalled
  // packet. Every word that reaches a freed slot is then dropped and counted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_free_valid <= 1'b0;
    else o_free_valid <= free;
    o_free <= '{slot: i_op.slot, gen: i_op.gen + 1'b1};
  end

  // ============================================================================
  // Owner table and slot events
  // ============================================================================

  inr_slot_owner #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_owner (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (!sweep_r),
      .i_sweep       (sweep_r),
      .i_sweep_slot  (sweep_slot_r),
      .i_alloc       (alloc),
      .i_alloc_slot  (i_op.slot),
      .i_alloc_group (i_op.group),
      .i_alloc_seq   (i_op.seq),
      .i_free        (free),
      .i_free_slot   ('{slot: i_op.slot, gen: i_op.gen}),
      .i_trunc_valid (i_trunc_valid),
      .o_trunc_ready (o_trunc_ready),
      .i_trunc       (i_trunc),
      .i_poison_valid(i_poison_valid),
      .i_poison      (i_poison),
      .o_evt_valid   (o_owned_evt_valid),
      .i_evt_ready   (i_owned_evt_ready),
      .o_evt         (o_owned_evt)
  );

  // ============================================================================
  // Slot stage
  // ============================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_pipe_valid <= 1'b0;
    else o_pipe_valid <= i_pipe_valid;
    o_pipe <= '{evt: i_pipe.evt, ctx: i_pipe.ctx, cand_valid: cand_valid, cand: cand};
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  // Checks of slots in the return queue are made by inr_slot_check, which
  // keeps its own copy of the queue, because the queue's RAM holds no slot.

  // Owned slots
  logic [SLOT_COUNT-1:0] owned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
    end else begin
      if (alloc) owned_r[i_op.slot] <= 1'b1;
      if (free) owned_r[i_op.slot] <= 1'b0;
    end
  end

  a_free_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free |-> owned_r[i_op.slot]);

  a_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_valid |-> !(i_op.alloc && i_op.free));

  a_no_event_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_r |-> !i_pipe_valid && !i_op_valid);
`endif

endmodule
