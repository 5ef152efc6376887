// ==============================================================================
// inr_retx_wheel.sv : deadline RAM visited one entry per cycle
// ==============================================================================

module inr_retx_wheel
  import inr_pkg::*;
#(
    parameter  int  DEPTH   = SLOTS,
    parameter  type ENTRY_T = logic,
    localparam int  ADDR_W  = $clog2(DEPTH),
    localparam int  ENTRY_W = $bits(ENTRY_T)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  time_t               i_horizon,
    input  time_t               i_rearm_delay,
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

  logic   [ DEPTH-1:0] armed_r;
  logic   [ DEPTH-1:0] armed_nxt;

  logic   [ADDR_W-1:0] visit_addr_r;
  logic   [ADDR_W-1:0] visit_addr_nxt;
  logic                read_valid_r;
  logic                read_valid_nxt;
  logic   [ADDR_W-1:0] read_addr_r;
  ENTRY_T              read_entry;
  time_t               read_slack;
  logic                check_valid_r;
  logic                check_valid_nxt;
  logic   [ADDR_W-1:0] check_addr_r;
  ENTRY_T              check_entry_r;
  logic                check_armed_r;
  logic                check_expired_r;

  logic                rearm_valid_r;
  logic                rearm_valid_nxt;
  logic   [ADDR_W-1:0] rearm_addr_r;
  ENTRY_T              rearm_entry_r;
  ENTRY_T              rearm_entry_nxt;

  logic                arm_write;
  logic                rearm_write;
  logic                rearm_cancel;
  logic                ram_write;
  logic   [ADDR_W-1:0] ram_write_addr;
  ENTRY_T              ram_write_entry;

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

  // A visit whose address is written while it is in flight, or has a re-arm
  // waiting for the RAM, holds stale data and is dropped. The entry is
  // checked again on the next turn.
  function automatic logic touched(input logic [ADDR_W-1:0] addr);
    return (i_arm_valid && i_arm_addr == addr) || (rearm_valid_r && rearm_addr_r == addr);
  endfunction

  assign visit_hit  = touched(visit_addr_r);
  assign read_hit   = touched(read_addr_r);
  assign check_hit  = touched(check_addr_r);

  // ============================================================================
  // Visit pipeline
  // ============================================================================

  // Read
  assign read_slack = i_horizon - read_entry.deadline;

  always_comb begin
    read_valid_nxt  = !rewind && !visit_hit;
    check_valid_nxt = read_valid_r && !rewind && !read_hit;
    visit_addr_nxt  = rewind ? check_addr_r : visit_addr_r + 1'b1;
  end

  // Fire
  assign check_due    = check_valid_r && check_armed_r && check_expired_r && !check_hit;
  assign check_rearm  = check_entry_r.kind == TIMER_RETRY;
  assign o_fire_valid = check_due && !(check_rearm && rearm_valid_r);
  assign o_fire_addr  = check_addr_r;
  assign o_fire_entry = check_entry_r;
  assign fired        = o_fire_valid && i_fire_grant;

  // An expired entry that cannot fire now is read again, so the wheel waits
  // on it instead of leaving it for the next turn.
  assign rewind       = check_due && !fired;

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
    check_addr_r    <= read_addr_r;
    check_entry_r   <= read_entry;
    check_armed_r   <= armed_r[read_addr_r];
    check_expired_r <= !read_slack[TIME_W-1];
  end

  // ============================================================================
  // Armed bits
  // ============================================================================

  // Armed bits live in flops so that a fire disarms its entry without the RAM
  // write port, which arms always own.
  always_comb begin
    armed_nxt = armed_r;
    if (fired && !check_rearm) armed_nxt[check_addr_r] = 1'b0;
    if (i_arm_valid) armed_nxt[i_arm_addr] = !i_arm_disarm;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) armed_r <= '0;
    else armed_r <= armed_nxt;
  end

  // ============================================================================
  // Re-arm from the previous deadline
  // ============================================================================

  always_comb begin
    rearm_entry_nxt          = check_entry_r;
    rearm_entry_nxt.deadline = check_entry_r.deadline + i_rearm_delay;
  end

  assign arm_write    = i_arm_valid && !i_arm_disarm;
  assign rearm_cancel = rearm_valid_r && i_arm_valid && i_arm_addr == rearm_addr_r;
  assign rearm_write  = rearm_valid_r && !arm_write && !rearm_cancel;

  always_comb begin
    rearm_valid_nxt = rearm_valid_r;
    if (rearm_write || rearm_cancel) rearm_valid_nxt = 1'b0;
    if (fired && check_rearm) rearm_valid_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rearm_valid_r <= 1'b0;
    else rearm_valid_r <= rearm_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (fired && check_rearm) begin
      rearm_addr_r  <= check_addr_r;
      rearm_entry_r <= rearm_entry_nxt;
    end
  end

  // ============================================================================
  // Deadline RAM
  // ============================================================================

  assign ram_write       = arm_write || rearm_write;
  assign ram_write_addr  = arm_write ? i_arm_addr : rearm_addr_r;
  assign ram_write_entry = arm_write ? i_arm_entry : rearm_entry_r;

  inr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rd_en  (1'b1),
      .i_rd_addr(visit_addr_r),
      .o_rd_data(read_entry),
      .i_wr_en  (ram_write),
      .i_wr_addr(ram_write_addr),
      .i_wr_data(ram_write_entry)
  );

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

  a_rearm_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fired && check_rearm |-> !rearm_valid_r);

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_arm_valid, o_fire_valid, i_fire_grant, rewind}
  ));
`endif

endmodule
