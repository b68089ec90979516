// Unit testbench of the subchannel scheduler
`timescale 1ns / 1ps
`include "sl_defs.vh"

module tb_sl_sched;

  // Timing set (controller cycles)
  localparam int T_RCD = 6, T_RP = 6, T_RAS = 13, T_RC = 19;
  localparam int T_RRD_S = 2, T_RRD_L = 3, T_CCD_S = 2, T_CCD_L = 4;
  localparam int T_CCD_L_WR = 8, T_WTR_S = 4, T_WTR_L = 8, T_RTP = 3;
  localparam int T_WR = 12, T_FAW = 10, T_RTW = 6, T_RTR = 3;
  localparam int T_RFCSB = 52, T_RFMSB = 52, T_RFC1 = 118;
  localparam int WL = 6;

  // tRAS of the bank model, lowered by the tests of rows kept open, and
  // tCCD_L, raised by the test of a slow urgent stream
  int   t_ras = T_RAS;
  int   t_ccd_l = T_CCD_L;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctrl_enable = 1'b0;
  always #1.25 clk = ~clk;

  // DUT ports
  logic s_ins_valid = 0, s_ins_write = 0, s_ins_stream = 0;
  logic [`SL_PORT_W-1:0] s_ins_port = 0;
  logic [`SL_BANK_W-1:0] s_ins_bank = 0;
  logic [`SL_ROW_W-1:0] s_ins_row = 0;
  logic [`SL_COL_W-1:0] s_ins_col = 0;
  logic [`SL_RTN_SLOT_W-1:0] s_ins_slot = 0;
  logic [`SL_MASK_W-1:0] s_ins_mask = 0;
  logic [`SL_LINE_W-1:0] s_ins_data = 0;
  wire [1:0] m_rq_free_valid;
  wire [2*`SL_PORT_W-1:0] m_rq_free_port;
  wire m_wq_free_valid, m_wq_alloc_valid;
  wire [`SL_PORT_W-1:0] m_wq_free_port, m_wq_alloc_port;
  logic [`SL_NUM_BANKS-1:0] bank_act_ok = 0, bank_rd_ok = 0, bank_wr_ok = 0, bank_pre_ok = 0;
  logic [`SL_NUM_BANKS-1:0] bank_rd_near = 0;
  logic [`SL_NUM_SB-1:0] group_ref_ok = 0;
  logic [`SL_NUM_RANKS-1:0] rank_ref_ok = 0;
  wire m_row_valid, m_row_ab, m_col_valid;
  wire [`SL_DFI_CMD_W-1:0] m_row_cmd, m_col_cmd;
  wire [`SL_RANK_W-1:0] m_row_rank, m_col_rank;
  wire [`SL_BG_W-1:0] m_row_bg, m_col_bg;
  wire [`SL_BA_W-1:0] m_row_ba, m_col_ba;
  wire [`SL_ROW_W-1:0] m_row_row;
  wire [`SL_COL_W-1:0] m_col_col;
  wire [`SL_TAG_W-1:0] m_col_tag;
  wire [`SL_FOLD_W-1:0] m_col_fold, m_wdata_fold;
  wire m_wdata_valid, m_wdata_half, m_wdata_poison;
  wire [`SL_HALF_W-1:0] m_wdata;
  logic s_dec_valid = 0;
  logic [`SL_TAG_W-1:0] s_dec_tag = 0;
  logic [`SL_LINE_W-1:0] s_dec_data = 0;
  logic [`SL_ECC_RES_W-1:0] s_dec_result = 0;
  logic [`SL_ERR_SYND_W-1:0] s_dec_synd = 0;
  logic [`SL_FOLD_W-1:0] s_dec_fold = 0;
  wire m_rtn_valid;
  logic m_rtn_ready = 1;
  wire [`SL_PORT_W-1:0] m_rtn_port;
  wire [`SL_RTN_SLOT_W-1:0] m_rtn_slot;
  wire [`SL_LINE_W-1:0] m_rtn_data;
  wire [`SL_AXI_RESP_W-1:0] m_rtn_resp;
  wire m_err_valid, m_err_retry, m_scrub_done, m_swb_drop;
  wire [`SL_ECC_RES_W-1:0] m_err_type;
  wire [`SL_PORT_W-1:0] m_err_port;
  wire [`SL_FOLD_W-1:0] m_err_fold;
  wire [`SL_ERR_SYND_W-1:0] m_err_synd;
  logic s_ref_valid = 0, s_ref_ab = 0, s_ref_force = 0;
  logic [`SL_DFI_CMD_W-1:0] s_ref_cmd = `SL_CMD_REF;
  logic [`SL_RANK_W-1:0] s_ref_rank = 0, s_rfm_rank = 0;
  logic [`SL_BA_W-1:0] s_ref_ba = 0, s_rfm_ba = 0;
  logic s_rfm_valid = 0, s_rfm_force = 0, s_vr_valid = 0;
  logic [`SL_BANK_W-1:0] s_vr_bank = 0;
  wire [`SL_NUM_BANKS-1:0] s_vr_hot = {{(`SL_NUM_BANKS - 1) {1'b0}}, 1'b1} << s_vr_bank;
  logic [`SL_ROW_W-1:0] s_vr_row = 0;
  wire s_ref_done, s_rfm_done, s_vr_done;
  logic [`SL_NUM_BANKS-1:0] rh_act_hold = 0, rh_agg_valid = 0;
  logic [`SL_NUM_BANKS*`SL_ROW_W-1:0] rh_agg_row = 0;
  wire [`SL_NUM_BANKS-1:0] m_vr_prefer;
  logic [31:0] cfg_sched0 = `SL_SCHED_CFG0_RESET;
  logic [31:0] cfg_sched1 = `SL_SCHED_CFG1_RESET;
  logic [31:0] cfg_sched2 = `SL_SCHED_CFG2_RESET;
  logic [31:0] cfg_tim4 = 32'h3434_0000 | WL;
  logic [31:0] cfg_ras = `SL_RAS_CFG_RESET;
  wire idle;
  logic [`SL_REP_WIN*`SL_BANK_W-1:0] s_copy_dst_bank = 0;
  logic [`SL_REP_WIN*`SL_ROW_W-1:0] s_copy_dst_row = 0;
  logic [`SL_REP_WIN*`SL_COL_W-1:0] s_copy_dst_col = 0;
  wire m_copy_done;
  wire [`SL_REP_WIN_W-1:0] m_copy_done_slot;
  wire [`SL_DFI_PAYLOAD_W-1:0] m_row_payload;
  wire m_err_final;
  logic s_ppr_hold = 0, s_ppr_cmd_valid = 0;
  logic [`SL_RANK_W-1:0] s_ppr_rank = 0;
  logic [`SL_DFI_CMD_W-1:0] s_ppr_cmd = `SL_CMD_NOP;
  logic [`SL_BG_W-1:0] s_ppr_bg = 0;
  logic [`SL_BA_W-1:0] s_ppr_ba = 0;
  logic [`SL_ROW_W-1:0] s_ppr_row = 0;
  logic [`SL_DFI_PAYLOAD_W-1:0] s_ppr_payload = 0;
  wire m_ppr_quiet, m_ppr_cmd_done;
  wire [`SL_NUM_RANKS-1:0] m_ref_hold;

  sl_sched dut (.*);

  // Bookkeeping
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint cycle = 0;
  string test_name;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Line helpers
  function automatic logic [`SL_LINE_W-1:0] init_line(input logic [`SL_FOLD_W-1:0] fold);
    logic [`SL_LINE_W-1:0] l;
    for (int w = 0; w < 16; w++) l[w*32+:32] = {fold[30:0], 1'b1} ^ (32'h9E37_79B9 * (w + 1));
    return l;
  endfunction

  function automatic logic [`SL_LINE_W-1:0] merge(input logic [`SL_LINE_W-1:0] old_line,
                                                  input logic [`SL_LINE_W-1:0] new_line,
                                                  input logic [`SL_MASK_W-1:0] mask);
    logic [`SL_LINE_W-1:0] l = old_line;
    for (int b = 0; b < 64; b++) if (mask[b]) l[b*8+:8] = new_line[b*8+:8];
    return l;
  endfunction

  // ------------------------------------------------------------------
  // Bank timing model
  // ------------------------------------------------------------------
  longint act_t[64], rd_t[64], wr_t[64], pre_t[64];
  bit open_b[64];
  logic [`SL_ROW_W-1:0] open_row[64];
  longint last_act_rank[2], last_act_bg[2][8];
  longint faw_hist[2][4];
  longint last_rd_rank[2], last_rd_bg[2][8], last_wr_rank[2], last_wr_bg[2][8];
  longint last_col_any;
  int last_col_rank;

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  task automatic bank_reset();
    for (int b = 0; b < 64; b++) begin
      act_t[b]  = 0;
      rd_t[b]   = 0;
      wr_t[b]   = 0;
      pre_t[b]  = 0;
      open_b[b] = 0;
    end
    for (int r = 0; r < 2; r++) begin
      last_act_rank[r] = -100;
      last_rd_rank[r]  = -100;
      last_wr_rank[r]  = -100;
      for (int g = 0; g < 8; g++) begin
        last_act_bg[r][g] = -100;
        last_rd_bg[r][g]  = -100;
        last_wr_bg[r][g]  = -100;
      end
      for (int f = 0; f < 4; f++) faw_hist[r][f] = -100;
    end
    last_col_any  = -100;
    last_col_rank = 0;
  endtask

  // Every command legal, as in the formal environment of the age cap
  bit free_timing = 0;

  function automatic bit legal_act(int b, longint now);
    int r = b >> 5, g = (b >> 2) & 7;
    if (free_timing) return !open_b[b];
    return !open_b[b] && now >= act_t[b] && now >= last_act_rank[r] + T_RRD_S &&
           now >= last_act_bg[r][g] + T_RRD_L && now >= faw_hist[r][0] + T_FAW;
  endfunction

  function automatic bit legal_col(int b, bit wr, longint now);
    int r = b >> 5, g = (b >> 2) & 7;
    if (free_timing) return open_b[b];
    if (!open_b[b] || now < last_col_any + 2) return 0;
    if (last_col_rank != r && now < last_col_any + T_RTR) return 0;
    if (!wr) begin
      return now >= rd_t[b] && now >= last_rd_rank[r] + T_CCD_S && now >= last_rd_bg[r][g] + t_ccd_l &&
             now >= last_wr_rank[r] + T_WTR_S && now >= last_wr_bg[r][g] + T_WTR_L;
    end
    return now >= wr_t[b] && now >= last_wr_rank[r] + T_CCD_S && now >= last_wr_bg[r][g] + T_CCD_L_WR &&
           now >= last_rd_rank[r] + T_RTW;
  endfunction

  // A column command to another rank in cycle now + 1 holds this rank's RDs
  // up to now + tRTR. It delays the bank's RD if the own rank's timing alone
  // would allow that RD by then.
  function automatic bit near_rd(int b, longint now);
    int r = b >> 5, g = (b >> 2) & 7;
    longint horizon = now + (T_RTR > 2 ? T_RTR : 2);
    return rd_t[b] <= horizon && last_rd_rank[r] + T_CCD_S <= horizon &&
           last_rd_bg[r][g] + t_ccd_l <= horizon && last_wr_rank[r] + T_WTR_S <= horizon &&
           last_wr_bg[r][g] + T_WTR_L <= horizon;
  endfunction

  function automatic bit legal_pre(int b, longint now);
    if (free_timing) return open_b[b];
    return open_b[b] && now >= pre_t[b];
  endfunction

  function automatic bit legal_ref_group(int r, int ba, longint now);
    for (int g = 0; g < 8; g++) begin
      int b = r * 32 + g * 4 + ba;
      if (open_b[b] || now < act_t[b]) return 0;
    end
    return 1;
  endfunction

  function automatic bit legal_ref_rank(int r, longint now);
    for (int b = r * 32; b < r * 32 + 32; b++) if (open_b[b] || now < act_t[b]) return 0;
    return 1;
  endfunction

  // Update on the commands of cycle t; the vectors shown in cycle t + 1 tell
  // whether a command issued in cycle t + 2 would be legal
  task automatic bank_update(longint t);
    if (m_row_valid) begin
      int b = {m_row_rank, m_row_bg, m_row_ba};
      int r = m_row_rank;
      case (m_row_cmd)
        `SL_CMD_ACT: begin
          check(legal_act(b, t), $sformatf("ACT bank %0d illegal", b));
          open_b[b] = 1;
          open_row[b] = m_row_row;
          act_t[b] = t + T_RC;
          rd_t[b] = t + T_RCD;
          wr_t[b] = t + T_RCD;
          pre_t[b] = t + t_ras;
          last_act_rank[r] = t;
          last_act_bg[r][m_row_bg] = t;
          for (int f = 0; f < 3; f++) faw_hist[r][f] = faw_hist[r][f+1];
          faw_hist[r][3] = t;
        end
        `SL_CMD_PRE: begin
          check(!m_row_ab && legal_pre(b, t), $sformatf("PRE bank %0d illegal", b));
          open_b[b] = 0;
          act_t[b]  = max2(act_t[b], t + T_RP);
        end
        `SL_CMD_REF, `SL_CMD_RFM: begin
          if (m_row_ab) begin
            check(legal_ref_rank(r, t), "REFab illegal");
            for (int x = r * 32; x < r * 32 + 32; x++) act_t[x] = max2(act_t[x], t + T_RFC1);
          end else begin
            check(legal_ref_group(r, m_row_ba, t) && m_row_bg == 0, "REFsb/RFMsb illegal");
            for (int g = 0; g < 8; g++)
            act_t[r*32+g*4+m_row_ba] = max2(act_t[r*32+g*4+m_row_ba], t + T_RFCSB);
          end
        end
        `SL_CMD_SRE: check(legal_ref_rank(r, t), "SRE illegal");
        `SL_CMD_MRW: check(legal_ref_rank(r, t), "MRW with the rank not idle");
        `SL_CMD_SRX:
        for (int x = r * 32; x < r * 32 + 32; x++) act_t[x] = max2(act_t[x], t + T_RFC1);
        default: fail($sformatf("unexpected row command %0d", m_row_cmd));
      endcase
    end
    if (m_col_valid) begin
      int b = {m_col_rank, m_col_bg, m_col_ba};
      int r = m_col_rank;
      bit wr = (m_col_cmd == `SL_CMD_WR);
      check(legal_col(b, wr, t), $sformatf("%s bank %0d illegal", wr ? "WR" : "RD", b));
      check(open_row[b] == m_col_fold[`SL_FOLD_ROW], "column command to a row that is not open");
      if (wr) begin
        pre_t[b] = max2(pre_t[b], t + T_WR);
        last_wr_rank[r] = t;
        last_wr_bg[r][m_col_bg] = t;
      end else begin
        pre_t[b] = max2(pre_t[b], t + T_RTP);
        last_rd_rank[r] = t;
        last_rd_bg[r][m_col_bg] = t;
      end
      last_col_any  = t;
      last_col_rank = r;
    end
  endtask

  task automatic bank_vectors(longint now);
    if (free_timing) begin
      bank_act_ok  <= '1;
      bank_rd_ok   <= '1;
      bank_wr_ok   <= '1;
      bank_pre_ok  <= '1;
      bank_rd_near <= '1;
      return;
    end
    for (int b = 0; b < 64; b++) begin
      bank_act_ok[b]  <= legal_act(b, now);
      bank_rd_ok[b]   <= legal_col(b, 0, now);
      bank_wr_ok[b]   <= legal_col(b, 1, now);
      bank_pre_ok[b]  <= legal_pre(b, now);
      bank_rd_near[b] <= near_rd(b, now);
    end
    for (int s = 0; s < 8; s++) group_ref_ok[s] <= legal_ref_group(s >> 2, s & 3, now);
    for (int r = 0; r < 2; r++) rank_ref_ok[r] <= legal_ref_rank(r, now);
  endtask

  // ------------------------------------------------------------------
  // DRAM data model with abstracted ECC
  // ------------------------------------------------------------------
  logic [`SL_LINE_W-1:0] dram[logic [`SL_FOLD_W-1:0]];
  bit dram_poison[logic [`SL_FOLD_W-1:0]];

  typedef struct {
    longint due;
    logic [`SL_TAG_W-1:0] tag;
    logic [`SL_FOLD_W-1:0] fold;
  } rd_rec_t;
  rd_rec_t rd_q[$];
  longint last_delivery = 0;

  typedef struct {
    longint due;
    bit half;
    logic [`SL_FOLD_W-1:0] fold;
  } wd_rec_t;
  wd_rec_t wd_q[$];
  logic [`SL_HALF_W-1:0] wd_half0;

  // Injection controls
  int inject_ce_pct = 0;
  int inject_ue_pct = 0;
  bit retry_bad[128];
  logic [`SL_FOLD_W-1:0] ue_always_line = '1;
  logic [`SL_FOLD_W-1:0] ue_rmw_line = '1;
  logic [`SL_FOLD_W-1:0] ce_scrub_line = '1;
  logic [`SL_FOLD_W-1:0] ue_once_line = '1;
  int lat_min = 12, lat_span = 12;
  logic [`SL_ECC_RES_W-1:0] exp_err[$];
  int unsigned n_bad = 0;

  function automatic logic [`SL_LINE_W-1:0] dram_read(input logic [`SL_FOLD_W-1:0] f);
    return dram.exists(f) ? dram[f] : init_line(f);
  endfunction

  task automatic dram_cmd(longint t);
    if (m_col_valid && m_col_cmd == `SL_CMD_RD) begin
      rd_rec_t r;
      longint  due = t + lat_min + $urandom_range(0, lat_span);
      if (due < last_delivery + 2) due = last_delivery + 2;
      last_delivery = due;
      r.due = due;
      r.tag = m_col_tag;
      r.fold = m_col_fold;
      check(
          m_col_fold == {m_col_rank, m_col_bg, m_col_ba, open_row[{m_col_rank, m_col_bg, m_col_ba}], m_col_col},
          "RD fold address");
      rd_q.push_back(r);
    end
    if (m_col_valid && m_col_cmd == `SL_CMD_WR) begin
      wd_rec_t w;
      w.fold = m_col_fold;
      w.due  = t + WL - 1;
      w.half = 0;
      wd_q.push_back(w);
      w.due  = t + WL;
      w.half = 1;
      wd_q.push_back(w);
    end
  endtask

  // Write data capture at cycle t
  task automatic dram_wdata(longint t);
    if (wd_q.size() > 0 && wd_q[0].due == t) begin
      wd_rec_t w = wd_q.pop_front();
      check(m_wdata_valid && m_wdata_half == w.half && m_wdata_fold == w.fold, $sformatf(
            "write data half %0d not presented on time", w.half));
      if (!w.half) wd_half0 = m_wdata;
      else begin
        dram[w.fold] = {m_wdata, wd_half0};
        dram_poison[w.fold] = m_wdata_poison;
      end
    end else begin
      check(!m_wdata_valid, "unexpected write data");
    end
  endtask

  // Decoded line for cycle t + 1
  task automatic dram_deliver(longint t);
    s_dec_valid <= 0;
    if (rd_q.size() > 0 && rd_q[0].due == t + 1) begin
      rd_rec_t r = rd_q.pop_front();
      logic [`SL_ECC_RES_W-1:0] res = `SL_ECC_OK;
      bit rmw = r.tag[`SL_TAG_RMW];
      int p = $urandom_range(0, 99);
      if (dram_poison.exists(r.fold) && dram_poison[r.fold]) res = `SL_ECC_POISON;
      else if (r.fold == ue_always_line) res = `SL_ECC_UE;
      else if (!rmw && r.fold == ue_once_line) begin
        res = `SL_ECC_MISADDR;
        ue_once_line = '1;
      end else if (rmw && r.fold == ue_rmw_line) res = `SL_ECC_UE;
      else if (r.fold == ce_scrub_line || (!rmw && ce_scrub_set.exists(r.fold))) res = `SL_ECC_CE;
      else if (!rmw && retry_bad[r.tag]) res = `SL_ECC_OK;
      else if (!rmw && p < inject_ue_pct) res = (p & 1) ? `SL_ECC_MISADDR : `SL_ECC_UE;
      else if (p >= 100 - inject_ce_pct) res = `SL_ECC_CE;
      if (!rmw)
        retry_bad[r.tag] = !retry_bad[r.tag] && (res == `SL_ECC_UE || res == `SL_ECC_MISADDR);
      s_dec_valid <= 1;
      s_dec_tag <= r.tag;
      s_dec_fold <= r.fold;
      s_dec_result <= res;
      s_dec_synd <= {8'h0, r.fold[23:0]};
      s_dec_data <= (res == `SL_ECC_UE || res == `SL_ECC_MISADDR) ? {16{$urandom()}} : dram_read(
          r.fold
      );
      if (res != `SL_ECC_OK) begin
        exp_err.push_back(res);
        n_bad++;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Reference model, admission order
  // ------------------------------------------------------------------
  logic [`SL_LINE_W-1:0] ref_mem[logic [`SL_FOLD_W-1:0]];
  bit ref_bad[logic [`SL_FOLD_W-1:0]];
  logic [`SL_LINE_W-1:0] exp_data[7][64];
  logic [`SL_FOLD_W-1:0] exp_fold[7][64];
  bit ppr_old_read[7][64];
  bit exp_bad[7][64];
  bit slot_busy[7][64];
  int unsigned n_reads = 0, n_writes = 0, n_returned = 0, n_scrub = 0, n_scrub_done = 0;
  int rq_occ = 0, wq_occ = 0;
  int unsigned n_swb_drop = 0, n_wb_alloc = 0, n_slverr = 0;
  int rq_occ_port[8], wq_occ_port[8];

  function automatic logic [`SL_LINE_W-1:0] ref_read(input logic [`SL_FOLD_W-1:0] f);
    return ref_mem.exists(f) ? ref_mem[f] : init_line(f);
  endfunction

  function automatic bit line_bad(input logic [`SL_FOLD_W-1:0] f);
    return (ref_bad.exists(f) && ref_bad[f]) || f == ue_always_line;
  endfunction

  // Drive one insert for the next cycle
  task automatic drive_insert(bit wr, int port, bit stream, logic [`SL_FOLD_W-1:0] f,
                              logic [`SL_MASK_W-1:0] mask, logic [`SL_LINE_W-1:0] data, int slot);
    s_ins_valid  <= 1;
    s_ins_write  <= wr;
    s_ins_port   <= port;
    s_ins_stream <= stream;
    s_ins_bank   <= f[`SL_FOLD_W-1-:`SL_BANK_W];
    s_ins_row    <= f[`SL_FOLD_ROW];
    s_ins_col    <= f[`SL_FOLD_COL];
    s_ins_slot   <= slot;
    s_ins_mask   <= mask;
    s_ins_data   <= data;
    if (wr) begin
      ref_mem[f] = merge(ref_read(f), data, mask);
      if (&mask) ref_bad[f] = 0;
      else if (f == ue_rmw_line) ref_bad[f] = 1;
      wq_occ++;
      wq_occ_port[port]++;
      n_writes++;
    end else begin
      rq_occ++;
      rq_occ_port[port]++;
      n_reads++;
      if (port == `SL_REQ_SCRUB) n_scrub++;
      else begin
        slot_busy[port][slot] = 1;
        exp_fold[port][slot]  = f;
        exp_data[port][slot]  = ref_read(f);
        exp_bad[port][slot]   = line_bad(f);
      end
    end
  endtask

  function automatic int free_slot(int port);
    for (int s = 0; s < 64; s++) if (!slot_busy[port][s]) return s;
    return -1;
  endfunction

  // Returns, frees and events
  bit ready_low_last = 0;
  int rtn_ready_pct = 70;

  task automatic monitor(longint t);
    if (m_rtn_valid && m_rtn_ready) begin
      int p = m_rtn_port, s = m_rtn_slot;
      check(p < 6 && slot_busy[p][s], $sformatf("return to idle slot port %0d slot %0d", p, s));
      if (exp_bad[p][s]) begin
        check(m_rtn_resp == `SL_RESP_SLVERR, $sformatf("port %0d slot %0d: SLVERR expected", p, s));
      end else begin
        check(m_rtn_resp == `SL_RESP_OKAY, $sformatf("port %0d slot %0d: OKAY expected", p, s));
        check(m_rtn_data == exp_data[p][s], $sformatf("port %0d slot %0d: data mismatch", p, s));
      end
      slot_busy[p][s] = 0;
      ppr_old_read[p][s] = 0;
      n_returned++;
    end
    for (int l = 0; l < 2; l++) begin
      if (m_rq_free_valid[l]) begin
        int p = m_rq_free_port[l*`SL_PORT_W+:`SL_PORT_W];
        rq_occ--;
        rq_occ_port[p]--;
        check(rq_occ >= 0 && rq_occ_port[p] >= 0, "read free without an entry");
      end
    end
    if (m_wq_free_valid) begin
      wq_occ--;
      wq_occ_port[m_wq_free_port]--;
      check(wq_occ >= 0 && wq_occ_port[m_wq_free_port] >= 0, "write free without an entry");
    end
    if (m_wq_alloc_valid) begin
      check(m_wq_alloc_port == `SL_REQ_SCRUB, "write-back allocation port");
      wq_occ++;
      wq_occ_port[m_wq_alloc_port]++;
    end
    if (m_err_valid) begin
      check(exp_err.size() > 0 && exp_err[0] == m_err_type, "error event type");
      if (exp_err.size() > 0) void'(exp_err.pop_front());
    end
    if (m_scrub_done) n_scrub_done++;
    if (m_swb_drop) n_swb_drop++;
    if (m_wq_alloc_valid) n_wb_alloc++;
    if (m_rtn_valid && m_rtn_ready && m_rtn_resp == `SL_RESP_SLVERR) n_slverr++;
    check(rq_occ <= 64 && wq_occ <= 32, "queue occupancy above its depth");
    if (!ctrl_enable) check(!m_row_valid && !m_col_valid, "command while disabled");
  endtask

  // Ready of the crossbar: low for at most one cycle in a row
  task automatic drive_ready();
    bit low = ($urandom_range(0, 99) >= rtn_ready_pct) && !ready_low_last;
    m_rtn_ready <= !low;
    ready_low_last = low;
  endtask

  // ------------------------------------------------------------------
  // Cycle loop
  // ------------------------------------------------------------------
  int unsigned n_col = 0, n_wr_cmd = 0;
  bit measure = 0;
  bit arm_first_rd = 0;
  int first_rd_wr_left = -1;
  int unsigned measure_cycles = 0, measure_col = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      monitor(cycle);
      dram_wdata(cycle);
      bank_update(cycle);
      dram_cmd(cycle);
      bank_vectors(cycle + 2);
      dram_deliver(cycle);
      drive_ready();
      if (m_col_valid) n_col++;
      if (m_col_valid && m_col_cmd == `SL_CMD_WR) n_wr_cmd++;
      if (arm_first_rd && m_col_valid && m_col_cmd == `SL_CMD_RD) begin
        first_rd_wr_left = n_writes - n_wr_cmd;
        arm_first_rd = 0;
      end
      if (measure) begin
        measure_cycles++;
        if (m_col_valid) measure_col++;
      end
    end
  end

  // Command trace with +TRACE_CMDS
  bit trace_cmds = $test$plusargs("TRACE_CMDS");

  always @(posedge clk) begin
    if (rst_n && trace_cmds) begin
      if (s_ins_valid)
        $display(
            "%0d ins %s port %0d bank %0d row %0d col %0d",
            cycle,
            s_ins_write ? "W" : "R",
            s_ins_port,
            s_ins_bank,
            s_ins_row,
            s_ins_col
        );
      if (m_row_valid)
        $display(
            "%0d row cmd %0d bank %0d row %0d",
            cycle,
            m_row_cmd,
            {
              m_row_rank, m_row_bg, m_row_ba
            },
            m_row_row
        );
      if (m_col_valid)
        $display(
            "%0d col cmd %0d bank %0d tag %0h",
            cycle,
            m_col_cmd,
            {
              m_col_rank, m_col_bg, m_col_ba
            },
            m_col_tag
        );
    end
  end

  // Stimulus helpers
  task automatic idle_insert();
    s_ins_valid <= 0;
  endtask

  task automatic step();
    @(posedge clk);
    idle_insert();
  endtask

  task automatic wait_cycles(int n);
    repeat (n) step();
  endtask

  task automatic insert(bit wr, int port, logic [`SL_FOLD_W-1:0] f, logic [`SL_MASK_W-1:0] mask,
                        logic [`SL_LINE_W-1:0] data, bit stream = 0);
    int slot = 0;
    @(posedge clk);
    while ((wr && wq_occ >= 32) || (!wr && (rq_occ >= 64 || (port < 6 && free_slot(
        port
    ) < 0)))) begin
      idle_insert();
      @(posedge clk);
    end
    if (!wr && port < 6) slot = free_slot(port);
    drive_insert(wr, port, stream, f, mask, data, slot);
  endtask

  function automatic logic [`SL_FOLD_W-1:0] line_of(int bank, int row, int col);
    return {bank[5:0], row[17:0], col[6:0]};
  endfunction

  function automatic logic [`SL_LINE_W-1:0] rand_line();
    logic [`SL_LINE_W-1:0] l;
    for (int w = 0; w < 16; w++) l[w*32+:32] = $urandom();
    return l;
  endfunction

  task automatic drain_all(int limit = 20000);
    int n = 0;
    wait_cycles(3);
    while (!(idle && rd_q.size() == 0 && wd_q.size() == 0) && n < limit) begin
      step();
      n++;
    end
    check(idle, $sformatf("scheduler not idle after %0d cycles", n));
  endtask

  // ------------------------------------------------------------------
  // Copy engine stand-in. A copy read takes a read entry and reserves a
  // write entry; its copy write lands on the destination with the data the
  // source had when the read was admitted, or as poison.
  // ------------------------------------------------------------------
  bit copy_busy[`SL_REP_WIN];
  logic [`SL_FOLD_W-1:0] copy_src[`SL_REP_WIN], copy_dst[`SL_REP_WIN];
  logic [`SL_LINE_W-1:0] copy_exp[`SL_REP_WIN];
  bit copy_exp_bad[`SL_REP_WIN];
  int unsigned n_copy = 0, n_copy_done = 0, n_copy_src_rd = 0;
  longint copy_done_at[`SL_REP_WIN];

  task automatic copy_insert(int w, logic [`SL_FOLD_W-1:0] src, logic [`SL_FOLD_W-1:0] dst);
    @(posedge clk);
    while (wq_occ >= 32 || rq_occ >= 64 || copy_busy[w]) begin
      idle_insert();
      @(posedge clk);
    end
    s_copy_dst_bank[w*`SL_BANK_W+:`SL_BANK_W] <= dst[`SL_FOLD_W-1-:`SL_BANK_W];
    s_copy_dst_row[w*`SL_ROW_W+:`SL_ROW_W]    <= dst[`SL_FOLD_ROW];
    s_copy_dst_col[w*`SL_COL_W+:`SL_COL_W]    <= dst[`SL_FOLD_COL];
    s_ins_valid                               <= 1;
    s_ins_write                               <= 0;
    s_ins_port                                <= `SL_REQ_COPY;
    s_ins_stream                              <= 0;
    s_ins_bank                                <= src[`SL_FOLD_W-1-:`SL_BANK_W];
    s_ins_row                                 <= src[`SL_FOLD_ROW];
    s_ins_col                                 <= src[`SL_FOLD_COL];
    s_ins_slot                                <= w;
    copy_busy[w]    = 1;
    copy_src[w]     = src;
    copy_dst[w]     = dst;
    copy_exp[w]     = ref_read(src);
    copy_exp_bad[w] = line_bad(src);
    copy_done_at[w] = -1;
    rq_occ++;
    rq_occ_port[`SL_REQ_COPY]++;
    wq_occ++;
    wq_occ_port[`SL_REQ_COPY]++;
    n_copy++;
  endtask

  always @(posedge clk) begin
    if (rst_n && m_copy_done) begin
      automatic int w = m_copy_done_slot;
      check(copy_busy[w], $sformatf("copy write of idle window entry %0d", w));
      ref_mem[copy_dst[w]] = copy_exp[w];
      ref_bad[copy_dst[w]] = copy_exp_bad[w];
      copy_busy[w] = 0;
      copy_done_at[w] = cycle;
      n_copy_done++;
    end
    if (rst_n && m_col_valid && m_col_cmd == `SL_CMD_RD && !m_col_tag[`SL_TAG_RMW]) begin
      for (int w = 0; w < `SL_REP_WIN; w++)
      if (copy_busy[w] && m_col_fold == copy_src[w]) n_copy_src_rd++;
    end
  end

  task automatic copy_wait_all(int limit = 20000);
    int n = 0;
    while (n < limit && (copy_busy[0] || copy_busy[1] || copy_busy[2] || copy_busy[3])) begin
      step();
      n++;
    end
    check(n < limit, "copy writes not placed");
  endtask

  // Destination line of a test copy: bank 63, row 0x3F000 and up
  function automatic logic [`SL_FOLD_W-1:0] dst_of(int n);
    return line_of(63 - (n % 4), 18'h3F000 + n / 128, n % 128);
  endfunction

  // Reads of every destination, checked against the reference
  task automatic read_back(int n, int first = 0);
    for (int i = first; i < first + n; i++) insert(0, i % 4, dst_of(i), 0, 0);
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------
  localparam logic [`SL_MASK_W-1:0] FULL = '1;
  localparam logic [`SL_MASK_W-1:0] LOW8 = 64'h0000_0000_0000_00FF;

  task automatic t_basic();
    logic [`SL_FOLD_W-1:0] f;
    for (int i = 0; i < 40; i++) begin
      f = line_of($urandom_range(0, 63), $urandom_range(0, 3), $urandom_range(0, 7));
      insert($urandom_range(0, 2) == 0, $urandom_range(0, 5), f, $urandom_range(0, 3
             ) == 0 ? LOW8 : FULL, rand_line());
    end
    drain_all();
  endtask

  task automatic t_wrw(bit partial);
    logic [`SL_FOLD_W-1:0] f = line_of(5, 7, 9);
    // Keep writes queued behind a stream of reads to another bank so the forward is exercised
    cfg_sched0 = 32'h0004_0818;
    insert(1, 4, f, partial ? LOW8 : FULL, rand_line());
    insert(0, 0, f, 0, 0);
    insert(1, 5, f, FULL, rand_line());
    insert(0, 1, f, 0, 0);
    insert(1, 4, f, LOW8, rand_line());
    insert(0, 2, f, 0, 0);
    drain_all();
  endtask

  task automatic t_deadlock();
    for (int i = 0; i < 16; i++) insert(0, i % 4, line_of(i * 4, 3, i), 0, 0);
    for (int i = 0; i < 16; i++) insert(1, 4, line_of(i * 4, 3, i), FULL, rand_line());
    for (int i = 0; i < 16; i++) insert(0, 5, line_of(i * 4, 3, i), 0, 0);
    drain_all(5000);
  endtask

  task automatic t_poison_fwd();
    logic [`SL_FOLD_W-1:0] f = line_of(9, 2, 4);
    ue_rmw_line = f;
    insert(1, 4, f, LOW8, rand_line());
    insert(0, 0, f, 0, 0);
    drain_all();
    // the poisoned line is now in DRAM
    insert(0, 1, f, 0, 0);
    drain_all();
    insert(1, 5, f, FULL, rand_line());
    insert(0, 2, f, 0, 0);
    drain_all();
    check(n_slverr == 2, "poisoned forward and poisoned DRAM read must both give SLVERR");
  endtask

  task automatic t_p_after_w1();
    logic [`SL_FOLD_W-1:0] f = line_of(17, 1, 1);
    insert(1, 4, f, FULL, rand_line());
    insert(0, 0, f, 0, 0);
    insert(1, 5, f, LOW8, rand_line());
    insert(0, 1, f, 0, 0);
    drain_all();
  endtask

  task automatic t_starve();
    int nw = 0;
    cfg_sched1 = 32'h0010_0010;
    cfg_sched2 = 32'h0000_0040;
    for (int i = 0; i < 3000; i++) begin
      if (i % 5 == 0 && nw < 100) begin
        insert(1, 4, line_of(32 + (i % 8) * 4, 20 + (i % 3), i % 64), FULL, rand_line());
        nw++;
      end else begin
        insert(0, i % 4, line_of(
               $urandom_range(0, 31), $urandom_range(0, 40), $urandom_range(0, 127)), 0, 0, 1);
      end
    end
    drain_all();
    check(n_writes == nw, "write count");
  endtask

  task automatic t_retry(bit clean);
    logic [`SL_FOLD_W-1:0] f = line_of(3, 3, 3);
    if (clean) begin
      ue_once_line = f;
      insert(0, 0, f, 0, 0);
    end else begin
      ue_always_line = f;
      insert(0, 0, f, 0, 0);
    end
    drain_all();
    check(n_bad == 2 - clean, "number of bad decodes");
    check(n_slverr == 1 - clean, "retry response");
  endtask

  task automatic t_scrub_wb();
    logic [`SL_FOLD_W-1:0] f = line_of(12, 4, 6);
    logic [`SL_FOLD_W-1:0] g = line_of(13, 4, 6);
    ce_scrub_line = f;
    // host write queued behind the scrub read: the write-back must be dropped
    insert(0, `SL_REQ_SCRUB, f, 0, 0);
    insert(1, 4, f, LOW8, rand_line());
    drain_all();
    insert(0, 0, f, 0, 0);
    drain_all();
    // no write queued: the write-back goes in and a read after it sees the same data
    check(n_swb_drop == 1 && n_wb_alloc == 0, "write-back behind a queued host write not dropped");
    ce_scrub_line = g;
    insert(0, `SL_REQ_SCRUB, g, 0, 0);
    drain_all();
    insert(0, 1, g, 0, 0);
    insert(1, 5, g, LOW8, rand_line());
    insert(0, 2, g, 0, 0);
    drain_all();
    check(n_swb_drop == 1 && n_wb_alloc == 1, "write-back not inserted");
    // writes to other lines in every cycle around the decode keep the write-back
    // waiting, and a host write to its line then drops it
    ce_scrub_line = f;
    lat_min = 40;
    lat_span = 0;
    sw_watch = 1;
    sw_line = f;
    insert(0, `SL_REQ_SCRUB, f, 0, 0);
    for (int i = 0; i < 200 && !(sw_dec >= 0 && cycle > sw_dec + 3); i++)
      insert(1, 4, line_of(20 + i % 8, 2, i % 64), FULL, rand_line());
    insert(1, 5, f, LOW8, rand_line());
    drain_all();
    insert(0, 3, f, 0, 0);
    drain_all();
    check(sw_dec >= 0, "scrub decode not seen");
    check(n_swb_drop == 2 && n_wb_alloc == 1,
          "write-back not dropped by a host write inserted while it waited");
  endtask

  bit sw_watch = 0;
  logic [`SL_FOLD_W-1:0] sw_line;
  logic [`SL_TAG_W-1:0] sw_tag;
  longint sw_rd = -1, sw_dec = -1;

  always @(posedge clk) begin
    if (rst_n && sw_watch) begin
      if (sw_rd < 0 && m_col_valid && m_col_cmd == `SL_CMD_RD && m_col_fold == sw_line) begin
        sw_rd  = cycle;
        sw_tag = m_col_tag;
      end
      if (sw_rd >= 0 && sw_dec < 0 && s_dec_valid && s_dec_tag == sw_tag) sw_dec = cycle;
    end
  end

  // A drain started with no read waiting goes on down to WR_LOW when reads arrive,
  // because none of them is aged
  task automatic t_drain_hold();
    localparam int WR_LOW = 2;
    cfg_sched0 = 32'h0001_001C | (WR_LOW << 8);
    cfg_sched1 = 32'h0FFF_0FFF;
    cfg_sched2 = 32'h0000_0FFF;
    for (int i = 0; i < 24; i++)
      insert(1, 4, line_of(((i % 8) << 2) | ((i / 8) % 4), 1, i), FULL, rand_line());
    arm_first_rd = 1;
    for (int i = 0; i < 16; i++) insert(0, i % 4, line_of(32 + i, 1, i), 0, 0);
    drain_all();
    check(first_rd_wr_left >= 0, "no read issued");
    check(first_rd_wr_left <= WR_LOW + 2, $sformatf(
          "drain ended with %0d writes left while no read was aged", first_rd_wr_left));
    $display("writes left at the first read: %0d", first_rd_wr_left);
  endtask

  // A read whose first decode is misaddressed while a write drain runs. By the
  // command choice rules its retry goes ahead of every WR still queued. The
  // pick is registered, so a WR picked before the decode was seen may still
  // issue in the cycle after it, and none may issue later until the retry RD.
  logic [`SL_TAG_W-1:0] retry_tag;
  bit retry_watch = 0;
  longint retry_dec_cycle = -1, retry_rd_cycle = -1, last_wr_cycle = -100;
  int retry_wr_left = -1;
  int unsigned retry_wr_late = 0;

  always @(posedge clk) begin
    if (rst_n && retry_watch) begin
      if (s_dec_valid && s_dec_tag == retry_tag && retry_dec_cycle < 0) begin
        retry_dec_cycle = cycle;
        retry_wr_left   = n_writes - n_wr_cmd;
      end
      if (m_col_valid && m_col_cmd == `SL_CMD_WR) begin
        if (retry_dec_cycle >= 0 && retry_rd_cycle < 0 && cycle >= retry_dec_cycle + 2)
          retry_wr_late++;
        if (retry_dec_cycle < 0) last_wr_cycle = cycle;
      end
      if (m_col_valid && m_col_cmd == `SL_CMD_RD && m_col_tag == retry_tag &&
          retry_dec_cycle >= 0 && retry_rd_cycle < 0)
        retry_rd_cycle = cycle;
    end
  end

  task automatic t_retry_drain();
    logic [`SL_FOLD_W-1:0] f = line_of(40, 5, 7);
    // WR_LOW 0 and high age caps keep the drain going until the queue is empty
    cfg_sched0 = 32'h0001_001C;
    cfg_sched1 = 32'h0FFF_0FFF;
    cfg_sched2 = 32'h0000_0FFF;
    lat_min = 36;
    lat_span = 0;
    ue_once_line = f;
    insert(0, 0, f, 0, 0);
    step();
    while (!(m_col_valid && m_col_cmd == `SL_CMD_RD)) step();
    retry_tag   = m_col_tag;
    retry_watch = 1;
    for (int i = 0; i < 30; i++)
      insert(1, 4, line_of(((i % 8) << 2) | ((i / 8) % 4), 1, i), FULL, rand_line());
    drain_all();
    check(retry_dec_cycle >= 0, "first decode of the read not seen");
    check(retry_rd_cycle > retry_dec_cycle, "retry RD not issued");
    check(retry_wr_left > 0, "no write left at the decode");
    check(retry_dec_cycle - last_wr_cycle <= 8, "no drain running at the decode");
    check(retry_wr_late == 0, $sformatf(
          "%0d WRs issued after the decode and before the retry RD", retry_wr_late));
    check(n_bad == 1 && n_slverr == 0, "retry outcome");
    $display("retry: decode at %0d, RD at %0d, writes left %0d, late WRs %0d", retry_dec_cycle,
             retry_rd_cycle, retry_wr_left, retry_wr_late);
  endtask

  // A partial write to row y of a bank under a stream of reads to row x of the
  // same bank that keeps the read queue full. The reads age after BE_CAP, and
  // with WR_MIN_BURST at zero every drain ends again on an aged read. WR_CAP is
  // longer than a full read queue takes at T_CCD_L, so every read older than
  // the write has issued by the time the write passes WR_CAP. Its RMW RD then
  // ranks first among the aged reads, and its WR must follow within WR_CAP plus
  // two row cycles (to row y for the merge read, and back after the reads
  // reopened row x), the merge read return and the registered pick ahead of
  // each of the six commands.
  bit rmw_watch = 0;
  logic [`SL_FOLD_W-1:0] rmw_line;
  longint rmw_wr_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && rmw_watch && rmw_wr_cycle < 0 && m_col_valid && m_col_cmd == `SL_CMD_WR &&
        m_col_fold == rmw_line)
      rmw_wr_cycle = cycle;
  end

  task automatic t_rmw_aged();
    localparam int WR_CAP = 400;
    localparam int BE_CAP = 16;
    localparam int BANK = 9;
    localparam int PICK = 2;
    int bound = WR_CAP + 1 + 6 * PICK + 2 * (T_RTP + T_RP + T_RCD) + lat_min + lat_span + 1 + 3;
    longint admitted;
    int i = 0;
    cfg_sched0 = 32'h0000_0818;
    cfg_sched1 = (BE_CAP << 16) | BE_CAP;
    cfg_sched2 = WR_CAP;
    rmw_line   = line_of(BANK, 30, 5);

    // open row x and fill the read queue
    for (i = 0; i < `SL_RQ_DEPTH; i++) insert(0, i % 4, line_of(BANK, 10, i % 128), 0, 0);

    rmw_watch = 1;
    insert(1, 4, rmw_line, LOW8, rand_line());
    admitted = cycle;
    while (rmw_wr_cycle < 0 && cycle < admitted + 4 * bound) begin
      insert(0, i % 4, line_of(BANK, 10, i % 128), 0, 0);
      i++;
    end
    drain_all();
    check(rmw_wr_cycle >= 0, $sformatf("no WR of the partial write in %0d cycles", 4 * bound));
    check(rmw_wr_cycle - admitted <= bound, $sformatf(
          "WR of the partial write %0d cycles after admission, bound %0d",
          rmw_wr_cycle - admitted,
          bound
          ));
    $display("partial write: WR %0d cycles after admission, bound %0d, %0d reads",
             rmw_wr_cycle - admitted, bound, i);
  endtask

  // A read whose first decode is misaddressed, with a victim refresh or a
  // refresh of its bank requested just before or after that decode. A second
  // read opens another row of the bank meanwhile, so the retry needs a PRE and
  // an ACT. The retry's commands go ahead of maintenance that is not forced: no
  // REF and no victim ACT may issue from the second cycle after the decode
  // until the retry RD. A forced refresh goes first, so its REF comes before
  // the retry RD.
  bit rm_watch = 0;
  logic [`SL_FOLD_W-1:0] rm_line;
  logic [`SL_TAG_W-1:0] rm_tag;
  int rm_bank;
  logic [`SL_ROW_W-1:0] rm_vr_row;
  longint rm_rd = -1, rm_dec = -1, rm_retry_rd = -1, rm_ref = -1;
  int unsigned rm_late = 0;

  always @(posedge clk) begin
    if (rst_n && rm_watch) begin
      if (m_col_valid && m_col_cmd == `SL_CMD_RD && m_col_fold == rm_line) begin
        if (rm_rd < 0) begin
          rm_rd  = cycle;
          rm_tag = m_col_tag;
        end else if (rm_dec >= 0 && rm_retry_rd < 0) begin
          rm_retry_rd = cycle;
        end
      end
      if (rm_rd >= 0 && rm_dec < 0 && s_dec_valid && s_dec_tag == rm_tag) rm_dec = cycle;
      if (m_row_valid && m_row_cmd == `SL_CMD_REF && rm_ref < 0) rm_ref = cycle;
      if (rm_dec >= 0 && rm_retry_rd < 0 && cycle >= rm_dec + 2 && m_row_valid &&
          (m_row_cmd == `SL_CMD_REF ||
           (m_row_cmd == `SL_CMD_ACT && {m_row_rank, m_row_bg, m_row_ba} == rm_bank &&
            m_row_row == rm_vr_row)))
        rm_late++;
    end
  end

  task automatic rm_request(int kind);
    int n = 0;
    if (kind == 0) begin
      s_vr_valid <= 1;
      s_vr_bank  <= rm_bank;
      s_vr_row   <= rm_vr_row;
      do begin
        @(posedge clk);
        n++;
      end while (!s_vr_done && n < 2000);
      s_vr_valid <= 0;
    end else begin
      s_ref_valid <= 1;
      s_ref_cmd   <= `SL_CMD_REF;
      s_ref_ab    <= 0;
      s_ref_rank  <= rm_bank >> 5;
      s_ref_ba    <= rm_bank & 3;
      s_ref_force <= (kind == 2);
      do begin
        @(posedge clk);
        n++;
      end while (!s_ref_done && n < 2000);
      s_ref_valid <= 0;
      s_ref_force <= 0;
    end
    check(n < 2000, $sformatf("maintenance request of kind %0d not done", kind));
  endtask

  // Writes to an aggressor row are held with the row's ACTs: no ACT of the row
  // while the hold lasts, and the writes land once it ends
  bit aw_watch = 0;
  int unsigned aw_acts = 0;

  always @(posedge clk) begin
    if (rst_n && aw_watch && m_row_valid && m_row_cmd == `SL_CMD_ACT &&
        rh_agg_valid[{m_row_rank, m_row_bg, m_row_ba}] &&
        m_row_row == rh_agg_row[{m_row_rank, m_row_bg, m_row_ba}*`SL_ROW_W+:`SL_ROW_W])
      aw_acts++;
  end

  task automatic t_agg_write();
    localparam int X = 10;
    localparam int A = 7;
    int wr_before;
    rh_agg_row[X*`SL_ROW_W+:`SL_ROW_W] <= A;
    rh_agg_valid[X] <= 1;
    wait_cycles(2);
    aw_watch = 1;
    for (int i = 0; i < 4; i++) insert(1, i, line_of(X, A, i), FULL, rand_line());
    insert(1, 4, line_of(X, A + 3, 0), FULL, rand_line());
    insert(1, 5, line_of(X + 1, A, 0), FULL, rand_line());
    wr_before = n_wr_cmd;
    wait_cycles(400);
    check(aw_acts == 0, $sformatf("%0d ACTs to the aggressor row while it was held", aw_acts));
    check(n_wr_cmd - wr_before <= 2, "writes to the aggressor row issued while it was held");
    aw_watch = 0;
    rh_agg_valid[X] <= 0;
    drain_all();
    check(n_wr_cmd - wr_before == 6, "writes to the aggressor row not placed after its release");
    for (int i = 0; i < 4; i++) insert(0, i, line_of(X, A, i), 0, 0);
    drain_all();
  endtask

  // With sweep set, a victim refresh is asked for one or three cycles after the
  // second insert and the decode latency steps through 8 to 17 cycles, so the
  // decode also meets the victim ACT while it waits for tRP.
  task automatic t_retry_maint(bit sweep = 0);
    // kind 0 victim refresh, 1 refresh not forced, 2 forced refresh
    int offsets[6] = '{-1, 2, 8, 12, 15, 18};
    int cases = sweep ? 20 : 18;
    lat_min  = 20;
    lat_span = 0;
    for (int c = 0; c < cases; c++) begin
      int kind = sweep ? 0 : c % 3;
      int offset = sweep ? 1 + 2 * (c % 2) : offsets[c/3];
      int n = 0;
      if (sweep) lat_min = 8 + c / 2;
      rm_bank      = (4 * c + 1) % 64;
      rm_line      = line_of(rm_bank, 5, c);
      rm_vr_row    = 77;
      rm_rd        = -1;
      rm_dec       = -1;
      rm_retry_rd  = -1;
      rm_ref       = -1;
      rm_late      = 0;
      ue_once_line = rm_line;
      rm_watch     = 1;
      insert(0, 0, rm_line, 0, 0);
      step();
      while (rm_rd < 0 && n < 1000) begin
        step();
        n++;
      end
      insert(0, 1, line_of(rm_bank, 9, c), 0, 0);
      // a negative offset asks in the cycle after the decode
      if (offset < 0) begin
        while (rm_dec < 0 && n < 1000) begin
          step();
          n++;
        end
      end else begin
        wait_cycles(offset);
      end
      rm_request(kind);
      while (rm_retry_rd < 0 && n < 2000) begin
        step();
        n++;
      end
      drain_all();
      rm_watch = 0;
      check(rm_dec >= 0 && rm_retry_rd > rm_dec, $sformatf("case %0d: retry RD not seen", c));
      if (kind == 2) begin
        check(rm_ref >= 0 && rm_ref < rm_retry_rd, $sformatf(
              "case %0d: forced REF at %0d not ahead of the retry RD at %0d", c, rm_ref, rm_retry_rd
              ));
      end else begin
        check(rm_late == 0, $sformatf(
              "case %0d (kind %0d, offset %0d): %0d maintenance commands between the decode at %0d and the retry RD at %0d",
              c,
              kind,
              offset,
              rm_late,
              rm_dec,
              rm_retry_rd
              ));
      end
      $display(
          "retry and maintenance case %0d kind %0d offset %0d: RD %0d, decode %0d, retry RD %0d, REF %0d",
          c, kind, offset, rm_rd, rm_dec, rm_retry_rd, rm_ref);
    end
    check(n_bad == cases && n_slverr == 0, "retry outcomes");
  endtask

  // A read whose first decode is misaddressed while row-hammer control holds
  // its ACT: its row is an aggressor row with a victim refresh of its bank
  // pending, or (raa) its bank is at RAA_MMT with a REFsb that is not forced
  // pending. The retry's ACT waits for that maintenance, so the maintenance
  // must run although a retry waits, and a victim row it has opened must be
  // closed. The request comes before or after the decode, so the retry meets
  // every step of the maintenance.
  task automatic t_retry_agg(bit raa);
    int offsets[8] = '{-1, 1, 3, 6, 10, 14, 18, 24};
    for (int c = 0; c < 8; c++) begin
      int n = 0;
      longint vr_done = -1;
      rm_bank      = 4 * c + 2;
      rm_line      = line_of(rm_bank, 5, c);
      rm_vr_row    = 6;
      rm_rd        = -1;
      rm_dec       = -1;
      rm_retry_rd  = -1;
      rm_ref       = -1;
      ue_once_line = rm_line;
      rm_watch     = 1;
      insert(0, 0, rm_line, 0, 0);
      step();
      while (rm_rd < 0 && n < 1000) begin
        step();
        n++;
      end
      insert(0, 1, line_of(rm_bank, 9, c), 0, 0);
      if (offsets[c] < 0) begin
        while (rm_dec < 0 && n < 1000) begin
          step();
          n++;
        end
      end else begin
        wait_cycles(offsets[c]);
      end

      if (raa) begin
        rh_act_hold[rm_bank] <= 1;
        s_ref_valid <= 1;
        s_ref_cmd <= `SL_CMD_REF;
        s_ref_ab <= 0;
        s_ref_rank <= rm_bank >> 5;
        s_ref_ba <= rm_bank & 3;
        s_ref_force <= 0;
      end else begin
        rh_agg_row[rm_bank*`SL_ROW_W+:`SL_ROW_W] <= 5;
        rh_agg_valid[rm_bank] <= 1;
        s_vr_valid <= 1;
        s_vr_bank <= rm_bank;
        s_vr_row <= rm_vr_row;
      end
      while ((vr_done < 0 || rm_retry_rd < 0) && n < 3000) begin
        @(posedge clk);
        n++;
        if ((raa ? s_ref_done : s_vr_done) && vr_done < 0) begin
          vr_done = cycle;
          s_vr_valid <= 0;
          s_ref_valid <= 0;
          rh_agg_valid[rm_bank] <= 0;
          rh_act_hold[rm_bank] <= 0;
        end
      end
      s_vr_valid <= 0;
      s_ref_valid <= 0;
      rh_agg_valid[rm_bank] <= 0;
      rh_act_hold[rm_bank] <= 0;
      drain_all();
      rm_watch = 0;
      check(vr_done >= 0, $sformatf("case %0d: maintenance not done", c));
      check(rm_dec >= 0 && rm_retry_rd > rm_dec, $sformatf("case %0d: retry RD not seen", c));
      $display(
          "retry held by row-hammer control (%s) case %0d offset %0d: RD %0d, decode %0d, maintenance done %0d, retry RD %0d",
          raa ? "RAA" : "aggressor", c, offsets[c], rm_rd, rm_dec, vr_done, rm_retry_rd);
    end
    check(n_bad == 8 && n_slverr == 0, "retry outcomes");
  endtask

  // A read whose first decode is misaddressed, with a forced REFsb of its bank
  // group requested right after its RD, while reads to the banks outside the group
  // keep arriving. The retry waits for the REFsb and its tRFCsb, and the other
  // reads must keep issuing meanwhile. Once the retry can issue it goes first,
  // so its RD must follow the REF by little more than RFCSB + RCD.
  bit rh_watch = 0;
  int unsigned rh_other = 0;

  always @(posedge clk) begin
    if (rst_n && rh_watch && rm_ref >= 0 && rm_retry_rd < 0 && m_col_valid &&
        m_col_cmd == `SL_CMD_RD && m_col_fold != rm_line)
      rh_other++;
  end

  task automatic t_retry_hold();
    int n = 0;
    rm_bank      = 1;
    rm_line      = line_of(rm_bank, 5, 3);
    rm_vr_row    = '1;
    ue_once_line = rm_line;
    rm_watch     = 1;
    rh_watch     = 1;
    insert(0, 0, rm_line, 0, 0);
    fork
      begin
        while (rm_rd < 0 && n < 1000) begin
          @(posedge clk);
          n++;
        end
        s_ref_valid <= 1;
        s_ref_cmd   <= `SL_CMD_REF;
        s_ref_ab    <= 0;
        s_ref_rank  <= 0;
        s_ref_ba    <= 1;
        s_ref_force <= 1;
        do begin
          @(posedge clk);
          n++;
        end while (!s_ref_done && n < 2000);
        s_ref_valid <= 0;
        s_ref_force <= 0;
      end
      begin
        for (int i = 0; i < 500; i++) begin
          int bank = (i % 2) ? 32 + (i % 32) : 4 * ((i / 2) % 8) + 2 * ((i / 16) % 2);
          insert(0, 1 + (i % 3), line_of(bank, 7, (i / 32) % 128), 0, 0);
        end
        step();
      end
    join
    drain_all();
    rm_watch = 0;
    rh_watch = 0;
    check(rm_dec >= 0 && rm_ref >= 0, "first decode or forced REFsb not seen");
    check(rm_retry_rd > rm_ref, $sformatf(
          "retry RD at %0d not after the REF at %0d", rm_retry_rd, rm_ref));
    check(rm_retry_rd - rm_ref <= T_RFCSB + T_RCD + 16, $sformatf(
          "retry RD %0d cycles after the REF", rm_retry_rd - rm_ref));
    check(rh_other >= 10, $sformatf(
          "only %0d other RDs issued while the retry waited for the REFsb", rh_other));
    check(n_bad == 1 && n_slverr == 0, "retry outcome");
    $display(
        "retry behind a forced REFsb: decode %0d, REF %0d, retry RD %0d, other RDs meanwhile %0d",
        rm_dec, rm_ref, rm_retry_rd, rh_other);
  endtask

  // A refresh that is not forced, requested while best-effort reads keep
  // hitting open rows of two banks of bank address 2. With bank address 2 it
  // does not wait for those hits: it closes the banks as soon as PRE is legal,
  // so it must issue within about RAS + RP of its request, and the hits reopen
  // their rows after it. With bank address 0 its banks are idle, and the RD
  // stream to the other banks of the rank must leave it a cycle soon.
  task automatic t_ref_hits(int ba);
    longint req = -1, done = -1;
    int unsigned pre_with_hits = 0;
    fork
      begin
        repeat (60) @(posedge clk);
        s_ref_valid <= 1;
        s_ref_cmd   <= `SL_CMD_REF;
        s_ref_ab    <= 0;
        s_ref_rank  <= 0;
        s_ref_ba    <= ba;
        s_ref_force <= 0;
        req = cycle;
        do @(posedge clk); while (!s_ref_done && cycle < req + 2000);
        done = cycle;
        s_ref_valid <= 0;
      end
      begin
        for (int i = 0; i < 400; i++)
        insert(0, 4, line_of((i % 2) ? 6 : 2, 9, (i / 2) % 128), 0, 0);
        step();
      end
      begin
        while (done < 0) begin
          @(posedge clk);
          if (m_row_valid && m_row_cmd == `SL_CMD_PRE && rq_occ > 4 &&
              ({m_row_rank, m_row_bg, m_row_ba} == 2 || {m_row_rank, m_row_bg, m_row_ba} == 6))
            pre_with_hits++;
        end
      end
    join
    drain_all();
    check(done >= 0 && done < req + 2000, "postponable REFsb not done");
    check(done - req <= T_RAS + T_RP + 20, $sformatf(
          "postponable REFsb done %0d cycles after its request, behind queued row hits", done - req
          ));
    if (ba == 2) check(pre_with_hits > 0, "no PRE to a bank with queued row hits");
    else
      check(done - req <= 12, $sformatf(
            "REFsb beside an RD stream done after %0d cycles", done - req));
    $display("postponable REFsb against row hits: done %0d cycles after the request, %0d PREs",
             done - req, pre_with_hits);
  endtask

  // Writes that pass WR_CAP all the time, and groups of eight streaming reads.
  // Every drain ends on the aged reads after WR_MIN_BURST WRs, and the reads
  // that wait at its end must all issue before an aged write starts the next
  // drain. A streaming read then waits for at most one drain after its age
  // cap, so its RD comes within STREAM_CAP + WR_MIN_BURST x (WR + RP + RCD)
  // of its insert, plus the RDs of its own group and the RCD of its row.
  longint dr_insert[logic [`SL_FOLD_W-1:0]];
  longint dr_worst = 0;
  bit dr_watch = 0;

  always @(posedge clk) begin
    if (rst_n && dr_watch && m_col_valid && m_col_cmd == `SL_CMD_RD && dr_insert.exists(
            m_col_fold
        )) begin
      if (cycle - dr_insert[m_col_fold] > dr_worst) dr_worst = cycle - dr_insert[m_col_fold];
      dr_insert.delete(m_col_fold);
    end
  end

  task automatic t_drain_reads();
    int bound = 15 + 4 * (T_WR + T_RP + T_RCD) + 8 * T_CCD_L + T_RCD;
    cfg_sched1 = 32'h0190_000F;
    cfg_sched2 = 32'h0000_0040;
    rtn_ready_pct = 100;
    dr_watch = 1;
    for (int i = 0; i < 2400; i++) begin
      if (i % 40 < 8) begin
        logic [`SL_FOLD_W-1:0] f = line_of(4 * (i % 8), 1 + (i / 40) % 4, (i / 40) % 128);
        insert(0, i % 4, f, 0, 0, 1);
        dr_insert[f] = cycle;
      end else begin
        insert(1, 4 + (i % 2), line_of(
               32 + $urandom_range(0, 31), $urandom_range(0, 63), $urandom_range(0, 127)), FULL,
               rand_line());
      end
    end
    drain_all(50000);
    dr_watch = 0;
    check(dr_insert.size() == 0, "streaming reads without an RD");
    check(
        dr_worst <= bound, $sformatf(
        "streaming read waited %0d cycles for its RD under aged writes, bound %0d", dr_worst, bound
        ));
    $display("streaming reads under aged writes: worst insert to RD %0d cycles, bound %0d",
             dr_worst, bound);
  endtask

  // A refresh that is not forced is withdrawn at several points between its
  // request and its issue (closing the bank, waiting for tRC). No REF may
  // issue from the second cycle after the withdrawal, and no done may come.
  bit wd_watch = 0;
  longint wd_cycle = -1;
  int unsigned wd_late_ref = 0, wd_done = 0;

  always @(posedge clk) begin
    if (rst_n && wd_watch) begin
      if (wd_cycle >= 0 && cycle >= wd_cycle + 2 && m_row_valid && m_row_cmd == `SL_CMD_REF)
        wd_late_ref++;
      if (wd_cycle >= 0 && cycle > wd_cycle && s_ref_done) wd_done++;
    end
  end

  task automatic t_ref_withdraw();
    for (int k = 0; k < 16; k++) begin
      int bank = 2 * k + 1;
      int n = 0;
      bit issued;
      wd_cycle = -1;
      wd_watch = 1;
      insert(0, 0, line_of(bank, 3, k), 0, 0);
      while (!(m_col_valid && m_col_cmd == `SL_CMD_RD) && n < 200) begin
        step();
        n++;
      end
      s_ref_valid <= 1;
      s_ref_cmd   <= `SL_CMD_REF;
      s_ref_ab    <= 0;
      s_ref_rank  <= bank >> 5;
      s_ref_ba    <= bank & 3;
      s_ref_force <= 0;
      issued = 0;
      for (int j = 0; j < k && !issued; j++) begin
        @(posedge clk);
        issued = s_ref_done;
      end
      s_ref_valid <= 0;
      @(posedge clk);
      if (!issued && !s_ref_done) wd_cycle = cycle;
      insert(0, 1, line_of(bank, 4, k), 0, 0);
      drain_all();
      wait_cycles(10);
      wd_watch = 0;
      if (wd_cycle >= 0) begin
        check(wd_late_ref == 0, $sformatf("withdrawal after %0d cycles: REF issued after it", k));
        check(wd_done == 0, $sformatf("withdrawal after %0d cycles: done without a request", k));
      end
      $display("refresh withdrawn after %0d cycles: %s", k,
               wd_cycle >= 0 ? "before its issue" : "issued first");
      wd_late_ref = 0;
      wd_done = 0;
    end
  endtask

  // A forced REFsb of rank 0 while sequential reads to the other banks of rank
  // 0 keep a column command on every second cycle. The REF must find its cycle
  // soon after it is requested, not when the stream ends.
  longint rs_req = -1, rs_done = -1;

  always @(posedge clk) begin
    if (rst_n && rs_req >= 0 && rs_done < 0 && s_ref_done) rs_done = cycle;
  end

  task automatic t_ref_stream();
    rtn_ready_pct = 100;
    for (int i = 0; i < 3000; i++) begin
      if (i == 600) begin
        s_ref_valid <= 1;
        s_ref_cmd   <= `SL_CMD_REF;
        s_ref_ab    <= 0;
        s_ref_rank  <= 0;
        s_ref_ba    <= 1;
        s_ref_force <= 1;
        rs_req = cycle;
      end
      if (rs_done >= 0) begin
        s_ref_valid <= 0;
        s_ref_force <= 0;
      end
      insert(0, i % 4, line_of((i % 8) << 2, 1, (i / 8) % 128), 0, 0, 1);
    end
    s_ref_valid <= 0;
    s_ref_force <= 0;
    drain_all();
    check(rs_done >= 0, "forced REFsb never issued");
    check(rs_done - rs_req <= 40, $sformatf(
          "forced REFsb issued %0d cycles after its request under a column stream", rs_done - rs_req
          ));
    $display("forced REFsb under a column stream: done %0d cycles after the request",
             rs_done - rs_req);
  endtask

  // Rank 1 enters self-refresh, then an RFMsb and a victim refresh of rank 1
  // are requested. They must wait until the SRX, while the SRE of rank 0 still
  // goes through the serialized maintenance.
  bit sr_watch = 0;
  bit sr_in[2];
  int unsigned sr_bad = 0;

  always @(posedge clk) begin
    if (rst_n && sr_watch && m_row_valid) begin
      if (sr_in[m_row_rank] && m_row_cmd != `SL_CMD_SRX) sr_bad++;
      if (m_row_cmd == `SL_CMD_SRE) sr_in[m_row_rank] = 1;
      if (m_row_cmd == `SL_CMD_SRX) sr_in[m_row_rank] = 0;
    end
  end

  task automatic sr_ref(int cmd, int rank, output int cycles);
    s_ref_valid <= 1;
    s_ref_cmd   <= cmd;
    s_ref_ab    <= 0;
    s_ref_rank  <= rank;
    s_ref_ba    <= 0;
    s_ref_force <= 1;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!s_ref_done && cycles < 2000);
    s_ref_valid <= 0;
    s_ref_force <= 0;
    @(posedge clk);
  endtask

  task automatic t_sr_maint();
    int n;
    int unsigned rfm_done = 0, vr_done = 0;
    sr_watch = 1;
    sr_ref(`SL_CMD_SRE, 1, n);
    check(n < 2000, "SRE of rank 1 not issued");
    s_rfm_valid <= 1;
    s_rfm_rank  <= 1;
    s_rfm_ba    <= 2;
    s_rfm_force <= 1;
    s_vr_valid  <= 1;
    s_vr_bank   <= 32 + 5;
    s_vr_row    <= 150;
    wait_cycles(20);
    sr_ref(`SL_CMD_SRE, 0, n);
    check(n < 200, $sformatf("SRE of rank 0 took %0d cycles behind maintenance of rank 1", n));
    sr_ref(`SL_CMD_SRX, 0, n);
    check(n < 200, "SRX of rank 0 not issued");
    wait_cycles(20);
    sr_ref(`SL_CMD_SRX, 1, n);
    check(n < 200, "SRX of rank 1 not issued");
    n = 0;
    while ((s_rfm_valid || s_vr_valid) && n < 2000) begin
      @(posedge clk);
      if (s_rfm_done) begin
        s_rfm_valid <= 0;
        s_rfm_force <= 0;
        rfm_done++;
      end
      if (s_vr_done) begin
        s_vr_valid <= 0;
        vr_done++;
      end
      n++;
    end
    drain_all();
    sr_watch = 0;
    check(rfm_done == 1 && vr_done == 1,
          "RFMsb and victim refresh of rank 1 not done after its SRX");
    check(sr_bad == 0, $sformatf("%0d commands to a rank in self-refresh", sr_bad));
  endtask

  task automatic t_random(int n, int wr_pct, int miss_pct, bit errs);
    int cur_row[64];
    for (int b = 0; b < 64; b++) cur_row[b] = $urandom_range(0, 7);
    if (errs) begin
      inject_ce_pct = 5;
      inject_ue_pct = 3;
    end
    for (int i = 0; i < n; i++) begin
      int bank = $urandom_range(0, 63);
      int row, col, port;
      bit wr;
      logic [`SL_MASK_W-1:0] mask = FULL;
      logic [`SL_FOLD_W-1:0] f;
      if ($urandom_range(0, 99) < miss_pct) cur_row[bank] = $urandom_range(0, 7);
      row  = cur_row[bank];
      col  = $urandom_range(0, 15);
      wr   = $urandom_range(0, 99) < wr_pct;
      port = wr ? 4 + $urandom_range(0, 1) : $urandom_range(0, 5);
      if (!wr && $urandom_range(0, 49) == 0) port = `SL_REQ_SCRUB;
      if (wr && $urandom_range(0, 4) == 0) mask = {$urandom(), $urandom()};
      if (mask == 0) mask = LOW8;
      f = line_of(bank, row, col);
      insert(wr, port, f, mask, rand_line(), port < 4);
      if ($urandom_range(0, 3) == 0) step();
    end
    drain_all(50000);
    inject_ce_pct = 0;
    inject_ue_pct = 0;
  endtask

  // Maintenance requests beside random traffic
  int unsigned n_maint_req = 0, n_maint_done = 0, n_vr_act = 0;

  task automatic maint_driver(int n);
    for (int i = 0; i < n; i++) begin
      int kind = $urandom_range(0, 3);
      repeat ($urandom_range(20, 200)) @(posedge clk);
      n_maint_req++;
      case (kind)
        0, 1: begin
          s_ref_valid <= 1;
          s_ref_cmd   <= `SL_CMD_REF;
          s_ref_ab    <= (kind == 1);
          s_ref_rank  <= $urandom_range(0, 1);
          s_ref_ba    <= $urandom_range(0, 3);
          s_ref_force <= $urandom_range(0, 1);
          do @(posedge clk); while (!s_ref_done);
          s_ref_valid <= 0;
        end
        2: begin
          s_rfm_valid <= 1;
          s_rfm_rank  <= $urandom_range(0, 1);
          s_rfm_ba    <= $urandom_range(0, 3);
          s_rfm_force <= $urandom_range(0, 1);
          do @(posedge clk); while (!s_rfm_done);
          s_rfm_valid <= 0;
        end
        default: begin
          s_vr_valid <= 1;
          s_vr_bank  <= $urandom_range(0, 63);
          s_vr_row   <= $urandom_range(100, 200);
          do @(posedge clk); while (!s_vr_done);
          s_vr_valid <= 0;
        end
      endcase
      n_maint_done++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && m_row_valid && m_row_cmd == `SL_CMD_ACT && s_vr_valid &&
        {m_row_rank, m_row_bg, m_row_ba} == s_vr_bank && m_row_row == s_vr_row)
      n_vr_act++;
  end

  task automatic t_maint();
    fork
      t_random(3000, 33, 50, 0);
      maint_driver(30);
    join
    check(n_maint_done == n_maint_req, "maintenance requests not completed");
    check(n_vr_act > 0, "no victim ACT seen");
    $display("maintenance operations completed: %0d, victim ACTs %0d", n_maint_done, n_vr_act);
  endtask

  // Utilization with the queues kept full
  task automatic t_util(bit seq);
    int k = 0;
    int cur_row[64];
    for (int b = 0; b < 64; b++) cur_row[b] = 0;
    rtn_ready_pct = 100;
    for (int i = 0; i < 6000; i++) begin
      logic [`SL_FOLD_W-1:0] f;
      bit wr = 0;
      if (seq) begin
        // bank group fastest, then bank, then column: one row per bank
        f = line_of({k[5], k[2:0], k[4:3]}, 1, (k >> 6) & 127);
        k++;
      end else begin
        int bank = $urandom_range(0, 63);
        if ($urandom_range(0, 1)) cur_row[bank] = $urandom_range(0, 1023);
        f  = line_of(bank, cur_row[bank], $urandom_range(0, 127));
        wr = $urandom_range(0, 2) == 0;
      end
      if (i == 1000) measure = 1;
      insert(wr, wr ? 4 : 0, f, FULL, rand_line(), 1);
    end
    measure = 0;
    drain_all(50000);
    $display("UTIL %s data-bus utilization %0.1f%% (%0d column commands in %0d cycles)",
             seq ? "sequential-read" : "random-2to1", 200.0 * measure_col / measure_cycles,
             measure_col, measure_cycles);
  endtask

  // ------------------------------------------------------------------
  // Urgent streaming reads
  // ------------------------------------------------------------------
  // Insert and RD cycles of watched lines. A streaming read is urgent from
  // STREAM_CAP + 1 cycles after its insert until its RD.
  bit ur_watch = 0;
  longint ur_ins[logic [`SL_FOLD_W-1:0]];
  longint ur_rd[logic [`SL_FOLD_W-1:0]];
  longint ur_wr_cycles[$];

  always @(posedge clk) begin
    if (rst_n && ur_watch) begin
      logic [`SL_FOLD_W-1:0] f;
      f = {s_ins_bank, s_ins_row, s_ins_col};
      if (s_ins_valid && !s_ins_write && !ur_ins.exists(f)) ur_ins[f] = cycle;
      if (m_col_valid && m_col_cmd == `SL_CMD_RD && !m_col_tag[`SL_TAG_RMW] && !ur_rd.exists(
              m_col_fold
          ))
        ur_rd[m_col_fold] = cycle;
      if (m_col_valid && m_col_cmd == `SL_CMD_WR) ur_wr_cycles.push_back(cycle);
    end
  end

  // STREAM_CAP 0 acts as 1, because the age counts from the cycle before the insert
  function automatic int stream_cap();
    int cap = cfg_sched1[`SL_SCHED_STREAM_CAP];
    return cap == 0 ? 1 : cap;
  endfunction

  // First cycle of urgency of a watched read, as the monitor counts cycles
  function automatic longint urgent_at(logic [`SL_FOLD_W-1:0] f);
    return ur_ins[f] + stream_cap() + 1;
  endfunction

  task automatic wait_rd(logic [`SL_FOLD_W-1:0] f, int limit = 2000);
    int n = 0;
    while (!ur_rd.exists(
        f
    ) && n < limit) begin
      step();
      n++;
    end
    check(ur_rd.exists(f), "watched read never issued its RD");
  endtask

  // Bank rules while an urgent read waits on bank X: from the third cycle of
  // urgency to its RD, X sees only the urgent read's own PRE, ACT and RD
  bit ub_watch = 0;
  int ub_bank = -1;
  logic [`SL_FOLD_W-1:0] ub_line;
  int unsigned ub_bad = 0;

  always @(posedge clk) begin
    if (rst_n && ub_watch && ur_ins.exists(
            ub_line
        ) && !ur_rd.exists(
            ub_line
        ) && cycle >= urgent_at(
            ub_line
        ) + 2) begin
      if (m_col_valid && {m_col_rank, m_col_bg, m_col_ba} == ub_bank && m_col_fold != ub_line) begin
        ub_bad++;
        $display("cycle %0d: %s to the bank of a waiting urgent read", cycle,
                 m_col_cmd == `SL_CMD_WR ? "WR" : "RD of another request");
      end
      if (m_row_valid && m_row_cmd == `SL_CMD_ACT && {m_row_rank, m_row_bg, m_row_ba} == ub_bank &&
          m_row_row != ub_line[`SL_FOLD_ROW]) begin
        ub_bad++;
        $display("cycle %0d: ACT of row %0d on the bank of a waiting urgent read", cycle,
                 m_row_row);
      end
      if (m_row_valid && m_row_cmd == `SL_CMD_PRE && {m_row_rank, m_row_bg, m_row_ba} == ub_bank &&
          open_row[ub_bank] == ub_line[`SL_FOLD_ROW]) begin
        ub_bad++;
        $display("cycle %0d: PRE of the urgent read's own row", cycle);
      end
    end
  end

  // A drain with half of its writes issued, several of them to bank X at row
  // misses, is ended by a streaming read to X that becomes urgent. WR_MIN_BURST
  // is above the writes left, so only the urgency can end the drain. Reads to
  // lines written in the drain, before and after their WR, must return the
  // new data, which the reference model checks.
  task automatic t_drain_urgent();
    localparam int X = 9;
    logic [`SL_FOLD_W-1:0] r = line_of(X, 40, 3);
    logic [`SL_FOLD_W-1:0] wl[24];
    int wr_before;
    int wr_late = 0;
    longint u;
    cfg_sched0 = 32'h0020_0218;
    cfg_sched1 = 32'h0FFF_000F;
    cfg_sched2 = 32'h0000_0FFF;
    rtn_ready_pct = 100;
    ur_watch = 1;
    for (int i = 0; i < 24; i++) begin
      wl[i] = (i % 3 == 0) ? line_of(X, 10 + i, i) : line_of(16 + (i % 8), 10 + i, i);
      insert(1, 4, wl[i], FULL, rand_line());
    end
    wr_before = 0;
    while (n_wr_cmd < 10) step();
    check(n_writes - n_wr_cmd >= 8, "drain finished before the urgent read was inserted");
    // one line whose WR has issued, one still open, then the streaming read
    for (int i = 0; i < 24; i++) begin
      if (i % 3 != 0 && dram.exists(wl[i])) begin
        insert(0, 1, wl[i], 0, 0, 1);
        break;
      end
    end
    insert(0, 2, wl[23], 0, 0, 1);
    insert(0, 0, r, 0, 0, 1);
    ub_watch = 1;
    ub_bank  = X;
    ub_line  = r;
    wait_rd(r);
    u = urgent_at(r);
    foreach (ur_wr_cycles[k]) begin
      if (ur_wr_cycles[k] < u) wr_before++;
      if (ur_wr_cycles[k] >= u + 2 && ur_wr_cycles[k] < ur_rd[r]) wr_late++;
    end
    check(wr_late == 0, $sformatf("%0d WRs issued after the drain should have ended", wr_late));
    check(ub_bad == 0, "bank rules of the urgent read broken");
    check(ur_rd[r] - u <= 1 + T_WR + T_RP + T_RCD + 8, $sformatf(
          "urgent read issued its RD %0d cycles after urgency", ur_rd[r] - u));
    $display(
        "drain ended by an urgent read: %0d of %0d writes issued at urgency, RD %0d cycles after urgency",
        wr_before, 24, ur_rd[r] - u);
    ub_watch = 0;
    drain_all();
    ur_watch = 0;
  endtask

  // Every issuable write sits in the banks of a forced REFsb. The drain has no
  // write that can go on once the REFsb blocks them, so it ends and reads to
  // other banks issue during tRFCsb. No read is past a cap, so only the
  // no-work rule ends the drain.
  longint db_ref = -1;

  always @(posedge clk) begin
    if (rst_n && db_ref < 0 && m_row_valid && m_row_cmd == `SL_CMD_REF) db_ref = cycle;
  end

  task automatic t_drain_blocked();
    logic [`SL_FOLD_W-1:0] rd_line[8];
    longint first_rd = -1;
    cfg_sched0 = 32'h0001_0008;
    cfg_sched1 = 32'h0FFF_0FFF;
    cfg_sched2 = 32'h0000_0FFF;
    rtn_ready_pct = 100;
    ur_watch = 1;
    // writes to rank 0, bank 1 of every bank group, two rows each
    for (int i = 0; i < 16; i++)
      insert(1, 4, line_of(((i % 8) << 2) | 1, 30 + i / 8, i), FULL, rand_line());
    s_ref_valid <= 1;
    s_ref_cmd   <= `SL_CMD_REF;
    s_ref_ab    <= 0;
    s_ref_rank  <= 0;
    s_ref_ba    <= 1;
    s_ref_force <= 1;
    for (int i = 0; i < 8; i++) begin
      rd_line[i] = line_of((i << 2) | 2, 5, i);
      insert(0, i % 4, rd_line[i], 0, 0);
    end
    while (db_ref < 0) step();
    s_ref_valid <= 0;
    s_ref_force <= 0;
    wait_cycles(T_RFCSB);
    foreach (rd_line[i])
      if (ur_rd.exists(rd_line[i]) && (first_rd < 0 || ur_rd[rd_line[i]] < first_rd))
        first_rd = ur_rd[rd_line[i]];
    check(n_wr_cmd < 16, "every write issued before the REFsb blocked them");
    check(first_rd >= 0 && first_rd < db_ref + T_RFCSB, $sformatf(
          "reads to other banks waited for the refreshed writes (first RD %0d, REF %0d)",
          first_rd,
          db_ref
          ));
    $display(
        "drain of blocked writes: REF in cycle %0d, first read RD in cycle %0d, %0d WRs before the REF",
        db_ref, first_rd, n_wr_cmd);
    drain_all();
    ur_watch = 0;
  endtask

  // Bank X is open on row 5 with a steady stream of best-effort hits, and
  // writes past WR_CAP want another row. A streaming read to a third row must
  // get the bank from the third cycle of its urgency: no hit, WR or write row
  // command goes to X until its RD.
  task automatic t_urgent_bank();
    localparam int X = 13;
    logic [`SL_FOLD_W-1:0] r = line_of(X, 7, 100);
    cfg_sched1 = 32'h0FFF_000F;
    cfg_sched2 = 32'h0000_0020;
    rtn_ready_pct = 100;
    ur_watch = 1;
    ub_bank = X;
    ub_line = r;
    ub_watch = 1;
    for (int i = 0; i < 4; i++) insert(1, 4, line_of(X, 9, i), FULL, rand_line());
    for (int i = 0; i < 200; i++) begin
      if (i == 40) insert(0, 0, r, 0, 0, 1);
      else insert(0, 4 + (i % 2), line_of(X, 5, i % 64), 0, 0);
    end
    wait_rd(r);
    check(ub_bad == 0, $sformatf("%0d commands to the bank of a waiting urgent read", ub_bad));
    check(ur_rd[r] - urgent_at(r) <= 2 + T_RTP + T_RP + T_RCD + 8, $sformatf(
          "urgent read behind row hits issued its RD %0d cycles after urgency",
          ur_rd[r] - urgent_at(
              r
          )
          ));
    $display("urgent read behind row hits and aged writes: RD %0d cycles after urgency",
             ur_rd[r] - urgent_at(r));
    ub_watch = 0;
    drain_all();
    ur_watch = 0;
  endtask

  // A best-effort read past BE_CAP, older than an urgent streaming read to
  // another row of the same bank, goes after it
  task automatic t_urgent_class();
    localparam int X = 21;
    logic [`SL_FOLD_W-1:0] be = line_of(X, 3, 1);
    logic [`SL_FOLD_W-1:0] st = line_of(X, 4, 2);
    cfg_sched1 = 32'h0014_000F;
    rtn_ready_pct = 100;
    ur_watch = 1;
    s_ref_valid <= 1;
    s_ref_cmd   <= `SL_CMD_REF;
    s_ref_ab    <= 0;
    s_ref_rank  <= X >> 5;
    s_ref_ba    <= X & 3;
    s_ref_force <= 1;
    while (!s_ref_done) step();
    s_ref_valid <= 0;
    s_ref_force <= 0;
    insert(0, 5, be, 0, 0, 0);
    wait_cycles(8);
    insert(0, 0, st, 0, 0, 1);
    wait_rd(be);
    wait_rd(st);
    check(ur_rd[st] < ur_rd[be], "aged best-effort read went ahead of the urgent streaming read");
    $display("urgent streaming RD in cycle %0d, aged best-effort RD in cycle %0d", ur_rd[st],
             ur_rd[be]);
    drain_all();
    ur_watch = 0;
  endtask

  // The streaming read's row is an aggressor whose victim refresh has not
  // been handed over. Once urgent, its ACT issues anyway, while a best-effort
  // read to the row is held until then.
  int unsigned ag_early = 0;
  int unsigned ag_acts = 0;
  bit ag_prefer = 0, ag_count_on = 0;

  always @(posedge clk) begin
    if (rst_n && ag_count_on) begin
      if (m_row_valid && m_row_cmd == `SL_CMD_ACT && {m_row_rank, m_row_bg, m_row_ba} == 42 &&
          m_row_row == 16)
        ag_acts++;
      if (m_vr_prefer[42]) ag_prefer = 1;
    end
  end
  bit ag_line_set = 0;
  logic [`SL_FOLD_W-1:0] ag_line;

  always @(posedge clk) begin
    if (rst_n && ur_watch && m_row_valid && m_row_cmd == `SL_CMD_ACT && rh_agg_valid[m_row_bank_q()] &&
        m_row_row == rh_agg_row[m_row_bank_q()*`SL_ROW_W+:`SL_ROW_W] && ag_line_set &&
        cycle < urgent_at(
            ag_line
        ))
      ag_early++;
  end

  function automatic int m_row_bank_q();
    return {m_row_rank, m_row_bg, m_row_ba};
  endfunction

  task automatic t_urgent_agg();
    localparam int X = 42;
    logic [`SL_FOLD_W-1:0] be = line_of(X, 16, 5);
    rtn_ready_pct = 100;
    ur_watch = 1;
    rh_agg_valid[X] <= 1;
    rh_agg_row[X*`SL_ROW_W+:`SL_ROW_W] <= 16;
    ag_line = line_of(X, 16, 6);
    ag_line_set = 1;
    wait_cycles(2);
    insert(0, 5, be, 0, 0, 0);
    insert(0, 0, ag_line, 0, 0, 1);
    wait_rd(ag_line, 400);
    check(ag_early == 0, "ACT to the aggressor row before the streaming read was urgent");
    check(ur_rd[ag_line] - urgent_at(ag_line) <= 2 + T_RCD + 6, $sformatf(
          "urgent read to a held aggressor row issued its RD %0d cycles after urgency",
          ur_rd[ag_line] - urgent_at(
              ag_line
          )
          ));
    $display("urgent read to a held aggressor row: RD %0d cycles after urgency",
             ur_rd[ag_line] - urgent_at(ag_line));
    // A read to another row closes the aggressor row, then a second streaming
    // read to it finds the pass used: it is held and asks for the bank's
    // victim refresh, and the row is not activated again
    ag_acts = 0;
    ag_prefer = 0;
    ag_count_on = 1;
    insert(0, 5, line_of(X, 30, 1), 0, 0, 0);
    wait_cycles(40);
    insert(0, 1, line_of(X, 16, 7), 0, 0, 1);
    wait_cycles(100);
    check(ag_acts == 0, "second ACT to the aggressor row with the pass used");
    check(ag_prefer, "no victim refresh asked for by the held urgent read");
    ag_count_on = 0;
    rh_agg_valid[X] <= 0;
    ag_line_set = 0;
    drain_all();
    ur_watch = 0;
  endtask

  // Victim rows of bank X seen on the row output, and the REFsb commands
  longint vx_act[$];
  longint vx_ref[$];
  longint vx_agg_act[$];
  longint vx_first_act = -1;
  int vx_bank = -1, vx_agg = -1;

  always @(posedge clk) begin
    if (rst_n && vx_bank >= 0 && m_row_valid) begin
      if (m_row_cmd == `SL_CMD_ACT && {m_row_rank, m_row_bg, m_row_ba} == vx_bank) begin
        if (m_row_row == vx_agg - 1 || m_row_row == vx_agg + 1) vx_act.push_back(cycle);
        else if (m_row_row == vx_agg) begin
          if (vx_first_act < 0) vx_first_act = cycle;
          vx_agg_act.push_back(cycle);
        end
      end
      if (m_row_cmd == `SL_CMD_REF) vx_ref.push_back(cycle);
    end
  end

  function automatic string cycle_list(longint q[$]);
    string text = "";
    foreach (q[k]) text = {text, k ? " " : "", $sformatf("%0d", q[k])};
    return text;
  endfunction

  // The worst case of the latency table on one bank: a drain WR to X just
  // before the urgency, a victim row of X that starts with it, and a forced
  // REFsb of X's set requested behind the victim row, with the other seven
  // banks of the set open. The column terms (older urgent reads, a REF offer
  // and another request's RD) are not built here but are in the bound.
  task automatic t_urgent_worst();
    localparam int X = 6;
    logic [`SL_FOLD_W-1:0] r = line_of(X, 50, 1);
    int bound = 1 + T_WR + T_RP + T_RC + (2 * 7 + 2) + T_RFCSB + 2 + (T_FAW - 3 * T_RRD_S) + T_RCD +
                (3 * T_RTR - 1 + 2);
    longint u;
    cfg_sched0 = 32'h0020_0008;
    cfg_sched2 = 32'h0000_0FFF;
    rtn_ready_pct = 100;
    ur_watch = 1;
    vx_bank = X;
    vx_agg = 50;
    // the other banks of X's REFsb set are left open
    for (int g = 0; g < 8; g++)
      if (g != (X >> 2)) insert(0, 5, line_of((g << 2) | (X & 3), 5, g), 0, 0);
    wait_cycles(40);
    for (int i = 0; i < 24; i++)
      insert(1, 4, line_of((i % 2) ? X : (i % 8) << 2, 60 + i, i), FULL, rand_line());
    while (n_wr_cmd < 4) step();
    insert(0, 0, r, 0, 0, 1);
    while (!ur_ins.exists(r) || cycle < urgent_at(r) - 2) step();
    fork
      begin
        s_vr_valid <= 1;
        s_vr_bank  <= X;
        s_vr_row   <= 49;
        do @(posedge clk); while (!s_vr_done);
        s_vr_valid <= 0;
      end
      begin
        repeat (6) @(posedge clk);
        s_ref_valid <= 1;
        s_ref_cmd   <= `SL_CMD_REF;
        s_ref_ab    <= 0;
        s_ref_rank  <= X >> 5;
        s_ref_ba    <= X & 3;
        s_ref_force <= 1;
        do @(posedge clk); while (!s_ref_done);
        s_ref_valid <= 0;
        s_ref_force <= 0;
      end
    join_none
    wait_rd(r);
    u = urgent_at(r);
    wait fork;
    check(
        ur_rd[r] - u <= bound, $sformatf(
        "worst case on one bank: RD %0d cycles after urgency, table bound %0d", ur_rd[r] - u, bound
        ));
    $display(
        "worst case on one bank: RD %0d cycles after urgency (victim ACTs %s, REFsb %s), table bound %0d at this timing",
        ur_rd[r] - u, cycle_list(vx_act), cycle_list(vx_ref), bound);
    vx_bank = -1;
    drain_all();
    ur_watch = 0;
  endtask

  // Scrub write-backs due while the write queue is kept at its limit by an
  // arbiter that counts the write-back a cycle late. Every corrected scrub
  // line is either inserted or counted as dropped, and the queue never holds
  // more than its 32 entries (the checker's bound and the occupancy check).
  bit ce_scrub_set[logic [`SL_FOLD_W-1:0]];
  int unsigned n_ce_scrub = 0;
  int wq_peak = 0, wb_free_min = 99;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_dec_valid && !s_dec_tag[`SL_TAG_RMW] && s_dec_result == `SL_ECC_CE &&
          ce_scrub_set.exists(
              s_dec_fold
          ))
        n_ce_scrub++;
      if (dut.wq_count > wq_peak) wq_peak = dut.wq_count;
      if (dut.wb_alloc && (32 - dut.wq_count) < wb_free_min) wb_free_min = 32 - dut.wq_count;
    end
  end

  task automatic t_swb_margin();
    int n_scrub_issued = 0;
    cfg_sched0 = 32'h0004_181E;
    rtn_ready_pct = 100;
    for (int i = 0; i < 4000; i++) begin
      int pick = $urandom_range(0, 99);
      if (pick < 12 && n_scrub_issued < 120) begin
        logic [`SL_FOLD_W-1:0] f = line_of(
            $urandom_range(0, 63), 200 + n_scrub_issued, n_scrub_issued % 128
        );
        ce_scrub_set[f] = 1;
        insert(0, `SL_REQ_SCRUB, f, 0, 0);
        n_scrub_issued++;
      end else if (pick < ((i % 300) < 150 ? 85 : 30)) begin
        insert(1, 4 + (i % 2), line_of(
               $urandom_range(0, 63), $urandom_range(0, 3), $urandom_range(0, 127)), FULL,
               rand_line());
      end else begin
        insert(0, i % 4, line_of($urandom_range(0, 63), $urandom_range(0, 3), $urandom_range(0, 127)
               ), 0, 0);
      end
    end
    drain_all(50000);
    check(n_ce_scrub > 0, "no corrected scrub line");
    check(n_wb_alloc + n_swb_drop == n_ce_scrub, $sformatf(
          "%0d corrected scrub lines but %0d write-backs inserted and %0d dropped",
          n_ce_scrub,
          n_wb_alloc,
          n_swb_drop
          ));
    check(wq_peak == 32, $sformatf("write queue peaked at %0d, not at its limit", wq_peak));
    check(n_wb_alloc > 0 && wb_free_min <= 3, $sformatf(
          "no write-back inserted with the queue near its limit (fewest free %0d)", wb_free_min));
    $display(
        "scrub write-backs with a full write queue: %0d corrected, %0d inserted (fewest free at insert %0d), %0d dropped, queue peak %0d",
        n_ce_scrub, n_wb_alloc, wb_free_min, n_swb_drop, wq_peak);
  endtask

  // A partial write to line B lands in the cycle in which the open write to B,
  // which a forwarded read keeps from coalescing, issues its WR. The new
  // write must not wait on that WR as its predecessor. Each trial shifts the
  // insert by one cycle, and the cycles in which insert and WR meet are counted.
  int unsigned ps_meet = 0;

  always @(posedge clk) begin
    if (rst_n && dut.wq_ins_alloc && dut.wr_issue && dut.u_wq.open_any &&
        dut.issue_idx[`SL_WQ_IDX_W-1:0] == dut.wq_ins_src)
      ps_meet++;
  end

  task automatic t_pred_same_cycle();
    cfg_sched0 = 32'h0001_0001;
    rtn_ready_pct = 100;
    for (int k = 0; k < 24; k++) begin
      logic [`SL_FOLD_W-1:0] a = line_of(1 + 4 * (k % 8), 2 * k, 1);
      logic [`SL_FOLD_W-1:0] b = line_of(1 + 4 * (k % 8), 2 * k, 0);
      insert(1, 4, a, ~LOW8, rand_line());
      insert(1, 4, b, FULL, rand_line());
      insert(0, 1, line_of(1 + 4 * (k % 8), 2 * k + 1, 0), 0, 0);
      wait_cycles(k);
      insert(0, 0, b, 0, 0);
      insert(1, 5, b, LOW8, rand_line());
      insert(0, 2, b, 0, 0);
      drain_all(2000);
    end
    check(ps_meet > 0, "no insert met the WR of its line's open write");
    $display("partial write inserted in the cycle of its predecessor's WR: %0d times", ps_meet);
  endtask

  // A streaming read to the line of an open partial write waits for its merge
  // and is forwarded. It never becomes urgent, so it holds neither the merge
  // read nor the drains, and it returns the merged line.
  task automatic t_urgent_merge();
    localparam int X = 17;
    logic [`SL_FOLD_W-1:0] l = line_of(X, 12, 3);
    cfg_sched0 = 32'h0004_0818;
    rtn_ready_pct = 100;
    for (int i = 0; i < 6; i++) insert(0, 5, line_of(X, 2, i), 0, 0);
    insert(1, 4, l, LOW8, rand_line());
    insert(0, 0, l, 0, 0, 1);
    for (int i = 0; i < 60; i++) insert(0, 4 + (i % 2), line_of(X, 2, 8 + i), 0, 0);
    drain_all(3000);
    check(n_returned == n_reads, "reads not all returned");
  endtask

  // A victim refresh of X requested while an urgent streaming read waits on X
  // starts only after the read's RD
  longint vw_act = -1;

  always @(posedge clk) begin
    if (rst_n && vw_act < 0 && m_row_valid && m_row_cmd == `SL_CMD_ACT &&
        {m_row_rank, m_row_bg, m_row_ba} == 29 && m_row_row == 77)
      vw_act = cycle;
  end

  task automatic t_urgent_vr();
    localparam int X = 29;
    logic [`SL_FOLD_W-1:0] r = line_of(X, 40, 9);
    rtn_ready_pct = 100;
    ur_watch = 1;
    s_ref_valid <= 1;
    s_ref_cmd   <= `SL_CMD_REF;
    s_ref_ab    <= 0;
    s_ref_rank  <= X >> 5;
    s_ref_ba    <= X & 3;
    s_ref_force <= 1;
    while (!s_ref_done) step();
    s_ref_valid <= 0;
    s_ref_force <= 0;
    insert(0, 0, r, 0, 0, 1);
    while (cycle < urgent_at(r) + 1) step();
    s_vr_valid <= 1;
    s_vr_bank  <= X;
    s_vr_row   <= 77;
    wait_rd(r);
    while (!s_vr_done) step();
    s_vr_valid <= 0;
    check(vw_act > ur_rd[r], $sformatf(
          "victim ACT in cycle %0d ahead of the urgent read's RD in cycle %0d", vw_act, ur_rd[r]));
    drain_all();
    ur_watch = 0;
  endtask

  // Streaming reads that become urgent within a few cycles keep cutting the
  // drains. A write past WR_CAP still sees a WR at least every WR_CAP cycles
  // plus a drain start.
  longint sv_gap = 0, sv_last = -1;
  bit sv_watch = 0;

  always @(posedge clk) begin
    if (rst_n && sv_watch) begin
      if (m_col_valid && m_col_cmd == `SL_CMD_WR) sv_last = cycle;
      else if (dut.wq_aged_write && sv_last >= 0 && cycle - sv_last > sv_gap)
        sv_gap = cycle - sv_last;
      if (dut.wq_aged_write && sv_last < 0) sv_last = cycle;
    end
  end

  task automatic t_urgent_starve();
    localparam int CAP = 64;
    cfg_sched1 = 32'h0FFF_0002;
    cfg_sched2 = CAP;
    rtn_ready_pct = 100;
    sv_watch = 1;
    for (int i = 0; i < 3000; i++) begin
      if (i % 6 == 0)
        insert(1, 4, line_of(32 + (i % 16), 3 + (i / 96) % 4, i % 128), FULL, rand_line());
      else
        insert(0, i % 4, line_of($urandom_range(0, 31), $urandom_range(0, 7), $urandom_range(0, 127)
               ), 0, 0, 1);
    end
    sv_watch = 0;
    drain_all(50000);
    check(sv_gap <= 2 * CAP + 100, $sformatf(
          "aged writes saw no WR for %0d cycles under urgent reads", sv_gap));
    $display("longest gap between WRs with a write past WR_CAP: %0d cycles (WR_CAP %0d)", sv_gap,
             CAP);
  endtask

  // Both victim rows of bank X, handed over one at a time as row-hammer
  // control does, once the offer of X is wanted. The aggressor is released
  // after the second row.
  task automatic vr_pair(int x, int agg);
    for (int v = 0; v < 2; v++) begin
      s_vr_valid <= 1;
      s_vr_bank  <= x;
      s_vr_row   <= v ? agg + 1 : agg - 1;
      do @(posedge clk); while (!s_vr_done);
    end
    s_vr_valid <= 0;
    rh_agg_valid[x] <= 0;
  endtask

  // An urgent streaming read takes the pass of its aggressor row with its ACT,
  // and the victim refresh of its bank is handed over in the cycle after that
  // urgency. No victim row of the bank may start between the read's ACT and
  // its RD, or the read loses its open row and is held again behind the pair.
  task automatic t_urgent_vr_act();
    localparam int X = 37;
    localparam int A = 24;
    logic [`SL_FOLD_W-1:0] r = line_of(X, A, 5);
    rtn_ready_pct = 100;
    ur_watch = 1;
    vx_bank = X;
    vx_agg = A;
    rh_agg_valid[X] <= 1;
    rh_agg_row[X*`SL_ROW_W+:`SL_ROW_W] <= A;
    wait_cycles(2);
    insert(0, 0, r, 0, 0, 1);
    while (cycle < urgent_at(r) + 1) step();
    fork
      vr_pair(X, A);
    join_none
    wait_rd(r, 600);
    wait fork;
    check(vx_first_act >= 0 && vx_first_act < ur_rd[r], "urgent read did not take its pass");
    foreach (vx_act[k])
      check(!(vx_act[k] > vx_first_act && vx_act[k] < ur_rd[r]), $sformatf(
            "victim ACT in cycle %0d between the urgent ACT in cycle %0d and its RD in cycle %0d",
            vx_act[k],
            vx_first_act,
            ur_rd[r]
            ));
    check(
        ur_rd[r] - urgent_at(r) <= 2 + T_RCD + 6, $sformatf(
        "urgent read with its pass issued its RD %0d cycles after urgency", ur_rd[r] - urgent_at(r)
        ));
    $display(
        "urgent read with the pass: ACT in cycle %0d, RD in cycle %0d, victim ACTs in cycles %s",
        vx_first_act, ur_rd[r], cycle_list(vx_act));
    vx_bank = -1;
    drain_all();
    ur_watch = 0;
  endtask

  // A second urgent read to the aggressor row after the pass is used waits
  // for the pair of its bank. A forced REFsb of other banks requested while
  // the first victim row runs must not get between the two rows.
  task automatic t_urgent_vr_forced();
    localparam int X = 42;
    localparam int A = 16;
    logic [`SL_FOLD_W-1:0] r1 = line_of(X, A, 6);
    logic [`SL_FOLD_W-1:0] r2 = line_of(X, A, 7);
    longint u;
    rtn_ready_pct = 100;
    ur_watch = 1;
    rh_agg_valid[X] <= 1;
    rh_agg_row[X*`SL_ROW_W+:`SL_ROW_W] <= A;
    wait_cycles(2);
    // the first urgent read uses the pass, and a read to another row closes it
    insert(0, 0, r1, 0, 0, 1);
    wait_rd(r1, 400);
    insert(0, 5, line_of(X, 30, 1), 0, 0, 0);
    wait_cycles(60);
    vx_bank = X;
    vx_agg  = A;
    insert(0, 1, r2, 0, 0, 1);
    while (!m_vr_prefer[X]) step();
    fork
      vr_pair(X, A);
      begin
        while (vx_act.size() == 0) @(posedge clk);
        s_ref_valid <= 1;
        s_ref_cmd   <= `SL_CMD_REF;
        s_ref_ab    <= 0;
        s_ref_rank  <= 0;
        s_ref_ba    <= 1;
        s_ref_force <= 1;
        do @(posedge clk); while (!s_ref_done);
        s_ref_valid <= 0;
        s_ref_force <= 0;
      end
    join
    wait_rd(r2, 600);
    u = urgent_at(r2);
    check(vx_act.size() == 2 && vx_ref.size() == 1, $sformatf(
          "%0d victim ACTs and %0d REFsb seen, two and one expected", vx_act.size(), vx_ref.size()
          ));
    if (vx_act.size() == 2 && vx_ref.size() == 1)
      check(vx_act[1] < vx_ref[0], $sformatf(
            "forced REFsb of other banks in cycle %0d between the victim ACTs in cycles %0d and %0d",
            vx_ref[0],
            vx_act[0],
            vx_act[1]
            ));
    $display(
        "held urgent read: victim ACTs in cycles %s, forced REFsb in cycle %0d, RD %0d cycles after urgency",
        cycle_list(vx_act), vx_ref.size() ? vx_ref[0] : -1, ur_rd[r2] - u);
    vx_bank = -1;
    drain_all();
    ur_watch = 0;
  endtask

  // A forced REFsb of the read's bank requested just after the ACT of an
  // urgent streaming read starts before the read's RD. The RD must still
  // issue on the open row, ahead of the REFsb, instead of losing the row.
  task automatic t_urgent_ref_act();
    localparam int X = 6;
    localparam int A = 50;
    logic [`SL_FOLD_W-1:0] r = line_of(X, A, 1);
    rtn_ready_pct = 100;
    ur_watch = 1;
    vx_bank = X;
    vx_agg = A;
    // the aggressor hold keeps the ACT back until the read is urgent
    rh_agg_valid[X] <= 1;
    rh_agg_row[X*`SL_ROW_W+:`SL_ROW_W] <= A;
    wait_cycles(2);
    insert(0, 0, r, 0, 0, 1);
    while (vx_first_act < 0) step();
    s_ref_valid <= 1;
    s_ref_cmd   <= `SL_CMD_REF;
    s_ref_ab    <= 0;
    s_ref_rank  <= X >> 5;
    s_ref_ba    <= X & 3;
    s_ref_force <= 1;
    while (!s_ref_done) step();
    s_ref_valid <= 0;
    s_ref_force <= 0;
    rh_agg_valid[X] <= 0;
    wait_rd(r, 600);
    wait_cycles(2);
    check(vx_ref.size() == 1 && ur_rd[r] < vx_ref[0],
          "urgent RD after the forced REFsb that started behind its ACT");
    check(
        ur_rd[r] - vx_first_act <= T_RCD + 4, $sformatf(
        "urgent RD %0d cycles after its ACT with a forced REFsb behind it", ur_rd[r] - vx_first_act
        ));
    $display("urgent ACT in cycle %0d, RD in cycle %0d, forced REFsb in cycle %0d", vx_first_act,
             ur_rd[r], vx_ref.size() ? vx_ref[0] : -1);
    vx_bank = -1;
    drain_all();
    ur_watch = 0;
  endtask

  // As urgent_ref_act, but the victim refresh of X is handed over and waits
  // for the read. The maintenance PRE of the forced REFsb closes the pass row
  // before the RD and gives the pass back, so the read opens row A again right
  // after the REFsb instead of waiting for both victim rows.
  task automatic t_urgent_pass_return();
    localparam int X = 6;
    localparam int A = 50;
    logic [`SL_FOLD_W-1:0] r = line_of(X, A, 1);
    // RD after the REFsb: tRFCsb to the ACT, tRCD to the RD, plus the issue
    // pipeline of the row and column picks
    int bound = T_RFCSB + T_RCD + 6;
    longint t_ref = -1, act2 = -1, vr_first = -1;
    rtn_ready_pct = 100;
    ur_watch = 1;
    vx_bank = X;
    vx_agg = A;
    rh_agg_valid[X] <= 1;
    rh_agg_row[X*`SL_ROW_W+:`SL_ROW_W] <= A;
    wait_cycles(2);
    insert(0, 0, r, 0, 0, 1);
    while (!ur_ins.exists(r) || cycle < urgent_at(r) + 1) step();
    fork
      vr_pair(X, A);
    join_none

    // forced REFsb of X's set right behind the pass ACT
    while (vx_first_act < 0) step();
    s_ref_valid <= 1;
    s_ref_cmd   <= `SL_CMD_REF;
    s_ref_ab    <= 0;
    s_ref_rank  <= X >> 5;
    s_ref_ba    <= X & 3;
    s_ref_force <= 1;
    while (!s_ref_done) step();
    s_ref_valid <= 0;
    s_ref_force <= 0;
    wait_rd(r, 600);
    wait fork;

    // the case needs the REFsb between the pass ACT and the RD
    if (vx_ref.size() > 0) t_ref = vx_ref[0];
    foreach (vx_agg_act[k]) if (act2 < 0 && vx_agg_act[k] > t_ref) act2 = vx_agg_act[k];
    foreach (vx_act[k]) if (vr_first < 0 && vx_act[k] > t_ref) vr_first = vx_act[k];
    $display(
        "pass ACT %0d, REFsb %0d, second ACT %0d, RD %0d (%0d after the REFsb, bound %0d), victim ACTs %s",
        vx_first_act, t_ref, act2, ur_rd[r], ur_rd[r] - t_ref, bound, cycle_list(vx_act));
    check(vx_ref.size() == 1 && t_ref > vx_first_act && t_ref < ur_rd[r], $sformatf(
          "forced REFsb in cycle %0d not between the pass ACT in cycle %0d and the RD in cycle %0d",
          t_ref,
          vx_first_act,
          ur_rd[r]
          ));
    check(act2 > t_ref && act2 < ur_rd[r],
          "no ACT of the aggressor row between the REFsb and the RD");
    check(vx_act.size() == 2, $sformatf("%0d victim ACTs of X, two expected", vx_act.size()));
    check(vr_first < 0 || ur_rd[r] < vr_first, $sformatf(
          "victim ACT in cycle %0d ahead of the RD in cycle %0d after the REFsb", vr_first, ur_rd[r]
          ));
    check(
        ur_rd[r] - t_ref <= bound, $sformatf(
        "RD %0d cycles after the REFsb that closed its pass row, bound %0d", ur_rd[r] - t_ref, bound
        ));
    vx_bank = -1;
    drain_all();
    ur_watch = 0;
  endtask

  // A forced REFsb closes its set while other streaming reads to closed banks
  // outside the set turn urgent, each held by an aggressor row until then. Their
  // ACTs go ahead of the set's PREs only while no urgent read waits in the set,
  // because each of them would push the REFsb, and a read behind it, back a
  // cycle. Without the read in the set they still go ahead.
  int unsigned ca_ahead = 0;
  bit ca_watch = 0;

  always @(posedge clk) begin
    if (rst_n && ca_watch && dut.u_pick.moffer_valid_reg &&
        dut.u_pick.moffer_cmd_reg == `SL_CMD_PRE && dut.u_pick.row_go && !dut.u_pick.maint_go)
      ca_ahead++;
  end

  task automatic t_urgent_close_acts(bit in_set);
    localparam int X = 6;
    localparam int A = 40;
    int others[8] = '{0, 33, 1, 35, 3, 36, 4, 37};
    logic [`SL_FOLD_W-1:0] r = line_of(X, A, 2);
    logic [`SL_FOLD_W-1:0] first = line_of(others[0], A, 1);
    logic [`SL_NUM_BANKS-1:0] agg_valid;
    logic [`SL_NUM_BANKS*`SL_ROW_W-1:0] agg_row;
    longint u;
    longint pre_first = -1;
    rtn_ready_pct = 100;
    ur_watch = 1;
    vx_bank = X;
    vx_agg = A;

    // The aggressor rows are set with one assignment of each vector. Verilator keeps only
    // the last of the nonblocking assignments that one loop makes in a time step.
    agg_valid = rh_agg_valid;
    agg_row = rh_agg_row;
    agg_valid[X] = 1;
    agg_row[X*`SL_ROW_W+:`SL_ROW_W] = A;
    foreach (others[k]) begin
      agg_valid[others[k]] = 1;
      agg_row[others[k]*`SL_ROW_W+:`SL_ROW_W] = A;
    end
    rh_agg_valid <= agg_valid;
    rh_agg_row   <= agg_row;

    // the other banks of X's set are left open
    for (int g = 0; g < 8; g++)
      if (g != (X >> 2)) insert(0, 5, line_of((g << 2) | (X & 3), 5, g), 0, 0);
    wait_cycles(40);
    if (in_set) insert(0, 0, r, 0, 0, 1);
    foreach (others[k]) begin
      insert(0, 1 + (k % 3), line_of(others[k], A, 1), 0, 0, 1);
      step();
    end
    u = in_set ? urgent_at(r) : urgent_at(first);
    while (cycle < u - 3) step();
    ca_watch = 1;
    s_ref_valid <= 1;
    s_ref_cmd   <= `SL_CMD_REF;
    s_ref_ab    <= 0;
    s_ref_rank  <= X >> 5;
    s_ref_ba    <= X & 3;
    s_ref_force <= 1;
    while (!s_ref_done) begin
      step();
      if (pre_first < 0 && dut.u_pick.maint_go && m_row_cmd == `SL_CMD_PRE) pre_first = cycle;
    end
    s_ref_valid <= 0;
    s_ref_force <= 0;
    ca_watch = 0;
    foreach (others[k]) wait_rd(line_of(others[k], A, 1), 600);
    if (in_set) begin
      wait_rd(r, 600);
      check(ca_ahead == 0, $sformatf(
            "%0d urgent ACTs went ahead of the PREs of a forced REFsb with an urgent read in its set",
            ca_ahead
            ));
    end else begin
      check(ca_ahead > 0, "no urgent ACT went ahead of the PREs of a forced REFsb of another set");
    end
    $display(
        "forced REFsb of the set of bank %0d, %s urgent read in it: first PRE in cycle %0d, REFsb in cycle %0d, %0d urgent ACTs ahead of its PREs",
        X, in_set ? "with an" : "without", pre_first, vx_ref.size() ? vx_ref[0] : -1, ca_ahead);
    agg_valid = rh_agg_valid;
    foreach (others[k]) agg_valid[others[k]] = 0;
    agg_valid[X] = 0;
    rh_agg_valid <= agg_valid;
    vx_bank = -1;
    drain_all();
    ur_watch = 0;
  endtask

  // The held urgent read of row 47 on a bank whose count has reached RAA_MMT.
  // Its ACTs are held and its RFMsb is forced, but the forced RFMsb shown is
  // that of a lower group. The victim rows of the bank must not go ahead of
  // forced work then, because their ACTs bypass the hold and raise the count.
  int unsigned vh_acts = 0;

  always @(posedge clk) begin
    if (rst_n && vx_bank >= 0 && m_row_valid && m_row_cmd == `SL_CMD_ACT &&
        {m_row_rank, m_row_bg, m_row_ba} == vx_bank && rh_act_hold[vx_bank] &&
        (m_row_row == vx_agg - 1 || m_row_row == vx_agg + 1))
      vh_acts++;
  end

  task automatic t_urgent_vr_raa();
    localparam int X = 5;
    localparam int A = 16;
    logic [`SL_FOLD_W-1:0] r1 = line_of(X, A, 6);
    logic [`SL_FOLD_W-1:0] r2 = line_of(X, A, 7);
    longint rfm_done[$];
    rtn_ready_pct = 100;
    ur_watch = 1;
    rh_agg_valid[X] <= 1;
    rh_agg_row[X*`SL_ROW_W+:`SL_ROW_W] <= A;
    wait_cycles(2);
    // the first urgent read uses the pass, and a read to another row closes it
    insert(0, 0, r1, 0, 0, 1);
    wait_rd(r1, 400);
    insert(0, 5, line_of(X, 30, 1), 0, 0, 0);
    wait_cycles(60);
    vx_bank = X;
    vx_agg  = A;
    insert(0, 1, r2, 0, 0, 1);
    while (!m_vr_prefer[X]) step();
    rh_act_hold[X] <= 1;
    wait_cycles(2);
    fork
      vr_pair(X, A);
      begin
        // forced RFMsb of {rank 0, ba 0} shown first, then that of X's group
        for (int g = 0; g < 2; g++) begin
          s_rfm_valid <= 1;
          s_rfm_rank  <= 0;
          s_rfm_ba    <= g;
          s_rfm_force <= 1;
          do @(posedge clk); while (!s_rfm_done);
          rfm_done.push_back(cycle);
          s_rfm_valid <= 0;
          s_rfm_force <= 0;
          if (g == 1) rh_act_hold[X] <= 0;
          @(posedge clk);
        end
      end
    join
    wait_rd(r2, 800);
    check(vh_acts == 0, $sformatf(
          "%0d victim ACTs of bank %0d while its ACTs were held at RAA_MMT", vh_acts, X));
    $display(
        "held urgent read on a bank at RAA_MMT: victim ACTs in cycles %s, forced RFMsb in cycles %s, %0d victim ACTs under the hold",
        cycle_list(vx_act), cycle_list(rfm_done), vh_acts);
    vx_bank = -1;
    drain_all();
    ur_watch = 0;
  endtask

  // Two more streams keep urgent reads to their own rows of X coming while a
  // read to X's aggressor row is held after the pass. The victim pair of X
  // waits only for the urgent reads that waited when the read was held, so
  // the held read is served long before the streams end.
  longint hs_pick = -1;
  bit hs_watch = 0;

  // The held read's ACT is picked and refused at the aggressor compare
  always @(posedge clk) begin
    if (rst_n && hs_watch && hs_pick < 0 && dut.agg_rq && dut.row_bank == 42) hs_pick = cycle;
  end

  task automatic t_urgent_held_stream();
    localparam int X = 42;
    localparam int A = 16;
    localparam int READS = 64;
    logic [`SL_FOLD_W-1:0] r1 = line_of(X, A, 6);
    logic [`SL_FOLD_W-1:0] r2 = line_of(X, A, 7);
    logic [`SL_FOLD_W-1:0] others[$];
    longint u;
    longint held;
    longint last_marked = -1;
    longint last_other = -1;
    int marked = 0;
    cfg_sched1 = (`SL_SCHED_CFG1_RESET & ~32'hFFF) | 32'd4;
    rtn_ready_pct = 100;
    ur_watch = 1;
    rh_agg_valid[X] <= 1;
    rh_agg_row[X*`SL_ROW_W+:`SL_ROW_W] <= A;
    wait_cycles(2);

    // the first urgent read uses the pass, and a read to another row closes it
    insert(0, 0, r1, 0, 0, 1);
    wait_rd(r1, 400);
    insert(0, 5, line_of(X, 30, 1), 0, 0, 0);
    wait_cycles(60);
    vx_bank = X;
    vx_agg  = A;

    // Ports 2 and 3 read rows 40 and 41 of X by turns, faster than tRC
    // serves them. The pair of X is handed over with the held read's insert.
    for (int i = 0; i < READS; i++) begin
      logic [`SL_FOLD_W-1:0] f = line_of(X, 40 + (i % 2), i / 2);
      if (i == 20) begin
        insert(0, 1, r2, 0, 0, 1);
        hs_watch = 1;
        fork
          vr_pair(X, A);
        join_none
      end
      insert(0, 2 + (i % 2), f, 0, 0, 1);
      others.push_back(f);
      wait_cycles(8);
    end
    wait_rd(r2, 2000);
    wait fork;
    foreach (others[k]) wait_rd(others[k], 4000);
    u = urgent_at(r2);
    held = hs_pick < 0 ? -1 : max2(hs_pick, u);

    // Reads urgent two cycles after the hold may be marked, the later ones not
    foreach (others[k]) begin
      if (held >= 0 && urgent_at(others[k]) <= held + 2 && ur_rd[others[k]] > held) begin
        if (ur_rd[others[k]] > last_marked) last_marked = ur_rd[others[k]];
        marked++;
      end
      if (ur_rd[others[k]] > last_other) last_other = ur_rd[others[k]];
    end
    check(held >= 0, "the read to the aggressor row was never held after the pass");
    check(vx_act.size() == 2, $sformatf(
          "%0d victim ACTs of bank %0d, two expected", vx_act.size(), X));
    if (vx_act.size() == 2 && held >= 0) begin
      check(vx_act[0] <= max2(last_marked, held) + T_RAS + T_RP + 6, $sformatf(
            "first victim ACT in cycle %0d, the reads urgent at the hold in cycle %0d had their last RD in cycle %0d",
            vx_act[0],
            held,
            last_marked
            ));
      check(ur_rd[r2] <= vx_act[1] + T_RC + T_RCD + 6, $sformatf(
            "held read's RD in cycle %0d, second victim ACT in cycle %0d", ur_rd[r2], vx_act[1]));
    end
    check(ur_rd[r2] < last_other, $sformatf(
          "held read's RD in cycle %0d after the last RD of the other streams in cycle %0d",
          ur_rd[r2],
          last_other
          ));
    $display(
        "held read with two other streams on its bank: held in cycle %0d with %0d reads urgent, their last RD %0d, victim ACTs %s, RD %0d cycles after urgency, streams' last RD %0d",
        held, marked, last_marked, cycle_list(vx_act), ur_rd[r2] - u, last_other);
    hs_watch = 0;
    vx_bank  = -1;
    drain_all();
    ur_watch = 0;
  endtask

  // Counterexample of the age-cap check, replayed with every command legal and
  // STREAM_CAP 0. Two streaming reads to row 1 of bank 1 turn urgent while
  // partial writes to both banks wait for their merges. From the third cycle
  // of urgency to the followed read's RD, the write queue may issue nothing
  // outside a drain, and the RD must come within the 10 cycles that the
  // check counted before.
  int unsigned ac_wq_cmds = 0;
  bit ac_watch = 0;
  logic [`SL_FOLD_W-1:0] ac_line;

  always @(posedge clk) begin
    if (rst_n && ac_watch && ur_ins.exists(
            ac_line
        ) && !ur_rd.exists(
            ac_line
        ) && cycle >= urgent_at(
            ac_line
        ) + 2 && !dut.drain_reg) begin
      if (m_col_valid && m_col_tag[`SL_TAG_RMW]) begin
        ac_wq_cmds++;
        $display("cycle %0d: %s of write entry %0d while an urgent read waits", cycle,
                 m_col_cmd == `SL_CMD_WR ? "WR" : "merge RD", m_col_tag[`SL_WQ_IDX_W-1:0]);
      end
      if (m_row_valid && dut.u_pick.row_go && !dut.u_pick.maint_go && dut.u_pick.row_from_wq) begin
        ac_wq_cmds++;
        $display("cycle %0d: %s of a write to bank %0d while an urgent read waits", cycle,
                 m_row_cmd == `SL_CMD_ACT ? "ACT" : "PRE", {m_row_rank, m_row_bg, m_row_ba});
      end
    end
  end

  // An earlier urgent read has used the pass of X's aggressor and the pair of X
  // is still pending when an urgent read to another row of X arrives behind a
  // drain WR, optionally with a forced REFsb of X's set
  task automatic t_urgent_pass_other(bit with_ref);
    localparam int X = 6;
    localparam int A = 16;
    logic [`SL_FOLD_W-1:0] p = line_of(X, A, 3);
    logic [`SL_FOLD_W-1:0] r = line_of(X, 50, 1);
    int bound = 1 + T_WR + T_RP + T_RC + (2 * 7 + 2) + T_RFCSB + 2 + (T_FAW - 3 * T_RRD_S) + T_RCD +
                (3 * T_RTR - 1 + 2);
    longint u;
    cfg_sched0 = 32'h0020_0008;
    cfg_sched2 = 32'h0000_0FFF;
    rtn_ready_pct = 100;
    ur_watch = 1;
    rh_agg_valid[X] <= 1;
    rh_agg_row[X*`SL_ROW_W+:`SL_ROW_W] <= A;
    wait_cycles(2);
    insert(0, 0, p, 0, 0, 1);
    wait_rd(p, 400);
    $display("pass user RD in cycle %0d, agg_passed[X]=%0d", ur_rd[p], dut.agg_passed_reg[X]);
    vx_bank = X;
    vx_agg  = A;
    for (int g = 0; g < 8; g++)
      if (g != (X >> 2)) insert(0, 5, line_of((g << 2) | (X & 3), 5, g), 0, 0);
    wait_cycles(40);
    for (int i = 0; i < 24; i++)
      insert(1, 4, line_of((i % 2) ? X : (i % 8) << 2, 60 + i, i), FULL, rand_line());
    while (n_wr_cmd < 4) step();
    insert(0, 0, r, 0, 0, 1);
    while (!ur_ins.exists(r) || cycle < urgent_at(r) - 2) step();
    fork
      vr_pair(X, A);
      if (with_ref) begin
        repeat (6) @(posedge clk);
        s_ref_valid <= 1;
        s_ref_cmd   <= `SL_CMD_REF;
        s_ref_ab    <= 0;
        s_ref_rank  <= X >> 5;
        s_ref_ba    <= X & 3;
        s_ref_force <= 1;
        do @(posedge clk); while (!s_ref_done);
        s_ref_valid <= 0;
        s_ref_force <= 0;
      end
    join_none
    wait_rd(r);
    u = urgent_at(r);
    wait fork;
    $display("urgency %0d, RD %0d cycles after urgency, victim ACTs %s, REFsb %s, table bound %0d",
             u, ur_rd[r] - u, cycle_list(vx_act), cycle_list(vx_ref), bound);
    foreach (vx_act[k])
      check(!(vx_act[k] > u + 2 && vx_act[k] < ur_rd[r]) || k == 0, $sformatf(
            "second victim ACT in cycle %0d after urgency %0d and before the RD in cycle %0d",
            vx_act[k],
            u,
            ur_rd[r]
            ));
    check(ur_rd[r] - u <= bound, $sformatf(
          "RD %0d cycles after urgency, bound %0d", ur_rd[r] - u, bound));
    vx_bank = -1;
    drain_all();
    ur_watch = 0;
  endtask

  task automatic t_agecap_trace();
    logic [`SL_FOLD_W-1:0] r1 = line_of(1, 1, 1);
    int counted;
    free_timing = 1;
    cfg_sched1 = `SL_SCHED_CFG1_RESET & ~32'hFFF;
    rtn_ready_pct = 100;
    ur_watch = 1;
    ac_line = r1;
    ac_watch = 1;
    wait_cycles(4);
    insert(1, 4, line_of(0, 1, 1), FULL, rand_line());
    insert(1, 4, line_of(1, 0, 0), 64'ha2a1_2280_2248_c208, rand_line());
    insert(0, 0, line_of(1, 1, 0), 0, 0, 1);
    insert(0, 1, r1, 0, 0, 1);
    step();
    insert(1, 4, line_of(0, 0, 1), 64'h4000_0000_0000_0000, rand_line());
    insert(1, 4, line_of(0, 1, 1), FULL, rand_line());
    step();
    insert(1, 4, line_of(0, 0, 1), 64'hbfff_ffff_ffff_ffff, rand_line());
    step();
    insert(1, 4, line_of(0, 0, 0), 64'h352e_efe9_feda_bbff, rand_line());
    insert(0, 5, line_of(1, 1, 1), 0, 0, 0);
    step();
    insert(0, 5, line_of(0, 0, 0), 0, 0, 0);
    insert(0, 2, line_of(0, 1, 0), 0, 0, 1);
    wait_rd(r1, 200);
    // cycles counted as the check counts them, from the first cycle of urgency
    counted = ur_rd[r1] - ur_ins[r1] - 2;
    check(ac_wq_cmds == 0, $sformatf(
          "%0d write-queue commands while the urgent read waited", ac_wq_cmds));
    check(counted <= 10, $sformatf("urgent read counted %0d cycles to its RD, bound 10", counted));
    $display(
        "age-cap counterexample: followed read RD after %0d counted cycles, %0d write-queue commands in front",
        counted, ac_wq_cmds);
    ac_watch = 0;
    drain_all();
    ur_watch = 0;
  endtask

  // ------------------------------------------------------------------
  // Main
  // ------------------------------------------------------------------
  // Copy reads to lines no write touches: every copy write is placed at the
  // decode, and reads of the destinations return the source data
  task automatic t_copy_dec();
    for (int i = 0; i < 24; i++) copy_insert(i % 4, line_of(i % 8, 5, i), dst_of(i));
    copy_wait_all();
    check(n_copy_src_rd == 24, $sformatf("%0d source RDs for 24 copies", n_copy_src_rd));
    read_back(24);
    drain_all();
    check(n_copy_done == n_copy, "copy writes placed");
  endtask

  // A write queued to the source line supplies the copy read's data by a
  // forward, full or partial, and the copy write is placed there
  task automatic t_copy_fwd(bit partial);
    logic [`SL_FOLD_W-1:0] f;
    // Writes stay queued below the high watermark while reads are pending
    cfg_sched0 = 32'h0004_0818;
    for (int i = 0; i < 8; i++) insert(0, i % 4, line_of(40 + i, 9, i), 0, 0);
    for (int i = 0; i < 4; i++) begin
      f = line_of(8 + i, 6, 10 + i);
      insert(1, 4, f, partial ? LOW8 : FULL, rand_line());
      copy_insert(i, f, dst_of(i));
    end
    copy_wait_all();
    check(n_copy_src_rd == 0, "copy read of a queued write's line went to the DRAM");
    read_back(4);
    drain_all();
    check(n_copy_done == 4, "copy writes placed");
  endtask

  // A partial write whose merge read fails is poisoned, and a copy read
  // forwards from it. The copy write carries the entry's byte mask, so a host
  // partial write of the other bytes that coalesces into it completes the line
  // and clears the poison: the destination then reads back OKAY with the
  // copied bytes and the host's bytes.
  int unsigned n_dst_coalesce = 0;
  logic [`SL_FOLD_W-1:0] coalesce_watch = '1;

  task automatic t_copy_fwd_poison();
    logic [`SL_FOLD_W-1:0] f = line_of(8, 6, 10);
    logic [`SL_FOLD_W-1:0] d = dst_of(0);
    cfg_sched0 = 32'h0004_0818;
    ue_rmw_line = f;
    coalesce_watch = d;
    for (int i = 0; i < 8; i++) insert(0, i % 4, line_of(40 + i, 9, i), 0, 0);
    insert(1, 4, f, LOW8, rand_line());
    copy_insert(0, f, d);
    copy_wait_all();
    check(n_copy_src_rd == 0, "copy read of a queued write's line went to the DRAM");
    check(copy_exp_bad[0], "copied entry not poisoned by its merge read");
    insert(1, 5, d, ~LOW8, rand_line());
    wait_cycles(2);
    check(n_dst_coalesce == 1, "host write did not coalesce into the copy write");
    // The copied bytes and the host's bytes cover the line
    ref_bad[d] = 0;
    read_back(1);
    drain_all();
    check(!dram_poison[d], "destination written as poison after its line was completed");
    read_back(1);
    drain_all();
    check(n_slverr == 0, $sformatf("%0d SLVERR on the completed destination", n_slverr));
  endtask

  // Twenty-eight host writes and four reserved copy writes fill the write
  // queue; a scrub write-back meanwhile is dropped rather than take a
  // reserved entry
  int max_wq_occ = 0;

  always @(posedge clk) if (wq_occ > max_wq_occ) max_wq_occ = wq_occ;

  task automatic t_copy_full();
    cfg_sched0 = 32'h0004_2020;
    ce_scrub_line = line_of(30, 2, 2);
    lat_min = 30;
    for (int i = 0; i < 4; i++) copy_insert(i, line_of(24 + i, 3, i), dst_of(i));
    insert(0, `SL_REQ_SCRUB, ce_scrub_line, 0, 0);
    for (int i = 0; i < 28; i++) begin
      insert(0, i % 4, line_of(32 + i, 9 + i % 3, i), 0, 0);
      insert(1, 4, line_of(16 + i % 8, 7, i), FULL, rand_line());
    end
    copy_wait_all();
    read_back(4);
    drain_all();
    check(n_copy_done == 4, "copy writes placed");
    check(max_wq_occ == 32, $sformatf(
          "write queue with its reserved entries reached %0d of 32", max_wq_occ));
  endtask

  // A copy read inserted behind a scrub read of its source line drops the
  // scrub's write-back; a scrub of another line still writes back
  task automatic t_copy_scrub();
    logic [`SL_FOLD_W-1:0] f = line_of(14, 2, 9);
    logic [`SL_FOLD_W-1:0] g = line_of(15, 2, 9);
    ce_scrub_set[f] = 1;
    ce_scrub_set[g] = 1;
    insert(0, `SL_REQ_SCRUB, f, 0, 0);
    copy_insert(0, f, dst_of(0));
    insert(0, `SL_REQ_SCRUB, g, 0, 0);
    copy_wait_all();
    drain_all();
    check(n_swb_drop == 1, $sformatf("%0d write-backs dropped, 1 expected", n_swb_drop));
    check(n_wb_alloc == 1, $sformatf("%0d write-backs placed, 1 expected", n_wb_alloc));
    read_back(1);
    drain_all();
  endtask

  // An uncorrectable copy read is retried once; if the retry fails too, the
  // destination is written as poison and reads of it answer SLVERR
  task automatic t_copy_poison();
    logic [`SL_FOLD_W-1:0] bad = line_of(11, 4, 4);
    logic [`SL_FOLD_W-1:0] once = line_of(12, 4, 4);
    ue_always_line = bad;
    ue_once_line   = once;
    copy_insert(0, bad, dst_of(0));
    copy_insert(1, once, dst_of(1));
    copy_wait_all();
    check(n_bad == 3, $sformatf("%0d bad decodes, 3 expected", n_bad));
    check(n_copy_src_rd == 4, "each copy read and its retry reach the DRAM");
    read_back(2);
    drain_all();
    check(dram_poison.exists(dst_of(0)) && dram_poison[dst_of(0)], "destination not poisoned");
    check(!dram_poison[dst_of(1)], "retried copy written as poison");
    check(n_slverr == 1, $sformatf("%0d SLVERR, 1 expected", n_slverr));
  endtask

  // Copy reads among random traffic with partial writes and forwards to their
  // sources, so forwards meet decodes
  int unsigned n_copy_delayed = 0;

  always @(posedge clk) if (rst_n && dut.cfwd_valid_reg) n_copy_delayed++;

  task automatic t_copy_random(int n);
    int cur_row[64];
    int copies = 0;
    for (int b = 0; b < 64; b++) cur_row[b] = $urandom_range(0, 7);
    for (int i = 0; i < n; i++) begin
      int bank = $urandom_range(0, 31);
      int port;
      bit wr;
      logic [`SL_MASK_W-1:0] mask = FULL;
      logic [`SL_FOLD_W-1:0] f;
      if ($urandom_range(0, 99) < 30) cur_row[bank] = $urandom_range(0, 7);
      f = line_of(bank, cur_row[bank], $urandom_range(0, 15));
      if ($urandom_range(0, 7) == 0) begin
        copy_insert(copies % 4, f, dst_of(copies));
        copies++;
        continue;
      end
      wr   = $urandom_range(0, 99) < 40;
      port = wr ? 4 + $urandom_range(0, 1) : $urandom_range(0, 5);
      if (wr && $urandom_range(0, 2) == 0) mask = {$urandom(), $urandom()};
      if (mask == 0) mask = LOW8;
      insert(wr, port, f, mask, rand_line(), port < 4);
      if ($urandom_range(0, 3) == 0) step();
    end
    copy_wait_all();
    read_back(copies);
    drain_all(50000);
    check(n_copy_done == copies, "copy writes placed");
    $display("copies %0d, delayed copy writes %0d", n_copy_done, n_copy_delayed);
  endtask

  // ------------------------------------------------------------------
  // Repair sequence: the driver stands in for the sequencer. Traffic runs on
  // both ranks; rank 0 is held, drained, quiet, gets an MRW, an ACT and a PRE
  // and is released.
  // ------------------------------------------------------------------
  bit ppr_seen_quiet = 0;
  int unsigned n_rank1_quiet = 0, n_rank1_held = 0, n_steps_done = 0;
  int unsigned rank1_read_wait = 0, rank1_read_wait_worst = 0;

  // Rank 1 keeps going while rank 0 is held, but it may rest for the short sequence: the held
  // reads of rank 0 are urgent, so the write queue issues only in a drain of a starved write, a
  // best-effort read may wait up to its age cap, and the random stream stalls on a full write
  // queue. A streaming read of rank 1 must still be served.
  //
  // The tRFC1 of a REFab of rank 1 is not counted, as in the scheduler checker's urgent bound,
  // because no command can reach the rank then. A REFab issued just before a streaming read
  // arrives would otherwise count up to 117 cycles of it.
  longint rank1_refresh_end = 0;
  int unsigned rank1_refresh_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && m_row_valid && m_row_rank == 1 && m_row_cmd == `SL_CMD_REF && m_row_ab)
      rank1_refresh_end <= cycle + T_RFC1;
    if (rst_n && s_ppr_hold) begin
      bit rank1_command, rank1_read;
      rank1_command = (m_row_valid && m_row_rank == 1) || (m_col_valid && m_col_rank == 1);
      rank1_read = 0;
      for (int p = 0; p < 4; p++)
      for (int q = 0; q < 64; q++)
      if (slot_busy[p][q] && exp_fold[p][q][`SL_FOLD_RANK] == 1) rank1_read = 1;
      if (rank1_command) n_rank1_held++;
      if (rank1_read && !rank1_command && cycle < rank1_refresh_end) rank1_refresh_cycles++;
      else rank1_read_wait = (rank1_read && !rank1_command) ? rank1_read_wait + 1 : 0;
      if (rank1_read_wait > rank1_read_wait_worst) rank1_read_wait_worst = rank1_read_wait;
    end
    if (rst_n && !s_ppr_hold)
      check(m_ref_hold == 0 || m_ppr_quiet, "refresh hold without a repair hold");
    if (rst_n && m_ppr_quiet) begin
      ppr_seen_quiet = 1;
      check(m_ref_hold == 2'b01, "quiet rank 0 without its refresh hold");
      if (m_row_valid && m_row_rank == 1) n_rank1_quiet++;
      if (m_col_valid && m_col_rank == 1) n_rank1_quiet++;
      check(!(m_col_valid && m_col_rank == 0), "column command to the quiet rank");
      check(!(m_row_valid && m_row_rank == 0) || m_ppr_cmd_done,
            "row command to the quiet rank outside the sequence");
      for (int p = 0; p < 6; p++)
      for (int q = 0; q < 64; q++)
      check(!(ppr_old_read[p][q] && slot_busy[p][q]),
            "read queued to the held rank before the hold still waiting when quiet");
    end
  end

  task automatic ppr_step(logic [`SL_DFI_CMD_W-1:0] cmd, int bg, int ba, int row, int payload,
                          int wait_after);
    int n = 0;
    s_ppr_cmd_valid <= 1;
    s_ppr_cmd       <= cmd;
    s_ppr_bg        <= bg;
    s_ppr_ba        <= ba;
    s_ppr_row       <= row;
    s_ppr_payload   <= payload;
    do begin
      @(posedge clk);
      n++;
    end while (!m_ppr_cmd_done && n < 2000);
    check(m_ppr_cmd_done, "step command not taken");
    check(m_row_valid && m_row_cmd == cmd && m_row_rank == 0, "step command on the row output");
    if (cmd != `SL_CMD_MRW) begin
      check(m_row_bg == bg && m_row_ba == ba, "step bank");
    end
    if (cmd == `SL_CMD_ACT) check(m_row_row == row, "step row");
    check(m_row_payload == ((cmd == `SL_CMD_MRW) ? payload : 0), "step payload");
    n_steps_done++;
    s_ppr_cmd_valid <= 0;
    repeat (wait_after) @(posedge clk);
  endtask

  task automatic ppr_driver();
    int n = 0;
    repeat (400) @(posedge clk);
    for (int p = 0; p < 6; p++)
      for (int q = 0; q < 64; q++)
        ppr_old_read[p][q] = slot_busy[p][q] && exp_fold[p][q][`SL_FOLD_RANK] == 0;
    s_ppr_rank <= 0;
    s_ppr_hold <= 1;
    do begin
      @(posedge clk);
      n++;
    end while (!m_ppr_quiet && n < 20000);
    check(m_ppr_quiet, "rank not quiet");
    ppr_step(`SL_CMD_MRW, 0, 0, 0, 16'hA5C3, 8);
    ppr_step(`SL_CMD_ACT, 2, 1, 18'h155, 0, 30);
    ppr_step(`SL_CMD_PRE, 2, 1, 0, 0, 6);
    ppr_step(`SL_CMD_MRW, 0, 0, 0, 16'h0001, 4);
    repeat (20) @(posedge clk);
    check(m_ppr_quiet, "quiet dropped before the hold");
    s_ppr_hold <= 0;
    @(posedge clk);
    @(posedge clk);
    check(!m_ppr_quiet, "quiet after the hold");
  endtask

  task automatic t_ppr();
    fork
      t_random(2500, 30, 40, 0);
      ppr_driver();
      maint_driver(12);
    join
    check(ppr_seen_quiet && n_steps_done == 4, "sequence not run");
    check(n_rank1_held > 0, "the other rank stopped while rank 0 was held");
    check(rank1_read_wait_worst < 100, $sformatf(
          "a streaming read of rank 1 waited %0d cycles with no rank 1 command while rank 0 was held",
          rank1_read_wait_worst
          ));
    check(n_maint_done == n_maint_req, "maintenance requests not completed");
    $display("commands to rank 1 while rank 0 was held: %0d, quiet: %0d", n_rank1_held,
             n_rank1_quiet);
    $display("longest wait of a streaming read of rank 1 with no rank 1 command: %0d cycles",
             rank1_read_wait_worst);
    $display("cycles a streaming read of rank 1 waited in the tRFC1 of a rank 1 REFab: %0d",
             rank1_refresh_cycles);
  endtask

  // A hold of a rank in self-refresh waits for its SRX, which the hold lets
  // through, and the rank gets quiet only after it
  task automatic t_ppr_sr();
    int n;
    sr_watch = 1;
    sr_ref(`SL_CMD_SRE, 0, n);
    check(n < 2000, "SRE of rank 0 not issued");
    s_ppr_rank <= 0;
    s_ppr_hold <= 1;
    wait_cycles(300);
    check(!m_ppr_quiet, "rank in self-refresh called quiet");
    sr_ref(`SL_CMD_SRX, 0, n);
    check(n < 200, "SRX of the held rank not issued");
    n = 0;
    while (!m_ppr_quiet && n < 2000) begin
      step();
      n++;
    end
    check(m_ppr_quiet, "rank not quiet after its SRX");
    ppr_step(`SL_CMD_MRW, 0, 0, 0, 16'h1234, 4);
    s_ppr_hold <= 0;
    wait_cycles(4);
    for (int i = 0; i < 8; i++) insert(0, i % 4, line_of(i, 3, i), 0, 0);
    drain_all();
    sr_watch = 0;
    check(sr_bad == 0, $sformatf("%0d commands to a rank in self-refresh", sr_bad));
  endtask

  // A hold whose drain waits for a forced REFsb of the held rank after the
  // queued requests have left. Requests of the rank inserted after the
  // snapshot are not waited for, and their banks must stay blocked from the
  // leaving of the queued ones to the release. Port 4 carries only the queued
  // write until then, so its free marks the write's leaving.
  localparam int LATE_BA = 1;

  bit late_watch = 0;
  longint late_released = -1;
  longint late_window_start = -1;
  int unsigned late_drain_wait = 0;
  int unsigned late_bad = 0;
  int unsigned late_old_cols = 0;
  logic [`SL_FOLD_W-1:0] late_old[$];

  wire late_unrecorded =
      |(dut.rq_valid_vec & ~dut.rq_gone_vec & dut.rq_rank_vec & ~dut.ppr_rq_wait_reg) |
      |((dut.wq_merged_vec | dut.wq_unmerged_vec) & dut.wq_rank_vec & ~dut.ppr_wq_wait_reg);

  always @(posedge clk) begin
    if (rst_n && late_watch) begin
      // A read leaves at its RD, the write at its free after the data
      if (late_window_start < 0) begin
        if (m_col_valid && m_col_rank == 0 && m_col_cmd == `SL_CMD_RD)
          foreach (late_old[i]) if (m_col_fold == late_old[i]) late_old_cols++;
        if (m_wq_free_valid && m_wq_free_port == 4) late_old_cols++;
        if (late_old_cols == late_old.size()) late_window_start = cycle;
      end

      // Held rank blocked until the release
      if (late_window_start >= 0 && cycle > late_window_start && late_released < 0) begin
        if (m_col_valid && m_col_rank == 0) begin
          late_bad++;
          fail($sformatf(
               "column command %0d to held rank 0 after its queued requests left", m_col_cmd));
        end
        if (m_row_valid && m_row_rank == 0 && m_row_cmd == `SL_CMD_ACT && !m_ppr_cmd_done) begin
          late_bad++;
          fail("ACT to held rank 0 after its queued requests left");
        end
      end

      if (dut.ppr_state_reg == 3'd2 && ~|dut.ppr_rq_wait_reg && ~|dut.ppr_wq_wait_reg &&
          late_unrecorded)
        late_drain_wait++;
    end
  end

  task automatic t_ppr_late();
    logic [`SL_FOLD_W-1:0] late_lines[$];
    int n, late_bank, recorded;
    int row = $urandom_range(16, 31);
    late_watch = 1;

    // Queued before the hold, the write last to its bank address
    late_old.push_back(line_of(5, row, 1));
    late_old.push_back(line_of(2, row, 2));
    late_old.push_back(line_of(9 + 4 * $urandom_range(0, 1), row, 3));
    late_old.push_back(line_of(1, row, 0));
    insert(0, 0, late_old[0], 0, 0);
    insert(0, 1, late_old[1], 0, 0);
    insert(0, 2, late_old[2], 0, 0);
    insert(1, 4, late_old[3], FULL, rand_line());
    s_ppr_rank <= 0;
    s_ppr_hold <= 1;
    step();
    n = 0;
    while (dut.ppr_state_reg != 3'd2 && n < 10) begin
      step();
      n++;
    end
    recorded = $countones(dut.ppr_rq_wait_reg) + $countones(dut.ppr_wq_wait_reg);
    check(recorded == late_old.size(), $sformatf(
          "%0d of %0d requests recorded at the hold", recorded, late_old.size()));

    // Forced REFsb from the recorded write on
    n = 0;
    while (!(m_col_valid && m_col_cmd == `SL_CMD_WR && m_col_fold == late_old[3]) && n < 2000) begin
      step();
      n++;
    end
    check(n < 2000, "recorded write not issued");
    s_ref_valid <= 1;
    s_ref_cmd   <= `SL_CMD_REF;
    s_ref_ab    <= 0;
    s_ref_rank  <= 0;
    s_ref_ba    <= LATE_BA;
    s_ref_force <= 1;

    // New requests of the held rank once the recorded ones are gone, to rows
    // that need an ACT, away from the refreshed bank address
    n = 0;
    while (late_window_start < 0 && n < 2000) begin
      @(posedge clk);
      n++;
    end
    check(late_window_start >= 0, "recorded requests did not leave");
    for (int i = 0; i < 3 + $urandom_range(0, 2); i++) begin
      late_bank = 4 * $urandom_range(0, 7) + (($urandom_range(0, 1) == 0) ? 0 : 2 + (i % 2));
      late_lines.push_back(line_of(late_bank, 18'h200 + $urandom_range(0, 255), i));
    end
    foreach (late_lines[i]) begin
      if (i % 2) insert(1, 3, late_lines[i], FULL, rand_line());
      else insert(0, i % 4, late_lines[i], 0, 0);
    end
    insert(0, 5, late_lines[1], 0, 0);
    insert(1, 4, late_lines[0], FULL, rand_line());
    insert(0, 1, late_lines[0], 0, 0);
    step();

    n = 0;
    while (!s_ref_done && n < 2000) begin
      @(posedge clk);
      n++;
    end
    check(s_ref_done, "forced REFsb of the held rank not issued");
    s_ref_valid <= 0;
    s_ref_force <= 0;

    // Closing and a short sequence
    n = 0;
    do begin
      @(posedge clk);
      n++;
    end while (!m_ppr_quiet && n < 2000);
    check(m_ppr_quiet, "rank not quiet");
    ppr_step(`SL_CMD_MRW, 0, 0, 0, 16'h5A3C, 8);
    ppr_step(`SL_CMD_ACT, 1, 2, 18'h2AA, 0, 30);
    ppr_step(`SL_CMD_PRE, 1, 2, 0, 0, 6);
    s_ppr_hold <= 0;
    late_released = cycle;
    drain_all();

    // Read back what the late writes left
    foreach (late_lines[i]) insert(0, i % 4, late_lines[i], 0, 0);
    drain_all();
    late_watch = 0;
    check(late_drain_wait > 0,
          "drain never waited with the recorded requests gone and a new one queued");
    check(late_bad == 0, $sformatf("%0d commands to the held rank while blocked", late_bad));
    check(n_steps_done == 3, "sequence not run");
    $display("late requests %0d, drain wait with the recorded requests gone: %0d cycles",
             late_lines.size() + 3, late_drain_wait);
  endtask


  // ------------------------------------------------------------------
  // Open rows kept for waiting hits, and rank switches
  // ------------------------------------------------------------------
  // Two requests past their caps to two rows of bank X, the younger one
  // needing a PRE as soon as the older one's ACT has issued. With tRAS below
  // tRCD that PRE is legal before the older one's column command, so each
  // would close the other's row for good if nothing kept the hit open. Kinds:
  // 0 two urgent streaming reads, 1 two best-effort reads past BE_CAP, 2 two
  // writes past WR_CAP in a drain, 3 a drain write and a younger best-effort
  // read past BE_CAP, 4 the same with the read older. Of a read and a write
  // the younger yields, so the older issues its column command first.
  longint kr_act[$];
  longint kr_pre[$];
  int kr_bank = -1;

  always @(posedge clk) begin
    if (rst_n && kr_bank >= 0 && m_row_valid && {m_row_rank, m_row_bg, m_row_ba} == kr_bank) begin
      if (m_row_cmd == `SL_CMD_ACT) kr_act.push_back(cycle);
      if (m_row_cmd == `SL_CMD_PRE) kr_pre.push_back(cycle);
    end
  end

  task automatic t_two_rows(int kind, int ras);
    localparam int X = 8;
    logic [`SL_FOLD_W-1:0] older = line_of(X, 0, 0);
    logic [`SL_FOLD_W-1:0] younger = line_of(X, 1, 0);
    int n = 0;
    t_ras = ras;
    rtn_ready_pct = 100;
    ur_watch = 1;
    kr_bank = X;
    case (kind)
      0: cfg_sched1 = 32'h0190_0000;
      1: cfg_sched1 = 32'h0001_0FFF;
      default: begin
        cfg_sched1 = 32'h0001_0FFF;
        cfg_sched2 = 32'h0000_0001;
      end
    endcase
    case (kind)
      0, 1: begin
        insert(0, 0, older, 0, 0, kind == 0);
        insert(0, 1, younger, 0, 0, kind == 0);
      end
      2: begin
        insert(1, 4, older, FULL, rand_line());
        insert(1, 5, younger, FULL, rand_line());
      end
      3: begin
        insert(1, 4, younger, FULL, rand_line());
        insert(0, 0, older, 0, 0, 0);
      end
      default: begin
        insert(0, 0, older, 0, 0, 0);
        insert(1, 4, younger, FULL, rand_line());
      end
    endcase
    step();
    while (n < 600 && !(idle && rd_q.size() == 0 && wd_q.size() == 0)) begin
      step();
      n++;
    end
    check(idle, $sformatf(
          "two rows of one bank not served in %0d cycles (ACTs %s, PREs %s)",
          n,
          cycle_list(
              kr_act
          ),
          cycle_list(
              kr_pre
          )
          ));
    check(kr_act.size() == 2, $sformatf(
          "%0d ACTs to bank %0d for two rows (cycles %s)", kr_act.size(), X, cycle_list(kr_act)));
    if (kind < 2)
      check(ur_rd.exists(older) && ur_rd.exists(younger) && ur_rd[older] < ur_rd[younger],
            "the older read did not issue its RD first");
    if (kind >= 3)
      check(ur_rd.exists(older
            ) && ur_wr_cycles.size() == 1 && ((kind == 3) == (ur_wr_cycles[0] < ur_rd[older])),
            $sformatf(
            "the younger of a read and a write went first (RD %0d, WR %0d)",
            ur_rd.exists(
                older
            ) ? ur_rd[older] : -1,
            ur_wr_cycles.size() > 0 ? ur_wr_cycles[0] : -1
            ));
    $display("two rows of bank %0d, kind %0d, tRAS %0d: ACTs %s, PREs %s", X, kind, ras,
             cycle_list(kr_act), cycle_list(kr_pre));
    kr_bank = -1;
    t_ras   = T_RAS;
    drain_all();
    ur_watch = 0;
  endtask

  // Best-effort reads (or scrub reads) stream through rank 0, one RD every
  // tCCD_S, while a streaming read to rank 1 hits its open row. From the third
  // cycle of its urgency, and from the cycle its RD is legal but for the rank
  // switch, at most one column command of another request may go before it.
  longint rk_col[$];
  int rk_rank = -1;

  always @(posedge clk) begin
    if (rst_n && rk_rank >= 0 && m_col_valid && m_col_rank != rk_rank) rk_col.push_back(cycle);
  end

  task automatic t_urgent_rank(bit scrub);
    localparam int X = 37;
    logic [`SL_FOLD_W-1:0] r = line_of(X, 7, 9);
    longint legal;
    int n_low = 0, in_window = 0;
    rtn_ready_pct = 100;
    ur_watch = 1;
    kr_bank = X;
    rk_rank = X >> 5;
    for (int i = 0; i < 1200; i++) begin
      if (i == 300) begin
        insert(0, 0, r, 0, 0, 1);
      end else if (rq_occ < 40) begin
        insert(0, scrub ? `SL_REQ_SCRUB : 4 + (n_low % 2), line_of(
               (n_low % 8) << 2, 3 + n_low / 1024, (n_low / 8) % 128), 0, 0, 0);
        n_low++;
      end else begin
        step();
      end
    end
    wait_rd(r);
    check(kr_act.size() == 1, "streaming read to rank 1 not opened once");
    legal = urgent_at(r) + 2;
    if (kr_act.size() > 0 && kr_act[0] + T_RCD > legal) legal = kr_act[0] + T_RCD;
    foreach (rk_col[k]) if (rk_col[k] >= legal && rk_col[k] < ur_rd[r]) in_window++;
    check(in_window <= 1, $sformatf(
          "%0d column commands to the other rank after the urgent RD was legal but for the rank switch",
          in_window
          ));
    check(ur_rd[r] - urgent_at(r) <= 2 + 2 * T_RTR, $sformatf(
          "urgent read on the other rank issued its RD %0d cycles after urgency",
          ur_rd[r] - urgent_at(
              r
          )
          ));
    $display(
        "%s stream on rank 0: urgent rank-1 RD %0d cycles after urgency, %0d other-rank commands in the window",
        scrub ? "scrub" : "best-effort", ur_rd[r] - urgent_at(r), in_window);
    kr_bank = -1;
    rk_rank = -1;
    drain_all(50000);
    ur_watch = 0;
  endtask

  // Best-effort streams and streaming reads on both ranks, with writes. An
  // urgent read on each rank holds the other rank's reads at once, and every
  // request must still be served.
  task automatic t_urgent_rank_both();
    int worst = 0;
    logic [`SL_FOLD_W-1:0] st[$];
    rtn_ready_pct = 100;
    ur_watch = 1;
    // streaming reads to rows 4 to 7, each line once, writes to rows 8 to 11
    for (int i = 0; i < 4000; i++) begin
      if (i % 37 == 0) begin
        logic [`SL_FOLD_W-1:0] f;
        do
        f = line_of($urandom_range(0, 63), $urandom_range(4, 7), $urandom_range(0, 127));
        while (ur_ins.exists(
            f
        ));
        insert(0, i % 4, f, 0, 0, 1);
        st.push_back(f);
      end else if (i % 11 == 0) begin
        insert(1, 4, line_of($urandom_range(0, 63), $urandom_range(8, 11), $urandom_range(0, 127)),
               FULL, rand_line());
      end else if (rq_occ < 48) begin
        insert(0, 5, line_of(((i % 2) << 5) | ((i / 2) % 8) << 2, 3, (i / 16) % 128), 0, 0, 0);
      end else begin
        step();
      end
    end
    drain_all(50000);
    foreach (st[k])
      if (ur_rd.exists(st[k]) && ur_rd[st[k]] - urgent_at(st[k]) > worst)
        worst = ur_rd[st[k]] - urgent_at(st[k]);
    check(worst <= 135, $sformatf("streaming read issued its RD %0d cycles after urgency", worst));
    $display(
        "urgent reads on both ranks: worst RD %0d cycles after urgency over %0d streaming reads",
        worst, st.size());
    ur_watch = 0;
  endtask

  // ------------------------------------------------------------------
  // Urgent streams against an older read
  // ------------------------------------------------------------------
  // Insert cycle of every read entry, for the age of an issued RD
  longint entry_ins[64];

  always @(posedge clk) begin
    if (rst_n && s_ins_valid && !s_ins_write && dut.u_rq.ins_take)
      entry_ins[dut.rq_free_idx] = cycle;
  end

  // RDs of reads younger than the watched line w, to bank ys_bank, or to
  // rank ys_rank when ys_bank is negative
  longint ys_rd[$];
  longint ys_older_last = -1;
  logic [`SL_FOLD_W-1:0] ys_line;
  int ys_bank = -1;
  int ys_rank = -1;

  always @(posedge clk) begin
    if (rst_n && (ys_bank >= 0 || ys_rank >= 0) && ur_ins.exists(
            ys_line
        ) && !ur_rd.exists(
            ys_line
        ) && m_col_valid && m_col_cmd == `SL_CMD_RD && !m_col_tag[`SL_TAG_RMW] &&
            m_col_fold != ys_line) begin
      if (entry_ins[m_col_tag[`SL_RQ_IDX_W-1:0]] < ur_ins[ys_line]) ys_older_last = cycle;
      else if (ys_bank >= 0 ? {m_col_rank, m_col_bg, m_col_ba} == ys_bank : m_col_rank == ys_rank)
        ys_rd.push_back(cycle);
    end
  end

  // Ports 0 and 2 keep streaming reads to row 5 of bank 8 (rank 0) queued, so
  // that they turn urgent while they hit the open row, one RD every tCCD_L.
  // Another streaming read, to row 9 of bank 8 (same_bank) or of bank 52 on
  // rank 1, is inserted among them. Once it is urgent, the younger reads give
  // it its PRE or its rank switch, and it issues its RD soon after the last
  // older read. At tCCD_L 6 the PRE would be legal between two RDs, so the
  // older reads' hits must keep it off.
  task automatic t_urgent_stream(bit same_bank, int ccd_l = 2);
    localparam int X = 8;
    int other = same_bank ? X : 52;
    logic [`SL_FOLD_W-1:0] r = line_of(other, 9, 5);
    longint start, act_at = -1, bound;
    int n = 0, late = 0;
    t_ccd_l = ccd_l;
    rtn_ready_pct = 100;
    ur_watch = 1;
    kr_bank = other;
    ys_line = r;
    if (same_bank) ys_bank = X;
    else ys_rank = 0;
    for (int i = 0; i < 1500; i++) begin
      if (i == 300) begin
        insert(0, 1, r, 0, 0, 1);
      end else if (rq_occ < 32) begin
        insert(0, (n % 2) ? 2 : 0, line_of(X, 5, (n % 2) ? 64 + (n / 2) % 64 : (n / 2) % 64), 0, 0,
               1);
        n++;
      end else begin
        step();
      end
    end
    wait_rd(r);
    foreach (kr_act[k]) if (kr_act[k] > ur_ins[r] && act_at < 0) act_at = kr_act[k];
    start = urgent_at(r) + 1;
    if (!same_bank && act_at >= 0 && act_at + T_RCD - T_RTR + 1 > start)
      start = act_at + T_RCD - T_RTR + 1;
    foreach (ys_rd[k]) if (ys_rd[k] >= start && ys_rd[k] < ur_rd[r]) late++;
    check(late == 0, $sformatf(
          "%0d RDs of younger reads to %s before the urgent read's RD",
          late,
          same_bank ? "its bank" : "the other rank"
          ));
    if (same_bank)
      check(kr_pre.size() == 0 || kr_pre[kr_pre.size()-1] > ys_older_last,
            "PRE of the urgent read's bank before the last RD of an older read");
    if (same_bank) bound = max2(ys_older_last, urgent_at(r)) + T_RTP + T_RP + T_RCD + 6;
    else bound = max2(max2(ys_older_last + T_RTR, act_at + T_RCD), urgent_at(r) + 1) + 2;
    check(ur_rd[r] <= bound, $sformatf(
          "urgent read issued its RD in cycle %0d, %0d cycles after urgency, bound cycle %0d",
          ur_rd[r],
          ur_rd[r] - urgent_at(
              r
          ),
          bound
          ));
    $display(
        "urgent stream on bank %0d at tCCD_L %0d: read to %s RD %0d cycles after urgency, %0d after the last older RD",
        X, ccd_l, same_bank ? "another row" : "the other rank", ur_rd[r] - urgent_at(r),
        ur_rd[r] - ys_older_last);
    ys_bank = -1;
    ys_rank = -1;
    kr_bank = -1;
    kr_act.delete();
    kr_pre.delete();
    drain_all(50000);
    t_ccd_l  = T_CCD_L;
    ur_watch = 0;
  endtask

  // The same stream at tCCD_L 6 leaves the data bus free four cycles in six.
  // A best-effort read to rank 1 gets its RD in one of the cycles in which an
  // RD to rank 1 cannot delay the next urgent RD.
  task automatic t_best_effort_rank();
    localparam int X = 8;
    logic [`SL_FOLD_W-1:0] r = line_of(52, 9, 5);
    longint stream_end;
    int n = 0;
    t_ccd_l = 6;
    rtn_ready_pct = 100;
    ur_watch = 1;
    for (int i = 0; i < 1500; i++) begin
      if (i == 300) begin
        insert(0, 4, r, 0, 0, 0);
      end else if (rq_occ < 32) begin
        insert(0, (n % 2) ? 2 : 0, line_of(X, 5, (n % 2) ? 64 + (n / 2) % 64 : (n / 2) % 64), 0, 0,
               1);
        n++;
      end else begin
        step();
      end
    end
    stream_end = cycle;
    wait_rd(r, 20000);
    check(ur_rd.exists(r) && ur_rd[r] < stream_end && ur_rd[r] - ur_ins[r] <= 60, $sformatf(
          "best-effort read on rank 1 issued its RD %0d cycles after its insert, the stream ended in cycle %0d",
          ur_rd.exists(
              r
          ) ? ur_rd[r] - ur_ins[r] : -1,
          stream_end
          ));
    $display("best-effort read beside an urgent stream at tCCD_L 6: RD %0d cycles after insert",
             ur_rd[r] - ur_ins[r]);
    drain_all(50000);
    t_ccd_l  = T_CCD_L;
    ur_watch = 0;
  endtask

  `include "tb_sl_sched_wq_order.svh"
  `include "tb_sl_sched_xq_order.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    bank_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    ctrl_enable <= 1;
    case (test_name)
      "basic":                   t_basic();
      "wrw_full":                t_wrw(0);
      "wrw_partial":             t_wrw(1);
      "deadlock":                t_deadlock();
      "poison_fwd":              t_poison_fwd();
      "p_after_w1":              t_p_after_w1();
      "starve":                  t_starve();
      "retry_clean":             t_retry(1);
      "retry_ue":                t_retry(0);
      "scrub_wb":                t_scrub_wb();
      "random":                  t_random(4000, 33, 50, 0);
      "random_err":              t_random(4000, 33, 50, 1);
      "maint":                   t_maint();
      "util_seq":                t_util(1);
      "util_mix":                t_util(0);
      "drain_hold":              t_drain_hold();
      "retry_drain":             t_retry_drain();
      "rmw_aged":                t_rmw_aged();
      "retry_maint":             t_retry_maint();
      "retry_vr_sweep":          t_retry_maint(1);
      "agg_write":               t_agg_write();
      "ref_withdraw":            t_ref_withdraw();
      "ref_stream":              t_ref_stream();
      "sr_maint":                t_sr_maint();
      "retry_hold":              t_retry_hold();
      "retry_agg":               t_retry_agg(0);
      "retry_raa":               t_retry_agg(1);
      "ref_hits":                t_ref_hits(2);
      "ref_beside_hits":         t_ref_hits(0);
      "drain_reads":             t_drain_reads();
      "drain_urgent":            t_drain_urgent();
      "drain_blocked":           t_drain_blocked();
      "urgent_bank":             t_urgent_bank();
      "urgent_class":            t_urgent_class();
      "urgent_agg":              t_urgent_agg();
      "urgent_worst":            t_urgent_worst();
      "swb_margin":              t_swb_margin();
      "pred_same_cycle":         t_pred_same_cycle();
      "urgent_merge":            t_urgent_merge();
      "urgent_vr":               t_urgent_vr();
      "urgent_starve":           t_urgent_starve();
      "copy_dec":                t_copy_dec();
      "copy_fwd_full":           t_copy_fwd(0);
      "copy_fwd_part":           t_copy_fwd(1);
      "copy_full":               t_copy_full();
      "copy_poison":             t_copy_poison();
      "copy_fwd_poison":         t_copy_fwd_poison();
      "copy_scrub":              t_copy_scrub();
      "copy_random":             t_copy_random(3000);
      "ppr":                     t_ppr();
      "ppr_sr":                  t_ppr_sr();
      "ppr_late":                t_ppr_late();
      "urgent_vr_act":           t_urgent_vr_act();
      "urgent_vr_forced":        t_urgent_vr_forced();
      "urgent_ref_act":          t_urgent_ref_act();
      "urgent_pass_return":      t_urgent_pass_return();
      "agecap_trace":            t_agecap_trace();
      "urgent_pass_other":       t_urgent_pass_other(1);
      "urgent_pass_other_noref": t_urgent_pass_other(0);
      "urgent_close_acts":       t_urgent_close_acts(1);
      "urgent_close_other":      t_urgent_close_acts(0);
      "urgent_vr_raa":           t_urgent_vr_raa();
      "two_rows_urgent":         t_two_rows(0, 3);
      "two_rows_urgent_ras2":    t_two_rows(0, 2);
      "two_rows_aged":           t_two_rows(1, 3);
      "two_rows_writes":         t_two_rows(2, 3);
      "two_rows_drain_read":     t_two_rows(3, 3);
      "two_rows_read_drain":     t_two_rows(4, 3);
      "urgent_rank":             t_urgent_rank(0);
      "urgent_rank_scrub":       t_urgent_rank(1);
      "urgent_rank_both":        t_urgent_rank_both();
      "urgent_held_stream":      t_urgent_held_stream();
      "urgent_stream_row":       t_urgent_stream(1);
      "urgent_stream_row_slow":  t_urgent_stream(1, 6);
      "urgent_stream_rank":      t_urgent_stream(0);
      "best_effort_rank":        t_best_effort_rank();

      "wq_aged_row":      t_wq_aged_row(0);
      "wq_aged_merge":    t_wq_aged_row(1);
      "wq_aged_behind":   t_wq_aged_row(1, 1);
      "wq_be_read":       t_wq_be_read();
      "xq_older_write":   t_xq_older_write();
      "xq_younger_write": t_xq_younger_write();
      "xq_drain_restart": t_xq_drain_restart();
      "xq_copy_scrub":    t_xq_copy_scrub();
      default:            fail({"unknown test ", test_name});
    endcase
    check(n_returned + n_scrub == n_reads, $sformatf(
          "returns %0d + scrub %0d != reads %0d", n_returned, n_scrub, n_reads));
    check(n_scrub_done == n_scrub, "scrub completions");
    check(rq_occ == 0 && wq_occ == 0, "queues not empty at the end");
    check(exp_err.size() == 0, "error events missing");
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
      $error("test failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $display("TEST FAILED errors=%0d checks=%0d", errors + 1, checks);
    $error("watchdog expired");
    $finish;
  end

  // Host writes that coalesce into the watched line, for copy_fwd_poison.
  // Placed last so that the random streams of the processes above stay as
  // they were.
  always @(posedge clk) begin
    if (rst_n && s_ins_valid && s_ins_write && dut.wq_ins_coalesce &&
        {s_ins_bank, s_ins_row, s_ins_col} == coalesce_watch)
      n_dst_coalesce++;
  end

endmodule
