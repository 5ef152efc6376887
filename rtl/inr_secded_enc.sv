// ==============================================================================
// inr_secded_enc.sv : Hsiao SECDED check-bit generator
// ==============================================================================

module inr_secded_enc
  import inr_bank_pkg::*;
#(
    parameter int DATA_W  = 64,
    parameter int CHECK_W = 8
) (
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  localparam int ROW_W = $clog2(PAIR_CHECK_W);

  function automatic logic [DATA_W-1:0] row_mask(input logic [ROW_W-1:0] row);
    logic [DATA_W-1:0] mask;
    logic [PAIR_CHECK_W-1:0] column;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      column = secded_column(CHECK_W, bit_index);
      mask[bit_index] = column[row];
    end
    return mask;
  endfunction

  for (genvar row = 0; row < CHECK_W; row++) begin : g_row
    localparam logic [DATA_W-1:0] MASK = row_mask(ROW_W'(row));
    assign o_check[row] = ^(i_data & MASK);
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  if (secded_column(CHECK_W, DATA_W - 1) == '0) begin : g_too_wide
    $error("inr_secded_enc: %0d check bits cannot cover %0d data bits", CHECK_W, DATA_W);
  end

endmodule
