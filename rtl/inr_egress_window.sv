// ==============================================================================
// inr_egress_window.sv : beat window of an egress port
// ==============================================================================

module inr_egress_window
  import inr_pkg::*;
  import inr_egress_pkg::*;
#(
    parameter int WINDOW_BEATS = 8,
    parameter int POLL_DELAY   = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Active packet
    input logic                           i_active,
    input slot_t                          i_slot,
    input logic      [  BEAT_COUNT_W-1:0] i_beats,
    input logic      [BEATS_PER_SLOT-1:0] i_known,
    input beat_idx_t                      i_next,
    input logic                           i_issue,

    // Packet start
    input logic                          i_start,
    input slot_t                         i_start_slot,
    input logic       [BEAT_COUNT_W-1:0] i_start_beats,
    input logic       [WINDOW_BEATS-1:0] i_start_known,
    input logic                          i_start_late,
    input send_kind_e                    i_start_kind,
    input logic       [       BANKS-1:0] i_start_evt_valid,

    // Final-beat events of the active context
    input logic       [BANKS-1:0] i_evt_valid,
    input final_evt_t [BANKS-1:0] i_evt,

    // Read-back
    output logic                  o_rd_valid,
    output beat_idx_t             o_rd_beat,
    input  logic                  i_rd_take,
    input  logic                  i_rsp_valid,
    input  beat_idx_t             i_rsp_beat,
    input  logic                  i_rsp_poison,
    input  logic                  i_rsp_final,
    input  logic      [BANKS-1:0] i_rsp_hit,
    input  rdrsp_t    [BANKS-1:0] i_bank_rsp,

    // Head beat
    output logic   o_head_valid,
    output logic   o_head_poison,
    output lanes_t o_head_data
);

  localparam int ENTRY_W = $clog2(WINDOW_BEATS);
  localparam int UPPER_W = BEAT_COUNT_W - ENTRY_W;
  localparam int POLL_W = $clog2(POLL_DELAY + 1);

  // ============================================================================
  // Head
  // ============================================================================

  // The head and the place of its data are copies registered from the port's
  // beat count and issue, so no input reaches the head beat or the read pick
  logic [   ENTRY_W-1:0] head_r;
  logic [   ENTRY_W-1:0] head_place_r;
  logic [   ENTRY_W-1:0] head_nxt;
  logic [BANK_SEL_W-1:0] head_bank_nxt;

  always_comb begin
    if (i_start) begin
      head_nxt      = '0;
      head_bank_nxt = bank_of(i_start_slot, '0);
    end else begin
      head_nxt      = ENTRY_W'(i_next) + ENTRY_W'(i_issue);
      head_bank_nxt = bank_of(i_slot, i_next) + BANK_SEL_W'(i_issue);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r       <= '0;
      head_place_r <= '0;
    end else begin
      head_r       <= head_nxt;
      head_place_r <= ENTRY_W'(head_nxt >> BANK_SEL_W << BANK_SEL_W) | ENTRY_W'(head_bank_nxt);
    end
  end

  // ============================================================================
  // Entry map
  // ============================================================================

  // Entry e holds the beat of the window [next, next + WINDOW_BEATS) whose
  // low bits equal e
  entry_state_e                    entry_state_r    [WINDOW_BEATS];
  logic                            entry_poison_r   [WINDOW_BEATS];
  logic         [BEAT_COUNT_W-1:0] entry_beat       [WINDOW_BEATS];
  logic         [     UPPER_W-1:0] entry_upper_r    [WINDOW_BEATS];
  logic         [WINDOW_BEATS-1:0] entry_in_range_r;
  logic         [WINDOW_BEATS-1:0] entry_known_r;
  logic         [WINDOW_BEATS-1:0] entry_candidate;
  logic         [WINDOW_BEATS-1:0] evt_write;
  logic         [WINDOW_BEATS-1:0] rsp_write;
  logic         [       BANKS-1:0] evt_window;
  logic         [     ENTRY_W-1:0] evt_entry        [       BANKS];
  logic                            rsp_window;
  logic         [     ENTRY_W-1:0] rsp_entry;
  logic                            poll_ready;

  // Each entry keeps the upper bits of its beat, which step by one window
  // when the entry is consumed, so no adder sits in front of the read pick.
  // A packet ends with every entry out of range, so the range alone gates
  // the pick.
  for (genvar entry = 0; entry < WINDOW_BEATS; entry++) begin : g_entry_map
    assign entry_beat[entry] = {entry_upper_r[entry], ENTRY_W'(entry)};
    assign entry_candidate[entry] = entry_state_r[entry] == ENTRY_EMPTY &&
        entry_in_range_r[entry] && (entry_known_r[entry] || poll_ready);
  end

  // Events and responses that land in the window
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_evt_window
    assign evt_entry[bank] = i_evt[bank].beat[ENTRY_W-1:0];
    assign evt_window[bank] = i_active && i_evt_valid[bank] &&
        entry_beat[evt_entry[bank]] == BEAT_COUNT_W'(i_evt[bank].beat) &&
        entry_in_range_r[evt_entry[bank]] && entry_state_r[evt_entry[bank]] != ENTRY_VALID;
  end

  assign rsp_entry = i_rsp_beat[ENTRY_W-1:0];
  assign rsp_window = i_rsp_valid && i_active &&
      entry_beat[rsp_entry] == BEAT_COUNT_W'(i_rsp_beat) &&
      entry_state_r[rsp_entry] == ENTRY_REQUESTED;

  always_comb begin
    evt_write = '0;
    rsp_write = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (evt_window[bank]) evt_write[evt_entry[bank]] = 1'b1;
    end
    if (rsp_window) rsp_write[rsp_entry] = 1'b1;
  end

  assign o_head_valid  = entry_in_range_r[head_r] && entry_state_r[head_r] == ENTRY_VALID;
  assign o_head_poison = entry_poison_r[head_r];

  // ============================================================================
  // Known beats and poll back-off
  // ============================================================================

  // The known bits of the active context as it will hold them in the next
  // cycle. A starting context takes its events from its own match bits.
  logic [BEATS_PER_SLOT-1:0] known_nxt;
  logic [  WINDOW_BEATS-1:0] start_known;

  always_comb begin
    known_nxt   = i_known;
    start_known = i_start_known;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (i_evt_valid[bank]) known_nxt[i_evt[bank].beat] = 1'b1;
      if (i_start_evt_valid[bank] && int'(i_evt[bank].beat) < WINDOW_BEATS) begin
        start_known[i_evt[bank].beat[ENTRY_W-1:0]] = 1'b1;
      end
    end
    if (i_rsp_valid && i_rsp_final) known_nxt[i_rsp_beat] = 1'b1;
  end

  // Sends bound late, replays and resends read every beat without waiting
  // for an event, and back off after a read that was not final yet
  logic              poll_mode_r;
  logic [POLL_W-1:0] backoff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poll_mode_r <= 1'b0;
      backoff_r   <= '0;
    end else if (i_start) begin
      poll_mode_r <= i_start_late || is_retry(i_start_kind);
      backoff_r   <= '0;
    end else if (rsp_window && !i_rsp_final) begin
      backoff_r <= POLL_W'(POLL_DELAY);
    end else if (backoff_r != '0) begin
      backoff_r <= backoff_r - 1'b1;
    end
  end

  assign poll_ready = poll_mode_r && backoff_r == '0;

  // ============================================================================
  // Read pick
  // ============================================================================

  logic [WINDOW_BEATS-1:0] data_pick;
  logic [     ENTRY_W-1:0] data_entry;
  logic [     UPPER_W-1:0] data_upper;

  // Lowest beat of the window first, from the head and then past the wrap
  always_comb begin
    logic [WINDOW_BEATS-1:0] above;
    logic [WINDOW_BEATS-1:0] pool;

    for (int entry = 0; entry < WINDOW_BEATS; entry++) begin
      above[entry] = entry_candidate[entry] && ENTRY_W'(entry) >= head_r;
    end
    pool = (above != '0) ? above : entry_candidate;

    data_pick = '0;
    for (int entry = WINDOW_BEATS - 1; entry >= 0; entry--) begin
      if (pool[entry]) data_pick = WINDOW_BEATS'(1) << entry;
    end
  end

  always_comb begin
    data_entry = '0;
    data_upper = '0;
    for (int entry = 0; entry < WINDOW_BEATS; entry++) begin
      if (data_pick[entry]) begin
        data_entry = data_entry | ENTRY_W'(entry);
        data_upper = data_upper | entry_upper_r[entry];
      end
    end
  end

  assign o_rd_valid = |entry_candidate;
  assign o_rd_beat  = BEAT_IDX_W'({data_upper, data_entry});

  // ============================================================================
  // Entries
  // ============================================================================

  for (genvar entry = 0; entry < WINDOW_BEATS; entry++) begin : g_entry
    logic [       BANKS-1:0] evt_hit;
    logic                    evt_poison;
    logic                    issue;
    logic [BEAT_COUNT_W-1:0] next_beat;

    assign issue = i_issue && head_r == ENTRY_W'(entry);
    assign next_beat = {entry_upper_r[entry] + 1'b1, ENTRY_W'(entry)};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        entry_upper_r[entry]    <= '0;
        entry_in_range_r[entry] <= 1'b0;
      end else if (i_start) begin
        entry_upper_r[entry]    <= '0;
        entry_in_range_r[entry] <= BEAT_COUNT_W'(entry) < i_start_beats;
      end else if (issue) begin
        entry_upper_r[entry]    <= entry_upper_r[entry] + 1'b1;
        entry_in_range_r[entry] <= next_beat < i_beats;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) entry_known_r[entry] <= 1'b0;
      else if (i_start) entry_known_r[entry] <= start_known[entry];
      else if (issue) entry_known_r[entry] <= known_nxt[next_beat[BEAT_IDX_W-1:0]];
      else entry_known_r[entry] <= known_nxt[entry_beat[entry][BEAT_IDX_W-1:0]];
    end

    always_comb begin
      evt_poison = 1'b0;
      for (int bank = 0; bank < BANKS; bank++) begin
        evt_hit[bank] = evt_window[bank] && evt_entry[bank] == ENTRY_W'(entry);
        if (evt_hit[bank]) begin
          evt_poison = evt_poison | i_evt[bank].poison;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        entry_state_r[entry] <= ENTRY_EMPTY;
      end else if (i_start) begin
        entry_state_r[entry] <= ENTRY_EMPTY;
      end else if (evt_write[entry]) begin
        entry_state_r[entry] <= ENTRY_VALID;
      end else if (rsp_write[entry]) begin
        entry_state_r[entry] <= i_rsp_final ? ENTRY_VALID : ENTRY_EMPTY;
      end else if (issue) begin
        entry_state_r[entry] <= ENTRY_EMPTY;
      end else if (i_rd_take && data_pick[entry]) begin
        entry_state_r[entry] <= ENTRY_REQUESTED;
      end
    end

    always_ff @(posedge i_clk) begin
      if (evt_write[entry]) entry_poison_r[entry] <= evt_poison;
      else if (rsp_write[entry]) entry_poison_r[entry] <= i_rsp_poison;
    end
  end

  // ============================================================================
  // Beat data
  // ============================================================================

  // An entry's data are kept at the place given by its upper bits and the
  // bank of its beat, so every beat of a place comes from one bank and needs
  // no bank select. The data are one flop vector, because several banks
  // write in one cycle and a RAM could not take it.
  lanes_t [WINDOW_BEATS-1:0] place_data_r;

  assign o_head_data = place_data_r[head_place_r];

  for (genvar place = 0; place < WINDOW_BEATS; place++) begin : g_place
    localparam int PLACE_BANK = place % BANKS;
    localparam int PLACE_UPPER = place / BANKS;

    logic evt_place;
    logic rsp_place;
    logic rsp_take;

    // The event goes first
    assign evt_place = evt_window[PLACE_BANK] &&
        (evt_entry[PLACE_BANK] >> BANK_SEL_W) == ENTRY_W'(PLACE_UPPER);
    assign rsp_place = rsp_window && i_rsp_hit[PLACE_BANK] &&
        (rsp_entry >> BANK_SEL_W) == ENTRY_W'(PLACE_UPPER);
    assign rsp_take = rsp_place && !evt_place;

    inr_select_reg #(
        .SOURCES(2),
        .T      (lanes_t)
    ) u_place (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_select({evt_place, rsp_take}),
        .i_data  ({i_evt[PLACE_BANK].data, i_bank_rsp[PLACE_BANK].data}),
        .o_data  (place_data_r[place])
    );
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  if (WINDOW_BEATS != 2 ** ENTRY_W || WINDOW_BEATS < BANKS || WINDOW_BEATS > BEATS_PER_SLOT)
  begin : g_window_check
    $error("inr_egress_window: WINDOW_BEATS must be a power of two from BANKS to BEATS_PER_SLOT");
  end

`ifndef SYNTHESIS
  // Each bank must deliver only the beats that it holds, or a beat would
  // land at the place of another entry
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_check
    a_evt_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_window[bank] |-> bank_of(
        i_slot, i_evt[bank].beat
    ) == BANK_SEL_W'(bank));

    a_rsp_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rsp_window && i_rsp_hit[bank] |-> bank_of(
        i_slot, i_rsp_beat
    ) == BANK_SEL_W'(bank));
  end

  // The registered head, known bits and range stand in for the port's own
  // state, so they must agree with it in every cycle
  a_head_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r == ENTRY_W'(i_next));

  a_place_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active |-> head_place_r == (ENTRY_W'(head_r >> BANK_SEL_W << BANK_SEL_W) | ENTRY_W'(bank_of(
      i_slot, i_next
  ))));

  for (genvar entry = 0; entry < WINDOW_BEATS; entry++) begin : g_known_check
    a_known_follows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_active && entry_in_range_r[entry] |->
        entry_known_r[entry] == i_known[entry_beat[entry][BEAT_IDX_W-1:0]]);
  end

  a_range_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_in_range_r != '0 |-> i_active);

  a_window_events_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      evt_window
  ) == $countones(
      evt_write
  ));
`endif

endmodule
