// ==============================================================================
// inr_slot_free.sv : slot free list and return queue
// ==============================================================================

module inr_slot_free
  import inr_pkg::*;
  import inr_pipe_pkg::*;
#(
    parameter int SLOT_COUNT = SLOTS,
    parameter int DELIVERY_W = 16
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_sweep,
    input  slot_t                      i_sweep_slot,
    input  logic                       i_alloc,
    input  slot_t                      i_alloc_slot,
    input  logic                       i_free,
    input  slot_gen_t                  i_free_slot,
    input  logic      [     PORTS-1:0] i_released,
    input  logic      [     PORTS-1:0] i_delivered,
    output logic      [CANDIDATES-1:0] o_cand_valid,
    output slot_gen_t [CANDIDATES-1:0] o_cand
);

  // The ring holds every slot once, and its pointers carry a wrap bit.
  // Positions from read_r to wait_r are free, and those from wait_r to tail_r
  // wait for their delivery snapshot.
  localparam int INDEX_W = $clog2(SLOT_COUNT);
  localparam int RING_W = INDEX_W + 1;

  // Keep three entries beyond the candidates, because at one allocation a
  // cycle the slot popped in the cycle of the offer and the ring read in
  // flight take two of them. The third is spare.
  localparam int PREFETCH = CANDIDATES + 3;
  localparam int PREFETCH_W = $clog2(PREFETCH + 1);

  typedef logic [RING_W-1:0] ring_ptr_t;
  typedef logic [DELIVERY_W-1:0] delivery_t;
  typedef logic [PREFETCH_W-1:0] prefetch_count_t;

  // The ring holds the slot of each return entry at the same position, so
  // an entry keeps only the delivery snapshot.
  typedef struct packed {delivery_t [PORTS-1:0] released;} return_entry_t;

  // ============================================================================
  // Delivery counters
  // ============================================================================

  delivery_t [PORTS-1:0] released_r;
  delivery_t [PORTS-1:0] released_nxt;
  delivery_t [PORTS-1:0] delivered_r;
  delivery_t [PORTS-1:0] delivered_nxt;

  // Count released and delivered
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      released_nxt[port]  = released_r[port] + delivery_t'(i_released[port]);
      delivered_nxt[port] = delivered_r[port] + delivery_t'(i_delivered[port]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r  <= '0;
      delivered_r <= '0;
    end else begin
      released_r  <= released_nxt;
      delivered_r <= delivered_nxt;
    end
  end

  // ============================================================================
  // Ring pointers
  // ============================================================================

  ring_ptr_t     tail_r;
  ring_ptr_t     wait_r;
  ring_ptr_t     wait_nxt;
  ring_ptr_t     read_r;
  logic          push;
  slot_gen_t     push_slot;
  logic          waiting;
  logic          advance;
  logic          issue;
  return_entry_t head;
  return_entry_t push_entry;

  // Push at sweep or free
  assign push = i_sweep | i_free;
  assign push_slot = i_sweep ?
      '{slot: i_sweep_slot, gen: '0}
      : '{slot: i_free_slot.slot, gen: i_free_slot.gen + 1'b1};
  assign push_entry = '{released: released_nxt};
  assign waiting = tail_r != wait_r;

  // Sweep entries skip the wait
  always_comb begin
    wait_nxt = wait_r;
    if (i_sweep || advance) wait_nxt = wait_r + 1'b1;
  end

  // Pointer registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
      wait_r <= '0;
      read_r <= '0;
    end else begin
      if (push) tail_r <= tail_r + 1'b1;
      wait_r <= wait_nxt;
      if (issue) read_r <= read_r + 1'b1;
    end
  end

  // ============================================================================
  // Return queue head
  // ============================================================================

  return_entry_t             return_rdata;
  logic                      head_bypass_r;
  return_entry_t             head_bypass_data_r;
  logic          [PORTS-1:0] reached;

  // Delivery snapshots
  inr_ram_1r1w #(
      .DEPTH(SLOT_COUNT),
      .WIDTH($bits(return_entry_t))
  ) u_return_ram (
      .i_clk    (i_clk),
      .i_rd_en  (1'b1),
      .i_rd_addr(wait_nxt[INDEX_W-1:0]),
      .o_rd_data(return_rdata),
      .i_wr_en  (i_free),
      .i_wr_addr(tail_r[INDEX_W-1:0]),
      .i_wr_data(push_entry)
  );

  // The head is read in every cycle. A read of the row being written is
  // undefined, so that write is registered and selected instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_bypass_r <= 1'b0;
    end else begin
      head_bypass_r <= i_free && tail_r[INDEX_W-1:0] == wait_nxt[INDEX_W-1:0];
    end
    head_bypass_data_r <= push_entry;
  end

  // Head with bypass
  assign head = head_bypass_r ? head_bypass_data_r : return_rdata;

  // Serial compare, because a snapshot never runs ahead of the delivered count
  // by more than the packets outstanding on that ingress
  delivery_t [PORTS-1:0] ahead;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      ahead[port]   = delivered_r[port] - head.released[port];
      reached[port] = !ahead[port][DELIVERY_W-1];
    end
  end

  // Head leaves once reached
  assign advance = waiting && (&reached);

  // ============================================================================
  // Prefetch of free slots
  // ============================================================================

  slot_gen_t                      ring_rdata;
  logic                           read_pending_r;
  slot_gen_t       [PREFETCH-1:0] prefetch_r;
  slot_gen_t       [PREFETCH-1:0] prefetch_nxt;
  prefetch_count_t                prefetch_count_r;
  prefetch_count_t                prefetch_count_nxt;
  prefetch_count_t                kept;

  // Ring of slots
  inr_ram_1r1w #(
      .DEPTH(SLOT_COUNT),
      .WIDTH($bits(slot_gen_t))
  ) u_ring_ram (
      .i_clk    (i_clk),
      .i_rd_en  (issue),
      .i_rd_addr(read_r[INDEX_W-1:0]),
      .o_rd_data(ring_rdata),
      .i_wr_en  (push),
      .i_wr_addr(tail_r[INDEX_W-1:0]),
      .i_wr_data(push_slot)
  );

  // Read ahead while room
  assign kept = prefetch_count_r - prefetch_count_t'(i_alloc);
  assign issue = read_r != wait_r
      && (kept + prefetch_count_t'(read_pending_r)) < prefetch_count_t'(PREFETCH);

  // Shift and fill
  always_comb begin
    prefetch_nxt = prefetch_r;
    if (i_alloc) begin
      for (int index = 0; index < PREFETCH - 1; index++) begin
        prefetch_nxt[index] = prefetch_r[index+1];
      end
    end
    if (read_pending_r) prefetch_nxt[kept] = ring_rdata;
    prefetch_count_nxt = kept + prefetch_count_t'(read_pending_r);
  end

  // Prefetch registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r   <= 1'b0;
      prefetch_count_r <= '0;
    end else begin
      read_pending_r   <= issue;
      prefetch_count_r <= prefetch_count_nxt;
    end
    prefetch_r <= prefetch_nxt;
  end

  // Skip this cycle's allocation
  always_comb begin
    for (int index = 0; index < CANDIDATES; index++) begin
      o_cand_valid[index] = prefetch_count_t'(index) + prefetch_count_t'(i_alloc)
          < prefetch_count_r;
      o_cand[index] = prefetch_r[index+int'(i_alloc)];
    end
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_alloc_from_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> prefetch_count_r != '0 && prefetch_r[0].slot == i_alloc_slot);

  // A read of the row being written would be undefined. A push needs an
  // owned slot or the sweep, so the ring is never full when it meets a read.
  a_ring_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && push |-> read_r[INDEX_W-1:0] != tail_r[INDEX_W-1:0]);

  c_ring_read_and_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) issue && push && !i_sweep);

  c_head_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) head_bypass_r && waiting);

  a_sweep_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep |-> !i_free && !i_alloc);

  a_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      RING_W'(tail_r - wait_r) <= RING_W'(SLOT_COUNT) && RING_W'(wait_r - read_r) <= RING_W'(SLOT_COUNT)
      && RING_W'(tail_r - read_r) <= RING_W'(SLOT_COUNT));

  a_ring_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> RING_W'(tail_r - read_r) + RING_W'(prefetch_count_r) + RING_W'(read_pending_r)
      < RING_W'(SLOT_COUNT));

  // Outstanding per ingress
  delivery_t [PORTS-1:0] outstanding;

  for (genvar port = 0; port < PORTS; port++) begin : g_port_assert
    assign outstanding[port] = released_r[port] - delivered_r[port];

    a_outstanding_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !outstanding[port][DELIVERY_W-1]);
  end

  a_prefetch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prefetch_count_r <= prefetch_count_t'(PREFETCH));
`endif

endmodule
