// Starvation probes of the command choice

// One watched request: a read is served at its first R beat, a write once its B has come and
// subchannel 0 has carried a WR of its line after its AW
class sl_tb_starve_entry;
  sl_tb_burst b;
  string what;
  bit [30:0] fold;
  bit stream;
  bit reported;
  longint t_submit;
endclass

sl_tb_starve_entry starve_pending[$];
sl_tb_starve_entry starve_overdue[$];
longint starve_wr_time[bit [30:0]];
int starve_trace_pos = 0;
int starve_bound = 2000;
int starve_wr_cap = 1000;
int starve_served = 0;
bit starve_streams_on = 0;
sl_tb_burst starve_stream_reads[$];

// Lines taken by writes, so that every write has a line and a WR of its own
bit starve_line_used[bit [33:0]];

// Bank rows of subchannel 0 and the location of one line
typedef struct {
  int rank;
  int bg;
  int ba;
  int row;
} starve_bank_t;

function automatic string starve_where(bit [39:0] addr);
  int sc, rank, bg, ba, row, col;
  model.map.decode(addr[39:6], sc, rank, bg, ba, row, col);
  return $sformatf("sc %0d rank %0d bg %0d ba %0d row %0d col %0d", sc, rank, bg, ba, row, col);
endfunction

function automatic void starve_reset_state();
  starve_pending.delete();
  starve_overdue.delete();
  starve_wr_time.delete();
  starve_line_used.delete();
  starve_stream_reads.delete();
  starve_trace_pos = 0;
  starve_served = 0;
  u_ddr0.trace.delete();
  u_ddr0.trace_on = 1;
endfunction

function automatic void starve_watch(sl_tb_burst b, string what, bit stream = 0);
  sl_tb_starve_entry e = new();
  e.b = b;
  e.what = what;
  e.stream = stream;
  e.t_submit = cycle;
  e.fold = fold_of(b.addr);
  starve_pending.push_back(e);
endfunction

// A single-line read; one of a stream is checked against the bound but not waited for
function automatic sl_tb_burst starve_read(int port, bit [39:0] addr, string what,
                                           bit streaming = 0, bit stream = 0);
  sl_tb_burst b = new(port, 0, addr, 1, 5, 1, $urandom);
  b.streaming = streaming;
  submit(b);
  starve_watch(b, what, stream);
  return b;
endfunction

// A single-line write to a line of its own, full or partial
function automatic sl_tb_burst starve_write(int port, bit [39:0] addr, string what,
                                            int strobe_pct = 100);
  sl_tb_burst b = new(port, 1, addr, 1, 5, 1, $urandom);
  b.fill_random(strobe_pct);
  starve_line_used[addr[39:6]] = 1;
  submit(b);
  starve_watch(b, what);
  return b;
endfunction

function automatic bit starve_is_served(sl_tb_starve_entry e);
  if (!e.b.write) return e.b.latency >= 0;
  return e.b.done && starve_wr_time.exists(e.fold) && starve_wr_time[e.fold] >= e.b.t_accept;
endfunction

// Cycles a request has waited, from its address handshake or, before it, from its submission
function automatic longint starve_age(sl_tb_starve_entry e);
  if (e.b.t_accept >= 0) return cycle - e.b.t_accept;
  return cycle - e.t_submit;
endfunction

// A write can wait for a drain: urgent reads end every drain before its first WR until a write
// has starved, 2 x WR_CAP after it was queued
function automatic int starve_limit(sl_tb_starve_entry e);
  return e.b.write ? starve_bound + 2 * starve_wr_cap : starve_bound;
endfunction

// An older read of the same port still without its R beat, which this one follows in AR order
function automatic string starve_behind(sl_tb_starve_entry e);
  if (e.b.write) return "";
  foreach (starve_pending[i]) begin
    sl_tb_starve_entry o = starve_pending[i];
    if (o.b.write || o.b.port != e.b.port || o == e || o.b.latency >= 0) continue;
    if (o.b.t_accept >= 0 && (e.b.t_accept < 0 || o.b.t_accept < e.b.t_accept))
      return $sformatf(", behind the older read seq %0d of its port", o.b.seq);
  end
  return "";
endfunction

function automatic string starve_state(sl_tb_starve_entry e);
  if (e.b.t_accept < 0) return "address not accepted";
  if (!e.b.write) return "no R beat";
  if (!e.b.done) return "no B";
  return "no WR of its line on the DFI";
endfunction

// WR commands of subchannel 0 since the last call
function automatic void starve_take_trace();
  for (; starve_trace_pos < u_ddr0.trace.size(); starve_trace_pos++)
  if (u_ddr0.trace[starve_trace_pos].cmd == `SL_CMD_WR)
    starve_wr_time[u_ddr0.trace[starve_trace_pos].fold] = u_ddr0.trace[starve_trace_pos].t;
endfunction

function automatic void starve_scan();
  starve_take_trace();
  for (int i = 0; i < starve_pending.size(); i++) begin
    sl_tb_starve_entry e = starve_pending[i];
    if (starve_is_served(e)) begin
      starve_served++;
      starve_pending.delete(i);
      i--;
    end else if (!e.reported && starve_age(e) > starve_limit(e)) begin
      string where = starve_where(e.b.addr);
      string state = {starve_state(e), starve_behind(e)};
      int limit = starve_limit(e);
      e.reported = 1;
      starve_overdue.push_back(e);
      fail($sformatf(
           "%s: %s (%s, AR/AW in cycle %0d) not served %0d cycles after its address handshake, %s, while the streams go on",
           e.what,
           e.b.describe(),
           where,
           e.b.t_accept,
           limit,
           state
           ));
    end
  end
endfunction

task automatic starve_watch_loop();
  forever begin
    repeat (8) @(posedge clk);
    starve_scan();
  end
endtask

function automatic int starve_waiting();
  int n = 0;
  foreach (starve_pending[i]) if (!starve_pending[i].stream) n++;
  return n;
endfunction

// Waits while the streams go on until every watched request beside them is served or one is
// overdue
task automatic starve_wait_served();
  int limit = starve_bound + 2 * starve_wr_cap + 100;
  for (int waited = 0; waited < limit; waited += 8) begin
    repeat (8) @(posedge clk);
    if (starve_waiting() == 0 || starve_overdue.size() > 0) break;
  end
  starve_scan();
  check(starve_waiting() == 0 || starve_overdue.size() > 0, $sformatf(
        "%0d requests still waiting after %0d cycles with none overdue", starve_waiting(), limit));
endtask

// Row-hit stream: one port keeps single-line reads outstanding on one row, cycling over a range
// of its columns
task automatic starve_stream(int port, starve_bank_t bank, int first_col, int cols,
                             int outstanding);
  int n = 0;
  while (starve_streams_on) begin
    sl_tb_burst b;
    bit [39:0] addr;
    while (starve_streams_on && port_outstanding(port) >= outstanding) @(posedge clk);
    if (!starve_streams_on) break;
    addr = address_at(0, bank.rank, bank.bg, bank.ba, bank.row, first_col + n % cols);
    b = new(port, 0, addr, 1, 5, 1, 0);
    b.streaming = 1;
    submit(b);
    starve_watch(b, $sformatf("stream of port %0d", port), 1);
    starve_stream_reads.push_back(b);
    n++;
  end
endtask

// After an overdue request, with +STARVE_AFTER, the streams stop and the test measures when the
// overdue requests are served, for the report
task automatic starve_after_streams();
  longint stop = cycle;
  starve_streams_on = 0;
  if (!$test$plusargs("STARVE_AFTER")) return;
  for (int waited = 0; waited < 8000; waited++) begin
    bit left = 0;
    starve_take_trace();
    foreach (starve_overdue[i]) if (!starve_is_served(starve_overdue[i])) left = 1;
    if (!left) break;
    @(posedge clk);
  end
  foreach (starve_overdue[i]) begin
    sl_tb_starve_entry e = starve_overdue[i];
    longint t = -1;
    string served;
    if (starve_is_served(e))
      t = e.b.write ? (starve_wr_time[e.fold] > e.b.t_done ? starve_wr_time[e.fold] : e.b.t_done) :
          e.b.t_first_valid;
    if (t < 0) served = "not within 8000 cycles of the stop";
    else served = $sformatf("in cycle %0d, %0d cycles after its handshake", t, t - e.b.t_accept);
    $display("[tb] overdue %s (%s): AR/AW %0d, served %s, streams stopped at %0d", e.what,
             starve_where(e.b.addr), e.b.t_accept, served, stop);
  end
endtask

// Row commands to one bank of subchannel 0, with +STARVE_TRACE
function automatic void starve_print_rows(starve_bank_t bank);
  if (!$test$plusargs("STARVE_TRACE")) return;
  foreach (u_ddr0.trace[i])
  if (u_ddr0.trace[i].cmd inside {`SL_CMD_ACT, `SL_CMD_PRE, `SL_CMD_REF} &&
      u_ddr0.trace[i].cs[bank.rank] && u_ddr0.trace[i].bank == bank.bg * 4 + bank.ba)
    $display(
        "[tb]   cycle %0d: %s row %0d",
        u_ddr0.trace[i].t,
        u_ddr0.trace[i].cmd == `SL_CMD_ACT ? "ACT" :
             u_ddr0.trace[i].cmd == `SL_CMD_PRE ? "PRE" : "REF",
        u_ddr0.trace[i].addr
    );
endfunction

function automatic bit starve_ports_idle();
  for (int p = 0; p < 6; p++) if (!port_idle(p)) return 0;
  return 1;
endfunction

function automatic void starve_report(string what);
  int worst = 0;
  foreach (starve_stream_reads[i])
  if (starve_stream_reads[i].latency > worst) worst = starve_stream_reads[i].latency;
  $display(
      "[tb] %s: %0d requests served, %0d waiting, %0d overdue (bound %0d cycles), %0d stream reads, worst stream latency %0d",
      what, starve_served, starve_pending.size(), starve_overdue.size(), starve_bound,
      starve_stream_reads.size(), worst);
endfunction

// Ends a probe: every request served while the streams went on, then the streams stop and the
// rest drains
task automatic starve_close(string what, int drain_limit = 3000);
  starve_report(what);
  if (starve_overdue.size() > 0) begin
    starve_after_streams();
    return;
  end
  starve_streams_on = 0;
  for (int waited = 0; waited < drain_limit && !starve_ports_idle(); waited++) @(posedge clk);
  starve_scan();
  check(starve_pending.size() == 0, $sformatf(
        "%0d requests still waiting %0d cycles after the streams stopped",
        starve_pending.size(),
        drain_limit
        ));
endtask

task automatic starve_sched_caps(int stream_cap, int be_cap, int wr_cap);
  bit [31:0] cfg1 = `SL_SCHED_CFG1_RESET;
  bit [31:0] cfg2 = `SL_SCHED_CFG2_RESET;
  cfg1[`SL_SCHED_STREAM_CAP] = stream_cap;
  cfg1[`SL_SCHED_BE_CAP] = be_cap;
  cfg2[`SL_SCHED_WR_CAP] = wr_cap;
  starve_wr_cap = wr_cap;
  csr_write(`SL_CSR_SCHED_CFG1, cfg1);
  csr_write(`SL_CSR_SCHED_CFG2, cfg2);
endtask

function automatic bit [31:0] starve_tim1(int ccd_l, int ccd_s);
  bit [31:0] value = `SL_TIM1_RESET;
  value[31:24] = ccd_l;
  value[23:16] = ccd_s;
  return value;
endfunction

// ---------------------------------------------------------------------------
// Random mix

// A line of subchannel 0 that no write has taken
function automatic bit [39:0] starve_free_line(int rank, int bg, int ba, int row_low, int row_high,
                                               int col_low, int col_high);
  bit [39:0] addr;
  do
  addr = address_at(0, rank, bg, ba, $urandom_range(row_high, row_low),
                    $urandom_range(col_high, col_low));
  while (starve_line_used.exists(
      addr[39:6]
  ));
  return addr;
endfunction

function automatic starve_bank_t starve_other_bank(starve_bank_t streams[$], int rank);
  starve_bank_t bank;
  bit clash;
  do begin
    bank.rank = rank;
    bank.bg = $urandom_range(7, 0);
    bank.ba = $urandom_range(3, 0);
    clash = 0;
    foreach (streams[i])
    if (streams[i].rank == rank && streams[i].bg == bank.bg && streams[i].ba == bank.ba) clash = 1;
  end while (clash);
  bank.row = $urandom_range(3000, 200);
  return bank;
endfunction

// Requests beside the streams over one window: reads to other rows of the stream banks from a
// streaming and the host port, streaming, best-effort and host reads of rank 1, and writes from
// the write-back port to the stream banks and elsewhere. Stream columns are below 96.
task automatic starve_mix_requests(starve_bank_t streams[$], int window, int gap);
  longint stop = cycle + window;
  while (cycle < stop) begin
    int kind = $urandom_range(9, 0);
    starve_bank_t x = streams[$urandom_range(streams.size()-1, 0)];
    starve_bank_t other;
    case (kind)
      0, 1:
      void'(starve_read(
          1,
          address_at(
              0, x.rank, x.bg, x.ba, x.row + $urandom_range(40, 1), $urandom_range(127, 0)
          ),
          "streaming read, other row of a stream bank",
          1
      ));
      2: begin
        other = starve_other_bank(streams, 1);
        void'(starve_read(
            3,
            address_at(
                0, 1, other.bg, other.ba, other.row, $urandom_range(127, 0)
            ),
            "streaming read, rank 1",
            1
        ));
      end
      3: begin
        other = starve_other_bank(streams, 1);
        void'(starve_read(
            5,
            address_at(
                0, 1, other.bg, other.ba, other.row, $urandom_range(127, 0)
            ),
            "host read, rank 1"
        ));
      end
      4:
      void'(starve_read(
          5,
          address_at(
              0, x.rank, x.bg, x.ba, x.row + $urandom_range(40, 1), $urandom_range(127, 0)
          ),
          "host read, other row of a stream bank"
      ));
      5: begin
        other = starve_other_bank(streams, $urandom_range(1, 0));
        void'(starve_read(
            4,
            address_at(
                0, other.rank, other.bg, other.ba, other.row, $urandom_range(127, 0)
            ),
            "best-effort read, other bank"
        ));
      end
      6:
      void'(starve_write(
          4,
          starve_free_line(
              x.rank, x.bg, x.ba, x.row, x.row, 96, 127
          ),
          "write, stream row",
          $urandom_range(
              1, 0) ? 100 : 60
      ));
      7:
      void'(starve_write(
          4,
          starve_free_line(
              x.rank, x.bg, x.ba, x.row + 50, x.row + 90, 0, 127
          ),
          "write, other row of a stream bank",
          $urandom_range(
              3, 0) ? 100 : 60
      ));
      default: begin
        other = starve_other_bank(streams, $urandom_range(1, 0));
        void'(starve_write(
            4,
            starve_free_line(
                other.rank, other.bg, other.ba, other.row, other.row + 3, 0, 127
            ),
            "write, other bank"
        ));
      end
    endcase
    repeat ($urandom_range(2 * gap, 1)) @(posedge clk);
  end
endtask

// Requirement's load: two streaming ports at about 60% of a subchannel's peak on one row of X
// (the next row after 128 lines), streaming reads of rank 1 now and then, and the best-effort
// ports at 50% row misses on the same subchannel, half of their rows in X
int starve_paced_line = 0;

task automatic starve_paced_stream(int port, starve_bank_t x);
  while (starve_streams_on) begin
    sl_tb_burst b;
    int row = x.row + starve_paced_line / 128;
    b = starve_read(
        port,
        address_at(
            0, x.rank, x.bg, x.ba, row, starve_paced_line % 128
        ),
        $sformatf(
            "paced stream of port %0d", port
        ),
        1,
        1
    );
    starve_stream_reads.push_back(b);
    starve_paced_line++;
    repeat ($urandom_range(9, 5)) @(posedge clk);
  end
endtask

task automatic starve_paced_rank1(int port, starve_bank_t x);
  starve_bank_t streams[$] = {x};
  while (starve_streams_on) begin
    sl_tb_burst   b;
    starve_bank_t other = starve_other_bank(streams, 1);
    b = starve_read(
        port,
        address_at(
            0, 1, other.bg, other.ba, other.row, $urandom_range(127, 0)
        ),
        $sformatf(
            "paced streaming read of port %0d, rank 1", port
        ),
        1,
        1
    );
    starve_stream_reads.push_back(b);
    repeat ($urandom_range(60, 20)) @(posedge clk);
  end
endtask

task automatic starve_paced_host(int port, int write_pct, starve_bank_t x, longint stop);
  starve_bank_t streams[$] = {x};
  starve_bank_t bank = x;
  int col = 0;
  bank.row = x.row + 500;
  while (cycle < stop) begin
    bit [39:0] addr;
    while (cycle < stop && port_outstanding(port) >= 4) @(posedge clk);
    if (cycle >= stop) break;
    if ($urandom_range(1, 0)) begin
      if ($urandom_range(1, 0)) bank = x;
      else bank = starve_other_bank(streams, $urandom_range(1, 0));
      bank.row = x.row + $urandom_range(1500, 500);
      col = $urandom_range(127, 0);
    end else col = (col + 1) % 128;
    addr = address_at(0, bank.rank, bank.bg, bank.ba, bank.row, col);
    if ($urandom_range(99, 0) < write_pct && !starve_line_used.exists(addr[39:6]))
      void'(starve_write(
          port, addr, $sformatf("paced write of port %0d", port), $urandom_range(3, 0) ? 100 : 60
      ));
    else void'(starve_read(port, addr, $sformatf("paced read of port %0d", port)));
    @(posedge clk);
  end
endtask

// The requirement's load at reset timing and caps: every request served while the streams go on,
// and every streaming read within 192 cycles
task automatic test_starve_paced();
  int cycles = 2000;
  int over = 0;
  starve_bank_t x;
  void'($value$plusargs("CYCLES=%d", cycles));
  watchdog_limit = 30000;
  apply_reset();
  boot();
  starve_reset_state();
  starve_paced_line = 0;
  x = '{0, $urandom_range(7, 0), $urandom_range(3, 0), $urandom_range(400, 100)};
  $display("[tb] streams on rank 0 bg %0d ba %0d from row %0d", x.bg, x.ba, x.row);
  starve_streams_on = 1;
  fork
    starve_watch_loop();
    starve_paced_stream(0, x);
    starve_paced_stream(2, x);
    starve_paced_rank1(1, x);
    starve_paced_rank1(3, x);
  join_none
  fork
    starve_paced_host(4, 70, x, cycle + cycles);
    starve_paced_host(5, 30, x, cycle + cycles);
  join
  starve_wait_served();
  foreach (starve_stream_reads[i]) begin
    sl_tb_burst b = starve_stream_reads[i];
    if (b.latency <= 192) continue;
    over++;
    if (over <= 10)
      fail($sformatf(
           "%s (%s) took %0d cycles from AR to first R, limit 192",
           b.describe(),
           starve_where(
               b.addr
           ),
           b.latency
           ));
  end
  $display("[tb] %0d streaming reads, %0d over 192 cycles", starve_stream_reads.size(), over);
  starve_print_rows(x);
  starve_close("requirement's load");
  disable fork;
endtask

// Above the requirement: row-hit streams past STREAM_CAP on one or two banks of rank 0 and the
// requests beside them, with timing and caps drawn at random. A refresh that is not forced waits
// while streaming reads to its banks are queued, so tREFI is shortened to have forced refreshes
// within the run.
task automatic test_starve_mix();
  starve_bank_t streams[$];
  int ccd_l, ccd_s, rtr, rcd, rp, ras;
  int stream_cap, be_cap, wr_cap;
  int refi;
  watchdog_limit = 30000;
  ccd_l = $urandom_range(8, 2);
  ccd_s = $urandom_range(ccd_l < 4 ? ccd_l : 4, 2);
  rtr = $urandom_range(5, 2);
  rcd = $urandom_range(10, 4);
  rp = $urandom_range(8, 4);
  ras = $urandom_range(16, rcd > 3 ? rcd - 3 : 1);
  stream_cap = $urandom_range(40, 0);
  be_cap = $urandom_range(400, 16);
  wr_cap = $urandom_range(250, 64);
  refi = $urandom_range(600, 250);
  $display(
      "[tb] CCD_L %0d CCD_S %0d RTR %0d RCD %0d RP %0d RAS %0d REFI %0d, STREAM_CAP %0d BE_CAP %0d WR_CAP %0d",
      ccd_l, ccd_s, rtr, rcd, rp, ras, refi, stream_cap, be_cap, wr_cap);
  tim_value[0] = {8'(ras + rp + $urandom_range(3, 0)), 8'(ras), 8'(rp), 8'(rcd)};
  tim_value[1] = starve_tim1(ccd_l, ccd_s);
  tim_value[3][31:24] = rtr;
  tim_value[6][15:0] = refi;
  apply_reset();
  boot();
  starve_sched_caps(stream_cap, be_cap, wr_cap);
  starve_reset_state();
  streams.push_back('{0, $urandom_range(7, 0), $urandom_range(3, 0), $urandom_range(400, 100)});
  if ($urandom_range(1, 0)) begin
    starve_bank_t second = starve_other_bank(streams, 0);
    second.row = $urandom_range(400, 100);
    streams.push_back(second);
  end
  foreach (streams[i])
    $display(
        "[tb] stream bank %0d: rank 0 bg %0d ba %0d row %0d",
        i,
        streams[i].bg,
        streams[i].ba,
        streams[i].row
    );
  starve_streams_on = 1;
  fork
    starve_watch_loop();
    starve_stream(0, streams[0], 0, 96, $urandom_range(16, 8));
    starve_stream(2, streams[streams.size()-1], 0, 96, $urandom_range(16, 8));
  join_none
  repeat (100) @(posedge clk);
  starve_mix_requests(streams, 1500, 40);
  starve_wait_served();
  starve_close("mix");
  disable fork;
endtask

// ---------------------------------------------------------------------------
// Directed probes

// Bank X of the urgent-order tests' streams (rank 0, bank group 2, bank 0, row 5), a quiet bank Y of
// the same rank and a bank V of rank 1
starve_bank_t starve_x = '{0, 2, 0, 5};
starve_bank_t starve_y = '{0, 5, 1, 9};
starve_bank_t starve_v = '{1, 5, 0, 9};

task automatic starve_start_streams(starve_bank_t bank, int outstanding = 16);
  starve_streams_on = 1;
  fork
    starve_watch_loop();
    starve_stream(0, bank, 0, 60, outstanding);
    starve_stream(2, bank, 60, 60, outstanding);
  join_none
endtask

function automatic bit [39:0] starve_at(starve_bank_t bank, int row, int col);
  return address_at(0, bank.rank, bank.bg, bank.ba, row, col);
endfunction

// Best-effort reads past BE_CAP on the bank of an urgent stream, with X taking an RD only every
// 6 cycles, so that the data bus is free two thirds of the time. The read of Y is the control,
// ahead of the others on its port because R beats follow the port's AR order.
task automatic test_starve_be_bank();
  watchdog_limit = 20000;
  tim_value[1]   = starve_tim1(6, 2);
  apply_reset();
  boot();
  starve_sched_caps(15, 64, 1000);
  starve_reset_state();
  starve_start_streams(starve_x);
  repeat (400) @(posedge clk);
  void'(starve_read(5, starve_at(starve_y, starve_y.row, 5), "host read of Y"));
  void'(starve_read(5, starve_at(starve_x, 9, 5), "host read, another row of X"));
  void'(starve_read(4, starve_at(starve_x, starve_x.row, 125), "best-effort read, row hit on X"));
  starve_wait_served();
  starve_close("best-effort reads on X");
  disable fork;
endtask

// Writes to the bank of an urgent stream: 24 of port 4 to X, more than the write queue keeps for
// one port, a partial one among them, and two host writes to Y as the control
task automatic test_starve_write_bank();
  sl_tb_burst writes[$];
  int answered = 0;
  int written = 0;
  watchdog_limit = 20000;
  tim_value[1]   = starve_tim1(6, 2);
  apply_reset();
  boot();
  starve_sched_caps(15, 400, 200);
  starve_reset_state();
  starve_start_streams(starve_x);
  repeat (400) @(posedge clk);
  for (int i = 0; i < 24; i++) begin
    bit [39:0] addr = starve_at(starve_x, i < 4 ? starve_x.row : 9, i < 4 ? 120 + i : i);
    writes.push_back(
        starve_write(
        4, addr, i < 4 ? "write, stream row of X" : "write, another row of X", i == 5 ? 60 : 100));
  end
  for (int i = 0; i < 2; i++)
    void'(starve_write(5, starve_at(starve_y, starve_y.row, i), "host write of Y"));
  starve_wait_served();
  foreach (writes[i]) begin
    bit [30:0] fold = fold_of(writes[i].addr);
    if (writes[i].done) answered++;
    if (starve_wr_time.exists(fold)) written++;
  end
  $display("[tb] writes to X: %0d of %0d with their B, %0d with their WR", answered, writes.size(),
           written);
  starve_close("writes on X");
  disable fork;
endtask

// Urgent row-hit streams on both ranks at once: X on rank 0 from ports 0 and 2, V on rank 1 from
// ports 1 and 3, twelve reads outstanding each
task automatic test_starve_two_ranks();
  int rd[2] = '{0, 0};
  longint from;
  watchdog_limit = 20000;
  apply_reset();
  boot();
  starve_reset_state();
  starve_streams_on = 1;
  fork
    starve_watch_loop();
    starve_stream(0, starve_x, 0, 60, 12);
    starve_stream(2, starve_x, 60, 60, 12);
    starve_stream(1, starve_v, 0, 60, 12);
    starve_stream(3, starve_v, 60, 60, 12);
  join_none
  repeat (500) @(posedge clk);
  from = u_ddr0.trace.size();
  for (int waited = 0; waited < 2500 && starve_overdue.size() == 0; waited += 8)
    repeat (8) @(posedge clk);
  for (int i = from; i < u_ddr0.trace.size(); i++)
    if (u_ddr0.trace[i].cmd == `SL_CMD_RD) rd[u_ddr0.trace[i].cs[1]]++;
  $display("[tb] RDs from cycle 500 of the streams on: rank 0 %0d, rank 1 %0d", rd[0], rd[1]);
  check(rd[0] > 0 && rd[1] > 0, $sformatf("a rank took no RD: rank 0 %0d, rank 1 %0d", rd[0], rd[1]
        ));
  starve_close("streams on both ranks");
  disable fork;
endtask

// Reads with an uncorrectable first decode beside an urgent stream on X (an RD every 6 cycles): a
// streaming read of Y and, behind its retry, a streaming read to another row of Y; then a host
// read of Y with a bad first decode, and a streaming read of X's open row with one
task automatic test_starve_retry();
  bit [39:0] bad[3];
  watchdog_limit = 20000;
  tim_value[1]   = starve_tim1(6, 2);
  apply_reset();
  boot();
  starve_reset_state();
  bad[0] = starve_at(starve_y, starve_y.row, 3);
  bad[1] = starve_at(starve_y, starve_y.row + 2, 4);
  bad[2] = starve_at(starve_x, starve_x.row, 126);
  foreach (bad[i]) corrupt_first_read(fold_of(bad[i]));
  starve_start_streams(starve_x);
  repeat (400) @(posedge clk);
  void'(starve_read(1, bad[0], "streaming read of Y, bad first decode", 1));
  void'(starve_read(
      3, starve_at(starve_y, starve_y.row + 1, 3), "streaming read, another row of Y", 1
  ));
  repeat (300) @(posedge clk);
  void'(starve_read(5, bad[1], "host read of Y, bad first decode"));
  void'(starve_read(1, bad[2], "streaming read of X's open row, bad first decode", 1));
  starve_wait_served();
  foreach (bad[i])
    check(column_count(0, `SL_CMD_RD, fold_of(bad[i])) == 2 || starve_overdue.size() > 0, $sformatf(
          "line %s read %0d times, expected 2 (the read and its retry)",
          starve_where(
              bad[i]
          ),
          column_count(
              0, `SL_CMD_RD, fold_of(bad[i])
          )
          ));
  starve_close("retries beside a stream");
  disable fork;
  u_ddr0.clear_faults();
endtask

// Victim refresh of X pending under its stream. Row 5 of X is brought one ACT short of
// MG_THRESH, so the stream's own ACT makes it the aggressor, and the stream then holds X's pair.
task automatic starve_vr_setup(bit hammer_y);
  bit [31:0] cfg0 = `SL_RH_CFG0_RESET;
  cfg0[`SL_RH_CFG0_RAA_IMT] = 500;
  cfg0[`SL_RH_CFG0_RAA_MMT] = 1000;
  rh_cfg0 = cfg0;
  rh_cfg1 = rh_cfg1_value(16);
  tim_value[1] = starve_tim1(6, 2);
  apply_reset();
  boot();
  hammer_to_threshold(starve_x.rank, starve_x.bg, starve_x.ba, starve_x.row, 16);
  if (hammer_y) hammer_to_threshold(starve_y.rank, starve_y.bg, starve_y.ba, 300, 16);
  wait_idle();
  starve_reset_state();
  starve_start_streams(starve_x);
endtask

function automatic void starve_victim_report(starve_bank_t bank, int aggressor);
  longint first = row_command_at(
      0, `SL_CMD_ACT, bank.rank, bank.bg * 4 + bank.ba, aggressor - 1, 0
  );
  longint second = row_command_at(
      0, `SL_CMD_ACT, bank.rank, bank.bg * 4 + bank.ba, aggressor + 1, 0
  );
  $display("[tb] victim ACTs of rank %0d bg %0d ba %0d around row %0d: %s and %s", bank.rank,
           bank.bg, bank.ba, aggressor, first < 0 ? "none" : $sformatf("%0d", first),
           second < 0 ? "none" : $sformatf("%0d", second));
endfunction

// The pair of X waits under the stream, and row 300 of Y reaches MG_THRESH behind it. A
// best-effort read to that aggressor row needs an ACT that the pending victim refresh of Y holds;
// a read to another row of Y is the control.
task automatic test_starve_vr_chain();
  watchdog_limit = 60000;
  starve_vr_setup(1);
  repeat (400) @(posedge clk);
  wait_done(starve_read(5, starve_at(starve_y, 300, 1), "host read, trigger of Y's row 300"));
  wait_done(starve_read(5, starve_at(starve_y, 340, 1), "host read, closes Y's row 300"));
  void'(starve_read(4, starve_at(starve_y, 300, 2), "best-effort read, aggressor row 300 of Y"));
  void'(starve_read(5, starve_at(starve_y, 341, 2), "host read, another row of Y"));
  starve_wait_served();
  starve_victim_report(starve_x, starve_x.row);
  starve_victim_report(starve_y, 300);
  starve_close("victim refresh of Y behind X's");
  disable fork;
endtask

// An urgent read to another row of X while the victim refresh of X is pending
task automatic test_starve_vr_other_row();
  watchdog_limit = 60000;
  starve_vr_setup(0);
  repeat (400) @(posedge clk);
  void'(starve_read(1, starve_at(starve_x, 9, 5), "streaming read, another row of X", 1));
  starve_wait_served();
  starve_victim_report(starve_x, starve_x.row);
  starve_close("urgent read to another row of X");
  disable fork;
endtask

task automatic run_starve_test(string name, output bit found);
  found = 1;
  case (name)
    "starve_mix":
    fork
      test_starve_mix();
    join
    "starve_paced":
    fork
      test_starve_paced();
    join
    "starve_be_bank":
    fork
      test_starve_be_bank();
    join
    "starve_write_bank":
    fork
      test_starve_write_bank();
    join
    "starve_two_ranks":
    fork
      test_starve_two_ranks();
    join
    "starve_retry":
    fork
      test_starve_retry();
    join
    "starve_vr_chain":
    fork
      test_starve_vr_chain();
    join
    "starve_vr_other_row":
    fork
      test_starve_vr_other_row();
    join
    default: found = 0;
  endcase
endtask
