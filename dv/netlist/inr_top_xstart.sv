// ==============================================================================
// inr_top_xstart.sv : X-start reset check of the inr_top netlist
// ==============================================================================

`timescale 1ns / 1ps

module inr_top_xstart;

  logic       i_clk;
  logic       i_rst_n;
  logic       o_rx0_tready;
  logic       o_rx1_tready;
  logic       o_rx2_tready;
  logic       o_rx3_tready;
  logic       o_tx0_tvalid;
  logic       o_tx1_tvalid;
  logic       o_tx2_tvalid;
  logic       o_tx3_tvalid;
  logic       o_axil_awready;
  logic       o_axil_wready;
  logic       o_axil_bvalid;
  logic [1:0] o_axil_bresp;
  logic       o_axil_arready;
  logic       o_axil_rvalid;
  logic [1:0] o_axil_rresp;
  logic       o_irq;

  // Every input idle and zero, data outputs left open
  inr_top u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rx0_tvalid  (1'b0),
      .o_rx0_tready  (o_rx0_tready),
      .i_rx0_tdata   ('0),
      .i_rx0_tkeep   ('0),
      .i_rx0_tlast   (1'b0),
      .i_rx1_tvalid  (1'b0),
      .o_rx1_tready  (o_rx1_tready),
      .i_rx1_tdata   ('0),
      .i_rx1_tkeep   ('0),
      .i_rx1_tlast   (1'b0),
      .i_rx2_tvalid  (1'b0),
      .o_rx2_tready  (o_rx2_tready),
      .i_rx2_tdata   ('0),
      .i_rx2_tkeep   ('0),
      .i_rx2_tlast   (1'b0),
      .i_rx3_tvalid  (1'b0),
      .o_rx3_tready  (o_rx3_tready),
      .i_rx3_tdata   ('0),
      .i_rx3_tkeep   ('0),
      .i_rx3_tlast   (1'b0),
      .o_tx0_tvalid  (o_tx0_tvalid),
      .i_tx0_tready  (1'b0),
      .o_tx0_tdata   (),
      .o_tx0_tkeep   (),
      .o_tx0_tlast   (),
      .o_tx0_tuser   (),
      .o_tx1_tvalid  (o_tx1_tvalid),
      .i_tx1_tready  (1'b0),
      .o_tx1_tdata   (),
      .o_tx1_tkeep   (),
      .o_tx1_tlast   (),
      .o_tx1_tuser   (),
      .o_tx2_tvalid  (o_tx2_tvalid),
      .i_tx2_tready  (1'b0),
      .o_tx2_tdata   (),
      .o_tx2_tkeep   (),
      .o_tx2_tlast   (),
      .o_tx2_tuser   (),
      .o_tx3_tvalid  (o_tx3_tvalid),
      .i_tx3_tready  (1'b0),
      .o_tx3_tdata   (),
      .o_tx3_tkeep   (),
      .o_tx3_tlast   (),
      .o_tx3_tuser   (),
      .i_axil_awvalid(1'b0),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr ('0),
      .i_axil_wvalid (1'b0),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  ('0),
      .i_axil_wstrb  ('0),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (1'b0),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(1'b0),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr ('0),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (1'b0),
      .o_axil_rdata  (),
      .o_axil_rresp  (o_axil_rresp),
      .o_irq         (o_irq)
  );

  function automatic void check_controls();
    check("o_rx0_tready", o_rx0_tready);
    check("o_rx1_tready", o_rx1_tready);
    check("o_rx2_tready", o_rx2_tready);
    check("o_rx3_tready", o_rx3_tready);
    check("o_tx0_tvalid", o_tx0_tvalid);
    check("o_tx1_tvalid", o_tx1_tvalid);
    check("o_tx2_tvalid", o_tx2_tvalid);
    check("o_tx3_tvalid", o_tx3_tvalid);
    check("o_axil_awready", o_axil_awready);
    check("o_axil_wready", o_axil_wready);
    check("o_axil_bvalid", o_axil_bvalid);
    check("o_axil_bresp", o_axil_bresp);
    check("o_axil_arready", o_axil_arready);
    check("o_axil_rvalid", o_axil_rvalid);
    check("o_axil_rresp", o_axil_rresp);
    check("o_irq", o_irq);
  endfunction

  `include "inr_xstart.svh"

endmodule
