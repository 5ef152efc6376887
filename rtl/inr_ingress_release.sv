// ==============================================================================
// inr_ingress_release.sv : decision-driven payload release and widening
// ==============================================================================

module inr_ingress_release
  import inr_pkg::*;
  import inr_ingress_pkg::*;
#(
    parameter int QUEUE_DEPTH = 32,
    parameter int DESC_DEPTH  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Accepted headers and their decisions
    input  logic          i_desc_push,
    input  ingress_desc_t i_desc,
    output logic          o_desc_free,
    input  logic          i_dec_valid,
    input  decision_t     i_dec,

    // Payload queue writes
    input logic        i_write_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the entry and end flags of a plan are needed here
    input write_plan_t i_write_plan,
    /* verilator lint_on UNUSEDSIGNAL */

    // Payload queue head
    input  logic                          i_head_valid,
    input  entry_meta_t                   i_head_meta,
    output logic                          o_read,
    output logic                          o_pop,
    input  logic        [AXIS_DATA_W-1:0] i_read_data,

    // Element beats
    output logic  o_beat_valid,
    input  logic  i_beat_ready,
    output beat_t o_beat,
    output logic  o_delivered,

    // Truncation events
    output logic      o_trunc_valid,
    input  logic      i_trunc_ready,
    output slot_evt_t o_trunc
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 1);

  // ============================================================================
  // Header and decision queues
  // ============================================================================

  logic                                     desc_valid;
  ingress_desc_t                            desc_head;
  logic                                     desc_ready;
  logic                                     dec_valid;
  decision_t                                dec_head;
  logic                                     dec_ready;
  logic                                     load;
  logic          [$clog2(DESC_DEPTH+1)-1:0] desc_count;
  logic          [$clog2(DESC_DEPTH+1)-1:0] dec_count;

  inr_fifo #(
      .DEPTH(DESC_DEPTH),
      .T    (ingress_desc_t)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_desc_push),
      .o_ready(desc_ready),
      .i_data (i_desc),
      .o_valid(desc_valid),
      .i_ready(load),
      .o_data (desc_head),
      .o_count(desc_count)
  );

  inr_fifo #(
      .DEPTH(DESC_DEPTH),
      .T    (decision_t)
  ) u_dec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_dec_valid),
      .o_ready(dec_ready),
      .i_data (i_dec),
      .o_valid(dec_valid),
      .i_ready(load),
      .o_data (dec_head),
      .o_count(dec_count)
  );

  assign o_desc_free = load;

  // ============================================================================
  // Payload queue copy
  // ============================================================================

  // The level and the last and truncation flags of the payload queue are kept
  // here as well, built from its write plans with its own push timing. The
  // read, pop and descriptor decisions then start from flops, because the
  // queue head reaches this unit with no time left in the cycle.
  logic                   write_lo;
  logic                   write_hi;
  logic [    INDEX_W-1:0] write_ptr_r;
  logic [    INDEX_W-1:0] hi_index;
  logic [            1:0] push_r;
  logic [    INDEX_W-1:0] read_ptr_r;
  logic [    LEVEL_W-1:0] level_r;
  logic [QUEUE_DEPTH-1:0] entry_last_r;
  logic [QUEUE_DEPTH-1:0] entry_trunc_r;
  logic                   head_valid;
  logic                   head_last;
  logic                   head_trunc;

  assign write_lo = i_write_valid && i_write_plan.wr_lo;
  assign write_hi = i_write_valid && i_write_plan.wr_hi;
  assign hi_index = write_ptr_r + INDEX_W'(write_lo);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      push_r      <= '0;
      read_ptr_r  <= '0;
      level_r     <= '0;
    end else begin
      write_ptr_r <= hi_index + INDEX_W'(write_hi);
      push_r      <= 2'(write_lo) + 2'(write_hi);
      if (o_pop) read_ptr_r <= read_ptr_r + 1'b1;
      level_r <= level_r + LEVEL_W'(push_r) - LEVEL_W'(o_pop);
    end
  end

  // Flags are written a cycle ahead of the queue's own. Entry credits keep
  // every write off the entries still counted, so only the level needs the
  // queue's timing.
  always_ff @(posedge i_clk) begin
    if (write_lo) begin
      entry_last_r[write_ptr_r]  <= i_write_plan.lo_last;
      entry_trunc_r[write_ptr_r] <= i_write_plan.lo_last && i_write_plan.trunc;
    end
    if (write_hi) begin
      entry_last_r[hi_index]  <= 1'b1;
      entry_trunc_r[hi_index] <= i_write_plan.trunc;
    end
  end

  assign head_valid = level_r != '0;
  assign head_last  = entry_last_r[read_ptr_r];
  assign head_trunc = entry_trunc_r[read_ptr_r];

  // ============================================================================
  // Current packet
  // ============================================================================

  logic                            cur_valid_r;
  ingress_desc_t                   cur_desc_r;
  decision_t                       cur_dec_r;
  beat_idx_t                       beat_r;
  logic          [    CHUNK_W-1:0] chunk_r;
  logic                            pad_r;
  logic                            trunc_r;

  logic                            release_beats;
  logic          [    CHUNK_W-1:0] chunk_last;
  logic          [   QUARTERS-1:0] chunk_quarters;
  logic                            final_beat;
  logic                            room;
  logic                            trunc_now;
  logic                            issue;
  logic                            issue_pad;
  logic                            entry_done;
  logic                            done;
  logic                            trunc_push;
  logic                            trunc_space;

  logic                            r1_valid_r;
  logic                            r2_valid_r;
  logic          [OUT_COUNT_W-1:0] out_count;

  assign release_beats = cur_desc_r.payload && cur_dec_r.action != DEC_DROP;
  assign final_beat = beat_r == cur_desc_r.last_beat;
  assign room = 32'(out_count) + 32'(r1_valid_r) + 32'(r2_valid_r) < OUT_DEPTH;
  assign trunc_now = trunc_r || (head_last && head_trunc);

  always_comb begin
    unique case (elem_bytes_log2(
        cur_desc_r.dtype
    ))
      3'd2: chunk_last = 2'd0;
      3'd1: chunk_last = 2'd1;
      default: chunk_last = 2'd3;
    endcase

    unique case (elem_bytes_log2(
        cur_desc_r.dtype
    ))
      3'd2: chunk_quarters = 4'b1111;
      3'd1: chunk_quarters = chunk_r[0] ? 4'b1100 : 4'b0011;
      default: chunk_quarters = 4'b0001 << chunk_r;
    endcase
  end

  always_comb begin
    issue      = 1'b0;
    issue_pad  = 1'b0;
    o_read     = 1'b0;
    o_pop      = 1'b0;
    entry_done = 1'b0;
    done       = 1'b0;
    trunc_push = 1'b0;

    if (cur_valid_r) begin
      if (!cur_desc_r.payload) begin
        done = 1'b1;
      end else if (!release_beats) begin
        // Dropped payload leaves at one entry per cycle
        if (head_valid) begin
          o_pop = 1'b1;
          done  = head_last;
        end
      end else if (pad_r) begin
        if (room && (!final_beat || trunc_space)) begin
          issue      = 1'b1;
          issue_pad  = 1'b1;
          done       = final_beat;
          trunc_push = final_beat;
        end
      end else if (head_valid && room && (!final_beat || !trunc_now || trunc_space)) begin
        issue      = 1'b1;
        o_read     = 1'b1;
        entry_done = chunk_r == chunk_last || final_beat;
        o_pop      = entry_done;
        done       = final_beat;
        trunc_push = final_beat && trunc_now;
      end
    end
  end

  assign load = (!cur_valid_r || done) && desc_valid && dec_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      beat_r      <= '0;
      chunk_r     <= '0;
      pad_r       <= 1'b0;
      trunc_r     <= 1'b0;
    end else begin
      if (load) cur_valid_r <= 1'b1;
      else if (done) cur_valid_r <= 1'b0;

      if (done) begin
        beat_r  <= '0;
        chunk_r <= '0;
        pad_r   <= 1'b0;
        trunc_r <= 1'b0;
      end else if (issue) begin
        beat_r  <= beat_r + 1'b1;
        chunk_r <= entry_done ? '0 : chunk_r + 1'b1;
        if (o_pop && head_last) begin
          pad_r   <= 1'b1;
          trunc_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      cur_desc_r <= desc_head;
      cur_dec_r  <= dec_head;
    end
  end

  // ============================================================================
  // Read, chunk select and widening
  // ============================================================================

  beat_meta_t                   issue_meta;
  beat_meta_t                   r1_meta_r;
  logic                         r1_pad_r;
  logic       [    CHUNK_W-1:0] r1_chunk_r;
  dtype_e                       r1_dtype_r;
  beat_meta_t                   r2_meta_r;
  logic       [AXIS_DATA_W-1:0] entry;
  logic       [BEAT_DATA_W-1:0] chunk_data;
  lanes_t                       widened;

  always_comb begin
    issue_meta.slot        = cur_dec_r.slot;
    issue_meta.gen         = cur_dec_r.gen;
    issue_meta.beat        = beat_r;
    issue_meta.op          = cur_desc_r.op;
    issue_meta.is_int      = is_int_type(cur_desc_r.dtype);
    issue_meta.dtype       = cur_dec_r.dtype;
    issue_meta.store       = cur_dec_r.action == DEC_STORE;
    issue_meta.child_count = cur_dec_r.child_count;
    issue_meta.poison      = issue_pad || |(i_head_meta.missing & chunk_quarters);
    issue_meta.strb        = 1'b1;
    issue_meta.stai        = '0;
    issue_meta.endi        = final_beat ? cur_desc_r.endi : LANE_IDX_W'(LANES - 1);
    issue_meta.last        = final_beat ? 2'b11 : 2'b00;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= issue;
      r2_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      r1_meta_r  <= issue_meta;
      r1_pad_r   <= issue_pad;
      r1_chunk_r <= chunk_r;
      r1_dtype_r <= cur_desc_r.dtype;
    end
    if (r1_valid_r) r2_meta_r <= r1_meta_r;
  end

  always_comb begin
    entry = r1_pad_r ? '0 : i_read_data;
    unique case (elem_bytes_log2(
        r1_dtype_r
    ))
      3'd2: chunk_data = entry;
      3'd1: chunk_data = BEAT_DATA_W'(entry[r1_chunk_r[0]*(BEAT_DATA_W/2)+:BEAT_DATA_W/2]);
      default: chunk_data = BEAT_DATA_W'(entry[r1_chunk_r*(BEAT_DATA_W/4)+:BEAT_DATA_W/4]);
    endcase
  end

  inr_widen u_widen (
      .i_clk  (i_clk),
      .i_dtype(r1_dtype_r),
      .i_data (chunk_data),
      .o_lanes(widened)
  );

  // ============================================================================
  // Output queue
  // ============================================================================

  // Metadata and lanes are queued apart, in step, to keep each array within
  // the 4,096 bits that the layout flow accepts as flops
  logic meta_ready;
  logic data_ready;
  logic data_valid;

  inr_fifo #(
      .DEPTH(OUT_DEPTH),
      .T    (beat_meta_t)
  ) u_out_meta_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r2_valid_r),
      .o_ready(meta_ready),
      .i_data (r2_meta_r),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (o_beat.meta),
      .o_count(out_count)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  inr_fifo #(
      .DEPTH(OUT_DEPTH),
      .T    (lanes_t)
  ) u_out_data_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r2_valid_r),
      .o_ready(data_ready),
      .i_data (widened),
      .o_valid(data_valid),
      .i_ready(i_beat_ready),
      .o_data (o_beat.data),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_delivered <= 1'b0;
    else o_delivered <= o_beat_valid && i_beat_ready && o_beat.meta.last[0];
  end

  // ============================================================================
  // Truncation events
  // ============================================================================

  slot_evt_t trunc_evt;

  assign trunc_evt.kind = SLOT_EVT_TRUNCATED;
  assign trunc_evt.slot = cur_dec_r.slot;
  assign trunc_evt.gen  = cur_dec_r.gen;

  // The event queue level is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  inr_fifo #(
      .DEPTH(2),
      .T    (slot_evt_t)
  ) u_trunc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(trunc_push),
      .o_ready(trunc_space),
      .i_data (trunc_evt),
      .o_valid(o_trunc_valid),
      .i_ready(i_trunc_ready),
      .o_data (o_trunc),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  a_head_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_valid == head_valid &&
      (!head_valid || {i_head_meta.last, i_head_meta.trunc} == {head_last, head_trunc}));

  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_push |-> desc_ready);

  a_decision_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> dec_ready);

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r2_valid_r |-> meta_ready && data_ready);

  a_out_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_valid == o_beat_valid);

  a_header_only_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && !desc_head.payload |-> dec_head.action == DEC_DROP);

  // A decision always belongs to a header whose descriptor is still queued
  a_decision_follows_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_count <= desc_count);

  a_decision_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid |-> i_dec.action inside {DEC_DROP, DEC_MERGE, DEC_STORE});

  a_final_in_last_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && !issue_pad && final_beat |-> i_head_meta.last);

  a_early_end_truncated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop && release_beats && i_head_meta.last && !final_beat |-> i_head_meta.trunc);

  a_trunc_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trunc_push |-> trunc_space);

  // Queue data is taken only in the cycle after its read
  a_read_data_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r1_valid_r && !r1_pad_r |-> $past(
      o_read
  ));
`endif

endmodule
