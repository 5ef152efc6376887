// ==============================================================================
// inr_retx.sv : slot and group deadline wheels
// ==============================================================================

module inr_retx
  import inr_pkg::*;
  import inr_retx_pkg::*;
#(
    parameter int  SLOT_DEPTH    = SLOT_PERIOD,
    parameter int  GROUP_DEPTH   = GROUP_PERIOD,
    parameter type TIME_T        = time_t,
    parameter type SLOT_ENTRY_T  = slot_entry_t,
    parameter type GROUP_ENTRY_T = group_entry_t
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    output logic       o_init_done,
    input  TIME_T      i_timeout,
    input  TIME_T      i_retention,
    input  logic       i_arm_valid,
    input  timer_arm_t i_arm,
    output logic       o_timer_valid,
    input  logic       i_timer_ready,
    output timer_evt_t o_timer
);

  localparam int ABORT_TIMEOUTS_LOG2 = 2;
  localparam int CLOCK_W = $bits(TIME_T);

  // Each wheel compares deadlines against a clock running this far ahead of
  // the arming clock, which arms every deadline one period plus the event
  // latency early.
  localparam int SLOT_LEAD = SLOT_DEPTH + EVENT_LATENCY;
  localparam int GROUP_LEAD = GROUP_DEPTH + EVENT_LATENCY;

  localparam TIME_T DELAY_LIMIT = TIME_T'(MAX_DELAY >> (TIME_W - CLOCK_W));

  // ============================================================================
  // Clocks
  // ============================================================================

  TIME_T now_r;
  TIME_T slot_horizon_r;
  TIME_T group_horizon_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r           <= '0;
      slot_horizon_r  <= TIME_T'(SLOT_LEAD);
      group_horizon_r <= TIME_T'(GROUP_LEAD);
    end else begin
      now_r           <= now_r + 1'b1;
      slot_horizon_r  <= slot_horizon_r + 1'b1;
      group_horizon_r <= group_horizon_r + 1'b1;
    end
  end

  // ============================================================================
  // Delays by kind
  // ============================================================================

  // Delays of 2^31 cycles or more would read as past deadlines in the serial
  // compare, so they saturate just below that.
  function automatic TIME_T saturate(input TIME_T value);
    return value[CLOCK_W-1] ? DELAY_LIMIT : value;
  endfunction

  TIME_T retry_delay_r;
  TIME_T abort_delay_r;
  TIME_T retention_delay_r;

  always_ff @(posedge i_clk) begin
    retry_delay_r     <= saturate(i_timeout);
    retention_delay_r <= saturate(i_retention);
    if (|i_timeout[CLOCK_W-1-:ABORT_TIMEOUTS_LOG2]) abort_delay_r <= DELAY_LIMIT;
    else abort_delay_r <= saturate(i_timeout << ABORT_TIMEOUTS_LOG2);
  end

  // ============================================================================
  // Arm stage
  // ============================================================================

  logic         arm_valid_r;
  timer_arm_t   arm_r;
  TIME_T        arm_delay_r;
  TIME_T        arm_delay_nxt;
  TIME_T        arm_deadline;
  SLOT_ENTRY_T  slot_arm_entry;
  GROUP_ENTRY_T group_arm_entry;

  always_comb begin
    unique case (i_arm.kind)
      TIMER_RETRY:     arm_delay_nxt = retry_delay_r;
      TIMER_ABORT:     arm_delay_nxt = abort_delay_r;
      TIMER_RETENTION: arm_delay_nxt = retention_delay_r;
      TIMER_GROUP:     arm_delay_nxt = retention_delay_r;
      default:         arm_delay_nxt = retention_delay_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) arm_valid_r <= 1'b0;
    else arm_valid_r <= i_arm_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_arm_valid) begin
      arm_r       <= i_arm;
      arm_delay_r <= arm_delay_nxt;
    end
  end

  assign arm_deadline = now_r + arm_delay_r;

  always_comb begin
    slot_arm_entry.kind      = arm_r.kind;
    slot_arm_entry.deadline  = arm_deadline;
    slot_arm_entry.gen       = arm_r.gen;
    slot_arm_entry.group     = arm_r.group;
    slot_arm_entry.seq       = arm_r.seq;
    group_arm_entry.kind     = arm_r.kind;
    group_arm_entry.deadline = arm_deadline;
    group_arm_entry.seq      = arm_r.seq;
  end

  // ============================================================================
  // Wheels
  // ============================================================================

  logic         slot_fire_valid;
  slot_t        slot_fire_addr;
  logic         slot_grant;
  logic         group_fire_valid;
  group_t       group_fire_addr;
  logic         group_grant;

  // The deadline of a fired entry is not part of its event
  /* verilator lint_off UNUSEDSIGNAL */
  SLOT_ENTRY_T  slot_fire_entry;
  GROUP_ENTRY_T group_fire_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  inr_retx_wheel #(
      .DEPTH  (SLOT_DEPTH),
      .ENTRY_T(SLOT_ENTRY_T),
      .REARM  (1'b1),
      .REARMS (RETRY_DEADLINES),
      .TIME_T (TIME_T)
  ) u_slot_wheel (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_horizon    (slot_horizon_r),
      .i_rearm_delay(retry_delay_r),
      .i_arm_valid  (arm_valid_r && !arm_r.per_group),
      .i_arm_disarm (arm_r.disarm),
      .i_arm_addr   (arm_r.slot),
      .i_arm_entry  (slot_arm_entry),
      .o_fire_valid (slot_fire_valid),
      .o_fire_addr  (slot_fire_addr),
      .o_fire_entry (slot_fire_entry),
      .i_fire_grant (slot_grant)
  );

  // Group deadlines never re-arm, so their wheel has no re-arm RAM
  inr_retx_wheel #(
      .DEPTH  (GROUP_DEPTH),
      .ENTRY_T(GROUP_ENTRY_T),
      .REARM  (1'b0),
      .REARMS (RETRY_DEADLINES),
      .TIME_T (TIME_T)
  ) u_group_wheel (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_horizon    (group_horizon_r),
      .i_rearm_delay('0),
      .i_arm_valid  (arm_valid_r && arm_r.per_group),
      .i_arm_disarm (arm_r.disarm),
      .i_arm_addr   (arm_r.group),
      .i_arm_entry  (group_arm_entry),
      .o_fire_valid (group_fire_valid),
      .o_fire_addr  (group_fire_addr),
      .o_fire_entry (group_fire_entry),
      .i_fire_grant (group_grant)
  );

  // ============================================================================
  // Event output
  // ============================================================================

  logic       timer_valid_r;
  timer_evt_t timer_r;
  logic       output_free;
  logic       group_first_r;

  // Round robin between the wheels
  assign output_free = !timer_valid_r || i_timer_ready;
  assign slot_grant  = output_free && slot_fire_valid && !(group_fire_valid && group_first_r);
  assign group_grant = output_free && group_fire_valid && !(slot_fire_valid && !group_first_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_valid_r <= 1'b0;
      group_first_r <= 1'b0;
    end else begin
      if (slot_grant || group_grant) timer_valid_r <= 1'b1;
      else if (i_timer_ready) timer_valid_r <= 1'b0;
      if (slot_grant) group_first_r <= 1'b1;
      else if (group_grant) group_first_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_grant) begin
      timer_r.kind  <= slot_fire_entry.kind;
      timer_r.slot  <= slot_fire_addr;
      timer_r.gen   <= slot_fire_entry.gen;
      timer_r.group <= slot_fire_entry.group;
      timer_r.seq   <= slot_fire_entry.seq;
    end else if (group_grant) begin
      timer_r.kind  <= group_fire_entry.kind;
      timer_r.slot  <= '0;
      timer_r.gen   <= '0;
      timer_r.group <= group_fire_addr;
      timer_r.seq   <= group_fire_entry.seq;
    end
  end

  assign o_timer_valid = timer_valid_r;
  assign o_timer       = timer_r;

  // ============================================================================
  // Initialization
  // ============================================================================

  // Armed bits are flops under reset, so the deadline RAMs need no sweep
  logic init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) init_done_r <= 1'b0;
    else init_done_r <= 1'b1;
  end

  assign o_init_done = init_done_r;

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_timer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_timer_valid && !i_timer_ready |=> o_timer_valid && $stable(
      o_timer
  ));

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(slot_grant && group_grant));

  a_timeout_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout >= time_t'(MIN_TIMEOUT));

  a_retention_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retention >= time_t'(MIN_TIMEOUT));

  a_horizons :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_horizon_r == now_r + TIME_T'(SLOT_LEAD) &&
      group_horizon_r == now_r + TIME_T'(GROUP_LEAD));

  a_group_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arm_valid && i_arm.per_group |-> i_arm.kind == TIMER_GROUP);

  a_arm_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_arm_valid
  ) && (!i_arm_valid || !$isunknown(
      i_arm
  )));
`endif

endmodule
