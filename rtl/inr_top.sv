// ==============================================================================
// inr_top.sv : Coonoor-INR in-network reduction engine
// ==============================================================================

module inr_top
  import inr_pkg::*;
  import inr_pipe_pkg::*;
#(
    parameter int SLOT_COUNT   = SLOTS,
    parameter int WINDOW_BEATS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ingress slice 0
    input  logic                   i_rx0_tvalid,
    output logic                   o_rx0_tready,
    input  logic [AXIS_DATA_W-1:0] i_rx0_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_rx0_tkeep,
    input  logic                   i_rx0_tlast,

    // Ingress slice 1
    input  logic                   i_rx1_tvalid,
    output logic                   o_rx1_tready,
    input  logic [AXIS_DATA_W-1:0] i_rx1_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_rx1_tkeep,
    input  logic                   i_rx1_tlast,

    // Ingress slice 2
    input  logic                   i_rx2_tvalid,
    output logic                   o_rx2_tready,
    input  logic [AXIS_DATA_W-1:0] i_rx2_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_rx2_tkeep,
    input  logic                   i_rx2_tlast,

    // Ingress slice 3
    input  logic                   i_rx3_tvalid,
    output logic                   o_rx3_tready,
    input  logic [AXIS_DATA_W-1:0] i_rx3_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_rx3_tkeep,
    input  logic                   i_rx3_tlast,

    // Egress slice 0
    output logic                     o_tx0_tvalid,
    input  logic                     i_tx0_tready,
    output logic [  AXIS_DATA_W-1:0] o_tx0_tdata,
    output logic [  AXIS_KEEP_W-1:0] o_tx0_tkeep,
    output logic                     o_tx0_tlast,
    output logic [EGRESS_USER_W-1:0] o_tx0_tuser,

    // Egress slice 1
    output logic                     o_tx1_tvalid,
    input  logic                     i_tx1_tready,
    output logic [  AXIS_DATA_W-1:0] o_tx1_tdata,
    output logic [  AXIS_KEEP_W-1:0] o_tx1_tkeep,
    output logic                     o_tx1_tlast,
    output logic [EGRESS_USER_W-1:0] o_tx1_tuser,

    // Egress slice 2
    output logic                     o_tx2_tvalid,
    input  logic                     i_tx2_tready,
    output logic [  AXIS_DATA_W-1:0] o_tx2_tdata,
    output logic [  AXIS_KEEP_W-1:0] o_tx2_tkeep,
    output logic                     o_tx2_tlast,
    output logic [EGRESS_USER_W-1:0] o_tx2_tuser,

    // Egress slice 3
    output logic                     o_tx3_tvalid,
    input  logic                     i_tx3_tready,
    output logic [  AXIS_DATA_W-1:0] o_tx3_tdata,
    output logic [  AXIS_KEEP_W-1:0] o_tx3_tkeep,
    output logic                     o_tx3_tlast,
    output logic [EGRESS_USER_W-1:0] o_tx3_tuser,

    // AXI4-Lite slave
    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [11:0] i_axil_awaddr,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [11:0] i_axil_araddr,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    output logic o_irq
);

  // ============================================================================
  // Port arrays
  // ============================================================================

  logic [PORTS-1:0]                    rx_tvalid;
  logic [PORTS-1:0]                    rx_tready;
  logic [PORTS-1:0][  AXIS_DATA_W-1:0] rx_tdata;
  logic [PORTS-1:0][  AXIS_KEEP_W-1:0] rx_tkeep;
  logic [PORTS-1:0]                    rx_tlast;

  logic [PORTS-1:0]                    tx_tvalid;
  logic [PORTS-1:0]                    tx_tready;
  logic [PORTS-1:0][  AXIS_DATA_W-1:0] tx_tdata;
  logic [PORTS-1:0][  AXIS_KEEP_W-1:0] tx_tkeep;
  logic [PORTS-1:0]                    tx_tlast;
  logic [PORTS-1:0][EGRESS_USER_W-1:0] tx_tuser;

  assign rx_tvalid    = {i_rx3_tvalid, i_rx2_tvalid, i_rx1_tvalid, i_rx0_tvalid};
  assign rx_tdata     = {i_rx3_tdata, i_rx2_tdata, i_rx1_tdata, i_rx0_tdata};
  assign rx_tkeep     = {i_rx3_tkeep, i_rx2_tkeep, i_rx1_tkeep, i_rx0_tkeep};
  assign rx_tlast     = {i_rx3_tlast, i_rx2_tlast, i_rx1_tlast, i_rx0_tlast};

  // The units register their handshakes, so the first cycle of a reset would
  // still show the values from before it. Gating with the reset input keeps
  // every port closed in each cycle of reset.
  assign o_rx0_tready = rx_tready[0] & i_rst_n;
  assign o_rx1_tready = rx_tready[1] & i_rst_n;
  assign o_rx2_tready = rx_tready[2] & i_rst_n;
  assign o_rx3_tready = rx_tready[3] & i_rst_n;

  assign tx_tready    = {i_tx3_tready, i_tx2_tready, i_tx1_tready, i_tx0_tready};
  assign o_tx0_tvalid = tx_tvalid[0] & i_rst_n;
  assign o_tx1_tvalid = tx_tvalid[1] & i_rst_n;
  assign o_tx2_tvalid = tx_tvalid[2] & i_rst_n;
  assign o_tx3_tvalid = tx_tvalid[3] & i_rst_n;
  assign o_tx0_tdata  = tx_tdata[0];
  assign o_tx1_tdata  = tx_tdata[1];
  assign o_tx2_tdata  = tx_tdata[2];
  assign o_tx3_tdata  = tx_tdata[3];
  assign o_tx0_tkeep  = tx_tkeep[0];
  assign o_tx1_tkeep  = tx_tkeep[1];
  assign o_tx2_tkeep  = tx_tkeep[2];
  assign o_tx3_tkeep  = tx_tkeep[3];
  assign o_tx0_tlast  = tx_tlast[0];
  assign o_tx1_tlast  = tx_tlast[1];
  assign o_tx2_tlast  = tx_tlast[2];
  assign o_tx3_tlast  = tx_tlast[3];
  assign o_tx0_tuser  = tx_tuser[0];
  assign o_tx1_tuser  = tx_tuser[1];
  assign o_tx2_tuser  = tx_tuser[2];
  assign o_tx3_tuser  = tx_tuser[3];

  // ============================================================================
  // Interconnect
  // ============================================================================

  // Initialization
  logic                                         init_done;
  logic                                         ctx_init_done;
  logic                                         slot_init_done;
  logic                                         track_init_done;
  logic                                         retx_init_done;

  // Headers and decisions
  logic           [                  PORTS-1:0] hdr_valid;
  logic           [                  PORTS-1:0] hdr_ready;
  hdr_t           [                  PORTS-1:0] hdr;
  logic           [                  PORTS-1:0] dec_valid;
  decision_t      [                  PORTS-1:0] dec;
  logic           [                  PORTS-1:0] delivered;

  // Element beats
  logic           [                  PORTS-1:0] beat_valid;
  logic           [                  PORTS-1:0] beat_ready;
  beat_t          [                  PORTS-1:0] beat;
  logic           [                  BANKS-1:0] bank_beat_valid;
  logic           [                  BANKS-1:0] bank_beat_ready;
  beat_t          [                  BANKS-1:0] bank_beat;

  // Bank and ALU
  logic           [                  BANKS-1:0] alu_in_valid;
  op_e            [                  BANKS-1:0] alu_in_op;
  logic           [                  BANKS-1:0] alu_in_int;
  logic           [                  BANKS-1:0] alu_in_store;
  logic           [                  BANKS-1:0] alu_forward_next;
  lanes_t         [                  BANKS-1:0] alu_in_acc;
  lanes_t         [                  BANKS-1:0] alu_in_data;
  dtype_e         [                  BANKS-1:0] alu_in_dtype;
  logic           [            BANKS*LANES-1:0] alu_in_lanes;
  logic           [                  BANKS-1:0] alu_out_valid;
  lanes_t         [                  BANKS-1:0] alu_out_result;
  flags_t         [                  BANKS-1:0] alu_out_flags;
  flags_t         [                  BANKS-1:0] alu_out_narrow_flags;

  // Bank events and read-back
  logic           [                  BANKS-1:0] final_valid;
  final_evt_t     [                  BANKS-1:0] final_evt;
  logic           [                  BANKS-1:0] rd_valid;
  logic           [                  BANKS-1:0] rd_ready;
  rdreq_t         [                  BANKS-1:0] rd;
  logic           [                  BANKS-1:0] rsp_valid;
  rdrsp_t         [                  BANKS-1:0] rsp;
  logic           [                  BANKS-1:0] poison_valid;
  slot_evt_t      [                  BANKS-1:0] poison;
  logic                                         free_valid;
  slot_free_t                                   free;

  // Truncation events
  logic           [                  PORTS-1:0] trunc_valid;
  logic           [                  PORTS-1:0] trunc_ready;
  slot_evt_t      [                  PORTS-1:0] trunc;

  // Event pipeline stages
  logic                                         pipe_ctx_valid;
  pipe_ctx_t                                    pipe_ctx;
  logic                                         pipe_slot_valid;
  pipe_slot_t                                   pipe_slot;
  logic                                         ctx_wb_valid;
  ctx_wb_t                                      ctx_wb;
  logic                                         slot_op_valid;
  slot_op_t                                     slot_op;
  logic                                         owned_evt_valid;
  logic                                         owned_evt_ready;
  owned_evt_t                                   owned_evt;

  // Egress requests
  logic                                         send_valid;
  send_req_t                                    send;
  logic                                         ctrl_valid;
  ctrl_pkt_t                                    ctrl;
  logic           [ $clog2(CTRL_QUEUE_DEPTH):0] ctrl_free;
  logic                                         done_valid;
  logic                                         done_ready;
  send_done_t                                   done;

  // Timers
  logic                                         arm_valid;
  timer_arm_t                                   arm;
  logic                                         timer_valid;
  logic                                         timer_ready;
  timer_evt_t                                   timer;

  // Commands and registers
  logic                                         cmd_valid;
  logic                                         cmd_ready;
  cmd_t                                         cmd;
  logic                                         cmd_rsp_valid;
  cmd_rsp_t                                     cmd_rsp;
  time_t                                        cfg_timeout;
  logic           [                        3:0] cfg_retries;
  time_t                                        cfg_retention;

  // Faults and counters
  logic           [                  PORTS-1:0] ing_fault_valid;
  logic           [                  PORTS-1:0] ing_fault_ready;
  fault_t         [                  PORTS-1:0] ing_fault;
  logic           [                  PORTS-1:0] ing_fault_lost;
  logic                                         pipe_fault_valid;
  fault_t                                       pipe_fault;
  ingress_count_t [                  PORTS-1:0] ingress_count;
  bank_count_t    [                  BANKS-1:0] bank_count;
  pipe_count_t                                  pipe_count;
  egress_count_t                                egress_count;
  logic                                         fault_pop;
  logic                                         fault_head_valid;
  fault_t                                       fault_head;
  logic           [$clog2(FAULT_QUEUE_DEPTH):0] fault_level;
  logic           [                       31:0] fault_overflow;
  logic           [                        5:0] counter_index;
  logic           [                       31:0] counter_value;
  logic                                         irq_enable;
  logic                                         irq;

  assign init_done = ctx_init_done & slot_init_done & track_init_done & retx_init_done;

  // ============================================================================
  // Ingress slices
  // ============================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_ingress
    inr_ingress #(
        .PORT_ID(port)
    ) u_ingress (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_init_done  (init_done),
        .i_tvalid     (rx_tvalid[port]),
        .o_tready     (rx_tready[port]),
        .i_tdata      (rx_tdata[port]),
        .i_tkeep      (rx_tkeep[port]),
        .i_tlast      (rx_tlast[port]),
        .o_hdr_valid  (hdr_valid[port]),
        .i_hdr_ready  (hdr_ready[port]),
        .o_hdr        (hdr[port]),
        .i_dec_valid  (dec_valid[port]),
        .i_dec        (dec[port]),
        .o_beat_valid (beat_valid[port]),
        .i_beat_ready (beat_ready[port]),
        .o_beat       (beat[port]),
        .o_delivered  (delivered[port]),
        .o_trunc_valid(trunc_valid[port]),
        .i_trunc_ready(trunc_ready[port]),
        .o_trunc      (trunc[port]),
        .o_fault_valid(ing_fault_valid[port]),
        .i_fault_ready(ing_fault_ready[port]),
        .o_fault      (ing_fault[port]),
        .o_fault_lost (ing_fault_lost[port]),
        .o_count      (ingress_count[port])
    );
  end

  // ============================================================================
  // Crossbar
  // ============================================================================

  inr_xbar u_xbar (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(beat_valid),
      .o_beat_ready(beat_ready),
      .i_beat      (beat),
      .o_bank_valid(bank_beat_valid),
      .i_bank_ready(bank_beat_ready),
      .o_bank_beat (bank_beat)
  );

  // ============================================================================
  // Banks, each with its ALU beside it
  // ============================================================================

  for (genvar bank_index = 0; bank_index < BANKS; bank_index++) begin : g_bank
    inr_bank #(
        .BANK_ID  (bank_index),
        .NUM_SLOTS(SLOT_COUNT)
    ) u_bank (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_beat_valid      (bank_beat_valid[bank_index]),
        .o_beat_ready      (bank_beat_ready[bank_index]),
        .i_beat            (bank_beat[bank_index]),
        .o_alu_valid       (alu_in_valid[bank_index]),
        .o_alu_op          (alu_in_op[bank_index]),
        .o_alu_int         (alu_in_int[bank_index]),
        .o_alu_store       (alu_in_store[bank_index]),
        .o_alu_forward_next(alu_forward_next[bank_index]),
        .o_alu_acc         (alu_in_acc[bank_index]),
        .o_alu_data        (alu_in_data[bank_index]),
        .o_alu_dtype       (alu_in_dtype[bank_index]),
        .o_alu_lanes       (alu_in_lanes[bank_index*LANES+:LANES]),
        .i_alu_valid       (alu_out_valid[bank_index]),
        .i_alu_result      (alu_out_result[bank_index]),
        .i_alu_flags       (alu_out_flags[bank_index]),
        .i_alu_narrow_flags(alu_out_narrow_flags[bank_index]),
        .o_final_valid     (final_valid[bank_index]),
        .o_final           (final_evt[bank_index]),
        .i_rd_valid        (rd_valid[bank_index]),
        .o_rd_ready        (rd_ready[bank_index]),
        .i_rd              (rd[bank_index]),
        .o_rsp_valid       (rsp_valid[bank_index]),
        .o_rsp             (rsp[bank_index]),
        .i_free_valid      (free_valid),
        .i_free            (free),
        .o_poison_valid    (poison_valid[bank_index]),
        .o_poison          (poison[bank_index]),
        .o_count           (bank_count[bank_index])
    );

    inr_alu u_alu (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_valid       (alu_in_valid[bank_index]),
        .i_op          (alu_in_op[bank_index]),
        .i_int         (alu_in_int[bank_index]),
        .i_store       (alu_in_store[bank_index]),
        .i_forward_next(alu_forward_next[bank_index]),
        .i_acc         (alu_in_acc[bank_index]),
        .i_data        (alu_in_data[bank_index]),
        .i_dtype       (alu_in_dtype[bank_index]),
        .i_lanes       (alu_in_lanes[bank_index*LANES+:LANES]),
        .o_valid       (alu_out_valid[bank_index]),
        .o_result      (alu_out_result[bank_index]),
        .o_flags       (alu_out_flags[bank_index]),
        .o_narrow_flags(alu_out_narrow_flags[bank_index])
    );
  end

  // ============================================================================
  // Event pipeline
  // ============================================================================

  inr_ctx u_ctx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_init_done      (ctx_init_done),
      .i_hdr_valid      (hdr_valid),
      .o_hdr_ready      (hdr_ready),
      .i_hdr            (hdr),
      .i_done_valid     (done_valid),
      .o_done_ready     (done_ready),
      .i_done           (done),
      .i_owned_evt_valid(owned_evt_valid),
      .o_owned_evt_ready(owned_evt_ready),
      .i_owned_evt      (owned_evt),
      .i_timer_valid    (timer_valid),
      .o_timer_ready    (timer_ready),
      .i_timer          (timer),
      .i_cmd_valid      (cmd_valid),
      .o_cmd_ready      (cmd_ready),
      .i_cmd            (cmd),
      .i_ctrl_free      (ctrl_free),
      .o_pipe_valid     (pipe_ctx_valid),
      .o_pipe           (pipe_ctx),
      .i_wb_valid       (ctx_wb_valid),
      .i_wb             (ctx_wb)
  );

  inr_slot #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_slot (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_init_done      (slot_init_done),
      .i_pipe_valid     (pipe_ctx_valid),
      .i_pipe           (pipe_ctx),
      .o_pipe_valid     (pipe_slot_valid),
      .o_pipe           (pipe_slot),
      .i_op_valid       (slot_op_valid),
      .i_op             (slot_op),
      .i_dec_valid      (dec_valid),
      .i_dec            (dec),
      .i_delivered      (delivered),
      .i_trunc_valid    (trunc_valid),
      .o_trunc_ready    (trunc_ready),
      .i_trunc          (trunc),
      .i_poison_valid   (poison_valid),
      .i_poison         (poison),
      .o_owned_evt_valid(owned_evt_valid),
      .i_owned_evt_ready(owned_evt_ready),
      .o_owned_evt      (owned_evt),
      .o_free_valid     (free_valid),
      .o_free           (free)
  );

  inr_track #(
      .TRACK_SLOTS(SLOT_COUNT)
  ) u_track (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (track_init_done),
      .i_pipe_valid   (pipe_slot_valid),
      .i_pipe         (pipe_slot),
      .o_wb_valid     (ctx_wb_valid),
      .o_wb           (ctx_wb),
      .o_op_valid     (slot_op_valid),
      .o_op           (slot_op),
      .o_dec_valid    (dec_valid),
      .o_dec          (dec),
      .o_send_valid   (send_valid),
      .o_send         (send),
      .o_ctrl_valid   (ctrl_valid),
      .o_ctrl         (ctrl),
      .i_ctrl_free    (ctrl_free),
      .o_arm_valid    (arm_valid),
      .o_arm          (arm),
      .o_fault_valid  (pipe_fault_valid),
      .o_fault        (pipe_fault),
      .o_cmd_rsp_valid(cmd_rsp_valid),
      .o_cmd_rsp      (cmd_rsp),
      .i_retries      (cfg_retries),
      .o_count        (pipe_count)
  );

  // ============================================================================
  // Egress
  // ============================================================================

  inr_egress #(
      .WINDOW_BEATS(WINDOW_BEATS)
  ) u_egress (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_send_valid (send_valid),
      .i_send       (send),
      .i_ctrl_valid (ctrl_valid),
      .i_ctrl       (ctrl),
      .o_ctrl_free  (ctrl_free),
      .o_done_valid (done_valid),
      .i_done_ready (done_ready),
      .o_done       (done),
      .i_final_valid(final_valid),
      .i_final      (final_evt),
      .o_rd_valid   (rd_valid),
      .i_rd_ready   (rd_ready),
      .o_rd         (rd),
      .i_rsp_valid  (rsp_valid),
      .i_rsp        (rsp),
      .o_tvalid     (tx_tvalid),
      .i_tready     (tx_tready),
      .o_tdata      (tx_tdata),
      .o_tkeep      (tx_tkeep),
      .o_tlast      (tx_tlast),
      .o_tuser      (tx_tuser),
      .o_count      (egress_count)
  );

  // ============================================================================
  // Timers, faults and registers
  // ============================================================================

  inr_retx u_retx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (retx_init_done),
      .i_timeout    (cfg_timeout),
      .i_retention  (cfg_retention),
      .i_arm_valid  (arm_valid),
      .i_arm        (arm),
      .o_timer_valid(timer_valid),
      .i_timer_ready(timer_ready),
      .o_timer      (timer)
  );

  inr_fault u_fault (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ing_fault_valid (ing_fault_valid),
      .o_ing_fault_ready (ing_fault_ready),
      .i_ing_fault       (ing_fault),
      .i_ing_fault_lost  (ing_fault_lost),
      .i_pipe_fault_valid(pipe_fault_valid),
      .i_pipe_fault      (pipe_fault),
      .i_ingress_count   (ingress_count),
      .i_bank_count      (bank_count),
      .i_pipe_count      (pipe_count),
      .i_egress_count    (egress_count),
      .i_pop             (fault_pop),
      .o_head_valid      (fault_head_valid),
      .o_head            (fault_head),
      .o_level           (fault_level),
      .o_overflow        (fault_overflow),
      .i_counter_index   (counter_index),
      .o_counter_value   (counter_value),
      .i_irq_enable      (irq_enable),
      .o_irq             (irq)
  );

  // The interrupt is a register too, so it is gated like the egress valids
  assign o_irq = irq & i_rst_n;

  inr_csr #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_csr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (init_done),
      .i_awvalid         (i_axil_awvalid),
      .o_awready         (o_axil_awready),
      .i_awaddr          (i_axil_awaddr),
      .i_wvalid          (i_axil_wvalid),
      .o_wready          (o_axil_wready),
      .i_wdata           (i_axil_wdata),
      .i_wstrb           (i_axil_wstrb),
      .o_bvalid          (o_axil_bvalid),
      .i_bready          (i_axil_bready),
      .o_bresp           (o_axil_bresp),
      .i_arvalid         (i_axil_arvalid),
      .o_arready         (o_axil_arready),
      .i_araddr          (i_axil_araddr),
      .o_rvalid          (o_axil_rvalid),
      .i_rready          (i_axil_rready),
      .o_rdata           (o_axil_rdata),
      .o_rresp           (o_axil_rresp),
      .o_cmd_valid       (cmd_valid),
      .i_cmd_ready       (cmd_ready),
      .o_cmd             (cmd),
      .i_cmd_rsp_valid   (cmd_rsp_valid),
      .i_cmd_rsp         (cmd_rsp),
      .o_timeout         (cfg_timeout),
      .o_retries         (cfg_retries),
      .o_retention       (cfg_retention),
      .o_fault_pop       (fault_pop),
      .i_fault_head_valid(fault_head_valid),
      .i_fault_head      (fault_head),
      .i_fault_level     (fault_level),
      .i_fault_overflow  (fault_overflow),
      .o_counter_index   (counter_index),
      .i_counter_value   (counter_value),
      .o_irq_enable      (irq_enable),
      .i_irq             (irq)
  );

endmodule
