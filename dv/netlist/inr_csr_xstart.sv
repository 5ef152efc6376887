// ==============================================================================
// inr_csr_xstart.sv : X-start reset check of the inr_csr netlist
// ==============================================================================

`timescale 1ns / 1ps

module inr_csr_xstart;

  logic       i_clk;
  logic       i_rst_n;
  logic       o_awready;
  logic       o_wready;
  logic       o_bvalid;
  logic [1:0] o_bresp;
  logic       o_arready;
  logic       o_rvalid;
  logic [1:0] o_rresp;
  logic       o_cmd_valid;
  logic       o_fault_pop;
  logic       o_irq_enable;

  // Every input idle and zero, data outputs left open
  inr_csr u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (1'b0),
      .i_awvalid         (1'b0),
      .o_awready         (o_awready),
      .i_awaddr          ('0),
      .i_wvalid          (1'b0),
      .o_wready          (o_wready),
      .i_wdata           ('0),
      .i_wstrb           ('0),
      .o_bvalid          (o_bvalid),
      .i_bready          (1'b0),
      .o_bresp           (o_bresp),
      .i_arvalid         (1'b0),
      .o_arready         (o_arready),
      .i_araddr          ('0),
      .o_rvalid          (o_rvalid),
      .i_rready          (1'b0),
      .o_rdata           (),
      .o_rresp           (o_rresp),
      .o_cmd_valid       (o_cmd_valid),
      .i_cmd_ready       (1'b0),
      .o_cmd             (),
      .i_cmd_rsp_valid   (1'b0),
      .i_cmd_rsp         ('0),
      .o_timeout         (),
      .o_retries         (),
      .o_retention       (),
      .o_fault_pop       (o_fault_pop),
      .i_fault_head_valid(1'b0),
      .i_fault_head      ('0),
      .i_fault_level     ('0),
      .i_fault_overflow  ('0),
      .o_counter_index   (),
      .i_counter_value   ('0),
      .o_irq_enable      (o_irq_enable),
      .i_irq             (1'b0)
  );

  function automatic void check_controls();
    check("o_awready", o_awready);
    check("o_wready", o_wready);
    check("o_bvalid", o_bvalid);
    check("o_bresp", o_bresp);
    check("o_arready", o_arready);
    check("o_rvalid", o_rvalid);
    check("o_rresp", o_rresp);
    check("o_cmd_valid", o_cmd_valid);
    check("o_fault_pop", o_fault_pop);
    check("o_irq_enable", o_irq_enable);
  endfunction

  `include "inr_xstart.svh"

endmodule
