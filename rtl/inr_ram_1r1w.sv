// ==============================================================================
// inr_ram_1r1w.sv : two-port RAM wrapper with registered read
// ==============================================================================

module inr_ram_1r1w #(
    parameter  int DEPTH  = 512,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  // Behavioral model. A read of the address written in the same cycle
  // returns the old contents, as the register-file macros do.
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_rd_en) o_rd_data <= mem_r[i_rd_addr];
    if (i_wr_en) mem_r[i_wr_addr] <= i_wr_data;
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> int'(i_rd_addr) < DEPTH);
  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> int'(i_wr_addr) < DEPTH);

endmodule
