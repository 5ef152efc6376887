// ==============================================================================
// inr_retx_wheel.sv : deadline RAM visited one entry per cycle
// ==============================================================================

module inr_retx_wheel
  import inr_pkg::*;
#(
    parameter  int  DEPTH   = SLOTS,
    parameter  type ENTRY_T = logic,
    parameter  bit  REARM   = 1'b1,
    parameter  int  REARMS  = 3,
    parameter  type TIME_T  = time_t,
    localparam int  ADDR_W  = $clog2(DEPTH),
    localparam int  ENTRY_W = $bits(ENTRY_T)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  TIME_T               i_horizon,
    input  TIME_T               i_rearm_delay,
    input  logic                i_arm_valid,
    input  logic                i_arm_disarm,
    input  logic   [ADDR_W-1:0] i_arm_addr,
    input  ENTRY_T              i_arm_entry,
    output logic                o_fire_valid,
    output logic   [ADDR_W-1:0] o_fire_addr,
    output ENTRY_T              o_fire_entry,
    input  logic                i_fire_grant
);

  // ============================================================================
  // Declarations
  // ============================================================================

  localparam int ROUND_W = $clog2(REARMS + 1);
  localparam int CLOCK_W = $bits(TIME_T);

  typedef logic [ROUND_W-1:0] round_t;

  logic   [ DEPTH-1:0] armed_r;
  logic   [ DEPTH-1:0] armed_nxt;
  logic   [ DEPTH-1:0] rearmed_r;
  logic   [ DEPTH-1:0] rearmed_nxt;

  logic   [ADDR_W-1:0] visit_addr_r;
  logic   [ADDR_W-1:0] visit_addr_nxt;
  logic                read_valid_r;
  logic                read_valid_nxt;
  logic   [ADDR_W-1:0] read_addr_r;
  logic                read_rearmed_r;
  ENTRY_T              read_stored;
  TIME_T               read_rearm_deadline;
  ENTRY_T              read_entry;
  TIME_T               read_slack;
  logic                check_valid_r;
  logic                check_valid_nxt;
  logic   [ADDR_W-1:0] check_addr_r;
  ENTRY_T              check_entry_r;
  logic                check_armed_r;
  logic                check_expired_r;

  logic                rearm_valid_r;
  logic                rearm_valid_nxt;
  logic   [ADDR_W-1:0] rearm_addr_r;
  round_t              read_rearm_round;
  round_t              read_round;
  round_t              check_round_r;
  logic                check_last_r;

  // Without REARM the re-arm deadline has no RAM to go to
  /* verilator lint_off UNUSEDSIGNAL */
  TIME_T               rearm_deadline_r;
  round_t              rearm_round_r;
  /* verilator lint_on UNUSEDSIGNAL */
  TIME_T               rearm_deadline_nxt;

  logic                arm_write;
  logic                visit_collide;
  logic                visit_hit;
  logic                read_hit;
  logic                check_hit;
  logic                check_due;
  logic                check_rearm;
  logic                fired;
  logic                rewind;

  // ============================================================================
  // Entry changes seen by visits in flight
  // ============================================================================

  // A visit whose address is armed or re-armed while it is in flight holds
  // stale data and is dropped. The entry is checked again on the next turn.
  function automatic logic touched(input logic [ADDR_W-1:0] addr);
    return (i_arm_valid && i_arm_addr == addr) || (rearm_valid_r && rearm_addr_r == addr);
  endfunction

  assign visit_hit = touched(visit_addr_r);
  assign read_hit  = touched(read_addr_r);
  assign check_hit = touched(check_addr_r);

  // ============================================================================
  // Visit pipeline
  // ============================================================================

  // Read
  always_comb begin
    read_entry = read_stored;
    read_round = '0;
    if (read_rearmed_r) begin
      read_entry.deadline = read_rearm_deadline;
      read_round          = read_rearm_round;
    end
  end

  assign read_slack = i_horizon - read_entry.deadline;

  always_comb begin
    read_valid_nxt  = !rewind && !visit_hit;
    check_valid_nxt = read_valid_r && !rewind && !read_hit;
    visit_addr_nxt  = rewind ? check_addr_r : visit_addr_r + 1'b1;
  end

  // Fire
  assign check_due    = check_valid_r && check_armed_r && check_expired_r && !check_hit;
  assign check_rearm  = REARM && check_entry_r.kind == TIMER_RETRY && !check_last_r;
  assign o_fire_valid = check_due;
  assign o_fire_addr  = check_addr_r;

  // The retry chain ends in the abort deadline, one timeout after the last
  // retry, so its final round fires as an abort and is not re-armed.
  always_comb begin
    o_fire_entry = check_entry_r;
    if (REARM && check_entry_r.kind == TIMER_RETRY && check_last_r) begin
      o_fire_entry.kind = TIMER_ABORT;
    end
  end
  assign fired  = o_fire_valid && i_fire_grant;

  // An expired entry that cannot fire now is read again, so the wheel waits
  // on it instead of leaving it for the next turn.
  assign rewind = check_due && !fired;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_addr_r  <= '0;
      read_valid_r  <= 1'b0;
      check_valid_r <= 1'b0;
    end else begin
      visit_addr_r  <= visit_addr_nxt;
      read_valid_r  <= read_valid_nxt;
      check_valid_r <= check_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    read_addr_r     <= visit_addr_r;
    read_rearmed_r  <= rearmed_r[visit_addr_r];
    check_addr_r    <= read_addr_r;
    check_entry_r   <= read_entry;
    check_armed_r   <= armed_r[read_addr_r];
    check_expired_r <= !read_slack[CLOCK_W-1];
    check_round_r   <= read_round;
    check_last_r    <= read_round == round_t'(REARMS);
  end

  // ============================================================================
  // Armed and re-armed bits
  // ============================================================================

  // Armed bits live in flops so that a fire disarms its entry without the
  // entry RAM write port, which belongs to the arms. A re-armed bit selects
  // the deadline from the re-arm RAM, so a retry never waits for that port.
  always_comb begin
    armed_nxt   = armed_r;
    rearmed_nxt = rearmed_r;
    if (fired && !check_rearm) armed_nxt[check_addr_r] = 1'b0;
    if (rearm_valid_r) rearmed_nxt[rearm_addr_r] = 1'b1;
    if (i_arm_valid) begin
      armed_nxt[i_arm_addr]   = !i_arm_disarm;
      rearmed_nxt[i_arm_addr] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r   <= '0;
      rearmed_r <= '0;
    end else begin
      armed_r   <= armed_nxt;
      rearmed_r <= rearmed_nxt;
    end
  end

  // ============================================================================
  // Re-arm from the previous deadline
  // ============================================================================

  assign rearm_valid_nxt    = fired && check_rearm;
  assign rearm_deadline_nxt = check_entry_r.deadline + i_rearm_delay;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rearm_valid_r <= 1'b0;
    else rearm_valid_r <= rearm_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (rearm_valid_nxt) begin
      rearm_addr_r     <= check_addr_r;
      rearm_deadline_r <= rearm_deadline_nxt;
      rearm_round_r    <= check_round_r + 1'b1;
    end
  end

  // ============================================================================
  // Entry and re-arm RAMs
  // ============================================================================

  assign arm_write = i_arm_valid && !i_arm_disarm;

  // An arm of the visited row reads undefined data from the entry RAM, and
  // the visit is dropped as touched. A re-arm always trails the visit by
  // three entries, so it never meets a read of its row.
  assign visit_collide = arm_write && i_arm_addr == visit_addr_r;

  inr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rd_en  (1'b1),
      .i_rd_addr(visit_addr_r),
      .o_rd_data(read_stored),
      .i_wr_en  (arm_write),
      .i_wr_addr(i_arm_addr),
      .i_wr_data(i_arm_entry)
  );

  // A re-arm that meets an arm of its entry still writes, because the cleared
  // re-armed bit hides it.
  if (REARM) begin : g_rearm_ram
    inr_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(ROUND_W + CLOCK_W)
    ) u_rearm_ram (
        .i_clk    (i_clk),
        .i_rd_en  (1'b1),
        .i_rd_addr(visit_addr_r),
        .o_rd_data({read_rearm_round, read_rearm_deadline}),
        .i_wr_en  (rearm_valid_r),
        .i_wr_addr(rearm_addr_r),
        .i_wr_data({rearm_round_r, rearm_deadline_r})
    );
  end else begin : g_no_rearm_ram
    assign read_rearm_round    = '0;
    assign read_rearm_deadline = '0;
  end

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_fire_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fire_valid |-> armed_r[check_addr_r]);

  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fire_grant |-> o_fire_valid);

  a_rearm_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rearm_valid_r |-> armed_r[rearm_addr_r]);

  a_rearm_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rearm_valid_r && !(i_arm_valid && i_arm_addr == rearm_addr_r) |=> rearmed_r[$past(
      rearm_addr_r
  )]);

  // A due entry that is not taken is read again, so a busy pipeline delays
  // its event but never loses it
  a_due_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rewind |=> visit_addr_r == $past(
      check_addr_r
  ) && !read_valid_r && !check_valid_r);

  a_collided_visit_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) visit_collide |=> !read_valid_r);

  a_rearm_clear_of_visit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rearm_valid_r |-> rearm_addr_r != visit_addr_r);

  c_visit_collide :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) visit_collide);

  a_last_not_rearmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fired && check_last_r |-> !rearm_valid_nxt);

  if (!REARM) begin : g_no_rearm_check
    a_never_rearmed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rearmed_r == '0);
  end

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_arm_valid, o_fire_valid, i_fire_grant, rewind, rearm_valid_r}
  ));
`endif

endmodule
