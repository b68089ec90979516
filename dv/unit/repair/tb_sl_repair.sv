// Unit testbench for sl_repair: tracking, policy, FIFO, copy window, PPR control and reset
`timescale 1ns / 1ps
`include "sl_defs.vh"

module tb_sl_repair;

  localparam int WATCHDOG = 400000;
  localparam int WIN = `SL_REP_WIN;
  localparam int LW = `SL_REP_LOC_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // Unit ports
  logic ctrl_enable;
  logic event_valid;
  logic [`SL_ECC_RES_W-1:0] event_type;
  logic [`SL_PORT_W-1:0] event_port;
  logic event_sc, event_final;
  logic [`SL_FOLD_W-1:0] event_fold;
  logic [`SL_REP_DEV_W-1:0] event_dev;
  logic copy_valid, copy_ready, copy_sc;
  logic [`SL_BANK_W-1:0] copy_bank;
  logic [`SL_ROW_W-1:0] copy_row;
  logic [`SL_COL_W-1:0] copy_col;
  logic [`SL_REP_WIN_W-1:0] copy_slot;
  logic [WIN*`SL_BANK_W-1:0] copy_dst_bank;
  logic [WIN*`SL_ROW_W-1:0] copy_dst_row;
  logic [WIN*`SL_COL_W-1:0] copy_dst_col;
  logic [`SL_NUM_SC-1:0] copy_done;
  logic [`SL_NUM_SC*`SL_REP_WIN_W-1:0] copy_done_slot;
  logic [`SL_REP_RANKS-1:0] spare_valid;
  logic [`SL_REP_RANKS*`SL_REP_BANK_W-1:0] spare_bank;
  logic spare_busy;
  logic [`SL_REP_RANK_W-1:0] spare_sel;
  logic [`SL_ROW_W-1:0] next_row;
  logic [`SL_COL_W-1:0] next_col;
  logic redir_valid, redir_sc;
  logic [`SL_BANK_W-1:0] redir_bank, redir_dst_bank;
  logic [`SL_ROW_W-1:0] redir_row, redir_dst_row;
  logic [`SL_REP_PHASE_W-1:0] redir_phase;
  logic [WIN-1:0] lock_valid, lock_sc;
  logic [WIN*`SL_BANK_W-1:0] lock_bank;
  logic [ WIN*`SL_ROW_W-1:0] lock_row;
  logic [ WIN*`SL_COL_W-1:0] lock_col;
  logic ppr_hold, ppr_start, ppr_sc, ppr_rank;
  logic [ `SL_BG_W-1:0] ppr_bg;
  logic [ `SL_BA_W-1:0] ppr_ba;
  logic [`SL_ROW_W-1:0] ppr_row;
  logic ppr_quiet, ppr_done;
  logic [`SL_REP_RANKS*`SL_REF_ROOM_W-1:0] ref_room;
  logic [`SL_NUM_SC*`SL_REF_LEFT_W-1:0] win_left;
  logic [31:0] cfg_map_cfg, cfg_ref_window, cfg_rep_cfg, cfg_rep_pace, cfg_ppr_cfg, cfg_rep_thresh;
  logic [16*32-1:0] cfg_ppr_step;
  logic req_valid, spare_wr, ppr_res_wr;
  logic [31:0] req_data, wr_data;
  logic [3:0] wr_strb;
  logic [31:0] rep_status, rep_current, rep_result, rep_cand_row, rep_cand_bank, rep_dev_fail;
  logic [31:0] rep_spare, ppr_res, ppr_len, rep_drops, tab_data;
  logic [`SL_REP_TAB_IDX_W-1:0] tab_idx;
  logic ev_row, ev_bank, ev_dev, ev_done, ev_refused, ev_drop;

  sl_repair dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_enable     (ctrl_enable),
      .s_event_valid   (event_valid),
      .s_event_type    (event_type),
      .s_event_port    (event_port),
      .s_event_sc      (event_sc),
      .s_event_final   (event_final),
      .s_event_fold    (event_fold),
      .s_event_dev     (event_dev),
      .m_copy_valid    (copy_valid),
      .m_copy_ready    (copy_ready),
      .m_copy_sc       (copy_sc),
      .m_copy_bank     (copy_bank),
      .m_copy_row      (copy_row),
      .m_copy_col      (copy_col),
      .m_copy_slot     (copy_slot),
      .m_copy_dst_bank (copy_dst_bank),
      .m_copy_dst_row  (copy_dst_row),
      .m_copy_dst_col  (copy_dst_col),
      .s_copy_done     (copy_done),
      .s_copy_done_slot(copy_done_slot),
      .m_spare_valid   (spare_valid),
      .m_spare_bank    (spare_bank),
      .m_spare_busy    (spare_busy),
      .m_spare_sel     (spare_sel),
      .m_copy_next_row (next_row),
      .m_copy_next_col (next_col),
      .m_redir_valid   (redir_valid),
      .m_redir_sc      (redir_sc),
      .m_redir_bank    (redir_bank),
      .m_redir_row     (redir_row),
      .m_redir_phase   (redir_phase),
      .m_redir_dst_bank(redir_dst_bank),
      .m_redir_dst_row (redir_dst_row),
      .m_lock_valid    (lock_valid),
      .m_lock_sc       (lock_sc),
      .m_lock_bank     (lock_bank),
      .m_lock_row      (lock_row),
      .m_lock_col      (lock_col),
      .m_ppr_hold      (ppr_hold),
      .m_ppr_start     (ppr_start),
      .m_ppr_sc        (ppr_sc),
      .m_ppr_rank      (ppr_rank),
      .m_ppr_bg        (ppr_bg),
      .m_ppr_ba        (ppr_ba),
      .m_ppr_row       (ppr_row),
      .s_ppr_quiet     (ppr_quiet),
      .s_ppr_done      (ppr_done),
      .s_ref_room      (ref_room),
      .s_win_left      (win_left),
      .cfg_map_cfg     (cfg_map_cfg),
      .cfg_ref_window  (cfg_ref_window),
      .cfg_rep_cfg     (cfg_rep_cfg),
      .cfg_rep_pace    (cfg_rep_pace),
      .cfg_ppr_cfg     (cfg_ppr_cfg),
      .cfg_ppr_step    (cfg_ppr_step),
      .req_data        (req_data),
      .cfg_rep_thresh  (cfg_rep_thresh),
      .req_valid       (req_valid),
      .spare_wr        (spare_wr),
      .ppr_res_wr      (ppr_res_wr),
      .wr_data         (wr_data),
      .wr_strb         (wr_strb),
      .rep_status      (rep_status),
      .rep_current     (rep_current),
      .rep_result      (rep_result),
      .rep_cand_row    (rep_cand_row),
      .rep_cand_bank   (rep_cand_bank),
      .rep_dev_fail    (rep_dev_fail),
      .rep_spare       (rep_spare),
      .ppr_res         (ppr_res),
      .ppr_len         (ppr_len),
      .rep_drops       (rep_drops),
      .tab_idx         (tab_idx),
      .tab_data        (tab_data),
      .ev_row          (ev_row),
      .ev_bank         (ev_bank),
      .ev_dev          (ev_dev),
      .ev_done         (ev_done),
      .ev_refused      (ev_refused),
      .ev_drop         (ev_drop)
  );

  int errors = 0;
  int checks = 0;
  longint now = 0;

  always @(posedge clk) now <= now + 1;

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("%0t ERROR cycle %0d: %s", $time, now, message);
  endtask

  task automatic check(bit ok, string message);
    checks++;
    if (!ok) fail(message);
  endtask

  always @(posedge clk) begin
    if (now > WATCHDOG) begin
      $display("TEST FAILED errors=%0d checks=%0d (watchdog)", errors + 1, checks);
      $error("watchdog");
      $finish;
    end
  end

  // -------------------------------------------------------------------------
  // Geometry of the specification
  // -------------------------------------------------------------------------
  int row_bits = 6;
  int reserve = 1;

  function automatic int reserve_base();
    return ((1 << reserve) - 1) << (row_bits - reserve);
  endfunction

  function automatic int lender_of(int own5, int row);
    int k;
    k = row >> (row_bits - 5);
    return (k >= own5) ? k + 1 : k;
  endfunction

  function automatic int reserve_row(int row);
    return reserve_base() | (row & ((1 << (row_bits - 5)) - 1));
  endfunction

  // Location word {sc, rank, bg, ba, row}
  function automatic logic [LW-1:0] loc_of(int sc, int rank, int bank5, int row);
    return {sc[0], rank[0], bank5[4:0], row[17:0]};
  endfunction

  // A line as the copy sees it {sc, bank6, row, col}
  typedef struct packed {
    logic        sc;
    logic [5:0]  bank;
    logic [17:0] row;
    logic [6:0]  col;
  } line_t;

  // -------------------------------------------------------------------------
  // Driving
  // -------------------------------------------------------------------------
  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic set_map(int rb, int res, bit rank_en = 1);
    row_bits = rb;
    reserve = res;
    cfg_map_cfg = '0;
    cfg_map_cfg[`SL_MAP_CFG_ROW_BITS] = rb[4:0];
    cfg_map_cfg[`SL_MAP_CFG_RANK_EN] = rank_en;
    cfg_map_cfg[`SL_MAP_CFG_RESERVE] = res[2:0];
  endtask

  task automatic sw_request(bit kind, logic [LW-1:0] loc);
    req_data = '0;
    req_data[LW-1:0] = loc;
    req_data[`SL_REP_LOC_KIND] = kind;
    req_valid = 1'b1;
    step();
    req_valid = 1'b0;
  endtask

  task automatic write_res(logic [31:0] value);
    wr_data = value;
    wr_strb = 4'hF;
    ppr_res_wr = 1'b1;
    step();
    ppr_res_wr = 1'b0;
  endtask

  task automatic send_event(logic [`SL_ECC_RES_W-1:0] kind, bit final_decode, logic [LW-1:0] loc,
                            int dev);
    event_valid = 1'b1;
    event_type = kind;
    event_final = final_decode;
    event_sc = loc[`SL_REP_LOC_SC];
    event_fold = {loc[23:0], 7'($urandom)};
    event_dev = dev[3:0];
    event_port = 3'($urandom % 8);
    step();
    event_valid = 1'b0;
  endtask

  task automatic tab_read(int index, output logic [31:0] value);
    tab_idx = index[5:0];
    step();
    value = tab_data;
  endtask

  // -------------------------------------------------------------------------
  // Arbiter and scheduler stand-ins for the copy, with a location model
  // -------------------------------------------------------------------------
  int grant_pct = 100;
  int done_lat_max = 12;
  bit copy_check = 1;

  // Where the data of each logical line lives now, and the lines in flight
  line_t home[line_t];
  bit in_flight[line_t];
  line_t slot_line[WIN];
  line_t slot_src[WIN];
  line_t slot_dst[WIN];
  bit slot_busy[WIN];
  longint slot_due[WIN];
  int copies_granted, copies_done, max_window;

  // The copy that the bench expects: lines in order
  line_t expect_src[$];
  line_t expect_dst[$];
  line_t expect_log[$];

  function automatic line_t mk(int sc, int bank, int row, int col);
    line_t l;
    l.sc   = sc[0];
    l.bank = bank[5:0];
    l.row  = row[17:0];
    l.col  = col[6:0];
    return l;
  endfunction

  task automatic expect_spare(int sc, int rank, int bank5);
    for (int r = 0; r < reserve_base(); r++) begin
      for (int c = 0; c < 128; c++) begin
        line_t s;
        s = mk(sc, rank * 32 + bank5, r, c);
        expect_src.push_back(s);
        expect_log.push_back(s);
        expect_dst.push_back(mk(sc, rank * 32 + lender_of(bank5, r), reserve_row(r), c));
      end
    end
  endtask

  task automatic expect_row(int sc, int rank, int bank5, int row, bit back);
    line_t own, staging;
    for (int c = 0; c < 128; c++) begin
      own = mk(sc, rank * 32 + bank5, row, c);
      staging = mk(sc, rank * 32 + lender_of(bank5, row), reserve_row(row), c);
      expect_src.push_back(back ? staging : own);
      expect_dst.push_back(back ? own : staging);
      expect_log.push_back(own);
    end
  endtask

  function automatic line_t home_of(line_t l);
    return home.exists(l) ? home[l] : l;
  endfunction

  always @(negedge clk) begin
    copy_ready <= copy_valid && rst_n && (($urandom % 100) < grant_pct);
  end

  // Grants and completions at the rising edge
  always @(posedge clk) begin
    if (!rst_n) begin
      copy_done <= '0;
      copy_done_slot <= '0;
      for (int w = 0; w < WIN; w++) begin
        slot_busy[w] = 0;
        slot_line[w] = '0;
        slot_src[w]  = '0;
        slot_dst[w]  = '0;
      end
      in_flight.delete();
    end else begin
      logic done_any;
      int   pick;
      done_any = 0;
      // Completion of the previous cycle, seen by the unit at this edge
      for (int s = 0; s < `SL_NUM_SC; s++) begin
        if (copy_done[s]) begin
          int w;
          w = copy_done_slot[s*2+:2];
          home[slot_line[w]] = slot_dst[w];
          in_flight.delete(slot_line[w]);
          slot_busy[w] = 0;
          copies_done++;
        end
      end
      if (copy_valid && copy_ready) begin
        line_t src;
        src = mk(copy_sc, copy_bank, copy_row, copy_col);
        copies_granted++;
        check(!slot_busy[copy_slot], "copy granted into a busy window entry");
        if (copy_check) begin
          check(expect_src.size() > 0, "copy read beyond the expected lines");
          if (expect_src.size() > 0) begin
            check(src == expect_src[0], $sformatf("copy source %p, expected %p", src, expect_src[0]
                  ));
            check(home_of(expect_log[0]) == src, "copy read of a line whose data is not there");
            slot_line[copy_slot] = expect_log.pop_front();
            slot_dst[copy_slot]  = expect_dst.pop_front();
            void'(expect_src.pop_front());
          end
        end
        slot_src[copy_slot] = src;
        slot_busy[copy_slot] = 1;
        in_flight[slot_line[copy_slot]] = 1;
        slot_due[copy_slot] = now + 1 + ($urandom % done_lat_max);
      end
      // One completion per cycle, any due entry, from the copy's subchannel
      pick = -1;
      for (int w = 0; w < WIN; w++) begin
        int v;
        v = (w + $urandom) % WIN;
        if (pick < 0 && slot_busy[v] && slot_due[v] <= now && !(copy_done != 0 && copy_done_slot[slot_src[v].sc*2+:2] == v))
          pick = v;
      end
      copy_done <= '0;
      if (pick >= 0) begin
        copy_done[slot_src[pick].sc] <= 1'b1;
        copy_done_slot[slot_src[pick].sc*2+:2] <= pick[1:0];
        slot_due[pick] = 64'h7FFF_FFFF_FFFF;
      end
    end
  end

  // Window size, destinations and locks after each edge
  always @(negedge clk) begin
    if (rst_n && copy_check) begin
      int busy_count;
      busy_count = 0;
      for (int w = 0; w < WIN; w++) begin
        if (slot_busy[w]) begin
          busy_count++;
          check(lock_valid[w], $sformatf("window entry %0d in flight but not locked", w));
          check(mk(lock_sc[w], lock_bank[w*6+:6], lock_row[w*18+:18], lock_col[w*7+:7]
                ) == slot_line[w], "lock entry holds another line");
          check(mk(lock_sc[w], copy_dst_bank[w*6+:6], copy_dst_row[w*18+:18], copy_dst_col[w*7+:7]
                ) == slot_dst[w], $sformatf("destination of entry %0d", w));
        end else begin
          check(!lock_valid[w], $sformatf("window entry %0d locked with nothing in flight", w));
        end
      end
      if (busy_count > max_window) max_window = busy_count;
      check(busy_count <= WIN, "window over four lines");
    end
  end

  // The arbiter's rule applied to the exported state, for one logical line
  function automatic bit dut_locked(line_t l);
    for (int w = 0; w < WIN; w++) begin
      if (lock_valid[w] && mk(
              lock_sc[w], lock_bank[w*6+:6], lock_row[w*18+:18], lock_col[w*7+:7]
          ) == l)
        return 1;
    end
    return 0;
  endfunction

  function automatic line_t dut_physical(line_t l);
    int sel, bank5;
    logic [24:0] pos, ptr;
    sel   = {l.sc, l.bank[5]};
    bank5 = l.bank[4:0];
    pos   = {l.row, l.col};
    ptr   = {next_row, next_col};
    if (spare_valid[sel] && (spare_bank[sel*5+:5] == bank5) &&
        (!(spare_busy && spare_sel == sel) || pos < ptr))
      return mk(l.sc, l.bank[5] * 32 + lender_of(bank5, l.row), reserve_row(l.row), l.col);
    if (redir_valid && redir_sc == l.sc && redir_bank == l.bank && redir_row == l.row &&
        (redir_phase == `SL_REP_PHASE_HELD || (redir_phase == `SL_REP_PHASE_IN && pos < ptr) ||
         (redir_phase == `SL_REP_PHASE_OUT && pos >= ptr)))
      return mk(l.sc, redir_dst_bank, redir_dst_row, l.col);
    return l;
  endfunction

  line_t probe[$];
  int redirect_checks;

  always @(negedge clk) begin
    if (rst_n && copy_check) begin
      foreach (probe[i]) begin
        line_t l;
        l = probe[i];
        check(dut_locked(l) == in_flight.exists(l), $sformatf("lock of %p", l));
        if (!in_flight.exists(l)) begin
          check(dut_physical(l) == home_of(l), $sformatf(
                "redirect of %p to %p, data at %p", l, dut_physical(l), home_of(l)));
          redirect_checks++;
        end
      end
      // The lines around the pointer and in the window change every cycle
      probe.delete();
      for (int w = 0; w < WIN; w++) if (slot_busy[w]) probe.push_back(slot_line[w]);
      if (expect_log.size() > 0) probe.push_back(expect_log[0]);
      if (expect_log.size() > 1) probe.push_back(expect_log[1]);
      for (int w = 0; w < WIN; w++) if (!$isunknown(slot_line[w])) probe.push_back(slot_line[w]);
    end
  end

  // -------------------------------------------------------------------------
  // Stand-in for sl_init and the scheduler's quiesce
  // -------------------------------------------------------------------------
  int quiet_lat = 5;
  int seq_len = 40;
  int holds, starts;
  longint quiet_at, done_at;

  always @(posedge clk) begin
    if (!rst_n) begin
      ppr_quiet <= 1'b0;
      ppr_done  <= 1'b0;
      quiet_at = -1;
      done_at  = -1;
    end else begin
      ppr_done <= 1'b0;
      if (ppr_hold && quiet_at < 0) begin
        quiet_at = now + quiet_lat;
        holds++;
      end
      if (!ppr_hold) begin
        quiet_at = -1;
        ppr_quiet <= 1'b0;
      end else if (now >= quiet_at) ppr_quiet <= 1'b1;
      if (ppr_start) begin
        check(ppr_hold && ppr_quiet, "sequence started without a quiet held rank");
        check(done_at < 0, "second start during a sequence");
        done_at = now + seq_len;
        starts++;
      end
      if (done_at >= 0 && now >= done_at) begin
        ppr_done <= 1'b1;
        done_at = -1;
      end
      if (done_at >= 0) check(ppr_hold, "hold dropped during the sequence");
    end
  end

  // -------------------------------------------------------------------------
  // Event counters
  // -------------------------------------------------------------------------
  int n_row, n_bank, n_dev, n_done, n_refused, n_drop;
  logic [31:0] results[$];

  always @(posedge clk) begin
    if (rst_n) begin
      n_row += ev_row;
      n_bank += ev_bank;
      n_dev += ev_dev;
      n_done += ev_done;
      n_refused += ev_refused;
      n_drop += ev_drop;
    end
  end

  always @(negedge clk) begin
    if (rst_n && (ev_done || ev_refused)) results.push_back(rep_result);
  end

  task automatic wait_idle(int limit = 200000);
    int n;
    n = 0;
    while ((rep_status[`SL_REP_STATUS_BUSY] || rep_status[`SL_REP_STATUS_FIFO] != 0) && n < limit) begin
      step();
      n++;
    end
    step(4);
    check(n < limit, "repair unit never went idle");
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    ctrl_enable = 1'b1;
    event_valid = 0;
    event_type = '0;
    event_port = '0;
    event_sc = 0;
    event_final = 0;
    event_fold = '0;
    event_dev = '0;
    set_map(6, 1);
    cfg_ref_window = 32'd2000;
    cfg_rep_cfg = '0;
    cfg_rep_pace = 32'd1;
    cfg_ppr_cfg = 32'd2;
    cfg_ppr_step = '0;
    cfg_ppr_step[32+:32] = 32'd20;
    cfg_ppr_step[96+:32] = 32'd10;
    cfg_rep_thresh = `SL_REP_THRESH_RESET;
    req_valid = 0;
    req_data = '0;
    spare_wr = 0;
    ppr_res_wr = 0;
    wr_data = '0;
    wr_strb = '0;
    tab_idx = '0;
    ref_room = {4{21'd100000}};
    win_left = '0;
    expect_src.delete();
    expect_dst.delete();
    expect_log.delete();
    home.delete();
    step(4);
    rst_n = 1'b1;
    step(2);
  endtask

  // -------------------------------------------------------------------------
  // Tracking: row table, bank counts and device failures against a model
  // -------------------------------------------------------------------------
  typedef struct {
    bit valid;
    logic [LW-1:0] loc;
    int count;
    int dev;
    bit dev_valid;
    bit ue;
    bit cand;
  } entry_t;

  entry_t table_model[16];
  int bank_model[128];
  bit bank_cand_model[128];
  bit dev_map_model[20][64];
  int dev_cnt_model[20];
  bit dev_failed_model[20];
  logic [LW-1:0] last_cand;
  int exp_row, exp_bank, exp_dev;

  task automatic model_event(logic [`SL_ECC_RES_W-1:0] kind, bit final_decode, logic [LW-1:0] loc,
                             int dev, logic [31:0] res);
    int idx, thr, bthr, limit, b, slot;
    bit ce;
    ce = (kind == `SL_ECC_CE);
    if (!(ce || ((kind == `SL_ECC_UE || kind == `SL_ECC_MISADDR) && final_decode))) return;
    thr   = cfg_rep_thresh[7:0] == 0 ? 1 : cfg_rep_thresh[7:0];
    bthr  = cfg_rep_thresh[11:8] == 0 ? 1 : cfg_rep_thresh[11:8];
    limit = cfg_rep_thresh[19:16] == 0 ? 1 : cfg_rep_thresh[19:16];
    idx   = -1;
    for (int e = 0; e < 16; e++) if (table_model[e].valid && table_model[e].loc == loc) idx = e;
    if (idx < 0) begin
      for (int e = 15; e >= 0; e--) if (!table_model[e].valid) idx = e;
      if (idx < 0) begin
        idx = 0;
        for (int e = 1; e < 16; e++) if (table_model[e].count < table_model[idx].count) idx = e;
      end
      table_model[idx] = '{
          valid: 1,
          loc: loc,
          count: 0,
          dev: 0,
          dev_valid: 0,
          ue: 0,
          cand: 0
      };
    end
    if (ce) begin
      if (table_model[idx].count < 255) table_model[idx].count++;
      table_model[idx].dev = dev;
      table_model[idx].dev_valid = 1;
    end else table_model[idx].ue = 1;
    if (!table_model[idx].cand && (table_model[idx].count >= thr || table_model[idx].ue)) begin
      bit resource;
      table_model[idx].cand = 1;
      exp_row++;
      last_cand = loc;
      b = loc[24:18];
      resource = res[{loc[24], loc[23], loc[22:20]}];
      if (bank_model[b] < 15) bank_model[b]++;
      if (!bank_cand_model[b] && (bank_model[b] >= bthr || !resource)) begin
        bank_cand_model[b] = 1;
        exp_bank++;
      end
    end
    if (ce && dev < 10) begin
      slot = loc[24] * 10 + dev;
      if (!dev_map_model[slot][loc[23:18]]) begin
        dev_map_model[slot][loc[23:18]] = 1;
        dev_cnt_model[slot]++;
      end
      if (dev_cnt_model[slot] > limit && !dev_failed_model[slot]) begin
        dev_failed_model[slot] = 1;
        exp_dev++;
      end
    end
  endtask

  task automatic test_tracking(int rounds);
    logic [LW-1:0] pool[$];
    logic [31:0] res, word;
    for (int e = 0; e < 16; e++)
      table_model[e] = '{valid: 0, loc: '0, count: 0, dev: 0, dev_valid: 0, ue: 0, cand: 0};
    foreach (bank_model[b]) begin
      bank_model[b] = 0;
      bank_cand_model[b] = 0;
    end
    foreach (dev_cnt_model[d]) begin
      dev_cnt_model[d] = 0;
      dev_failed_model[d] = 0;
      for (int b = 0; b < 64; b++) dev_map_model[d][b] = 0;
    end
    cfg_rep_thresh = 32'h0003_0203 | (($urandom % 3) << 0);
    res = $urandom;
    write_res(res);
    for (int i = 0; i < 28; i++)
      pool.push_back(loc_of($urandom % 2, $urandom % 2, $urandom % 6, $urandom % 64));
    for (int i = 0; i < rounds; i++) begin
      logic [`SL_ECC_RES_W-1:0] kind;
      logic [LW-1:0] loc;
      bit final_decode;
      int dev, pick;
      pick = $urandom % 100;
      kind = pick < 70 ? `SL_ECC_CE : pick < 80 ? `SL_ECC_UE : pick < 88 ? `SL_ECC_MISADDR : `SL_ECC_POISON;
      final_decode = ($urandom % 3) != 0;
      loc = pool[$urandom%pool.size()];
      dev = $urandom % 11;
      model_event(kind, final_decode, loc, dev, res);
      send_event(kind, final_decode, loc, dev);
      step($urandom % 3);
    end
    step(6);
    for (int e = 0; e < 16; e++) begin
      tab_read(32 + 2 * e, word);
      check(word == {table_model[e].valid, 6'd0, table_model[e].loc}, $sformatf(
            "row entry %0d location %h, expected %h",
            e,
            word,
            {
              table_model[e].valid, 6'd0, table_model[e].loc
            }
            ));
      tab_read(33 + 2 * e, word);
      if (table_model[e].valid)
        check(
            word == {17'd0, table_model[e].cand, table_model[e].ue, table_model[e].dev_valid,
                       4'(table_model[e].dev), 8'(table_model[e].count)},
            $sformatf("row entry %0d flags %h count %0d", e, word, table_model[e].count));
    end
    for (int w = 0; w < 16; w++) begin
      logic [31:0] expect_word;
      for (int k = 0; k < 8; k++) expect_word[4*k+:4] = bank_model[8*w+k];
      tab_read(16 + w, word);
      check(word == expect_word, $sformatf(
            "bank count word %0d %h, expected %h", w, word, expect_word));
    end
    tab_read(3, word);
    check(word == 0, "PPR table words read as 0 from the unit");
    for (int d = 0; d < 20; d++)
      check(rep_dev_fail[(d/10)*16+d%10] == dev_failed_model[d], $sformatf("device failure %0d", d
            ));
    check(n_row == exp_row, $sformatf("row candidates %0d, expected %0d", n_row, exp_row));
    check(n_bank == exp_bank, $sformatf("bank candidates %0d, expected %0d", n_bank, exp_bank));
    check(n_dev == exp_dev, $sformatf("device failures %0d, expected %0d", n_dev, exp_dev));
    if (exp_row > 0) check(rep_cand_row == {1'b1, 6'd0, last_cand}, "last candidate row");
    check(rep_status == 0, "tracking with the policy off started a repair");
    $display("tracking: %0d rows, %0d banks, %0d devices", exp_row, exp_bank, exp_dev);
  endtask

  // Same-row events back to back, where the second stage forwards to the first
  task automatic test_forward();
    logic [  31:0] word;
    logic [LW-1:0] loc;
    cfg_rep_thresh = 32'h0004_0F05;
    loc = loc_of(1, 0, 9, 33);
    for (int i = 0; i < 4; i++) begin
      event_valid = 1'b1;
      event_type = `SL_ECC_CE;
      event_final = 1;
      event_sc = 1;
      event_fold = {loc[23:0], 7'd5};
      event_dev = 4'd2;
      step();
    end
    event_valid = 0;
    step(5);
    tab_read(32, word);
    check(word == {1'b1, 6'd0, loc}, "back-to-back events share one entry");
    tab_read(33, word);
    check(word[7:0] == 4, $sformatf("back-to-back events counted %0d times", word[7:0]));
    tab_read(34, word);
    check(word[31] == 0, "back-to-back events took a second entry");
    // Sixteen new rows, then one more replaces the lowest count
    for (int i = 0; i < 15; i++) send_event(`SL_ECC_CE, 1, loc_of(0, 1, i, 2 * i + 1), 1);
    send_event(`SL_ECC_CE, 1, loc_of(0, 1, 7, 2), 1);
    step(4);
    tab_read(32, word);
    check(word == {1'b1, 6'd0, loc}, "the highest count was replaced");
    tab_read(34, word);
    check(word == {1'b1, 6'd0, loc_of(0, 1, 7, 2)},
          "the lowest count, lowest index, was not replaced");
  endtask

  // -------------------------------------------------------------------------
  // Refusals of the head of the FIFO
  // -------------------------------------------------------------------------
  task automatic expect_outcome(int outcome, logic [LW-1:0] loc, bit kind, string what);
    step(3);
    check(results.size() == 1, $sformatf("%s: one result", what));
    if (results.size() > 0) begin
      logic [31:0] r;
      r = results.pop_front();
      check(r[`SL_REP_LOC_OUTCOME] == outcome, $sformatf(
            "%s: outcome %0d, expected %0d", what, r[30:27], outcome));
      check(r[LW-1:0] == loc && r[`SL_REP_LOC_KIND] == kind && r[31], $sformatf("%s: location", what
            ));
    end
    results.delete();
  endtask

  task automatic test_refuse();
    logic [LW-1:0] loc;
    copy_check = 0;
    // No reserve
    set_map(6, 0);
    write_res(32'hFFFF_FFFF);
    loc = loc_of(0, 0, 3, 5);
    sw_request(`SL_REP_KIND_PPR, loc);
    expect_outcome(`SL_REP_OUT_NO_RESERVE, loc, 0, "reserve zero");
    set_map(4, 1);
    sw_request(`SL_REP_KIND_SPARE, loc_of(0, 0, 3, 0));
    expect_outcome(`SL_REP_OUT_NO_RESERVE, loc_of(0, 0, 3, 0), 1, "fewer than five row bits");
    // Range: row in the reserve, above ROW_BITS, rank 1 with one rank
    set_map(6, 2);
    sw_request(`SL_REP_KIND_PPR, loc_of(0, 0, 3, 50));
    expect_outcome(`SL_REP_OUT_RANGE, loc_of(0, 0, 3, 50), 0, "row in the reserve");
    sw_request(`SL_REP_KIND_PPR, loc_of(0, 0, 3, 64));
    expect_outcome(`SL_REP_OUT_RANGE, loc_of(0, 0, 3, 64), 0, "row above ROW_BITS");
    set_map(6, 2, 0);
    sw_request(`SL_REP_KIND_SPARE, loc_of(1, 1, 3, 0));
    expect_outcome(`SL_REP_OUT_RANGE, loc_of(1, 1, 3, 0), 1, "rank 1 with one rank");
    set_map(6, 2);
    // No resource in the bank group
    write_res(32'hFFFF_FFFF & ~(32'h1 << (16 + 8 + 5)));
    sw_request(`SL_REP_KIND_PPR, loc_of(1, 1, 5 * 4 + 2, 7));
    expect_outcome(`SL_REP_OUT_NO_RESOURCE, loc_of(1, 1, 22, 7), 0, "no resource");
    // A spared rank refuses PPR and a second sparing
    ctrl_enable = 0;
    wr_data = 32'h0000_8300;
    wr_strb = 4'b0010;
    spare_wr = 1;
    step();
    spare_wr = 0;
    ctrl_enable = 1;
    step();
    check(spare_valid == 4'b0010 && spare_bank[5+:5] == 3 && rep_spare == 32'h0000_8300,
          "direct spare write");
    sw_request(`SL_REP_KIND_PPR, loc_of(0, 1, 9, 7));
    expect_outcome(`SL_REP_OUT_SPARED_RANK, loc_of(0, 1, 9, 7), 0, "PPR on a spared rank");
    sw_request(`SL_REP_KIND_SPARE, loc_of(0, 1, 4, 0));
    expect_outcome(`SL_REP_OUT_RANK_TAKEN, loc_of(0, 1, 4, 0), 1, "second spare of a rank");
    // Direct writes are ignored while enabled
    wr_data  = 32'h0000_0000;
    spare_wr = 1;
    step();
    spare_wr = 0;
    step();
    check(spare_valid == 4'b0010, "direct spare write taken while enabled");
    check(n_refused == 8 && n_done == 0, $sformatf("refusal events %0d", n_refused));
    check(!copy_valid && !redir_valid && !ppr_hold, "a refused request started something");
  endtask

  // -------------------------------------------------------------------------
  // FIFO: order, full and drops
  // -------------------------------------------------------------------------
  task automatic test_fifo();
    logic [LW-1:0] locs[$];
    set_map(6, 1);
    write_res(32'hFFFF_FFFF);
    grant_pct = 0;
    // The first request starts and stalls on its first copy read
    locs.push_back(loc_of(0, 0, 1, 3));
    sw_request(`SL_REP_KIND_PPR, locs[0]);
    step(2);
    expect_row(0, 0, 1, 3, 0);
    expect_row(0, 0, 1, 3, 1);
    check(
        rep_status[`SL_REP_STATUS_BUSY] && rep_status[`SL_REP_STATUS_STATE] == `SL_REP_STATE_COPY_IN,
        "first request runs");
    check(rep_current == {1'b1, 4'd0, 1'b0, 1'b0, locs[0]}, "current request");
    for (int i = 1; i <= 4; i++) begin
      locs.push_back(loc_of(i % 2, 0, 4 * i + 2, 10 + i));
      sw_request(`SL_REP_KIND_PPR, locs[i]);
    end
    step();
    check(rep_status[`SL_REP_STATUS_FIFO] == 4, $sformatf("FIFO count %0d", rep_status[10:8]));
    sw_request(`SL_REP_KIND_PPR, loc_of(1, 1, 1, 1));
    sw_request(`SL_REP_KIND_SPARE, loc_of(1, 1, 1, 0));
    step(2);
    check(rep_drops == 2 && n_drop == 2, $sformatf("drops %0d events %0d", rep_drops, n_drop));
    check(rep_status[`SL_REP_STATUS_FIFO] == 4, "a full FIFO took a request");
    // An automatic request that meets a full FIFO is dropped and comes back later
    cfg_rep_cfg = 32'h1;
    cfg_rep_thresh = 32'h0008_0F01;
    send_event(`SL_ECC_CE, 1, loc_of(1, 1, 2, 9), 3);
    step(4);
    check(rep_drops == 3, "automatic request not dropped on a full FIFO");
    check(n_row == 1, "candidate event of the dropped request");
    // Let everything run, in order
    copy_check = 1;
    for (int i = 1; i <= 4; i++) begin
      expect_row(locs[i][24], 0, locs[i][22:18], locs[i][17:0], 0);
      expect_row(locs[i][24], 0, locs[i][22:18], locs[i][17:0], 1);
    end
    grant_pct = 70;
    wait_idle();
    check(results.size() == 5, $sformatf("%0d results", results.size()));
    for (int i = 0; i < 5 && results.size() > 0; i++) begin
      logic [31:0] r;
      r = results.pop_front();
      check(r[LW-1:0] == locs[i] && r[`SL_REP_LOC_OUTCOME] == `SL_REP_OUT_DONE, $sformatf(
            "result %0d in order", i));
    end
    check(n_done == 5, "five repairs done");
    // The row of the dropped request raises it again with its next error
    cfg_rep_cfg = 32'h0;
    send_event(`SL_ECC_CE, 1, loc_of(1, 1, 2, 9), 3);
    step(4);
    check(n_row == 2, "a dropped candidate is raised again");
  endtask

  // -------------------------------------------------------------------------
  // Sparing of a bank with the copy window
  // -------------------------------------------------------------------------
  task automatic test_spare(int sc, int rank, int bank5, int pace);
    longint t0;
    logic [LW-1:0] loc;
    cfg_rep_pace = pace;
    loc = loc_of(sc, rank, bank5, 0);
    expect_spare(sc, rank, bank5);
    t0 = now;
    sw_request(`SL_REP_KIND_SPARE, loc);
    step(2);
    check(spare_valid[sc*2+rank] && spare_busy && spare_sel == sc * 2 + rank, "sparing state set");
    wait_idle();
    check(expect_src.size() == 0, $sformatf("%0d lines not copied", expect_src.size()));
    check(!spare_busy && spare_valid[sc*2+rank] && spare_bank[(sc*2+rank)*5+:5] == bank5,
          "spared bank");
    check(
        results.size() == 1 && results[0][`SL_REP_LOC_OUTCOME] == `SL_REP_OUT_DONE && results[0][25],
        "spare done");
    results.delete();
    // Every line of the bank is now served by the lenders
    for (int i = 0; i < 200; i++) begin
      line_t l;
      l = mk(sc, rank * 32 + bank5, $urandom % reserve_base(), $urandom % 128);
      check(dut_physical(l) == home_of(l) && dut_physical(l) == mk(
            sc, rank * 32 + lender_of(bank5, l.row), reserve_row(l.row), l.col),
            "spared line served by its lender");
    end
    if (pace > 1)
      check(now - t0 >= longint'(reserve_base()) * 128 * (pace + 1) - 200, "pace not kept");
    $display("spare of %0d lines in %0d cycles, window up to %0d, %0d redirect checks",
             copies_done, now - t0, max_window, redirect_checks);
  endtask

  // -------------------------------------------------------------------------
  // PPR control
  // -------------------------------------------------------------------------
  task automatic test_ppr_manual();
    logic [LW-1:0] loc;
    int bit_index;
    set_map(7, 3);
    write_res(32'hFFFF_FFFF);
    grant_pct = 80;
    loc = loc_of(1, 1, 13, 37);
    bit_index = 16 + 8 + (13 >> 2);
    expect_row(1, 1, 13, 37, 0);
    expect_row(1, 1, 13, 37, 1);
    sw_request(`SL_REP_KIND_PPR, loc);
    wait_idle();
    check(expect_src.size() == 0, "both halves copied");
    check(starts == 1, "one sequence");
    check(!ppr_res[bit_index] && (ppr_res | (32'h1 << bit_index)) == 32'hFFFF_FFFF,
          "resource used");
    check(!redir_valid, "row redirect cleared");
    check(ppr_sc == 1 && ppr_rank == 1 && {ppr_bg, ppr_ba} == 13 && ppr_row == 37,
          "sequence target");
    check(results.size() == 1 && results[0][`SL_REP_LOC_OUTCOME] == `SL_REP_OUT_DONE, "PPR done");
    results.delete();
    // Debit room too short: refused after copying the row back, resource kept
    ref_room[(1*2+1)*21+:21] = 21'd10;
    expect_row(1, 1, 8, 40, 0);
    expect_row(1, 1, 8, 40, 1);
    sw_request(`SL_REP_KIND_PPR, loc_of(1, 1, 8, 40));
    wait_idle();
    check(starts == 1, "sequence started with too little debit room");
    check(ppr_res[bit_index] == 0 && ppr_res[16+8+2] == 1, "resource of a refused repair");
    check(results.size() == 1 && results[0][`SL_REP_LOC_OUTCOME] == `SL_REP_OUT_DEBIT,
          "debit refusal");
    check(expect_src.size() == 0 && !redir_valid, "refused row copied back");
    results.delete();
  endtask

  task automatic test_ppr_auto();
    logic [LW-1:0] loc;
    set_map(6, 1);
    write_res(32'hFFFF_FFFF);
    cfg_rep_cfg = 32'h1;
    cfg_rep_thresh = 32'h0008_0F03;
    loc = loc_of(0, 1, 20, 12);
    expect_row(0, 1, 20, 12, 0);
    expect_row(0, 1, 20, 12, 1);
    for (int i = 0; i < 3; i++) send_event(`SL_ECC_CE, 1, loc, 4);
    // No window yet: the row waits, served from the staging row
    repeat (3000) begin
      step();
      if (rep_status[`SL_REP_STATUS_STATE] == `SL_REP_STATE_WAIT_WINDOW) break;
    end
    check(rep_status[`SL_REP_STATUS_STATE] == `SL_REP_STATE_WAIT_WINDOW,
          "automatic PPR waits for a window");
    check(rep_current[`SL_REP_LOC_AUTO], "automatic request");
    check(redir_phase == `SL_REP_PHASE_HELD, "row held on its staging row");
    // A window too short for the sequence
    win_left[0+:16] = 16'(ppr_len + `SL_PPR_SLACK - 1);
    step(50);
    check(!ppr_hold && starts == 0, "started in a window that does not fit");
    win_left[0+:16] = 16'(ppr_len + `SL_PPR_SLACK);
    step(2);
    win_left[0+:16] = 16'd0;
    // The window closed before the rank was quiet, so it waits for the next one
    step(40);
    check(starts == 0 && rep_status[`SL_REP_STATUS_STATE] == `SL_REP_STATE_WAIT_WINDOW,
          "window closed at quiet");
    win_left[0+:16] = 16'd1500;
    wait_idle();
    check(starts == 1, "automatic sequence in its window");
    check(
        results.size() == 1 && results[0][`SL_REP_LOC_OUTCOME] == `SL_REP_OUT_DONE && results[0][26],
        "auto done");
    results.delete();
    // A sequence longer than any window is refused when automatic
    cfg_ref_window = 32'(ppr_len + `SL_PPR_SLACK - 1);
    write_res(32'hFFFF_FFFF);
    for (int i = 0; i < 3; i++) send_event(`SL_ECC_CE, 1, loc_of(0, 1, 21, 13), 4);
    step(10);
    check(results.size() == 1 && results[0][`SL_REP_LOC_OUTCOME] == `SL_REP_OUT_WINDOW,
          "window refusal");
    results.delete();
  endtask

  // PPR_LEN against the sum of WAIT + 1
  task automatic test_len(int rounds);
    for (int i = 0; i < rounds; i++) begin
      longint sum;
      int steps;
      steps = $urandom % 11;
      cfg_ppr_cfg = steps;
      for (int s = 0; s < 8; s++) begin
        cfg_ppr_step[64*s+:32] = $urandom;
        cfg_ppr_step[64*s+32+:32] = ($urandom % 4 == 0) ? $urandom : $urandom % 5000;
      end
      step(5);
      sum = 0;
      for (int s = 0; s < 8 && s < steps; s++) sum += longint'(cfg_ppr_step[64*s+32+:32]) + 1;
      if (sum > 32'hFFFF_FFFF) sum = 32'hFFFF_FFFF;
      check(ppr_len == sum[31:0], $sformatf("PPR_LEN %0d, expected %0d", ppr_len, sum));
    end
  endtask

  // Reset in the middle of a copy clears every redirect and the FIFO
  task automatic test_reset_mid_copy();
    set_map(6, 1);
    grant_pct  = 60;
    copy_check = 0;
    sw_request(`SL_REP_KIND_SPARE, loc_of(1, 0, 7, 0));
    sw_request(`SL_REP_KIND_PPR, loc_of(0, 0, 7, 3));
    step(300 + $urandom % 300);
    check(spare_busy && lock_valid != 0 || spare_busy, "copy running at the reset");
    rst_n = 0;
    step(2);
    rst_n = 1;
    step();
    check(spare_valid == 0 && !spare_busy && !redir_valid && lock_valid == 0 && !copy_valid,
          "redirects after reset");
    check(rep_status == 0 && rep_current == 0 && rep_result == 0 && ppr_res == 0,
          "status after reset");
    check(!ppr_hold && !ppr_start, "sequence after reset");
    step(100);
    check(!copy_valid && rep_status == 0, "the copy resumed after reset");
  endtask

  // -------------------------------------------------------------------------
  // Coverage closure
  // -------------------------------------------------------------------------

  // Row entry of a location in the table, -1 when none
  task automatic find_entry(logic [LW-1:0] loc, output int index, output logic [31:0] flags);
    logic [31:0] word;
    index = -1;
    flags = '0;
    for (int e = 0; e < 16; e++) begin
      tab_read(32 + 2 * e, word);
      if (word == {1'b1, 6'd0, loc}) begin
        index = e;
        tab_read(33 + 2 * e, flags);
      end
    end
  endtask

  function automatic int bank_index(logic [LW-1:0] loc);
    return int'(loc[24:18]);
  endfunction

  // Automatic sparing of a bank whose first candidate row reaches the bank threshold
  task automatic test_auto_spare();
    logic [LW-1:0] loc;
    set_map(6, 1);
    write_res(32'hFFFF_FFFF);
    cfg_rep_cfg = 32'h2;
    cfg_rep_thresh = 32'h0008_0101;
    loc = loc_of(0, 1, 12, 7);
    expect_spare(0, 1, 12);
    send_event(`SL_ECC_CE, 1, loc, 3);
    step(8);
    check(spare_busy, "automatic sparing not started");
    wait_idle();
    check(n_row == 1 && n_bank == 1, $sformatf("candidates %0d rows, %0d banks", n_row, n_bank));
    check(expect_src.size() == 0, $sformatf("%0d lines not copied", expect_src.size()));
    check(spare_valid == 4'b0010 && spare_bank[5+:5] == 12 && !spare_busy, "automatic spare state");
    check(results.size() == 1, $sformatf("%0d results", results.size()));
    if (results.size() > 0)
      check(
          results[0][`SL_REP_LOC_OUTCOME] == `SL_REP_OUT_DONE && results[0][`SL_REP_LOC_AUTO] &&
                results[0][`SL_REP_LOC_KIND] == `SL_REP_KIND_SPARE &&
                results[0][LW-1:0] == loc_of(
          0, 1, 12, 0), $sformatf("result %h", results[0]));
    results.delete();
  endtask

  // A software request in the cycle of an automatic one: both are queued, software first
  task automatic test_same_cycle_push();
    int pairs;
    bit both;
    copy_check = 0;
    set_map(6, 0);
    write_res(32'hFFFF_FFFF);
    cfg_rep_cfg = 32'h1;
    cfg_rep_thresh = 32'h0008_0F01;
    pairs = 0;
    for (int d = 0; d < 8; d++) begin
      logic [LW-1:0] auto_loc, sw_loc;
      auto_loc = loc_of(0, 0, d, 2 * d + 1);
      sw_loc   = loc_of(1, 1, d, 2 * d);
      results.delete();
      both = 0;
      send_event(`SL_ECC_CE, 1, auto_loc, 1);
      step(d);
      req_data = '0;
      req_data[LW-1:0] = sw_loc;
      req_valid = 1'b1;
      step();
      req_valid = 1'b0;
      for (int i = 0; i < 12; i++) begin
        // The requests are refused at once, so two are queued only when pushed together
        if (rep_status[`SL_REP_STATUS_FIFO] == 2) both = 1;
        step();
      end
      pairs += both;
      check(results.size() == 2, $sformatf("delay %0d: %0d results", d, results.size()));
      if (results.size() == 2) begin
        int first_auto;
        first_auto = both ? 1 : 0;
        for (int r = 0; r < 2; r++)
        check(results[r][`SL_REP_LOC_OUTCOME] == `SL_REP_OUT_NO_RESERVE, $sformatf(
              "delay %0d: outcome", d));
        if (both)
          check(
              !results[0][`SL_REP_LOC_AUTO] && results[0][LW-1:0] == sw_loc &&
                    results[1][`SL_REP_LOC_AUTO] && results[1][LW-1:0] == auto_loc,
              $sformatf("delay %0d: software request behind the automatic one of its cycle", d));
      end
    end
    check(pairs > 0, "no software and automatic push in one cycle");
    check(rep_drops == 0, $sformatf("%0d drops", rep_drops));
    results.delete();
  endtask

  // Byte strobes of the resource write, and thresholds of 0 counted as 1
  task automatic test_config_edges();
    copy_check = 0;
    write_res(32'hFFFF_FFFF);
    wr_data = 32'h0000_0000;
    wr_strb = 4'b0101;
    ppr_res_wr = 1'b1;
    step();
    ppr_res_wr = 1'b0;
    check(ppr_res == 32'hFF00_FF00, $sformatf("resources %h after a write of bytes 0 and 2", ppr_res
          ));
    cfg_rep_thresh = 32'h0;
    send_event(`SL_ECC_CE, 1, loc_of(0, 0, 1, 5), 2);
    step(6);
    check(n_row == 1 && n_bank == 1 && n_dev == 0, $sformatf(
          "first CE: %0d rows %0d banks %0d devices", n_row, n_bank, n_dev));
    send_event(`SL_ECC_CE, 1, loc_of(0, 0, 2, 6), 2);
    step(6);
    check(n_row == 2 && n_bank == 2 && n_dev == 1, $sformatf(
          "second CE: %0d rows %0d banks %0d devices", n_row, n_bank, n_dev));
    check(rep_dev_fail == 32'h0000_0004, $sformatf("device failures %h", rep_dev_fail));
    check(rep_status == 0, "a repair started with the policy off");
  endtask

  // Events of a row or bank in the cycles around the end of its repair
  task automatic stream_until_done(logic [LW-1:0] loc, output int after);
    longint done_cycle;
    event_type = `SL_ECC_CE;
    event_final = 1;
    event_sc = loc[`SL_REP_LOC_SC];
    event_fold = {loc[23:0], 7'd3};
    event_dev = 4'd10;
    event_port = '0;
    while (expect_src.size() > 12) step();
    event_valid = 1'b1;
    done_cycle  = -1;
    while (done_cycle < 0 || now < done_cycle + 24) begin
      step();
      if (done_cycle < 0 && (ev_done || ev_refused)) done_cycle = now;
    end
    event_valid = 1'b0;
    after = int'(now - done_cycle);
    step(8);
  endtask

  task automatic test_clear_race();
    logic [LW-1:0] loc;
    logic [31:0] flags, word;
    int after, index;
    set_map(6, 1);
    write_res(32'hFFFF_FFFF);
    cfg_rep_thresh = 32'h000F_0FFF;
    // Sparing: the bank's count and rows are cleared with events in both stages
    loc = loc_of(0, 0, 4, 9);
    expect_spare(0, 0, 4);
    sw_request(`SL_REP_KIND_SPARE, loc_of(0, 0, 4, 0));
    stream_until_done(loc, after);
    check(expect_src.size() == 0 && !spare_busy && spare_valid == 4'b0001, "spare finished");
    find_entry(loc, index, flags);
    check(index >= 0, "row of the spared bank missing after the clear");
    check(flags[7:0] >= after - 4 && flags[7:0] <= after + 4, $sformatf(
          "row count %0d with %0d events after the clear", flags[7:0], after));
    tab_read(16 + bank_index(loc) / 8, word);
    check(word[4*(bank_index(loc)%8)+:4] == 0, "bank count after the clear");
    // PPR: the row's entry is cleared with an event in the second stage
    results.delete();
    loc = loc_of(1, 0, 5, 20);
    expect_row(1, 0, 5, 20, 0);
    expect_row(1, 0, 5, 20, 1);
    sw_request(`SL_REP_KIND_PPR, loc);
    while (rep_status[`SL_REP_STATUS_STATE] != `SL_REP_STATE_COPY_OUT) step();
    stream_until_done(loc, after);
    check(results.size() == 1 && results[0][`SL_REP_LOC_OUTCOME] == `SL_REP_OUT_DONE, "PPR done");
    find_entry(loc, index, flags);
    check(index >= 0, "repaired row missing after the clear");
    check(flags[7:0] >= after - 4 && flags[7:0] <= after + 4 && !flags[14], $sformatf(
          "row count %0d with %0d events after the clear", flags[7:0], after));
    results.delete();
  endtask

  // An automatic PPR whose window closes after the quiesce started goes back to waiting
  task automatic test_window_close();
    logic [LW-1:0] loc;
    int holds_before;
    set_map(6, 1);
    write_res(32'hFFFF_FFFF);
    cfg_rep_cfg = 32'h1;
    cfg_rep_thresh = 32'h0008_0F03;
    loc = loc_of(0, 1, 20, 12);
    expect_row(0, 1, 20, 12, 0);
    expect_row(0, 1, 20, 12, 1);
    for (int i = 0; i < 3; i++) send_event(`SL_ECC_CE, 1, loc, 4);
    repeat (3000) begin
      step();
      if (rep_status[`SL_REP_STATUS_STATE] == `SL_REP_STATE_WAIT_WINDOW) break;
    end
    check(rep_status[`SL_REP_STATUS_STATE] == `SL_REP_STATE_WAIT_WINDOW,
          "automatic PPR waits for a window");
    holds_before = holds;
    win_left[0+:16] = 16'(ppr_len + `SL_PPR_SLACK + 1);
    step(3);
    win_left[0+:16] = 16'd0;
    step(40);
    check(holds == holds_before + 1, "the rank was not held for the window");
    check(!ppr_hold && starts == 0,
          "sequence started in a window that closed before the rank was quiet");
    check(rep_status[`SL_REP_STATUS_STATE] == `SL_REP_STATE_WAIT_WINDOW,
          "not back to waiting for a window");
    win_left[0+:16] = 16'd1500;
    wait_idle();
    check(starts == 1, "automatic sequence in the next window");
    check(results.size() == 1 && results[0][`SL_REP_LOC_OUTCOME] == `SL_REP_OUT_DONE,
          "automatic PPR done");
    results.delete();
  endtask

  initial begin
    string name;
    int rounds;
    if (!$value$plusargs("test=%s", name)) name = "tracking";
    rounds = 400;
    void'($value$plusargs("rounds=%d", rounds));
    do_reset();
    case (name)
      "tracking": begin
        copy_check = 0;
        test_tracking(rounds);
      end
      "forward": begin
        copy_check = 0;
        test_forward();
      end
      "refuse": test_refuse();
      "fifo": test_fifo();
      "spare": begin
        test_spare(1, 1, 6, 1);
      end
      "spare_pace": begin
        grant_pct = 100;
        done_lat_max = 3;
        set_map(5, 5);
        test_spare(0, 0, 31, 7);
      end
      "spare_slow": begin
        grant_pct = 30;
        done_lat_max = 60;
        set_map(6, 2);
        test_spare(0, 1, 0, 1);
      end
      "ppr": test_ppr_manual();
      "ppr_auto": test_ppr_auto();
      "len": test_len(rounds);
      "reset": test_reset_mid_copy();
      "cov_auto_spare": test_auto_spare();
      "cov_same_cycle": test_same_cycle_push();
      "cov_config": test_config_edges();
      "cov_pace0": test_spare(1, 0, 9, 0);
      "cov_clear_race": test_clear_race();
      "cov_window_close": test_window_close();
      default: fail($sformatf("unknown test %s", name));
    endcase
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
      $error("sl_repair test failed");
    end
    $finish;
  end

endmodule
