// Unit testbench of row-hammer control against a model of the counts and tables

`timescale 1ns / 1ps
`include "sl_defs.vh"

module tb_sl_rh;

  localparam int NB = `SL_NUM_BANKS;
  localparam int NG = `SL_NUM_SB;
  localparam int NE = `SL_MG_ENTRIES;
  localparam int RW = `SL_ROW_W;
  localparam int H = 64;
  localparam int COUNT_MAX = (1 << `SL_RAA_W) - 1;
  localparam int MG_MAX = (1 << `SL_MG_CNT_W) - 1;
  localparam int MAX_ERRORS_SHOWN = 20;

  // Latencies of the design, in cycles after the command's issue cycle
  localparam int LAT_AGG = 4;
  localparam int LAT_MIT_RFM = 4;
  localparam int LAT_MIT_VR = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // Design under test
  logic                               ctrl_enable;
  logic [          `SL_NUM_BANKS-1:0] vr_prefer = '0;
  logic                               s_row_valid;
  logic [          `SL_DFI_CMD_W-1:0] s_row_cmd;
  logic [             `SL_RANK_W-1:0] s_row_rank;
  logic [               `SL_BG_W-1:0] s_row_bg;
  logic [               `SL_BA_W-1:0] s_row_ba;
  logic [              `SL_ROW_W-1:0] s_row_row;
  logic                               s_row_ab;
  logic                               m_rfm_valid;
  logic [             `SL_RANK_W-1:0] m_rfm_rank;
  logic [               `SL_BA_W-1:0] m_rfm_ba;
  logic                               m_rfm_force;
  logic                               m_rfm_done;
  logic                               m_vr_valid;
  logic [             `SL_BANK_W-1:0] m_vr_bank;
  logic [          `SL_NUM_BANKS-1:0] m_vr_hot;
  logic [              `SL_ROW_W-1:0] m_vr_row;
  logic                               m_vr_done;
  logic [          `SL_NUM_BANKS-1:0] rh_act_hold;
  logic [          `SL_NUM_BANKS-1:0] rh_agg_valid;
  logic [`SL_NUM_BANKS*`SL_ROW_W-1:0] rh_agg_row;
  logic                               mit_charge;
  logic [             `SL_NUM_SB-1:0] rfm_pend;
  logic [             `SL_NUM_SB-1:0] ref_soon;
  logic [       2*`SL_APB_DATA_W-1:0] cfg_rh;
  logic [         `SL_APB_DATA_W-1:0] cfg_tim6;
  logic [         `SL_APB_DATA_W-1:0] cfg_map_cfg;
  logic [             `SL_BANK_W-1:0] cnt_idx;
  logic [              `SL_CNT_W-1:0] cnt_mit;

  sl_rh dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl_enable (ctrl_enable),
      .s_row_valid (s_row_valid),
      .s_row_cmd   (s_row_cmd),
      .s_row_rank  (s_row_rank),
      .s_row_bg    (s_row_bg),
      .s_row_ba    (s_row_ba),
      .s_row_row   (s_row_row),
      .s_row_ab    (s_row_ab),
      .m_rfm_valid (m_rfm_valid),
      .m_rfm_rank  (m_rfm_rank),
      .m_rfm_ba    (m_rfm_ba),
      .m_rfm_force (m_rfm_force),
      .m_rfm_done  (m_rfm_done),
      .m_vr_valid  (m_vr_valid),
      .m_vr_bank   (m_vr_bank),
      .m_vr_hot    (m_vr_hot),
      .m_vr_row    (m_vr_row),
      .m_vr_done   (m_vr_done),
      .rh_act_hold (rh_act_hold),
      .rh_agg_valid(rh_agg_valid),
      .rh_agg_row  (rh_agg_row),
      .vr_prefer   (vr_prefer),
      .mit_charge  (mit_charge),
      .rfm_pend    (rfm_pend),
      .ref_soon    (ref_soon),
      .cfg_rh      (cfg_rh),
      .cfg_tim6    (cfg_tim6),
      .cfg_map_cfg (cfg_map_cfg),
      .cnt_idx     (cnt_idx),
      .cnt_mit     (cnt_mit)
  );

  // Settings of the test
  string test_name;
  int cycles;
  int en;
  int imt, mmt, thresh, refw_mult, refi, row_bits, row_top;
  int rc;
  int act_pct;
  int rfm_delay_max;
  int vr_delay_max;
  int ref_rate;
  int soon_rate;
  int reset_count;
  int hot_bank;
  int hot_row;
  int phase_cycle;

  // Run state
  int cyc;
  int run_cyc;
  int checks = 0;
  int errors = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) $display("ERROR cycle %0d: %s", cyc, what);
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // ------------------------------------------------------------------
  // Model of the specification
  // ------------------------------------------------------------------
  int count[NB];
  int mg_row[NB][NE];
  int mg_cnt[NB][NE];
  bit busy[NB];
  int enabled_cycles;

  // Histories indexed by cycle modulo H
  int cnt_hist[H][NB];
  bit en_hist[H];
  bit lower_hist[H];
  bit rfm_done_hist[H];
  bit [NG-1:0] soon_hist[H];
  bit [NB-1:0] agg_hist[H];

  // Expected aggressor holds and counters, applied when due
  typedef struct {
    int due;
    int kind;
    int bank;
    int row;
  } event_t;
  localparam int EV_AGG_SET = 0;
  localparam int EV_AGG_CLEAR = 1;
  localparam int EV_MIT = 2;
  localparam int EV_CHARGE = 3;
  event_t events[$];
  bit exp_agg_valid[NB];
  int exp_agg_row[NB];
  longint exp_mit[NB];
  int charge_due[$];

  int triggers;
  int saturated;
  // +prefer: banks that urgent streaming reads wait for, drawn anew only while no
  // aggressor is pending, go first among the waiting victim refreshes
  bit prefer_on;
  int preferred_picks;
  int mg_held;
  int triggers_hot;
  int finishes;
  int rfms;
  int forced_rfms;
  int holds_seen;

  function automatic int hist(int n);
    return ((n % H) + H) % H;
  endfunction

  function automatic int rank_of(int b);
    return b >> 5;
  endfunction
  function automatic int ba_of(int b);
    return b & 3;
  endfunction
  function automatic int group_of(int b);
    return (rank_of(b) << 2) | ba_of(b);
  endfunction

  task automatic model_reset();
    for (int b = 0; b < NB; b++) begin
      count[b] = 0;
      busy[b] = 0;
      exp_agg_valid[b] = 0;
      exp_agg_row[b] = 0;
      exp_mit[b] = 0;
      for (int i = 0; i < NE; i++) begin
        mg_row[b][i] = 0;
        mg_cnt[b][i] = 0;
      end
    end
    for (int n = 0; n < H; n++) begin
      for (int b = 0; b < NB; b++) cnt_hist[n][b] = 0;
      en_hist[n] = 0;
      lower_hist[n] = 0;
      rfm_done_hist[n] = 0;
      soon_hist[n] = '0;
      agg_hist[n] = '0;
    end
    events = {};
    charge_due = {};
    enabled_cycles = 0;
  endtask

  task automatic schedule(int due, int kind, int bank, int row);
    event_t ev;
    ev.due  = due;
    ev.kind = kind;
    ev.bank = bank;
    ev.row  = row;
    events.push_back(ev);
  endtask

  task automatic mg_clear();
    for (int b = 0; b < NB; b++) begin
      for (int i = 0; i < NE; i++) mg_cnt[b][i] = 0;
    end
  endtask

  // Lowest entry at or above the threshold becomes the aggressor
  task automatic mg_trigger(int b, int now);
    if (thresh == 0 || busy[b]) return;
    for (int i = 0; i < NE; i++) begin
      if (mg_cnt[b][i] != 0 && mg_cnt[b][i] >= thresh) begin
        mg_cnt[b][i] = 0;
        busy[b] = 1;
        triggers++;
        if (b == hot_bank) triggers_hot++;
        schedule(now + LAT_AGG, EV_AGG_SET, b, mg_row[b][i]);
        return;
      end
    end
  endtask

  task automatic mg_act(int b, int row, int now);
    int hit = -1;
    int free = -1;
    for (int i = 0; i < NE; i++) begin
      if (mg_cnt[b][i] != 0 && mg_row[b][i] == row) hit = i;
      if (mg_cnt[b][i] == 0 && free < 0) free = i;
    end
    if (hit >= 0) begin
      if (mg_cnt[b][hit] < MG_MAX) mg_cnt[b][hit]++;
      else mg_held++;
    end else if (free >= 0) begin
      mg_row[b][free] = row;
      mg_cnt[b][free] = 1;
    end else begin
      for (int i = 0; i < NE; i++) mg_cnt[b][i]--;
    end
    mg_trigger(b, now);
  endtask

  // One issued row command in cycle now
  task automatic model_command(int now, bit valid, int cmd, int bank, int row, bit ab, bit vr_final,
                               int vr_bank);
    int n = hist(now);

    // Table clear in the cycle that completes the interval
    if (ctrl_enable && refi != 0 && refw_mult != 0) begin
      enabled_cycles++;
      if (enabled_cycles % (refi * refw_mult) == 0) mg_clear();
    end

    if (valid && en) begin
      if (cmd == `SL_CMD_ACT) begin
        if (count[bank] < COUNT_MAX) count[bank]++;
        else saturated++;
        mg_act(bank, row, now);
      end else if (cmd == `SL_CMD_REF || cmd == `SL_CMD_RFM) begin
        for (int b = 0; b < NB; b++) begin
          if (rank_of(b) == rank_of(bank) && (ab || ba_of(b) == ba_of(bank))) begin
            count[b] = (count[b] > imt) ? count[b] - imt : 0;
          end
        end
      end
    end

    if (valid && cmd == `SL_CMD_RFM) begin
      for (int b = 0; b < NB; b++) begin
        if (rank_of(b) == rank_of(bank) && (ab || ba_of(b) == ba_of(bank))) begin
          schedule(now + LAT_MIT_RFM, EV_MIT, b, 0);
        end
      end
    end

    if (vr_final) begin
      finishes++;
      busy[vr_bank] = 0;
      schedule(now + 1, EV_AGG_CLEAR, vr_bank, 0);
      schedule(now + LAT_MIT_VR, EV_MIT, vr_bank, 0);
      charge_due.push_back(now + 1);
      if (en) mg_trigger(vr_bank, now);
    end

    for (int b = 0; b < NB; b++) cnt_hist[n][b] = count[b];
    en_hist[n] = en;
    lower_hist[n] = valid && (cmd == `SL_CMD_REF || cmd == `SL_CMD_RFM);
    soon_hist[n] = ref_soon;
  endtask

  // Flags of the activation counts as registered in cycle t
  function automatic bit hold_at(int t, int b);
    return en_hist[hist(t-2)] && imt != 0 && mmt != 0 && cnt_hist[hist(t-2)][b] >= mmt;
  endfunction

  function automatic bit need_at(int t, int g);
    bit need = 0;
    for (int b = 0; b < NB; b++) begin
      if (group_of(b) == g && en_hist[hist(t-2)] && imt != 0 && cnt_hist[hist(t-2)][b] >= imt)
        need = 1;
      if (group_of(b) == g && hold_at(t, b)) need = 1;
    end
    return need;
  endfunction

  function automatic bit force_at(int t, int g);
    bit force_bit = 0;
    for (int b = 0; b < NB; b++) begin
      if (group_of(b) == g && hold_at(t, b)) force_bit = 1;
    end
    return force_bit;
  endfunction

  // ------------------------------------------------------------------
  // Output checks for cycle t
  // ------------------------------------------------------------------
  task automatic check_outputs(int t);
    bit [NG-1:0] pend;
    bit [NG-1:0] eligible;
    bit [NG-1:0] eligible_forced;
    bit [NG-1:0] pick_set;
    bit exp_valid;
    int pick;

    // Apply what falls due
    for (int k = events.size() - 1; k >= 0; k--) begin
      if (events[k].due <= t) begin
        case (events[k].kind)
          EV_AGG_SET: begin
            exp_agg_valid[events[k].bank] = 1;
            exp_agg_row[events[k].bank]   = events[k].row;
          end
          EV_AGG_CLEAR: exp_agg_valid[events[k].bank] = 0;
          EV_MIT: exp_mit[events[k].bank]++;
          default: ;
        endcase
        events.delete(k);
      end
    end

    // Holds
    for (int b = 0; b < NB; b++) begin
      check(rh_act_hold[b] == hold_at(t, b), $sformatf(
            "rh_act_hold[%0d] = %0d, expected %0d", b, rh_act_hold[b], hold_at(t, b)));
      check(rh_agg_valid[b] == exp_agg_valid[b], $sformatf(
            "rh_agg_valid[%0d] = %0d, expected %0d", b, rh_agg_valid[b], exp_agg_valid[b]));
      if (exp_agg_valid[b]) begin
        check(rh_agg_row[b*RW+:RW] == exp_agg_row[b], $sformatf(
              "rh_agg_row[%0d] = %0d, expected %0d", b, rh_agg_row[b*RW+:RW], exp_agg_row[b]));
      end
      if (rh_act_hold[b]) holds_seen++;
    end
    for (int b = 0; b < NB; b++) agg_hist[hist(t)][b] = exp_agg_valid[b];

    // Refresh-management request
    for (int g = 0; g < NG; g++) begin
      pend[g] = need_at(t, g);
      eligible[g] = need_at(t - 1, g) & ~soon_hist[hist(t-1)][g];
      eligible_forced[g] = force_at(t - 1, g) & ~soon_hist[hist(t-1)][g];
    end
    check(rfm_pend == pend, $sformatf("rfm_pend = %b, expected %b", rfm_pend, pend));
    pick_set = (eligible_forced != 0) ? eligible_forced : eligible;
    pick = 0;
    for (int g = NG - 1; g >= 0; g--) if (pick_set[g]) pick = g;
    exp_valid = (eligible != 0) && !lower_hist[hist(t-1)] && !lower_hist[hist(t-2)] &&
        !rfm_done_hist[hist(t-1)];
    check(m_rfm_valid == exp_valid, $sformatf(
          "m_rfm_valid = %0d, expected %0d", m_rfm_valid, exp_valid));
    if (exp_valid && m_rfm_valid) begin
      check({m_rfm_rank, m_rfm_ba} == pick, $sformatf(
            "RFM request for group %0d, expected %0d", {m_rfm_rank, m_rfm_ba}, pick));
      check(m_rfm_force == (eligible_forced != 0), $sformatf(
            "m_rfm_force = %0d, expected %0d", m_rfm_force, eligible_forced != 0));
    end

    // Mitigation charge and counters
    exp_valid = 0;
    while (charge_due.size() > 0 && charge_due[0] <= t) begin
      exp_valid = (charge_due[0] == t);
      void'(charge_due.pop_front());
    end
    check(mit_charge == exp_valid, $sformatf("mit_charge = %0d, expected %0d", mit_charge, exp_valid
          ));
    check(cnt_mit == exp_mit[cnt_idx][31:0], $sformatf(
          "BANK_MIT[%0d] = %0d, expected %0d", cnt_idx, cnt_mit, exp_mit[cnt_idx]));
  endtask

  // ------------------------------------------------------------------
  // Scheduler and refresh stand-ins
  // ------------------------------------------------------------------
  bit is_open [NB];
  int open_row[NB];
  int last_act[NB];
  int last_pre[NB];

  localparam int M_IDLE = 0;
  localparam int M_CLOSE = 1;
  localparam int M_ISSUE = 2;
  localparam int M_VR_ACT = 3;
  localparam int M_VR_GAP = 4;
  localparam int M_VR_PRE = 5;
  int maint_state;
  int maint_kind;  // 0 REF, 1 RFM, 2 victim refresh
  int maint_rank;
  int maint_ba;
  bit maint_ab;
  int maint_bank;
  int maint_row;
  int maint_gap;
  bit [NB-1:0] maint_area;
  int rfm_seen;
  int rfm_wait;
  int vr_seen;
  int vr_wait;
  bit vr_first_step;
  bit ref_want;
  int ref_rank;
  int ref_ba;
  bit ref_ab;
  int vr_prev_valid;
  int done_cycle;
  bit done_final;
  int done_bank;
  int done_aggressor;

  task automatic stand_in_reset();
    for (int b = 0; b < NB; b++) begin
      is_open[b]  = 0;
      open_row[b] = 0;
      last_act[b] = -1000;
      last_pre[b] = -1000;
    end
    maint_state = M_IDLE;
    maint_area = '0;
    rfm_seen = 0;
    vr_seen = 0;
    rfm_wait = $urandom_range(0, rfm_delay_max);
    vr_wait = $urandom_range(0, vr_delay_max);
    ref_want = 0;
    vr_prev_valid = 0;
    done_cycle = -10;
  endtask

  function automatic bit [NB-1:0] area_of(int rank, int ba, bit ab);
    bit [NB-1:0] area = '0;
    for (int b = 0; b < NB; b++) area[b] = (rank_of(b) == rank) && (ab || ba_of(b) == ba);
    return area;
  endfunction

  function automatic bit act_allowed(int b, int row);
    return !is_open[b] && (cyc - last_act[b] >= rc) && (cyc - last_pre[b] >= 1) && !rh_act_hold[b] &&
        !(rh_agg_valid[b] && rh_agg_row[b*RW+:RW] == row) && !maint_area[b];
  endfunction

  // Row of a host ACT, by test
  function automatic int host_row(int b, int pick);
    int r;
    if (b == hot_bank) begin
      case (test_name)
        "single", "reset", "mg_saturate": r = hot_row;
        "double": r = pick[0] ? hot_row + 1 : hot_row - 1;
        "edge": r = pick[0] ? 0 : row_top;
        "rows17": r = (cyc < phase_cycle || pick % 4 != 0) ? hot_row + (pick % 20) : hot_row + 100;
        "b2b": r = hot_row + (pick % 3);
        default: r = hot_row + (pick % 6);
      endcase
    end else begin
      r = (test_name == "clear" || test_name == "random") ? hot_row + (pick % 24) : pick % (row_top + 1);
      // With +prefer every bank has the hot row, so victim refreshes of many banks wait
      if (prefer_on) r = hot_row;
    end
    if (r < 0) r = 0;
    if (r > row_top) r = row_top;
    return r;
  endfunction

  int rows17_pick;

  // Drive the row command of cycle cyc
  task automatic drive_cycle(output bit vr_final, output int vr_bank);
    bit sent = 0;
    int b;
    int r;
    vr_final = 0;
    vr_bank = 0;
    s_row_valid = 0;
    s_row_cmd = `SL_CMD_NOP;
    s_row_rank = 0;
    s_row_bg = 0;
    s_row_ba = 0;
    s_row_row = 0;
    s_row_ab = 0;
    m_rfm_done = 0;
    m_vr_done = 0;

    // Requests seen long enough
    rfm_seen = m_rfm_valid ? rfm_seen + 1 : 0;
    vr_seen = m_vr_valid ? vr_seen + 1 : 0;
    if (ref_rate != 0 && !ref_want && $urandom_range(0, ref_rate - 1) == 0) begin
      ref_want = 1;
      ref_rank = $urandom_range(0, 1);
      ref_ba   = $urandom_range(0, 3);
      ref_ab   = ($urandom_range(0, 3) == 0);
    end

    // Vr request contents: the first step is row - 1, or row + 1 when row is 0
    if (m_vr_valid && !vr_prev_valid) begin
      int lowest = -1;
      int lowest_preferred = -1;
      for (int k = NB - 1; k >= 0; k--) begin
        if (agg_hist[hist(cyc-2)][k]) lowest = k;
        if (agg_hist[hist(cyc-2)][k] && vr_prefer[k]) lowest_preferred = k;
      end
      if (lowest_preferred >= 0) lowest = lowest_preferred;
      if (lowest_preferred >= 0 && lowest_preferred != lowest_any(hist(cyc - 2))) preferred_picks++;
      check(m_vr_bank == lowest, $sformatf(
            "victim refresh of bank %0d, expected lowest bank %0d", m_vr_bank, lowest));
      check(exp_agg_valid[m_vr_bank], $sformatf(
            "victim refresh of bank %0d with no aggressor", m_vr_bank));
      r = exp_agg_row[m_vr_bank];
      check(m_vr_row == ((r != 0) ? r - 1 : r + 1), $sformatf(
            "first victim row %0d of aggressor %0d", m_vr_row, r));
      vr_first_step = (r != 0) && (r < row_top);
    end
    vr_prev_valid = m_vr_valid;

    // The cycle after a victim's done shows the next victim or nothing
    if (done_cycle == cyc - 1) begin
      if (done_final) begin
        check(!m_vr_valid, "victim refresh request after the last victim");
      end else begin
        check(m_vr_valid && m_vr_bank == done_bank && m_vr_row == done_aggressor + 1, $sformatf(
              "second victim: valid %0d bank %0d row %0d, expected bank %0d row %0d",
              m_vr_valid,
              m_vr_bank,
              m_vr_row,
              done_bank,
              done_aggressor + 1
              ));
      end
    end

    // Maintenance in progress
    case (maint_state)
      M_IDLE: begin
        if (ref_want) begin
          maint_kind = 0;
          maint_rank = ref_rank;
          maint_ba = ref_ba;
          maint_ab = ref_ab;
          maint_area = area_of(ref_rank, ref_ba, ref_ab);
          maint_state = M_CLOSE;
          ref_want = 0;
        end else if (m_rfm_valid && rfm_seen > rfm_wait) begin
          maint_kind = 1;
          maint_rank = m_rfm_rank;
          maint_ba = m_rfm_ba;
          maint_ab = 0;
          maint_area = area_of(m_rfm_rank, m_rfm_ba, 0);
          maint_state = M_CLOSE;
          rfm_wait = $urandom_range(0, rfm_delay_max);
          rfms++;
          if (m_rfm_force) forced_rfms++;
        end else if (m_vr_valid && vr_seen > vr_wait) begin
          maint_kind = 2;
          maint_bank = m_vr_bank;
          maint_row = m_vr_row;
          maint_area = '0;
          maint_area[m_vr_bank] = 1;
          maint_state = M_CLOSE;
          vr_wait = $urandom_range(0, vr_delay_max);
        end
      end
      M_CLOSE: begin
        for (int k = 0; k < NB; k++) begin
          if (!sent && maint_area[k] && is_open[k] && cyc - last_act[k] >= 1) begin
            s_row_valid = 1;
            s_row_cmd = `SL_CMD_PRE;
            {s_row_rank, s_row_bg, s_row_ba} = k;
            is_open[k] = 0;
            last_pre[k] = cyc;
            sent = 1;
          end
        end
        if (!sent && (maint_area & {NB{1'b1}}) != 0) begin
          bit any_open = 0;
          for (int k = 0; k < NB; k++) if (maint_area[k] && is_open[k]) any_open = 1;
          if (!any_open) maint_state = (maint_kind == 2) ? M_VR_ACT : M_ISSUE;
        end
      end
      M_ISSUE: begin
        if (cyc % 3 != 0 || $urandom_range(0, 1) == 0) begin
          s_row_valid = 1;
          s_row_cmd = (maint_kind == 0) ? `SL_CMD_REF : `SL_CMD_RFM;
          s_row_rank = maint_rank;
          s_row_ba = maint_ba;
          s_row_ab = maint_ab;
          m_rfm_done = (maint_kind == 1);
          sent = 1;
          maint_state = M_IDLE;
          maint_area = '0;
        end
      end
      M_VR_ACT: begin
        if (cyc - last_act[maint_bank] >= rc && cyc - last_pre[maint_bank] >= 1) begin
          s_row_valid = 1;
          s_row_cmd = `SL_CMD_ACT;
          {s_row_rank, s_row_bg, s_row_ba} = maint_bank;
          s_row_row = maint_row;
          is_open[maint_bank] = 1;
          last_act[maint_bank] = cyc;
          sent = 1;
          maint_gap = $urandom_range(2, 6);
          maint_state = M_VR_GAP;
        end
      end
      M_VR_GAP: begin
        if (cyc - last_act[maint_bank] >= maint_gap) begin
          s_row_valid = 1;
          s_row_cmd = `SL_CMD_PRE;
          {s_row_rank, s_row_bg, s_row_ba} = maint_bank;
          is_open[maint_bank] = 0;
          last_pre[maint_bank] = cyc;
          m_vr_done = 1;
          sent = 1;
          vr_final = !vr_first_step;
          vr_bank = maint_bank;
          done_cycle = cyc;
          done_final = vr_final;
          done_bank = maint_bank;
          done_aggressor = exp_agg_row[maint_bank];
          vr_first_step = 0;
          maint_state = M_IDLE;
          maint_area = '0;
        end
      end
      default: maint_state = M_IDLE;
    endcase

    // Host traffic in the free row slot
    if (!sent && $urandom_range(0, 99) < act_pct) begin
      bit choose_hot = (test_name != "random" && test_name != "rfm" && test_name != "disabled") ?
          ($urandom_range(
          0, 99
      ) < 70) : ($urandom_range(
          0, 99
      ) < 30);
      b = choose_hot ? hot_bank : $urandom_range(0, NB - 1);
      if (test_name == "b2b" || test_name == "mg_saturate") b = hot_bank;
      if (is_open[b]) begin
        if (!maint_area[b] && cyc - last_act[b] >= 1) begin
          s_row_valid = 1;
          s_row_cmd = `SL_CMD_PRE;
          {s_row_rank, s_row_bg, s_row_ba} = b;
          is_open[b] = 0;
          last_pre[b] = cyc;
          sent = 1;
        end
      end else begin
        r = host_row(
            b,
            (test_name == "rows17" || test_name == "b2b") ? rows17_pick : $urandom_range(
                0, 1 << 20)
        );
        if (act_allowed(b, r)) begin
          s_row_valid = 1;
          s_row_cmd = `SL_CMD_ACT;
          {s_row_rank, s_row_bg, s_row_ba} = b;
          s_row_row = r;
          is_open[b] = 1;
          open_row[b] = r;
          last_act[b] = cyc;
          sent = 1;
          if (b == hot_bank) rows17_pick++;
        end
      end
    end

    // Close a random open bank now and then
    if (!sent && $urandom_range(0, 3) == 0) begin
      b = $urandom_range(0, NB - 1);
      if (is_open[b] && !maint_area[b] && cyc - last_act[b] >= 1) begin
        s_row_valid = 1;
        s_row_cmd = `SL_CMD_PRE;
        {s_row_rank, s_row_bg, s_row_ba} = b;
        is_open[b] = 0;
        last_pre[b] = cyc;
        sent = 1;
      end
    end

    // Refresh unit's early warnings
    if (soon_rate != 0 && $urandom_range(0, soon_rate - 1) == 0) begin
      ref_soon[$urandom_range(0, NG-1)] ^= 1'b1;
    end
    cnt_idx = $urandom_range(0, NB - 1);
    if ($urandom_range(0, 3) == 0) cnt_idx = hot_bank;
  endtask

  // ------------------------------------------------------------------
  // Settings
  // ------------------------------------------------------------------
  task automatic apply_settings();
    cfg_rh = '0;
    cfg_rh[`SL_RH_CFG0_EN] = en[0];
    cfg_rh[`SL_RH_CFG0_RAA_IMT] = imt[9:0];
    cfg_rh[`SL_RH_CFG0_RAA_MMT] = mmt[9:0];
    cfg_rh[32+:16] = thresh[15:0];
    cfg_rh[48+:16] = refw_mult[15:0];
    cfg_tim6 = `SL_TIM6_RESET;
    cfg_tim6[`SL_TIM6_REFI] = refi[15:0];
    cfg_map_cfg = `SL_MAP_CFG_RESET;
    cfg_map_cfg[`SL_MAP_CFG_ROW_BITS] = row_bits[4:0];
    row_top = (1 << row_bits) - 1;
  endtask

  task automatic choose_settings();
    en = 1;
    imt = 1000;
    mmt = 1010;
    thresh = 8;
    refw_mult = 0;
    refi = 1560;
    row_bits = 16;
    rc = 4;
    act_pct = 60;
    rfm_delay_max = 4;
    vr_delay_max = 4;
    ref_rate = 0;
    soon_rate = 0;
    reset_count = 0;
    hot_bank = $urandom_range(0, NB - 1);
    hot_row = $urandom_range(200, 60000);
    phase_cycle = cycles / 2;
    case (test_name)
      "single": thresh = 12;
      "double": thresh = 9;
      "edge": begin
        row_bits = 10;
        thresh   = 5;
      end
      "rows17": thresh = 2;
      "b2b": begin
        rc = 2;
        thresh = $urandom_range(1, 4);
        act_pct = 100;
        vr_delay_max = 0;
      end
      "rfm": begin
        imt = 6;
        mmt = 12;
        thresh = 0;
        rfm_delay_max = 40;
        ref_rate = 60;
        soon_rate = 25;
      end
      "clear": begin
        thresh = 6;
        refi = 23;
        refw_mult = 7;
      end
      "reset": begin
        thresh = 5;
        reset_count = 2;
        imt = 10;
        mmt = 20;
        rfm_delay_max = 10;
        refi = 31;
        refw_mult = 11;
      end
      "mg_saturate": begin
        thresh = 0;
        rc = 2;
        act_pct = 100;
        vr_delay_max = 0;
      end
      "saturate": begin
        imt = 1023;
        mmt = 0;
        thresh = 0;
        rfm_delay_max = 300;
        act_pct = 90;
      end
      "disabled": begin
        en = 0;
        imt = 3;
        mmt = 5;
        thresh = 2;
        ref_rate = 80;
      end
      default: begin
        // random
        imt = $urandom_range(8, 40);
        mmt = imt + $urandom_range(0, 20);
        thresh = $urandom_range(1, 10);
        refi = $urandom_range(10, 60);
        refw_mult = $urandom_range(20, 200);
        rc = $urandom_range(2, 8);
        rfm_delay_max = $urandom_range(0, 30);
        vr_delay_max = $urandom_range(0, 12);
        ref_rate = $urandom_range(30, 200);
        soon_rate = $urandom_range(10, 100);
        row_bits = $urandom_range(8, 18);
        hot_row = $urandom_range(0, 1) ? 0 : $urandom_range(24, (1 << row_bits) - 25);
      end
    endcase
    if (hot_row > (1 << row_bits) - 120) hot_row = (1 << row_bits) - 120;
    if (test_name == "double" && hot_row == 0) hot_row = 1;
  endtask

  // ------------------------------------------------------------------
  // Main loop
  // ------------------------------------------------------------------
  int resets_done;
  int toggles;
  int watchdog;

  initial begin
    bit vr_final;
    int vr_bank;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    choose_settings();
    // +row_bits=N sets the map's row bits, 0 to 18
    if ($value$plusargs("row_bits=%d", row_bits) && hot_row >= (1 << row_bits)) hot_row = 0;
    apply_settings();
    $display(
        "test %s: en %0d imt %0d mmt %0d thresh %0d refi %0d refw_mult %0d rc %0d bank %0d row %0d",
        test_name, en, imt, mmt, thresh, refi, refw_mult, rc, hot_bank, hot_row);
    ctrl_enable = 1;
    s_row_valid = 0;
    s_row_cmd = `SL_CMD_NOP;
    s_row_rank = 0;
    s_row_bg = 0;
    s_row_ba = 0;
    s_row_row = 0;
    s_row_ab = 0;
    m_rfm_done = 0;
    m_vr_done = 0;
    ref_soon = '0;
    cnt_idx = 0;
    triggers = 0;
    saturated = 0;
    prefer_on = $test$plusargs("prefer");
    preferred_picks = 0;
    mg_held = 0;
    triggers_hot = 0;
    finishes = 0;
    rfms = 0;
    forced_rfms = 0;
    holds_seen = 0;
    rows17_pick = 0;
    resets_done = 0;
    toggles = 0;
    model_reset();
    stand_in_reset();
    cyc = 0;

    repeat (4) @(negedge clk);
    rst_n = 1;
    run_cyc = 0;
    watchdog = 0;

    // Each pass drives the cycle that starts at this falling edge, then checks
    // the outputs of the next cycle at the following falling edge
    while (run_cyc < cycles || (maint_state != M_IDLE) || m_vr_valid || pending_agg()) begin
      if (run_cyc >= cycles) act_pct = 0;

      // A count held at its limit meets a threshold equal to it. The ACTs pause
      // around the change, which the design registers a cycle later.
      if (test_name == "mg_saturate") begin
        if (run_cyc == cycles - 1000) act_pct = 0;
        if (run_cyc == cycles - 980) begin
          thresh = MG_MAX;
          apply_settings();
        end
        if (run_cyc == cycles - 960) act_pct = 100;
      end

      // Row-hammer control switched off and on under traffic
      if (test_name == "toggle" && $urandom_range(0, 599) == 0) begin
        en = !en;
        apply_settings();
        toggles++;
      end
      if (prefer_on && !pending_agg() && !m_vr_valid && maint_state == M_IDLE && $urandom_range(
              0, 49
          ) == 0)
        vr_prefer = {$urandom(), $urandom()} & {$urandom(), $urandom()};
      drive_cycle(vr_final, vr_bank);
      rfm_done_hist[hist(cyc)] = m_rfm_done;
      model_command(cyc, s_row_valid, s_row_cmd, {s_row_rank, s_row_bg, s_row_ba}, s_row_row,
                    s_row_ab, vr_final, vr_bank);
      cyc++;
      run_cyc++;
      @(negedge clk);
      watchdog++;
      if (watchdog > cycles + 20000) begin
        fail("watchdog: maintenance did not drain");
        break;
      end

      // Reset in the middle of a victim refresh
      if (resets_done < reset_count && maint_state == M_VR_GAP &&
          run_cyc > (resets_done + 1) * cycles / 3) begin
        resets_done++;
        $display("reset at cycle %0d in a victim refresh of bank %0d", cyc, maint_bank);
        rst_n = 0;
        s_row_valid = 0;
        m_vr_done = 0;
        m_rfm_done = 0;
        repeat (3) @(negedge clk);
        check(
            !m_vr_valid && !m_rfm_valid && rh_agg_valid == '0 && rh_act_hold == '0 &&
              !mit_charge && rfm_pend == '0 && cnt_mit == 0,
            "outputs idle in reset");
        rst_n = 1;
        model_reset();
        stand_in_reset();
      end else begin
        check_outputs(cyc);
      end

      // Twenty rows of one bank in turn trigger nothing on their own
      if (test_name == "rows17" && cyc == phase_cycle) begin
        check(triggers_hot == 0, "twenty rows of one bank in turn triggered");
      end
    end

    // Let the last counters settle and compare a few more cycles
    for (int k = 0; k < 8; k++) begin
      s_row_valid = 0;
      m_vr_done = 0;
      m_rfm_done = 0;
      rfm_done_hist[hist(cyc)] = 0;
      model_command(cyc, 0, 0, 0, 0, 0, 0, 0);
      cyc++;
      @(negedge clk);
      check_outputs(cyc);
    end

    $display(
        "triggers %0d (hot bank %0d), victim refreshes finished %0d, RFMs %0d (forced %0d), hold cycles %0d",
        triggers, triggers_hot, finishes, rfms, forced_rfms, holds_seen);

    // The stimulus must have reached what the test is about
    if (prefer_on) check(preferred_picks > 0, "no preferred bank went ahead of a lower one");
    case (test_name)
      "single", "double", "edge", "b2b", "clear", "reset":
      check(triggers_hot > 2, "too few triggers");
      "rows17": check(triggers_hot > 0, "no trigger from the hot row");
      "rfm": check(forced_rfms > 0 && rfms > forced_rfms, "both forced and normal RFMs");
      "disabled": check(triggers == 0 && rfms == 0, "no activity while disabled");
      "saturate": check(rfms > 2 && saturated > 20, "counts held at 1023");
      "mg_saturate":
      check(mg_held > 20 && triggers_hot > 0, "row count held at its limit, then triggered");
      "toggle": check(toggles > 4 && triggers > 0 && rfms > 0, "toggles, triggers and RFMs");
      default: check(triggers > 0 && rfms > 0, "triggers and RFMs");
    endcase

    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
      $error("test failed");
    end
    $finish;
  end

  function automatic int lowest_any(int n);
    for (int k = 0; k < NB; k++) if (agg_hist[n][k]) return k;
    return -1;
  endfunction

  function automatic bit pending_agg();
    for (int b = 0; b < NB; b++) if (exp_agg_valid[b]) return 1;
    return events.size() != 0;
  endfunction

endmodule
