// ==============================================================================
// inr_ingress_parse.sv : ingress input register, header checks and queues
// ==============================================================================

module inr_ingress_parse
  import inr_pkg::*;
  import inr_ingress_pkg::*;
#(
    parameter  int PORT_ID     = 0,
    parameter  int QUEUE_DEPTH = 32,
    parameter  int DESC_DEPTH  = 8,
    localparam int QCREDIT_W   = $clog2(QUEUE_DEPTH + 1),
    localparam int DCREDIT_W   = $clog2(DESC_DEPTH + 1)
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

    // Credits returned by the release side
    input logic i_entry_free,
    input logic i_desc_free,

    // Beat and its write plan
    output logic                          o_valid,
    output logic        [AXIS_DATA_W-1:0] o_data,
    output logic        [AXIS_KEEP_W-1:0] o_byte_valid,
    output write_plan_t                   o_plan,

    // Descriptors and counters
    output logic           o_hdr_push,
    output ingress_desc_t  o_desc,
    output ingress_count_t o_count,

    // Header and fault queues
    output logic   o_hdr_valid,
    input  logic   i_hdr_ready,
    output hdr_t   o_hdr,
    output logic   o_fault_valid,
    input  logic   i_fault_ready,
    output fault_t o_fault,
    output logic   o_fault_lost
);

  localparam int HDR_W = HDR_BYTES * 8;
  localparam int FAULT_DEPTH = 4;

  // ============================================================================
  // Input register and credits
  // ============================================================================

  logic                   tready_r;
  logic                   tready_nxt;
  logic                   accept;
  logic                   sop_r;
  logic                   sop_nxt;
  logic                   tail_split;
  logic [            1:0] reserve;
  logic [  QCREDIT_W-1:0] entry_credit_r;
  logic [  QCREDIT_W-1:0] entry_credit_nxt;
  logic [  DCREDIT_W-1:0] desc_credit_r;
  logic [  DCREDIT_W-1:0] desc_credit_nxt;
  logic [            1:0] entry_return_r;
  logic                   desc_return_r;

  logic                   s0_valid_r;
  logic                   s0_sop_r;
  logic                   s0_last_r;
  logic [            1:0] s0_reserve_r;
  logic [AXIS_DATA_W-1:0] s0_data_r;
  logic [AXIS_KEEP_W-1:0] s0_keep_r;

  assign accept = i_tvalid & tready_r;
  assign o_tready = tready_r;

  // A last beat with bytes above the header offset can fill two entries
  assign tail_split = i_tlast & !sop_r & i_tkeep[HDR_BYTES];
  assign reserve = accept ? (tail_split ? 2'd2 : 2'd1) : 2'd0;
  assign sop_nxt = accept ? i_tlast : sop_r;

  always_comb begin
    entry_credit_nxt = entry_credit_r - QCREDIT_W'(reserve) + QCREDIT_W'(entry_return_r) +
        QCREDIT_W'(i_entry_free);
    desc_credit_nxt = desc_credit_r - DCREDIT_W'(accept & sop_r) + DCREDIT_W'(desc_return_r) +
        DCREDIT_W'(i_desc_free);
    tready_nxt = i_init_done && entry_credit_nxt >= QCREDIT_W'(2) &&
        (!sop_nxt || desc_credit_nxt != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r       <= 1'b0;
      sop_r          <= 1'b1;
      entry_credit_r <= QCREDIT_W'(QUEUE_DEPTH);
      desc_credit_r  <= DCREDIT_W'(DESC_DEPTH);
      s0_valid_r     <= 1'b0;
    end else begin
      tready_r       <= tready_nxt;
      sop_r          <= sop_nxt;
      entry_credit_r <= entry_credit_nxt;
      desc_credit_r  <= desc_credit_nxt;
      s0_valid_r     <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      s0_sop_r     <= sop_r;
      s0_last_r    <= i_tlast;
      s0_reserve_r <= reserve;
      s0_data_r    <= i_tdata;
      s0_keep_r    <= i_tkeep;
    end
  end

  // ============================================================================
  // CRC, field checks and packet geometry
  // ============================================================================

  // Reserved header fields are ignored on receipt
  /* verilator lint_off UNUSEDSIGNAL */
  wire_hdr_t                       s0_wire;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [               31:0] crc_calc;
  logic      [               15:0] s0_count;
  logic      [   ELEM_COUNT_W-1:0] s0_elems;
  logic      [PAYLOAD_BYTES_W-1:0] payload_bytes;
  logic      [PAYLOAD_BYTES_W-1:0] end_byte;
  logic      [PAYLOAD_BYTES_W-1:0] last_byte;
  logic      [PAYLOAD_BYTES_W-1:0] payload_last;
  logic                            payload_op;

  assign s0_wire    = wire_hdr_t'(s0_data_r[HDR_W-1:0]);
  assign crc_calc   = crc32c_header(s0_data_r[CRC_BYTES*8-1:0]);
  assign s0_count   = s0_wire.elem_count;
  assign s0_elems   = s0_count[ELEM_COUNT_W-1:0];
  assign payload_op = s0_wire.opcode == OPC_CONTRIBUTION || s0_wire.opcode == OPC_RESULT;

  always_comb begin
    payload_bytes = '0;
    if (payload_op) begin
      payload_bytes = PAYLOAD_BYTES_W'(s0_elems) << elem_bytes_log2(dtype_e'(s0_wire.dtype));
    end
    end_byte     = payload_bytes + PAYLOAD_BYTES_W'(HDR_BYTES);
    last_byte    = end_byte - 1'b1;
    payload_last = payload_bytes - 1'b1;
  end

  logic                           s1_valid_r;
  logic                           s1_sop_r;
  logic                           s1_last_r;
  logic [                    1:0] s1_reserve_r;
  logic [        AXIS_DATA_W-1:0] s1_data_r;
  logic [        AXIS_KEEP_W-1:0] s1_keep_r;
  logic [                   31:0] s1_crc_r;
  logic                           s1_contig_r;
  logic                           s1_opcode_ok_r;
  logic                           s1_member_ok_r;
  logic                           s1_payload_r;
  logic                           s1_type_ok_r;
  logic                           s1_op_ok_r;
  logic                           s1_count_ok_r;
  logic [       BEAT_COUNT_W-1:0] s1_end_beat_r;
  logic [$clog2(AXIS_KEEP_W)-1:0] s1_end_off_r;
  logic [       BEAT_COUNT_W-1:0] s1_last_beat_r;
  logic [$clog2(AXIS_KEEP_W)-1:0] s1_last_off_r;
  logic [         BEAT_IDX_W-1:0] s1_last_entry_r;
  logic [        ENTRY_REM_W-1:0] s1_rem_r;
  logic [                    2:0] s1_size_log2_r;
  logic [         BEAT_IDX_W-1:0] s1_final_beat_r;
  logic [         LANE_IDX_W-1:0] s1_endi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= s0_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid_r) begin
      s1_sop_r        <= s0_sop_r;
      s1_last_r       <= s0_last_r;
      s1_reserve_r    <= s0_reserve_r;
      s1_data_r       <= s0_data_r;
      s1_keep_r       <= s0_keep_r;
      s1_crc_r        <= crc_calc;
      s1_contig_r     <= ~|(~s0_keep_r[AXIS_KEEP_W-2:0] & s0_keep_r[AXIS_KEEP_W-1:1]);
      s1_opcode_ok_r  <= s0_wire.opcode >= OPC_CONTRIBUTION && s0_wire.opcode <= OPC_NACK;
      s1_member_ok_r  <= s0_wire.group < 16'(GROUPS) && s0_wire.rank < 8'(RANKS);
      s1_payload_r    <= payload_op;
      s1_type_ok_r    <= s0_wire.dtype <= DT_INT32;
      s1_op_ok_r      <= s0_wire.op <= OP_MAX;
      s1_count_ok_r   <= s0_count != '0 && s0_count <= 16'(MAX_ELEMENTS);
      s1_end_beat_r   <= BEAT_COUNT_W'(end_byte >> $clog2(AXIS_KEEP_W));
      s1_end_off_r    <= end_byte[$clog2(AXIS_KEEP_W)-1:0];
      s1_last_beat_r  <= BEAT_COUNT_W'(last_byte >> $clog2(AXIS_KEEP_W));
      s1_last_off_r   <= last_byte[$clog2(AXIS_KEEP_W)-1:0];
      s1_last_entry_r <= BEAT_IDX_W'(payload_last >> $clog2(ENTRY_BYTES));
      s1_rem_r        <= ENTRY_REM_W'(payload_last[$clog2(ENTRY_BYTES)-1:0]) + 1'b1;
      s1_size_log2_r  <= elem_bytes_log2(dtype_e'(s0_wire.dtype));
      s1_final_beat_r <= BEAT_IDX_W'((s0_elems - 1'b1) >> LANE_IDX_W);
      s1_endi_r       <= LANE_IDX_W'(s0_elems - 1'b1);
    end
  end

  // ============================================================================
  // Verdict, packet state and write plan
  // ============================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  wire_hdr_t   s1_wire;
  /* verilator lint_on UNUSEDSIGNAL */
  fault_kind_e verdict;
  logic        pass;

  assign s1_wire = wire_hdr_t'(s1_data_r[HDR_W-1:0]);

  // First failing check wins
  always_comb begin
    verdict = FAULT_HDR_LENGTH;
    pass    = 1'b0;
    if (!s1_keep_r[HDR_BYTES-1] || (!s1_last_r && !s1_keep_r[AXIS_KEEP_W-1]) || !s1_contig_r) begin
      verdict = FAULT_HDR_LENGTH;
    end else if (s1_crc_r != s1_wire.crc) begin
      verdict = FAULT_HDR_CRC;
    end else if (!s1_opcode_ok_r) begin
      verdict = FAULT_HDR_OPCODE;
    end else if (!s1_member_ok_r) begin
      verdict = FAULT_HDR_MEMBERSHIP;
    end else if (s1_payload_r && !s1_type_ok_r) begin
      verdict = FAULT_HDR_TYPE;
    end else if (s1_payload_r && !s1_op_ok_r) begin
      verdict = FAULT_HDR_OPERATOR;
    end else if (s1_payload_r && !s1_count_ok_r) begin
      verdict = FAULT_HDR_COUNT;
    end else begin
      pass = 1'b1;
    end
  end

  // Packet state
  logic                                  pkt_live_r;
  logic                                  pkt_payload_r;
  logic                                  pkt_over_r;
  logic        [       BEAT_COUNT_W-1:0] pkt_beat_r;
  logic        [       BEAT_COUNT_W-1:0] pkt_end_beat_r;
  logic        [$clog2(AXIS_KEEP_W)-1:0] pkt_end_off_r;
  logic        [       BEAT_COUNT_W-1:0] pkt_last_beat_r;
  logic        [$clog2(AXIS_KEEP_W)-1:0] pkt_last_off_r;
  logic        [         BEAT_IDX_W-1:0] pkt_last_entry_r;
  logic        [        ENTRY_REM_W-1:0] pkt_rem_r;
  logic        [                    2:0] pkt_size_log2_r;
  group_t                                pkt_group_r;
  seq_t                                  pkt_seq_r;
  rank_t                                 pkt_rank_r;

  // Current beat against its packet
  logic                                  live;
  logic                                  payload;
  logic                                  over_seen;
  logic        [       BEAT_COUNT_W-1:0] beat;
  logic        [       BEAT_COUNT_W-1:0] end_beat;
  logic        [$clog2(AXIS_KEEP_W)-1:0] end_off;
  logic        [       BEAT_COUNT_W-1:0] last_beat;
  logic        [$clog2(AXIS_KEEP_W)-1:0] last_off;
  logic        [       BEAT_COUNT_W-1:0] last_entry;
  logic        [                    2:0] size_log2;
  logic                                  framing_bad;
  logic        [        AXIS_KEEP_W-1:0] keep_eff;
  logic                                  last_eff;
  logic                                  over_hit;
  logic                                  short_end;
  logic        [        AXIS_KEEP_W-1:0] byte_valid;
  write_plan_t                           plan;

  always_comb begin
    live        = s1_sop_r ? pass : pkt_live_r;
    payload     = s1_sop_r ? s1_payload_r : pkt_payload_r;
    over_seen   = s1_sop_r ? 1'b0 : pkt_over_r;
    beat        = s1_sop_r ? '0 : pkt_beat_r;
    end_beat    = s1_sop_r ? s1_end_beat_r : pkt_end_beat_r;
    end_off     = s1_sop_r ? s1_end_off_r : pkt_end_off_r;
    last_beat   = s1_sop_r ? s1_last_beat_r : pkt_last_beat_r;
    last_off    = s1_sop_r ? s1_last_off_r : pkt_last_off_r;
    last_entry  = BEAT_COUNT_W'(s1_sop_r ? s1_last_entry_r : pkt_last_entry_r);
    size_log2   = s1_sop_r ? s1_size_log2_r : pkt_size_log2_r;

    // A malformed beat after the header ends the packet where it stands
    framing_bad = !s1_sop_r && ((!s1_last_r && !s1_keep_r[AXIS_KEEP_W-1]) || !s1_contig_r);
    keep_eff    = framing_bad ? '0 : s1_keep_r;
    last_eff    = s1_last_r || framing_bad;

    over_hit    = (beat > end_beat && keep_eff[0]) || (beat == end_beat && keep_eff[end_off]);
    short_end   = beat < last_beat || (beat == last_beat && !keep_eff[last_off]);

    // An element counts only when its last byte arrived
    for (int byte_index = 0; byte_index < AXIS_KEEP_W; byte_index++) begin
      byte_valid[byte_index] = keep_eff[byte_index|((1<<size_log2)-1)];
    end

    plan.wr_lo = live && payload && !s1_sop_r && beat <= last_entry + 1'b1;
    plan.wr_hi = live && payload && last_eff && !framing_bad &&
        (s1_sop_r || s1_keep_r[HDR_BYTES]) && beat <= last_entry;
    plan.lo_cap = beat == last_entry + 1'b1;
    plan.hi_cap = beat == last_entry;
    plan.lo_last = plan.lo_cap || (last_eff && !plan.wr_hi);
    plan.trunc = last_eff && short_end;
    plan.rem = s1_sop_r ? s1_rem_r : pkt_rem_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_live_r <= 1'b0;
      pkt_over_r <= 1'b0;
      pkt_beat_r <= '0;
    end else if (s1_valid_r) begin
      pkt_live_r <= live && !framing_bad;
      pkt_over_r <= over_seen || over_hit;
      pkt_beat_r <= (beat == '1) ? beat : beat + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      if (s1_sop_r) begin
        pkt_payload_r    <= s1_payload_r;
        pkt_end_beat_r   <= s1_end_beat_r;
        pkt_end_off_r    <= s1_end_off_r;
        pkt_last_beat_r  <= s1_last_beat_r;
        pkt_last_off_r   <= s1_last_off_r;
        pkt_last_entry_r <= s1_last_entry_r;
        pkt_rem_r        <= s1_rem_r;
        pkt_size_log2_r  <= s1_size_log2_r;
        pkt_group_r      <= group_t'(s1_wire.group);
        pkt_seq_r        <= s1_wire.seq;
        pkt_rank_r       <= rank_t'(s1_wire.rank);
      end
    end
  end

  // ============================================================================
  // Check stage outputs
  // ============================================================================

  hdr_t           hdr;
  ingress_desc_t  desc;
  fault_t         fault;
  ingress_count_t count;
  logic           fault_push;

  always_comb begin
    hdr.opcode       = opcode_e'(s1_wire.opcode);
    hdr.down         = s1_wire.down;
    hdr.dtype        = dtype_e'(s1_wire.dtype);
    hdr.op           = op_e'(s1_wire.op);
    hdr.group        = group_t'(s1_wire.group);
    hdr.seq          = s1_wire.seq;
    hdr.rank         = rank_t'(s1_wire.rank);
    hdr.flags        = s1_wire.flags;
    hdr.elem_count   = elem_count_t'(s1_wire.elem_count);
    hdr.nack_reason  = nack_reason_e'(s1_wire.nack_reason);

    desc.payload     = s1_payload_r;
    desc.dtype       = dtype_e'(s1_wire.dtype);
    desc.op          = op_e'(s1_wire.op);
    desc.last_beat   = s1_final_beat_r;
    desc.endi        = s1_endi_r;

    fault_push       = s1_sop_r ? !pass : live && framing_bad;
    fault.kind       = s1_sop_r ? verdict : FAULT_HDR_LENGTH;
    fault.group      = s1_sop_r ? group_t'(s1_wire.group) : pkt_group_r;
    fault.seq        = s1_sop_r ? s1_wire.seq : pkt_seq_r;
    fault.slot       = '0;
    fault.rank       = s1_sop_r ? rank_t'(s1_wire.rank) : pkt_rank_r;

    count            = '0;
    count.crc        = s1_sop_r && verdict == FAULT_HDR_CRC && !pass;
    count.length     = fault_push && fault.kind == FAULT_HDR_LENGTH;
    count.opcode     = s1_sop_r && verdict == FAULT_HDR_OPCODE && !pass;
    count.dtype      = s1_sop_r && verdict == FAULT_HDR_TYPE && !pass;
    count.op         = s1_sop_r && verdict == FAULT_HDR_OPERATOR && !pass;
    count.count      = s1_sop_r && verdict == FAULT_HDR_COUNT && !pass;
    count.membership = s1_sop_r && verdict == FAULT_HDR_MEMBERSHIP && !pass;
    count.truncated  = live && payload && plan.trunc;
    count.overlength = live && over_hit && !over_seen;
  end

  logic   s2_valid_r;
  logic   fault_push_r;
  hdr_t   hdr_r;
  fault_t fault_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r     <= 1'b0;
      o_hdr_push     <= 1'b0;
      fault_push_r   <= 1'b0;
      o_count        <= '0;
      entry_return_r <= '0;
      desc_return_r  <= 1'b0;
      o_plan         <= '0;
    end else begin
      s2_valid_r     <= s1_valid_r;
      o_hdr_push     <= s1_valid_r && s1_sop_r && pass;
      fault_push_r   <= s1_valid_r && fault_push;
      o_count        <= s1_valid_r ? count : '0;
      entry_return_r <= s1_valid_r ? s1_reserve_r - 2'(plan.wr_lo) - 2'(plan.wr_hi) : 2'd0;
      desc_return_r  <= s1_valid_r && s1_sop_r && !pass;
      o_plan         <= s1_valid_r ? plan : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      o_data       <= s1_data_r;
      o_byte_valid <= byte_valid;
      hdr_r        <= hdr;
      o_desc       <= desc;
      fault_r      <= fault;
    end
  end

  assign o_valid = s2_valid_r;

  // ============================================================================
  // Header and fault queues
  // ============================================================================

  logic hdr_space;
  logic fault_space;

  // Queue levels are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  // Sized like the descriptor queue. A header holds a descriptor credit,
  // which guarantees it room here.
  inr_fifo #(
      .DEPTH(DESC_DEPTH),
      .T    (hdr_t)
  ) u_hdr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_hdr_push),
      .o_ready(hdr_space),
      .i_data (hdr_r),
      .o_valid(o_hdr_valid),
      .i_ready(i_hdr_ready),
      .o_data (o_hdr),
      .o_count()
  );

  // A record that finds the queue full is dropped, and the fault unit counts
  // it from o_fault_lost
  inr_fifo #(
      .DEPTH(FAULT_DEPTH),
      .T    (fault_t)
  ) u_fault_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fault_push_r),
      .o_ready(fault_space),
      .i_data (fault_r),
      .o_valid(o_fault_valid),
      .i_ready(i_fault_ready),
      .o_data (o_fault),
      .o_count()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // Dropped records, registered for the path to the fault unit
  logic fault_lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fault_lost_r <= 1'b0;
    else fault_lost_r <= fault_push_r && !fault_space;
  end

  assign o_fault_lost = fault_lost_r;

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_entry_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      entry_credit_r <= QCREDIT_W'(QUEUE_DEPTH));

  a_desc_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_credit_r <= DCREDIT_W'(DESC_DEPTH));

  a_accept_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> entry_credit_r >= QCREDIT_W'(2) && (!sop_r || desc_credit_r != '0));

  a_ready_needs_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tready |-> $past(i_init_done));

  a_plan_writes_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> 2'(plan.wr_lo) + 2'(plan.wr_hi) <= s1_reserve_r);

  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tvalid && !o_tready |=> i_tvalid && $stable(
      i_tdata
  ) && $stable(
      i_tkeep
  ) && $stable(
      i_tlast
  ));

  a_hdr_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_push |-> hdr_space)
  else $error("ingress %0d: header queue overflow", PORT_ID);

  a_hdr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hdr_valid && !i_hdr_ready |=> o_hdr_valid && $stable(
      o_hdr
  ));

  a_fault_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fault_valid && !i_fault_ready |=> o_fault_valid && $stable(
      o_fault
  ));

  a_fault_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fault_push_r && !fault_space |=> o_fault_lost);

  a_fault_lost_only_on_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault_lost |-> $past(
      fault_push_r && !fault_space
  ));

  c_fault_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fault_push_r && !fault_space);
`endif

endmodule
