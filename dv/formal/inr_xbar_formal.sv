// ==============================================================================
// inr_xbar_formal.sv : formal harness of the crossbar
// ==============================================================================

module inr_xbar_formal
  import inr_pkg::*;
#(
    parameter  int               QUEUE_DEPTH = 2,
    parameter  bit               CHECK_META  = 1'b0,
    parameter  bit               CHECK_EDGES = 1'b0,
    localparam int               SEL_W       = 2,
    localparam int               TAG_W       = 2,
    localparam int               OUT_DEPTH   = 2,
    localparam int               FLIGHT_W    = 5,
    localparam int               IDLE_W      = 2
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic  [PORTS-1:0]           i_beat_valid,
    input beat_t [PORTS-1:0]           i_offer,
    input logic [BANKS-1:0]            i_bank_ready,
    input logic [SEL_W-1:0]            i_port_choice,
    input logic [SEL_W-1:0]            i_bank_choice,
    input logic                        i_pick
);

  localparam logic [TAG_W-1:0] TAG_NONE = 2'd0;
  localparam logic [TAG_W-1:0] TAG_FIRST = 2'd1;
  localparam logic [TAG_W-1:0] TAG_SECOND = 2'd2;

  // ============================================================================
  // Beat contents
  // ============================================================================

  // Beats are free except for a tag in the two low bits of lane 0, which
  // marks the two watched beats
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SEL_W-1:0] slot_low;
    logic [SEL_W-1:0] beat_low;
  } key_t;

  function automatic key_t key_of(input beat_t beat);
    key_t key;
    key.tag      = beat.data[0][TAG_W-1:0];
    key.slot_low = beat.meta.slot[SEL_W-1:0];
    key.beat_low = beat.meta.beat[SEL_W-1:0];
    return key;
  endfunction

  // Bits of a watched beat compared at the output: the key, and the metadata
  // or the first and last lanes and bit 0 of every lane where the task asks
  // for them. A task keeps only the registers of the bits it compares.
  function automatic beat_t checked_bits();
    beat_t mask;
    mask                      = '0;
    mask.meta                 = CHECK_META ? '1 : '0;
    mask.meta.slot[SEL_W-1:0] = '1;
    mask.meta.beat[SEL_W-1:0] = '1;
    mask.data[0][TAG_W-1:0] = '1;
    if (CHECK_EDGES) begin
      for (int lane = 0; lane < LANES; lane++) mask.data[lane][0] = 1'b1;
      mask.data[0]       = '1;
      mask.data[LANES-1] = '1;
    end
    return mask;
  endfunction

  localparam beat_t CHECKED = checked_bits();

  // The bank from the memory layout, (slot + beat) mod 4, kept apart from
  // the package function. The two-bit sum does the modulo.
  function automatic logic [SEL_W-1:0] bank_select(input key_t key);
    return key.slot_low + key.beat_low;
  endfunction

  // ============================================================================
  // Unit
  // ============================================================================

  logic  [PORTS-1:0] o_beat_ready;
  beat_t [PORTS-1:0] i_beat;
  logic  [BANKS-1:0] o_bank_valid;
  beat_t [BANKS-1:0] o_bank_beat;
  beat_t [PORTS-1:0] in_beat;

  // QUEUE_DEPTH is given to the unit when it is read
  inr_xbar u_xbar (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(i_beat_valid),
      .o_beat_ready(o_beat_ready),
      .i_beat      (i_beat),
      .o_bank_valid(o_bank_valid),
      .i_bank_ready(i_bank_ready),
      .o_bank_beat (o_bank_beat)
  );

  // ============================================================================
  // Reset and the watched stream
  // ============================================================================

  logic [SEL_W-1:0] port_r;
  logic [SEL_W-1:0] bank_r;

  inr_formal_reset u_reset (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_started (),
      .o_in_reset()
  );

  // One (ingress, bank) stream is watched, chosen freely at each reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_r <= i_port_choice;
      bank_r <= i_bank_choice;
    end
  end

  // ============================================================================
  // Two tagged beats
  // ============================================================================

  logic             first_sent_r;
  logic             first_seen_r;
  beat_t            first_beat_r;
  logic             second_sent_r;
  logic             second_seen_r;
  beat_t            second_beat_r;
  logic [TAG_W-1:0] in_tag;
  logic             in_take;

  // Any beat of the watched stream may become the first, and any later one
  // the second. Every other beat carries no tag.
  always_comb begin
    in_tag = TAG_NONE;
    if (i_pick && bank_select(key_of(i_offer[port_r])) == bank_r) begin
      if (!first_sent_r) in_tag = TAG_FIRST;
      else if (!second_sent_r) in_tag = TAG_SECOND;
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_input
    always_comb begin
      in_beat[port]                    = i_offer[port];
      in_beat[port].data[0][TAG_W-1:0] = SEL_W'(port) == port_r ? in_tag : TAG_NONE;
    end

    assign i_beat[port] = in_beat[port];
  end

  assign in_take = i_beat_valid[port_r] && o_beat_ready[port_r];

  key_t [BANKS-1:0] out_key;
  logic [BANKS-1:0] out_take;
  logic             first_out;
  logic             second_out;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_output
    assign out_key[bank]  = key_of(o_bank_beat[bank]);
    assign out_take[bank] = o_bank_valid[bank] && i_bank_ready[bank];
  end

  always_comb begin
    first_out  = 1'b0;
    second_out = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      first_out  = first_out || (out_take[bank] && out_key[bank].tag == TAG_FIRST);
      second_out = second_out || (out_take[bank] && out_key[bank].tag == TAG_SECOND);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_sent_r  <= 1'b0;
      first_seen_r  <= 1'b0;
      second_sent_r <= 1'b0;
      second_seen_r <= 1'b0;
    end else begin
      if (in_take && in_tag == TAG_FIRST) first_sent_r <= 1'b1;
      if (in_take && in_tag == TAG_SECOND) second_sent_r <= 1'b1;
      if (first_out) first_seen_r <= 1'b1;
      if (second_out) second_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_take && in_tag == TAG_FIRST) first_beat_r <= in_beat[port_r];
    if (in_take && in_tag == TAG_SECOND) second_beat_r <= in_beat[port_r];
  end

  // Beats inside, and cycles in which beats are inside, every bank is ready
  // and no bank is offered one. A lost beat stays counted, so once the rest
  // has drained such cycles pile up.
  logic [FLIGHT_W-1:0] flight_r;
  logic [IDLE_W-1:0]   idle_r;
  logic [FLIGHT_W-1:0] arrivals;
  logic [FLIGHT_W-1:0] departures;

  always_comb begin
    arrivals   = '0;
    departures = '0;
    for (int port = 0; port < PORTS; port++) begin
      arrivals = arrivals + FLIGHT_W'(i_beat_valid[port] && o_beat_ready[port]);
    end
    for (int bank = 0; bank < BANKS; bank++) departures = departures + FLIGHT_W'(out_take[bank]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
      idle_r   <= '0;
    end else begin
      flight_r <= flight_r + arrivals - departures;
      if (flight_r != '0 && i_bank_ready == '1 && o_bank_valid == '0) begin
        if (idle_r != '1) idle_r <= idle_r + 1'b1;
      end else begin
        idle_r <= '0;
      end
    end
  end

  // ============================================================================
  // Properties
  // ============================================================================

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_check
    a_bank_selected : assert property (@(posedge i_clk)
        !i_rst_n || !o_bank_valid[bank] || bank_select(out_key[bank]) == SEL_W'(bank));
    a_beat_intact : assert property (@(posedge i_clk)
        !i_rst_n || !o_bank_valid[bank] || out_key[bank].tag == TAG_NONE
        || ((o_bank_beat[bank] ^ (out_key[bank].tag == TAG_FIRST ? first_beat_r : second_beat_r))
            & CHECKED) == '0);
    a_first_once : assert property (@(posedge i_clk)
        !i_rst_n || !o_bank_valid[bank] || out_key[bank].tag != TAG_FIRST
        || (SEL_W'(bank) == bank_r && first_sent_r && !first_seen_r && out_key[bank] == key_of(first_beat_r)));
    a_second_after : assert property (@(posedge i_clk)
        !i_rst_n || !o_bank_valid[bank] || out_key[bank].tag != TAG_SECOND
        || (SEL_W'(bank) == bank_r && second_sent_r && first_seen_r && !second_seen_r
            && out_key[bank] == key_of(second_beat_r)));
    a_tag_known : assert property (@(posedge i_clk)
        !i_rst_n || !o_bank_valid[bank] || out_key[bank].tag != 2'd3);
  end

  // Nothing is created, and at most every queue is full
  a_flight_bound : assert property (@(posedge i_clk)
      !i_rst_n || flight_r <= FLIGHT_W'(PORTS * QUEUE_DEPTH + BANKS * OUT_DEPTH));

  // With every bank ready, a beat inside reaches a bank within two cycles
  a_progress : assert property (@(posedge i_clk) !i_rst_n || idle_r <= IDLE_W'(1));

endmodule
