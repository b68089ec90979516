// Write order on one bank: an older write to row 9 of bank X passes WR_CAP
// while a stream of younger writes hits the open row 5. Once the older write
// is aged, the younger writes must leave X alone until its PRE, and its own
// command must follow within the row cycle that its PRE starts. The writes
// that opened row 5 are older than it, and its PRE waits for their WRs.
localparam int WO_X = 12;
localparam int WO_OPEN = 5;
localparam int WO_OTHER = 9;
localparam int WO_PICK = 2;

logic [`SL_FOLD_W-1:0] wo_line;
bit wo_watch = 0;
longint wo_ins = -1, wo_done = -1, wo_pre = -1, wo_first_wr = -1;
int unsigned wo_first_left = 0;
int wo_cap = 0;
int unsigned wo_late = 0;

// The first writes use columns 0 to 3 of the open row, younger ones 8 and up
function automatic bit wo_first(logic [`SL_FOLD_W-1:0] f);
  return f[`SL_FOLD_W-1-:`SL_BANK_W] == WO_X && f[`SL_FOLD_ROW] == WO_OPEN && f[`SL_FOLD_COL] < 4;
endfunction

function automatic bit wo_younger(logic [`SL_FOLD_W-1:0] f);
  return f[`SL_FOLD_W-1-:`SL_BANK_W] == WO_X && f[`SL_FOLD_ROW] == WO_OPEN && f[`SL_FOLD_COL] >= 8;
endfunction

always @(posedge clk) begin
  if (rst_n && wo_watch && wo_ins >= 0 && wo_done < 0) begin
    if (m_row_valid && m_row_cmd == `SL_CMD_PRE && {m_row_rank, m_row_bg, m_row_ba} == WO_X &&
          cycle > wo_ins + wo_cap && wo_pre < 0)
      wo_pre = cycle;
    if (m_col_valid && m_col_cmd == `SL_CMD_WR && wo_first(m_col_fold)) begin
      wo_first_wr = cycle;
      wo_first_left--;
      if (wo_pre >= 0)
        $display("cycle %0d: WR of an older write after the aged write's PRE", cycle);
    end
    // Aged in the cycle after WR_CAP, then a registered hold and a registered pick
    if (m_col_valid && wo_younger(m_col_fold) && cycle > wo_ins + wo_cap + 4 && wo_pre < 0) begin
      wo_late++;
      $display("cycle %0d: %s of a younger write to bank %0d while the aged write needs its PRE",
               cycle, m_col_cmd == `SL_CMD_WR ? "WR" : "merge RD", WO_X);
    end
    if (m_col_valid && m_col_fold == wo_line && (m_col_cmd == `SL_CMD_WR || m_col_tag[`SL_TAG_RMW]))
      wo_done = cycle;
  end
end

// A partial write is served at its merge read, a full one at its WR. With
// first_partial set the first writes wait for their merge reads, which the
// younger writes' merge reads delay past the aging, and the bound counts
// from the last WR of the first writes.
task automatic t_wq_aged_row(bit partial, bit first_partial = 0);
  localparam int WR_CAP = 64;
  logic [`SL_MASK_W-1:0] mask = partial ? LOW8 : FULL;
  int bound = T_WR + T_RP + T_RCD + (partial ? T_CCD_L : T_CCD_L_WR) + 3 * WO_PICK;
  longint start;
  int n = 0;
  cfg_sched2 = WR_CAP;
  wo_cap = WR_CAP;
  wo_line = line_of(WO_X, WO_OTHER, 5);
  wo_watch = 1;

  // Open row 5 with four writes, then the write to row 9
  wo_first_left = 4;
  for (int i = 0; i < 4; i++)
    insert(1, 4, line_of(WO_X, WO_OPEN, i), first_partial ? LOW8 : FULL, rand_line());
  while (!(m_row_valid && m_row_cmd == `SL_CMD_ACT && m_row_row == WO_OPEN)) step();
  insert(1, 5, wo_line, mask, rand_line());
  wo_ins = cycle;

  // Younger row hits for 2,000 cycles, the write queue kept full
  while (cycle < wo_ins + 2000) begin
    insert(1, 4, line_of(WO_X, WO_OPEN, 8 + n % 120), mask, rand_line());
    n++;
  end
  drain_all();
  start = wo_ins + WR_CAP + 4;
  if (wo_first_wr > start) start = wo_first_wr;
  check(wo_done >= 0, "the aged write issued nothing");
  check(wo_done >= 0 && wo_done - start <= bound, $sformatf(
        "aged write to row %0d served %0d cycles after its insert, bound %0d (%0d younger writes)",
        WO_OTHER,
        wo_done - wo_ins,
        start + bound - wo_ins,
        n
        ));
  check(wo_first_left == 0 && wo_pre > wo_first_wr,
        "older writes to the open row not written before the PRE");
  check(wo_late == 0, $sformatf(
        "%0d column commands of younger writes to bank %0d while the aged write needed its PRE",
        wo_late,
        WO_X
        ));
  $display(
      "aged %s write to row %0d: served %0d cycles after its insert, bound %0d, last older WR at %0d, PRE at %0d, %0d younger writes",
      partial ? "partial" : "full", WO_OTHER, wo_done - wo_ins, start + bound - wo_ins,
      wo_first_wr - wo_ins, wo_pre - wo_ins, n);
  wo_watch = 0;
endtask

// A best-effort read to row 9 of X under the same write stream to row 5,
// with the writes past WR_CAP. The read must be answered while the stream
// goes on.
logic [`SL_FOLD_W-1:0] wo_read;
longint wo_read_rd = -1;

always @(posedge clk) begin
  if (rst_n && wo_read_rd < 0 && m_col_valid && m_col_cmd == `SL_CMD_RD && m_col_fold == wo_read)
    wo_read_rd = cycle;
end

task automatic t_wq_be_read();
  localparam int WR_CAP = 64;
  localparam int BE_CAP = 100;
  localparam int STREAM = 3000;
  longint ins;
  int n = 0;
  cfg_sched1 = (BE_CAP << 16) | 15;
  cfg_sched2 = WR_CAP;
  wo_read = line_of(WO_X, WO_OTHER, 5);

  for (int i = 0; i < 4; i++) insert(1, 4, line_of(WO_X, WO_OPEN, i), FULL, rand_line());
  while (!(m_row_valid && m_row_cmd == `SL_CMD_ACT && m_row_row == WO_OPEN)) step();
  for (int i = 0; i < 200; i++) begin
    insert(1, 4, line_of(WO_X, WO_OPEN, 8 + n % 120), FULL, rand_line());
    n++;
  end
  insert(0, 0, wo_read, 0, 0, 0);
  ins = cycle;
  while (cycle < ins + STREAM) begin
    insert(1, 4, line_of(WO_X, WO_OPEN, 8 + n % 120), FULL, rand_line());
    n++;
  end
  drain_all();
  check(wo_read_rd >= 0 && wo_read_rd < ins + STREAM, $sformatf(
        "best-effort read to row %0d issued its RD %0d cycles after its insert, the write stream lasting %0d",
        WO_OTHER,
        wo_read_rd - ins,
        STREAM
        ));
  $display("best-effort read to row %0d: RD %0d cycles after its insert, %0d writes", WO_OTHER,
           wo_read_rd - ins, n);
endtask
