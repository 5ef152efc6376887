// ==============================================================================
// inr_top_check.sv : handshake assertions on every port of inr_top
// ==============================================================================

module inr_top_check
  import inr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Ingress
    input logic                   i_rx0_tvalid,
    input logic                   o_rx0_tready,
    input logic [AXIS_DATA_W-1:0] i_rx0_tdata,
    input logic [AXIS_KEEP_W-1:0] i_rx0_tkeep,
    input logic                   i_rx0_tlast,
    input logic                   i_rx1_tvalid,
    input logic                   o_rx1_tready,
    input logic [AXIS_DATA_W-1:0] i_rx1_tdata,
    input logic [AXIS_KEEP_W-1:0] i_rx1_tkeep,
    input logic                   i_rx1_tlast,
    input logic                   i_rx2_tvalid,
    input logic                   o_rx2_tready,
    input logic [AXIS_DATA_W-1:0] i_rx2_tdata,
    input logic [AXIS_KEEP_W-1:0] i_rx2_tkeep,
    input logic                   i_rx2_tlast,
    input logic                   i_rx3_tvalid,
    input logic                   o_rx3_tready,
    input logic [AXIS_DATA_W-1:0] i_rx3_tdata,
    input logic [AXIS_KEEP_W-1:0] i_rx3_tkeep,
    input logic                   i_rx3_tlast,

    // Egress
    input logic                     o_tx0_tvalid,
    input logic                     i_tx0_tready,
    input logic [  AXIS_DATA_W-1:0] o_tx0_tdata,
    input logic [  AXIS_KEEP_W-1:0] o_tx0_tkeep,
    input logic                     o_tx0_tlast,
    input logic [EGRESS_USER_W-1:0] o_tx0_tuser,
    input logic                     o_tx1_tvalid,
    input logic                     i_tx1_tready,
    input logic [  AXIS_DATA_W-1:0] o_tx1_tdata,
    input logic [  AXIS_KEEP_W-1:0] o_tx1_tkeep,
    input logic                     o_tx1_tlast,
    input logic [EGRESS_USER_W-1:0] o_tx1_tuser,
    input logic                     o_tx2_tvalid,
    input logic                     i_tx2_tready,
    input logic [  AXIS_DATA_W-1:0] o_tx2_tdata,
    input logic [  AXIS_KEEP_W-1:0] o_tx2_tkeep,
    input logic                     o_tx2_tlast,
    input logic [EGRESS_USER_W-1:0] o_tx2_tuser,
    input logic                     o_tx3_tvalid,
    input logic                     i_tx3_tready,
    input logic [  AXIS_DATA_W-1:0] o_tx3_tdata,
    input logic [  AXIS_KEEP_W-1:0] o_tx3_tkeep,
    input logic                     o_tx3_tlast,
    input logic [EGRESS_USER_W-1:0] o_tx3_tuser,

    // AXI4-Lite
    input logic        i_axil_awvalid,
    input logic        o_axil_awready,
    input logic [11:0] i_axil_awaddr,
    input logic        i_axil_wvalid,
    input logic        o_axil_wready,
    input logic [31:0] i_axil_wdata,
    input logic [ 3:0] i_axil_wstrb,
    input logic        o_axil_bvalid,
    input logic        i_axil_bready,
    input logic [ 1:0] o_axil_bresp,
    input logic        i_axil_arvalid,
    input logic        o_axil_arready,
    input logic [11:0] i_axil_araddr,
    input logic        o_axil_rvalid,
    input logic        i_axil_rready,
    input logic [31:0] o_axil_rdata,
    input logic [ 1:0] o_axil_rresp,

    // Interrupt
    input logic o_irq
);

  localparam int RX_W = AXIS_DATA_W + AXIS_KEEP_W + 1;
  localparam int TX_W = RX_W + EGRESS_USER_W;

  // ============================================================================
  // AXI4-Stream ingress
  // ============================================================================

  inr_handshake_check #(
      .PAYLOAD_W(RX_W),
      .NAME     ("rx0")
  ) u_rx0 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_rx0_tvalid),
      .i_ready  (o_rx0_tready),
      .i_payload({i_rx0_tlast, i_rx0_tkeep, i_rx0_tdata})
  );

  inr_handshake_check #(
      .PAYLOAD_W(RX_W),
      .NAME     ("rx1")
  ) u_rx1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_rx1_tvalid),
      .i_ready  (o_rx1_tready),
      .i_payload({i_rx1_tlast, i_rx1_tkeep, i_rx1_tdata})
  );

  inr_handshake_check #(
      .PAYLOAD_W(RX_W),
      .NAME     ("rx2")
  ) u_rx2 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_rx2_tvalid),
      .i_ready  (o_rx2_tready),
      .i_payload({i_rx2_tlast, i_rx2_tkeep, i_rx2_tdata})
  );

  inr_handshake_check #(
      .PAYLOAD_W(RX_W),
      .NAME     ("rx3")
  ) u_rx3 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_rx3_tvalid),
      .i_ready  (o_rx3_tready),
      .i_payload({i_rx3_tlast, i_rx3_tkeep, i_rx3_tdata})
  );

  // ============================================================================
  // AXI4-Stream egress
  // ============================================================================

  inr_handshake_check #(
      .PAYLOAD_W(TX_W),
      .RESET_LOW(1'b1),
      .NAME     ("tx0")
  ) u_tx0 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_tx0_tvalid),
      .i_ready  (i_tx0_tready),
      .i_payload({o_tx0_tuser, o_tx0_tlast, o_tx0_tkeep, o_tx0_tdata})
  );

  inr_handshake_check #(
      .PAYLOAD_W(TX_W),
      .RESET_LOW(1'b1),
      .NAME     ("tx1")
  ) u_tx1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_tx1_tvalid),
      .i_ready  (i_tx1_tready),
      .i_payload({o_tx1_tuser, o_tx1_tlast, o_tx1_tkeep, o_tx1_tdata})
  );

  inr_handshake_check #(
      .PAYLOAD_W(TX_W),
      .RESET_LOW(1'b1),
      .NAME     ("tx2")
  ) u_tx2 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_tx2_tvalid),
      .i_ready  (i_tx2_tready),
      .i_payload({o_tx2_tuser, o_tx2_tlast, o_tx2_tkeep, o_tx2_tdata})
  );

  inr_handshake_check #(
      .PAYLOAD_W(TX_W),
      .RESET_LOW(1'b1),
      .NAME     ("tx3")
  ) u_tx3 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_tx3_tvalid),
      .i_ready  (i_tx3_tready),
      .i_payload({o_tx3_tuser, o_tx3_tlast, o_tx3_tkeep, o_tx3_tdata})
  );

  // ============================================================================
  // AXI4-Lite
  // ============================================================================

  inr_handshake_check #(
      .PAYLOAD_W(12),
      .NAME     ("axil aw")
  ) u_aw (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_axil_awvalid),
      .i_ready  (o_axil_awready),
      .i_payload(i_axil_awaddr)
  );

  inr_handshake_check #(
      .PAYLOAD_W(36),
      .NAME     ("axil w")
  ) u_w (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_axil_wvalid),
      .i_ready  (o_axil_wready),
      .i_payload({i_axil_wstrb, i_axil_wdata})
  );

  inr_handshake_check #(
      .PAYLOAD_W(2),
      .RESET_LOW(1'b1),
      .NAME     ("axil b")
  ) u_b (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_axil_bvalid),
      .i_ready  (i_axil_bready),
      .i_payload(o_axil_bresp)
  );

  inr_handshake_check #(
      .PAYLOAD_W(12),
      .NAME     ("axil ar")
  ) u_ar (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_axil_arvalid),
      .i_ready  (o_axil_arready),
      .i_payload(i_axil_araddr)
  );

  inr_handshake_check #(
      .PAYLOAD_W(34),
      .RESET_LOW(1'b1),
      .NAME     ("axil r")
  ) u_r (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_axil_rvalid),
      .i_ready  (i_axil_rready),
      .i_payload({o_axil_rresp, o_axil_rdata})
  );

  // ============================================================================
  // Interrupt
  // ============================================================================

  a_irq_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_irq)
  else $error("irq: high in reset");

endmodule

bind inr_top inr_top_check u_top_check (.*);
