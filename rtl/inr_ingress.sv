// ==============================================================================
// inr_ingress.sv : ingress slice, from wire packets to element beats
// ==============================================================================

module inr_ingress
  import inr_pkg::*;
  import inr_ingress_pkg::*;
#(
    parameter int PORT_ID     = 0,
    parameter int QUEUE_DEPTH = 32,
    parameter int DESC_DEPTH  = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Wire stream
    input  logic                   i_tvalid,
    output logic                   o_tready,
    input  logic [AXIS_DATA_W-1:0] i_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_tkeep,
    input  logic                   i_tlast,

    // Headers and decisions
    output logic      o_hdr_valid,
    input  logic      i_hdr_ready,
    output hdr_t      o_hdr,
    input  logic      i_dec_valid,
    input  decision_t i_dec,

    // Element beats
    output logic  o_beat_valid,
    input  logic  i_beat_ready,
    output beat_t o_beat,
    output logic  o_delivered,

    // Events, faults and counters
    output logic           o_trunc_valid,
    input  logic           i_trunc_ready,
    output slot_evt_t      o_trunc,
    output logic           o_fault_valid,
    input  logic           i_fault_ready,
    output fault_t         o_fault,
    output logic           o_fault_lost,
    output ingress_count_t o_count
);

  // ============================================================================
  // Parse, checks, header and fault queues
  // ============================================================================

  logic                            beat_valid;
  logic          [AXIS_DATA_W-1:0] beat_data;
  logic          [AXIS_KEEP_W-1:0] byte_valid;
  write_plan_t                     plan;
  logic                            hdr_push;
  ingress_desc_t                   desc;
  logic                            entry_free;
  logic                            desc_free;

  inr_ingress_parse #(
      .PORT_ID    (PORT_ID),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .DESC_DEPTH (DESC_DEPTH)
  ) u_parse (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_done  (i_init_done),
      .i_tvalid     (i_tvalid),
      .o_tready     (o_tready),
      .i_tdata      (i_tdata),
      .i_tkeep      (i_tkeep),
      .i_tlast      (i_tlast),
      .i_entry_free (entry_free),
      .i_desc_free  (desc_free),
      .o_valid      (beat_valid),
      .o_data       (beat_data),
      .o_byte_valid (byte_valid),
      .o_plan       (plan),
      .o_hdr_push   (hdr_push),
      .o_desc       (desc),
      .o_count      (o_count),
      .o_hdr_valid  (o_hdr_valid),
      .i_hdr_ready  (i_hdr_ready),
      .o_hdr        (o_hdr),
      .o_fault_valid(o_fault_valid),
      .i_fault_ready(i_fault_ready),
      .o_fault      (o_fault),
      .o_fault_lost (o_fault_lost)
  );

  // ============================================================================
  // Payload queue
  // ============================================================================

  logic                          head_valid;
  entry_meta_t                   head_meta;
  logic                          queue_read;
  logic                          queue_pop;
  logic        [AXIS_DATA_W-1:0] read_data;

  inr_ingress_align #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_align (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (beat_valid),
      .i_data      (beat_data),
      .i_byte_valid(byte_valid),
      .i_plan      (plan),
      .o_head_valid(head_valid),
      .o_head_meta (head_meta),
      .i_read      (queue_read),
      .i_pop       (queue_pop),
      .o_read_data (read_data)
  );

  assign entry_free = queue_pop;

  // ============================================================================
  // Release
  // ============================================================================

  inr_ingress_release #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .DESC_DEPTH (DESC_DEPTH)
  ) u_release (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_desc_push  (hdr_push),
      .i_desc       (desc),
      .o_desc_free  (desc_free),
      .i_dec_valid  (i_dec_valid),
      .i_dec        (i_dec),
      .i_write_valid(beat_valid),
      .i_write_plan (plan),
      .i_head_valid (head_valid),
      .i_head_meta  (head_meta),
      .o_read       (queue_read),
      .o_pop        (queue_pop),
      .i_read_data  (read_data),
      .o_beat_valid (o_beat_valid),
      .i_beat_ready (i_beat_ready),
      .o_beat       (o_beat),
      .o_delivered  (o_delivered),
      .o_trunc_valid(o_trunc_valid),
      .i_trunc_ready(i_trunc_ready),
      .o_trunc      (o_trunc)
  );

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ));

  a_trunc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_trunc_valid && !i_trunc_ready |=> o_trunc_valid && $stable(
      o_trunc
  ));

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_tready);
`endif

endmodule
