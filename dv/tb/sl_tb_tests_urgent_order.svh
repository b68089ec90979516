// Urgent reads against younger urgent reads on their own bank and on the other rank

bit order_streams_on = 0;
bit order_count_on = 0;
int order_data_cycles = 0;
sl_tb_burst order_reads[$];

always @(posedge clk) if (order_count_on && m_dfi0_rddata_valid) order_data_cycles++;

// The streams go on until the older read has been answered and order_tail cycles more, or until
// order_bound cycles after its AR. A read starved by them is then served only after they stop,
// which order_drain bounds.
localparam int order_tail = 200;
localparam int order_bound = 1500;
localparam int order_drain = 2000;

typedef struct {
  longint start;
  longint stop;
  int stream_worst;
  int stream_answered;
  real bus_share;
} order_run_t;

// Single-line streaming reads, 16 outstanding, over 64 columns of one row of subchannel 0
task automatic order_stream(int port, int rank, int bg, int ba, int row, int first_column,
                            int start_delay);
  int column = 0;
  repeat (start_delay) @(posedge clk);
  while (order_streams_on) begin
    sl_tb_burst b;
    while (order_streams_on && port_outstanding(port) >= 16) @(posedge clk);
    if (!order_streams_on) break;
    b = new(port, 0, address_at(0, rank, bg, ba, row, first_column + column), 1, 5, 1, 0);
    b.streaming = 1;
    submit(b);
    order_reads.push_back(b);
    column = (column + 1) % 64;
  end
endtask

// Ports 0 and 2 stream row 5 of bank address 0 on rank 0 (bank groups stream_bg), and the older
// read follows delay cycles after they start. With jitter, port 2 starts up to 7 cycles later and
// the older read up to 15 cycles later.
task automatic order_run(int stream_bg[2], sl_tb_burst older, int delay, bit jitter,
                         output order_run_t run);
  int second_start = jitter ? $urandom_range(7, 0) : 0;
  int older_offset = jitter ? $urandom_range(15, 0) : 0;
  bit idle = 0;
  int waited;

  order_reads.delete();
  u_ddr0.trace.delete();
  u_ddr0.trace_on = 1;
  order_data_cycles = 0;
  order_streams_on = 1;
  order_count_on = 1;
  run.start = cycle;
  fork
    order_stream(0, 0, stream_bg[0], 0, 5, 0, 0);
    order_stream(2, 0, stream_bg[1], 0, 5, 64, second_start);
  join_none
  repeat (delay + older_offset) @(posedge clk);
  submit(older);
  for (waited = 0; waited < order_bound && older.t_accept < 0; waited++) @(posedge clk);
  check(older.t_accept >= 0, $sformatf(
        "%s not accepted within %0d cycles", older.describe(), order_bound));
  while (!older.done && cycle < older.t_accept + order_bound) @(posedge clk);
  if (older.done) repeat (order_tail) @(posedge clk);
  order_streams_on = 0;
  order_count_on = 0;
  run.stop = cycle;
  run.bus_share = real'(order_data_cycles) / real'(run.stop - run.start);

  // Drain, with its own watchdog
  for (waited = 0; waited < order_drain && !idle; waited++) begin
    @(posedge clk);
    idle = port_idle(0) && port_idle(1) && port_idle(2) && port_idle(4);
  end
  check(idle, $sformatf("reads still outstanding %0d cycles after the streams stopped", order_drain
        ));
  u_ddr0.trace_on = 0;

  run.stream_worst = 0;
  run.stream_answered = 0;
  foreach (order_reads[i]) begin
    if (!order_reads[i].done) continue;
    run.stream_answered++;
    if (order_reads[i].latency > run.stream_worst) run.stream_worst = order_reads[i].latency;
  end
  check(run.stream_answered == order_reads.size(), $sformatf(
        "%0d of %0d streaming reads answered", run.stream_answered, order_reads.size()));
endtask

// First RD of a line on subchannel 0 after a cycle, -1 when there is none
function automatic longint order_rd_after(bit [30:0] fold, longint after);
  foreach (u_ddr0.trace[i])
  if (u_ddr0.trace[i].t > after && u_ddr0.trace[i].cmd == `SL_CMD_RD && u_ddr0.trace[i].fold == fold)
    return u_ddr0.trace[i].t;
  return -1;
endfunction

// First DFI cycle in which the older read's bank rules bind, at the latest: queue entry (6 cycles
// and 7 for the port's own slot), STREAM_CAP + 1 cycles to urgency, the first two cycles of
// urgency in which a command picked before can still issue, and the PHY command register
function automatic longint order_rule_from(sl_tb_burst older);
  return older.t_accept + 6 + 7 + u_ddr0.stream_cap + 1 + 2 + 1;
endfunction

// A read accepted up to 7 cycles after the older one can still reach the queue first, because
// the older read may wait that long for its port's slot.
function automatic bit order_younger(sl_tb_burst b, sl_tb_burst older);
  return b.t_accept > older.t_accept + 7;
endfunction

function automatic string order_at(longint t, longint origin);
  return t < 0 ? "none" : $sformatf("%0d (AR+%0d)", t, t - origin);
endfunction

function automatic string order_first(sl_tb_burst b, longint rd);
  return b == null ? "" : $sformatf(", the first in cycle %0d for %s accepted in cycle %0d", rd,
                                    b.describe(), b.t_accept);
endfunction

// Each port keeps more reads in flight than the streaming load of the requirements sends, so the
// streams' own latency is reported and not judged against 192 cycles.
function automatic void order_report_streams(order_run_t run);
  int rd_by_group[8];
  string groups = "";
  foreach (u_ddr0.trace[i])
  if (u_ddr0.trace[i].cmd == `SL_CMD_RD && u_ddr0.trace[i].cs[0] && u_ddr0.trace[i].bank % 4 == 0)
    rd_by_group[u_ddr0.trace[i].bank/4]++;
  foreach (rd_by_group[g])
  if (rd_by_group[g] > 0)
    groups = {
      groups, groups == "" ? " " : ", ", $sformatf("%0d in bank group %0d", rd_by_group[g], g)
    };
  $display(
      "[tb] streams: %0d reads over %0d cycles, worst AR-to-first-R latency %0d cycles, read data on subchannel 0 in %0.1f%% of the cycles, traced RDs to bank address 0 of rank 0:%s",
      order_reads.size(), run.stop - run.start, run.stream_worst, 100.0 * run.bus_share, groups);
endfunction

// Older urgent read to another row of the streams' bank
task automatic test_urgent_row_order();
  int delay = 400;
  int stream_bg[2] = '{2, 2};
  int x = 2 * 4 + 0;
  bit jitter;
  order_run_t run;
  sl_tb_burst older;
  sl_tb_burst first_younger;
  longint rule, t_pre, t_act, t_rd, first_rd;
  int younger = 0;
  void'($value$plusargs("OLDER_AT=%d", delay));
  jitter = $test$plusargs("JITTER");

  apply_reset();
  boot();
  check(address_at(0, 0, 2, 0, 5, 0) == 40'h50_0100 && address_at(0, 0, 2, 0, 5, 1) == 40'h50_1100,
        "row 5 of bank group 2, bank 0, rank 0 is not at 0x50_0100 + 0x1000 x column");
  older = new(1, 0, address_at(0, 0, 2, 0, 9, 5), 1, 5, 1, 0);
  older.streaming = 1;
  check(older.addr == 40'h90_5100, $sformatf(
        "row 9, column 5 of X at 0x%0h, not 0x90_5100", older.addr));
  order_run(stream_bg, older, delay, jitter, run);

  // Bank X on the DFI
  rule  = order_rule_from(older);
  t_pre = row_command_at(0, `SL_CMD_PRE, 0, x, -1, older.t_accept);
  t_act = t_pre < 0 ? -1 : row_command_at(0, `SL_CMD_ACT, 0, x, 9, t_pre);
  t_rd  = order_rd_after(fold_of(older.addr), older.t_accept);
  foreach (order_reads[i]) begin
    longint rd;
    if (!order_younger(order_reads[i], older)) continue;
    rd = order_rd_after(fold_of(order_reads[i].addr), order_reads[i].t_accept);
    if (rd < rule || t_pre >= 0 && rd > t_pre) continue;
    if (younger == 0 || rd < first_rd) begin
      first_rd = rd;
      first_younger = order_reads[i];
    end
    younger++;
  end

  $display(
      "[tb] row-9 read accepted in cycle %0d (%0d cycles after the streams), bank rules from %s, PRE of X %s, ACT of row 9 %s, RD %s, first R beat %s, latency %0d; %0d RDs of younger row-5 reads between",
      older.t_accept, older.t_accept - run.start, order_at(rule, older.t_accept), order_at(
      t_pre, older.t_accept), order_at(t_act, older.t_accept), order_at(t_rd, older.t_accept),
      order_at(older.t_first_valid, older.t_accept), older.latency, younger);
  order_report_streams(run);

  check(older.done && older.latency >= 0 && older.latency <= 192, $sformatf(
        "row-9 read answered %0d cycles after its AR, limit 192", older.latency));
  check(older.t_first_valid >= 0 && older.t_first_valid < run.stop, $sformatf(
        "row-9 read answered in cycle %0d, not while the streams ran (to cycle %0d)",
        older.t_first_valid,
        run.stop
        ));
  check(younger == 0, $sformatf(
        "%0d RDs to X for row-5 reads younger than the row-9 read from cycle %0d to the PRE of X (%s)%s",
        younger,
        rule,
        order_at(
            t_pre, older.t_accept
        ),
        order_first(
            first_younger, first_rd
        )
        ));
  check(t_pre >= 0 && t_act > t_pre && t_rd > t_act, $sformatf(
        "X did not take PRE, ACT of row 9 and the row-9 RD in order (%0d, %0d, %0d)",
        t_pre,
        t_act,
        t_rd
        ));
  check_port_counters(6'h07);
endtask

// Older read to rank 1 while the streams hit rank 0
// Kind 0 has both streams on X, kind 1 moves port 2 to bank group 3 so that the RDs alternate
// between two banks, and kind 2 makes the older read a best-effort read of port 4.
task automatic test_urgent_rank_order(int kind);
  int stream_bg[2] = '{2, kind == 1 ? 3 : 2};
  int y = 5 * 4 + 0;
  int port = kind == 2 ? 4 : 1;
  order_run_t run;
  sl_tb_burst older;
  sl_tb_burst first_younger;
  longint rule, t_act, t_rd, from, end_rd, first_rd;
  int younger = 0;
  int older_rds = 0;

  apply_reset();
  boot();
  older = new(port, 0, address_at(0, 1, 5, 0, 9, 5), 1, 5, 1, 0);
  older.streaming = kind != 2;
  check(older.addr == 40'h98_5280, $sformatf(
        "rank 1, bank group 5, bank 0, row 9, column 5 at 0x%0h, not 0x98_5280", older.addr));
  order_run(stream_bg, older, 400, $test$plusargs("JITTER"), run);

  // Rank-0 RDs once the older read's RD needs only the rank switch
  rule  = order_rule_from(older);
  t_act = row_command_at(0, `SL_CMD_ACT, 1, y, 9, older.t_accept);
  t_rd  = order_rd_after(fold_of(older.addr), older.t_accept);
  from  = t_act < 0 ? rule : t_act + u_ddr0.t_rcd;
  if (kind != 2 && rule > from) from = rule;
  end_rd = t_rd < 0 ? run.stop : t_rd;
  foreach (order_reads[i]) begin
    longint rd = order_rd_after(fold_of(order_reads[i].addr), order_reads[i].t_accept);
    if (rd < from || rd >= end_rd) continue;
    if (!order_younger(order_reads[i], older)) begin
      older_rds++;
      continue;
    end
    if (younger == 0 || rd < first_rd) begin
      first_rd = rd;
      first_younger = order_reads[i];
    end
    younger++;
  end

  $display(
      "[tb] rank-1 read of port %0d accepted in cycle %0d (%0d cycles after the streams), ACT %s, RD %s, first R beat %s, latency %0d; from %s to its RD %0d RDs on rank 0, %0d of them for younger reads",
      port, older.t_accept, older.t_accept - run.start, order_at(t_act, older.t_accept), order_at(
      t_rd, older.t_accept), order_at(older.t_first_valid, older.t_accept), older.latency,
      order_at(from, older.t_accept), older_rds + younger, younger);
  order_report_streams(run);

  check(older.t_first_valid >= 0 && older.t_first_valid < run.stop, $sformatf(
        "rank-1 read answered in cycle %0d, not while the streams ran (to cycle %0d)",
        older.t_first_valid,
        run.stop
        ));
  check(t_act >= 0 && t_rd > t_act, $sformatf(
        "rank-1 read without its ACT and RD (%0d, %0d)", t_act, t_rd));

  // Only an urgent read has the column slot bound: one RD of another request on the other rank
  // in the cycle before its RD is legal.
  if (kind != 2) begin
    check(older.done && older.latency >= 0 && older.latency <= 192, $sformatf(
          "rank-1 read answered %0d cycles after its AR, limit 192", older.latency));
    check(younger <= 1, $sformatf(
          "%0d RDs on rank 0 for reads younger than the rank-1 read from cycle %0d (its ACT + RCD, its urgency rules binding) to its RD (%s)%s",
          younger,
          from,
          order_at(
              t_rd, older.t_accept
          ),
          order_first(
              first_younger, first_rd
          )
          ));
  end
  check_port_counters(6'h17);
endtask

task automatic run_urgent_order_test(string name, output bit found);
  found = 1;
  case (name)
    "stream_urgent_row_order":
    fork
      test_urgent_row_order();
    join
    "stream_urgent_rank_order":
    fork
      test_urgent_rank_order(0);
    join
    "stream_urgent_rank_two_banks":
    fork
      test_urgent_rank_order(1);
    join
    "stream_urgent_rank_best_effort":
    fork
      test_urgent_rank_order(2);
    join
    default: found = 0;
  endcase
endtask
