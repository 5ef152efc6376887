// ==============================================================================
// inr_egress_port.sv : formal model of a port around its two contexts
// ==============================================================================

// Proofs of the egress read this model in place of the port. The two send
// contexts are the real ones. The data path is left out, and the port's
// choices of when to activate, finish and transfer a send, to read a beat and
// to return a response are free within the rules that the real port keeps:
// one active packet at a time, finish only the active context, a transfer
// only for a draining one and responses only for reads issued. Any waiting
// context may be activated, which includes a root multicast that still
// misses beats, so the model allows more orders than the port.
module inr_egress_port
  import inr_pkg::*;
  import inr_egress_pkg::*;
#(
    parameter int WINDOW_BEATS = 8,
    parameter int POLL_DELAY   = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [PORT_W-1:0] i_port_id,

    // Binding
    input  logic      [  CTX_PER_PORT-1:0] i_bind_valid,
    input  send_req_t                      i_bind_req,
    input  logic                           i_bind_late,
    input  logic      [BEATS_PER_SLOT-1:0] i_bind_known,
    input  flags_t                         i_bind_flags,
    input  logic      [  CTX_PER_PORT-1:0] i_crc_valid,
    input  logic      [         CRC_W-1:0] i_crc,
    output logic      [  CTX_PER_PORT-1:0] o_ctx_free,
    output logic      [  CTX_PER_PORT-1:0] o_ctx_busy,
    output logic      [  CTX_PER_PORT-1:0] o_ctx_open,
    output slot_t     [  CTX_PER_PORT-1:0] o_ctx_slot,
    output gen_t      [  CTX_PER_PORT-1:0] o_ctx_gen,
    output logic      [  CTX_PER_PORT-1:0] o_ctx_stale,

    // Matched final-beat events
    input logic       [BANKS-1:0]                   i_evt_valid,
    input final_evt_t [BANKS-1:0]                   i_evt,
    input logic       [BANKS-1:0][CTX_PER_PORT-1:0] i_evt_match,

    // Read-back
    output logic                    o_rd_valid,
    output rdreq_t                  o_rd,
    output logic   [BANK_SEL_W-1:0] o_rd_bank,
    input  logic                    i_rd_grant,
    input  logic   [     BANKS-1:0] i_rsp_valid,
    input  rdrsp_t [     BANKS-1:0] i_rsp,

    // Control packets
    input  logic       i_ctrl_valid,
    input  ctrl_beat_t i_ctrl,
    output logic       o_ctrl_want,
    input  logic       i_ctrl_grant,

    // Send-done
    output logic       [CTX_PER_PORT-1:0] o_done_req,
    output send_done_t [CTX_PER_PORT-1:0] o_done,
    input  logic       [CTX_PER_PORT-1:0] i_done_ack,

    // AXI4-Stream
    output logic                     o_tvalid,
    input  logic                     i_tready,
    output logic [  AXIS_DATA_W-1:0] o_tdata,
    output logic [  AXIS_KEEP_W-1:0] o_tkeep,
    output logic                     o_tlast,
    output logic [EGRESS_USER_W-1:0] o_tuser
);

  localparam int READS = WINDOW_BEATS;
  localparam int READ_W = $clog2(READS + 1);

  // ============================================================================
  // Free choices
  // ============================================================================

  typedef struct packed {
    logic                               activate;
    logic [CTX_SEL_W-1:0]               activate_sel;
    logic                               finish;
    logic                               poisoned;
    logic                               sent;
    logic [CTX_SEL_W-1:0]               sent_sel;
    logic [CTX_PER_PORT-1:0]            issue;
    logic [CTX_PER_PORT-1:0]            rsp;
    logic [CTX_PER_PORT-1:0][BANKS-1:0] evt;
    beat_idx_t [BANKS-1:0]              evt_beat;
    flags_t [BANKS-1:0]                 evt_flags;
    beat_idx_t                          rsp_beat;
    logic                               rsp_final;
    logic                               rsp_stored;
    flags_t                             rsp_flags;
    logic [CTX_PER_PORT-1:0]            probe_grant;
  } choice_t;

  choice_t                            choice;
  logic    [BANKS*$bits(rdrsp_t)-1:0] free_bits;

  // The harness leaves the response bus free in every cycle, and the model
  // has no other use for it, so each port takes its choices from the data
  // of its own bank's response. Undriven signals would not do, because the
  // reader folds them to constants.
  assign free_bits = i_rsp;
  assign choice = choice_t'(free_bits[i_port_id*$bits(rdrsp_t)+:$bits(choice_t)]);

  // ============================================================================
  // Contexts
  // ============================================================================

  ctx_state_e                    ctx_state    [CTX_PER_PORT];
  send_req_t                     ctx_req      [CTX_PER_PORT];
  logic       [CTX_PER_PORT-1:0] activate;
  logic       [CTX_PER_PORT-1:0] finish;
  logic       [CTX_PER_PORT-1:0] sent;
  logic       [CTX_PER_PORT-1:0] rd_issue;
  logic       [CTX_PER_PORT-1:0] rsp_valid;
  logic                          active_r;
  logic       [   CTX_SEL_W-1:0] active_sel_r;

  for (genvar sel = 0; sel < CTX_PER_PORT; sel++) begin : g_ctx
    logic [READ_W-1:0] reads_r;
    logic              collecting;

    // A resend takes no events, as in the port
    assign collecting = (ctx_state[sel] == CTX_WAIT || ctx_state[sel] == CTX_ACTIVE) &&
        ctx_req[sel].kind != SEND_RESEND;

    // Reads are issued while the send waits or is active and answered later,
    // possibly after the send is done
    assign rd_issue[sel] = choice.issue[sel] && int'(reads_r) < READS &&
        (ctx_state[sel] == CTX_WAIT || ctx_state[sel] == CTX_ACTIVE);
    assign rsp_valid[sel] = choice.rsp[sel] && reads_r != '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) reads_r <= '0;
      else reads_r <= reads_r + READ_W'(rd_issue[sel]) - READ_W'(rsp_valid[sel]);
    end

    inr_egress_ctx #(
        .POLL_DELAY(POLL_DELAY)
    ) u_ctx (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_bind_valid     (i_bind_valid[sel]),
        .i_bind_req       (i_bind_req),
        .i_bind_late      (i_bind_late),
        .i_bind_known     (i_bind_known),
        .i_bind_flags     (i_bind_flags),
        .i_crc_valid      (i_crc_valid[sel]),
        .i_crc            (i_crc),
        .i_evt_valid      (collecting ? choice.evt[sel] : '0),
        .i_evt_beat       (choice.evt_beat),
        .i_evt_flags      (choice.evt_flags),
        .i_rsp_valid      (rsp_valid[sel]),
        .i_rsp_beat       (choice.rsp_beat),
        .i_rsp_final      (choice.rsp_final),
        .i_rsp_stored     (choice.rsp_stored),
        .i_rsp_flags      (choice.rsp_flags),
        .i_rd_issue       (rd_issue[sel]),
        .i_probe_grant    (choice.probe_grant[sel] && rd_issue[sel]),
        .o_probe_valid    (),
        .o_probe_beat     (),
        .i_activate       (activate[sel]),
        .i_finish         (finish[sel]),
        .i_finish_poisoned(choice.poisoned),
        .i_sent           (sent[sel]),
        .i_done_ack       (i_done_ack[sel]),
        .o_state          (ctx_state[sel]),
        .o_free           (o_ctx_free[sel]),
        .o_eligible       (),
        .o_req            (ctx_req[sel]),
        .o_late           (),
        .o_crc            (),
        .o_beats          (),
        .o_flush          (),
        .o_known          (),
        .o_flags          (),
        .o_stale          (o_ctx_stale[sel]),
        .o_done           (o_done[sel])
    );

    assign o_ctx_busy[sel] = ctx_state[sel] != CTX_IDLE;
    assign o_ctx_open[sel] = collecting;
    assign o_ctx_slot[sel] = ctx_req[sel].slot;
    assign o_ctx_gen[sel]  = ctx_req[sel].gen;
    assign o_done_req[sel] = ctx_state[sel] == CTX_FINISH;
  end

  // ============================================================================
  // Sequencing
  // ============================================================================

  always_comb begin
    activate = '0;
    finish   = '0;
    sent     = '0;
    if (!active_r && choice.activate && ctx_state[choice.activate_sel] == CTX_WAIT)
      activate[choice.activate_sel] = 1'b1;
    if (active_r && choice.finish) finish[active_sel_r] = 1'b1;
    if (choice.sent && ctx_state[choice.sent_sel] == CTX_DRAIN) sent[choice.sent_sel] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      active_sel_r <= '0;
    end else if (|activate) begin
      active_r     <= 1'b1;
      active_sel_r <= choice.activate_sel;
    end else if (|finish) begin
      active_r <= 1'b0;
    end
  end

  // ============================================================================
  // Left out
  // ============================================================================

  assign o_rd_valid  = 1'b0;
  assign o_rd        = '0;
  assign o_rd_bank   = '0;
  assign o_ctrl_want = 1'b0;
  assign o_tvalid    = 1'b0;
  assign o_tdata     = '0;
  assign o_tkeep     = '0;
  assign o_tlast     = 1'b0;
  assign o_tuser     = '0;

endmodule
