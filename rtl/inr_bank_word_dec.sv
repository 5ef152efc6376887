// ==============================================================================
// inr_bank_word_dec.sv : SECDED correction of one accumulator word
// ==============================================================================

module inr_bank_word_dec
  import inr_pkg::*;
  import inr_bank_pkg::*;
(
    input  lanes_t     i_data,
    input  word_meta_t i_meta,
    input  syndrome_t  i_syndrome,
    output lanes_t     o_data,
    output word_meta_t o_meta,
    output logic       o_data_single,
    output logic       o_data_double,
    output logic       o_meta_single,
    output logic       o_meta_double
);

  // ============================================================================
  // Data pairs
  // ============================================================================

  logic [PAIRS-1:0][PAIR_DATA_W-1:0] stored_data;
  logic [PAIRS-1:0][PAIR_DATA_W-1:0] pair_data;
  logic [PAIRS-1:0]                  pair_single;
  logic [PAIRS-1:0]                  pair_double;

  assign stored_data = i_data;

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    inr_secded_dec #(
        .DATA_W (PAIR_DATA_W),
        .CHECK_W(PAIR_CHECK_W)
    ) u_dec (
        .i_data    (stored_data[pair]),
        .i_syndrome(i_syndrome.pairs[pair]),
        .o_data    (pair_data[pair]),
        .o_single  (pair_single[pair]),
        .o_double  (pair_double[pair])
    );
  end

  assign o_data        = pair_data;
  assign o_data_single = |pair_single;
  assign o_data_double = |pair_double;

  // ============================================================================
  // Metadata
  // ============================================================================

  inr_secded_dec #(
      .DATA_W (META_DATA_W),
      .CHECK_W(META_CHECK_W)
  ) u_meta_dec (
      .i_data    (i_meta),
      .i_syndrome(i_syndrome.meta),
      .o_data    (o_meta),
      .o_single  (o_meta_single),
      .o_double  (o_meta_double)
  );

endmodule
