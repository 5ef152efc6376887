// ==============================================================================
// inr_slot_owner.sv : slot owner table and slot-event lookup
// ==============================================================================

module inr_slot_owner
  import inr_pkg::*;
  import inr_pipe_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_enable,
    input  logic                   i_sweep,
    input  slot_t                  i_sweep_slot,
    input  logic                   i_alloc,
    input  slot_t                  i_alloc_slot,
    input  group_t                 i_alloc_group,
    input  seq_t                   i_alloc_seq,
    input  logic       [PORTS-1:0] i_trunc_valid,
    output logic       [PORTS-1:0] o_trunc_ready,
    input  slot_evt_t  [PORTS-1:0] i_trunc,
    input  logic       [BANKS-1:0] i_poison_valid,
    input  slot_evt_t  [BANKS-1:0] i_poison,
    output logic                   o_evt_valid,
    input  logic                   i_evt_ready,
    output owned_evt_t             o_evt
);

  localparam int POISON_DEPTH = 4;
  localparam int SOURCES = PORTS + BANKS;

  typedef struct packed {
    group_t group;
    seq_t   seq;
  } owner_t;

  // ============================================================================
  // Poison queues
  // ============================================================================

  // A poison event that finds its queue full is dropped. The poisoned beats
  // still end the operation through the send-done of the discarded packet.
  logic      [BANKS-1:0] poison_head_valid;
  logic      [BANKS-1:0] poison_pop;
  slot_evt_t [BANKS-1:0] poison_head;

  logic      [BANKS-1:0] poison_drop;
  logic      [BANKS-1:0] poison_full;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_poison
    logic push_ready;
    logic [$clog2(POISON_DEPTH+1)-1:0] level;

    inr_fifo #(
        .DEPTH(POISON_DEPTH),
        .T    (slot_evt_t)
    ) u_poison_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_poison_valid[bank]),
        .o_ready(push_ready),
        .i_data (i_poison[bank]),
        .o_valid(poison_head_valid[bank]),
        .i_ready(poison_pop[bank]),
        .o_data (poison_head[bank]),
        .o_count(level)
    );

    assign poison_drop[bank] = i_poison_valid[bank] && !push_ready;
    assign poison_full[bank] = level == ($clog2(POISON_DEPTH + 1))'(POISON_DEPTH);
  end

  // ============================================================================
  // Source arbitration
  // ============================================================================

  logic      [SOURCES-1:0] request;
  slot_evt_t [SOURCES-1:0] source_evt;
  logic      [SOURCES-1:0] grant;
  logic      [SOURCES-1:0] after_r;
  logic      [SOURCES-1:0] masked;
  logic      [SOURCES-1:0] candidates;
  logic      [SOURCES-1:0] first;
  logic      [SOURCES-1:0] after_nxt;
  logic      [SOURCES-1:0] lower;
  slot_evt_t               picked;
  logic                    issue;
  logic                    lookup_valid_r;
  slot_evt_t               lookup_evt_r;
  logic                    move;

  assign request    = {poison_head_valid, i_trunc_valid} & {SOURCES{i_enable}};
  assign source_evt = {poison_head, i_trunc};

  // Round robin from the source after the last grant. after_r marks the
  // sources past it, so the pick is a find-first over the masked requests
  // and then over all of them.
  assign masked     = request & after_r;
  assign candidates = (|masked) ? masked : request;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      lower             = SOURCES'((1 << source) - 1);
      first[source]     = candidates[source] && !(|(candidates & lower));
      after_nxt[source] = |(first & lower);
    end
    picked = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (first[source]) picked = picked | source_evt[source];
    end
  end

  assign move          = lookup_valid_r && (!o_evt_valid || i_evt_ready);
  assign issue         = (|request) && (!lookup_valid_r || move);
  assign grant         = issue ? first : '0;
  assign o_trunc_ready = grant[PORTS-1:0];
  assign poison_pop    = grant[SOURCES-1:PORTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_r        <= '1;
      lookup_valid_r <= 1'b0;
    end else begin
      if (issue) after_r <= after_nxt;
      if (issue) lookup_valid_r <= 1'b1;
      else if (move) lookup_valid_r <= 1'b0;
    end
    if (issue) lookup_evt_r <= picked;
  end

  // ============================================================================
  // Owner table
  // ============================================================================

  owner_t owner_rdata;

  // The read data holds while no new lookup is issued
  inr_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(owner_t))
  ) u_owner_ram (
      .i_clk    (i_clk),
      .i_rd_en  (issue),
      .i_rd_addr(picked.slot),
      .o_rd_data(owner_rdata),
      .i_wr_en  (i_sweep || i_alloc),
      .i_wr_addr(i_sweep ? i_sweep_slot : i_alloc_slot),
      .i_wr_data(i_sweep ? owner_t'('0) : owner_t'{group: i_alloc_group, seq: i_alloc_seq})
  );

  // ============================================================================
  // Output
  // ============================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt_valid <= 1'b0;
    end else begin
      if (move) o_evt_valid <= 1'b1;
      else if (i_evt_ready) o_evt_valid <= 1'b0;
    end
    if (move) o_evt <= '{evt: lookup_evt_r, group: owner_rdata.group, seq: owner_rdata.seq};
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_evt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid && !i_evt_ready |=> o_evt_valid && $stable(
      o_evt
  ));

  a_ready_only_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_trunc_ready & ~i_trunc_valid) == '0);

  c_poison_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |poison_drop);

  c_poison_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |poison_full);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~request) == '0);

  a_no_lookup_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep |-> !issue && !i_alloc);
`endif

endmodule
