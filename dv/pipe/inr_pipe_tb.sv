// ==============================================================================
// inr_pipe_tb.sv : event pipeline units joined as in the top level
// ==============================================================================

module inr_pipe_tb
  import inr_pkg::*;
  import inr_pipe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    output logic o_ctx_init_done,
    output logic o_slot_init_done,
    output logic o_track_init_done,

    // Ingress side
    input  logic      [PORTS-1:0] i_hdr_valid,
    output logic      [PORTS-1:0] o_hdr_ready,
    input  hdr_t      [PORTS-1:0] i_hdr,
    output logic      [PORTS-1:0] o_dec_valid,
    output decision_t [PORTS-1:0] o_dec,
    input  logic      [PORTS-1:0] i_delivered,
    input  logic      [PORTS-1:0] i_trunc_valid,
    output logic      [PORTS-1:0] o_trunc_ready,
    input  slot_evt_t [PORTS-1:0] i_trunc,

    // Banks
    input  logic       [BANKS-1:0] i_poison_valid,
    input  slot_evt_t  [BANKS-1:0] i_poison,
    output logic                   o_free_valid,
    output slot_free_t             o_free,

    // Egress
    output logic                                    o_send_valid,
    output send_req_t                               o_send,
    output logic                                    o_ctrl_valid,
    output ctrl_pkt_t                               o_ctrl,
    input  logic       [$clog2(CTRL_QUEUE_DEPTH):0] i_ctrl_free,
    input  logic                                    i_done_valid,
    output logic                                    o_done_ready,
    input  send_done_t                              i_done,

    // Timers, commands and faults
    output logic              o_arm_valid,
    output timer_arm_t        o_arm,
    input  logic              i_timer_valid,
    output logic              o_timer_ready,
    input  timer_evt_t        i_timer,
    input  logic              i_cmd_valid,
    output logic              o_cmd_ready,
    input  cmd_t              i_cmd,
    output logic              o_cmd_rsp_valid,
    output cmd_rsp_t          o_cmd_rsp,
    input  logic        [3:0] i_retries,
    output logic              o_fault_valid,
    output fault_t            o_fault,
    output pipe_count_t       o_count,

    // Internal handshakes, observed by the testbench
    output logic                   o_owned_evt_valid,
    output logic                   o_owned_evt_ready,
    output owned_evt_t             o_owned_evt,
    output logic                   o_release_grant,
    output logic                   o_check_grant,
    output group_t                 o_check_group,
    output logic                   o_done_grant,
    output logic                   o_owned_grant,
    output logic                   o_timer_grant,
    output logic                   o_cmd_grant,
    output logic       [PORTS-1:0] o_hdr_grant
);

  logic       pipe_ctx_valid;
  pipe_ctx_t  pipe_ctx;
  logic       pipe_slot_valid;
  pipe_slot_t pipe_slot;
  logic       ctx_wb_valid;
  ctx_wb_t    ctx_wb;
  logic       slot_op_valid;
  slot_op_t   slot_op;

  inr_ctx u_ctx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_init_done      (o_ctx_init_done),
      .i_hdr_valid      (i_hdr_valid),
      .o_hdr_ready      (o_hdr_ready),
      .i_hdr            (i_hdr),
      .i_done_valid     (i_done_valid),
      .o_done_ready     (o_done_ready),
      .i_done           (i_done),
      .i_owned_evt_valid(o_owned_evt_valid),
      .o_owned_evt_ready(o_owned_evt_ready),
      .i_owned_evt      (o_owned_evt),
      .i_timer_valid    (i_timer_valid),
      .o_timer_ready    (o_timer_ready),
      .i_timer          (i_timer),
      .i_cmd_valid      (i_cmd_valid),
      .o_cmd_ready      (o_cmd_ready),
      .i_cmd            (i_cmd),
      .i_ctrl_free      (i_ctrl_free),
      .o_pipe_valid     (pipe_ctx_valid),
      .o_pipe           (pipe_ctx),
      .i_wb_valid       (ctx_wb_valid),
      .i_wb             (ctx_wb)
  );

  inr_slot u_slot (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_init_done      (o_slot_init_done),
      .i_pipe_valid     (pipe_ctx_valid),
      .i_pipe           (pipe_ctx),
      .o_pipe_valid     (pipe_slot_valid),
      .o_pipe           (pipe_slot),
      .i_op_valid       (slot_op_valid),
      .i_op             (slot_op),
      .i_dec_valid      (o_dec_valid),
      .i_dec            (o_dec),
      .i_delivered      (i_delivered),
      .i_trunc_valid    (i_trunc_valid),
      .o_trunc_ready    (o_trunc_ready),
      .i_trunc          (i_trunc),
      .i_poison_valid   (i_poison_valid),
      .i_poison         (i_poison),
      .o_owned_evt_valid(o_owned_evt_valid),
      .i_owned_evt_ready(o_owned_evt_ready),
      .o_owned_evt      (o_owned_evt),
      .o_free_valid     (o_free_valid),
      .o_free           (o_free)
  );

  inr_track u_track (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (o_track_init_done),
      .i_pipe_valid   (pipe_slot_valid),
      .i_pipe         (pipe_slot),
      .o_wb_valid     (ctx_wb_valid),
      .o_wb           (ctx_wb),
      .o_op_valid     (slot_op_valid),
      .o_op           (slot_op),
      .o_dec_valid    (o_dec_valid),
      .o_dec          (o_dec),
      .o_send_valid   (o_send_valid),
      .o_send         (o_send),
      .o_ctrl_valid   (o_ctrl_valid),
      .o_ctrl         (o_ctrl),
      .i_ctrl_free    (i_ctrl_free),
      .o_arm_valid    (o_arm_valid),
      .o_arm          (o_arm),
      .o_fault_valid  (o_fault_valid),
      .o_fault        (o_fault),
      .o_cmd_rsp_valid(o_cmd_rsp_valid),
      .o_cmd_rsp      (o_cmd_rsp),
      .i_retries      (i_retries),
      .o_count        (o_count)
  );

  // Release and check events are internal to the context unit, and the other
  // sources are granted from its buffers
  assign o_release_grant = u_ctx.release_pop;
  assign o_check_grant   = u_ctx.check_pop;
  assign o_check_group   = u_ctx.check_group;
  assign o_done_grant    = u_ctx.take_done;
  assign o_owned_grant   = u_ctx.take_owned;
  assign o_timer_grant   = u_ctx.take_timer;
  assign o_cmd_grant     = u_ctx.take_cmd;
  assign o_hdr_grant     = u_ctx.hdr_take;

endmodule
