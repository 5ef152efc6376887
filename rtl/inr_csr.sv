// ==============================================================================
// inr_csr.sv : AXI4-Lite register file and group commands
// ==============================================================================

module inr_csr
  import inr_pkg::*;
#(
    parameter int SLOT_COUNT = SLOTS,
    localparam int ADDR_W = 12,
    localparam int DATA_W = 32,
    localparam int STRB_W = DATA_W / 8,
    localparam int RESP_W = 2,
    localparam int LEVEL_W = $clog2(FAULT_QUEUE_DEPTH) + 1,
    localparam int INDEX_W = 6
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_init_done,
    input  logic                   i_awvalid,
    output logic                   o_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits 1:0 of a byte address are ignored
    input  logic     [ ADDR_W-1:0] i_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_wvalid,
    output logic                   o_wready,
    input  logic     [ DATA_W-1:0] i_wdata,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every write is a full word, so WSTRB is ignored
    input  logic     [ STRB_W-1:0] i_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   o_bvalid,
    input  logic                   i_bready,
    output logic     [ RESP_W-1:0] o_bresp,
    input  logic                   i_arvalid,
    output logic                   o_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits 1:0 of a byte address are ignored
    input  logic     [ ADDR_W-1:0] i_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   o_rvalid,
    input  logic                   i_rready,
    output logic     [ DATA_W-1:0] o_rdata,
    output logic     [ RESP_W-1:0] o_rresp,
    output logic                   o_cmd_valid,
    input  logic                   i_cmd_ready,
    output cmd_t                   o_cmd,
    input  logic                   i_cmd_rsp_valid,
    input  cmd_rsp_t               i_cmd_rsp,
    output time_t                  o_timeout,
    output logic     [        3:0] o_retries,
    output time_t                  o_retention,
    output logic                   o_fault_pop,
    input  logic                   i_fault_head_valid,
    input  fault_t                 i_fault_head,
    input  logic     [LEVEL_W-1:0] i_fault_level,
    input  logic     [ DATA_W-1:0] i_fault_overflow,
    output logic     [INDEX_W-1:0] o_counter_index,
    input  logic     [ DATA_W-1:0] i_counter_value,
    output logic                   o_irq_enable,
    input  logic                   i_irq
);

  // ============================================================================
  // Register map
  // ============================================================================

  localparam logic [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [ADDR_W-1:0] ADDR_CONFIG = 12'h004;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [ADDR_W-1:0] ADDR_TIMEOUT = 12'h010;
  localparam logic [ADDR_W-1:0] ADDR_RETRIES = 12'h014;
  localparam logic [ADDR_W-1:0] ADDR_RETENTION = 12'h018;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h024;
  localparam logic [ADDR_W-1:0] ADDR_GRP_ID = 12'h100;
  localparam logic [ADDR_W-1:0] ADDR_GRP_CHILDREN_LO = 12'h104;
  localparam logic [ADDR_W-1:0] ADDR_GRP_CHILDREN_HI = 12'h108;
  localparam logic [ADDR_W-1:0] ADDR_GRP_CONFIG = 12'h10C;
  localparam logic [ADDR_W-1:0] ADDR_GRP_QUOTA = 12'h110;
  localparam logic [ADDR_W-1:0] ADDR_GRP_CMD = 12'h114;
  localparam logic [ADDR_W-1:0] ADDR_GRP_STATUS = 12'h118;
  localparam logic [ADDR_W-1:0] ADDR_GRP_BASE = 12'h11C;
  localparam logic [ADDR_W-1:0] ADDR_FAULT_HEAD0 = 12'h200;
  localparam logic [ADDR_W-1:0] ADDR_FAULT_HEAD1 = 12'h204;
  localparam logic [ADDR_W-1:0] ADDR_FAULT_HEAD2 = 12'h208;
  localparam logic [ADDR_W-1:0] ADDR_FAULT_POP = 12'h20C;
  localparam logic [ADDR_W-1:0] ADDR_FAULT_LEVEL = 12'h210;
  localparam logic [ADDR_W-1:0] ADDR_FAULT_OVERFLOW = 12'h214;
  localparam logic [ADDR_W-1:0] ADDR_COUNTER = 12'h300;

  localparam int COUNTERS = 25;
  localparam int COUNTER_PAGE_LSB = 8;

  // Constants and reset values
  localparam logic [DATA_W-1:0] BLOCK_ID = 32'h494E_5201;
  localparam logic [DATA_W-1:0] BLOCK_CONFIG = {16'(GROUPS), 16'(SLOT_COUNT)};
  localparam time_t TIMEOUT_RESET = 4096;
  localparam time_t RETENTION_RESET = 16384;
  localparam logic [3:0] RETRIES_RESET = 4'd3;

  // GRP_CONFIG fields
  localparam int CFG_PARENT_LSB = 0;
  localparam int CFG_UP_RANK_LSB = 8;
  localparam int CFG_ROOT_BIT = 16;
  localparam int CFG_TYPE_LSB = 20;
  localparam int CFG_OP_LSB = 24;

  // GRP_STATUS fields
  localparam int STAT_BUSY_BIT = 0;
  localparam int STAT_STATUS_LSB = 4;
  localparam int STAT_STATE_LSB = 8;

  // FAULT_HEAD fields
  localparam int HEAD_VALID_BIT = 31;
  localparam int HEAD_KIND_LSB = 24;
  localparam int HEAD_SLOT_LSB = 16;

  localparam int QUOTA_W = 10;
  localparam int CMD_KIND_W = 2;

  localparam logic [RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam logic [RESP_W-1:0] RESP_SLVERR = 2'b10;

  function automatic logic is_counter(input logic [ADDR_W-1:2] word);
    return word[ADDR_W-1:COUNTER_PAGE_LSB] == ADDR_COUNTER[ADDR_W-1:COUNTER_PAGE_LSB] &&
        int'(word[COUNTER_PAGE_LSB-1:2]) < COUNTERS;
  endfunction

  function automatic time_t clamp_time(input logic [DATA_W-1:0] value);
    return (value < DATA_W'(MIN_TIMEOUT)) ? time_t'(MIN_TIMEOUT) : time_t'(value);
  endfunction

  // Four times a time value, two bits wider so that nothing wraps
  function automatic logic [TIME_W+1:0] times_four(input time_t value);
    return {value, 2'b00};
  endfunction

  // ============================================================================
  // Registers
  // ============================================================================

  time_t                      timeout_r;
  logic         [        3:0] retries_r;
  time_t                      retention_r;
  logic                       irq_enable_r;

  group_t                     grp_id_r;
  rank_mask_t                 grp_children_r;
  rank_t                      grp_parent_r;
  rank_t                      grp_up_rank_r;
  logic                       grp_root_r;
  logic         [        2:0] grp_dtype_r;
  logic         [        1:0] grp_op_r;
  logic         [QUOTA_W-1:0] grp_quota_r;
  seq_t                       grp_base_r;

  logic                       cmd_valid_r;
  cmd_t                       cmd_r;
  logic                       busy_r;
  cmd_status_e                status_r;
  group_state_e               state_r;
  logic                       fault_pop_r;

  assign o_timeout    = timeout_r;
  assign o_retries    = retries_r;
  assign o_retention  = retention_r;
  assign o_irq_enable = irq_enable_r;
  assign o_cmd_valid  = cmd_valid_r;
  assign o_cmd        = cmd_r;
  assign o_fault_pop  = fault_pop_r;

  // ============================================================================
  // Write channels
  // ============================================================================

  logic              aw_valid_r;
  logic [ADDR_W-1:0] aw_addr_r;
  logic              w_valid_r;
  logic [DATA_W-1:0] w_data_r;
  logic              b_valid_r;
  logic [RESP_W-1:0] b_resp_r;
  logic              write_exec;

  // Ready and BVALID are gated by the reset input, because their registers
  // clear only at the first reset edge. Both are then low in every cycle of
  // reset and ready rises in the first cycle after it.
  assign o_awready  = i_rst_n && !aw_valid_r && !b_valid_r;
  assign o_wready   = i_rst_n && !w_valid_r && !b_valid_r;
  assign write_exec = aw_valid_r && w_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
      b_valid_r  <= 1'b0;
    end else begin
      if (i_awvalid && o_awready) aw_valid_r <= 1'b1;
      else if (write_exec) aw_valid_r <= 1'b0;

      if (i_wvalid && o_wready) w_valid_r <= 1'b1;
      else if (write_exec) w_valid_r <= 1'b0;

      if (write_exec) b_valid_r <= 1'b1;
      else if (i_bready) b_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_awvalid && o_awready) aw_addr_r <= {i_awaddr[ADDR_W-1:2], 2'b00};
    if (i_wvalid && o_wready) w_data_r <= i_wdata;
  end

  assign o_bvalid = i_rst_n && b_valid_r;
  assign o_bresp  = b_resp_r;

  // ============================================================================
  // Register writes
  // ============================================================================

  logic write_known;
  logic write_cmd;
  logic write_refused;
  logic write_low;
  logic timeout_refused;
  logic retention_refused;
  logic time_refused;

  always_comb begin
    unique case (aw_addr_r)
      ADDR_ID, ADDR_CONFIG, ADDR_STATUS, ADDR_TIMEOUT, ADDR_RETRIES, ADDR_RETENTION,
      ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_GRP_ID, ADDR_GRP_CHILDREN_LO,
      ADDR_GRP_CHILDREN_HI, ADDR_GRP_CONFIG, ADDR_GRP_QUOTA, ADDR_GRP_CMD, ADDR_GRP_STATUS,
      ADDR_GRP_BASE, ADDR_FAULT_HEAD0, ADDR_FAULT_HEAD1, ADDR_FAULT_HEAD2, ADDR_FAULT_POP, ADDR_FAULT_LEVEL,
      ADDR_FAULT_OVERFLOW:
      write_known = 1'b1;
      default: write_known = is_counter(aw_addr_r[ADDR_W-1:2]);
    endcase
  end

  assign write_cmd = write_exec && aw_addr_r == ADDR_GRP_CMD && !busy_r &&
      w_data_r[CMD_KIND_W-1:0] != '0;

  // Retention of at least four timeouts, compared after the lower limit.
  // Both limits are compared in parallel and the write data only selects.
  assign write_low = w_data_r < DATA_W'(MIN_TIMEOUT);
  assign timeout_refused = write_low ? times_four(
      time_t'(MIN_TIMEOUT)
  ) > (TIME_W + 2)'(retention_r) : times_four(
      w_data_r
  ) > (TIME_W + 2)'(retention_r);
  assign retention_refused = write_low ? (TIME_W + 2)'(MIN_TIMEOUT) < times_four(
      timeout_r
  ) : (TIME_W + 2)'(w_data_r) < times_four(
      timeout_r
  );
  assign time_refused = (aw_addr_r == ADDR_TIMEOUT && timeout_refused)
      || (aw_addr_r == ADDR_RETENTION && retention_refused);

  assign write_refused = !write_known || (aw_addr_r == ADDR_GRP_CMD && busy_r) || time_refused;

  // Write response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_resp_r <= RESP_OKAY;
    else if (write_exec) b_resp_r <= write_refused ? RESP_SLVERR : RESP_OKAY;
  end

  // Configuration and staging
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timeout_r      <= TIMEOUT_RESET;
      retries_r      <= RETRIES_RESET;
      retention_r    <= RETENTION_RESET;
      irq_enable_r   <= 1'b0;
      grp_id_r       <= '0;
      grp_children_r <= '0;
      grp_parent_r   <= '0;
      grp_up_rank_r  <= '0;
      grp_root_r     <= 1'b0;
      grp_dtype_r    <= '0;
      grp_op_r       <= '0;
      grp_quota_r    <= '0;
      grp_base_r     <= '0;
    end else if (write_exec) begin
      unique case (aw_addr_r)
        ADDR_TIMEOUT:         if (!timeout_refused) timeout_r <= clamp_time(w_data_r);
        ADDR_RETRIES:         retries_r <= w_data_r[3:0];
        ADDR_RETENTION:       if (!retention_refused) retention_r <= clamp_time(w_data_r);
        ADDR_IRQ_ENABLE:      irq_enable_r <= w_data_r[0];
        ADDR_GRP_ID:          grp_id_r <= w_data_r[GROUP_W-1:0];
        ADDR_GRP_CHILDREN_LO: grp_children_r[DATA_W-1:0] <= w_data_r;
        ADDR_GRP_CHILDREN_HI: grp_children_r[RANKS-1:DATA_W] <= w_data_r;
        ADDR_GRP_CONFIG: begin
          grp_parent_r  <= w_data_r[CFG_PARENT_LSB+:RANK_W];
          grp_up_rank_r <= w_data_r[CFG_UP_RANK_LSB+:RANK_W];
          grp_root_r    <= w_data_r[CFG_ROOT_BIT];
          grp_dtype_r   <= w_data_r[CFG_TYPE_LSB+:3];
          grp_op_r      <= w_data_r[CFG_OP_LSB+:2];
        end
        ADDR_GRP_QUOTA:       grp_quota_r <= w_data_r[QUOTA_W-1:0];
        ADDR_GRP_BASE:        grp_base_r <= w_data_r[SEQ_W-1:0];
        default:              ;
      endcase
    end
  end

  // ============================================================================
  // Group commands
  // ============================================================================

  localparam int CMD_QUOTA_W = $bits(cmd_r.quota);

  logic [CMD_QUOTA_W-1:0] cmd_quota;

  // A command quota field narrower than the register saturates
  if (CMD_QUOTA_W >= QUOTA_W) begin : g_quota_fits
    assign cmd_quota = CMD_QUOTA_W'(grp_quota_r);
  end else begin : g_quota_saturates
    assign cmd_quota = (grp_quota_r >> CMD_QUOTA_W) != '0 ? '1 : grp_quota_r[CMD_QUOTA_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
      busy_r      <= 1'b0;
      status_r    <= CMD_OK;
      state_r     <= GROUP_FREE;
    end else begin
      if (write_cmd) begin
        cmd_valid_r <= 1'b1;
        busy_r      <= 1'b1;
        status_r    <= CMD_OK;
        state_r     <= GROUP_FREE;
      end else begin
        if (i_cmd_ready) cmd_valid_r <= 1'b0;
        if (i_cmd_rsp_valid) begin
          busy_r   <= 1'b0;
          status_r <= i_cmd_rsp.status;
          state_r  <= i_cmd_rsp.state;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_cmd) begin
      cmd_r.kind        <= cmd_kind_e'(w_data_r[CMD_KIND_W-1:0]);
      cmd_r.group       <= grp_id_r;
      cmd_r.children    <= grp_children_r;
      cmd_r.parent_port <= grp_parent_r;
      cmd_r.up_rank     <= grp_up_rank_r;
      cmd_r.root        <= grp_root_r;
      cmd_r.dtype       <= dtype_e'(grp_dtype_r);
      cmd_r.op          <= op_e'(grp_op_r);
      cmd_r.quota       <= cmd_quota;
      cmd_r.base        <= grp_base_r;
    end
  end

  // ============================================================================
  // Fault pop
  // ============================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fault_pop_r <= 1'b0;
    else fault_pop_r <= write_exec && aw_addr_r == ADDR_FAULT_POP && i_fault_head_valid;
  end

  // ============================================================================
  // Read channels
  // ============================================================================

  logic              ar_valid_r;
  logic [ADDR_W-1:0] ar_addr_r;
  logic              read_wait_r;
  logic [DATA_W-1:0] read_data_r;
  logic              read_counter_r;
  logic [RESP_W-1:0] read_resp_r;
  logic              r_valid_r;
  logic [DATA_W-1:0] r_data_r;
  logic [RESP_W-1:0] r_resp_r;
  logic [DATA_W-1:0] read_data;
  logic              read_known;

  assign o_arready       = i_rst_n && !ar_valid_r && !read_wait_r && !r_valid_r;
  assign o_counter_index = ar_addr_r[COUNTER_PAGE_LSB-1:2];

  always_comb begin
    read_data  = '0;
    read_known = 1'b1;
    unique case (ar_addr_r)
      ADDR_ID:              read_data = BLOCK_ID;
      ADDR_CONFIG:          read_data = BLOCK_CONFIG;
      ADDR_STATUS:          read_data[0] = i_init_done;
      ADDR_TIMEOUT:         read_data = timeout_r;
      ADDR_RETRIES:         read_data[3:0] = retries_r;
      ADDR_RETENTION:       read_data = retention_r;
      ADDR_IRQ_STATUS:      read_data[0] = i_fault_head_valid;
      ADDR_IRQ_ENABLE:      read_data[0] = irq_enable_r;
      ADDR_GRP_ID:          read_data[GROUP_W-1:0] = grp_id_r;
      ADDR_GRP_CHILDREN_LO: read_data = grp_children_r[DATA_W-1:0];
      ADDR_GRP_CHILDREN_HI: read_data = grp_children_r[RANKS-1:DATA_W];
      ADDR_GRP_CONFIG: begin
        read_data[CFG_PARENT_LSB+:RANK_W]  = grp_parent_r;
        read_data[CFG_UP_RANK_LSB+:RANK_W] = grp_up_rank_r;
        read_data[CFG_ROOT_BIT]            = grp_root_r;
        read_data[CFG_TYPE_LSB+:3]         = grp_dtype_r;
        read_data[CFG_OP_LSB+:2]           = grp_op_r;
      end
      ADDR_GRP_QUOTA:       read_data[QUOTA_W-1:0] = grp_quota_r;
      ADDR_GRP_BASE:        read_data[SEQ_W-1:0] = grp_base_r;
      ADDR_GRP_CMD:         read_data = '0;
      ADDR_GRP_STATUS: begin
        read_data[STAT_BUSY_BIT]      = busy_r;
        read_data[STAT_STATUS_LSB+:4] = status_r;
        read_data[STAT_STATE_LSB+:2]  = state_r;
      end
      ADDR_FAULT_HEAD0: begin
        read_data[HEAD_VALID_BIT]   = i_fault_head_valid;
        read_data[HEAD_KIND_LSB+:5] = i_fault_head.kind;
        read_data[GROUP_W-1:0]      = i_fault_head.group;
      end
      ADDR_FAULT_HEAD1: begin
        read_data[SEQ_W-1:0]             = i_fault_head.seq;
        read_data[HEAD_SLOT_LSB+:SLOT_W] = i_fault_head.slot;
      end
      ADDR_FAULT_HEAD2:     read_data[RANK_W-1:0] = i_fault_head.rank;
      ADDR_FAULT_POP:       read_data = '0;
      ADDR_FAULT_LEVEL:     read_data[LEVEL_W-1:0] = i_fault_level;
      ADDR_FAULT_OVERFLOW:  read_data = i_fault_overflow;
      default:              read_known = is_counter(ar_addr_r[ADDR_W-1:2]);
    endcase

    // The head fields read as zero while the queue is empty
    if (!i_fault_head_valid && ar_addr_r inside {ADDR_FAULT_HEAD0, ADDR_FAULT_HEAD1,
                                                 ADDR_FAULT_HEAD2}) begin
      read_data = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r  <= 1'b0;
      read_wait_r <= 1'b0;
      r_valid_r   <= 1'b0;
    end else begin
      if (i_arvalid && o_arready) ar_valid_r <= 1'b1;
      else ar_valid_r <= 1'b0;

      read_wait_r <= ar_valid_r;

      if (read_wait_r) r_valid_r <= 1'b1;
      else if (i_rready) r_valid_r <= 1'b0;
    end
  end

  // The counter value arrives one cycle after its index, so every read
  // takes a second stage to pick it up.
  always_ff @(posedge i_clk) begin
    if (i_arvalid && o_arready) ar_addr_r <= {i_araddr[ADDR_W-1:2], 2'b00};
    if (ar_valid_r) begin
      read_data_r    <= read_data;
      read_counter_r <= is_counter(ar_addr_r[ADDR_W-1:2]);
      read_resp_r    <= read_known ? RESP_OKAY : RESP_SLVERR;
    end
    if (read_wait_r) r_data_r <= read_counter_r ? i_counter_value : read_data_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) r_resp_r <= RESP_OKAY;
    else if (read_wait_r) r_resp_r <= read_resp_r;
  end

  // Gated as BVALID is
  assign o_rvalid = i_rst_n && r_valid_r;
  assign o_rdata  = r_data_r;
  assign o_rresp  = r_resp_r;

  // ============================================================================
  // Assertions
  // ============================================================================

  if (SLOT_COUNT < 1 || SLOT_COUNT > SLOTS) begin : g_slot_count_check
    $error("inr_csr: SLOT_COUNT must be from 1 to SLOTS");
  end

`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bresp
  ));

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid && !i_rready |=> o_rvalid && $stable(
      {o_rdata, o_rresp}
  ));

  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && !i_cmd_ready |=> o_cmd_valid && $stable(
      o_cmd
  ));

  a_cmd_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid |-> busy_r);

  a_rsp_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_rsp_valid |-> busy_r && !o_cmd_valid);

  a_pop_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault_pop |-> i_fault_head_valid);

  a_write_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_exec |-> !b_valid_r);

  a_read_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {ar_valid_r, read_wait_r, r_valid_r}
  ));

  a_irq_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_irq |-> $past(
      i_fault_head_valid && irq_enable_r
  ));

  a_config_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      timeout_r >= time_t'(MIN_TIMEOUT) && retention_r >= time_t'(MIN_TIMEOUT));

  a_retention_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (TIME_W + 2)'(retention_r) >= times_four(
      timeout_r
  ));
`endif

endmodule
