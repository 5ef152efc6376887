// ==============================================================================
// inr_bank_word_enc.sv : SECDED encode of one accumulator word
// ==============================================================================

module inr_bank_word_enc
  import inr_pkg::*;
  import inr_bank_pkg::*;
(
    input  lanes_t     i_data,
    input  word_meta_t i_meta,
    output word_t      o_word
);

  logic [PAIRS-1:0][PAIR_DATA_W-1:0] pair_data;

  assign pair_data = i_data;

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    assign o_word.pairs[pair].data = pair_data[pair];

    inr_secded_enc #(
        .DATA_W (PAIR_DATA_W),
        .CHECK_W(PAIR_CHECK_W)
    ) u_enc (
        .i_data (pair_data[pair]),
        .o_check(o_word.pairs[pair].check)
    );
  end

  assign o_word.meta = i_meta;

  inr_secded_enc #(
      .DATA_W (META_DATA_W),
      .CHECK_W(META_CHECK_W)
  ) u_meta_enc (
      .i_data (i_meta),
      .o_check(o_word.meta_check)
  );

endmodule
