// Best-effort reads under a steady write stream to their bank

// Bank X (subchannel 0, rank 0, bank group 2, bank 0) and the stream's row
localparam int wr_stream_bank = 2 * 4 + 0;
localparam int wr_stream_row = 5;
localparam int wr_stream_writer_port = 4;
localparam int wr_stream_reader_port = 5;

bit wr_stream_on = 0;
sl_tb_burst wr_stream_writes[$];
longint wr_stream_wr_time[$];
int wr_stream_trace_write[int];

function automatic bit [39:0] wr_stream_at(int row, int col);
  return address_at(0, 0, 2, 0, row, col);
endfunction

// Port 4 keeps single-line full writes outstanding on the stream row, cycling over its columns
task automatic wr_stream_writer(int outstanding);
  int column = 0;
  while (wr_stream_on) begin
    sl_tb_burst b;
    while (wr_stream_on && port_outstanding(wr_stream_writer_port) >= outstanding) @(posedge clk);
    if (!wr_stream_on) break;
    b = write_burst(wr_stream_writer_port, wr_stream_at(wr_stream_row, column % 128), 1);
    wr_stream_writes.push_back(b);
    column++;
  end
endtask

// DFI cycle of each stream write's WR. Write n goes to column n mod 128, and WRs to one line
// issue in admission order, so the k-th WR of column c belongs to write c + 128 k. No two
// writes of a line are open together (at most 32 queued and 16 outstanding against 128
// columns), so none coalesces.
function automatic void wr_stream_match();
  int seen[128];
  int matched = 0;
  foreach (seen[c]) seen[c] = 0;
  wr_stream_wr_time.delete();
  wr_stream_trace_write.delete();
  foreach (wr_stream_writes[i]) wr_stream_wr_time.push_back(-1);
  foreach (u_ddr0.trace[i]) begin
    int c;
    int n;
    if (u_ddr0.trace[i].cmd != `SL_CMD_WR || !u_ddr0.trace[i].cs[0] ||
        u_ddr0.trace[i].bank != wr_stream_bank)
      continue;
    c = u_ddr0.trace[i].addr;
    if (u_ddr0.trace[i].fold != fold_of(wr_stream_at(wr_stream_row, c))) continue;
    n = c + 128 * seen[c];
    seen[c]++;
    if (n < wr_stream_writes.size()) begin
      wr_stream_wr_time[n] = u_ddr0.trace[i].t;
      wr_stream_trace_write[i] = n;
      matched++;
    end
  end
  check(matched == wr_stream_writes.size(), $sformatf(
        "%0d WRs matched to %0d stream writes", matched, wr_stream_writes.size()));
endfunction

// Commands to X (row -1: any)
function automatic bit wr_stream_on_x(int i);
  return u_ddr0.trace[i].cs[0] && u_ddr0.trace[i].bank == wr_stream_bank;
endfunction

function automatic bit wr_stream_is(int i, int cmd, int row);
  if (u_ddr0.trace[i].cmd != cmd || !wr_stream_on_x(i)) return 0;
  return row < 0 || u_ddr0.trace[i].addr == row;
endfunction

// Last command of one kind to X before a cycle, -1 when there is none
function automatic longint wr_stream_last(int cmd, int row, longint limit);
  longint t = -1;
  foreach (u_ddr0.trace[i])
  if (u_ddr0.trace[i].t < limit && wr_stream_is(i, cmd, row)) t = u_ddr0.trace[i].t;
  return t;
endfunction

function automatic int wr_stream_count(int cmd, int row, longint from, longint to);
  int n = 0;
  foreach (u_ddr0.trace[i])
  if (u_ddr0.trace[i].t >= from && u_ddr0.trace[i].t < to && wr_stream_is(i, cmd, row)) n++;
  return n;
endfunction

// Last refresh or RFM of rank 0 covering X in [from, to), with its tRFC; -1 when there is none
function automatic longint wr_stream_refresh(longint from, longint to, output int length);
  longint t = -1;
  length = 0;
  foreach (u_ddr0.maint_log[i]) begin
    if (u_ddr0.maint_log[i].t < from || u_ddr0.maint_log[i].t >= to) continue;
    if (!(u_ddr0.maint_log[i].cmd inside {`SL_CMD_REF, `SL_CMD_RFM})) continue;
    if (u_ddr0.maint_log[i].rank != 0 || !u_ddr0.maint_log[i].ab && u_ddr0.maint_log[i].ba != 0)
      continue;
    t = u_ddr0.maint_log[i].t;
    if (u_ddr0.maint_log[i].ab) length = tim_value[5][15:0];
    else if (u_ddr0.maint_log[i].cmd == `SL_CMD_RFM) length = tim_value[4][31:24];
    else length = tim_value[4][23:16];
  end
  return t;
endfunction

// Row commands to X and refreshes of rank 0, with +WR_STREAM_TRACE
function automatic void wr_stream_print_rows();
  if (!$test$plusargs("WR_STREAM_TRACE")) return;
  foreach (u_ddr0.trace[i])
  if (u_ddr0.trace[i].cmd inside {`SL_CMD_ACT, `SL_CMD_PRE} && wr_stream_on_x(i))
    $display(
        "[tb]   cycle %0d: %s row %0d",
        u_ddr0.trace[i].t,
        u_ddr0.trace[i].cmd == `SL_CMD_ACT ? "ACT" : "PRE",
        u_ddr0.trace[i].addr
    );
  foreach (u_ddr0.maint_log[i])
  if (u_ddr0.maint_log[i].rank == 0)
    $display(
        "[tb]   cycle %0d: %s ab %0d ba %0d",
        u_ddr0.maint_log[i].t,
        u_ddr0.maint_log[i].cmd == `SL_CMD_REF ? "REF" : "RFM",
        u_ddr0.maint_log[i].ab,
        u_ddr0.maint_log[i].ba
    );
endfunction

// One best-effort read of another row of X and the DFI cycles of its wait
typedef struct {
  sl_tb_burst b;
  int row;
  longint cap;
  longint pre;
  longint act;
  longint rd;
  longint rd_bound;
  longint bound;
} wr_stream_read_t;

// Interface specification, Command choice: a steady stream of writes to the open row of a
// best-effort read's bank holds the read only by the writes older than it. Once the read is past
// BE_CAP, the drain in progress ends after WR_MIN_BURST WRs, no drain starts again on a write
// past WR_CAP before the read's RD unless a write is starved, and from the third cycle in which
// the read needs its PRE no WR of a younger write is issued to X.
//
// Bound on the RD, in cycles from the AR handshake A with the configured timing:
//   entry       A + 6 on the unloaded path (Latency, Unloaded path), plus at most 7 cycles of
//               grant wait: the read's port has credit, so it is granted within 7 cycles in
//               which the round robin decides, and one of them can be a mitigation slot
//   past cap    entry + BE_CAP + 1, and one more cycle to the DFI
//   drain end   at most WR_MIN_BURST more WRs to X, CCD_L_WR apart, the first within CCD_L_WR
//               of the cap, because every queued write hits X's open row
//   PRE         last WR + WR, then ACT after RP and RD after RCD, each command on the DFI within
//               two cycles of being legal (two pick stages)
// The first R beat follows the RD after the read latency and 11 cycles (second data cycle 1, PHY
// read registers 2, decode 3, return crossbar 3, return buffer and R register 2). At reset
// timing, with BE_CAP 100 and read latency 8, that is A + 203.
//
// At most WR + RP + RCD + 6 cycles (37 at reset timing) pass with no WR from the drain end to
// the read's RD, less than every WR_CAP tested here, so no write becomes starved and every WR
// after the drain end is a drain restart. A refresh of X inside the wait is another case. After
// its REF and tRFC the read takes its ACT, but the WR-less gap can by then exceed WR_CAP, and a
// starved drain may close the read's row after tRAS, open the stream row and issue its
// WR_MIN_BURST WRs before the read's PRE, ACT and RD.
localparam int wr_stream_entry_latest = 6 + 7;

function automatic void wr_stream_judge(inout wr_stream_read_t r, input wr_stream_read_t older,
                                        input bit has_older, input int be_cap, input int wr_cap,
                                        input int wr_min_burst, input longint stream_stop);
  int rcd = tim_value[0][7:0];
  int rp = tim_value[0][15:8];
  int ras = tim_value[0][23:16];
  int ccd_l_wr = tim_value[2][7:0];
  int rtp = tim_value[2][31:24];
  int write_recovery = tim_value[3][7:0];
  longint a = r.b.t_accept;
  longint rd = column_time(0, `SL_CMD_RD, fold_of(r.b.addr), 0);
  longint end_of_wait;
  longint rd_bound;
  longint older_rd;
  longint older_act;
  longint behind;
  longint after_refresh;
  longint t;
  int n;
  longint refresh_at;
  longint younger_from;
  longint rule_start;
  longint previous_wr = -1;
  int refresh_length;
  int budget = wr_min_burst;
  int row_acts;
  int younger_before_rd = 0;
  int younger_in_rule = 0;
  int let_through = 0;
  int after_cap = 0;
  int restarts = 0;
  int starved_starts = 0;

  r.rd = rd;
  end_of_wait = rd < 0 ? cycle : rd;
  r.cap = a + wr_stream_entry_latest + be_cap + 1;
  r.act = wr_stream_last(`SL_CMD_ACT, r.row, end_of_wait);
  r.pre = wr_stream_last(`SL_CMD_PRE, -1, r.act < 0 ? end_of_wait : r.act);
  row_acts = wr_stream_count(`SL_CMD_ACT, r.row, a, end_of_wait);

  // Bound from the cap
  rd_bound = r.cap + 1 + wr_min_burst * ccd_l_wr + write_recovery + 2 + rp + 2 + rcd + 2;

  // Behind an older read to another row: its RD, this read's PRE after RTP and RAS and after
  // the older read's queued hit, counted two cycles before the PRE, then RP and RCD. The older
  // read's commands count at most at its own bound, so that its lateness is not passed on. A
  // drain that starts after the older read's RD opens the stream row again before its WRs.
  if (has_older) begin
    older_rd = older.rd < 0 || older.rd > older.rd_bound ? older.rd_bound : older.rd;
    older_act = older.act < 0 || older.act > older_rd - rcd ? older_rd - rcd : older.act;
    behind = (older_rd + rtp > older_act + ras ? older_rd + rtp : older_act + ras) + 2 +
        2 + rp + 2 + rcd + 2;
    rd_bound += rp + 2 + rcd + 2;
    if (behind > rd_bound) rd_bound = behind;
  end

  // Refresh of X before that bound, and the starved drain that can follow it. A refresh after
  // it finds the read already late and extends nothing.
  refresh_at =
      wr_stream_refresh(a, end_of_wait < rd_bound ? end_of_wait : rd_bound + 1, refresh_length);
  if (refresh_at >= 0) begin
    after_refresh = refresh_at + refresh_length + 2 + ras + 2 + rp + 2 + rcd + 2 +
        (wr_min_burst - 1) * ccd_l_wr + write_recovery + 2 + rp + 2 + rcd + 2;
    if (after_refresh > rd_bound) rd_bound = after_refresh;
  end
  r.rd_bound = rd_bound;
  r.bound = rd_bound + read_latency + 11 - a;

  // R beats follow the port's AR order, two cycles after the older read's first beat
  if (has_older && older.b.t_accept + older.bound + 2 - a > r.bound)
    r.bound = older.b.t_accept + older.bound + 2 - a;

  // Writes younger than the read: it enters its queue by A + 13, and a write at the earliest 5
  // cycles after its AW handshake (port 3, map 1, grant 1). The rule starts again at each ACT
  // of the stream row, and a WR picked before a start can issue within three cycles of it (two
  // pick stages and the PHY command register).
  younger_from = a + wr_stream_entry_latest - 5 + 1;
  rule_start   = r.cap + 2;
  foreach (wr_stream_writes[i]) begin
    t = wr_stream_wr_time[i];
    if (t >= 0 && t < end_of_wait && wr_stream_writes[i].t_accept > a) younger_before_rd++;
  end
  foreach (u_ddr0.trace[i]) begin
    t = u_ddr0.trace[i].t;
    if (t < r.cap + 2 || t >= end_of_wait || !wr_stream_on_x(i)) continue;
    if (u_ddr0.trace[i].cmd == `SL_CMD_ACT && u_ddr0.trace[i].addr != r.row) rule_start = t + 2;
    if (u_ddr0.trace[i].cmd != `SL_CMD_WR || !wr_stream_trace_write.exists(i)) continue;
    n = wr_stream_trace_write[i];
    if (wr_stream_writes[n].t_accept < younger_from) continue;
    if (t <= rule_start + 3) let_through++;
    else younger_in_rule++;
  end

  // WRs of subchannel 0 from the cap to the read's RD: WR_MIN_BURST for the drain in progress,
  // and a new allowance only after WR_CAP cycles with no WR (a starved write)
  foreach (u_ddr0.trace[i]) begin
    t = u_ddr0.trace[i].t;
    if (u_ddr0.trace[i].cmd != `SL_CMD_WR) continue;
    if (t > r.cap && t < end_of_wait) begin
      after_cap++;
      if (previous_wr >= 0 && t - previous_wr >= wr_cap) begin
        starved_starts++;
        budget = wr_min_burst;
      end
      if (budget > 0) budget--;
      else restarts++;
    end
    previous_wr = t;
  end

  $display(
      "[tb] read of row %0d: AR %0d, past BE_CAP by %0d, PRE %0d, ACT %0d (%0d ACTs of its row), RD %0d, first R %0d, latency %0d cycles (bound %0d), stream stopped at %0d",
      r.row, a, r.cap, r.pre, r.act, row_acts, r.rd, r.b.t_first_valid, r.b.latency, r.bound,
      stream_stop);
  $display(
      "[tb] read of row %0d: %0d writes accepted after its AR written before its RD; %0d WRs of younger writes to X while it needed its PRE, %0d let through; %0d WRs after its cap, %0d beyond WR_MIN_BURST, %0d after a starved gap; refresh of X in the wait at %0d",
      r.row, younger_before_rd, younger_in_rule, let_through, after_cap, restarts, starved_starts,
      refresh_at);

  check(r.b.done && line_read_is(r.b, model.settled_line(r.b.addr[39:6]), 2'b00), $sformatf(
        "read of row %0d: %s returned%s, expected OKAY with the line's data",
        r.row,
        r.b.describe(),
        line_read_text(
            r.b
        )
        ));
  check(r.b.t_first_valid >= 0 && r.b.t_first_valid < stream_stop, $sformatf(
        "read of row %0d: first R beat in cycle %0d, not while the stream ran (stopped at %0d)",
        r.row,
        r.b.t_first_valid,
        stream_stop
        ));
  check(r.b.latency >= 0 && r.b.latency <= r.bound, $sformatf(
        "read of row %0d: %0d cycles from AR to first R, bound %0d", r.row, r.b.latency, r.bound));
  check(r.pre > a && r.act > r.pre && r.rd > r.act, $sformatf(
        "read of row %0d: PRE %0d, ACT %0d and RD %0d of X not in order after its AR",
        r.row,
        r.pre,
        r.act,
        r.rd
        ));
  check(younger_in_rule == 0, $sformatf(
        "read of row %0d: %0d WRs of writes younger than it went to X from the third cycle in which it needed its PRE (first %0d) to its RD (%0d)",
        r.row,
        younger_in_rule,
        r.cap + 2,
        r.rd
        ));
  check(restarts == 0, $sformatf(
        "read of row %0d: %0d WRs after the drain in progress at its cap (cycle %0d) had issued WR_MIN_BURST %0d, before its RD (%0d), with no starved write",
        r.row,
        restarts,
        r.cap,
        wr_min_burst,
        r.rd
        ));
endfunction

// SCHED_CFG1 BE_CAP with STREAM_CAP 15 and SCHED_CFG2 WR_CAP, the rest at reset. Port 4 keeps 16
// writes outstanding on row 5 of X, and 400 cycles into the stream port 5 reads column 5 of
// another row of X (a second row 50 cycles later, if given). The stream lasts 4000 cycles, then
// every line read and a sample of the written ones are read back.
task automatic wr_stream_case(int be_cap, int wr_cap, int rows[$]);
  bit [31:0] cfg0 = `SL_SCHED_CFG0_RESET;
  int wr_min_burst = cfg0[`SL_SCHED_WR_MIN_BURST];
  wr_stream_read_t reads[$];
  wr_stream_read_t r;
  sl_tb_burst b;
  longint start;
  longint stop;
  int pres;
  bit [39:0] lines[$];
  watchdog_limit = 40000;
  apply_reset();
  boot();
  starve_sched_caps(15, be_cap, wr_cap);
  u_ddr0.trace.delete();
  u_ddr0.trace_on = 1;
  wr_stream_writes.delete();

  // Reset map: X row 5 column c at 0x50_0100 + 0x1000 c
  check(wr_stream_at(5, 0) == 40'h50_0100, "row 5 column 0 of X not at 0x50_0100");
  check(wr_stream_at(5, 127) == 40'h57_F100, "row 5 column 127 of X not at 0x57_F100");
  check(wr_stream_at(9, 5) == 40'h90_5100, "row 9 column 5 of X not at 0x90_5100");

  start = cycle;
  wr_stream_on = 1;
  fork
    wr_stream_writer(16);
  join_none
  repeat (400) @(posedge clk);
  foreach (rows[i]) begin
    if (i > 0) repeat (50) @(posedge clk);
    r.row = rows[i];
    r.b   = read_burst(wr_stream_reader_port, wr_stream_at(rows[i], 5));
    reads.push_back(r);
  end
  while (cycle < start + 4000) @(posedge clk);
  wr_stream_on = 0;
  stop = cycle;
  wait_idle();
  wait_dram_idle();

  // The wait of each read on the DFI
  wr_stream_match();
  pres = wr_stream_count(`SL_CMD_PRE, -1, start, stop);
  $display("[tb] stream from cycle %0d to %0d: %0d writes, %0d PREs to X", start, stop,
           wr_stream_writes.size(), pres);
  wr_stream_print_rows();
  foreach (wr_stream_writes[i])
    check(wr_stream_writes[i].done && wr_stream_writes[i].resp == 0, $sformatf(
          "%s: no OKAY B", wr_stream_writes[i].describe()));
  foreach (reads[i]) begin
    r = reads[i];
    if (i == 0) wr_stream_judge(r, r, 0, be_cap, wr_cap, wr_min_burst, stop);
    else wr_stream_judge(r, reads[i-1], 1, be_cap, wr_cap, wr_min_burst, stop);
    reads[i] = r;
  end

  // Read back every read line and 16 stream lines
  foreach (rows[i]) lines.push_back(wr_stream_at(rows[i], 5));
  for (int i = 0; i < 16; i++) lines.push_back(wr_stream_at(wr_stream_row, $urandom_range(127, 0)));
  foreach (lines[i]) begin
    b = read_burst(wr_stream_reader_port, lines[i]);
    wait_done(b);
    check_line_read(b, model.settled_line(lines[i][39:6]), 2'b00, "read back after the stream");
  end
  wait_idle();
endtask

task automatic run_wr_stream_test(string name, output bit found);
  int rows[$];
  found = 1;
  rows  = '{9};
  case (name)
    "wr_stream_be_read": wr_stream_case(100, 64, rows);
    "wr_stream_be_read_be400": wr_stream_case(400, 128, rows);
    "wr_stream_be_read_be200": wr_stream_case(200, 100, rows);
    "wr_stream_be_read_cap200": wr_stream_case(100, 200, rows);
    "wr_stream_be_read_two": begin
      rows.push_back(11);
      wr_stream_case(100, 64, rows);
    end
    default: found = 0;
  endcase
endtask
