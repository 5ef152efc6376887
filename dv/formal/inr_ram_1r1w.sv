// ==============================================================================
// inr_ram_1r1w.sv : formal model of the RAM wrapper's port rule
// ==============================================================================

// Proofs read this model in place of the wrapper. Read data is free wherever
// the wrapper's rule leaves it undefined: in a cycle that follows no read, and
// after a read of the row written in the same cycle.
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

  // Every address has a row, so that no read leaves the array
  logic [WIDTH-1:0] mem_r     [2**ADDR_W];
  logic [WIDTH-1:0] word_r;
  logic             defined_r;
  (* anyseq *) logic [WIDTH-1:0] free_data;

  always_ff @(posedge i_clk) begin
    defined_r <= i_rd_en && !(i_wr_en && i_wr_addr == i_rd_addr);
    word_r    <= mem_r[i_rd_addr];
    if (i_wr_en) mem_r[i_wr_addr] <= i_wr_data;
  end

  assign o_rd_data = defined_r ? word_r : free_data;

endmodule
