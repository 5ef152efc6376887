// ==============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 128x64 register file
// ==============================================================================

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[128];

  // The Liberty view states no value for a read of the row written at the
  // same edge, nor for the output after an edge without a read. Both give
  // unknown data here, fresh random bits under two-state simulation.
  function automatic logic [63:0] unknown();
`ifdef VERILATOR
    return {$urandom, $urandom};
`else
    return 'x;
`endif
  endfunction

  // With both clocks tied to one net, a write at this edge is seen here
  always_ff @(posedge rclk) begin
    if (!ren_in || wen_in && waddr_in == raddr_in) rdata_out <= unknown();
    else rdata_out <= mem[raddr_in];
  end

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

endmodule
