// ==============================================================================
// inr_retx_formal.sv : formal harness of the deadline wheels
// ==============================================================================

module inr_retx_formal
  import inr_pkg::*;
  import inr_retx_pkg::*;
#(
    parameter  int SLOT_DEPTH  = 4,
    parameter  int GROUP_DEPTH = 2,
    parameter  int CLOCK_W     = 7,
    parameter  int FLOOR       = 8,
    parameter  int STALLS      = 0,
    parameter  int BUSY_COST   = 3,
    parameter  int BUSY_LIMIT  = 15,
    parameter  int WATCH_GROUP = -1,
    parameter  int WATCH_SLOT  = -1,
    localparam int WATCH_W     = $clog2(SLOT_DEPTH > GROUP_DEPTH ? SLOT_DEPTH : GROUP_DEPTH),
    localparam int UNTIL_W     = CLOCK_W + 3,
    localparam int STALL_W     = $clog2(STALLS + 1) + 1,
    localparam int BUSY_W      = $clog2(BUSY_LIMIT + 1)
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_arm_valid,
    input timer_arm_t i_arm,
    input logic       i_timer_ready
);

  // ============================================================================
  // Small clock and entries
  // ============================================================================

  typedef logic [CLOCK_W-1:0] clock_t;
  typedef logic [UNTIL_W-1:0] stamp_t;
  typedef logic signed [UNTIL_W-1:0] until_t;

  // The proof follows no event fields beyond kind and address, so the other
  // fields of an entry keep one bit each
  typedef struct packed {
    timer_kind_e kind;
    clock_t      deadline;
    logic        gen;
    logic        group;
    logic        seq;
  } slot_entry_t;

  typedef struct packed {
    timer_kind_e kind;
    clock_t      deadline;
    logic        seq;
  } group_entry_t;

  localparam until_t LIMIT = until_t'((1 << (CLOCK_W - 1)) - 1);

  // ============================================================================
  // Unit
  // ============================================================================

  clock_t     timeout_r;
  clock_t     retention_r;
  logic       o_init_done;
  logic       o_timer_valid;
  timer_evt_t o_timer;

  inr_retx #(
      .SLOT_DEPTH   (SLOT_DEPTH),
      .GROUP_DEPTH  (GROUP_DEPTH),
      .TIME_T       (clock_t),
      .SLOT_ENTRY_T (slot_entry_t),
      .GROUP_ENTRY_T(group_entry_t)
  ) u_retx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (o_init_done),
      .i_timeout    (timeout_r),
      .i_retention  (retention_r),
      .i_arm_valid  (i_arm_valid),
      .i_arm        (i_arm),
      .o_timer_valid(o_timer_valid),
      .i_timer_ready(i_timer_ready),
      .o_timer      (o_timer)
  );

  // ============================================================================
  // Free constants
  // ============================================================================

  // Registers without an initial value start free and hold it, so each run
  // has its own TIMEOUT, RETENTION and, unless a task names one, watched
  // entry. Register writes during a run are left to simulation.
  logic               watch_group_r;
  logic [WATCH_W-1:0] watch_address_r;

  always_ff @(posedge i_clk) begin
    timeout_r   <= timeout_r;
    retention_r <= retention_r;
  end

  if (WATCH_GROUP >= 0) begin : g_watch_group
    assign watch_group_r   = 1'b1;
    assign watch_address_r = WATCH_W'(WATCH_GROUP);
  end else if (WATCH_SLOT >= 0) begin : g_watch_slot
    assign watch_group_r   = 1'b0;
    assign watch_address_r = WATCH_W'(WATCH_SLOT);
  end else begin : g_watch_free
    always_ff @(posedge i_clk) begin
      watch_group_r   <= watch_group_r;
      watch_address_r <= watch_address_r;
    end
  end

  // ============================================================================
  // Input rules
  // ============================================================================

  logic [STALL_W-1:0] stall_r;

  inr_formal_reset u_reset (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_started (),
      .o_in_reset()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_timer_valid || i_timer_ready) stall_r <= '0;
    else stall_r <= stall_r + 1'b1;
  end

  // The register file keeps both values at or above the lower limit and
  // RETENTION at or above four times TIMEOUT. The limit is scaled with the
  // wheels. Like 1,024 against a lead of 514, it exceeds the lead of the slot
  // wheel by at least the two cycles that an arm takes to reach the RAM.
  m_timeout_floor :
  assume property (@(posedge i_clk) timeout_r >= clock_t'(FLOOR));
  m_retention_floor :
  assume property (@(posedge i_clk) retention_r >= clock_t'(FLOOR));
  m_retention_rule :
  assume property (@(posedge i_clk) (CLOCK_W + 2)'(retention_r) >= (CLOCK_W + 2)'(timeout_r) << 2);

  m_watch_range :
  assume property (@(posedge i_clk)
      int'(watch_address_r) < (watch_group_r ? GROUP_DEPTH : SLOT_DEPTH));

  // At full size every slot and group number names an entry. Slot arms come
  // from the track unit with a retry, abort or retention kind, and group
  // arms always have the group kind.
  m_arm_range :
  assume property (@(posedge i_clk)
      !i_arm_valid || (i_arm.per_group ? i_arm.group < group_t'(GROUP_DEPTH)
                                       : i_arm.slot < slot_t'(SLOT_DEPTH)));
  m_arm_kind :
  assume property (@(posedge i_clk)
      !i_arm_valid || (i_arm.per_group ? i_arm.kind == TIMER_GROUP
                                       : i_arm.kind inside {TIMER_RETRY, TIMER_ABORT, TIMER_RETENTION}));

  // The event pipeline takes a held timer event within STALLS cycles
  m_ready :
  assume property (@(posedge i_clk)
      !i_rst_n || !o_timer_valid || i_timer_ready || stall_r < STALL_W'(STALLS));

  // ============================================================================
  // Reference deadline of the watched entry
  // ============================================================================

  function automatic until_t delay_of(input timer_kind_e kind);
    until_t value;
    unique case (kind)
      TIMER_RETRY: value = until_t'(timeout_r);
      TIMER_ABORT: value = until_t'(timeout_r) <<< 2;
      default:     value = until_t'(retention_r);
    endcase
    return value > LIMIT ? LIMIT : value;
  endfunction

  logic                     watch_arm;
  logic                     pending_r;
  logic                     pending_disarm_r;
  timer_kind_e              pending_kind_r;
  until_t                   pending_delay_r;

  logic                     live_r;
  timer_kind_e              kind_r;
  logic        [       1:0] round_r;
  stamp_t                   clock_r;
  stamp_t                   deadline_r;
  until_t                   until_r;
  logic        [BUSY_W-1:0] busy_r;
  until_t                   period;
  until_t                   allowance;

  logic                     held_r;
  logic                     issued;
  logic                     watch_event;

  assign watch_arm = i_arm_valid && i_arm.per_group == watch_group_r
      && (watch_group_r ? i_arm.group == group_t'(watch_address_r)
                        : i_arm.slot == slot_t'(watch_address_r));

  // The reference clock is wider than the unit's, so that its differences
  // never wrap. A deadline is kept one cycle late, because an arm counts
  // from the cycle after its handshake.
  assign until_r = until_t'(deadline_r - clock_r) - until_t'(1);

  assign period = watch_group_r ? until_t'(GROUP_DEPTH) : until_t'(SLOT_DEPTH);

  // Every cycle with an event shown after the deadline's earliest point may
  // hold the wheel back by one rewind. The count saturates, which only
  // shortens the allowance.
  assign allowance = until_t'(BUSY_COST) * until_t'(busy_r);

  // An event counts once, in the first cycle it is shown
  assign issued = o_timer_valid && !held_r;
  assign watch_event = issued && (watch_group_r
      ? o_timer.kind == TIMER_GROUP && o_timer.group == group_t'(watch_address_r)
      : o_timer.kind != TIMER_GROUP && o_timer.slot == slot_t'(watch_address_r));

  // An arm replaces the deadline from the second cycle on. An event shown in
  // the cycle after the arm still belongs to the deadline it replaces.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clock_r   <= '0;
      pending_r <= 1'b0;
      live_r    <= 1'b0;
      held_r    <= 1'b0;
    end else begin
      clock_r   <= clock_r + 1'b1;
      pending_r <= watch_arm;
      held_r    <= o_timer_valid && !i_timer_ready;
      if (o_timer_valid && until_r <= period + until_t'(EVENT_LATENCY) && busy_r != BUSY_W'(BUSY_LIMIT)) begin
        busy_r <= busy_r + 1'b1;
      end

      // Retry rounds re-arm one timeout on, and the fourth fires as an abort
      if (watch_event && live_r) begin
        if (kind_r == TIMER_RETRY) begin
          round_r <= round_r + 1'b1;
          deadline_r <= deadline_r + stamp_t'(delay_of(TIMER_RETRY));
          if (round_r == 2'd2) kind_r <= TIMER_ABORT;
        end else begin
          live_r <= 1'b0;
        end
      end

      if (pending_r) begin
        live_r <= !pending_disarm_r;
        kind_r <= pending_kind_r;
        round_r <= '0;
        deadline_r <= clock_r + stamp_t'(pending_delay_r);
        busy_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (watch_arm) begin
      pending_disarm_r <= i_arm.disarm;
      pending_kind_r   <= i_arm.kind;
      pending_delay_r  <= delay_of(i_arm.kind);
    end
  end

  // ============================================================================
  // Properties
  // ============================================================================

  a_no_stray :
  assert property (@(posedge i_clk) !i_rst_n || !watch_event || live_r);
  a_kind :
  assert property (@(posedge i_clk) !i_rst_n || !watch_event || !live_r || o_timer.kind == kind_r);
  a_not_early :
  assert property (@(posedge i_clk) !i_rst_n || !watch_event || !live_r || until_r <= period);
  a_not_late :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || until_r >= -allowance);

  // Reached events: a fire, a late fire, the abort that ends a retry chain,
  // and the event of a deadline shown in the cycle after its replacing arm
  c_fired :
  cover property (@(posedge i_clk) i_rst_n && watch_event && live_r);
  c_late :
  cover property (@(posedge i_clk) i_rst_n && watch_event && live_r && until_r < 0);
  c_chain_abort :
  cover property (@(posedge i_clk)
      i_rst_n && watch_event && live_r && kind_r == TIMER_ABORT && round_r == 2'd3);
  c_replaced :
  cover property (@(posedge i_clk) i_rst_n && watch_event && live_r && pending_r);

endmodule
