// ==============================================================================
// inr_secded_dec.sv : Hsiao SECDED correction from a syndrome
// ==============================================================================

module inr_secded_dec
  import inr_bank_pkg::*;
#(
    parameter int DATA_W  = 64,
    parameter int CHECK_W = 8
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic [CHECK_W-1:0] i_syndrome,
    output logic [ DATA_W-1:0] o_data,
    output logic               o_single,
    output logic               o_double
);

  // ============================================================================
  // Column match
  // ============================================================================

  logic [DATA_W-1:0] flip;
  logic              check_hit;
  logic              syndrome_odd;

  for (genvar bit_index = 0; bit_index < DATA_W; bit_index++) begin : g_bit
    localparam logic [CHECK_W-1:0] COLUMN = CHECK_W'(secded_column(CHECK_W, bit_index));
    assign flip[bit_index] = i_syndrome == COLUMN;
  end

  assign check_hit    = i_syndrome != '0 && (i_syndrome & (i_syndrome - 1'b1)) == '0;
  assign syndrome_odd = ^i_syndrome;

  // ============================================================================
  // Correct and classify
  // ============================================================================

  // An odd syndrome that matches no column comes from three or more flips
  assign o_data       = i_data ^ flip;
  assign o_single     = syndrome_odd && (check_hit || |flip);
  assign o_double     = i_syndrome != '0 && !o_single;

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  always_comb begin
    a_one_flip : assert final ($onehot0(flip));
    a_one_class : assert final (!(o_single && o_double));
  end
`endif

endmodule
