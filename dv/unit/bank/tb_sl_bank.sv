// Unit testbench for sl_bank: random legal traffic against a history-based timing model
`timescale 1ns / 1ps
`include "sl_defs.vh"

module tb_sl_bank;

  localparam int NB = `SL_NUM_BANKS;
  localparam int NR = `SL_NUM_RANKS;
  localparam int NG = 8;
  localparam int NEVER = -1000000;
  localparam int PHASES = 8;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  `include "sl_unit_report.svh"

  // DUT
  logic                     row_valid;
  logic [`SL_DFI_CMD_W-1:0] row_cmd;
  logic [   `SL_RANK_W-1:0] row_rank;
  logic [     `SL_BG_W-1:0] row_bg;
  logic [     `SL_BA_W-1:0] row_ba;
  logic                     row_ab;
  logic                     col_valid;
  logic [`SL_DFI_CMD_W-1:0] col_cmd;
  logic [   `SL_RANK_W-1:0] col_rank;
  logic [     `SL_BG_W-1:0] col_bg;
  logic [     `SL_BA_W-1:0] col_ba;
  logic [NB-1:0] act_ok, rd_ok, wr_ok, pre_ok, rd_near;
  logic [`SL_NUM_SB-1:0] group_ref_ok;
  logic [NR-1:0] rank_ref_ok;
  logic [31:0] tim0, tim1, tim2, tim3, tim4, tim5;
  logic [`SL_BANK_W-1:0] cnt_idx;
  logic [ `SL_CNT_W-1:0] cnt_act;

  sl_bank dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_row_valid (row_valid),
      .s_row_cmd   (row_cmd),
      .s_row_rank  (row_rank),
      .s_row_bg    (row_bg),
      .s_row_ba    (row_ba),
      .s_row_ab    (row_ab),
      .s_col_valid (col_valid),
      .s_col_cmd   (col_cmd),
      .s_col_rank  (col_rank),
      .s_col_bg    (col_bg),
      .s_col_ba    (col_ba),
      .bank_act_ok (act_ok),
      .bank_rd_ok  (rd_ok),
      .bank_wr_ok  (wr_ok),
      .bank_pre_ok (pre_ok),
      .group_ref_ok(group_ref_ok),
      .rank_ref_ok (rank_ref_ok),
      .bank_rd_near(rd_near),
      .cfg_tim0    (tim0),
      .cfg_tim1    (tim1),
      .cfg_tim2    (tim2),
      .cfg_tim3    (tim3),
      .cfg_tim4    (tim4),
      .cfg_tim5    (tim5),
      .cnt_idx     (cnt_idx),
      .cnt_act     (cnt_act)
  );

  // Timing set
  int t_rcd, t_rp, t_ras, t_rc, t_rrd_s, t_rrd_l, t_ccd_s, t_ccd_l, t_ccd_l_wr;
  int t_wtr_s, t_wtr_l, t_rtp, t_wr, t_faw, t_rtw, t_rtr, t_rfcsb, t_rfmsb, t_rfc1, t_xs;

  // Command history, cycle numbers of the latest events. The vectors shown in
  // cycle now are compared with the model evaluated for a command in cycle at = now + 1.
  int now;
  int at;
  int last_act[NB], last_pre[NB], last_rd_bank[NB], last_wr_bank[NB];
  int last_rd_bg[NR][NG], last_wr_bg[NR][NG], last_act_bg[NR][NG];
  int act_hist [NR][4];
  int last_col;
  int last_rank_ref[NR], last_srx[NR];
  int last_refsb[`SL_NUM_SB], last_rfmsb[`SL_NUM_SB];
  bit in_sr[NR];
  bit is_open[NB];
  int act_count[NB];
  int act_at[$];
  int act_bank_at[$];

  int issued[16];
  int over_restrict = 0;

  function automatic int rank_of(int b);
    return b >> 5;
  endfunction
  function automatic int bg_of(int b);
    return (b >> 2) & 7;
  endfunction
  function automatic int ba_of(int b);
    return b & 3;
  endfunction
  function automatic int group_of(int b);
    return (rank_of(b) << 2) | ba_of(b);
  endfunction
  function automatic bit after(int last, int distance);
    return (at - last) >= distance;
  endfunction

  // Blocks from refresh and self-refresh
  function automatic bit bank_unblocked(int b);
    int r = rank_of(b);
    int g = group_of(b);
    return !in_sr[r] && after(
        last_rank_ref[r], t_rfc1
    ) && after(
        last_srx[r], t_xs
    ) && after(
        last_refsb[g], t_rfcsb
    ) && after(
        last_rfmsb[g], t_rfmsb
    );
  endfunction

  function automatic bit model_act(int b);
    int r = rank_of(b);
    bit ok = bank_unblocked(b) && after(last_act[b], t_rc) && after(last_pre[b], t_rp);
    for (int g = 0; g < NG; g++) begin
      ok &= after(last_act_bg[r][g], (g == bg_of(b)) ? t_rrd_l : t_rrd_s);
    end
    ok &= after(act_hist[r][3], t_faw);
    return ok;
  endfunction

  function automatic bit model_rd(int b);
    int r = rank_of(b);
    bit ok = bank_unblocked(b) && after(last_act[b], t_rcd) && after(last_col, 2);
    for (int rr = 0; rr < NR; rr++) begin
      for (int g = 0; g < NG; g++) begin
        if (rr != r) begin
          ok &= after(last_rd_bg[rr][g], t_rtr) && after(last_wr_bg[rr][g], t_rtr);
        end else begin
          ok &= after(last_rd_bg[rr][g], (g == bg_of(b)) ? t_ccd_l : t_ccd_s);
          ok &= after(last_wr_bg[rr][g], (g == bg_of(b)) ? t_wtr_l : t_wtr_s);
        end
      end
    end
    return ok;
  endfunction

  // A column command to another rank in cycle now + 2 holds this rank's RDs
  // up to now + 1 + tRTR (at least now + 3, as no two column commands are
  // adjacent). It delays the bank's RD when the own rank's timing alone
  // would allow that RD by then.
  function automatic bit by(int last, int distance, int rtr);
    return last + distance <= now + 1 + rtr;
  endfunction

  function automatic bit model_rd_near(int b);
    int r = rank_of(b);
    int g = group_of(b);
    int rtr = (t_rtr > 2) ? t_rtr : 2;
    bit ok = !in_sr[r] && by(
        last_rank_ref[r], t_rfc1, rtr
    ) && by(
        last_srx[r], t_xs, rtr
    ) && by(
        last_refsb[g], t_rfcsb, rtr
    ) && by(
        last_rfmsb[g], t_rfmsb, rtr
    ) && by(
        last_act[b], t_rcd, rtr
    );
    for (int k = 0; k < NG; k++) begin
      ok &= by(last_rd_bg[r][k], (k == bg_of(b)) ? t_ccd_l : t_ccd_s, rtr);
      ok &= by(last_wr_bg[r][k], (k == bg_of(b)) ? t_wtr_l : t_wtr_s, rtr);
    end
    return ok;
  endfunction

  function automatic bit model_wr(int b);
    int r = rank_of(b);
    bit ok = bank_unblocked(b) && after(last_act[b], t_rcd) && after(last_col, 2);
    for (int rr = 0; rr < NR; rr++) begin
      for (int g = 0; g < NG; g++) begin
        ok &= after(last_rd_bg[rr][g], t_rtw);
        if (rr != r) begin
          ok &= after(last_rd_bg[rr][g], t_rtr) && after(last_wr_bg[rr][g], t_rtr);
        end else begin
          ok &= after(last_wr_bg[rr][g], (g == bg_of(b)) ? t_ccd_l_wr : t_ccd_s);
        end
      end
    end
    return ok;
  endfunction

  function automatic bit model_pre(int b);
    return bank_unblocked(b) && after(last_act[b], t_ras) && after(last_rd_bank[b], t_rtp) &&
        after(last_wr_bank[b], t_wr);
  endfunction

  function automatic bit bank_idle(int b);
    return !is_open[b] && after(last_pre[b], t_rp) && bank_unblocked(b);
  endfunction

  function automatic bit model_group_ref(int grp);
    int r = grp >> 2;
    bit ok = 1'b1;
    for (int g = 0; g < NG; g++) ok &= bank_idle((r << 5) | (g << 2) | (grp & 3));
    return ok;
  endfunction

  function automatic bit model_rank_ref(int r);
    bit ok = 1'b1;
    if (in_sr[r]) return 1'b1;
    for (int b = r * 32; b < r * 32 + 32; b++) ok &= bank_idle(b);
    return ok;
  endfunction

  // Random timing sets: 0 typical, 1 minimum, 2 large, 3 mixed, 4 tFAW-bound
  function automatic int pick(int mode, int typical, int low, int high);
    case (mode)
      0: return typical;
      1: return low;
      2: return high - $urandom_range(0, high / 8);
      default:
      return ($urandom_range(0, 3) == 0) ? $urandom_range(low, high) : $urandom_range(low, 24);
    endcase
  endfunction

  task automatic program_timing(int mode);
    t_rcd = pick(mode, 6, 0, 255);
    t_rp = pick(mode, 6, 0, 255);
    t_ras = pick(mode, 13, 0, 255);
    t_rc = pick(mode, 19, 0, 255);
    t_rrd_s = pick(mode, 2, 0, 255);
    t_rrd_l = pick(mode, 2, 0, 255);
    t_ccd_s = pick(mode, 2, 2, 255);
    t_ccd_l = pick(mode, 2, 0, 255);
    t_ccd_l_wr = pick(mode, 8, 0, 255);
    t_wtr_s = pick(mode, 10, 0, 255);
    t_wtr_l = pick(mode, 12, 0, 255);
    t_rtp = pick(mode, 3, 0, 255);
    t_wr = pick(mode, 19, 0, 255);
    t_faw = pick(mode, 10, 0, 255);
    t_rtw = pick(mode, 8, 0, 255);
    t_rtr = pick(mode, 3, 2, 255);
    t_rfcsb = pick(mode, 52, 0, 255);
    t_rfmsb = pick(mode, 52, 0, 255);
    t_rfc1 = pick(mode, 118, 0, (mode == 3) ? 600 : 65535);
    t_xs = pick(mode, 122, 0, (mode == 3) ? 600 : 65535);
    if (mode == 4) begin
      // Activate rate bound by the four-activate window alone
      t_rrd_s = $urandom_range(0, 1);
      t_rrd_l = $urandom_range(0, 2);
      t_rc = $urandom_range(0, 4);
      t_rp = $urandom_range(0, 3);
      t_ras = $urandom_range(0, 3);
      t_faw = $urandom_range(3, 30);
    end
    if (mode == 2) begin
      // Long refresh blocks shortened so that a phase still sees traffic after them
      t_rfc1 = $urandom_range(1000, 3000);
      t_xs   = $urandom_range(1000, 3000);
    end
    tim0 = {t_rc[7:0], t_ras[7:0], t_rp[7:0], t_rcd[7:0]};
    tim1 = {t_ccd_l[7:0], t_ccd_s[7:0], t_rrd_l[7:0], t_rrd_s[7:0]};
    tim2 = {t_rtp[7:0], t_wtr_l[7:0], t_wtr_s[7:0], t_ccd_l_wr[7:0]};
    tim3 = {t_rtr[7:0], t_rtw[7:0], t_faw[7:0], t_wr[7:0]};
    tim4 = {t_rfmsb[7:0], t_rfcsb[7:0], 8'h00, 8'($urandom_range(3, 40))};
    tim5 = {t_xs[15:0], t_rfc1[15:0]};
    $display(
        "timing mode %0d: rcd %0d rp %0d ras %0d rc %0d rrd %0d/%0d ccd %0d/%0d/%0d wtr %0d/%0d",
        mode, t_rcd, t_rp, t_ras, t_rc, t_rrd_s, t_rrd_l, t_ccd_s, t_ccd_l, t_ccd_l_wr, t_wtr_s,
        t_wtr_l);
    $display("  rtp %0d wr %0d faw %0d rtw %0d rtr %0d rfcsb %0d rfmsb %0d rfc1 %0d xs %0d", t_rtp,
             t_wr, t_faw, t_rtw, t_rtr, t_rfcsb, t_rfmsb, t_rfc1, t_xs);
  endtask

  task automatic clear_history();
    for (int b = 0; b < NB; b++) begin
      last_act[b] = NEVER;
      last_pre[b] = NEVER;
      last_rd_bank[b] = NEVER;
      last_wr_bank[b] = NEVER;
      is_open[b] = 1'b0;
      act_count[b] = 0;
    end
    for (int r = 0; r < NR; r++) begin
      for (int g = 0; g < NG; g++) begin
        last_rd_bg[r][g]  = NEVER;
        last_wr_bg[r][g]  = NEVER;
        last_act_bg[r][g] = NEVER;
      end
      for (int k = 0; k < 4; k++) act_hist[r][k] = NEVER;
      last_rank_ref[r] = NEVER;
      last_srx[r] = NEVER;
      in_sr[r] = 1'b0;
    end
    for (int g = 0; g < `SL_NUM_SB; g++) begin
      last_refsb[g] = NEVER;
      last_rfmsb[g] = NEVER;
    end
    last_col = NEVER;
    act_at.delete();
    act_bank_at.delete();
  endtask

  // Compare one legality bit, exactly: a refusal of a legal command is over-restriction
  task automatic compare(string what, int index, bit model, bit dut_ok);
    checks++;
    if (dut_ok && !model) begin
      errors++;
      if (errors < 20)
        $display(
            "%0t ERROR %s %0d allowed at cycle %0d but the timing model forbids it",
            $time,
            what,
            index,
            now
        );
    end else if (!dut_ok && model) begin
      errors++;
      over_restrict++;
      if (errors < 20)
        $display(
            "%0t ERROR %s %0d refused at cycle %0d but the timing model allows it",
            $time,
            what,
            index,
            now
        );
    end
  endtask

  task automatic compare_all();
    at = now + 1;
    for (int b = 0; b < NB; b++) begin
      compare("ACT", b, model_act(b), act_ok[b]);
      compare("RD", b, model_rd(b), rd_ok[b]);
      compare("WR", b, model_wr(b), wr_ok[b]);
      compare("PRE", b, model_pre(b), pre_ok[b]);
      compare("RD near", b, model_rd_near(b), rd_near[b]);
    end
    for (int g = 0; g < `SL_NUM_SB; g++) compare("REFsb", g, model_group_ref(g), group_ref_ok[g]);
    for (int r = 0; r < NR; r++) compare("REFab", 8 + r, model_rank_ref(r), rank_ref_ok[r]);
  endtask

  // Activate counter read: the value counts every ACT at least two cycles before the index
  int idx_prev;
  bit idx_prev_valid;
  int expect_prev;

  task automatic check_counter();
    if (idx_prev_valid) begin
      checks++;
      if (cnt_act !== 32'(expect_prev)) begin
        errors++;
        $display("%0t ERROR act counter %0d reads %0d, expected %0d", $time, idx_prev, cnt_act,
                 expect_prev);
      end
    end
    idx_prev = $urandom_range(0, NB - 1);
    cnt_idx = idx_prev[`SL_BANK_W-1:0];
    expect_prev = act_count[idx_prev];
    for (int k = 0; k < act_at.size(); k++) begin
      if (act_bank_at[k] == idx_prev && act_at[k] > now - 2) expect_prev--;
    end
    idx_prev_valid = 1'b1;
  endtask

  // Random legal command choice. A command in cycle now is legal when the vectors
  // of cycle now - 1 allow it and it passes the scheduler's drop rules against
  // the commands of cycle now - 1, which those vectors do not count.
  int pick_list[$];
  bit quiet;
  logic [NB-1:0] act_ok_q, rd_ok_q, wr_ok_q, pre_ok_q;
  logic [`SL_NUM_SB-1:0] group_ref_ok_q;
  logic [NR-1:0] rank_ref_ok_q;
  bit prev_row_valid, prev_row_wide, prev_row_act, prev_col_valid;
  int prev_row_rank, prev_row_bank, prev_col_bank;

  // Rank-wide commands: PRE all-bank, REF, RFM, SRE and SRX
  function automatic bit wide_cmd(int cmd, bit ab);
    return (cmd == `SL_CMD_PRE && ab) || cmd == `SL_CMD_REF || cmd == `SL_CMD_RFM ||
        cmd == `SL_CMD_SRE || cmd == `SL_CMD_SRX;
  endfunction

  // Drop rules for a bank command (ACT, PRE, RD, WR) to bank b in cycle now
  function automatic bit prev_bank_clear(int b, bit is_col, bit is_act);
    if (prev_row_valid && (prev_row_wide ? (prev_row_rank == rank_of(b)) : (prev_row_bank == b)))
      return 1'b0;
    if (prev_row_valid && prev_row_act && is_act && prev_row_rank == rank_of(b)) return 1'b0;
    if (prev_col_valid && (is_col || prev_col_bank == b)) return 1'b0;
    return 1'b1;
  endfunction

  // Drop rules for a rank-wide command to rank r in cycle now
  function automatic bit prev_rank_clear(int r);
    return !(prev_row_valid && prev_row_rank == r) &&
        !(prev_col_valid && rank_of(prev_col_bank) == r);
  endfunction

  task automatic keep_vectors();
    act_ok_q = act_ok;
    rd_ok_q = rd_ok;
    wr_ok_q = wr_ok;
    pre_ok_q = pre_ok;
    group_ref_ok_q = group_ref_ok;
    rank_ref_ok_q = rank_ref_ok;
  endtask

  task automatic keep_commands(bit rv, int rcmd, int rrank, int rbank, bit rab, bit cv, int cbank);
    prev_row_valid = rv;
    prev_row_wide  = rv && wide_cmd(rcmd, rab);
    prev_row_act   = rv && rcmd == `SL_CMD_ACT;
    prev_row_rank  = rrank;
    prev_row_bank  = rbank;
    prev_col_valid = cv;
    prev_col_bank  = cbank;
  endtask

  task automatic clear_previous();
    act_ok_q = '0;
    rd_ok_q = '0;
    wr_ok_q = '0;
    pre_ok_q = '0;
    group_ref_ok_q = '0;
    rank_ref_ok_q = '0;
    keep_commands(1'b0, 0, 0, 0, 1'b0, 1'b0, 0);
  endtask

  task automatic choose_col(output bit valid, output bit is_wr, output int bank);
    valid = 1'b0;
    is_wr = 1'b0;
    bank  = 0;
    if ($urandom_range(0, 99) < 55) begin
      is_wr = $urandom_range(0, 99) < 40;
      pick_list.delete();
      for (int b = 0; b < NB; b++) begin
        if (is_open[b] && (is_wr ? wr_ok_q[b] : rd_ok_q[b]) && prev_bank_clear(b, 1'b1, 1'b0))
          pick_list.push_back(b);
      end
      if (pick_list.size() > 0) begin
        valid = 1'b1;
        bank  = pick_list[$urandom_range(0, pick_list.size()-1)];
      end
    end
  endtask

  task automatic choose_row(input bit col_valid_in, input int col_bank, output bit valid,
                            output int cmd, output int rank, output int bank, output bit ab);
    int choice = $urandom_range(0, 99);
    int col_r = col_valid_in ? rank_of(col_bank) : -1;
    valid = 1'b0;
    cmd = 0;
    rank = 0;
    bank = 0;
    ab = 1'b0;
    pick_list.delete();
    if (choice < 45 && !quiet) begin
      cmd = `SL_CMD_ACT;
      for (int b = 0; b < NB; b++)
      if (!is_open[b] && act_ok_q[b] && prev_bank_clear(b, 1'b0, 1'b1)) pick_list.push_back(b);
    end else if (choice < 75) begin
      cmd = `SL_CMD_PRE;
      for (int b = 0; b < NB; b++)
      if (is_open[b] && pre_ok_q[b] && !(col_valid_in && b == col_bank) && prev_bank_clear(
              b, 1'b0, 1'b0
          ))
        pick_list.push_back(b);
    end else if (choice < 80) begin
      cmd = `SL_CMD_PRE;
      ab  = 1'b1;
      for (int r = 0; r < NR; r++)
      if ((&pre_ok_q[r*32+:32]) && r != col_r && prev_rank_clear(r)) pick_list.push_back(r);
    end else if (choice < 88) begin
      cmd = ($urandom_range(0, 2) == 0) ? `SL_CMD_RFM : `SL_CMD_REF;
      for (int g = 0; g < `SL_NUM_SB; g++) begin
        if (group_ref_ok_q[g] && !(col_valid_in && rank_of(
                col_bank
            ) == (g >> 2)) && prev_rank_clear(
                g >> 2
            ))
          pick_list.push_back(g);
      end
    end else if (choice < 96) begin
      cmd = ($urandom_range(0, 2) == 0) ? `SL_CMD_RFM : `SL_CMD_REF;
      ab  = 1'b1;
      for (int r = 0; r < NR; r++)
      if (rank_ref_ok_q[r] && !in_sr[r] && r != col_r && prev_rank_clear(r)) pick_list.push_back(r);
    end else if (choice < 97) begin
      cmd = `SL_CMD_SRE;
      for (int r = 0; r < NR; r++)
      if (rank_ref_ok_q[r] && !in_sr[r] && r != col_r && prev_rank_clear(r)) pick_list.push_back(r);
    end else begin
      cmd = `SL_CMD_SRX;
      for (int r = 0; r < NR; r++)
      if (rank_ref_ok_q[r] && in_sr[r] && prev_rank_clear(r)) pick_list.push_back(r);
    end
    if (pick_list.size() == 0) return;
    valid = 1'b1;
    if (cmd == `SL_CMD_ACT || (cmd == `SL_CMD_PRE && !ab)) begin
      bank = pick_list[$urandom_range(0, pick_list.size()-1)];
      rank = rank_of(bank);
    end else if ((cmd == `SL_CMD_REF || cmd == `SL_CMD_RFM) && !ab) begin
      bank = pick_list[$urandom_range(0, pick_list.size()-1)];
      rank = bank >> 2;
      bank = (rank << 5) | ($urandom_range(0, 7) << 2) | (bank & 3);
    end else begin
      rank = pick_list[$urandom_range(0, pick_list.size()-1)];
      bank = (rank << 5) | $urandom_range(0, 31);
    end
  endtask

  // Model update for the commands of cycle now
  task automatic record(bit rv, int rcmd, int rrank, int rbank, bit rab, bit cv, bit cwr,
                        int cbank);
    if (rv) begin
      issued[rcmd]++;
      case (rcmd)
        `SL_CMD_ACT: begin
          last_act[rbank] = now;
          last_act_bg[rrank][bg_of(rbank)] = now;
          for (int k = 3; k > 0; k--) act_hist[rrank][k] = act_hist[rrank][k-1];
          act_hist[rrank][0] = now;
          is_open[rbank] = 1'b1;
          act_count[rbank]++;
          act_at.push_back(now);
          act_bank_at.push_back(rbank);
          if (act_at.size() > 8) begin
            void'(act_at.pop_front());
            void'(act_bank_at.pop_front());
          end
        end
        `SL_CMD_PRE: begin
          for (int b = 0; b < NB; b++) begin
            if (b == rbank || (rab && rank_of(b) == rrank)) begin
              last_pre[b] = now;
              is_open[b]  = 1'b0;
            end
          end
        end
        `SL_CMD_REF, `SL_CMD_RFM: begin
          if (rab) last_rank_ref[rrank] = now;
          else if (rcmd == `SL_CMD_REF) last_refsb[group_of(rbank)] = now;
          else last_rfmsb[group_of(rbank)] = now;
        end
        `SL_CMD_SRE: in_sr[rrank] = 1'b1;
        `SL_CMD_SRX: begin
          in_sr[rrank] = 1'b0;
          last_srx[rrank] = now;
        end
        default: ;
      endcase
    end
    if (cv) begin
      issued[cwr?`SL_CMD_WR : `SL_CMD_RD]++;
      last_col = now;
      if (cwr) begin
        last_wr_bank[cbank] = now;
        last_wr_bg[rank_of(cbank)][bg_of(cbank)] = now;
      end else begin
        last_rd_bank[cbank] = now;
        last_rd_bg[rank_of(cbank)][bg_of(cbank)] = now;
      end
    end
  endtask

  // Fields of an idle bus are random: only the valid bits mark them unused
  task automatic drive_idle();
    row_valid = 1'b0;
    row_cmd = $urandom;
    row_rank = $urandom;
    row_bg = $urandom;
    row_ba = $urandom;
    row_ab = $urandom;
    col_valid = 1'b0;
    col_cmd = $urandom;
    col_rank = $urandom;
    col_bg = $urandom;
    col_ba = $urandom;
  endtask

  initial watchdog(WATCHDOG);

  initial begin
    int phase_cycles;
    int mode;
    bit rv, cv, cwr, rab;
    int rcmd, rrank, rbank, cbank;
    phase_cycles = 6000;
    void'($value$plusargs("cycles=%d", phase_cycles));
    drive_idle();
    cnt_idx = '0;
    for (int phase = 0; phase < PHASES; phase++) begin
      mode  = (phase < 5) ? phase : $urandom_range(0, 4);
      rst_n = 1'b0;
      program_timing(mode);
      clear_history();
      idx_prev_valid = 1'b0;
      clear_previous();
      repeat (3) @(posedge clk);
      #0.1 rst_n = 1'b1;
      now = 0;
      // Legality settles over the first cycles after reset
      repeat (2) begin
        @(posedge clk);
        now++;
      end
      for (int n = 0; n < phase_cycles; n++) begin
        @(posedge clk);
        #0.1;
        now++;
        quiet = ((now / 700) % 3) == 2;
        compare_all();
        check_counter();
        choose_col(cv, cwr, cbank);
        choose_row(cv, cbank, rv, rcmd, rrank, rbank, rab);
        drive_idle();
        if (rv) begin
          row_valid = 1'b1;
          row_cmd = rcmd[3:0];
          row_rank = rrank[0];
          row_bg = bg_of(rbank);
          row_ba = ba_of(rbank);
          row_ab = rab;
        end
        if (cv) begin
          col_valid = 1'b1;
          col_cmd = cwr ? `SL_CMD_WR : `SL_CMD_RD;
          col_rank = rank_of(cbank);
          col_bg = bg_of(cbank);
          col_ba = ba_of(cbank);
        end
        record(rv, rcmd, rrank, rbank, rab, cv, cwr, cbank);
        keep_vectors();
        keep_commands(rv, rcmd, rrank, rbank, rab, cv, cbank);
      end
      // Reset lands in the middle of traffic
      @(posedge clk);
      #0.1 drive_idle();
    end
    $display("issued ACT %0d RD %0d WR %0d PRE %0d REF %0d RFM %0d SRE %0d SRX %0d",
             issued[`SL_CMD_ACT], issued[`SL_CMD_RD], issued[`SL_CMD_WR], issued[`SL_CMD_PRE],
             issued[`SL_CMD_REF], issued[`SL_CMD_RFM], issued[`SL_CMD_SRE], issued[`SL_CMD_SRX]);
    if (issued[`SL_CMD_ACT] == 0 || issued[`SL_CMD_RD] == 0 || issued[`SL_CMD_WR] == 0 ||
        issued[`SL_CMD_REF] == 0 || issued[`SL_CMD_SRX] == 0) begin
      errors++;
      $display("ERROR a command type was never issued");
    end
    finish_test();
  end

endmodule
