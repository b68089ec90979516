// Row-hammer control tests

function automatic bit [31:0] rh_cfg1_value(int mg_thresh, int refw_mult = 8192);
  bit [31:0] value = 0;
  value[`SL_RH_CFG1_MG_THRESH] = mg_thresh;
  value[`SL_RH_CFG1_REFW_MULT] = refw_mult;
  return value;
endfunction

// One line of each row in turn, with few reads in flight so that nearly every read opens its row
task automatic hammer_rows(int port, int sc, int rank, int bg, int ba, int rows[$], int accesses,
                           int max_outstanding = 2);
  for (int i = 0; i < accesses; i++) begin
    while (port_outstanding(port) >= max_outstanding) @(posedge clk);
    void'(read_burst(port, address_at(sc, rank, bg, ba, rows[i%rows.size()], i % 128), 1));
    @(posedge clk);
  end
  wait_idle(6'h1 << port);
endtask

function automatic int bank_index(int rank, int bg, int ba);
  return rank * 32 + bg * 4 + ba;
endfunction

// The victim refreshes of every bank match the frequent-row tables fed with the same ACTs
function automatic void check_tracker(int sc);
  for (int b = 0; b < 64; b++) begin
    int triggers = sc ? u_ddr1.mg_triggers[b] : u_ddr0.mg_triggers[b];
    int seen = sc ? u_ddr1.victim_refreshes[b] : u_ddr0.victim_refreshes[b];
    check(triggers == seen, $sformatf(
          "subchannel %0d bank %0d: %0d victim refreshes, the tracker expects %0d",
          sc,
          b,
          seen,
          triggers
          ));
  end
endfunction

function automatic void report_bank(string what, int sc, int b);
  $display(
      "[tb] %s: subchannel %0d bank %0d: %0d ACTs, %0d RFMsb, %0d victim refreshes (tracker %0d), hammer max %0d of %0d",
      what, sc, b, sc ? u_ddr1.act_count[b] : u_ddr0.act_count[b],
      sc ? u_ddr1.rfm_count[b] : u_ddr0.rfm_count[b],
      sc ? u_ddr1.victim_refreshes[b] : u_ddr0.victim_refreshes[b],
      sc ? u_ddr1.mg_triggers[b] : u_ddr0.mg_triggers[b],
      sc ? u_ddr1.hammer_max : u_ddr0.hammer_max,
      sc ? u_ddr1.hammer_threshold : u_ddr0.hammer_threshold);
endfunction

// Mitigation seen on one bank of subchannel 0 and its counters
task automatic finish_hammer(int b, bit expect_victims = 1, bit exact_tracker = 1);
  wait_dram_idle();
  repeat (500) @(posedge clk);
  report_bank("hammered bank", 0, b);
  check(u_ddr0.rfm_count[b] > 0, "no RFMsb covered the hammered bank");
  if (expect_victims)
    check(u_ddr0.victim_refreshes[b] > 0, "no victim refresh on the hammered bank");
  if (exact_tracker) begin
    check_tracker(0);
    check_tracker(1);
  end
  check_bank_counters();
  report_maintenance();
  check_port_counters();
endtask

// ---------------------------------------------------------------------------
// Hammer patterns

typedef enum {
  HAMMER_SINGLE,
  HAMMER_DOUBLE,
  HAMMER_MANY
} hammer_pattern_e;

task automatic test_rh_pattern(hammer_pattern_e pattern);
  int rows[$];
  int b = bank_index(0, 1, 2);
  rh_cfg1 = rh_cfg1_value(16);
  apply_reset();
  boot();
  case (pattern)
    HAMMER_SINGLE: begin
      rows = '{512, 640};
      hammer_rows(5, 0, 0, 1, 2, rows, 600);
    end
    HAMMER_DOUBLE: begin
      rows = '{511, 513};
      hammer_rows(5, 0, 0, 1, 2, rows, 600);
    end
    default: begin
      // Twenty rows in turn keep every count of the table at 0 or 1
      for (int i = 0; i < 20; i++) rows.push_back(1024 + 2 * i);
      hammer_rows(5, 0, 0, 1, 2, rows, 800);
      report_bank("twenty rows in turn", 0, b);

      // One row between each of seventeen others
      rows.delete();
      for (int i = 0; i < 17; i++) begin
        rows.push_back(2048);
        rows.push_back(2050 + 2 * i);
      end
      hammer_rows(5, 0, 0, 1, 2, rows, 680);
    end
  endcase
  finish_hammer(b);
endtask

// ---------------------------------------------------------------------------
// Refresh management against streaming row hits

sl_tb_burst hit_stream_bursts[$];

// The slowest streaming read and the maintenance of subchannel 0 during its wait
function automatic void report_slowest_stream();
  sl_tb_burst worst;
  foreach (hit_stream_bursts[i])
  if (hit_stream_bursts[i].latency >= 0 && (worst == null || hit_stream_bursts[i].latency > worst.latency))
    worst = hit_stream_bursts[i];
  if (worst == null) return;
  $display("[tb] slowest streaming read: %s, AR at %0d, first R at %0d", worst.describe(),
           worst.t_accept, worst.t_first_valid);
  foreach (u_ddr0.maint_log[i])
  if (u_ddr0.maint_log[i].t >= worst.t_accept - 60 && u_ddr0.maint_log[i].t <= worst.t_first_valid)
    $display(
        "[tb]   cycle %0d: command %0d rank %0d ab %0d ba %0d",
        u_ddr0.maint_log[i].t,
        u_ddr0.maint_log[i].cmd,
        u_ddr0.maint_log[i].rank,
        u_ddr0.maint_log[i].ab,
        u_ddr0.maint_log[i].ba
    );
endfunction

// An RFMsb that is not forced (its banks below RAA_MMT) waits while a streaming read to one of its
// banks is queued. A read counts as queued from 14 cycles after its AR (queue entry plus the wait
// for its port's slot) until three cycles before its RD on the DFI, and the RFMsb was chosen two
// cycles before its own DFI cycle.
function automatic int rfm_beside_streams(int rank, int ba);
  int n = 0;
  longint rd_time[bit [30:0]][$];
  foreach (u_ddr0.trace[i])
  if (u_ddr0.trace[i].cmd == `SL_CMD_RD) rd_time[u_ddr0.trace[i].fold].push_back(u_ddr0.trace[i].t);
  foreach (hit_stream_bursts[j]) begin
    sl_tb_burst b = hit_stream_bursts[j];
    bit [30:0] fold = fold_of(b.addr);
    longint rd = -1;
    if (!rd_time.exists(fold)) continue;
    foreach (rd_time[fold][k])
    if (rd_time[fold][k] > b.t_accept) begin
      rd = rd_time[fold][k];
      break;
    end
    if (rd < 0) continue;
    foreach (u_ddr0.maint_log[i]) begin
      longint t = u_ddr0.maint_log[i].t;
      if (u_ddr0.maint_log[i].cmd != `SL_CMD_RFM || u_ddr0.maint_log[i].rank != rank ||
          u_ddr0.maint_log[i].ba != ba || u_ddr0.maint_log[i].count >= u_ddr0.raa_mmt)
        continue;
      if (b.t_accept + 14 <= t - 2 && t - 2 <= rd - 3) begin
        n++;
        if (n <= 5)
          $display(
              "[tb] RFMsb at %0d (activation count %0d) while %s waits, AR at %0d, RD at %0d",
              t,
              u_ddr0.maint_log[i].count,
              b.describe(),
              b.t_accept,
              rd
          );
      end
    end
  end
  return n;
endfunction

task automatic stream_hits(int port, int sc, int rank, int bg, int ba, int row, int period,
                           int max_outstanding);
  int column = 4 * port;
  while (maint_traffic) begin
    sl_tb_burst b;
    while (maint_traffic && port_outstanding(port) >= max_outstanding) @(posedge clk);
    if (!maint_traffic) break;
    b = new(port, 0, address_at(sc, rank, bg, ba, row, column), 1, 5, 1, port);
    b.streaming = 1;
    submit(b);
    hit_stream_bursts.push_back(b);
    column = (column + 1) % 128;
    repeat (period) @(posedge clk);
  end
endtask

task automatic host_row_misses(int port, int sc, int rank, int bg, int ba, int first_row,
                               int write_pct);
  while (maint_traffic) begin
    bit [39:0] where;
    while (maint_traffic && port_outstanding(port) >= 2) @(posedge clk);
    if (!maint_traffic) break;
    where = address_at(sc, rank, bg, ba, first_row + $urandom_range(63, 0), $urandom_range(127, 0));
    if ($urandom_range(99, 0) < write_pct) void'(write_burst(port, where, 1));
    else void'(read_burst(port, where, 1));
    @(posedge clk);
  end
endtask

// Streaming reads hit bank A at a fifth of the bank's rate while host reads open other rows of it,
// so that its activation count keeps reaching RAA_IMT. No frame windows are opened, because the
// latency budget has no all-bank refresh in front of a streaming read.
task automatic test_rh_stream_rfm();
  int cycles = 40000;
  int b = bank_index(0, 0, 0);
  int from;
  void'($value$plusargs("CYCLES=%d", cycles));
  apply_reset();
  boot();
  from = u_ddr0.maint_log.size();
  u_ddr0.trace_on = 1;
  maint_traffic = 1;
  for (int p = 0; p < 4; p++)
  fork
    automatic int port = p;
    stream_hits(port, 0, 0, 0, 0, 200, 27, 4);
  join_none
  fork
    host_row_misses(5, 0, 0, 0, 0, 800, 0);
    host_row_misses(4, 0, 0, 0, 0, 900, 0);
  join_none
  repeat (cycles) @(posedge clk);
  stop_traffic();
  disable fork;
  $display("[tb] streaming requests %0d, worst AR-to-first-R latency %0d cycles (target 192)",
           model.streaming_count, model.streaming_worst);
  report_slowest_stream();
  check(rfm_beside_streams(0, 0) == 0,
        "RFMsb that is not forced issued while a streaming read to its banks was queued");
  $display("[tb] bank address 0 of rank 0: %0d RFMsb, %0d REFsb", u_ddr0.maint_count(
           from, `SL_CMD_RFM, 0, 0), u_ddr0.maint_count(from, `SL_CMD_REF, 0, 0));
  check(model.streaming_count > 0, "no streaming request measured");
  check(model.streaming_worst <= 192, $sformatf(
        "streaming latency %0d cycles exceeds 192", model.streaming_worst));
  finish_hammer(b, 0, 1);
endtask

// DEBIT_CAP 1 forces the REFsb of every bank address at each timer tick, while host reads keep
// the activation count of the hit bank reaching RAA_IMT, so RFMsb fall due around ticks. An RFMsb
// must never start when the tick falls before it ends, because the REFsb then goes first in its
// place. Ticks come from the idle round, and four cycles either side are left out. The RFM
// thresholds keep their reset values, on which the latency budget relies.
task automatic test_rh_rfm_ref_stack();
  int cycles = 80000;
  int refi = tim_value[6][15:0];
  int b = bank_index(0, 0, 0);
  int from;
  longint closest = 1 << 30;
  longint idle_ref[4];
  longint first_tick;
  void'($value$plusargs("CYCLES=%d", cycles));
  ref_cfg = ref_cfg_value(1, 1, 0);
  apply_reset();
  boot();
  for (int ba = 0; ba < 4; ba++) first_refresh(0, 0, ba, idle_ref[ba]);
  first_tick = idle_ref[0];
  for (int ba = 1; ba < 4; ba++) if (idle_ref[ba] < first_tick) first_tick = idle_ref[ba];

  from = u_ddr0.maint_log.size();
  u_ddr0.trace_on = 1;
  maint_traffic = 1;
  for (int p = 0; p < 4; p++)
  fork
    automatic int port = p;
    stream_hits(port, 0, 0, 0, 0, 200, 27, 4);
  join_none
  fork
    host_row_misses(5, 0, 0, 0, 0, 800, 0);
    host_row_misses(4, 0, 0, 0, 0, 900, 0);
  join_none
  repeat (cycles) @(posedge clk);
  stop_traffic();
  disable fork;

  for (int i = from; i < u_ddr0.maint_log.size(); i++) begin
    longint t = u_ddr0.maint_log[i].t;
    longint next_tick;
    if (u_ddr0.maint_log[i].cmd != `SL_CMD_RFM || u_ddr0.maint_log[i].rank != 0) continue;
    next_tick = first_tick + refi * ((t - first_tick + refi - 1) / refi);
    if (next_tick - t < closest) closest = next_tick - t;
    check(!(next_tick > t + 4 && next_tick <= t + u_ddr0.t_rfmsb - 4), $sformatf(
          "RFMsb of rank 0 bank address %0d at %0d ends after the tick at %0d that forces its REFsb",
          u_ddr0.maint_log[i].ba,
          t,
          next_tick
          ));
  end
  $display("[tb] streaming requests %0d, worst AR-to-first-R latency %0d cycles (target 192)",
           model.streaming_count, model.streaming_worst);
  report_slowest_stream();
  check(rfm_beside_streams(0, 0) == 0,
        "RFMsb that is not forced issued while a streaming read to its banks was queued");
  $display("[tb] rank 0: %0d RFMsb, the closest %0d cycles before a tick, %0d REFsb",
           u_ddr0.maint_count(from, `SL_CMD_RFM, 0, 0), closest, u_ddr0.maint_count(
           from, `SL_CMD_REF, 0, 0));
  check(u_ddr0.maint_count(from, `SL_CMD_REF, 0, 0) > 0, "no REFsb of rank 0");
  check(model.streaming_worst <= 192, $sformatf(
        "streaming latency %0d cycles exceeds 192", model.streaming_worst));
  finish_hammer(b, 0, 1);
endtask

// ---------------------------------------------------------------------------
// Victim refresh with no mitigation slot and one requester

task automatic program_slots(bit [31:0] slot_word, int frame_len);
  bit [31:0] cfg = `SL_QOS_CFG_RESET;
  cfg[`SL_QOS_CFG_FRAME_LEN] = frame_len;
  csr_write(`SL_CSR_QOS_CFG, cfg);
  for (int i = 0; i < 8; i++) csr_write(`SL_CSR_QOS_SLOT0 + 4 * i, slot_word);
  csr_write(`SL_CSR_QOS_COMMIT, 32'h1);
  csr_poll(`SL_CSR_STATUS, 32'h1 << `SL_STATUS_QOS_PENDING, 32'h0);
endtask

task automatic test_rh_no_slot();
  int rows[$] = '{700, 760};
  int b = bank_index(0, 3, 1);
  int earlier;
  rh_cfg1 = rh_cfg1_value(16);
  apply_reset();
  boot();

  // Every slot free
  program_slots(32'h0, 64);
  earlier = u_ddr0.victim_refreshes[b];
  hammer_rows(5, 0, 0, 3, 1, rows, 300);
  $display("[tb] empty slot table: %0d victim refreshes", u_ddr0.victim_refreshes[b] - earlier);
  check(u_ddr0.victim_refreshes[b] > earlier, "no victim refresh with an empty slot table");

  // One slot, owned by an idle streaming port
  program_slots(32'h1, 1);
  earlier = u_ddr0.victim_refreshes[b];
  hammer_rows(5, 0, 0, 3, 1, rows, 300);
  $display("[tb] one slot of an idle port: %0d victim refreshes",
           u_ddr0.victim_refreshes[b] - earlier);
  check(u_ddr0.victim_refreshes[b] > earlier, "no victim refresh with one slot of an idle port");

  // Back to the reset table, whose mitigation slots take the charges still pending
  program_slots(`SL_QOS_SLOT_RESET, 64);
  hammer_rows(5, 0, 0, 3, 1, rows, 200);
  finish_hammer(b);
endtask

// ---------------------------------------------------------------------------
// Table clear at the refresh window

// With tREFW at 8 intervals, 20 ACTs to a row between idle gaps longer than tREFW never reach
// M = 32, however the clears fall. 70 ACTs in less than tREFW span at most two table periods,
// so one of them holds at least 35 and triggers.
task automatic test_rh_table_clear();
  int refi = tim_value[6][15:0];
  int refw = 8 * refi;
  int rows[$] = '{1300, 1400};
  int b = bank_index(0, 5, 3);
  longint start;
  rh_cfg1 = rh_cfg1_value(32, 8);
  apply_reset();
  boot();
  for (int burst = 0; burst < 4; burst++) begin
    hammer_rows(5, 0, 0, 5, 3, rows, 40);
    repeat (refw + refi) @(posedge clk);
  end
  wait_dram_idle();
  $display("[tb] four bursts of 20 ACTs per row, tREFW apart: %0d victim refreshes",
           u_ddr0.victim_refreshes[b]);
  check(u_ddr0.victim_refreshes[b] == 0, $sformatf(
        "%0d victim refreshes although no row reached M between table clears",
        u_ddr0.victim_refreshes[b]
        ));

  start = cycle;
  hammer_rows(5, 0, 0, 5, 3, rows, 140);
  $display("[tb] 70 ACTs per row in %0d cycles: %0d victim refreshes", cycle - start,
           u_ddr0.victim_refreshes[b]);
  check(cycle - start < refw, "the second hammer took longer than tREFW");
  finish_hammer(b, 1, 0);
endtask

// ---------------------------------------------------------------------------
// Self-refresh with refresh management pending

// Streaming hits on bank A keep its RFMsb waiting while host reads of two other rows push its
// activation count past RAA_IMT (4 here) and trigger victim refreshes. SR_REQ comes as soon as the
// device model sees an RFMsb due (rounds 0 and 1) or a victim refresh pending (round 2), and the
// RFMsb or victim refresh waits until the rank has left self-refresh.
task automatic test_rh_self_refresh();
  int b = bank_index(0, 4, 1);
  int rows[$] = '{1800, 1900};
  bit [31:0] cfg0 = `SL_RH_CFG0_RESET;
  cfg0[`SL_RH_CFG0_RAA_IMT] = 4;
  rh_cfg0 = cfg0;
  rh_cfg1 = rh_cfg1_value(16);

  // Three rounds take about 25,000 cycles, so a hang ends the test early
  watchdog_limit = 80000;
  apply_reset();
  boot();
  for (int round = 0; round < 3; round++) begin
    int sre = u_ddr0.sre_count + u_ddr1.sre_count;
    bit due = 0;
    maint_traffic = 1;
    for (int p = 0; p < 4; p++)
    fork
      automatic int port = p;
      stream_hits(port, 0, 0, 4, 1, 1700, 27, 4);
    join_none
    fork
      hammer_rows(5, 0, 0, 4, 1, rows, 100000);
    join_none
    repeat (1000) @(posedge clk);
    for (int waited = 0; waited < 30000 && !due; waited++) begin
      @(posedge clk);
      due = (round < 2) ? u_ddr0.raa_count[b] >= 4 : u_ddr0.mg_pending_row[b] >= 0;
    end
    check(due, $sformatf(
          "round %0d: no %s on the bank", round, round < 2 ? "RFMsb due" : "victim refresh pending"
          ));
    $display("[tb] round %0d: SR_REQ at %0d, activation count %0d, pending aggressor 0x%0h", round,
             cycle, u_ddr0.raa_count[b], u_ddr0.mg_pending_row[b]);
    csr_write(`SL_CSR_CTRL, 32'h1 | (32'h1 << `SL_CTRL_SR_REQ));
    csr_poll(`SL_CSR_STATUS, 32'h3 << `SL_STATUS_SR_ACTIVE0, 32'h3 << `SL_STATUS_SR_ACTIVE0, 2000);
    check(u_ddr0.sre_count + u_ddr1.sre_count - sre == 4, "not one SRE per rank");
    repeat (2000) @(posedge clk);
    csr_write(`SL_CSR_CTRL, 32'h1);
    csr_poll(`SL_CSR_STATUS, 32'h3 << `SL_STATUS_SR_ACTIVE0, 32'h0, 2000);
    repeat (2000) @(posedge clk);
    check(u_ddr0.srx_count + u_ddr1.srx_count == u_ddr0.sre_count + u_ddr1.sre_count,
          "SRX count differs from SRE count");
    maint_traffic = 0;
    disable fork;
    wait_idle();
  end
  finish_hammer(b);
endtask

// ---------------------------------------------------------------------------
// Reset during a victim refresh

task automatic test_rh_reset();
  sl_tb_burst w, r;
  int rows[$] = '{1600, 1700};
  int b = bank_index(0, 2, 0);
  bit found = 0;
  int from;
  rh_cfg1 = rh_cfg1_value(8);
  apply_reset();
  boot();
  u_ddr0.trace_on = 1;
  fork
    hammer_rows(5, 0, 0, 2, 0, rows, 400);
  join_none

  // The first ACT of a row next to an aggressor, then reset while it is open
  for (int waited = 0; waited < 40000 && !found; waited++) begin
    @(posedge clk);
    for (int i = 0; i < u_ddr0.trace.size(); i++)
    if (u_ddr0.trace[i].cmd == `SL_CMD_ACT && u_ddr0.trace[i].bank == b % 32 &&
        u_ddr0.trace[i].addr inside {1599, 1601, 1699, 1701})
      found = 1;
    if (!found) u_ddr0.trace.delete();
  end
  check(found, "no victim ACT seen");
  $display("[tb] reset two cycles after a victim ACT, %0d victim ACTs so far", u_ddr0.victim_acts);
  repeat (2) @(posedge clk);
  disable fork;
  u_ddr0.trace_on = 0;
  reset_with_first_access(w, r, 40'hA0_0000);
  serve_first_access(w, r);
  hammer_rows(5, 0, 0, 2, 0, rows, 200);
  finish_hammer(b);
endtask

task automatic run_row_hammer_test(string name, output bit found);
  found = 1;
  case (name)
    "rh_single":
    fork
      test_rh_pattern(HAMMER_SINGLE);
    join
    "rh_double":
    fork
      test_rh_pattern(HAMMER_DOUBLE);
    join
    "rh_many_rows":
    fork
      test_rh_pattern(HAMMER_MANY);
    join
    "rh_stream_rfm":
    fork
      test_rh_stream_rfm();
    join
    "rh_rfm_ref_stack":
    fork
      test_rh_rfm_ref_stack();
    join
    "rh_no_slot":
    fork
      test_rh_no_slot();
    join
    "rh_table_clear":
    fork
      test_rh_table_clear();
    join
    "rh_reset":
    fork
      test_rh_reset();
    join
    "rh_self_refresh":
    fork
      test_rh_self_refresh();
    join
    default: found = 0;
  endcase
endtask
