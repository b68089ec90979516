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

bit shapes_streams_on = 0;
int shapes_stream_writes[6];
shapes_timing_t shapes_timing;
int shapes_be_cap;
int shapes_wr_cap;
int shapes_min_burst;

// Figures
int shapes_answered = 0;
int shapes_refresh_after_cap = 0;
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
  shapes_overdue.delete();
  foreach (shapes_stream_writes[p]) shapes_stream_writes[p] = 0;
  shapes_answered = 0;
  shapes_refresh_after_cap = 0;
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
  while (shapes_streams_on) begin
    sl_tb_burst b;
    bit [39:0] addr;
    while (shapes_streams_on && shapes_writes_outstanding(port) >= outstanding) @(posedge clk);
    if (!shapes_streams_on) break;
    addr = shapes_address(bank, rows[(n/run)%rows.size()], first_col + n % cols);
    b = new(port, 1, addr, 1, 5, 1, $urandom);
    b.fill_random($urandom_range(strobe_high, strobe_low));
    submit(b);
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
//   drain       the drain in progress ends after at most WR_MIN_BURST more WRs, and one WR picked
//               before its end can still issue, per shape
//   WR          the PRE follows once the last WR's write recovery has passed
//   RP + RCD    PRE to ACT and ACT to RD of the read's row
//   3 x 2       the two pick stages of the PRE, ACT and RD
//   19          RD on the DFI to the first R beat: the device model's read latency (8) and the
//               1 + 2 + 3 + 3 + 2 cycles after it (Streaming latency, Unloaded path)
// With the stream on another bank the read needs no write recovery, but other reads wait during
// a drain, so its PRE, ACT and RD follow the drain's last WR, and the RD also waits WTR_L after
// it. At reset timing the same-bank bound is admission + BE_CAP + drain + 57.
function automatic int shapes_read_path();
  return u_ddr0.read_latency + 1 + 2 + 3 + 3 + 2;
endfunction

function automatic int shapes_base_bound(shapes_bound_t p);
  int after_drain;
  int row_path = shapes_timing.rp + shapes_timing.rcd + 3 * 2;
  if (p.same_bank) after_drain = p.drain + shapes_timing.wr + row_path;
  else
    after_drain = p.drain + (shapes_timing.wtr_l + 2 > row_path ? shapes_timing.wtr_l + 2 :
      row_path);
  return p.admission + shapes_be_cap + 1 + after_drain + shapes_read_path() + p.extra;
endfunction

// Each REF or RFM that covers the read's bank in its wait adds the closing of its set (Refresh,
// Inside a frame: WR + 2 x 8 + RP + 2 = 43 at reset timing), its tRFCsb or tRFMsb, and one drain
// of a write starved meanwhile with its write recovery. Each one of another set of the rank can
// stop column commands to the rank while it is ready to issue, for 2 cycles.
function automatic int shapes_maint_allowance(shapes_bound_t p, int covering, int others);
  int block = shapes_timing.rfcsb > shapes_timing.rfmsb ? shapes_timing.rfcsb : shapes_timing.rfmsb;
  int close = shapes_timing.wr + 2 * 8 + shapes_timing.rp + 2;
  return covering * (close + block + p.drain + shapes_timing.wr) + others * 2;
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

// Waits for an aged read while the streams go on. A read not answered within its base bound
// plus 4,000 cycles is reported and left for shapes_close.
task automatic shapes_wait_read(shapes_read e, shapes_bound_t p, int stream_ports[$]);
  int limit = shapes_base_bound(p) + 4000;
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
         shapes_base_bound(
             p
         )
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
  longint rd = -1, act = -1, pre = -1, last_col = -1, last_act = -1, free_at, last_wr = -1;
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

  // The read's RD, the ACT of its row and the PRE before that ACT
  for (int i = e.trace_from; i < size && rd < 0; i++) begin
    shapes_command_t c = shapes_trace_at(x.sc, i);
    if (c.cmd == `SL_CMD_RD && c.fold == fold) rd = c.t;
  end
  check(rd >= 0, $sformatf("%s: no RD of its line on the DFI", e.what));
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

  // Maintenance in the wait
  for (int i = 0; i < shapes_maint_size(x.sc); i++) begin
    shapes_maint_t m = shapes_maint_at(x.sc, i);
    if (m.t >= rd || m.rank != x.rank) continue;
    if (shapes_covers(m, x) && m.t >= accept) covering_wait++;
    if (shapes_covers(m, x) && m.t >= cap_early) after_cap = 1;
    if (m.t + block <= cap_early) continue;
    if (shapes_covers(m, x)) covering++;
    else others++;
  end
  bound = shapes_base_bound(p) + shapes_maint_allowance(p, covering, others);

  // WRs of the subchannel from the latest cycle at which the read is past its cap to its RD:
  // the drain in progress issues at most WR_MIN_BURST more, one picked before its end can still
  // issue, and no drain starts on a write past WR_CAP before the RD. A gap of WR_CAP cycles
  // without a WR can starve a write, which may start a drain, so the count stops there.
  for (int i = 0; i < size; i++) begin
    shapes_command_t c = shapes_trace_at(x.sc, i);
    if (c.t >= rd) break;
    if (c.cmd != `SL_CMD_WR) continue;
    if (c.t >= cap_late && !starved) begin
      if (last_wr >= 0 && c.t - last_wr >= shapes_wr_cap) starved = 1;
      else wrs_after_cap++;
    end
    last_wr = c.t;
  end
  if (!starved && last_wr >= 0 && rd - last_wr >= shapes_wr_cap) starved = 1;
  check(wrs_after_cap <= shapes_min_burst + 1, $sformatf(
        "%s: %0d WRs between cycle %0d, when it is past BE_CAP, and its RD in cycle %0d, expected at most WR_MIN_BURST + 1 = %0d",
        e.what,
        wrs_after_cap,
        cap_late,
        rd,
        shapes_min_burst + 1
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
    check(pre <= free_at + 3 + 2 * others, $sformatf(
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

  check(e.b.latency <= bound, $sformatf(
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
      "[tb] %s: AR %0d, latency %0d (bound %0d), %0d WRs to its bank before the cap, PRE %s, ACT %0d, RD %0d after the cap, %0d WRs after the cap%s, last column on the bank %s before the PRE, %0d REF/RFM covering the bank in the wait",
      e.what, accept, e.b.latency, bound, wrs_before_cap, pre_text, act - cap_early, rd - cap_early,
      wrs_after_cap, starved ? " (count stopped at a gap of WR_CAP)" : "", gap_text, covering_wait);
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
// row of X, and aged reads from port 5 to another row of X. Each WR of the drain needs its merge
// read. When each WR waits for its own merge read, a merge read after a WR of the bank group
// waits WTR_L, and its WR follows once the line is back and decoded, within the 19 cycles of the
// RD-to-R path: (WR_MIN_BURST + 1) x (WTR_L + 19) = 155 cycles at reset timing. When the drain
// first issues the merge reads of all older writes (at most the 32 entries of the write queue,
// two cycles apart), its WRs follow the last of them: 32 x 2 + 19 + WR_MIN_BURST x CCD_L_WR = 115
// cycles. The drain term is the larger of the two.
task automatic test_wr_shapes_partial();
  shapes_bank_t x = '{0, 0, 3, 1, 40};
  int read_rows[$] = '{900};
  int stream_rows[$] = '{40};
  int ports[$] = '{4};
  bit [39:0] lines[$];
  shapes_bound_t p;
  int from;
  int merges;
  int merge_each;
  int merge_batch;
  shapes_setup(100, 64);
  for (int i = 0; i < 8; i++) lines.push_back(shapes_address(x, read_rows[0], i));
  shapes_stream_lines(4, x, stream_rows, 0, 64, lines);
  shapes_preload(lines);
  merge_each = (shapes_min_burst + 1) * (shapes_timing.wtr_l + shapes_read_path());
  merge_batch = 32 * 2 + shapes_read_path() + shapes_min_burst * shapes_timing.ccd_l_wr;
  p = '{shapes_admission, merge_each > merge_batch ? merge_each : merge_batch, 0, 1};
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
  p = '{
      shapes_admission + 2 * shapes_timing.ccd_l_wr + 8 + 7,
      shapes_min_burst * shapes_timing.ccd_l_wr,
      0,
      1
  };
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
  shapes_read_back(5);
endtask

// The plain stream on subchannel 1, rank 1, with the reset BE_CAP and WR_CAP and tREFI cut to
// 600 cycles. Each read is placed after a REFsb of X's set so that the next one, about tREFI
// later, falls near the end of the read's wait of BE_CAP cycles, the offsets sweeping it from
// before the cap to well after it.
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
  p = '{shapes_admission, shapes_min_burst * shapes_timing.ccd_l_wr, 0, 1};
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
  shapes_read_back(5);
  report_maintenance();
endtask

// Full-line writes from port 4 alternating between rows A and B of X in runs of 48, so that the
// drains also switch rows, and aged reads in pairs to a third row C. A row switch of older writes
// in progress when the read passes its cap can put their ACT and its tRCD before the drain's WRs:
// RCD + 2 more cycles.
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
  p = '{shapes_admission, shapes_min_burst * shapes_timing.ccd_l_wr, shapes_timing.rcd + 2, 1};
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
  shapes_read_back(5);
endtask

// Control: the plain stream on bank Y, aged reads to rows of X, a bank with no writes, each to a
// row of its own so that each needs its PRE and ACT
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
  p = '{shapes_admission, shapes_min_burst * shapes_timing.ccd_l_wr, 0, 0};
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
