// ==============================================================================
// inr_egress_pack.sv : beat select, narrowing and packing of a port
// ==============================================================================

module inr_egress_pack
  import inr_pkg::*;
  import inr_egress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Issue
    input logic                   i_data_issue,
    input logic                   i_flush_issue,
    input logic                   i_last_issue,
    input logic                   i_ctrl_issue,
    input logic                   i_first,
    input logic                   i_emit,
    input logic   [          1:0] i_quarter,
    input logic   [CTX_SEL_W-1:0] i_sel,
    input logic                   i_head_poison,
    input logic                   i_stale,
    input lanes_t                 i_data,

    // Packet
    input elem_count_t                     i_elem_count,
    input dtype_e                          i_dtype,
    input logic        [              2:0] i_size,
    input wire_hdr_t                       i_hdr,
    input logic        [EGRESS_USER_W-1:0] i_tuser,
    input ctrl_beat_t                      i_ctrl,

    // Stages that will push an output beat
    output logic       o_narrow_busy,
    output logic [2:0] o_emits,

    // Output beats
    output logic      o_valid,
    output out_beat_t o_beat
);

  localparam int QUARTERS = 4;
  localparam int QUARTER_W = AXIS_DATA_W / QUARTERS;
  localparam int PAYLOAD_W = ELEM_COUNT_W + 2;

  localparam int SELECT_COPIES = 4;
  localparam int SLICE_W = QUARTER_W / SELECT_COPIES;

  typedef struct packed {
    token_e               token;
    logic                 last;
    logic                 poison;
    logic                 emit;
    logic [1:0]           quarter;
    logic [CTX_SEL_W-1:0] sel;
  } item_t;

  // One-hot source of a window quarter, none for a zero quarter
  typedef struct packed {
    logic                header;
    logic                held;
    logic [QUARTERS-1:0] wide;
    logic [1:0]          narrow16;
    logic                narrow8;
  } source_t;

  typedef source_t [2*QUARTERS-1:0] window_source_t;

  // Each item places its slot beat at its quarter, after the quarters already
  // held, and an item that completes an output beat pushes it. Quarters past
  // the output beat are held for the next one.
  function automatic window_source_t window_sources(input token_e token, input logic [1:0] start,
                                                    input logic narrow, input logic [2:0] size);
    logic [2:0] span;

    unique case (token)
      TOKEN_FIRST, TOKEN_MID: span = narrow ? 3'd1 << size : 3'd4;
      default:                span = '0;
    endcase

    window_sources = '0;
    for (int quarter = 0; quarter < 2 * QUARTERS; quarter++) begin
      for (int position = 0; position < QUARTERS; position++) begin
        if (token != TOKEN_CTRL && start == 2'(position)) begin
          if (quarter < position) begin
            if (token != TOKEN_FIRST) window_sources[quarter].held = 1'b1;
            else if (quarter == 0) window_sources[quarter].header = 1'b1;
          end else if (quarter - position < QUARTERS && quarter - position < int'(span)) begin
            if (!narrow) window_sources[quarter].wide[quarter-position] = 1'b1;
            else if (size == 3'd1 && quarter - position < 2)
              window_sources[quarter].narrow16[quarter-position] = 1'b1;
            else if (size != 3'd1 && quarter == position) window_sources[quarter].narrow8 = 1'b1;
          end
        end
      end
    end

    if (token == TOKEN_CTRL) window_sources[0].header = 1'b1;
  endfunction

  // ============================================================================
  // S1: beat select
  // ============================================================================

  logic                          s1_valid_nxt;
  logic                          s1_narrow_nxt;
  item_t                         s1_item_nxt;
  logic                          s1_valid_r;
  token_e                        s1_token_r;
  logic      [    CTX_SEL_W-1:0] s1_sel_r;
  logic                          s1_last_r;
  logic                          s1_poison_r;
  logic                          s1_narrow_r;
  logic                          s1_emit_r;
  logic      [              1:0] s1_quarter_r;
  lanes_t                        s1_data_r;
  wire_hdr_t                     pkt_hdr_r;
  logic      [EGRESS_USER_W-1:0] pkt_tuser_r;
  logic      [   KEEP_IDX_W-1:0] pkt_last_byte_r;
  dtype_e                        pkt_dtype_r;
  logic      [              2:0] pkt_size_r;
  logic      [   KEEP_IDX_W-1:0] act_last_byte;
  logic      [    PAYLOAD_W-1:0] act_bytes;
  logic                          act_narrow;
  logic                          pkt_start;

  assign act_narrow = i_size != 3'd2;

  // Last byte of the packet within its last beat, (32 + n * size - 1) mod 128
  assign act_bytes = PAYLOAD_W'(i_elem_count) << i_size;
  assign act_last_byte = KEEP_IDX_W'(act_bytes + (HDR_BYTES - 1));

  assign s1_valid_nxt = i_data_issue || i_flush_issue || i_ctrl_issue;
  assign s1_narrow_nxt = !i_ctrl_issue && act_narrow;

  always_comb begin
    s1_item_nxt.last    = i_last_issue || i_ctrl_issue;
    s1_item_nxt.poison  = (i_data_issue && i_head_poison) || (i_last_issue && i_stale);
    s1_item_nxt.emit    = !i_data_issue || i_emit;
    s1_item_nxt.quarter = i_quarter;
    s1_item_nxt.sel     = i_sel;
    if (i_ctrl_issue) s1_item_nxt.token = TOKEN_CTRL;
    else if (i_flush_issue) s1_item_nxt.token = TOKEN_FLUSH;
    else if (i_first) s1_item_nxt.token = TOKEN_FIRST;
    else s1_item_nxt.token = TOKEN_MID;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= s1_valid_nxt;
  end

  // The item fields are read only with s1_valid_r, so they load in every cycle
  always_ff @(posedge i_clk) begin
    s1_last_r    <= s1_item_nxt.last;
    s1_poison_r  <= s1_item_nxt.poison;
    s1_narrow_r  <= s1_narrow_nxt;
    s1_emit_r    <= s1_item_nxt.emit;
    s1_quarter_r <= s1_item_nxt.quarter;
    s1_sel_r     <= s1_item_nxt.sel;
    s1_token_r   <= s1_item_nxt.token;
  end

  // Packet fields, held for the whole packet
  assign pkt_start = i_data_issue && i_first;

  inr_select_reg #(
      .SOURCES(2),
      .T      (wire_hdr_t)
  ) u_pkt_hdr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_select({i_ctrl_issue, pkt_start}),
      .i_data  ({i_ctrl.hdr, i_hdr}),
      .o_data  (pkt_hdr_r)
  );

  inr_select_reg #(
      .SOURCES(2),
      .T      (logic [EGRESS_USER_W-1:0])
  ) u_pkt_tuser (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_select({i_ctrl_issue, pkt_start}),
      .i_data  ({i_ctrl.tuser, i_tuser}),
      .o_data  (pkt_tuser_r)
  );

  always_ff @(posedge i_clk) begin
    if (pkt_start) begin
      pkt_last_byte_r <= act_last_byte;
      pkt_dtype_r     <= i_dtype;
      pkt_size_r      <= i_size;
    end
  end

  // The beat data are read only in the cycle after a data issue, so they load
  // in every cycle, without the two cells a bit of an enable
  always_ff @(posedge i_clk) begin
    s1_data_r <= i_data;
  end

  // ============================================================================
  // Narrowing
  // ============================================================================

  // Downward packets of the 16-bit and 8-bit types take two more stages. The
  // final beats bring the narrowing flags of a root multicast with them, so
  // the flags raised here are not used.
  item_t  [1:0] narrow_item_r;
  logic   [1:0] narrow_valid_r;
  logic   [1:0] narrow_emits;
  lanes_t       narrow_data;
  logic         narrow_out_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  inr_alu_narrow u_narrow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s1_valid_r && s1_narrow_r),
      .i_dtype(pkt_dtype_r),
      .i_data (s1_data_r),
      .i_lanes('1),
      .o_valid(narrow_out_valid),
      .o_data (narrow_data),
      .o_flags()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) narrow_valid_r <= '0;
    else narrow_valid_r <= {narrow_valid_r[0], s1_valid_r && s1_narrow_r};
    narrow_item_r[0] <= '{s1_token_r, s1_last_r, s1_poison_r, s1_emit_r, s1_quarter_r, s1_sel_r};
    narrow_item_r[1] <= narrow_item_r[0];
  end

  for (genvar stage = 0; stage < 2; stage++) begin : g_narrow_emit
    assign narrow_emits[stage] = narrow_valid_r[stage] && narrow_item_r[stage].emit;
  end

  // Narrow beats reach the output three cycles after issue and wide ones one
  // cycle after, so a new packet or control beat waits until the narrowing
  // stages can no longer overtake it
  assign o_narrow_busy = (s1_valid_r && s1_narrow_r) || narrow_valid_r[0];
  assign o_emits = {narrow_emits, s1_valid_r && s1_emit_r};

  // ============================================================================
  // Packing
  // ============================================================================

  // The item and the sources of each window quarter are registered a cycle
  // ahead, from the values that the S1 and narrowing registers will take, to
  // keep the decode off the path to o_beat. Each copy of the output quarters'
  // sources drives one slice of every quarter, and the copies are marked keep
  // because synthesis would merge them.
  item_t                                             pack_item_nxt;
  logic                                              pack_valid_nxt;
  logic           [              2:0]                pack_size_nxt;
  window_source_t                                    sources_nxt;
  item_t                                             pack_item_r;
  logic                                              pack_valid_r;
  source_t        [     QUARTERS-1:0]                upper_sources_r;
  source_t        [SELECT_COPIES-1:0][ QUARTERS-1:0] lower_sources_r;
  window_source_t [SELECT_COPIES-1:0]                sources;
  logic           [     QUARTERS-1:0][QUARTER_W-1:0] wide;
  logic           [              1:0][QUARTER_W-1:0] narrow16;
  logic           [    QUARTER_W-1:0]                narrow8;
  logic           [    QUARTER_W-1:0]                header;
  logic           [   2*QUARTERS-1:0][QUARTER_W-1:0] held;
  logic           [   2*QUARTERS-1:0][QUARTER_W-1:0] window;
  logic           [     QUARTERS-1:0][QUARTER_W-1:0] hold_r;
  logic                                              hold_load;
  logic                                              hold_upper;
  logic                                              hold_lower;
  logic                                              discard_r;
  logic                                              discard;

  assign pack_item_nxt = narrow_valid_r[0] ? narrow_item_r[0] : s1_item_nxt;
  assign pack_valid_nxt = narrow_valid_r[0] || (s1_valid_nxt && !s1_narrow_nxt);
  assign pack_size_nxt = pkt_start ? i_size : pkt_size_r;
  assign sources_nxt = window_sources(
      pack_item_nxt.token, pack_item_nxt.quarter, narrow_valid_r[0], pack_size_nxt
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pack_valid_r <= 1'b0;
    else pack_valid_r <= pack_valid_nxt;
  end

  // The item and its sources are read only with pack_valid_r, so they load
  // in every cycle
  always_ff @(posedge i_clk) begin
    pack_item_r     <= pack_item_nxt;
    upper_sources_r <= sources_nxt[2*QUARTERS-1:QUARTERS];
  end

  for (genvar copy = 0; copy < SELECT_COPIES; copy++) begin : g_select_copy
    (* keep *)
    always_ff @(posedge i_clk) begin
      lower_sources_r[copy] <= sources_nxt[QUARTERS-1:0];
    end

    assign sources[copy] = {upper_sources_r, lower_sources_r[copy]};
  end

  // Source data
  assign wide   = s1_data_r;
  assign header = pkt_hdr_r;
  assign held   = (2 * AXIS_DATA_W)'(hold_r);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      narrow16[lane/16][16*(lane%16)+:16] = narrow_data[lane][15:0];
      narrow8[8*lane+:8]                  = narrow_data[lane][7:0];
    end
  end

  // Window AND-OR, one slice per copy
  always_comb begin
    for (int quarter = 0; quarter < 2 * QUARTERS; quarter++) begin
      for (int copy = 0; copy < SELECT_COPIES; copy++) begin
        window[quarter][SLICE_W*copy+:SLICE_W] =
            {SLICE_W{sources[copy][quarter].header}} & header[SLICE_W*copy+:SLICE_W]
            | {SLICE_W{sources[copy][quarter].held}} & held[quarter][SLICE_W*copy+:SLICE_W]
            | {SLICE_W{sources[copy][quarter].narrow8}} & narrow8[SLICE_W*copy+:SLICE_W];
        for (int part = 0; part < QUARTERS; part++) begin
          window[quarter][SLICE_W*copy+:SLICE_W] |=
              {SLICE_W{sources[copy][quarter].wide[part]}} & wide[part][SLICE_W*copy+:SLICE_W];
        end
        for (int part = 0; part < 2; part++) begin
          window[quarter][SLICE_W*copy+:SLICE_W] |=
              {SLICE_W{sources[copy][quarter].narrow16[part]}}
              & narrow16[part][SLICE_W*copy+:SLICE_W];
        end
      end
    end
  end

  assign hold_load  = pack_valid_r && pack_item_r.token inside {TOKEN_FIRST, TOKEN_MID};
  assign hold_upper = hold_load && pack_item_r.emit;
  assign hold_lower = hold_load && !pack_item_r.emit;

  inr_select_reg #(
      .SOURCES(2),
      .T      (logic [QUARTERS-1:0][QUARTER_W-1:0])
  ) u_hold (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_select({hold_upper, hold_lower}),
      .i_data  ({window[2*QUARTERS-1:QUARTERS], window[QUARTERS-1:0]}),
      .o_data  (hold_r)
  );

  assign discard = pack_item_r.poison || (pack_item_r.token != TOKEN_FIRST && discard_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) discard_r <= 1'b0;
    else if (pack_valid_r) discard_r <= discard;
  end

  assign o_valid = pack_valid_r && pack_item_r.emit;

  always_comb begin
    o_beat           = '0;
    o_beat.tdata     = window[QUARTERS-1:0];
    o_beat.tlast     = pack_item_r.last;
    o_beat.last_byte = pack_item_r.last ? pkt_last_byte_r : '1;
    o_beat.tuser     = pkt_tuser_r;
    if (pack_item_r.token == TOKEN_CTRL) o_beat.last_byte = KEEP_IDX_W'(HDR_BYTES - 1);
    if (pack_item_r.last && pack_item_r.token != TOKEN_CTRL) begin
      o_beat.tuser[TUSER_DISCARD_BIT] = discard;
      o_beat.send_last                = 1'b1;
      o_beat.send_sel                 = pack_item_r.sel;
    end
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  // Data packet from its first issue until its last item leaves packing
  logic pkt_open_r;
  logic pkt_close;

  assign pkt_close = pack_valid_r && pack_item_r.last && pack_item_r.token != TOKEN_CTRL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pkt_open_r <= 1'b0;
    else if (pkt_start) pkt_open_r <= 1'b1;
    else if (pkt_close) pkt_open_r <= 1'b0;
  end

  // A control beat issued while a narrow packet is in S1 would pass it
  // without meeting it in packing. A new packet or control beat also reloads
  // the packet fields, so it may enter only as the open packet's last item
  // leaves packing.
  a_pack_one_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pkt_start || i_ctrl_issue |-> !pkt_open_r || pkt_close);

  a_pack_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(s1_valid_r && !s1_narrow_r && narrow_valid_r[1]));

  a_narrow_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) narrow_valid_r[1] == narrow_out_valid);

  // Registers loaded a cycle ahead against the stage that they stand for
  item_t          pack_item_now;
  window_source_t sources_now;

  assign pack_item_now = narrow_valid_r[1] ? narrow_item_r[1] : '{
          s1_token_r,
          s1_last_r,
          s1_poison_r,
          s1_emit_r,
          s1_quarter_r,
          s1_sel_r
      };
  assign sources_now = window_sources(
      pack_item_now.token, pack_item_now.quarter, narrow_valid_r[1], pkt_size_r
  );

  a_pack_valid_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pack_valid_r == ((s1_valid_r && !s1_narrow_r) || narrow_valid_r[1]));

  a_pack_item_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pack_valid_r |-> pack_item_r == pack_item_now);

  for (genvar copy = 0; copy < SELECT_COPIES; copy++) begin : g_sources_follow
    a_sources_follow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pack_valid_r |-> sources[copy] == sources_now);
  end
`endif

endmodule
