// ==============================================================================
// inr_xstart.svh : clock, reset and X check of the X-start benches
// ==============================================================================

// Included inside a bench module, which declares the unit's ports as signals
// and defines check_controls() with one check() per control output

localparam int HALF_PERIOD = 5;

int reset_cycles;
int check_cycles;
int cycle;
string unknown[$];

initial i_clk = 1'b0;
always #HALF_PERIOD i_clk = ~i_clk;

// Each output is named once, at its first unknown cycle
function automatic void check(input string name, input logic [1:0] value);
  if (!$isunknown(value)) return;
  for (int index = 0; index < unknown.size(); index++) begin
    if (unknown[index] == name) return;
  end
  $display("xstart: %s unknown in cycle %0d after reset", name, cycle);
  unknown.push_back(name);
endfunction

// ==============================================================================
// Reset from X, then the checks
// ==============================================================================

initial begin
  if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 1;
  if (!$value$plusargs("CHECK_CYCLES=%d", check_cycles)) check_cycles = 16;

  i_rst_n = 1'b0;
  repeat (reset_cycles) @(posedge i_clk);
  i_rst_n <= 1'b1;

  // Sampled mid-cycle, after the edge has settled
  for (cycle = 0; cycle < check_cycles; cycle++) begin
    @(negedge i_clk);
    check_controls();
  end

  $display("xstart: reset %0d cycles, %0d cycles checked, %0d outputs unknown", reset_cycles,
           check_cycles, unknown.size());
  if (unknown.size() != 0 || check_cycles < 1) $fatal(1, "xstart: FAIL");
  $display("xstart: PASS");
  $finish;
end
