// Aged best-effort reads beside write streams of several shapes

typedef struct {
  int sc;
  int rank;
  int bg;
  int ba;
  int row;
} shapes_bank_t;

typedef struct {
  longint t;
  int cmd;
  int cs;
  int bank;
  int addr;
  bit [30:0] fold;
} shapes_command_t;

typedef struct {
  longint t;
  int cmd;
  int rank;
  bit ab;
  int ba;
} shapes_maint_t;

typedef struct {
  int rcd;
  int rp;
  int ras;
  int ccd_l_wr;
  int wtr_l;
  int rtp;
  int wr;
  int rfcsb;
  int rfmsb;
} shapes_timing_t;

// Terms of a read's bound that depend on the shape of the stream
typedef struct {
  int admission;
  int drain;
  int extra;
  bit same_bank;
  bit partial;
} shapes_bound_t;

class shapes_read;
  sl_tb_burst b;
  shapes_bank_t bank;
  int row;
  int trace_from;
  string what;
endclass

// Expected image of every line written, in submission order
bit [511:0] shapes_image[bit [33:0]];

// Stream lines by fold, with the port that writes them
int shapes_stream_port[bit [30:0]];

// Stream writes in submission order, their banks, and the DFI cycle of each one's WR
sl_tb_burst shapes_writes[$];
shapes_bank_t shapes_write_bank[$];
bit shapes_write_partial[$];
longint shapes_wr_time[$];
int shapes_match_from[2];
shapes_bank_t shapes_stream_banks[$];
bit shapes_stream_rows[string];

// Merge reads of the last matched subchannel, by trace position, with their write
int shapes_trace_merge[int];

bit shapes_streams_on = 0;
int shapes_stream_writes[6];
shapes_timing_t shapes_timing;
int shapes_be_cap;
int shapes_wr_cap;
int shapes_min_burst;

// Figures
int shapes_answered = 0;
int shapes_refresh_after_cap = 0;
int shapes_past_cap = 0;
int shapes_refresh_early = 0;
int shapes_worst = 0;
int shapes_worst_bound = 0;
shapes_read shapes_overdue[$];

// ---------------------------------------------------------------------------
// Traces of either subchannel

function automatic int shapes_trace_size(int sc);
  return sc ? u_ddr1.trace.size() : u_ddr0.trace.size();
endfunction

function automatic shapes_command_t shapes_trace_at(int sc, int i);
  shapes_command_t c;
  if (sc) begin
    c.t = u_ddr1.trace[i].t;
    c.cmd = u_ddr1.trace[i].cmd;
    c.cs = u_ddr1.trace[i].cs;
    c.bank = u_ddr1.trace[i].bank;
    c.addr = u_ddr1.trace[i].addr;
    c.fold = u_ddr1.trace[i].fold;
  end else begin
    c.t = u_ddr0.trace[i].t;
    c.cmd = u_ddr0.trace[i].cmd;
    c.cs = u_ddr0.trace[i].cs;
    c.bank = u_ddr0.trace[i].bank;
    c.addr = u_ddr0.trace[i].addr;
    c.fold = u_ddr0.trace[i].fold;
  end
  return c;
endfunction

function automatic int shapes_maint_size(int sc);
  return sc ? u_ddr1.maint_log.size() : u_ddr0.maint_log.size();
endfunction

function automatic shapes_maint_t shapes_maint_at(int sc, int i);
  shapes_maint_t m;
  if (sc) begin
    m.t = u_ddr1.maint_log[i].t;
    m.cmd = u_ddr1.maint_log[i].cmd;
    m.rank = u_ddr1.maint_log[i].rank;
    m.ab = u_ddr1.maint_log[i].ab;
    m.ba = u_ddr1.maint_log[i].ba;
  end else begin
    m.t = u_ddr0.maint_log[i].t;
    m.cmd = u_ddr0.maint_log[i].cmd;
    m.rank = u_ddr0.maint_log[i].rank;
    m.ab = u_ddr0.maint_log[i].ab;
    m.ba = u_ddr0.maint_log[i].ba;
  end
  return m;
endfunction

function automatic bit shapes_same_bank(shapes_bank_t a, shapes_bank_t b);
  return a.sc == b.sc && a.rank == b.rank && a.bg == b.bg && a.ba == b.ba;
endfunction

function automatic bit shapes_on_bank(shapes_command_t c, shapes_bank_t bank);
  return c.cs[bank.rank] && c.bank == bank.bg * 4 + bank.ba;
endfunction

// A REF or RFM that covers the bank, or another one of its rank
function automatic bit shapes_covers(shapes_maint_t m, shapes_bank_t bank);
  return m.rank == bank.rank && (m.ab || m.ba == bank.ba);
endfunction

function automatic string shapes_where(shapes_bank_t bank, int row);
  return
      $sformatf("sc %0d rank %0d bg %0d ba %0d row %0d", bank.sc, bank.rank, bank.bg, bank.ba, row);
endfunction

function automatic bit [39:0] shapes_address(shapes_bank_t bank, int row, int col);
  return address_at(bank.sc, bank.rank, bank.bg, bank.ba, row, col);
endfunction

function automatic int shapes_writes_outstanding(int port);
  case (port)
    0: return u_axi0.outstanding_writes();
    1: return u_axi1.outstanding_writes();
    2: return u_axi2.outstanding_writes();
    3: return u_axi3.outstanding_writes();
    4: return u_axi4.outstanding_writes();
    default: return u_axi5.outstanding_writes();
  endcase
endfunction

// ---------------------------------------------------------------------------
// Setup, stream and read-back

task automatic shapes_setup(int be_cap, int wr_cap);
  bit [31:0] cfg0 = `SL_SCHED_CFG0_RESET;
  bit [31:0] cfg1 = `SL_SCHED_CFG1_RESET;
  bit [31:0] cfg2 = `SL_SCHED_CFG2_RESET;
  watchdog_limit = 60000;
  apply_reset();
  boot();
  cfg1[`SL_SCHED_BE_CAP] = be_cap;
  cfg2[`SL_SCHED_WR_CAP] = wr_cap;
  csr_write(`SL_CSR_SCHED_CFG1, cfg1);
  csr_write(`SL_CSR_SCHED_CFG2, cfg2);
  shapes_be_cap = be_cap;
  shapes_wr_cap = wr_cap;
  shapes_min_burst = cfg0[`SL_SCHED_WR_MIN_BURST];
  shapes_timing.rcd = tim_value[0][`SL_TIM0_RCD];
  shapes_timing.rp = tim_value[0][`SL_TIM0_RP];
  shapes_timing.ras = tim_value[0][`SL_TIM0_RAS];
  shapes_timing.ccd_l_wr = tim_value[2][`SL_TIM2_CCD_L_WR];
  shapes_timing.wtr_l = tim_value[2][`SL_TIM2_WTR_L];
  shapes_timing.rtp = tim_value[2][`SL_TIM2_RTP];
  shapes_timing.wr = tim_value[3][`SL_TIM3_WR];
  shapes_timing.rfcsb = tim_value[4][`SL_TIM4_RFCSB];
  shapes_timing.rfmsb = tim_value[4][`SL_TIM4_RFMSB];
  shapes_image.delete();
  shapes_stream_port.delete();
  shapes_writes.delete();
  shapes_write_bank.delete();
  shapes_wr_time.delete();
  shapes_match_from = '{-1, -1};
  shapes_overdue.delete();
  foreach (shapes_stream_writes[p]) shapes_stream_writes[p] = 0;
  shapes_answered = 0;
  shapes_refresh_after_cap = 0;
  shapes_past_cap = 0;
  shapes_refresh_early = 0;
  case_checks = 0;
  shapes_stream_banks.delete();
  shapes_stream_rows.delete();
  shapes_write_partial.delete();
  shapes_worst = 0;
  shapes_worst_bound = 0;
  u_ddr0.trace.delete();
  u_ddr1.trace.delete();
  u_ddr0.trace_on = 1;
  u_ddr1.trace_on = 1;
  $display("[tb] BE_CAP %0d WR_CAP %0d WR_MIN_BURST %0d, tREFI %0d", be_cap, wr_cap,
           shapes_min_burst, tim_value[6][`SL_TIM6_REFI]);
endtask

// Full-line writes of known data to every line the test reads or streams, all written to the
// DRAM before the streams start, so that the aged reads go to the DRAM
task automatic shapes_preload(bit [39:0] lines[$]);
  foreach (lines[i]) begin
    sl_tb_burst b;
    while (port_outstanding(4) >= 16) @(posedge clk);
    b = write_burst(4, lines[i]);
    shapes_image[lines[i][39:6]] = merged_line('0, b);
  end
  wait_dram_idle();
endtask

// Stream lines of one port: cols columns from first_col of each row, rows taken in runs of run
// writes
function automatic void shapes_stream_lines(int port, shapes_bank_t bank, int rows[$],
                                            int first_col, int cols, ref bit [39:0] lines[$]);
  foreach (rows[r])
  for (int c = 0; c < cols; c++) begin
    bit [39:0] addr = shapes_address(bank, rows[r], first_col + c);
    lines.push_back(addr);
    shapes_stream_port[fold_of(addr)] = port;
  end
endfunction

// Single-line writes keeping outstanding writes of the port, with strobes drawn per write
// between strobe_low and strobe_high percent of the bytes
task automatic shapes_stream(int port, shapes_bank_t bank, int rows[$], int run, int first_col,
                             int cols, int outstanding, int strobe_low, int strobe_high);
  int n = 0;
  bit known = 0;
  foreach (shapes_stream_banks[i]) if (shapes_same_bank(shapes_stream_banks[i], bank)) known = 1;
  if (!known) shapes_stream_banks.push_back(bank);
  foreach (rows[r]) shapes_stream_rows[shapes_where(bank, rows[r])] = 1;
  while (shapes_streams_on) begin
    sl_tb_burst b;
    bit [39:0] addr;
    bit full;
    while (shapes_streams_on && shapes_writes_outstanding(port) >= outstanding) @(posedge clk);
    if (!shapes_streams_on) break;
    if (shapes_match_from[bank.sc] < 0) shapes_match_from[bank.sc] = shapes_trace_size(bank.sc);
    addr = shapes_address(bank, rows[(n/run)%rows.size()], first_col + n % cols);
    b = new(port, 1, addr, 1, 5, 1, $urandom);
    b.fill_random($urandom_range(strobe_high, strobe_low));
    full = 1;
    foreach (b.strb[k]) if (b.strb[k] != '1) full = 0;
    submit(b);
    shapes_writes.push_back(b);
    shapes_write_bank.push_back(bank);
    shapes_write_partial.push_back(!full);
    shapes_wr_time.push_back(-1);
    shapes_image[addr[39:6]] = merged_line(shapes_image[addr[39:6]], b);
    shapes_stream_writes[port]++;
    n++;
  end
endtask

// Every written line read back once the streams have stopped and every write is admitted
task automatic shapes_read_back(int port);
  sl_tb_burst reads[$];
  bit [511:0] expected[$];
  wait_idle();
  foreach (shapes_image[line]) begin
    while (port_outstanding(port) >= 8) @(posedge clk);
    reads.push_back(read_burst(port, {line, 6'd0}));
    expected.push_back(shapes_image[line]);
  end
  wait_idle();
  foreach (reads[i]) check_line_read(reads[i], expected[i], 2'b00, "read-back after the streams");
  $display("[tb] %0d lines read back", reads.size());
endtask

// ---------------------------------------------------------------------------
// Aged reads

// Bound of an aged read from its AR acceptance to its first R beat (Interface specification,
// Command choice, the steady stream of writes to the open row of a best-effort read's bank):
//   admission   AR acceptance to queue entry, per shape
//   BE_CAP + 1  the read is past its cap from the cycle after its age reaches BE_CAP
//   drain       with the stream on the read's bank, the writes older than the read hold it, at
//               most the 32 entries of the write queue: the n of them written after its earliest
//               cap, and the WRs of younger writes picked before the hold applies, each
//               CCD_L_WR after the one before (per shape, with merge reads for partial writes).
//               Each drain issues at least WR_MIN_BURST of them, and each of the ceil(n /
//               WR_MIN_BURST) drain starts adds up to 4 cycles (the drain ends in the cycle after
//               its WR_MIN_BURST-th WR, the next starts in the following cycle, and its first WR
//               takes the two pick stages). With the stream on another bank no write is older
//               than the read on its bank, so no drain starts again for it, and the drain in
//               progress ends after at most WR_MIN_BURST more WRs, one picked before its end
//               still issuing.
//   WR          the PRE follows once the last WR's write recovery has passed
//   RP + RCD    PRE to ACT and ACT to RD of the read's row
//   3 x 2       the two pick stages of the PRE, ACT and RD
//   19          RD on the DFI to the first R beat: the device model's read latency (8) and the
//               1 + 2 + 3 + 3 + 2 cycles after it (Streaming latency, Unloaded path)
// With the stream on another bank the read needs no write recovery, but other reads wait during
// a drain, so its PRE, ACT and RD follow the drain's last WR, and the RD also waits WTR_L after
// it. At reset timing the same-bank bound of full-line writes is admission + BE_CAP + 57 + 8 n +
// 4 ceil(n / 4).
localparam int shapes_drain_start = 4;
localparam int shapes_queue_depth = 32;

function automatic int shapes_read_path();
  return u_ddr0.read_latency + 1 + 2 + 3 + 3 + 2;
endfunction

// Drain term for n WRs ahead of the read on its bank
function automatic int shapes_drain_term(shapes_bound_t p, int writes);
  int starts = (writes + shapes_min_burst - 1) / shapes_min_burst * shapes_drain_start;
  int each;
  int batch;
  if (!p.same_bank) return p.drain;
  if (!p.partial) return writes * shapes_timing.ccd_l_wr + starts;

  // Partial writes: each WR waits for its own merge read, which waits WTR_L after a WR of the
  // bank group and is back and decoded within the 19 cycles of the RD-to-R path, or the drain
  // first issues the merge reads of all older writes (at most the 32 entries of the write queue,
  // two cycles apart) and its WRs follow the last of them
  each  = writes * (shapes_timing.wtr_l + shapes_read_path());
  batch = shapes_queue_depth * 2 + shapes_read_path() + writes * shapes_timing.ccd_l_wr;
  return (each > batch ? each : batch) + starts;
endfunction

function automatic int shapes_base_bound(shapes_bound_t p, int writes);
  int after_drain;
  int row_path = shapes_timing.rp + shapes_timing.rcd + 3 * 2;
  int drain = shapes_drain_term(p, writes);
  if (p.same_bank) after_drain = drain + shapes_timing.wr + row_path;
  else
    after_drain = drain + (shapes_timing.wtr_l + 2 > row_path ? shapes_timing.wtr_l + 2 : row_path);
  return p.admission + shapes_be_cap + 1 + after_drain + shapes_read_path() + p.extra;
endfunction

// Each REF or RFM that covers the read's bank in its wait adds the closing of its set (Refresh,
// Inside a frame: WR + 2 x 8 + RP + 2 = 43 at reset timing) and its tRFCsb or tRFMsb. With the
// stream on the read's bank, a command picked before the hold applies again, or an older write
// past WR_CAP, can then open a stream row ahead of the read or close the read's row after tRAS,
// and the drain cut by the refresh starts again: 2 + RAS + 2 + RP + 2 + RCD + 4 more cycles. With
// the stream on another bank it adds one drain of a write starved meanwhile with its write
// recovery. Each one of another set of the rank can stop column commands to the rank while it
// is ready to issue, for 2 cycles.
function automatic int shapes_maint_allowance(shapes_bound_t p, int covering, int others);
  int block = shapes_timing.rfcsb > shapes_timing.rfmsb ? shapes_timing.rfcsb : shapes_timing.rfmsb;
  int close = shapes_timing.wr + 2 * 8 + shapes_timing.rp + 2;
  int reopen = 2 + shapes_timing.ras + 2 + shapes_timing.rp + 2 + shapes_timing.rcd +
      shapes_drain_start;
  if (p.same_bank) return covering * (close + block + reopen) + others * 2;
  return covering * (close + block + p.drain + shapes_timing.wr) + others * 2;
endfunction

// Stream WRs of one subchannel matched to their writes. WRs to one line issue in admission
// order, the writes of a line come from one port and so are admitted in AW order, and no two
// writes of a line are open together (at most 16 outstanding and 32 queued per port against 48
// or more lines per port), so none coalesces and the k-th WR of a line belongs to its k-th write.
// A partial write's merge read waits for the WRs of the older writes to its line, so the RDs of
// a stream line are matched to its partial writes in the same way (no other read goes to a
// stream line while the streams run).
function automatic void shapes_match(int sc, ref int trace_write[int]);
  int queued [bit [30:0]][$];
  int merging[bit [30:0]][$];
  trace_write.delete();
  shapes_trace_merge.delete();
  foreach (shapes_writes[n]) begin
    shapes_wr_time[n] = -1;
    if (shapes_write_bank[n].sc != sc) continue;
    queued[fold_of(shapes_writes[n].addr)].push_back(n);
    if (shapes_write_partial[n]) merging[fold_of(shapes_writes[n].addr)].push_back(n);
  end
  if (shapes_match_from[sc] < 0) return;
  for (int i = shapes_match_from[sc]; i < shapes_trace_size(sc); i++) begin
    shapes_command_t c = shapes_trace_at(sc, i);
    int n;
    if (c.cmd == `SL_CMD_RD && merging.exists(c.fold) && merging[c.fold].size() > 0)
      shapes_trace_merge[i] = merging[c.fold].pop_front();
    if (c.cmd != `SL_CMD_WR || !queued.exists(c.fold)) continue;
    if (queued[c.fold].size() == 0) continue;
    n = queued[c.fold].pop_front();
    shapes_wr_time[n] = c.t;
    trace_write[i] = n;
  end
endfunction

// Age of stream write n against a read accepted in cycle accept: 0 older, 1 either, 2 younger.
// The read enters its queue by accept + admission. A write whose B came before the read's AR was
// admitted before it (Ordering seen by the masters). A write enters at the earliest 5 cycles after
// its AW handshake (port 3, map 1, grant 1), so one whose AW comes at accept + admission - 4 or
// later enters after the read. A write in between may be granted ahead of the read by the round
// robin, so it counts as older for the bound and is left out of the younger-write check.
function automatic int shapes_age(int n, longint accept, int admission);
  sl_tb_burst w = shapes_writes[n];
  if (w.t_done >= 0 && w.t_done < accept) return 0;
  if (w.t_accept < 0 || w.t_accept >= accept + admission - 5 + 1) return 2;
  return 1;
endfunction

function automatic shapes_read shapes_issue_read(int port, shapes_bank_t bank, int row, int col,
                                                 string what);
  shapes_read e = new();
  e.bank = bank;
  e.row = row;
  e.what = what;
  e.trace_from = shapes_trace_size(bank.sc);
  e.b = new(port, 0, shapes_address(bank, row, col), 1, 5, 1, $urandom);
  submit(e.b);
  return e;
endfunction

// Waits for an aged read while the streams go on. A read not answered within its base bound,
// with the most WRs that bound can count, plus 4,000 cycles is reported and left for
// shapes_close.
task automatic shapes_wait_read(shapes_read e, shapes_bound_t p, int stream_ports[$]);
  int most = shapes_base_bound(p, shapes_queue_depth + shapes_min_burst + 1);
  int limit = most + 4000;
  wait_accepted(e.b);
  while (!e.b.done && cycle - e.b.t_accept <= limit) @(posedge clk);
  if (!e.b.done) begin
    shapes_overdue.push_back(e);
    fail($sformatf(
         "%s (%s, AR in cycle %0d) not answered within %0d cycles while the stream goes on (bound %0d)",
         e.what,
         shapes_where(
             e.bank, e.row
         ),
         e.b.t_accept,
         limit,
         most
         ));
    return;
  end
  foreach (stream_ports[i])
    check(
        shapes_writes_outstanding(stream_ports[i]) > 0, $sformatf(
        "%s answered while the stream of port %0d had no write outstanding", e.what, stream_ports[i]
        ));
  check_line_read(e.b, shapes_image[e.b.addr[39:6]], 2'b00, e.what);
  shapes_check_read(e, p);
endtask

// Latency and command trace of an answered aged read
function automatic void shapes_check_read(shapes_read e, shapes_bound_t p);
  shapes_bank_t x = e.bank;
  bit [30:0] fold = fold_of(e.b.addr);
  longint accept = e.b.t_accept;
  longint cap_early = accept + 6 + shapes_be_cap + 1;
  longint cap_late = accept + p.admission + shapes_be_cap + 1;
  longint rd = -1, act = -1, pre = -1, last_col = -1, last_act = -1, free_at;
  longint last_wr_before_pre = -1;
  int wrs_before_cap = 0;
  int last_col_cmd = 0;
  int size = shapes_trace_size(x.sc);
  int wrs_after_cap = 0;
  bit starved = 0;
  int covering = 0, others = 0, covering_wait = 0;
  bit after_cap = 0;
  string pre_text, gap_text;
  int block = shapes_timing.rfcsb > shapes_timing.rfmsb ? shapes_timing.rfcsb : shapes_timing.rfmsb;
  int bound;
  int trace_write[int];
  longint rule_starts[$];
  longint rule_start;
  int certainly_older = 0;
  int either = 0;
  int owed = 0;
  int let_through = 0;
  int younger_in_rule = 0;
  int younger_before_rd = 0;
  int older_late = 0;
  int merges_let_through = 0;
  int acts_checked = 0;
  int acts_unserved = 0;
  longint first_unserved = -1;
  int budget = shapes_min_burst + 1;
  int restarts = 0;
  int starved_gaps = 0;
  int drain_before_cap = 0;
  longint drain_from = -1;
  longint previous_wr = -1;
  bit past_cap;
  bit refresh_early = 0;

  // The read's RD, the ACT of its row and the PRE before that ACT
  for (int i = e.trace_from; i < size && rd < 0; i++) begin
    shapes_command_t c = shapes_trace_at(x.sc, i);
    if (c.cmd == `SL_CMD_RD && c.fold == fold) rd = c.t;
  end
  case_check(rd >= 0, $sformatf("%s: no RD of its line on the DFI", e.what));
  if (rd < 0) return;
  for (int i = 0; i < size; i++) begin
    shapes_command_t c = shapes_trace_at(x.sc, i);
    if (c.t >= rd) break;
    if (shapes_on_bank(c, x) && c.cmd == `SL_CMD_ACT) act = c.t;
  end
  for (int i = 0; i < size; i++) begin
    shapes_command_t c = shapes_trace_at(x.sc, i);
    if (c.t >= act) break;
    if (!shapes_on_bank(c, x)) continue;
    if (c.cmd == `SL_CMD_PRE) pre = c.t;
  end
  for (int i = 0; i < size; i++) begin
    shapes_command_t c = shapes_trace_at(x.sc, i);
    if (c.t >= pre) break;
    if (!shapes_on_bank(c, x)) continue;
    if (c.cmd inside {`SL_CMD_RD, `SL_CMD_WR}) begin
      last_col = c.t;
      last_col_cmd = c.cmd;
    end
    if (c.cmd == `SL_CMD_ACT) last_act = c.t;
  end
  for (int i = 0; i < size; i++) begin
    shapes_command_t c = shapes_trace_at(x.sc, i);
    if (c.t >= pre) break;
    if (c.cmd == `SL_CMD_WR) last_wr_before_pre = c.t;
    if (c.cmd == `SL_CMD_WR && shapes_on_bank(c, x) && c.t >= accept && c.t < cap_early)
      wrs_before_cap++;
  end

  // Maintenance in the wait. A REF or RFM of the read's set or a stream bank's set before the
  // cap can close the bank or stop the drain, and so serve the read early.
  for (int i = 0; i < shapes_maint_size(x.sc); i++) begin
    shapes_maint_t m = shapes_maint_at(x.sc, i);
    if (m.t >= accept && m.t <= cap_late) begin
      if (shapes_covers(m, x)) refresh_early = 1;
      foreach (shapes_stream_banks[k])
      if (shapes_stream_banks[k].sc == x.sc && shapes_covers(m, shapes_stream_banks[k]))
        refresh_early = 1;
    end
    if (m.t >= rd || m.rank != x.rank) continue;
    if (shapes_covers(m, x) && m.t >= accept) covering_wait++;
    if (shapes_covers(m, x) && m.t >= cap_early) after_cap = 1;
    if (m.t + block <= cap_early) continue;
    if (shapes_covers(m, x)) covering++;
    else others++;
  end

  // Stream writes against the read's age: still to be written at its AR, and written to its
  // bank after its earliest cap
  shapes_match(x.sc, trace_write);
  foreach (shapes_writes[n]) begin
    int age;
    if (!shapes_same_bank(shapes_write_bank[n], x)) continue;
    age = shapes_age(n, accept, p.admission);
    if (age == 2 && shapes_wr_time[n] >= 0 && shapes_wr_time[n] < rd) younger_before_rd++;
    if (shapes_wr_time[n] >= 0 && shapes_wr_time[n] < accept) continue;
    if (age == 0) certainly_older++;
    if (age == 1) either++;
    if (age < 2 && shapes_wr_time[n] >= cap_early && shapes_wr_time[n] < rd) owed++;
    if (age < 2 && shapes_wr_time[n] >= cap_late && shapes_wr_time[n] < rd) older_late++;
  end
  if (owed > shapes_queue_depth) owed = shapes_queue_depth;

  // WRs of younger writes to the read's bank from the third cycle in which it needs its PRE or
  // ACT, at the latest cap_late + 2, and from the third cycle in which the bank is ready for an
  // ACT again after a refresh covering it; a WR picked before each start can issue within three
  // cycles of it (two pick stages and the PHY command register)
  rule_starts.push_back(cap_late + 2);
  for (int i = 0; i < shapes_maint_size(x.sc); i++) begin
    shapes_maint_t m = shapes_maint_at(x.sc, i);
    if (m.t < cap_early || m.t >= rd || !shapes_covers(m, x)) continue;
    rule_starts.push_back(m.t + (m.ab ? tim_value[5][15:0] : block) + 2);
  end
  foreach (trace_write[i]) begin
    shapes_command_t c = shapes_trace_at(x.sc, i);
    int n = trace_write[i];
    if (c.t < cap_early || c.t >= rd || !shapes_on_bank(c, x)) continue;
    if (shapes_age(n, accept, p.admission) < 2) continue;
    rule_start = rule_starts[0];
    foreach (rule_starts[k]) if (rule_starts[k] <= c.t) rule_start = rule_starts[k];
    if (c.t <= rule_start + 3) let_through++;
    else younger_in_rule++;
  end
  foreach (shapes_trace_merge[i]) begin
    shapes_command_t c = shapes_trace_at(x.sc, i);
    int n = shapes_trace_merge[i];
    if (c.t < cap_early || c.t >= rd || !shapes_on_bank(c, x)) continue;
    if (shapes_age(n, accept, p.admission) < 2) continue;
    rule_start = rule_starts[0];
    foreach (rule_starts[k]) if (rule_starts[k] <= c.t) rule_start = rule_starts[k];
    if (c.t <= rule_start + 3) merges_let_through++;
    else younger_in_rule++;
  end
  case_check(younger_in_rule == 0, $sformatf(
             "%s: %0d WRs or merge reads of writes younger than it went to its bank from the third cycle in which it needed its PRE or ACT (cycle %0d at the latest) to its RD (%0d)",
             e.what,
             younger_in_rule,
             cap_late + 2,
             rd
             ));

  // ACTs of a stream row of the bank while the hold applies. Each must open the row for a WR or
  // merge read of a write that can be older than the read before the bank closes again.
  for (int i = 0; i < size; i++) begin
    shapes_command_t c = shapes_trace_at(x.sc, i);
    bit served = 0;
    if (c.t >= rd) break;
    if (c.t < cap_early || c.cmd != `SL_CMD_ACT || !shapes_on_bank(c, x)) continue;
    if (!shapes_stream_rows.exists(shapes_where(x, c.addr))) continue;
    rule_start = rule_starts[0];
    foreach (rule_starts[k]) if (rule_starts[k] <= c.t) rule_start = rule_starts[k];
    if (c.t <= rule_start + 3) continue;
    acts_checked++;
    for (int j = i + 1; j < size && !served; j++) begin
      shapes_command_t next = shapes_trace_at(x.sc, j);
      int n = -1;
      if (!shapes_on_bank(next, x)) continue;
      if (next.cmd == `SL_CMD_PRE) break;
      if (trace_write.exists(j)) n = trace_write[j];
      if (shapes_trace_merge.exists(j)) n = shapes_trace_merge[j];
      if (n >= 0 && shapes_age(n, accept, p.admission) < 2) served = 1;
    end
    if (!served) begin
      acts_unserved++;
      if (first_unserved < 0) first_unserved = c.t;
    end
  end
  case_check(acts_unserved == 0, $sformatf(
             "%s: %0d ACTs of a stream row of its bank from the third cycle in which it needed its PRE or ACT (cycle %0d at the latest) to its RD (%0d) were followed by no WR or merge read of an older write before the next PRE, first in cycle %0d",
             e.what,
             acts_unserved,
             cap_late + 2,
             rd,
             first_unserved
             ));

  // The case. With BE_CAP 100 and WR_CAP 64, as in the example of Command choice, the writes
  // queued before the read on its bank are still written after its cap.
  past_cap = rd > cap_late;
  if (p.same_bank && shapes_be_cap == 100 && shapes_wr_cap == 64 && older_late == 0) past_cap = 0;
  if (refresh_early) shapes_refresh_early++;
  else if (past_cap) shapes_past_cap++;

  bound = shapes_base_bound(p, owed + let_through) + shapes_maint_allowance(p, covering, others);

  // WRs of the subchannel from the latest cycle at which the read is past its cap to its RD,
  // other than those of writes that can be older than the read on its bank: the drain in
  // progress issues at most WR_MIN_BURST more, one picked before its end can still issue, and
  // a drain starts again before the RD only for an older write past WR_CAP on the read's bank.
  // Every stream here writes the read's bank or none does, so the drains for its older writes
  // carry no other WRs. A gap of WR_CAP cycles without a WR can starve a write, whose drain
  // gets a new allowance of WR_MIN_BURST + 1.
  //
  // With the stream on another bank the drain ends once it has issued WR_MIN_BURST WRs in all,
  // so the WRs it issued before the cap are taken off the allowance. It is taken to start after
  // the last RD of the subchannel, the end of the last REF or RFM block of a stream bank and the
  // last gap of more than 2 x CCD_L_WR between WRs, all before the cap, because a drain on one
  // row at CCD_L_WR with the write queue kept full by the stream ends only there.
  if (!p.same_bank) begin
    for (int i = 0; i < size; i++) begin
      shapes_command_t c = shapes_trace_at(x.sc, i);
      if (c.t >= cap_late) break;
      if (c.cmd == `SL_CMD_RD && c.t + 1 > drain_from) drain_from = c.t + 1;
      if (c.cmd != `SL_CMD_WR) continue;
      if (previous_wr >= 0 && c.t - previous_wr > 2 * shapes_timing.ccd_l_wr && c.t > drain_from)
        drain_from = c.t;
      previous_wr = c.t;
    end
    for (int i = 0; i < shapes_maint_size(x.sc); i++) begin
      shapes_maint_t m = shapes_maint_at(x.sc, i);
      longint released = m.t + (m.ab ? tim_value[5][15:0] : block);
      if (m.t >= cap_late) continue;
      foreach (shapes_stream_banks[k]) begin
        if (shapes_stream_banks[k].sc != x.sc || !shapes_covers(m, shapes_stream_banks[k]))
          continue;
        if (released > drain_from) drain_from = released;
      end
    end
    for (int i = 0; i < size; i++) begin
      shapes_command_t c = shapes_trace_at(x.sc, i);
      if (c.t >= cap_late) break;
      if (c.cmd == `SL_CMD_WR && c.t >= drain_from) drain_before_cap++;
    end
    budget = (drain_before_cap < shapes_min_burst ? shapes_min_burst - drain_before_cap : 0) + 1;
  end
  previous_wr = -1;
  for (int i = 0; i < size; i++) begin
    shapes_command_t c = shapes_trace_at(x.sc, i);
    if (c.t >= rd) break;
    if (c.cmd != `SL_CMD_WR) continue;
    if (c.t >= cap_late) begin
      bit owed_write = trace_write.exists(i) && shapes_on_bank(c, x);
      if (owed_write) owed_write = shapes_age(trace_write[i], accept, p.admission) < 2;
      if (previous_wr >= 0 && c.t - previous_wr >= shapes_wr_cap) begin
        starved_gaps++;
        budget = shapes_min_burst + 1;
      end
      if (!owed_write) begin
        wrs_after_cap++;
        if (budget > 0) budget--;
        else restarts++;
      end
    end
    previous_wr = c.t;
  end
  if (previous_wr >= 0 && rd - previous_wr >= shapes_wr_cap) starved = 1;
  case_check(restarts == 0, $sformatf(
             "%s: %0d WRs other than those of older writes to its bank between cycle %0d, when it is past BE_CAP, and its RD in cycle %0d beyond the allowance (WR_MIN_BURST + 1 = %0d, less %0d WRs of the drain in progress before the cap with the stream on another bank, renewed at %0d starved gaps)",
             e.what,
             restarts,
             cap_late,
             rd,
             shapes_min_burst + 1,
             drain_before_cap,
             starved_gaps
             ));

  // The PRE once the read is past its cap, the drain has ended (the cycle after its last WR),
  // and the write recovery of the bank's last column command and the tRAS of its ACT have
  // passed; 3 cycles for the pick stages and the PHY register, and 2 for each REF or RFM of the
  // rank's other sets, whose PREs go first
  if (pre >= accept) begin
    free_at = cap_late;
    if (last_col >= 0 &&
        last_col + (last_col_cmd == `SL_CMD_WR ? shapes_timing.wr : shapes_timing.rtp) > free_at)
      free_at = last_col + (last_col_cmd == `SL_CMD_WR ? shapes_timing.wr : shapes_timing.rtp);
    if (last_act >= 0 && last_act + shapes_timing.ras > free_at)
      free_at = last_act + shapes_timing.ras;
    if (last_wr_before_pre + 1 > free_at) free_at = last_wr_before_pre + 1;
    case_check(pre <= free_at + 3 + 2 * others, $sformatf(
               "%s: PRE of its bank in cycle %0d, %0d cycles after the bank could be closed for it (last %s on the bank in cycle %0d, last WR in cycle %0d, past BE_CAP from cycle %0d at the latest)",
               e.what,
               pre,
               pre - free_at,
               last_col_cmd == `SL_CMD_WR ? "WR" : "RD",
               last_col,
               last_wr_before_pre,
               cap_late
               ));
  end

  case_check(e.b.latency <= bound, $sformatf(
             "%s (%s): %0d cycles from AR to first R beat, bound %0d (REF or RFM covering its bank: %0d, of the rank's other sets: %0d)",
             e.what,
             shapes_where(
                 x, e.row
             ),
             e.b.latency,
             bound,
             covering,
             others
             ));
  shapes_answered++;
  if (after_cap) shapes_refresh_after_cap++;
  if (e.b.latency > shapes_worst) begin
    shapes_worst = e.b.latency;
    shapes_worst_bound = bound;
  end
  pre_text = pre >= accept ? $sformatf("%0d", pre - cap_early) : "none";
  gap_text = (pre >= accept && last_col >= 0) ? $sformatf("%0d", pre - last_col) : "-";
  $display(
      "[tb] %s: AR %0d, latency %0d (bound %0d), %0d WRs to its bank before the cap, PRE %s, ACT %0d, RD %0d after the cap, %0d WRs after the cap not owed to older writes%s, last column on the bank %s before the PRE, %0d REF/RFM covering the bank in the wait",
      e.what, accept, e.b.latency, bound, wrs_before_cap, pre_text, act - cap_early, rd - cap_early,
      wrs_after_cap, starved ? " (a gap of WR_CAP before the RD)" : "", gap_text, covering_wait);
  $display(
      "[tb] %s: at its AR %0d older writes (B before it) and %0d of either age unwritten on its bank, %0d WRs of them after its cap (bound counts %0d with %0d let through), %0d after its latest cap; %0d younger writes written before its RD, %0d WRs or merge reads while the hold applied, %0d merge reads let through; %0d ACTs of a stream row checked; %0d WRs of the drain in progress before the cap, %0d starved gaps; RD %s its latest cap%s",
      e.what, certainly_older, either, owed, owed + let_through, let_through, older_late,
      younger_before_rd, younger_in_rule, merges_let_through, acts_checked, drain_before_cap,
      starved_gaps, rd > cap_late ? "after" : "not after",
      refresh_early ? ", a REF or RFM of its set or a stream bank's before the cap" : "");
  if ($test$plusargs("SHAPES_TRACE")) shapes_print_bank(x, accept, e.b.t_first_valid);
endfunction

function automatic void shapes_print_bank(shapes_bank_t x, longint from, longint to);
  for (int i = 0; i < shapes_trace_size(x.sc); i++) begin
    shapes_command_t c = shapes_trace_at(x.sc, i);
    if (c.t < from || c.t > to) continue;
    if (shapes_on_bank(c, x) || c.cmd inside {`SL_CMD_REF, `SL_CMD_RFM})
      $display("[tb]   %0d: cmd %0d cs %0d bank %0d addr %0d", c.t, c.cmd, c.cs, c.bank, c.addr);
  end
endfunction

// Reads one at a time with a gap after each, while the streams go on
task automatic shapes_reads(int port, shapes_bank_t bank, int rows[$], int count, shapes_bound_t p,
                            int stream_ports[$], string what);
  for (int i = 0; i < count && shapes_overdue.size() == 0; i++) begin
    shapes_read e = shapes_issue_read(
        port, bank, rows[i%rows.size()], i, $sformatf("%s %0d", what, i)
    );
    shapes_wait_read(e, p, stream_ports);
    repeat ($urandom_range(250, 50)) @(posedge clk);
  end
endtask

// Stops the streams. An overdue read is then timed to its answer, for the report.
task automatic shapes_close(string what);
  longint stop = cycle;
  shapes_streams_on = 0;
  foreach (shapes_overdue[i]) begin
    shapes_read e = shapes_overdue[i];
    longint cap_late = e.b.t_accept + shapes_admission + shapes_be_cap + 1;
    int wrs = 0, acts = 0;
    for (int t = e.trace_from; t < shapes_trace_size(e.bank.sc); t++) begin
      shapes_command_t c = shapes_trace_at(e.bank.sc, t);
      if (c.t < cap_late || !shapes_on_bank(c, e.bank)) continue;
      if (c.cmd == `SL_CMD_WR) wrs++;
      if (c.cmd == `SL_CMD_ACT) acts++;
    end
    $display(
        "[tb] overdue %s: from cycle %0d, when it is past BE_CAP, to the stop in cycle %0d its bank took %0d WRs and %0d ACTs",
        e.what, cap_late, stop, wrs, acts);
    if ($test$plusargs("SHAPES_TRACE")) shapes_print_bank(e.bank, cap_late - 100, cap_late + 300);
    for (int waited = 0; waited < 10000 && !e.b.done; waited++) @(posedge clk);
    if (e.b.done)
      $display(
          "[tb] overdue %s: AR %0d, first R beat %0d cycles after it, %0d cycles after the streams stopped",
          e.what,
          e.b.t_accept,
          e.b.latency,
          e.b.t_first_valid - stop
      );
    else
      $display(
          "[tb] overdue %s: AR %0d, no R beat 10000 cycles after the streams stopped",
          e.what,
          e.b.t_accept
      );
  end
  $display(
      "[tb] %s: %0d aged reads answered, worst latency %s, %0d overdue, stream writes by port: 4 %0d, 5 %0d",
      what, shapes_answered, shapes_answered > 0 ? $sformatf("%0d (its bound %0d)", shapes_worst,
                                                             shapes_worst_bound) : "-",
      shapes_overdue.size(), shapes_stream_writes[4], shapes_stream_writes[5]);
endtask

// Case checks of the aged reads, and the reads that must have waited past BE_CAP
localparam int shapes_read_checks = 5;

// With the stream on the read's bank its row hits keep the read's PRE off until the cap, so every
// read must wait past it, except one that a REF or RFM of its set closes or serves before
function automatic int shapes_same_bank_needed(int reads);
  return reads - shapes_refresh_early > 1 ? reads - shapes_refresh_early : 1;
endfunction

function automatic void shapes_case_report(int reads, int other_checks, int needed_past_cap);
  int needed_checks = reads * shapes_read_checks + other_checks;
  $display(
      "[tb] %0d aged reads past BE_CAP before their RD (with older writes to their bank still written after the cap at BE_CAP 100 and WR_CAP 64), %0d met a REF or RFM of their set or a stream bank's before the cap, at least %0d expected",
      shapes_past_cap, shapes_refresh_early, needed_past_cap);
  check(shapes_past_cap >= needed_past_cap, $sformatf(
        "%0d aged reads waited past BE_CAP as the case needs, %0d expected",
        shapes_past_cap,
        needed_past_cap
        ));
  case_report(needed_checks, $sformatf(" for %0d aged reads", reads));
endfunction

// Column commands of one kind to stream lines of one port since a trace position
function automatic int shapes_stream_columns(int sc, int from, int cmd, int port);
  int n = 0;
  for (int i = from; i < shapes_trace_size(sc); i++) begin
    shapes_command_t c = shapes_trace_at(sc, i);
    if (c.cmd == cmd && shapes_stream_port.exists(c.fold) && shapes_stream_port[c.fold] == port)
      n++;
  end
  return n;
endfunction

// ---------------------------------------------------------------------------
// Tests

// Admission of a read from a port without writes: port 3, map 1, grant within 7 round-robin
// decisions (Arbitration and QoS, Weighted round robin), insert 1
localparam int shapes_admission = 3 + 1 + 7 + 1;

// Partial writes (40% to 90% of the strobes on) from port 4, 16 outstanding, over 64 lines of one
// row of X, and aged reads from port 5 to another row of X. Each WR ahead of the read needs its
// merge read, so the drain term is the larger of n x (WTR_L + 19) and 32 x 2 + 19 + n x CCD_L_WR
// (see shapes_drain_term).
task automatic test_wr_shapes_partial();
  shapes_bank_t x = '{0, 0, 3, 1, 40};
  int read_rows[$] = '{900};
  int stream_rows[$] = '{40};
  int ports[$] = '{4};
  bit [39:0] lines[$];
  shapes_bound_t p;
  int from;
  int merges;
  int trace_write[int];
  shapes_setup(100, 64);
  for (int i = 0; i < 8; i++) lines.push_back(shapes_address(x, read_rows[0], i));
  shapes_stream_lines(4, x, stream_rows, 0, 64, lines);
  shapes_preload(lines);
  p = '{shapes_admission, 0, 0, 1, 1};
  from = shapes_trace_size(x.sc);
  shapes_streams_on = 1;
  fork
    shapes_stream(4, x, stream_rows, 1 << 30, 0, 64, 16, 40, 90);
  join_none
  repeat (400) @(posedge clk);
  shapes_reads(5, x, read_rows, 6, p, ports, "aged read beside partial writes");
  shapes_close("partial writes");
  merges = shapes_stream_columns(x.sc, from, `SL_CMD_RD, 4);
  $display("[tb] merge reads of the stream %0d, its WRs %0d", merges, shapes_stream_columns(
           x.sc, from, `SL_CMD_WR, 4));
  check(merges > 0, "the partial stream issued no merge read");
  shapes_match(x.sc, trace_write);
  case_check(shapes_trace_merge.size() == merges, $sformatf(
             "%0d of %0d merge reads of the stream matched to its partial writes",
             shapes_trace_merge.size(),
             merges
             ));
  shapes_case_report(6, 1, shapes_same_bank_needed(6));
  shapes_read_back(5);
endtask

// Full-line writes from the write-back and host ports, 16 outstanding each, to two column ranges
// of one row of X, and aged reads from the host port to another row of X. The read can follow a
// write line of its own port that waits for room in the write queue. The next WR frees an entry,
// and the round robin may give it to port 4 first, so its admission adds two WRs of X
// (2 x CCD_L_WR), a round held by port 4 (8 cycles) and the write line's own grant (7): 43 cycles.
task automatic test_wr_shapes_two_ports();
  shapes_bank_t x = '{0, 0, 5, 3, 60};
  int read_rows[$] = '{700};
  int stream_rows[$] = '{60};
  int ports[$] = '{4, 5};
  bit [39:0] lines[$];
  shapes_bound_t p;
  int from;
  int written[6];
  shapes_setup(100, 64);
  for (int i = 0; i < 8; i++) lines.push_back(shapes_address(x, read_rows[0], i));
  shapes_stream_lines(4, x, stream_rows, 0, 48, lines);
  shapes_stream_lines(5, x, stream_rows, 64, 48, lines);
  shapes_preload(lines);
  p = '{shapes_admission + 2 * shapes_timing.ccd_l_wr + 8 + 7, 0, 0, 1, 0};
  from = shapes_trace_size(x.sc);
  shapes_streams_on = 1;
  fork
    shapes_stream(4, x, stream_rows, 1 << 30, 0, 48, 16, 100, 100);
    shapes_stream(5, x, stream_rows, 1 << 30, 64, 48, 16, 100, 100);
  join_none
  repeat (400) @(posedge clk);
  shapes_reads(5, x, read_rows, 6, p, ports, "aged read of port 5 beside writes of ports 4 and 5");
  shapes_close("two writing ports");
  for (int port = 4; port < 6; port++) begin
    written[port] = shapes_stream_columns(x.sc, from, `SL_CMD_WR, port);
    check(written[port] > 0, $sformatf("no WR of port %0d's stream lines", port));
  end
  $display("[tb] WRs of the stream lines: port 4 %0d, port 5 %0d", written[4], written[5]);
  shapes_case_report(6, 0, shapes_same_bank_needed(6));
  shapes_read_back(5);
endtask

// The plain stream on subchannel 1, rank 1, with the reset BE_CAP and WR_CAP and tREFI cut to
// 600 cycles. Each read is placed after a REFsb of X's set so that the next one, about tREFI
// later, falls near the end of the read's wait of BE_CAP cycles, the offsets sweeping it from
// before the cap to well after it. The next REFsb falls 40 - offset cycles after the earliest
// cap, so the reads with offsets 0, -30 and -60 meet it well after their cap, and at least those
// three must wait past it.
task automatic test_wr_shapes_refresh();
  bit [31:0] cfg1 = `SL_SCHED_CFG1_RESET;
  bit [31:0] cfg2 = `SL_SCHED_CFG2_RESET;
  shapes_bank_t x = '{1, 1, 4, 2, 120};
  int read_rows[$] = '{800};
  int stream_rows[$] = '{120};
  int ports[$] = '{4};
  int offsets[6] = '{0, 30, -30, 60, -60, 90};
  int refi = 600;
  bit [39:0] lines[$];
  shapes_bound_t p;
  int maint_from;
  tim_value[6][`SL_TIM6_REFI] = refi;
  shapes_setup(cfg1[`SL_SCHED_BE_CAP], cfg2[`SL_SCHED_WR_CAP]);
  for (int i = 0; i < 8; i++) lines.push_back(shapes_address(x, read_rows[0], i));
  shapes_stream_lines(4, x, stream_rows, 0, 64, lines);
  shapes_preload(lines);
  p = '{shapes_admission, 0, 0, 1, 0};
  maint_from = shapes_maint_size(x.sc);
  shapes_streams_on = 1;
  fork
    shapes_stream(4, x, stream_rows, 1 << 30, 0, 64, 16, 100, 100);
  join_none
  repeat (400) @(posedge clk);
  foreach (offsets[i]) begin
    shapes_read e;
    longint refsb = -1;
    int from = shapes_maint_size(x.sc);
    for (int waited = 0; waited < 2 * refi && refsb < 0; waited++) begin
      @(posedge clk);
      for (int m = from; m < shapes_maint_size(x.sc); m++) begin
        shapes_maint_t entry = shapes_maint_at(x.sc, m);
        if (entry.cmd == `SL_CMD_REF && shapes_covers(entry, x)) refsb = entry.t;
      end
    end
    check(refsb >= 0, $sformatf("no REFsb of X's set within %0d cycles", 2 * refi));
    if (refsb < 0) break;
    while (cycle < refsb + refi - (6 + shapes_be_cap + 1) - 40 + offsets[i]) @(posedge clk);
    e = shapes_issue_read(5, x, read_rows[0], i, $sformatf("aged read beside refresh %0d", i));
    shapes_wait_read(e, p, ports);
    if (shapes_overdue.size() > 0) break;
  end
  shapes_close("refresh");
  $display("[tb] reads with a REF of X's set between their cap and their RD: %0d",
           shapes_refresh_after_cap);
  check(shapes_refresh_after_cap > 0 || shapes_overdue.size() > 0,
        "no REFsb of X's set fell between an aged read's cap and its RD");
  $display("[tb] REFsb of rank 1 on subchannel 1 while the stream ran: %0d", u_ddr1.maint_count(
           maint_from, `SL_CMD_REF, 0, 1));
  shapes_case_report($size(offsets), 0, 3);
  shapes_read_back(5);
  report_maintenance();
endtask

// Full-line writes from port 4 alternating between rows A and B of X in runs of 48, so that the
// drains also switch rows, and aged reads in pairs to a third row C. The writes ahead of a read
// (at most 32, and the few picked before the hold) lie in at most two runs, so they switch rows
// at most once among themselves and once from the row open at the cap. Each switch adds the
// write recovery of the last WR, the PRE, RP, the ACT and RCD with their pick stages: 2 x (WR + 2
// + RP + 2 + RCD + 2) more cycles.
task automatic test_wr_shapes_rows();
  shapes_bank_t x = '{0, 0, 1, 2, 200};
  int read_row = 600;
  int stream_rows[$] = '{200, 203};
  int ports[$] = '{4};
  bit [39:0] lines[$];
  shapes_bound_t p;
  int from;
  int acts[2] = '{0, 0};
  shapes_setup(100, 64);
  for (int i = 0; i < 8; i++) lines.push_back(shapes_address(x, read_row, i));
  shapes_stream_lines(4, x, stream_rows, 0, 48, lines);
  shapes_preload(lines);
  p = '{
      shapes_admission,
      0,
      2 * (shapes_timing.wr + 2 + shapes_timing.rp + 2 + shapes_timing.rcd + 2),
      1,
      0
  };
  from = shapes_trace_size(x.sc);
  shapes_streams_on = 1;
  fork
    shapes_stream(4, x, stream_rows, 48, 0, 48, 16, 100, 100);
  join_none
  repeat (400) @(posedge clk);
  for (int i = 0; i < 4 && shapes_overdue.size() == 0; i++) begin
    shapes_read first = shapes_issue_read(
        5, x, read_row, 2 * i, $sformatf("aged read of row C %0d", 2 * i)
    );
    shapes_read second = shapes_issue_read(
        5, x, read_row, 2 * i + 1, $sformatf("aged read of row C %0d", 2 * i + 1)
    );
    shapes_wait_read(first, p, ports);
    if (shapes_overdue.size() == 0) shapes_wait_read(second, p, ports);
    repeat ($urandom_range(400, 100)) @(posedge clk);
  end
  shapes_close("two stream rows");
  for (int i = from; i < shapes_trace_size(x.sc); i++) begin
    shapes_command_t c = shapes_trace_at(x.sc, i);
    if (c.cmd != `SL_CMD_ACT || !shapes_on_bank(c, x)) continue;
    if (c.addr == stream_rows[0]) acts[0]++;
    if (c.addr == stream_rows[1]) acts[1]++;
  end
  $display("[tb] ACTs of X: row A %0d, row B %0d", acts[0], acts[1]);
  check(acts[0] >= 2 && acts[1] >= 2, $sformatf(
        "the stream did not switch rows: ACTs of row A %0d, row B %0d", acts[0], acts[1]));
  shapes_case_report(8, 0, shapes_same_bank_needed(8));
  shapes_read_back(5);
endtask

// Control: the plain stream on bank Y, aged reads to rows of X, a bank with no writes, each to a
// row of its own so that each needs its PRE and ACT. The drain on Y keeps the read's RD back to
// its cap, but its PRE and ACT go during the drain, so the RD follows the drain's end within a
// few cycles and can fall inside the 6 cycles over which its queue entry, and so its cap, is
// known. At least half of the six reads must still show their RD after the latest cap.
task automatic test_wr_shapes_other_bank();
  shapes_bank_t y = '{0, 0, 6, 2, 77};
  shapes_bank_t x = '{0, 0, 3, 1, 900};
  int read_rows[$];
  int stream_rows[$] = '{77};
  int ports[$] = '{4};
  bit [39:0] lines[$];
  shapes_bound_t p;
  int from;
  int to_x = 0;
  shapes_setup(100, 64);
  for (int i = 0; i < 6; i++) begin
    read_rows.push_back(x.row + 2 * i);
    lines.push_back(shapes_address(x, x.row + 2 * i, i));
  end
  shapes_stream_lines(4, y, stream_rows, 0, 64, lines);
  lines.push_back(shapes_address(x, x.row - 1, 0));
  shapes_preload(lines);
  p = '{shapes_admission, shapes_min_burst * shapes_timing.ccd_l_wr, 0, 0, 0};
  from = shapes_trace_size(x.sc);
  shapes_streams_on = 1;
  fork
    shapes_stream(4, y, stream_rows, 1 << 30, 0, 64, 16, 100, 100);
  join_none
  repeat (400) @(posedge clk);
  shapes_reads(5, x, read_rows, 6, p, ports, "aged read of X beside writes to Y");
  shapes_close("stream on another bank");
  for (int i = from; i < shapes_trace_size(x.sc); i++) begin
    shapes_command_t c = shapes_trace_at(x.sc, i);
    if (c.cmd == `SL_CMD_WR && shapes_on_bank(c, x)) to_x++;
  end
  check(to_x == 0, $sformatf("%0d WRs to X, which no stream writes", to_x));
  check(shapes_stream_columns(x.sc, from, `SL_CMD_WR, 4) > 0, "no WR of the stream on Y");
  shapes_case_report(6, 0, 3);
  shapes_read_back(5);
endtask

task automatic run_wr_shapes_test(string name, output bit found);
  found = 1;
  case (name)
    "wr_shapes_partial":
    fork
      test_wr_shapes_partial();
    join
    "wr_shapes_two_ports":
    fork
      test_wr_shapes_two_ports();
    join
    "wr_shapes_refresh":
    fork
      test_wr_shapes_refresh();
    join
    "wr_shapes_rows":
    fork
      test_wr_shapes_rows();
    join
    "wr_shapes_other_bank":
    fork
      test_wr_shapes_other_bank();
    join
    default: found = 0;
  endcase
endtask
