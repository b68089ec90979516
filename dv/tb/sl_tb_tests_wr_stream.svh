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
// columns), so none coalesces. An extra WR to a stream line would shift the matching of its
// column, so every WR to the stream row must be matched and every write must have one.
function automatic void wr_stream_match();
  int seen[128];
  int matched = 0;
  int row_wrs = 0;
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
    row_wrs++;
    n = c + 128 * seen[c];
    seen[c]++;
    if (n < wr_stream_writes.size()) begin
      wr_stream_wr_time[n] = u_ddr0.trace[i].t;
      wr_stream_trace_write[i] = n;
      matched++;
    end
  end
  case_check(matched == wr_stream_writes.size(), $sformatf(
             "%0d WRs matched to %0d stream writes", matched, wr_stream_writes.size()));
  case_check(row_wrs == matched, $sformatf(
             "%0d WRs to the stream row, %0d of them matched to stream writes", row_wrs, matched));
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

// Refresh or RFM of rank 0 covering X, with its tRFC
function automatic bit wr_stream_covers(int i, output int length);
  length = 0;
  if (!(u_ddr0.maint_log[i].cmd inside {`SL_CMD_REF, `SL_CMD_RFM})) return 0;
  if (u_ddr0.maint_log[i].rank != 0 || !u_ddr0.maint_log[i].ab && u_ddr0.maint_log[i].ba != 0)
    return 0;
  if (u_ddr0.maint_log[i].ab) length = tim_value[5][15:0];
  else if (u_ddr0.maint_log[i].cmd == `SL_CMD_RFM) length = tim_value[4][31:24];
  else length = tim_value[4][23:16];
  return 1;
endfunction

// Last refresh or RFM covering X in [from, to), with its tRFC; -1 when there is none
function automatic longint wr_stream_refresh(longint from, longint to, output int length);
  longint t = -1;
  int this_length;
  length = 0;
  foreach (u_ddr0.maint_log[i]) begin
    if (u_ddr0.maint_log[i].t < from || u_ddr0.maint_log[i].t >= to) continue;
    if (!wr_stream_covers(i, this_length)) continue;
    t = u_ddr0.maint_log[i].t;
    length = this_length;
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
  bit past_cap;
  bit older_late;
  bit refresh_early;
} wr_stream_read_t;

// Interface specification, Command choice: a steady stream of writes to the open row of a
// best-effort read's bank holds the read only by the writes older than it, at most the 32
// entries of the write queue. Once the read is past BE_CAP, the drain in progress ends after
// WR_MIN_BURST WRs, a drain starts again before the read's RD only for a starved write or for an
// older write past WR_CAP on X, and from the third cycle in which the read needs its PRE or ACT
// no WR and no ACT of a younger write is issued to X.
//
// Age of a stream write against the read, from the ports. Reads and writes are ordered by the
// cycle in which they enter their queues. The read enters by A + 13 (A + 6 on the unloaded path,
// Latency, Unloaded path, plus at most 7 cycles of grant wait: its port has credit, so it is
// granted within 7 cycles in which the round robin decides, and one of them can be a mitigation
// slot). A write whose B came before A was admitted before A (Ordering seen by the masters), so
// it is older. A write enters at the earliest 5 cycles after its AW handshake (port 3, map 1,
// grant 1), so one whose AW comes at A + 9 or later is younger. A write with its AW at or before
// A + 8 and its B at A or later can be either, because the round robin may grant it ahead of the
// read. We count it as older for the bound and leave it out of the younger-write check.
//
// Bound on the RD, in cycles from the AR handshake A with the configured timing:
//   past cap    A + 13 + BE_CAP + 1, and one more cycle to the DFI
//   older WRs   n WRs to X, where n is the number of writes that can be older than the read and
//               are written after its earliest cap (at most 32), plus the WRs of younger writes
//               picked before the hold applies, each CCD_L_WR after the one before
//   drains      each drain issues at least WR_MIN_BURST of those WRs, so ceil(n / WR_MIN_BURST)
//               drain starts, each adding up to 4 cycles (the drain ends in the cycle after its
//               WR_MIN_BURST-th WR, the next one starts in the following cycle, and its first WR
//               takes the two pick stages)
//   PRE         last WR + WR, then ACT after RP and RD after RCD, each command on the DFI within
//               two cycles of being legal (two pick stages)
// The first R beat follows the RD after the read latency and 11 cycles (second data cycle 1, PHY
// read registers 2, decode 3, return crossbar 3, return buffer and R register 2). At reset
// timing, with BE_CAP 100 and read latency 8, that is A + 171 + 8 n + 4 ceil(n / 4), at most A + 459
// with a full write queue of older writes.
//
// At most WR + RP + RCD + 6 cycles (37 at reset timing) pass with no WR from the last older WR to
// the read's RD, less than every WR_CAP tested here, so no write becomes starved then. A refresh
// of X inside the wait closes the bank. After its REF and tRFC a command picked before the hold
// applies can open the stream row again (an older write's ACT may also close the read's row
// after tRAS), so the read can need one more PRE and ACT, and the older writes left then need
// their own ACT, WRs and write recovery.
localparam int wr_stream_entry_latest = 6 + 7;
localparam int wr_stream_younger_from = wr_stream_entry_latest - 5 + 1;
localparam int wr_stream_drain_start = 4;
localparam int wr_stream_queue_depth = 32;

// 0 older, 1 either, 2 younger than a read whose AR handshake was in cycle a
function automatic int wr_stream_age(int n, longint a);
  if (wr_stream_writes[n].t_done >= 0 && wr_stream_writes[n].t_done < a) return 0;
  if (wr_stream_writes[n].t_accept >= a + wr_stream_younger_from) return 2;
  return 1;
endfunction

// WRs in [from, to) of writes that can be older than the read, at most a queue's worth
function automatic int wr_stream_owed(longint a, longint from, longint to);
  int n = 0;
  foreach (wr_stream_writes[i])
  if (wr_stream_age(i, a) < 2 && wr_stream_wr_time[i] >= from && wr_stream_wr_time[i] < to) n++;
  return n < wr_stream_queue_depth ? n : wr_stream_queue_depth;
endfunction

function automatic int wr_stream_drain_cycles(int writes, int wr_min_burst, int ccd_l_wr);
  return writes * ccd_l_wr + (writes + wr_min_burst - 1) / wr_min_burst * wr_stream_drain_start;
endfunction

function automatic void wr_stream_judge(
    inout wr_stream_read_t r, input wr_stream_read_t older, input bit has_older, input int be_cap,
    input int wr_cap, input int wr_min_burst, input longint stream_stop, input bit example);
  int rcd = tim_value[0][7:0];
  int rp = tim_value[0][15:8];
  int ras = tim_value[0][23:16];
  int ccd_l_wr = tim_value[2][7:0];
  int rtp = tim_value[2][31:24];
  int write_recovery = tim_value[3][7:0];
  longint a = r.b.t_accept;
  longint rd = column_time(0, `SL_CMD_RD, fold_of(r.b.addr), 0);
  longint cap_early = a + 6 + be_cap + 1;
  longint end_of_wait;
  longint rd_bound;
  longint older_rd;
  longint older_act;
  longint pre_ready;
  longint behind;
  longint after_refresh;
  longint t;
  longint refresh_at;
  longint rule_start;
  longint previous_wr = -1;
  longint rule_starts[$];
  int refresh_length;
  int n;
  int owed;
  int owed_behind;
  int owed_refresh;
  int row_acts;
  int stream_acts = 0;
  int certainly_older = 0;
  int either = 0;
  int older_after_cap = 0;
  int younger_before_rd = 0;
  int younger_in_rule = 0;
  int let_through = 0;
  int after_cap = 0;
  int budget = wr_min_burst + 1;
  int restarts = 0;
  int starved_starts = 0;
  int acts_checked = 0;
  int acts_unserved = 0;
  longint first_unserved = -1;
  bit served;

  r.rd = rd;
  end_of_wait = rd < 0 ? cycle : rd;
  r.cap = a + wr_stream_entry_latest + be_cap + 1;
  r.act = wr_stream_last(`SL_CMD_ACT, r.row, end_of_wait);
  r.pre = wr_stream_last(`SL_CMD_PRE, -1, r.act < 0 ? end_of_wait : r.act);
  row_acts = wr_stream_count(`SL_CMD_ACT, r.row, a, end_of_wait);
  stream_acts = wr_stream_count(`SL_CMD_ACT, wr_stream_row, r.cap + 2, end_of_wait);

  // Older writes still to be written at the read's AR, and at its cap
  foreach (wr_stream_writes[i]) begin
    t = wr_stream_wr_time[i];
    if (t >= 0 && t < a) continue;
    if (wr_stream_age(i, a) == 0) certainly_older++;
    if (wr_stream_age(i, a) == 1) either++;
  end
  owed = wr_stream_owed(a, cap_early, end_of_wait);

  // Hold restarts: the third cycle past the cap, and the third cycle in which X is ready for an
  // ACT again after a refresh covering it
  rule_starts.push_back(r.cap + 2);
  foreach (u_ddr0.maint_log[i]) begin
    int length;
    t = u_ddr0.maint_log[i].t;
    if (t < r.cap || t >= end_of_wait) continue;
    if (wr_stream_covers(i, length)) rule_starts.push_back(t + length + 2);
  end

  // WRs of younger writes to X from the third cycle of the hold to the RD; a WR picked before a
  // (re)start of the hold can issue within three cycles of it (two pick stages and the PHY
  // command register)
  foreach (u_ddr0.trace[i]) begin
    t = u_ddr0.trace[i].t;
    if (t < r.cap || t >= end_of_wait || !wr_stream_on_x(i)) continue;
    if (u_ddr0.trace[i].cmd != `SL_CMD_WR || !wr_stream_trace_write.exists(i)) continue;
    n = wr_stream_trace_write[i];
    if (wr_stream_age(n, a) < 2) begin
      older_after_cap++;
      continue;
    end
    rule_start = rule_starts[0];
    foreach (rule_starts[k]) if (rule_starts[k] <= t) rule_start = rule_starts[k];
    if (t <= rule_start + 3) let_through++;
    else younger_in_rule++;
  end
  foreach (wr_stream_writes[i]) begin
    t = wr_stream_wr_time[i];
    if (t >= 0 && t < end_of_wait && wr_stream_age(i, a) == 2) younger_before_rd++;
  end

  // ACTs of the stream row while the hold applies. Each must open the row for a WR of a write
  // that can be older than the read before X closes again.
  foreach (u_ddr0.trace[i]) begin
    t = u_ddr0.trace[i].t;
    if (t < r.cap || t >= end_of_wait || !wr_stream_is(i, `SL_CMD_ACT, wr_stream_row)) continue;
    rule_start = rule_starts[0];
    foreach (rule_starts[k]) if (rule_starts[k] <= t) rule_start = rule_starts[k];
    if (t <= rule_start + 3) continue;
    acts_checked++;
    served = 0;
    for (int j = i + 1; j < u_ddr0.trace.size() && !served; j++) begin
      if (!wr_stream_on_x(j)) continue;
      if (u_ddr0.trace[j].cmd == `SL_CMD_PRE) break;
      if (u_ddr0.trace[j].cmd != `SL_CMD_WR || !wr_stream_trace_write.exists(j)) continue;
      if (wr_stream_age(wr_stream_trace_write[j], a) < 2) served = 1;
    end
    if (!served) begin
      acts_unserved++;
      if (first_unserved < 0) first_unserved = t;
    end
  end

  // The case: the read waits past its cap, older writes are still written after it, and no
  // refresh of X before the cap can have served it early
  r.past_cap = rd > r.cap;
  r.older_late = older_after_cap > 0;
  r.refresh_early = wr_stream_refresh(a, r.cap + 1, refresh_length) >= 0;

  // Bound from the cap
  rd_bound = r.cap + 1 + wr_stream_drain_cycles(owed + let_through, wr_min_burst, ccd_l_wr) +
      write_recovery + 2 + rp + 2 + rcd + 2;

  // Behind an older read to another row: its RD, then this read's PRE after RTP and RAS and
  // after the older read's queued hit, counted two cycles before the PRE. Writes older than
  // this read that the older read held go next: the stream row opens again (PRE, RP, ACT, RCD)
  // and they are written. Then PRE, RP, ACT, RCD and the RD. The older read's commands count at
  // most at its own bound, so that its lateness is not passed on.
  if (has_older) begin
    older_rd = older.rd < 0 || older.rd > older.rd_bound ? older.rd_bound : older.rd;
    older_act = older.act < 0 || older.act > older_rd - rcd ? older_rd - rcd : older.act;
    pre_ready = (older_rd + rtp > older_act + ras ? older_rd + rtp : older_act + ras) + 2;
    owed_behind = wr_stream_owed(a, older_rd, end_of_wait);
    behind = pre_ready;
    if (owed_behind > 0)
      behind += 2 + rp + 2 + rcd + wr_stream_drain_cycles(
          owed_behind, wr_min_burst, ccd_l_wr
      ) + write_recovery;
    behind += 2 + rp + 2 + rcd + 2;
    rd_bound += rp + 2 + rcd + 2;
    if (behind > rd_bound) rd_bound = behind;
  end

  // Refresh of X before that bound. A refresh after it finds the read already late and extends
  // nothing.
  refresh_at =
      wr_stream_refresh(a, end_of_wait < rd_bound ? end_of_wait : rd_bound + 1, refresh_length);
  if (refresh_at >= 0) begin
    owed_refresh  = wr_stream_owed(a, refresh_at, end_of_wait);
    after_refresh = refresh_at + refresh_length + 2 + ras + 2 + rp + 2;
    if (owed_refresh > 0)
      after_refresh += rcd + wr_stream_drain_cycles(
          owed_refresh, wr_min_burst, ccd_l_wr
      ) + wr_stream_drain_start + write_recovery + 2 + rp + 2;
    after_refresh += rcd + 2;
    if (after_refresh > rd_bound) rd_bound = after_refresh;
  end
  r.rd_bound = rd_bound;
  r.bound = rd_bound + read_latency + 11 - a;

  // R beats follow the port's AR order, two cycles after the older read's first beat
  if (has_older && older.b.t_accept + older.bound + 2 - a > r.bound)
    r.bound = older.b.t_accept + older.bound + 2 - a;

  // WRs of subchannel 0 from the cap to the read's RD other than those of writes that can be
  // older than it: WR_MIN_BURST for the drain in progress and one picked before its end, and a
  // new allowance only after WR_CAP cycles with no WR (a starved write)
  foreach (u_ddr0.trace[i]) begin
    t = u_ddr0.trace[i].t;
    if (u_ddr0.trace[i].cmd != `SL_CMD_WR) continue;
    if (t > r.cap && t < end_of_wait) begin
      after_cap++;
      if (previous_wr >= 0 && t - previous_wr >= wr_cap) begin
        starved_starts++;
        budget = wr_min_burst + 1;
      end
      if (!wr_stream_trace_write.exists(i) || wr_stream_age(wr_stream_trace_write[i], a) == 2) begin
        if (budget > 0) budget--;
        else restarts++;
      end
    end
    previous_wr = t;
  end

  $display(
      "[tb] read of row %0d: AR %0d, past BE_CAP from %0d at the latest, PRE %0d, ACT %0d (%0d ACTs of its row), RD %0d, first R %0d, latency %0d cycles (bound %0d), stream stopped at %0d",
      r.row, a, r.cap, r.pre, r.act, row_acts, r.rd, r.b.t_first_valid, r.b.latency, r.bound,
      stream_stop);
  $display(
      "[tb] read of row %0d: at its AR %0d older writes (B before it) and %0d of either age unwritten; %0d WRs after its cap of writes that can be older (%0d counted in the bound, %0d drain starts)",
      r.row, certainly_older, either, older_after_cap, owed,
      (owed + let_through + wr_min_burst - 1) / wr_min_burst);
  $display(
      "[tb] read of row %0d: %0d writes accepted after its AR written before its RD; %0d WRs of younger writes to X while the hold applied, %0d let through; %0d ACTs of the stream row from its cap, %0d checked, %0d not serving an older write; %0d WRs after its cap, %0d not owed beyond WR_MIN_BURST + 1, %0d after a starved gap; refresh of X in the wait at %0d",
      r.row, younger_before_rd, younger_in_rule, let_through, stream_acts, acts_checked,
      acts_unserved, after_cap, restarts, starved_starts, refresh_at);

  case_check(r.b.done && line_read_is(r.b, model.settled_line(r.b.addr[39:6]), 2'b00), $sformatf(
             "read of row %0d: %s returned%s, expected OKAY with the line's data",
             r.row,
             r.b.describe(),
             line_read_text(
                 r.b
             )
             ));
  case_check(r.b.t_first_valid >= 0 && r.b.t_first_valid < stream_stop, $sformatf(
             "read of row %0d: first R beat in cycle %0d, not while the stream ran (stopped at %0d)",
             r.row,
             r.b.t_first_valid,
             stream_stop
             ));
  case_check(
      r.b.latency >= 0 && r.b.latency <= r.bound, $sformatf(
      "read of row %0d: %0d cycles from AR to first R, bound %0d", r.row, r.b.latency, r.bound));
  case_check(r.pre > a && r.act > r.pre && r.rd > r.act, $sformatf(
             "read of row %0d: PRE %0d, ACT %0d and RD %0d of X not in order after its AR",
             r.row,
             r.pre,
             r.act,
             r.rd
             ));
  case_check(younger_in_rule == 0, $sformatf(
             "read of row %0d: %0d WRs of writes younger than it went to X from the third cycle in which it needed its PRE or ACT (first %0d) to its RD (%0d)",
             r.row,
             younger_in_rule,
             r.cap + 2,
             r.rd
             ));
  case_check(restarts == 0, $sformatf(
             "read of row %0d: %0d WRs between its cap (cycle %0d) and its RD (%0d) beyond the WR_MIN_BURST + 1 = %0d of the drain in progress, other than those of writes that can be older than it, with no starved write",
             r.row,
             restarts,
             r.cap,
             r.rd,
             wr_min_burst + 1
             ));
  case_check(acts_unserved == 0, $sformatf(
             "read of row %0d: %0d ACTs of the stream row from the third cycle in which it needed its PRE or ACT (first %0d) to its RD (%0d) were followed by no WR of an older write before the next PRE of X",
             r.row,
             acts_unserved,
             first_unserved,
             r.rd
             ));
  if (example)
    case_check(younger_before_rd == 0, $sformatf(
               "read of row %0d: %0d writes accepted after it written before its RD (%0d)",
               r.row,
               younger_before_rd,
               r.rd
               ));
endfunction

// SCHED_CFG1 BE_CAP with STREAM_CAP 15 and SCHED_CFG2 WR_CAP, the rest at reset. Port 4 keeps 16
// writes outstanding on row 5 of X, and 400 cycles into the stream port 5 reads column 5 of
// another row of X (a second row 50 cycles later, if given). The stream lasts 4000 cycles, then
// every line read and a sample of the written ones are read back.
//
// The stream's row hits keep the read's PRE off until its cap, so every read must wait past it.
// Only a refresh of X before the cap closes the bank early, and a read that meets one is left
// out of that count. With BE_CAP 100 and WR_CAP 64 the setup is the example of Command choice,
// in which the writes queued before the read are still written after its cap, and no write
// accepted after the read is written before its RD.
localparam int wr_stream_match_checks = 2;
localparam int wr_stream_read_checks = 7;

task automatic wr_stream_case(int be_cap, int wr_cap, int rows[$]);
  bit [31:0] cfg0 = `SL_SCHED_CFG0_RESET;
  int wr_min_burst = cfg0[`SL_SCHED_WR_MIN_BURST];
  wr_stream_read_t reads[$];
  wr_stream_read_t r;
  sl_tb_burst b;
  longint start;
  longint stop;
  int pres;
  int built = 0;
  int refreshed = 0;
  int needed_checks;
  bit example = be_cap == 100 && wr_cap == 64;
  bit [39:0] lines[$];
  watchdog_limit = 40000;
  case_checks = 0;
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
    if (i == 0) wr_stream_judge(r, r, 0, be_cap, wr_cap, wr_min_burst, stop, example);
    else wr_stream_judge(r, reads[i-1], 1, be_cap, wr_cap, wr_min_burst, stop, example);
    reads[i] = r;
    if (r.refresh_early) refreshed++;
    else if (r.past_cap && (r.older_late || !example)) built++;
  end

  // Case built and checked
  needed_checks = wr_stream_match_checks + reads.size() * (wr_stream_read_checks + example);
  $display("[tb] %0d of %0d reads past their cap%s, %0d met a refresh of X before the cap", built,
           reads.size(), example ? " with older writes written after it" : "", refreshed);
  check(built == reads.size() - refreshed && built > 0, $sformatf(
        "%0d reads waited past BE_CAP as the case needs, %0d expected",
        built,
        reads.size() - refreshed
        ));
  case_report(needed_checks);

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
