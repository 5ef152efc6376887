// ==============================================================================
// inr_xbar_check.sv : ordering and bank checker for inr_xbar
// ==============================================================================

module inr_xbar_check
  import inr_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic       [PORTS-1:0]  i_beat_valid,
    input logic       [PORTS-1:0]  o_beat_ready,
    input beat_t      [PORTS-1:0]  i_beat,
    input logic       [BANKS-1:0]  o_bank_valid,
    input logic       [BANKS-1:0]  i_bank_ready,
    input beat_t      [BANKS-1:0]  o_bank_beat
);

  // The bank from the memory layout, kept apart from the package function
  function automatic int bank_select(input slot_t slot, input beat_idx_t beat);
    return (int'(slot) + int'(beat)) % BANKS;
  endfunction

  // ============================================================================
  // Reference streams per ingress and bank
  // ============================================================================

  beat_t model_q[PORTS][BANKS][$];
  logic  [BANKS-1:0] known;
  int    source     [BANKS];
  int    out_bank   [BANKS];

  // The output names no ingress, so a bank beat is matched with the oldest
  // beat of each ingress for that bank. Beats of two ingresses that are
  // equal in every bit are interchangeable, which the match allows.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      out_bank[bank] = bank_select(o_bank_beat[bank].meta.slot, o_bank_beat[bank].meta.beat);
      known[bank]    = 1'b0;
      source[bank]   = 0;
      for (int port = PORTS - 1; port >= 0; port--) begin
        if (model_q[port][bank].size() != 0 && model_q[port][bank][0] == o_bank_beat[bank]) begin
          known[bank]  = 1'b1;
          source[bank] = port;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        for (int bank = 0; bank < BANKS; bank++) model_q[port][bank].delete();
      end
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (o_bank_valid[bank] && i_bank_ready[bank] && known[bank]) begin
          model_q[source[bank]][bank].pop_front();
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        if (i_beat_valid[port] && o_beat_ready[port]) begin
          model_q[port][bank_select(i_beat[port].meta.slot, i_beat[port].meta.beat)].push_back(i_beat[port]);
        end
      end
    end
  end

  // ============================================================================
  // Assertions
  // ============================================================================

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_bank_selected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_bank_valid[bank] |-> out_bank[bank] == bank)
    else $error("inr_xbar: beat for bank %0d on bank %0d", out_bank[bank], bank);

    a_beat_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bank_valid[bank] |-> known[bank])
    else $error("inr_xbar: bank %0d beat is not the oldest of any ingress", bank);
  end

endmodule

bind inr_xbar inr_xbar_check u_xbar_check (.*);
