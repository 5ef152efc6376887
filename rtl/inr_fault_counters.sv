// ==============================================================================
// inr_fault_counters.sv : event counters with pipelined increments
// ==============================================================================

module inr_fault_counters
  import inr_pkg::*;
#(
    localparam int INDEX_W   = 6,
    localparam int COUNTER_W = 32
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  ingress_count_t [    PORTS-1:0] i_ingress_count,
    input  bank_count_t    [    BANKS-1:0] i_bank_count,
    input  pipe_count_t                    i_pipe_count,
    input  egress_count_t                  i_egress_count,
    input  logic           [  INDEX_W-1:0] i_index,
    output logic           [COUNTER_W-1:0] o_value
);

  localparam int COUNTERS = 25;

  // A header-error counter takes one pulse per ingress and one from the
  // event pipeline in the same cycle
  localparam int STEP_W = $clog2(PORTS + 2);

  // ============================================================================
  // Counter indices
  // ============================================================================

  localparam int CNT_ECC_CORRECTED = 0;
  localparam int CNT_ECC_UNCORRECTABLE = 1;
  localparam int CNT_STALE_BEATS = 2;
  localparam int CNT_HDR_CRC = 3;
  localparam int CNT_HDR_LENGTH = 4;
  localparam int CNT_HDR_OPCODE = 5;
  localparam int CNT_HDR_TYPE = 6;
  localparam int CNT_HDR_OPERATOR = 7;
  localparam int CNT_HDR_COUNT = 8;
  localparam int CNT_HDR_MEMBERSHIP = 9;
  localparam int CNT_COUNT_MISMATCH = 10;
  localparam int CNT_TRUNCATED = 11;
  localparam int CNT_OVERLENGTH = 12;
  localparam int CNT_NACK_NO_SLOT = 13;
  localparam int CNT_NACK_WINDOW = 14;
  localparam int CNT_NACK_STALE = 15;
  localparam int CNT_DUPLICATES = 16;
  localparam int CNT_CTRL_DROPPED = 17;
  localparam int CNT_UNEXPECTED = 18;
  localparam int CNT_REPLAYS = 19;
  localparam int CNT_ABORTS = 20;
  localparam int CNT_RETX_REQUESTS = 21;
  localparam int CNT_RESENDS = 22;
  localparam int CNT_SEND_DROPPED = 23;
  localparam int CNT_DISCARDS = 24;

  // ============================================================================
  // Pulse counts
  // ============================================================================

  logic [COUNTERS-1:0][STEP_W-1:0] step_nxt;
  logic [COUNTERS-1:0][STEP_W-1:0] step_r;

  always_comb begin
    step_nxt = '0;

    // Banks
    for (int bank = 0; bank < BANKS; bank++) begin
      step_nxt[CNT_ECC_CORRECTED] += STEP_W'(i_bank_count[bank].corrected);
      step_nxt[CNT_ECC_UNCORRECTABLE] += STEP_W'(i_bank_count[bank].uncorrectable);
      step_nxt[CNT_STALE_BEATS] += STEP_W'(i_bank_count[bank].stale_beat);
    end

    // Ingresses
    for (int port = 0; port < PORTS; port++) begin
      step_nxt[CNT_HDR_CRC] += STEP_W'(i_ingress_count[port].crc);
      step_nxt[CNT_HDR_LENGTH] += STEP_W'(i_ingress_count[port].length);
      step_nxt[CNT_HDR_OPCODE] += STEP_W'(i_ingress_count[port].opcode);
      step_nxt[CNT_HDR_TYPE] += STEP_W'(i_ingress_count[port].dtype);
      step_nxt[CNT_HDR_OPERATOR] += STEP_W'(i_ingress_count[port].op);
      step_nxt[CNT_HDR_COUNT] += STEP_W'(i_ingress_count[port].count);
      step_nxt[CNT_HDR_MEMBERSHIP] += STEP_W'(i_ingress_count[port].membership);
      step_nxt[CNT_TRUNCATED] += STEP_W'(i_ingress_count[port].truncated);
      step_nxt[CNT_OVERLENGTH] += STEP_W'(i_ingress_count[port].overlength);
    end

    // Event pipeline
    step_nxt[CNT_HDR_TYPE] += STEP_W'(i_pipe_count.dtype);
    step_nxt[CNT_HDR_OPERATOR] += STEP_W'(i_pipe_count.op);
    step_nxt[CNT_HDR_MEMBERSHIP] += STEP_W'(i_pipe_count.membership);
    step_nxt[CNT_COUNT_MISMATCH] = STEP_W'(i_pipe_count.count_mismatch);
    step_nxt[CNT_NACK_NO_SLOT]   = STEP_W'(i_pipe_count.nack_no_slot);
    step_nxt[CNT_NACK_WINDOW]    = STEP_W'(i_pipe_count.nack_window);
    step_nxt[CNT_NACK_STALE]     = STEP_W'(i_pipe_count.nack_stale);
    step_nxt[CNT_DUPLICATES]     = STEP_W'(i_pipe_count.duplicate);
    step_nxt[CNT_CTRL_DROPPED]   = STEP_W'(i_pipe_count.ctrl_dropped);
    step_nxt[CNT_UNEXPECTED]     = STEP_W'(i_pipe_count.unexpected);
    step_nxt[CNT_ABORTS]         = STEP_W'(i_pipe_count.aborted);
    step_nxt[CNT_RETX_REQUESTS]  = STEP_W'(i_pipe_count.retx_request);

    // Egress. Replays and resends count when the egress takes them, not when
    // the pipeline decides them, because one may be dropped for want of a
    // send context.
    step_nxt[CNT_REPLAYS]        = STEP_W'(i_egress_count.replay);
    step_nxt[CNT_RESENDS]        = STEP_W'(i_egress_count.resend);
    step_nxt[CNT_SEND_DROPPED]   = STEP_W'(i_egress_count.send_dropped);
    step_nxt[CNT_DISCARDS]       = STEP_W'(i_egress_count.discard);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) step_r <= '0;
    else step_r <= step_nxt;
  end

  // ============================================================================
  // Counters
  // ============================================================================

  logic [COUNTERS-1:0][COUNTER_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= '0;
    else begin
      for (int index = 0; index < COUNTERS; index++) begin
        count_r[index] <= count_r[index] + COUNTER_W'(step_r[index]);
      end
    end
  end

  // ============================================================================
  // Read
  // ============================================================================

  logic [COUNTER_W-1:0] value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) value_r <= '0;
    else if (int'(i_index) < COUNTERS) value_r <= count_r[i_index];
    else value_r <= '0;
  end

  assign o_value = value_r;

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_ingress_count, i_bank_count, i_pipe_count, i_egress_count, i_index}
  ));

  a_step_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[CNT_HDR_TYPE] <= STEP_W'(PORTS + 1) && step_r[CNT_ECC_CORRECTED] <= STEP_W'(BANKS));
`endif

endmodule
