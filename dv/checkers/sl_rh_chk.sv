// Row-hammer control checker: victim refresh handshake, aggressor holds and count ranges
`include "sl_defs.vh"

module sl_rh_chk (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               s_row_valid,
    input logic [                          `SL_DFI_CMD_W-1:0] s_row_cmd,
    input logic [                             `SL_BANK_W-1:0] s_row_bank,
    input logic                                               s_row_ab,
    input logic [                              `SL_ROW_W-1:0] s_row_row,
    input logic                                               m_rfm_valid,
    input logic [                             `SL_RANK_W-1:0] m_rfm_rank,
    input logic [                               `SL_BA_W-1:0] m_rfm_ba,
    input logic                                               m_rfm_force,
    input logic                                               m_vr_valid,
    input logic [                             `SL_BANK_W-1:0] m_vr_bank,
    input logic [                          `SL_NUM_BANKS-1:0] m_vr_hot,
    input logic [                              `SL_ROW_W-1:0] m_vr_row,
    input logic                                               m_vr_done,
    input logic [                          `SL_NUM_BANKS-1:0] rh_act_hold,
    input logic [                          `SL_NUM_BANKS-1:0] rh_agg_valid,
    input logic [                `SL_NUM_BANKS*`SL_ROW_W-1:0] rh_agg_row,
    input logic                                               mit_charge,
    input logic [                             `SL_NUM_SB-1:0] ref_soon,
    input logic [                              `SL_ROW_W-1:0] row_top,
    input logic                                               cfg_en,
    input logic [                              `SL_RAA_W-1:0] cfg_imt,
    input logic [                              `SL_RAA_W-1:0] cfg_mmt,
    input logic [                `SL_NUM_BANKS*`SL_RAA_W-1:0] act_count,
    input logic                                               fin_valid,
    input logic                                               trig_valid,
    input logic                                               fin_waiting,
    input logic                                               fin_taken,
    input logic [                             `SL_BANK_W-1:0] trig_bank,
    input logic                                               tracker_check,
    input logic [`SL_MG_ENTRIES*(`SL_ROW_W+`SL_MG_CNT_W)-1:0] tracker_word,
    input logic [                           `SL_MG_CNT_W-1:0] tracker_thresh,
    input logic                                               m_rfm_done,
    input logic                                               checks_on,
    input logic [                              `SL_RAA_W-1:0] mmt_level
);

  localparam int NB = `SL_NUM_BANKS;
  localparam int NG = `SL_NUM_SB;
  localparam int RW = `SL_ROW_W;
  localparam int CW = `SL_RAA_W;
  localparam int KW = `SL_MG_CNT_W;
  localparam int EW = RW + KW;

  // Previous cycle, registered here rather than through $past
  logic                  act_q;
  logic [`SL_BANK_W-1:0] act_bank_q;
  logic                  vr_wait_q;
  logic [`SL_BANK_W-1:0] vr_bank_q;
  logic [ `SL_ROW_W-1:0] vr_row_q;
  logic                  fin_q;

  always_ff @(posedge clk) begin
    act_q      <= rst_n && s_row_valid && (s_row_cmd == `SL_CMD_ACT);
    act_bank_q <= s_row_bank;
    vr_wait_q  <= rst_n && m_vr_valid && !m_vr_done;
    vr_bank_q  <= m_vr_bank;
    vr_row_q   <= m_vr_row;
    fin_q      <= rst_n && fin_valid;
  end

  // Protocol of the issue bus: an ACT needs a PRE before the next ACT to its
  // bank, so two ACTs to one bank are at least two cycles apart
  a_act_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_q && s_row_valid && (s_row_cmd == `SL_CMD_ACT) |-> s_row_bank != act_bank_q);

  // Held ACTs are never issued. The victim ACTs of a victim refresh are not
  // held by the count, because the RFM that would release them waits behind
  // the victim refresh in the scheduler.
  a_act_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_row_valid && (s_row_cmd == `SL_CMD_ACT) && rh_act_hold[s_row_bank] |->
      m_vr_valid && (m_vr_bank == s_row_bank) && (m_vr_row == s_row_row));

  // An aggressor row takes at most 2^SL_RH_PASS_W - 1 ACTs while its victim
  // refresh is pending, all for urgent streaming reads. After the first, an
  // ACT passes only while another bank's victim refresh is handed over, which
  // the scheduler sees one to three cycles before the ACT issues.
  localparam int PW = `SL_RH_PASS_W;
  localparam int PassMax = (1 << PW) - 1;

  logic [NB-1:0][PW:0] agg_count;
  logic [2:0] vr_valid_hist;
  logic [2:0][`SL_BANK_W-1:0] vr_bank_hist;
  wire agg_act = s_row_valid && (s_row_cmd == `SL_CMD_ACT) && rh_agg_valid[s_row_bank] &&
      (rh_agg_row[s_row_bank*RW+:RW] == s_row_row);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      agg_count     <= '0;
      vr_valid_hist <= '0;
    end else begin
      for (int b = 0; b < NB; b++) begin
        if (!rh_agg_valid[b]) agg_count[b] <= '0;
        else if (agg_act && (s_row_bank == b)) agg_count[b] <= agg_count[b] + 1'b1;
      end
      vr_valid_hist <= {vr_valid_hist[1:0], m_vr_valid};
    end
    vr_bank_hist <= {vr_bank_hist[1:0], m_vr_bank};
  end

  logic other_vr;

  always_comb begin
    other_vr = 1'b0;
    for (int k = 0; k < 3; k++)
    if (vr_valid_hist[k] && (vr_bank_hist[k] != s_row_bank)) other_vr = 1'b1;
  end

  a_agg_cap :
  assert property (@(posedge clk) disable iff (!rst_n) agg_act |-> agg_count[s_row_bank] < PassMax);
  a_agg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      agg_act && (agg_count[s_row_bank] != 0) |-> other_vr);

  // Victim refresh request: stable until done, only for a held aggressor,
  // and always a neighbour of it
  a_vr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      vr_wait_q |-> m_vr_valid && (m_vr_bank == vr_bank_q) && (m_vr_row == vr_row_q));
  a_vr_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_vr_done |-> m_vr_valid);
  a_vr_release :
  assert property (@(posedge clk) disable iff (!rst_n) fin_valid |=> !rh_agg_valid[vr_bank_q]);
  a_vr_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_vr_valid |-> rh_agg_valid[m_vr_bank]);
  a_vr_neighbour :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_vr_valid |-> ((m_vr_row + 1'b1) == rh_agg_row[m_vr_bank*RW+:RW]) ||
                     (m_vr_row == (rh_agg_row[m_vr_bank*RW+:RW] + 1'b1)));

  // The one-hot bank that the scheduler selects by is the decode of the
  // request's bank in every cycle, whether or not a request is valid
  a_vr_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_vr_hot == ({{(NB - 1) {1'b0}}, 1'b1} << m_vr_bank));

  // A finish waits at most until the next one, which needs another victim
  // ACT and PRE
  a_fin_waits :
  assert property (@(posedge clk) disable iff (!rst_n) fin_valid && fin_waiting |-> fin_taken);

  // One victim refresh per bank: no new aggressor while the bank holds one
  a_one_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) trig_valid |-> !rh_agg_valid[trig_bank]);

  // A charge follows every finished victim refresh and nothing else
  a_charge :
  assert property (@(posedge clk) disable iff (!rst_n) mit_charge == fin_q);

  // Thresholds as the unit uses them. It registers the settings on entry and
  // its compares once more, so the ACT hold follows a new RAA_MMT two cycles
  // after the register, and the RFM request a new RAA_IMT or RAA_MMT three.
  logic [CW-1:0] imt_d1;
  logic [CW-1:0] imt_d2;
  logic [CW-1:0] imt_d3;
  logic [CW-1:0] mmt_d1;
  logic [CW-1:0] mmt_d2;
  logic [CW-1:0] mmt_d3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      imt_d1 <= cfg_imt;
      imt_d2 <= cfg_imt;
      imt_d3 <= cfg_imt;
      mmt_d1 <= cfg_mmt;
      mmt_d2 <= cfg_mmt;
      mmt_d3 <= cfg_mmt;
    end else begin
      imt_d1 <= cfg_imt;
      imt_d2 <= imt_d1;
      imt_d3 <= imt_d2;
      mmt_d1 <= cfg_mmt;
      mmt_d2 <= mmt_d1;
      mmt_d3 <= mmt_d2;
    end
  end

  // RFM request: a count of the group at the threshold, never while the
  // refresh unit warned about the group in the cycle before
  logic [NG-1:0] group_need;
  logic [NG-1:0] group_force;
  always_comb begin
    group_need  = '0;
    group_force = '0;
    for (int b = 0; b < NB; b++) begin
      if (act_count[b*CW+:CW] >= imt_d3) group_need[{b[5], b[1:0]}] = 1'b1;
      if (act_count[b*CW+:CW] >= mmt_d3) group_force[{b[5], b[1:0]}] = 1'b1;
    end
  end

  a_rfm_need :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rfm_valid && cfg_en && (cfg_imt != 0) |-> group_need[{
    m_rfm_rank, m_rfm_ba
  }]);
  a_rfm_force :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rfm_valid && m_rfm_force && cfg_en |-> group_force[{
    m_rfm_rank, m_rfm_ba
  }]);
  logic [NG-1:0] soon_q;
  always_ff @(posedge clk) soon_q <= ref_soon;

  a_rfm_soon :
  assert property (@(posedge clk) disable iff (!rst_n) m_rfm_valid |-> !soon_q[{
    m_rfm_rank, m_rfm_ba
  }]);

  // Tracker: a bank that is free after the update keeps every count below
  // the threshold
  logic word_over;
  always_comb begin
    word_over = 1'b0;
    for (int i = 0; i < `SL_MG_ENTRIES; i++) begin
      if ((tracker_word[i*EW+:KW] != 0) && (tracker_word[i*EW+:KW] >= tracker_thresh))
        word_over = 1'b1;
    end
  end

  a_tracker_below :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracker_check && !trig_valid && (tracker_thresh != 0) |-> !word_over);

  // Activation counts kept from the issue bus, one cycle behind it as the
  // unit's entry register: an ACT adds one up to the top, a REF or RFM that
  // covers the bank takes off RAA_IMT down to zero. The unit's counts must be
  // these, so that the holds below rest on the ACTs really issued.
  localparam logic [CW-1:0] COUNT_MAX = '1;
  logic                     entry_valid;
  logic [`SL_DFI_CMD_W-1:0] entry_cmd;
  logic [   `SL_BANK_W-1:0] entry_bank;
  logic                     entry_ab;
  logic                     entry_en;
  logic [           CW-1:0] imt_q;
  logic [        NB*CW-1:0] shadow_count;
  logic [        NB*CW-1:0] shadow_next;

  always_comb begin
    shadow_next = shadow_count;
    for (int b = 0; b < NB; b++) begin
      logic [CW-1:0] count;
      logic covered;
      count = shadow_count[b*CW+:CW];
      covered = (entry_bank[`SL_BANK_RANK] == b[`SL_BANK_RANK]) &&
          (entry_ab || entry_bank[`SL_BANK_BA] == b[`SL_BANK_BA]);
      if (entry_valid && entry_en && entry_cmd == `SL_CMD_ACT && entry_bank == b[`SL_BANK_W-1:0]) begin
        if (count != COUNT_MAX) shadow_next[b*CW+:CW] = count + 1'b1;
      end else if (entry_valid && entry_en && covered &&
                   (entry_cmd == `SL_CMD_REF || entry_cmd == `SL_CMD_RFM)) begin
        shadow_next[b*CW+:CW] = (count > imt_q) ? count - imt_q : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid  <= 1'b0;
      entry_en     <= 1'b0;
      imt_q        <= '0;
      shadow_count <= '0;
    end else begin
      entry_valid  <= s_row_valid;
      entry_en     <= cfg_en;
      imt_q        <= cfg_imt;
      shadow_count <= shadow_next;
    end
    entry_cmd  <= s_row_cmd;
    entry_bank <= s_row_bank;
    entry_ab   <= s_row_ab;
  end

  a_act_count :
  assert property (@(posedge clk) disable iff (!rst_n) act_count == shadow_count)
  else $error("sl_rh: activation counts differ from the ACTs, REFs and RFMs issued");

  // Every count at or above the MMT holds its bank's ACTs in the same cycle,
  // and a group at the MMT that the refresh unit did not warn about gets the
  // forced RFM a cycle later, unless a REF, RFM or done of the last two
  // cycles holds requests off
  logic [NB-1:0] at_mmt;
  logic [NG-1:0] group_at_mmt;
  always_comb begin
    group_at_mmt = '0;
    for (int b = 0; b < NB; b++) begin
      at_mmt[b] = checks_on && (act_count[b*CW+:CW] >= mmt_level);
      if (at_mmt[b]) group_at_mmt[{b[`SL_BANK_RANK], b[`SL_BANK_BA]}] = 1'b1;
    end
  end

  logic [NG-1:0] group_at_mmt_q;
  logic forced_q;
  logic lower_q;
  logic blocked_q;
  logic lower_now;
  logic checks_on_q;
  logic [CW-1:0] mmt_q;
  assign lower_now = s_row_valid && (s_row_cmd == `SL_CMD_REF || s_row_cmd == `SL_CMD_RFM);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forced_q  <= 1'b0;
      lower_q   <= 1'b0;
      blocked_q <= 1'b1;
    end else begin
      forced_q  <= |(group_at_mmt & ~ref_soon);
      lower_q   <= lower_now;
      blocked_q <= lower_now || lower_q || m_rfm_done;
    end
    group_at_mmt_q <= group_at_mmt;
    checks_on_q    <= checks_on;
    mmt_q          <= mmt_level;
  end

  // The holds follow a new setting one cycle later
  logic settled;
  assign settled = (checks_on == checks_on_q) && (mmt_level == mmt_q);
  logic settled_q;
  always_ff @(posedge clk) settled_q <= settled;

  a_count_held :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> rh_act_hold == at_mmt);
  a_rfm_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
      forced_q && !blocked_q && settled && settled_q |->
      m_rfm_valid && m_rfm_force && group_at_mmt_q[{m_rfm_rank, m_rfm_ba}]);

  // Per bank: the hold matches the count, and the aggressor held with a stable row until
  // all of its victims are done
  genvar n;
  generate
    for (n = 0; n < NB; n = n + 1) begin : g_bank
      logic [1:0] dones;
      logic [RW-1:0] row;
      logic [1:0] victims;
      logic valid_q;
      logic [RW-1:0] row_q;
      logic [1:0] dones_q;
      logic [1:0] victims_q;
      logic done_here;
      assign row = rh_agg_row[n*RW+:RW];
      assign victims = {1'b0, row != 0} + {1'b0, row < row_top};
      assign done_here = m_vr_done && (m_vr_bank == n);

      always_ff @(posedge clk) begin
        if (!rst_n || !rh_agg_valid[n]) dones <= 2'd0;
        else if (done_here) dones <= dones + 2'd1;
        valid_q   <= rst_n && rh_agg_valid[n];
        row_q     <= row;
        dones_q   <= dones + {1'b0, done_here};
        victims_q <= victims;
      end

      a_hold_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          rh_act_hold[n] |-> act_count[n*CW+:CW] >= mmt_d2);
      a_agg_row_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          rh_agg_valid[n] && valid_q |-> row == row_q);
      a_agg_until_done :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid_q && !rh_agg_valid[n] |-> dones_q == victims_q);
    end
  endgenerate

endmodule
