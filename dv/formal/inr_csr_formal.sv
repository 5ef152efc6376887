// ==============================================================================
// inr_csr_formal.sv : formal harness of the AXI4-Lite slave
// ==============================================================================

module inr_csr_formal
  import inr_pkg::*;
#(
    localparam int ADDR_W  = 12,
    localparam int DATA_W  = 32,
    localparam int STRB_W  = DATA_W / 8,
    localparam int RESP_W  = 2,
    localparam int LEVEL_W = $clog2(FAULT_QUEUE_DEPTH) + 1,
    localparam int INDEX_W = 6,
    localparam int PEND_W  = 3
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_init_done,
    input logic                 i_awvalid,
    input logic     [ADDR_W-1:0] i_awaddr,
    input logic                 i_wvalid,
    input logic     [DATA_W-1:0] i_wdata,
    input logic     [STRB_W-1:0] i_wstrb,
    input logic                 i_bready,
    input logic                 i_arvalid,
    input logic     [ADDR_W-1:0] i_araddr,
    input logic                 i_rready,
    input logic                 i_cmd_ready,
    input logic                 i_cmd_rsp_valid,
    input cmd_rsp_t             i_cmd_rsp,
    input logic                 i_fault_head_valid,
    input fault_t               i_fault_head,
    input logic     [LEVEL_W-1:0] i_fault_level,
    input logic     [DATA_W-1:0] i_fault_overflow,
    input logic     [DATA_W-1:0] i_counter_value,
    input logic                 i_irq
);

  logic                o_awready;
  logic                o_wready;
  logic                o_bvalid;
  logic [  RESP_W-1:0] o_bresp;
  logic                o_arready;
  logic                o_rvalid;
  logic [  DATA_W-1:0] o_rdata;
  logic [  RESP_W-1:0] o_rresp;
  logic                o_cmd_valid;
  cmd_t                o_cmd;
  time_t               o_timeout;
  logic [         3:0] o_retries;
  time_t               o_retention;
  logic                o_fault_pop;
  logic [ INDEX_W-1:0] o_counter_index;
  logic                o_irq_enable;

  // Every port other than the clock is a free input or left open
  inr_csr u_csr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (i_init_done),
      .i_awvalid         (i_awvalid),
      .o_awready         (o_awready),
      .i_awaddr          (i_awaddr),
      .i_wvalid          (i_wvalid),
      .o_wready          (o_wready),
      .i_wdata           (i_wdata),
      .i_wstrb           (i_wstrb),
      .o_bvalid          (o_bvalid),
      .i_bready          (i_bready),
      .o_bresp           (o_bresp),
      .i_arvalid         (i_arvalid),
      .o_arready         (o_arready),
      .i_araddr          (i_araddr),
      .o_rvalid          (o_rvalid),
      .i_rready          (i_rready),
      .o_rdata           (o_rdata),
      .o_rresp           (o_rresp),
      .o_cmd_valid       (o_cmd_valid),
      .i_cmd_ready       (i_cmd_ready),
      .o_cmd             (o_cmd),
      .i_cmd_rsp_valid   (i_cmd_rsp_valid),
      .i_cmd_rsp         (i_cmd_rsp),
      .o_timeout         (o_timeout),
      .o_retries         (o_retries),
      .o_retention       (o_retention),
      .o_fault_pop       (o_fault_pop),
      .i_fault_head_valid(i_fault_head_valid),
      .i_fault_head      (i_fault_head),
      .i_fault_level     (i_fault_level),
      .i_fault_overflow  (i_fault_overflow),
      .o_counter_index   (o_counter_index),
      .i_counter_value   (i_counter_value),
      .o_irq_enable      (o_irq_enable),
      .i_irq             (i_irq)
  );

  localparam logic [RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam logic [RESP_W-1:0] RESP_SLVERR = 2'b10;

  // ============================================================================
  // Reset
  // ============================================================================

  logic in_reset;

  inr_formal_reset u_reset (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_started (),
      .o_in_reset(in_reset)
  );

  // ============================================================================
  // Outstanding transfers
  // ============================================================================

  logic              aw_take;
  logic              w_take;
  logic              b_take;
  logic              ar_take;
  logic              r_take;
  logic [PEND_W-1:0] aw_pending_r;
  logic [PEND_W-1:0] w_pending_r;
  logic [PEND_W-1:0] ar_pending_r;
  logic [PEND_W-1:0] b_wait_r;
  logic [PEND_W-1:0] r_wait_r;
  logic              write_due;
  logic              read_due;

  assign aw_take   = i_awvalid && o_awready;
  assign w_take    = i_wvalid && o_wready;
  assign b_take    = o_bvalid && i_bready;
  assign ar_take   = i_arvalid && o_arready;
  assign r_take    = o_rvalid && i_rready;
  assign write_due = aw_pending_r != '0 && w_pending_r != '0;
  assign read_due  = ar_pending_r != '0;

  // The pending counts are wide enough to show a second request or a
  // response without one, and saturate instead of wrapping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_pending_r <= '0;
      w_pending_r  <= '0;
      ar_pending_r <= '0;
      b_wait_r     <= '0;
      r_wait_r     <= '0;
    end else begin
      if (aw_take && !b_take && aw_pending_r != '1) aw_pending_r <= aw_pending_r + 1'b1;
      if (!aw_take && b_take && aw_pending_r != '0) aw_pending_r <= aw_pending_r - 1'b1;
      if (w_take && !b_take && w_pending_r != '1) w_pending_r <= w_pending_r + 1'b1;
      if (!w_take && b_take && w_pending_r != '0) w_pending_r <= w_pending_r - 1'b1;
      if (ar_take && !r_take && ar_pending_r != '1) ar_pending_r <= ar_pending_r + 1'b1;
      if (!ar_take && r_take && ar_pending_r != '0) ar_pending_r <= ar_pending_r - 1'b1;

      b_wait_r <= (write_due && !o_bvalid && b_wait_r != '1) ? b_wait_r + 1'b1 : '0;
      r_wait_r <= (read_due && !o_rvalid && r_wait_r != '1) ? r_wait_r + 1'b1 : '0;
    end
  end

  // Responses as they were in the previous cycle
  logic              b_stalled_r;
  logic [RESP_W-1:0] b_resp_r;
  logic              r_stalled_r;
  logic [DATA_W-1:0] r_data_r;
  logic [RESP_W-1:0] r_resp_r;

  always_ff @(posedge i_clk) begin
    b_stalled_r <= i_rst_n && o_bvalid && !i_bready;
    b_resp_r    <= o_bresp;
    r_stalled_r <= i_rst_n && o_rvalid && !i_rready;
    r_data_r    <= o_rdata;
    r_resp_r    <= o_rresp;
  end

  // ============================================================================
  // Properties
  // ============================================================================

  // One write and one read at a time
  a_aw_single : assert property (@(posedge i_clk) !i_rst_n || aw_pending_r <= PEND_W'(1));
  a_w_single : assert property (@(posedge i_clk) !i_rst_n || w_pending_r <= PEND_W'(1));
  a_ar_single : assert property (@(posedge i_clk) !i_rst_n || ar_pending_r <= PEND_W'(1));

  // No response without its request
  a_b_requested : assert property (@(posedge i_clk) !i_rst_n || !o_bvalid || write_due);
  a_r_requested : assert property (@(posedge i_clk) !i_rst_n || !o_rvalid || read_due);

  // A request is answered: BVALID one cycle after both write handshakes,
  // RVALID two cycles after the address handshake
  a_b_answered : assert property (@(posedge i_clk) !i_rst_n || b_wait_r <= PEND_W'(1));
  a_r_answered : assert property (@(posedge i_clk) !i_rst_n || r_wait_r <= PEND_W'(2));

  // Valid held until ready, payload stable while held
  a_b_held : assert property (@(posedge i_clk)
      !i_rst_n || !b_stalled_r || (o_bvalid && o_bresp == b_resp_r));
  a_r_held : assert property (@(posedge i_clk)
      !i_rst_n || !r_stalled_r || (o_rvalid && o_rdata == r_data_r && o_rresp == r_resp_r));

  // OKAY or SLVERR only
  a_bresp_legal : assert property (@(posedge i_clk)
      !i_rst_n || !o_bvalid || o_bresp == RESP_OKAY || o_bresp == RESP_SLVERR);
  a_rresp_legal : assert property (@(posedge i_clk)
      !i_rst_n || !o_rvalid || o_rresp == RESP_OKAY || o_rresp == RESP_SLVERR);

  // Ready and valid low in every cycle of reset, ready high in the first
  // cycle after it
  a_ready_in_reset : assert property (@(posedge i_clk)
      i_rst_n || (!o_awready && !o_wready && !o_arready));
  a_valid_in_reset : assert property (@(posedge i_clk) i_rst_n || (!o_bvalid && !o_rvalid));
  a_ready_after_reset : assert property (@(posedge i_clk)
      !i_rst_n || !in_reset || (o_awready && o_wready && o_arready));

endmodule
