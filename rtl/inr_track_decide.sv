// ==============================================================================
// inr_track_decide.sv : event decision over context and track entry
// ==============================================================================

module inr_track_decide
  import inr_pkg::*;
  import inr_pipe_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_valid,
    input  decide_in_t   i_in,
    input  track_entry_t i_track_rdata,
    // verilator lint_off UNUSEDSIGNAL
    // Only the write-back fields of the last decision feed the next one
    input  decide_t      i_last,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         i_prev_track_write,
    input  slot_t        i_prev_track_slot,
    input  track_entry_t i_prev_track,
    input  quota_t       i_unreserved,
    input  retry_count_t i_retry_budget,
    output decide_t      o_out,
    output quota_t       o_unreserved
);

  localparam logic [SEQ_W-1:0] CLOSED_MARKER = 16'd1;
  localparam logic [SEQ_W-1:0] GROUP_MARKER = 16'd0;

  // ============================================================================
  // Helpers
  // ============================================================================

  function automatic logic holds_slot(input entry_state_e state);
    return state inside {ENTRY_COLLECT, ENTRY_UPWAIT, ENTRY_RETAIN};
  endfunction

  function automatic dtype_e accumulation_type(input dtype_e dtype);
    return is_int_type(dtype) ? DT_INT32 : DT_FP32;
  endfunction

  function automatic rank_mask_t port_dest(input rank_t port);
    return rank_mask_t'(port);
  endfunction

  function automatic timer_arm_t group_arm(input group_t group, input seq_t marker);
    timer_arm_t arm;
    arm           = '0;
    arm.kind      = TIMER_GROUP;
    arm.per_group = 1'b1;
    arm.group     = group;
    arm.seq       = marker;
    return arm;
  endfunction

  function automatic timer_arm_t slot_arm(input timer_kind_e kind, input slot_t slot,
                                          input gen_t gen, input group_t group, input seq_t seq);
    timer_arm_t arm;
    arm       = '0;
    arm.kind  = kind;
    arm.slot  = slot;
    arm.gen   = gen;
    arm.group = group;
    arm.seq   = seq;
    return arm;
  endfunction

  // ============================================================================
  // Newest context and track entry
  // ============================================================================

  evt_t                        incoming;
  logic                        same_group;
  logic                        created_now;
  ctx_entry_t                  group_context;
  cfg_check_t                  check;
  logic         [WINDOW_W-1:0] index;
  logic         [WINDOW_W-1:0] index4;
  logic                        alloc_hit;
  slot_t                       slot;
  logic                        hit_last;
  logic                        hit_prev;
  track_entry_t                track;
  child_count_t                last_child;

  // Comparisons against the last event were made a stage earlier, so only
  // the selects sit between its registered result and this decision
  assign incoming = i_in.evt;
  assign same_group = i_in.same_group;
  assign created_now = same_group && i_last.created;
  assign group_context = same_group ? i_last.ctx : i_in.ctx;
  assign check = created_now ? i_in.check_create : i_in.check;
  assign last_child = created_now ? i_in.last_child_create : i_in.last_child;
  assign index = incoming.seq[WINDOW_W-1:0];
  assign index4 = index ^ WINDOW_W'(WINDOW / 2);

  // A slot that the last event allocated is not yet in i_in.ctx
  assign alloc_hit = incoming.kind == EVT_HDR && same_group && i_in.same_index && i_last.alloc;
  assign slot = alloc_hit ? i_last.alloc_slot.slot : i_in.track_slot;
  assign hit_last = i_last.valid && i_last.track_write
      && (alloc_hit || i_last.track_slot == i_in.track_slot);

  // The track read was issued in the cycle that wrote the previous entry, so
  // on hit_prev the RAM data is undefined and i_prev_track is used instead
  assign hit_prev = i_prev_track_write && i_prev_track_slot == i_in.track_slot;

  always_comb begin
    if (hit_last) track = i_last.track;
    else if (hit_prev) track = i_prev_track;
    else track = i_track_rdata;
  end

  // ============================================================================
  // Window position
  // ============================================================================

  logic          [WINDOW_W-1:0] last_low;
  logic                         last_in_window;
  logic                         last_base_idle;
  logic                         last_any_below;
  logic          [         3:0] advance;
  logic          [WINDOW_W-1:0] position;
  logic                         in_window;
  logic                         older;
  logic                         has_prev4;
  logic                         past_base;
  logic                         base_idle;
  logic                         any_below;
  window_entry_t                entry;
  entry_state_e                 state4;
  slot_t                        slot4;

  assign last_low = i_last.ctx.base[WINDOW_W-1:0];

  // Equality against the base, so no subtraction sits in the loop
  always_comb begin
    if (index >= last_low) begin
      last_in_window = incoming.seq[SEQ_W-1:WINDOW_W] == i_last.ctx.base[SEQ_W-1:WINDOW_W];
    end else begin
      last_in_window = i_in.seq_hi_less == i_last.ctx.base[SEQ_W-1:WINDOW_W];
    end

    last_base_idle = 1'b0;
    last_any_below = 1'b0;
    for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
      last_base_idle = last_base_idle || (last_low == WINDOW_W'(slot_index)
          && i_last.ctx.entries[slot_index].state == ENTRY_IDLE);
      last_any_below = last_any_below || i_last.ctx.entries[slot_index].below;
    end
  end

  assign in_window = same_group ? last_in_window : i_in.in_window;
  assign entry     = same_group ? i_last.ctx.entries[index] : i_in.entry;
  assign state4    = same_group ? i_last.ctx.entries[index4].state : i_in.state4;
  assign slot4     = same_group ? i_last.ctx.entries[index4].slot : i_in.slot4;
  assign base_idle = same_group ? last_base_idle : i_in.base_idle;
  assign any_below = same_group ? last_any_below : i_in.any_below;

  // Taken against the newest base, because the last event may have moved the
  // base past s - 4, which puts s + 4 at that entry
  assign position  = index - group_context.base[WINDOW_W-1:0];
  assign has_prev4 = in_window && position[WINDOW_W-1];
  assign past_base = in_window && position != '0;

  // The last event can have advanced the base by up to eight since the
  // distance was taken
  assign advance   = same_group ? i_last.ctx.base[3:0] - i_in.ctx.base[3:0] : 4'd0;

  always_comb begin
    if (created_now) older = i_in.older_create;
    else
      older = i_in.dist_window || (i_in.dist_older && !(i_in.dist_far && i_in.dist_low < advance));
    older = older && !in_window;
  end

  // ============================================================================
  // Releases known ahead of the decision
  // ============================================================================

  // Timer releases need nothing from the decision, so the base advance can
  // start from them early. The release of s - 4 at completion comes late and
  // selects between two advances taken in parallel.
  logic              exists;
  logic              slot_timer_hit;
  logic              retention_hit;
  logic              deadline_hit;
  logic              plain_group_timer;
  logic [WINDOW-1:0] timer_released;
  logic [WINDOW-1:0] released_keep;
  logic              prev4_open;

  assign exists = group_context.state != GROUP_FREE;
  // A slot deadline still belongs to the entry only with the same slot and
  // generation, so an event of a freed or reallocated slot is ignored
  assign slot_timer_hit = incoming.kind == EVT_TIMER && exists && in_window
      && entry.slot == incoming.slot && track.gen == incoming.gen;
  assign retention_hit = slot_timer_hit && incoming.timer == TIMER_RETENTION
      && entry.state == ENTRY_RETAIN;
  assign deadline_hit = slot_timer_hit && entry.state inside {ENTRY_COLLECT, ENTRY_UPWAIT};
  assign plain_group_timer = incoming.kind == EVT_TIMER && incoming.timer == TIMER_GROUP && exists
      && incoming.seq != CLOSED_MARKER;
  assign prev4_open = has_prev4 && state4 inside {ENTRY_RETAIN, ENTRY_ABORTED, ENTRY_IDLE};

  always_comb begin
    for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
      timer_released[slot_index] = (retention_hit && index == WINDOW_W'(slot_index))
          || (plain_group_timer && (group_context.entries[slot_index].state == ENTRY_ABORTED
          || (base_idle && any_below && group_context.base[WINDOW_W-1:0] == WINDOW_W'(slot_index))));
      released_keep[slot_index] = incoming.kind != EVT_CMD
          && (group_context.entries[slot_index].state == ENTRY_RELEASED || timer_released[slot_index]);
    end
  end

  // ============================================================================
  // Decision
  // ============================================================================

  ctx_entry_t   next_context;
  track_entry_t next_track;
  quota_t       unreserved;
  decide_t      out;
  logic         is_data;
  logic         count_ok;
  logic         candidate;
  logic         free_entry;
  logic         accept;
  logic         complete;
  logic         opened_below;
  rank_t        down_rank;
  logic         abort_now;
  logic         abort_up;
  logic         resend;
  fault_kind_e  abort_fault;

  always_comb begin
    next_context = group_context;
    next_track = track;
    unreserved = i_unreserved;
    out = '0;
    free_entry = 1'b0;
    accept = 1'b0;
    opened_below = 1'b0;
    abort_now = 1'b0;
    abort_up = 1'b0;
    resend = 1'b0;
    abort_fault = FAULT_ABORT_RECEIVED;

    is_data = incoming.opcode inside {OPC_CONTRIBUTION, OPC_RESULT};
    count_ok = !(in_window && holds_slot(entry.state)) || incoming.elem_count == track.elem_count;
    candidate = i_last.valid && i_last.alloc;
    down_rank = group_context.root ? '0 : group_context.up_rank;

    out.valid = i_valid;
    out.group = incoming.group;
    out.ctx_write = incoming.kind != EVT_RELEASE;
    out.track_slot = slot;
    out.port = incoming.port;
    out.dec_valid = incoming.kind == EVT_HDR;
    out.dec.action = DEC_DROP;
    out.alloc_index = index;
    out.alloc_seq = incoming.seq;

    // Fault record fields of the event
    out.fault.group = incoming.group;
    out.fault.seq = incoming.seq;
    out.fault.rank = incoming.kind == EVT_HDR ? incoming.rank : '0;

    // Control packet fields shared by every kind
    out.ctrl.pkt.group = incoming.group;
    out.ctrl.pkt.seq = incoming.seq;
    out.ctrl.pkt.dtype = group_context.dtype;
    out.ctrl.pkt.op = group_context.op;
    out.ctrl.parent_port = group_context.parent_port;
    out.ctrl.up_rank = group_context.up_rank;
    out.ctrl.pkt.nack_reason = NACK_NONE;

    // Reply to the sender of a packet, which is the parent for a downward one
    out.ctrl.pkt.down = !incoming.down;
    out.ctrl.pkt.rank = incoming.down ? group_context.up_rank : down_rank;
    out.ctrl.pkt.dest = incoming.down ? port_dest(group_context.parent_port) :
        port_dest(incoming.rank);

    // Send fields shared by every kind
    out.send.group = incoming.group;
    out.send.seq = incoming.seq;
    out.send.op = group_context.op;
    out.send.slot = slot;
    out.send.gen = track.gen;
    out.send.elem_count = track.elem_count;

    unique case (incoming.kind)

      // ------------------------------------------------------------------------
      // Headers
      // ------------------------------------------------------------------------
      EVT_HDR: begin
        if (!exists || (!incoming.down && !check.member) || (incoming.down && check.root)) begin
          out.fault_valid = 1'b1;
          out.fault.kind = FAULT_HDR_MEMBERSHIP;
          out.count.membership = 1'b1;
        end else if (is_data && !check.type_ok) begin
          out.fault_valid = 1'b1;
          out.fault.kind  = FAULT_HDR_TYPE;
          out.count.dtype = 1'b1;
        end else if (is_data && !check.op_ok) begin
          out.fault_valid = 1'b1;
          out.fault.kind = FAULT_HDR_OPERATOR;
          out.count.op = 1'b1;
        end else if (is_data && !count_ok) begin
          out.fault_valid = 1'b1;
          out.fault.kind = FAULT_COUNT_MISMATCH;
          out.count.count_mismatch = 1'b1;
        end else if (group_context.state == GROUP_CLOSING && group_context.closed) begin
          out.ctrl_valid = 1'b1;
          out.ctrl.pkt.opcode = OPC_NACK;
          out.ctrl.pkt.nack_reason = NACK_STALE;
          out.fault_valid = 1'b1;
          out.fault.kind = FAULT_STALE;
        end else begin
          unique case (incoming.opcode)
            OPC_CONTRIBUTION: begin
              if (incoming.down) begin
                out.count.unexpected = 1'b1;
              end else if (!in_window) begin
                out.ctrl_valid = 1'b1;
                out.ctrl.pkt.opcode = OPC_NACK;
                out.ctrl.pkt.nack_reason = older ? NACK_STALE : NACK_WINDOW;
                out.fault_valid = older;
                out.fault.kind = FAULT_STALE;
              end else begin
                unique case (entry.state)
                  ENTRY_IDLE: begin
                    if (group_context.state == GROUP_CLOSING) begin
                      out.ctrl_valid = 1'b1;
                      out.ctrl.pkt.opcode = OPC_NACK;
                      out.ctrl.pkt.nack_reason = NACK_STALE;
                      out.fault_valid = 1'b1;
                      out.fault.kind = FAULT_STALE;
                    end else if ((group_context.own_left != '0 || unreserved != '0)
                                 && i_in.cand_valid[candidate]) begin
                      out.alloc = 1'b1;
                      out.alloc_slot = i_in.cand[candidate];
                      next_context.entries[index] = '{
                          state: ENTRY_COLLECT,
                          below: 1'b1,
                          slot: i_in.cand[candidate].slot
                      };
                      next_track = '0;
                      next_track.group = incoming.group;
                      next_track.seq = incoming.seq;
                      next_track.gen = i_in.cand[candidate].gen;
                      next_track.elem_count = incoming.elem_count;
                      next_track.retries_left = i_retry_budget;
                      accept = 1'b1;
                      opened_below = 1'b1;

                      // Retry chain, or the abort deadline alone without a
                      // budget
                      out.arm_valid = 1'b1;
                      out.arm = slot_arm(
                        i_retry_budget == '0 ? TIMER_ABORT : TIMER_RETRY,
                        i_in.cand[candidate].slot,
                        i_in.cand[candidate].gen,
                        incoming.group,
                        incoming.seq
                      );
                    end else begin
                      out.ctrl_valid = 1'b1;
                      out.ctrl.pkt.opcode = OPC_NACK;
                      out.ctrl.pkt.nack_reason = NACK_NO_SLOT;
                    end
                  end
                  ENTRY_COLLECT: begin
                    if (track.bitmap[incoming.rank]) out.count.duplicate = 1'b1;
                    else accept = 1'b1;
                  end
                  ENTRY_UPWAIT: out.count.duplicate = 1'b1;
                  ENTRY_RETAIN: begin
                    if (!track.data_complete) begin
                      out.count.duplicate = 1'b1;
                    end else if (track.poison) begin
                      out.ctrl_valid = 1'b1;
                      out.ctrl_abort = 1'b1;
                      out.ctrl.pkt.opcode = OPC_ABORT;
                      out.fault_valid = 1'b1;
                      out.fault.kind = FAULT_POISONED_RETAIN;
                      out.fault.slot = entry.slot;
                    end else begin
                      out.send_valid = 1'b1;
                      out.send.kind = SEND_REPLAY;
                      out.send.dtype = group_context.dtype;
                      out.send.rank = down_rank;
                      out.send.dest = port_dest(incoming.rank);
                      out.send.flags = track.flags;
                      next_track.sends = track.sends + 1'b1;
                      out.track_write = 1'b1;
                      out.count.replay = 1'b1;
                    end
                  end
                  ENTRY_ABORTED: begin
                    out.ctrl_valid = 1'b1;
                    out.ctrl_abort = 1'b1;
                    out.ctrl.pkt.opcode = OPC_ABORT;
                  end
                  default: begin
                    out.ctrl_valid = 1'b1;
                    out.ctrl.pkt.opcode = OPC_NACK;
                    out.ctrl.pkt.nack_reason = NACK_STALE;
                    out.fault_valid = 1'b1;
                    out.fault.kind = FAULT_STALE;
                  end
                endcase
              end
            end

            OPC_RESULT: begin
              if (incoming.down && in_window && entry.state == ENTRY_UPWAIT) begin
                out.dec = '{
                    action: DEC_STORE,
                    slot: slot,
                    gen: track.gen,
                    child_count: group_context.child_count,
                    dtype: group_context.dtype
                };
                out.send_valid = 1'b1;
                out.send.kind = SEND_RESULT_MCAST;
                out.send.dtype = group_context.dtype;
                out.send.rank = down_rank;
                out.send.multicast = 1'b1;
                out.send.dest = group_context.children;
                out.send.flags = incoming.flags;
                next_context.entries[index].state = ENTRY_RETAIN;
                next_track.flags = incoming.flags;
                next_track.data_complete = 1'b0;
                next_track.sends = track.sends + 1'b1;
                out.track_write = 1'b1;
                out.arm_valid = 1'b1;
                out.arm = slot_arm(TIMER_RETENTION, slot, track.gen, incoming.group, incoming.seq);
              end else begin
                out.count.unexpected = 1'b1;
              end
            end

            OPC_RETX_REQUEST: begin
              if (!incoming.down) begin
                out.count.unexpected = 1'b1;
              end else if (in_window && entry.state == ENTRY_UPWAIT && track.data_complete) begin
                resend = 1'b1;
              end else if (in_window && entry.state == ENTRY_IDLE) begin
                out.ctrl_valid = 1'b1;
                out.ctrl.pkt.opcode = OPC_RETX_REQUEST;
                out.ctrl.pkt.down = 1'b1;
                out.ctrl.pkt.rank = down_rank;
                out.ctrl.pkt.multicast = 1'b1;
                out.ctrl.pkt.dest = group_context.children;
              end else begin
                out.count.unexpected = 1'b1;
              end
            end

            // No slot or window reasons wait for the next retry
            OPC_NACK: begin
              if (incoming.down && in_window && entry.state == ENTRY_UPWAIT) begin
                if (incoming.nack_reason == NACK_STALE) begin
                  abort_now   = 1'b1;
                  abort_fault = FAULT_ABORT_RECEIVED;
                end
              end else begin
                out.count.unexpected = 1'b1;
              end
            end

            // A child's ABORT opens an IDLE entry from below, the parent's
            // does not
            OPC_ABORT: begin
              if (in_window && entry.state inside {ENTRY_IDLE, ENTRY_COLLECT, ENTRY_UPWAIT}) begin
                abort_now = 1'b1;
                abort_up = !incoming.down;
                abort_fault = FAULT_ABORT_RECEIVED;
                opened_below = !incoming.down && entry.state == ENTRY_IDLE;
              end else begin
                out.count.unexpected = 1'b1;
              end
            end

            default: out.count.unexpected = 1'b1;
          endcase
        end
      end

      // ------------------------------------------------------------------------
      // Send-done
      // ------------------------------------------------------------------------

      // Every send-done returns its reference to the slot. It changes the
      // operation only while the entry still holds it in the phase that
      // started the send.
      EVT_DONE: begin
        out.track_write  = 1'b1;
        next_track.sends = track.sends - 1'b1;
        if (next_track.sends == '0 && track.free_pending) begin
          out.free_valid = 1'b1;
          out.free_slot = '{slot: slot, gen: track.gen};
          next_track.free_pending = 1'b0;
        end

        if (exists && in_window && entry.slot == incoming.slot && track.gen == incoming.gen
            && ((incoming.send_kind == SEND_UP_PARTIAL && entry.state == ENTRY_UPWAIT)
             || (incoming.send_kind inside {SEND_ROOT_MCAST, SEND_RESULT_MCAST}
                 && entry.state == ENTRY_RETAIN))) begin
          if (incoming.poisoned) begin
            abort_now = 1'b1;
            abort_up = entry.state != ENTRY_RETAIN;
            abort_fault = FAULT_POISON;
          end else if (incoming.sent) begin
            next_track.data_complete = 1'b1;
            if (incoming.send_kind == SEND_ROOT_MCAST) next_track.flags = incoming.flags;
          end
        end
      end

      // ------------------------------------------------------------------------
      // Truncation and memory errors
      // ------------------------------------------------------------------------
      EVT_SLOT: begin
        if (exists && in_window && holds_slot(
                entry.state
            ) && entry.slot == incoming.slot && track.gen == incoming.gen) begin
          if (entry.state == ENTRY_RETAIN) begin
            if (incoming.slot_evt == SLOT_EVT_TRUNCATED) begin
              out.fault_valid = 1'b1;
              out.fault.kind  = FAULT_TRUNCATED;
              out.fault.slot  = incoming.slot;
            end else begin
              next_track.poison = 1'b1;
              out.track_write   = 1'b1;
            end
          end else begin
            abort_now = 1'b1;
            abort_up = 1'b1;
            abort_fault = incoming.slot_evt == SLOT_EVT_TRUNCATED ? FAULT_TRUNCATED : FAULT_POISON;
          end
        end
      end

      // ------------------------------------------------------------------------
      // Timers
      // ------------------------------------------------------------------------

      // The group deadline releases every ABORTED entry, and an IDLE base
      // entry once an entry past it was opened from below
      EVT_TIMER: begin
        if (retention_hit) free_entry = 1'b1;

        // Retries share one budget across COLLECT and UPWAIT. A retry in
        // UPWAIT before the partial has left keeps its unit.
        if (deadline_hit && incoming.timer == TIMER_ABORT) begin
          abort_now   = 1'b1;
          abort_up    = 1'b1;
          abort_fault = FAULT_ABORT_TIMEOUT;
        end
        if (deadline_hit && incoming.timer == TIMER_RETRY && track.retries_left != '0) begin
          if (entry.state == ENTRY_COLLECT) begin
            next_track.retries_left = track.retries_left - 1'b1;
            out.track_write = 1'b1;
            out.ctrl_valid = 1'b1;
            out.ctrl.pkt.opcode = OPC_RETX_REQUEST;
            out.ctrl.pkt.down = 1'b1;
            out.ctrl.pkt.rank = down_rank;
            out.ctrl.pkt.multicast = 1'b1;
            out.ctrl.pkt.dest = group_context.children & ~track.bitmap;
          end else if (track.data_complete) begin
            next_track.retries_left = track.retries_left - 1'b1;
            resend = 1'b1;
          end
        end
        if (incoming.timer == TIMER_GROUP && exists && incoming.seq == CLOSED_MARKER) begin
          if (group_context.state == GROUP_CLOSING && group_context.closed) begin
            next_context.state = GROUP_FREE;
            unreserved = unreserved + group_context.quota;
          end
        end
        for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
          if (timer_released[slot_index]) next_context.entries[slot_index].state = ENTRY_RELEASED;
        end
      end

      // ------------------------------------------------------------------------
      // Group check after a deadline that could not be armed at once
      // ------------------------------------------------------------------------
      EVT_CHECK: begin
        if (exists && !group_context.closed && base_idle && any_below) begin
          out.arm_valid = 1'b1;
          out.arm = group_arm(incoming.group, GROUP_MARKER);
        end
      end

      // ------------------------------------------------------------------------
      // Group commands
      // ------------------------------------------------------------------------
      EVT_CMD: begin
        out.rsp_valid  = 1'b1;
        out.rsp.status = CMD_OK;
        unique case (incoming.cmd)
          CMD_CREATE: begin
            if (group_context.state == GROUP_ACTIVE) begin
              out.rsp.status = CMD_EXISTS;
            end else if (group_context.state == GROUP_CLOSING) begin
              out.rsp.status = CMD_CLOSING;
            end else if (incoming.children == '0 || 3'(incoming.dtype) > 3'(DT_INT32) || 2'(incoming.op) > 2'(OP_MAX))
            begin
              out.rsp.status = CMD_BAD_CONFIG;
            end else if (incoming.quota > unreserved) begin
              out.rsp.status = CMD_NO_QUOTA;
            end else begin
              next_context = '0;
              next_context.state = GROUP_ACTIVE;
              next_context.children = incoming.children;
              next_context.child_count = incoming.child_count;
              next_context.parent_port = incoming.parent_port;
              next_context.up_rank = incoming.up_rank;
              next_context.root = incoming.root;
              next_context.dtype = incoming.dtype;
              next_context.op = incoming.op;
              next_context.quota = incoming.quota;
              next_context.own_left = incoming.quota;
              next_context.base = incoming.seq;
              unreserved = unreserved - incoming.quota;
              out.created = 1'b1;
            end
          end
          CMD_DESTROY: begin
            if (group_context.state == GROUP_ACTIVE) next_context.state = GROUP_CLOSING;
            else if (group_context.state == GROUP_CLOSING) out.rsp.status = CMD_CLOSING;
            else out.rsp.status = CMD_NOT_FOUND;
          end
          default: ;
        endcase
      end

      // ------------------------------------------------------------------------
      // Slot release after the operation let go of it
      // ------------------------------------------------------------------------
      EVT_RELEASE: begin
        out.track_write = 1'b1;
        if (track.sends == '0) begin
          out.free_valid = 1'b1;
          out.free_slot = '{slot: slot, gen: track.gen};
          next_track.free_pending = 1'b0;
        end else begin
          next_track.free_pending = 1'b1;
        end
        out.arm_valid = 1'b1;
        out.arm = '{
            kind: TIMER_RETENTION,
            per_group: 1'b0,
            slot: slot,
            gen: track.gen,
            group: '0,
            seq: '0,
            disarm: 1'b1
        };
      end

      default: ;
    endcase

    // --------------------------------------------------------------------------
    // Upward resend from the slot
    // --------------------------------------------------------------------------
    if (resend) begin
      out.send_valid = 1'b1;
      out.send.kind = SEND_RESEND;
      out.send.dtype = accumulation_type(group_context.dtype);
      out.send.rank = group_context.up_rank;
      out.send.dest = port_dest(group_context.parent_port);
      next_track.sends = track.sends + 1'b1;
      out.track_write = 1'b1;
      out.count.resend = 1'b1;
    end

    // --------------------------------------------------------------------------
    // Accepted contribution and completion
    // --------------------------------------------------------------------------

    // The child count less one is compared, so no increment sits ahead of it
    complete = accept && (out.alloc ? last_child == '0 : track.arrived == last_child);

    if (accept) begin
      out.dec = '{
          action: DEC_MERGE,
          slot: next_context.entries[index].slot,
          gen: next_track.gen,
          child_count: group_context.child_count,
          dtype: group_context.dtype
      };
      next_track.bitmap[incoming.rank] = 1'b1;
      next_track.arrived = next_track.arrived + 1'b1;
      out.track_write = 1'b1;
      out.track_slot = next_context.entries[index].slot;
    end

    if (complete) begin
      next_track.data_complete = 1'b0;
      next_track.sends = next_track.sends + 1'b1;
      out.send_valid = 1'b1;
      out.send.slot = next_context.entries[index].slot;
      out.send.gen = next_track.gen;
      out.send.elem_count = next_track.elem_count;
      if (group_context.root) begin
        next_context.entries[index].state = ENTRY_RETAIN;
        out.send.kind = SEND_ROOT_MCAST;
        out.send.dtype = group_context.dtype;
        out.send.rank = '0;
        out.send.multicast = 1'b1;
        out.send.dest = group_context.children;
        out.arm_valid = 1'b1;
        out.arm = slot_arm(
          TIMER_RETENTION,
          next_context.entries[index].slot,
          next_track.gen,
          incoming.group,
          incoming.seq
        );
      end else begin
        next_context.entries[index].state = ENTRY_UPWAIT;
        out.send.kind = SEND_UP_PARTIAL;
        out.send.dtype = accumulation_type(group_context.dtype);
        out.send.rank = group_context.up_rank;
        out.send.dest = port_dest(group_context.parent_port);
      end
    end

    // --------------------------------------------------------------------------
    // Abort of the event's operation
    // --------------------------------------------------------------------------
    if (abort_now) begin
      free_entry = holds_slot(entry.state);
      next_context.entries[index].state = ENTRY_ABORTED;
      next_context.entries[index].below = entry.below || opened_below;
      out.ctrl_valid = 1'b1;
      out.ctrl_abort = 1'b1;
      out.ctrl.pkt.opcode = OPC_ABORT;
      out.ctrl.pkt.down = 1'b1;
      out.ctrl.pkt.rank = down_rank;
      out.ctrl.pkt.multicast = 1'b1;
      out.ctrl.pkt.dest = group_context.children;
      out.ctrl.with_up = abort_up && !group_context.root;
      out.fault_valid = 1'b1;
      out.fault.kind = abort_fault;
      out.fault.slot = holds_slot(entry.state) ? entry.slot : '0;
      out.arm_valid = 1'b1;
      out.arm = group_arm(incoming.group, GROUP_MARKER);
      out.count.aborted = 1'b1;
    end

    // --------------------------------------------------------------------------
    // Group deadline for an IDLE base entry
    // --------------------------------------------------------------------------

    // An entry past an IDLE base opened from below arms the group deadline.
    // An abort arms it anyway. A root completion arms its retention deadline
    // in the same cycle, so the group deadline then follows from a check
    // event.
    if (opened_below && past_base && base_idle && !abort_now) begin
      if (out.arm_valid) begin
        out.check_valid = 1'b1;
      end else begin
        out.arm_valid = 1'b1;
        out.arm = group_arm(incoming.group, GROUP_MARKER);
      end
    end

    out.track = next_track;
  end

  // ============================================================================
  // Quota accounting, base advance and closed period
  // ============================================================================

  // Every child has now proven receipt of the result of s - 4, or has closed
  // it without ever opening it here
  logic release4;
  logic free_prev4;

  assign release4   = complete && prev4_open;
  assign free_prev4 = release4 && state4 == ENTRY_RETAIN;

  logic                            release_any;
  logic                            apply;
  logic       [SEQ_W-WINDOW_W-1:0] base_high_next;
  ctx_entry_t                      settled;
  logic                            closed_start;
  decide_t                         final_out;

  assign release_any = free_entry || free_prev4;
  assign apply = incoming.kind != EVT_RELEASE && next_context.state != GROUP_FREE;
  assign base_high_next = same_group ? i_last.ctx.base[SEQ_W-1:WINDOW_W] + 1'b1
                                     : i_in.base_high_next;

  inr_track_window u_window (
      .i_apply         (apply),
      .i_ctx           (next_context),
      .i_own_left      (group_context.own_left),
      .i_shared_held   (group_context.shared_held),
      .i_unreserved    (i_unreserved),
      .i_unreserved_evt(unreserved),
      .i_alloc         (out.alloc),
      .i_release       (release_any),
      .i_release4      (release4),
      .i_index4        (index4),
      .i_released      (released_keep),
      .i_base_high_next(base_high_next),
      .o_ctx           (settled),
      .o_closed_start  (closed_start),
      .o_unreserved    (o_unreserved)
  );

  always_comb begin
    final_out = out;
    final_out.release_valid = release_any;
    final_out.release_slot = free_entry ? entry.slot : slot4;
    final_out.ctx = settled;
    if (closed_start) begin
      final_out.ctx.closed = 1'b1;
      final_out.arm_valid  = 1'b1;
      final_out.arm        = group_arm(incoming.group, CLOSED_MARKER);
    end
    final_out.rsp.state = final_out.ctx.state;
  end

  assign o_out = final_out;

  // ============================================================================
  // Assertions
  // ============================================================================

`ifndef SYNTHESIS
  logic uses_entry_slot;

  assign uses_entry_slot = i_valid && incoming.kind == EVT_HDR && group_context.state != GROUP_FREE && in_window
      && holds_slot(
      entry.state
  );

  a_entry_slot_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) uses_entry_slot |-> entry.slot == slot);

  a_alloc_bypassed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && alloc_hit |-> hit_last);

  a_send_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && incoming.kind == EVT_DONE |-> track.sends != '0);

  a_send_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && out.send_valid |-> next_track.sends != '0);

  a_quota_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && incoming.kind != EVT_RELEASE && next_context.state != GROUP_FREE
      |-> o_unreserved <= quota_t'(SLOTS) && settled.own_left <= next_context.quota);

  // One arm per event, and a closed group never gets the plain group deadline
  a_one_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && closed_start |-> !out.arm_valid && !out.check_valid);

  a_closed_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && group_context.closed && out.arm_valid && out.arm.per_group |-> out.arm.seq == CLOSED_MARKER);

  // IDLE entries are never marked opened from below
  for (genvar slot_index = 0; slot_index < WINDOW; slot_index++) begin : g_below_assert
    a_idle_not_below :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && settled.state != GROUP_FREE && settled.entries[slot_index].state == ENTRY_IDLE
        |-> !settled.entries[slot_index].below);
  end

  logic [WINDOW-1:0] released_state;

  always_comb begin
    for (int slot_index = 0; slot_index < WINDOW; slot_index++) begin
      released_state[slot_index] = next_context.entries[slot_index].state == ENTRY_RELEASED
          || (release4 && index4 == WINDOW_W'(slot_index));
    end
  end

  // Commands release nothing, and a base entry is never left RELEASED
  a_released_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && apply && incoming.kind != EVT_CMD |-> released_state == (released_keep
      | (release4 ? WINDOW'(1) << index4 : '0)));

  a_base_not_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && exists |-> group_context.entries[group_context.base[WINDOW_W-1:0]].state != ENTRY_RELEASED);

  // A retry asks only children that have not contributed, and spends budget
  // that is there
  a_request_missing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && incoming.kind == EVT_TIMER && out.ctrl_valid && !out.ctrl_abort
      |-> out.ctrl.pkt.dest != '0 && (out.ctrl.pkt.dest & track.bitmap) == '0);

  a_budget_spent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && incoming.kind == EVT_TIMER && next_track.retries_left != track.retries_left
      |-> track.retries_left != '0 && next_track.retries_left == track.retries_left - 1'b1);

  c_track_written_at_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && hit_prev && !hit_last);

  a_release_holds_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && free_entry |-> !free_prev4);
`endif

endmodule
