// ==============================================================================
// inr_bank_tb.sv : bank and its ALU, joined as in the top level
// ==============================================================================

module inr_bank_tb
  import inr_pkg::*;
#(
    parameter int BANK_ID   = 0,
    parameter int NUM_SLOTS = SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic  i_beat_valid,
    output logic  o_beat_ready,
    input  beat_t i_beat,

    output logic       o_final_valid,
    output final_evt_t o_final,

    input  logic   i_rd_valid,
    output logic   o_rd_ready,
    input  rdreq_t i_rd,
    output logic   o_rsp_valid,
    output rdrsp_t o_rsp,

    input  logic       i_free_valid,
    input  slot_free_t i_free,
    output logic       o_poison_valid,
    output slot_evt_t  o_poison,

    output bank_count_t o_count
);

  logic   alu_in_valid;
  op_e    alu_in_op;
  logic   alu_in_int;
  logic   alu_in_store;
  logic   alu_forward_next;
  lanes_t alu_in_acc;
  lanes_t alu_in_data;
  dtype_e alu_in_dtype;
  logic   [LANES-1:0] alu_in_lanes;
  logic   alu_out_valid;
  lanes_t alu_out_result;
  flags_t alu_out_flags;
  flags_t alu_out_narrow_flags;

  inr_bank #(
      .BANK_ID  (BANK_ID),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_bank (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_beat_valid      (i_beat_valid),
      .o_beat_ready      (o_beat_ready),
      .i_beat            (i_beat),
      .o_alu_valid       (alu_in_valid),
      .o_alu_op          (alu_in_op),
      .o_alu_int         (alu_in_int),
      .o_alu_store       (alu_in_store),
      .o_alu_forward_next(alu_forward_next),
      .o_alu_acc         (alu_in_acc),
      .o_alu_data        (alu_in_data),
      .o_alu_dtype       (alu_in_dtype),
      .o_alu_lanes       (alu_in_lanes),
      .i_alu_valid       (alu_out_valid),
      .i_alu_result      (alu_out_result),
      .i_alu_flags       (alu_out_flags),
      .i_alu_narrow_flags(alu_out_narrow_flags),
      .o_final_valid     (o_final_valid),
      .o_final           (o_final),
      .i_rd_valid        (i_rd_valid),
      .o_rd_ready        (o_rd_ready),
      .i_rd              (i_rd),
      .o_rsp_valid       (o_rsp_valid),
      .o_rsp             (o_rsp),
      .i_free_valid      (i_free_valid),
      .i_free            (i_free),
      .o_poison_valid    (o_poison_valid),
      .o_poison          (o_poison),
      .o_count           (o_count)
  );

  inr_alu u_alu (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (alu_in_valid),
      .i_op          (alu_in_op),
      .i_int         (alu_in_int),
      .i_store       (alu_in_store),
      .i_forward_next(alu_forward_next),
      .i_acc         (alu_in_acc),
      .i_data        (alu_in_data),
      .i_dtype       (alu_in_dtype),
      .i_lanes       (alu_in_lanes),
      .o_valid       (alu_out_valid),
      .o_result      (alu_out_result),
      .o_flags       (alu_out_flags),
      .o_narrow_flags(alu_out_narrow_flags)
  );

endmodule
