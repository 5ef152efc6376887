// ==============================================================================
// inr_xbar_slice.sv : crossbar queues and arbiters for one word slice
// ==============================================================================

module inr_xbar_slice
  import inr_pkg::*;
#(
    parameter int QUEUE_DEPTH = 2,
    parameter int WIDTH       = XBAR_SLICE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ingress words and the fields that select their bank
    input  logic      [PORTS-1:0]            i_beat_valid,
    output logic      [PORTS-1:0]            o_beat_ready,
    input  slot_t     [PORTS-1:0]            i_beat_slot,
    input  beat_idx_t [PORTS-1:0]            i_beat_index,
    input  logic      [PORTS-1:0][WIDTH-1:0] i_beat_word,

    // Bank words
    output logic [BANKS-1:0]            o_bank_valid,
    input  logic [BANKS-1:0]            i_bank_ready,
    output logic [BANKS-1:0][WIDTH-1:0] o_bank_word
);

  localparam int PORT_W = $clog2(PORTS);
  localparam int OUT_DEPTH = 2;

  typedef logic [WIDTH-1:0] word_t;

  typedef struct packed {
    logic [BANK_SEL_W-1:0] bank;
    word_t                 word;
  } entry_t;

  // ============================================================================
  // Port queues
  // ============================================================================

  logic   [PORTS-1:0]            queue_valid;
  logic   [PORTS-1:0]            queue_pop;
  entry_t [PORTS-1:0]            queue_head;

  // Requests and grants, indexed [bank][port]
  logic   [BANKS-1:0][PORTS-1:0] request;
  logic   [BANKS-1:0][PORTS-1:0] grant;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    entry_t entry;

    // The bank is worked out on entry to keep the adder off the grant path
    assign entry.bank = bank_of(i_beat_slot[port], i_beat_index[port]);
    assign entry.word = i_beat_word[port];

    /* verilator lint_off PINCONNECTEMPTY */
    inr_fifo #(
        .DEPTH(QUEUE_DEPTH),
        .T    (entry_t)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_beat_valid[port]),
        .o_ready(o_beat_ready[port]),
        .i_data (entry),
        .o_valid(queue_valid[port]),
        .i_ready(queue_pop[port]),
        .o_data (queue_head[port]),
        .o_count()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Requests from the queue head
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_request
      assign request[bank][port] = queue_valid[port] && queue_head[port].bank == BANK_SEL_W'(bank);
    end

    // Pop on a grant from any bank
    always_comb begin
      queue_pop[port] = 1'b0;
      for (int bank = 0; bank < BANKS; bank++) begin
        queue_pop[port] = queue_pop[port] | grant[bank][port];
      end
    end
  end

  // ============================================================================
  // Bank arbitration
  // ============================================================================

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic  [PORT_W-1:0] priority_r;
    logic  [PORT_W-1:0] winner;
    logic               any;
    logic               out_space;
    word_t              selected;

    // Round robin over the ports
    always_comb begin
      winner = '0;
      any    = 1'b0;
      for (int offset = PORTS - 1; offset >= 0; offset--) begin
        if (request[bank][PORT_W'(priority_r+PORT_W'(offset))]) begin
          winner = PORT_W'(priority_r + PORT_W'(offset));
          any    = 1'b1;
        end
      end
    end

    always_comb begin
      grant[bank] = '0;
      if (any && out_space) grant[bank][winner] = 1'b1;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) priority_r <= '0;
      else if (any && out_space) priority_r <= winner + 1'b1;
    end

    assign selected = queue_head[winner].word;

    /* verilator lint_off PINCONNECTEMPTY */
    inr_fifo #(
        .DEPTH(OUT_DEPTH),
        .T    (word_t)
    ) u_out (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(any && out_space),
        .o_ready(out_space),
        .i_data (selected),
        .o_valid(o_bank_valid[bank]),
        .i_ready(i_bank_ready[bank]),
        .o_data (o_bank_word[bank]),
        .o_count()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  for (genvar port = 0; port < PORTS; port++) begin : g_port_check
    logic [BANKS-1:0] grants;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_column
      assign grants[bank] = grant[bank][port];
    end

    a_one_grant_per_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grants));
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_grant_check
    a_one_grant_per_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant[bank]));

    a_grant_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant[bank] & ~request[bank]) == '0);
  end
`endif

endmodule
