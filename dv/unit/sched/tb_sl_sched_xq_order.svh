// Order between reads and writes on bank X. Writes go round robin to eight
// banks of rank 0, one per bank group, so that X takes every eighth WR and
// its PRE is legal in the gap between two of them. On X they hit row 5, and
// the read goes to row 9.
localparam int XQ_X = 12;
localparam int XQ_OPEN = 5;
localparam int XQ_READ_ROW = 9;

logic [`SL_FOLD_W-1:0] xq_read;
bit xq_watch = 0;
int xq_older_cols = 0;
longint xq_rd = -1, xq_need = -1, xq_pre = -1;
longint xq_older_wr = -1;
int unsigned xq_x_acts = 0, xq_late = 0, xq_older_after = 0;

function automatic logic [`SL_FOLD_W-1:0] xq_write_line(int n, int col_base);
  int b = n % 8;
  return line_of(4 * b, b == 3 ? XQ_OPEN : 1, col_base + (n / 8) % 64);
endfunction

function automatic bit xq_on_x(logic [`SL_FOLD_W-1:0] f);
  return f[`SL_FOLD_W-1-:`SL_BANK_W] == XQ_X;
endfunction

always @(posedge clk) begin
  if (rst_n && xq_watch) begin
    if (xq_need < 0 && (dut.u_rq.row_need != '0)) xq_need = cycle;
    if (m_row_valid && {m_row_rank, m_row_bg, m_row_ba} == XQ_X) begin
      if (m_row_cmd == `SL_CMD_ACT) xq_x_acts++;
      if (m_row_cmd == `SL_CMD_PRE && xq_need >= 0 && xq_pre < 0) xq_pre = cycle;
    end
    if (m_col_valid && xq_on_x(m_col_fold) && m_col_fold != xq_read) begin
      if (m_col_fold[`SL_FOLD_COL] < xq_older_cols) begin
        xq_older_wr = cycle;
        if (xq_pre >= 0) xq_older_after++;
      end else if (xq_need >= 0 && cycle >= xq_need + 2 && xq_pre < 0) begin
        xq_late++;
        $display("cycle %0d: %s of a younger write to bank %0d while the aged read needs its PRE",
                 cycle, m_col_cmd == `SL_CMD_WR ? "WR" : "merge RD", XQ_X);
      end
    end
    if (xq_rd < 0 && m_col_valid && m_col_cmd == `SL_CMD_RD && m_col_fold == xq_read) xq_rd = cycle;
  end
end

// Drains that keep going past their writes to X and down to an empty queue
task automatic xq_config(int be_cap);
  cfg_sched0[`SL_SCHED_WR_MIN_BURST] = 40;
  cfg_sched0[`SL_SCHED_WR_LOW] = 0;
  cfg_sched1 = (be_cap << 16) | 15;
  xq_read = line_of(XQ_X, XQ_READ_ROW, 5);
  xq_watch = 1;
endtask

// A best-effort read past BE_CAP waits for its PRE while older drain writes
// hit row 5 of X, and gets it after their last WR
task automatic t_xq_older_write();
  xq_config(1);
  xq_older_cols = 64;
  for (int n = 0; n < 32; n++) insert(1, 4, xq_write_line(n, 0), FULL, rand_line());
  insert(0, 0, xq_read, 0, 0);
  drain_all();
  check(xq_rd >= 0, "the aged read issued no RD");
  check(xq_need >= 0 && xq_older_wr > xq_need, $sformatf(
        "no WR of an older write to bank %0d after the read needed its PRE (need %0d, last WR %0d)",
        XQ_X,
        xq_need,
        xq_older_wr
        ));
  check(xq_older_after == 0 && xq_pre > xq_older_wr, $sformatf(
        "PRE of bank %0d at %0d ahead of %0d WRs of older writes (last %0d)",
        XQ_X,
        xq_pre,
        xq_older_after,
        xq_older_wr
        ));
  check(xq_x_acts == 2, $sformatf("%0d ACTs to bank %0d for two rows", xq_x_acts, XQ_X));
  $display("read behind older writes: needs its PRE at %0d, last older WR %0d, PRE %0d, RD %0d",
           xq_need, xq_older_wr, xq_pre, xq_rd);
  xq_watch = 0;
endtask

// A best-effort read past BE_CAP needs the PRE of X while younger drain
// writes keep hitting row 5. Their hits do not hold the PRE, their WRs to X
// stop from the third cycle, and the PRE follows the last WR to X by tWR.
task automatic t_xq_younger_write();
  localparam int STREAM = 600;
  longint ins, last_wr;
  int n = 0;
  xq_config(16);
  xq_older_cols = 8;
  for (; n < 8; n++) insert(1, 4, xq_write_line(n, 0), FULL, rand_line());
  insert(0, 0, xq_read, 0, 0);
  ins = cycle;
  while (cycle < ins + STREAM) begin
    insert(1, 4, xq_write_line(n, 8), FULL, rand_line());
    n++;
  end
  drain_all();
  last_wr = xq_older_wr > xq_need + 1 ? xq_older_wr : xq_need + 1;
  check(xq_need >= 0 && xq_rd >= 0 && xq_rd < ins + STREAM, $sformatf(
        "the aged read issued its RD at %0d, the write stream lasting to %0d", xq_rd, ins + STREAM
        ));
  check(xq_late == 0, $sformatf(
        "%0d column commands of younger writes to bank %0d while the read needed its PRE",
        xq_late,
        XQ_X
        ));
  check(xq_pre >= 0 && xq_pre <= last_wr + T_WR + 2, $sformatf(
        "PRE of bank %0d at %0d, %0d cycles after the last WR that could go before it (%0d)",
        XQ_X,
        xq_pre,
        xq_pre - last_wr,
        last_wr
        ));
  $display(
      "read ahead of younger writes: needs its PRE at %0d, PRE %0d, RD %0d (%0d after its insert), %0d writes",
      xq_need, xq_pre, xq_rd, xq_rd - ins, n);
  xq_watch = 0;
endtask

// Drain starts while a best-effort read past BE_CAP left from the previous
// drain waits. Part one runs the write stream to row 5 of X against the
// read to row 9 and wants no new drain before the read's RD once the writes
// older than the read have issued their WRs. Those go first, so a drain
// that ends on the read while they wait does not count. In part two the
// read's ACT is held by row-hammer control and reads to other banks keep
// the column busy, so the writes, past WR_CAP, issue WRs only in drains,
// which then start only once a write is starved.
int unsigned xq_starts_marked = 0, xq_starts_starved = 0, xq_wr_marked = 0;
bit xq_marked = 0;
int xq_pend[logic [`SL_FOLD_W-1:0]];
int xq_older[logic [`SL_FOLD_W-1:0]];
int xq_older_left = 0;

// Writes pending per line, and those older than the watched read
always @(posedge clk) begin
  if (rst_n && xq_watch) begin
    if (m_col_valid && m_col_cmd == `SL_CMD_WR) begin
      if (xq_pend.exists(m_col_fold) && xq_pend[m_col_fold] > 0) xq_pend[m_col_fold]--;
      if (xq_older.exists(m_col_fold) && xq_older[m_col_fold] > 0) begin
        xq_older[m_col_fold]--;
        xq_older_left--;
      end
    end
    if (s_ins_valid && s_ins_write) begin
      if (!xq_pend.exists({s_ins_bank, s_ins_row, s_ins_col}))
        xq_pend[{s_ins_bank, s_ins_row, s_ins_col}] = 0;
      xq_pend[{s_ins_bank, s_ins_row, s_ins_col}]++;
    end
    if (s_ins_valid && !s_ins_write && {s_ins_bank, s_ins_row, s_ins_col} == xq_read) begin
      xq_older = xq_pend;
      xq_older_left = 0;
      foreach (xq_pend[f]) xq_older_left += xq_pend[f];
    end
  end
end

always @(posedge clk) begin
  if (rst_n && xq_watch) begin
    if (dut.drain_reg && dut.drain_stop && xq_rd < 0 && xq_need >= 0 && xq_older_left == 0)
      xq_marked = 1;
    if (xq_rd >= 0) xq_marked = 0;
    if (xq_marked && m_col_valid && m_col_cmd == `SL_CMD_WR) xq_wr_marked++;
    if (!dut.drain_reg && dut.drain_start && xq_marked) begin
      if (dut.starve_reg) xq_starts_starved++;
      else xq_starts_marked++;
    end
  end
end

task automatic t_xq_drain_restart();
  localparam int STREAM = 3000;
  longint ins;
  int n = 0;
  cfg_sched1 = (100 << 16) | 15;
  cfg_sched2 = 64;
  xq_read = line_of(XQ_X, XQ_READ_ROW, 5);
  xq_older_cols = 0;
  xq_watch = 1;

  // Part one
  for (int i = 0; i < 4; i++) insert(1, 4, line_of(XQ_X, XQ_OPEN, i), FULL, rand_line());
  while (!(m_row_valid && m_row_cmd == `SL_CMD_ACT && m_row_row == XQ_OPEN)) step();
  for (int i = 0; i < 200; i++) begin
    insert(1, 4, line_of(XQ_X, XQ_OPEN, 8 + n % 120), FULL, rand_line());
    n++;
  end
  insert(0, 0, xq_read, 0, 0);
  ins = cycle;
  while (cycle < ins + STREAM && xq_rd < 0) begin
    insert(1, 4, line_of(XQ_X, XQ_OPEN, 8 + n % 120), FULL, rand_line());
    n++;
  end
  drain_all();
  check(xq_rd >= 0 && xq_rd < ins + STREAM, "the marked read issued no RD during the stream");
  check(xq_starts_marked == 0, $sformatf(
        "%0d drains started while the marked read waited, no write starved", xq_starts_marked));
  $display("write stream: read RD %0d cycles after its insert, drain starts while marked %0d",
           xq_rd - ins, xq_starts_marked + xq_starts_starved);

  // Part two
  xq_rd = -1;
  xq_need = -1;
  xq_marked = 0;
  xq_starts_starved = 0;
  xq_wr_marked = 0;
  xq_read = line_of(XQ_X, XQ_READ_ROW + 1, 5);
  cfg_sched1 = (20 << 16) | 15;
  rh_act_hold[XQ_X] = 1;
  insert(0, 0, xq_read, 0, 0);
  ins = cycle;
  wait_cycles(30);
  xq_need = cycle;
  for (int i = 0; i < 1500; i++) begin
    if (i % 2 == 0) insert(1, 4, line_of(20, 3, (i / 2) % 128), FULL, rand_line());
    else insert(0, 1 + i % 3, line_of(4 * (i % 3), 1, (i / 2) % 128), 0, 0);
  end
  rh_act_hold[XQ_X] = 0;
  drain_all();
  check(xq_rd >= 0, "the held read issued no RD after its hold");
  check(xq_starts_marked == 0, $sformatf(
        "%0d drains started while the marked read waited, no write starved", xq_starts_marked));
  check(xq_starts_starved > 0 && xq_wr_marked > 0, $sformatf(
        "no drain of a starved write while the marked read waited (%0d WRs)", xq_wr_marked));
  $display("held read: %0d drains of starved writes, %0d WRs while it waited", xq_starts_starved,
           xq_wr_marked);
  xq_watch = 0;
endtask

// Entry writes of the cross-queue order other than host inserts. Copy
// writes and scrub write-backs land on banks where best-effort reads past
// BE_CAP hit the open row or need its PRE, and reads are inserted in the
// cycles of those entry writes. The scheduler checker compares the hold
// flops with the entries' ages and banks; the counts show that the cases
// came up.
int unsigned xq_cp_held = 0, xq_wb_held = 0, xq_cp_with_read = 0, xq_wb_with_read = 0;

always @(posedge clk) begin
  if (rst_n && xq_watch) begin
    if (dut.cp_ins && (dut.u_xq.cp_keep || dut.u_xq.cp_wait)) xq_cp_held++;
    if (dut.wb_alloc && (dut.u_xq.host_keep || dut.u_xq.host_wait)) xq_wb_held++;
    if (dut.u_rq.ins_take && dut.cp_ins) xq_cp_with_read++;
    if (dut.u_rq.ins_take && dut.wb_alloc) xq_wb_with_read++;
  end
end

task automatic t_xq_copy_scrub();
  int n_cp = 0;
  cfg_sched1 = (1 << 16) | 15;
  cfg_sched2 = 16;
  rtn_ready_pct = 100;
  xq_watch = 1;
  xq_read = '1;
  for (int i = 0; i < 3000; i++) begin
    int pick = $urandom_range(0, 99);
    int b = 60 + $urandom_range(0, 3);
    if (pick < 6 && n_cp < 96) begin
      copy_insert(n_cp % 4, line_of($urandom_range(0, 7), 5, n_cp % 128), dst_of(n_cp));
      n_cp++;
    end else if (pick < 14) begin
      logic [`SL_FOLD_W-1:0] f = line_of(b, 18'h3F001, 100 + i % 28);
      ce_scrub_set[f] = 1;
      insert(0, `SL_REQ_SCRUB, f, 0, 0);
    end else if (pick < 70) begin
      insert(0, i % 4, line_of(b, $urandom_range(0, 1) ? 18'h3F000 : 7, $urandom_range(100, 127)),
             0, 0);
    end else if (pick < 85) begin
      insert(1, 4, line_of(b, $urandom_range(0, 1) ? 18'h3F000 : 7, $urandom_range(100, 127)), FULL,
             rand_line());
    end else begin
      step();
    end
  end
  copy_wait_all();
  read_back(n_cp);
  drain_all();
  check(n_copy_done == n_copy, "copy writes placed");
  check(xq_cp_held > 0 && xq_wb_held > 0, $sformatf(
        "copy writes (%0d) or write-backs (%0d) never written beside an older aged read of their bank",
        xq_cp_held,
        xq_wb_held
        ));
  check(xq_cp_with_read > 0 && xq_wb_with_read > 0, $sformatf(
        "no read inserted with a copy write (%0d) or a write-back (%0d)",
        xq_cp_with_read,
        xq_wb_with_read
        ));
  $display("copy writes %0d (%0d held), write-backs %0d (%0d held), with a read insert %0d and %0d",
           n_copy_done, xq_cp_held, n_wb_alloc, xq_wb_held, xq_cp_with_read, xq_wb_with_read);
  xq_watch = 0;
endtask
