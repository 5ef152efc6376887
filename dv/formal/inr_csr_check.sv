// ==============================================================================
// inr_csr_check.sv : AXI4-Lite slave checker for inr_csr
// ==============================================================================

module inr_csr_check #(
    localparam int DATA_W = 32,
    localparam int RESP_W = 2,
    localparam int PEND_W = 3
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_awvalid,
    input logic              o_awready,
    input logic              i_wvalid,
    input logic              o_wready,
    input logic              o_bvalid,
    input logic              i_bready,
    input logic [RESP_W-1:0] o_bresp,
    input logic              i_arvalid,
    input logic              o_arready,
    input logic              o_rvalid,
    input logic              i_rready,
    input logic [DATA_W-1:0] o_rdata,
    input logic [RESP_W-1:0] o_rresp
);

  localparam logic [RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam logic [RESP_W-1:0] RESP_SLVERR = 2'b10;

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_pending_r <= '0;
      w_pending_r  <= '0;
      ar_pending_r <= '0;
      r_wait_r     <= '0;
    end else begin
      if (aw_take && !b_take && aw_pending_r != '1) aw_pending_r <= aw_pending_r + 1'b1;
      if (!aw_take && b_take && aw_pending_r != '0) aw_pending_r <= aw_pending_r - 1'b1;
      if (w_take && !b_take && w_pending_r != '1) w_pending_r <= w_pending_r + 1'b1;
      if (!w_take && b_take && w_pending_r != '0) w_pending_r <= w_pending_r - 1'b1;
      if (ar_take && !r_take && ar_pending_r != '1) ar_pending_r <= ar_pending_r + 1'b1;
      if (!ar_take && r_take && ar_pending_r != '0) ar_pending_r <= ar_pending_r - 1'b1;
      r_wait_r <= (read_due && !o_rvalid && r_wait_r != '1) ? r_wait_r + 1'b1 : '0;
    end
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  // One write and one read at a time
  a_aw_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_take |-> aw_pending_r == '0)
  else $error("axil: second write address taken before the response");

  a_w_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_take |-> w_pending_r == '0)
  else $error("axil: second write data taken before the response");

  a_ar_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_take |-> ar_pending_r == '0)
  else $error("axil: second read address taken before the response");

  // No response without its request
  a_b_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bvalid |-> write_due)
  else $error("axil: BVALID without an accepted address and data");

  a_r_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rvalid |-> read_due)
  else $error("axil: RVALID without an accepted address");

  // Answered one cycle after both write handshakes, two after the read one
  a_b_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_due && !o_bvalid |=> o_bvalid)
  else $error("axil: write response late");

  a_r_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_wait_r <= PEND_W'(2))
  else $error("axil: read response late");

  // Valid held until ready, payload stable while held
  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bvalid && !i_bready |=> o_bvalid && $stable(o_bresp))
  else $error("axil: write response dropped or changed while stalled");

  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid && !i_rready |=> o_rvalid && $stable({o_rdata, o_rresp}))
  else $error("axil: read response dropped or changed while stalled");

  // OKAY or SLVERR only
  a_bresp_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bvalid |-> o_bresp == RESP_OKAY || o_bresp == RESP_SLVERR)
  else $error("axil: BRESP %0d", o_bresp);

  a_rresp_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid |-> o_rresp == RESP_OKAY || o_rresp == RESP_SLVERR)
  else $error("axil: RRESP %0d", o_rresp);

  // Ready and valid low in every cycle of reset, ready high in the first
  // cycle after it
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_awready && !o_wready && !o_arready)
  else $error("axil: ready in reset");

  a_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_bvalid && !o_rvalid)
  else $error("axil: response valid in reset");

  a_ready_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !i_rst_n || (o_awready && o_wready && o_arready))
  else $error("axil: not ready after reset");

endmodule

bind inr_csr inr_csr_check u_csr_check (.*);
