// Top-level testbench settings and helpers, included into tb_top

// Configuration programmed by boot
bit [31:0] tim_value[7] = '{
    `SL_TIM0_RESET,
    `SL_TIM1_RESET,
    `SL_TIM2_RESET,
    `SL_TIM3_RESET,
    `SL_TIM4_RESET,
    `SL_TIM5_RESET,
    `SL_TIM6_RESET
};
int read_latency = 8;
bit [31:0] ref_cfg = `SL_REF_CFG_RESET;
bit [31:0] ref_window = `SL_REF_WINDOW_RESET;
bit [31:0] ras_cfg = `SL_RAS_CFG_RESET;
bit [31:0] rh_cfg0 = `SL_RH_CFG0_RESET;
bit [31:0] rh_cfg1 = `SL_RH_CFG1_RESET;
int frame_period = 0;
localparam bit [63:0] sl_tb_poison_pattern0 = 64'h1111_2222_3333_4444;
localparam bit [63:0] sl_tb_poison_pattern1 = 64'h9876_5432_1FED_CBA9;

typedef struct {
  int cmd;
  int ranks;
  bit ab;
  int payload;
  int wait_cycles;
} init_step_t;

init_step_t init_table[$] = '{
    '{`SL_CMD_NOP, 0, 0, 0, 200},
    '{`SL_CMD_PRE, 3, 1, 0, 10},
    '{`SL_CMD_MRW, 3, 0, 16'h0A12, 8},
    '{`SL_CMD_MRW, 3, 0, 16'h0B34, 8},
    '{`SL_CMD_MPC, 1, 0, 16'h0055, 4},
    '{`SL_CMD_MRW, 2, 0, 16'h0C56, 12}
};

// Frame boundary pulses, a few cycles wide because the input is asynchronous
task automatic frame_pulse(int high_cycles = 4);
  frame_sync <= 1;
  u_ddr0.frame_edge();
  u_ddr1.frame_edge();
  repeat (high_cycles) @(posedge clk);
  frame_sync <= 0;
endtask

initial begin
  forever begin
    @(posedge clk);
    if (frame_period > 0 && rst_n && cycle % frame_period == 0) frame_pulse();
  end
end

// ---------------------------------------------------------------------------
// Register access

task automatic csr_write(bit [15:0] addr, bit [31:0] data, bit expect_error = 0);
  bit error;
  @(posedge clk);
  u_apb.write(addr, data, error);
  if (!error) begin
    u_ddr0.register_write(addr, data);
    u_ddr1.register_write(addr, data);
  end
  check(error == expect_error, $sformatf(
        "APB write 0x%04h = 0x%08h: pslverr %0d, expected %0d", addr, data, error, expect_error));
  check(u_apb.last_waits == 0, $sformatf(
        "APB write 0x%04h took %0d wait states", addr, u_apb.last_waits));
endtask

task automatic csr_read(bit [15:0] addr, output bit [31:0] data, input bit expect_error = 0);
  bit error;
  @(posedge clk);
  u_apb.read(addr, data, error);
  check(error == expect_error, $sformatf(
        "APB read 0x%04h: pslverr %0d, expected %0d", addr, error, expect_error));
  check(u_apb.last_waits == 1, $sformatf(
        "APB read 0x%04h took %0d wait states, expected 1", addr, u_apb.last_waits));
endtask

task automatic csr_poll(bit [15:0] addr, bit [31:0] mask, bit [31:0] value, int limit = 20000);
  bit [31:0] data;
  int tries = 0;
  do begin
    csr_read(addr, data);
    tries++;
  end while ((data & mask) != value && tries < limit);
  check((data & mask) == value, $sformatf(
        "register 0x%04h never reached 0x%0h under mask 0x%0h", addr, value, mask));
endtask

function automatic bit [15:0] port_counter(int port, bit [15:0] offset);
  return `SL_CSR_PORT_CNT0 + port * `SL_PORT_CNT_STRIDE + offset;
endfunction

function automatic bit [15:0] fw_base_address(int port, int window);
  return `SL_CSR_FW_BASE + port * `SL_FW_PORT_STRIDE + window * `SL_FW_WIN_STRIDE;
endfunction

// ---------------------------------------------------------------------------
// Reset and boot

task automatic apply_reset(int cycles = 12);
  @(posedge clk);
  rst_n <= 0;
  bfm_rst_n <= 0;
  u_ddr0.controller_reset();
  u_ddr1.controller_reset();
  repeat (cycles) @(posedge clk);
  model.fw_reset();
  model.clear_counters();
  bfm_rst_n <= 1;
  @(posedge clk);
  rst_n <= 1;
endtask

task automatic write_map();
  bit [31:0] map_cfg = {23'd0, model.map.rank_en, 3'd0, 5'(model.map.row_bits)};
  map_cfg[`SL_MAP_CFG_RESERVE] = model.spare.reserve_j;
  csr_write(`SL_CSR_MAP_CFG, map_cfg);
  for (int i = 0; i < 8; i++) csr_write(`SL_CSR_MAP_SEL0 + 4 * i, model.map.select_register(i));
  for (int i = 0; i < 3; i++) csr_write(`SL_CSR_HASH_BG0 + 4 * i, {14'd0, model.map.hash_bg[i]});
  for (int i = 0; i < 2; i++) csr_write(`SL_CSR_HASH_BA0 + 4 * i, {14'd0, model.map.hash_ba[i]});
endtask

task automatic write_init_table();
  for (int i = 0; i < init_table.size(); i++) begin
    bit [31:0] word = 0;
    word[`SL_INIT_CMD] = init_table[i].cmd;
    word[`SL_INIT_RANK_MASK] = init_table[i].ranks;
    word[`SL_INIT_AB] = init_table[i].ab;
    word[`SL_INIT_PAYLOAD] = init_table[i].payload;
    csr_write(`SL_CSR_INIT_STEP0 + i * `SL_INIT_STEP_STRIDE, word);
    csr_write(`SL_CSR_INIT_STEP0 + i * `SL_INIT_STEP_STRIDE + 4, init_table[i].wait_cycles);
  end
  csr_write(`SL_CSR_INIT_CFG, init_table.size());
endtask

task automatic configure_models();
  u_ddr0.set_timing(tim_value[0], tim_value[1], tim_value[2], tim_value[3], tim_value[4],
                    tim_value[5], tim_value[6]);
  u_ddr1.set_timing(tim_value[0], tim_value[1], tim_value[2], tim_value[3], tim_value[4],
                    tim_value[5], tim_value[6]);
  u_ddr0.read_latency = read_latency;
  u_ddr1.read_latency = read_latency;
  u_ddr0.row_bits = model.map.row_bits;
  u_ddr1.row_bits = model.map.row_bits;
  u_ddr0.ranks_used = model.map.rank_en ? 2'b11 : 2'b01;
  u_ddr1.ranks_used = model.map.rank_en ? 2'b11 : 2'b01;
endtask

task automatic boot(bit enable = 1);
  bit [31:0] data;
  phy_ready <= 1;
  repeat (4) @(posedge clk);
  configure_models();
  csr_read(`SL_CSR_ID, data);
  check(data == `SL_ID_VALUE, $sformatf("ID 0x%08h", data));
  for (int i = 0; i < 7; i++) csr_write(`SL_CSR_TIM0 + 4 * i, tim_value[i]);
  write_map();
  csr_write(`SL_CSR_REF_CFG, ref_cfg);
  csr_write(`SL_CSR_REF_WINDOW, ref_window);
  csr_write(`SL_CSR_RH_CFG0, rh_cfg0);
  csr_write(`SL_CSR_RH_CFG1, rh_cfg1);
  csr_write(`SL_CSR_RAS_CFG, ras_cfg);
  write_init_table();
  u_ddr0.log_on = 1;
  u_ddr1.log_on = 1;
  csr_write(`SL_CSR_CTRL, 32'h2);
  csr_poll(`SL_CSR_STATUS, 32'h3, 32'h1);
  u_ddr0.log_on = 0;
  u_ddr1.log_on = 0;
  if (enable) csr_write(`SL_CSR_CTRL, 32'h1);
endtask

// ---------------------------------------------------------------------------
// AXI helpers

function automatic void submit(sl_tb_burst b);
  case (b.port)
    0:
    if (b.write) u_axi0.write(b);
    else u_axi0.read(b);
    1:
    if (b.write) u_axi1.write(b);
    else u_axi1.read(b);
    2:
    if (b.write) u_axi2.write(b);
    else u_axi2.read(b);
    3:
    if (b.write) u_axi3.write(b);
    else u_axi3.read(b);
    4:
    if (b.write) u_axi4.write(b);
    else u_axi4.read(b);
    default:
    if (b.write) u_axi5.write(b);
    else u_axi5.read(b);
  endcase
endfunction

function automatic sl_tb_burst write_burst(int port, bit [39:0] addr, int len = 1, int size = 5,
                                           int burst = 1, int strobe_pct = 100);
  sl_tb_burst b = new(port, 1, addr, len, size, burst, $urandom);
  b.fill_random(strobe_pct);
  submit(b);
  return b;
endfunction

function automatic sl_tb_burst read_burst(int port, bit [39:0] addr, int len = 1, int size = 5,
                                          int burst = 1);
  sl_tb_burst b = new(port, 0, addr, len, size, burst, $urandom);
  submit(b);
  return b;
endfunction

function automatic bit port_idle(int port);
  case (port)
    0: return u_axi0.idle();
    1: return u_axi1.idle();
    2: return u_axi2.idle();
    3: return u_axi3.idle();
    4: return u_axi4.idle();
    default: return u_axi5.idle();
  endcase
endfunction

function automatic int port_outstanding(int port);
  case (port)
    0: return u_axi0.outstanding_reads() + u_axi0.outstanding_writes();
    1: return u_axi1.outstanding_reads() + u_axi1.outstanding_writes();
    2: return u_axi2.outstanding_reads() + u_axi2.outstanding_writes();
    3: return u_axi3.outstanding_reads() + u_axi3.outstanding_writes();
    4: return u_axi4.outstanding_reads() + u_axi4.outstanding_writes();
    default: return u_axi5.outstanding_reads() + u_axi5.outstanding_writes();
  endcase
endfunction

function automatic int port_waiting(int port, bit write);
  case (port)
    0: return write ? u_axi0.waiting_writes() : u_axi0.waiting_reads();
    1: return write ? u_axi1.waiting_writes() : u_axi1.waiting_reads();
    2: return write ? u_axi2.waiting_writes() : u_axi2.waiting_reads();
    3: return write ? u_axi3.waiting_writes() : u_axi3.waiting_reads();
    4: return write ? u_axi4.waiting_writes() : u_axi4.waiting_reads();
    default: return write ? u_axi5.waiting_writes() : u_axi5.waiting_reads();
  endcase
endfunction

// Address valid of one port's read or write channel in the current cycle
function automatic bit port_address_valid(int port, bit write);
  case (port)
    0: return write ? s_axi0_awvalid : s_axi0_arvalid;
    1: return write ? s_axi1_awvalid : s_axi1_arvalid;
    2: return write ? s_axi2_awvalid : s_axi2_arvalid;
    3: return write ? s_axi3_awvalid : s_axi3_arvalid;
    4: return write ? s_axi4_awvalid : s_axi4_arvalid;
    default: return write ? s_axi5_awvalid : s_axi5_arvalid;
  endcase
endfunction

task automatic wait_done(sl_tb_burst b);
  while (!b.done && !b.dropped) @(posedge clk);
endtask

task automatic wait_idle(bit [5:0] ports = 6'h3F);
  bit busy;
  do begin
    @(posedge clk);
    busy = 0;
    for (int p = 0; p < 6; p++) if (ports[p] && !port_idle(p)) busy = 1;
  end while (busy);
endtask

task automatic set_backpressure(int port, int ready_pct, int delay_max);
  case (port)
    0: begin
      u_axi0.b_ready_pct = ready_pct;
      u_axi0.r_ready_pct = ready_pct;
      u_axi0.aw_delay_max = delay_max;
      u_axi0.w_delay_max = delay_max;
      u_axi0.ar_delay_max = delay_max;
      u_axi0.w_gap_pct = 100 - ready_pct;
    end
    1: begin
      u_axi1.b_ready_pct = ready_pct;
      u_axi1.r_ready_pct = ready_pct;
      u_axi1.aw_delay_max = delay_max;
      u_axi1.w_delay_max = delay_max;
      u_axi1.ar_delay_max = delay_max;
      u_axi1.w_gap_pct = 100 - ready_pct;
    end
    2: begin
      u_axi2.b_ready_pct = ready_pct;
      u_axi2.r_ready_pct = ready_pct;
      u_axi2.aw_delay_max = delay_max;
      u_axi2.w_delay_max = delay_max;
      u_axi2.ar_delay_max = delay_max;
      u_axi2.w_gap_pct = 100 - ready_pct;
    end
    3: begin
      u_axi3.b_ready_pct = ready_pct;
      u_axi3.r_ready_pct = ready_pct;
      u_axi3.aw_delay_max = delay_max;
      u_axi3.w_delay_max = delay_max;
      u_axi3.ar_delay_max = delay_max;
      u_axi3.w_gap_pct = 100 - ready_pct;
    end
    4: begin
      u_axi4.b_ready_pct = ready_pct;
      u_axi4.r_ready_pct = ready_pct;
      u_axi4.aw_delay_max = delay_max;
      u_axi4.w_delay_max = delay_max;
      u_axi4.ar_delay_max = delay_max;
      u_axi4.w_gap_pct = 100 - ready_pct;
    end
    default: begin
      u_axi5.b_ready_pct = ready_pct;
      u_axi5.r_ready_pct = ready_pct;
      u_axi5.aw_delay_max = delay_max;
      u_axi5.w_delay_max = delay_max;
      u_axi5.ar_delay_max = delay_max;
      u_axi5.w_gap_pct = 100 - ready_pct;
    end
  endcase
endtask

// Random legal burst inside [base, base + span)
function automatic sl_tb_burst random_burst(int port, bit write, bit [39:0] base, bit [39:0] span,
                                            int max_len = 15, int strobe_pct = 90);
  int kind = $urandom_range(9, 0);
  int burst = (kind < 6) ? 1 : (kind < 8) ? 2 : 0;
  int size = ($urandom_range(3, 0) == 0) ? $urandom_range(4, 0) : 5;
  int len;
  bit [39:0] addr;
  bit [39:0] total;
  sl_tb_burst b;
  if (burst == 2) begin
    int choice = $urandom_range(3, 0);
    len = (choice == 0) ? 1 : (choice == 1) ? 3 : (choice == 2) ? 7 : 15;
  end else if (burst == 0) len = $urandom_range(3, 0);
  else len = $urandom_range(max_len, 0);
  total = (len + 1) << size;
  addr  = base + (({$urandom, $urandom} % span) & ~40'h0);
  if (burst == 2) addr = addr & ~((40'd1 << size) - 1);
  if (burst == 1 && addr[11:0] + total > 4096) addr = (addr >= base + total) ? addr - total : base;
  if (addr < base) addr = base;
  b = new(port, write, addr, len, size, burst, $urandom);
  if (write) b.fill_random($urandom_range(1, 0) ? 100 : strobe_pct);
  return b;
endfunction

task automatic random_traffic(int port, int bursts, int write_pct, bit [39:0] base, bit [39:0] span,
                              int max_outstanding = 8, int max_len = 15);
  for (int i = 0; i < bursts; i++) begin
    sl_tb_burst b;
    while (port_outstanding(port) >= max_outstanding) @(posedge clk);
    b = random_burst(port, $urandom_range(99, 0) < write_pct, base, span, max_len);
    submit(b);
    if ($urandom_range(3, 0) == 0) @(posedge clk);
  end
endtask

// Counter registers against the model
task automatic check_port_counters(bit [5:0] ports = 6'h3F);
  bit [31:0] data;
  for (int p = 0; p < 6; p++) begin
    if (!ports[p]) continue;
    csr_read(port_counter(p, `SL_PORT_CNT_RD_BYTES), data);
    check(data == 32'(model.rd_bytes[p]), $sformatf(
          "port %0d RD_BYTES %0d, expected %0d", p, data, model.rd_bytes[p]));
    csr_read(port_counter(p, `SL_PORT_CNT_WR_BYTES), data);
    check(data == 32'(model.wr_bytes[p]), $sformatf(
          "port %0d WR_BYTES %0d, expected %0d", p, data, model.wr_bytes[p]));
    csr_read(port_counter(p, `SL_PORT_CNT_DECERR), data);
    check(data == model.decerr_bursts[p], $sformatf(
          "port %0d DECERR %0d, expected %0d", p, data, model.decerr_bursts[p]));
    csr_read(port_counter(p, `SL_PORT_CNT_WORST_LAT), data);
    check(data == model.worst_latency[p], $sformatf(
          "port %0d WORST_LAT %0d, expected %0d", p, data, model.worst_latency[p]));
  end
endtask

// Read back every line of a region with full-line bursts, strictly ordered after all writes
task automatic read_back(int port, bit [39:0] base, int lines_count);
  for (int i = 0; i < lines_count; i += 4) begin
    while (port_outstanding(port) >= 8) @(posedge clk);
    void'(read_burst(port, base + 64 * i, 7));
  end
  wait_idle(6'h1 << port);
endtask

task automatic check_ras_counter(bit [15:0] addr, int expected, bit at_least, string name);
  bit [31:0] data;
  csr_read(addr, data);
  if (at_least)
    check(data >= expected, $sformatf("%s %0d, expected at least %0d", name, data, expected));
  else check(data == expected, $sformatf("%s %0d, expected %0d", name, data, expected));
endtask

// Every admitted write has reached the DRAM
task automatic wait_dram_idle();
  wait_idle();
  csr_poll(`SL_CSR_STATUS, 32'h1 << `SL_STATUS_IDLE, 32'h1 << `SL_STATUS_IDLE);
endtask

// A DRAM location of the current map on one subchannel
function automatic bit [39:0] address_at(int sc, int rank, int bg, int ba, int row, int col);
  return {model.map.line_of(sc, rank, bg, ba, row, col), 6'd0};
endfunction

// A second map with hashing, for map-independent behaviour
function automatic void use_alternate_map();
  int order[32] = '{
      6,
      29,
      0,
      1,
      2,
      3,
      4,
      5,
      7,
      8,
      9,
      10,
      11,
      12,
      13,
      14,
      15,
      16,
      17,
      18,
      19,
      20,
      21,
      22,
      23,
      24,
      25,
      26,
      27,
      28,
      30,
      31
  };
  foreach (order[i]) model.map.select[i] = order[i];
  model.map.hash_bg[0] = 18'h0_0011;
  model.map.hash_bg[2] = 18'h0_0300;
  model.map.hash_ba[0] = 18'h0_1000;
endfunction

// ---------------------------------------------------------------------------
// Ordering-model counterexamples

// Line image after a write of one line over an older image
function automatic bit [511:0] merged_line(bit [511:0] old, sl_tb_burst w);
  bit [63:0] masks[bit [33:0]];
  bit [511:0] datas[bit [33:0]];
  bit [511:0] value = old;
  model.write_lines(w, masks, datas);
  foreach (masks[line])
  for (int o = 0; o < 64; o++) if (masks[line][o]) value[8*o+:8] = datas[line][8*o+:8];
  return value;
endfunction

// A full-line read (two 32-byte beats) against one image and response
function automatic bit line_read_is(sl_tb_burst r, bit [511:0] expected, bit [1:0] resp);
  if (r.rdata.size() != 2 || r.rresp_beats.size() != 2) return 0;
  for (int n = 0; n < 2; n++) begin
    if (r.rresp_beats[n] != resp) return 0;
    if (resp == 2'b00 && r.rdata[n] != expected[256*n+:256]) return 0;
  end
  return 1;
endfunction

function automatic string line_read_text(sl_tb_burst r);
  string text = "";
  foreach (r.rdata[n])
  text = {text, $sformatf(" beat %0d resp %0d data %064h", n, r.rresp_beats[n], r.rdata[n])};
  return text;
endfunction

function automatic void check_line_read(sl_tb_burst r, bit [511:0] expected, bit [1:0] resp,
                                        string what);
  check(line_read_is(r, expected, resp), $sformatf(
        "%s: %s returned%s, expected resp %0d data %0128h",
        what,
        r.describe(),
        line_read_text(
            r
        ),
        resp,
        expected
        ));
endfunction

function automatic bit [30:0] fold_of(bit [39:0] addr);
  return model.map.fold(addr[39:6]);
endfunction

// Two devices of a line corrupted so that the decode is uncorrectable. The corruption is
// applied to the next RD of the line only, because a line rewritten by a WR must read clean.
localparam int sl_tb_bad_device0 = 1;
localparam int sl_tb_bad_device1 = 6;

function automatic void check_double_fault_is_ue(bit [30:0] fold);
  image_t  error_image = '0;
  decode_t outcome;
  for (int b = 0; b < 16; b++) begin
    error_image[40*b+4*sl_tb_bad_device0+:4] = sl_tb_poison_pattern0[4*b+:4];
    error_image[40*b+4*sl_tb_bad_device1+:4] = sl_tb_poison_pattern1[4*b+:4];
  end
  outcome = decode_line(encode_line('0, fold) ^ error_image, fold);
  check(outcome.result == DEC_UE, "double-device corruption is not uncorrectable");
endfunction

function automatic void corrupt_first_read(bit [30:0] fold);
  check_double_fault_is_ue(fold);
  u_ddr0.corrupt_next_read(fold, sl_tb_bad_device0, sl_tb_poison_pattern0);
  u_ddr0.corrupt_next_read(fold, sl_tb_bad_device1, sl_tb_poison_pattern1);
endfunction

// Column commands of subchannel 0 to one line since a trace position
function automatic int column_count(int from, int cmd, bit [30:0] fold);
  int n = 0;
  for (int i = from; i < u_ddr0.trace.size(); i++)
  if (u_ddr0.trace[i].cmd == cmd && u_ddr0.trace[i].fold == fold) n++;
  return n;
endfunction

function automatic int column_time(int from, int cmd, bit [30:0] fold, int nth);
  int n = 0;
  for (int i = from; i < u_ddr0.trace.size(); i++)
  if (u_ddr0.trace[i].cmd == cmd && u_ddr0.trace[i].fold == fold) begin
    if (n == nth) return u_ddr0.trace[i].t;
    n++;
  end
  return -1;
endfunction

task automatic wait_columns(int from, int cmd, bit [30:0] fold, int count, int limit);
  int waited = 0;
  while (column_count(
      from, cmd, fold
  ) < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
endtask

task automatic wait_accepted(sl_tb_burst b);
  while (b.t_accept < 0 && !b.dropped) @(posedge clk);
endtask

// The stage 2 spacing rules on the traced command stream of subchannel 0
function automatic void check_bus_spacing();
  int pairs = 0;
  for (int i = 1; i < u_ddr0.trace.size(); i++) begin
    for (int j = i - 1; j >= 0 && u_ddr0.trace[j].t >= u_ddr0.trace[i].t - 1; j--) begin
      bit column_i = u_ddr0.trace[i].cmd inside {`SL_CMD_RD, `SL_CMD_WR};
      bit column_j = u_ddr0.trace[j].cmd inside {`SL_CMD_RD, `SL_CMD_WR};
      if (u_ddr0.trace[j].t != u_ddr0.trace[i].t - 1) continue;
      pairs++;
      check(
          !(column_i && column_j), $sformatf(
          "column commands in consecutive cycles %0d and %0d", u_ddr0.trace[j].t, u_ddr0.trace[i].t
          ));
      check(
          !(u_ddr0.trace[i].cmd == `SL_CMD_ACT && u_ddr0.trace[j].cmd == `SL_CMD_ACT &&
              (u_ddr0.trace[i].cs & u_ddr0.trace[j].cs) != 0),
          $sformatf(
          "ACTs to one rank in consecutive cycles %0d and %0d", u_ddr0.trace[j].t, u_ddr0.trace[i].t
          ));
    end
  end
  $display("[tb] %0d commands traced, %0d pairs in consecutive cycles", u_ddr0.trace.size(), pairs);
endfunction

// ---------------------------------------------------------------------------
// Maintenance seen by the device models

function automatic void report_maintenance();
  if ($test$plusargs("MAINT_LOG"))
    foreach (u_ddr0.maint_log[i])
    $display(
        "[tb] ddr0 cycle %0d: cmd %0d rank %0d ab %0d ba %0d",
        u_ddr0.maint_log[i].t,
        u_ddr0.maint_log[i].cmd,
        u_ddr0.maint_log[i].rank,
        u_ddr0.maint_log[i].ab,
        u_ddr0.maint_log[i].ba
    );
  for (int sc = 0; sc < 2; sc++) begin
    int ref_ab = sc ? u_ddr1.ref_ab_count : u_ddr0.ref_ab_count;
    int ref_sb = sc ? u_ddr1.ref_sb_count : u_ddr0.ref_sb_count;
    int rfm_sb = sc ? u_ddr1.rfm_sb_count : u_ddr0.rfm_sb_count;
    int victims = 0;
    int margin = sc ? u_ddr1.refresh_worst_margin : u_ddr0.refresh_worst_margin;
    for (int b = 0; b < 64; b++)
    victims += sc ? u_ddr1.victim_refreshes[b] : u_ddr0.victim_refreshes[b];
    $display(
        "[tb] ddr%0d: %0d REFab, %0d REFsb, %0d RFMsb, %0d victim refreshes, %0d SRE, %0d SRX, smallest refresh margin %0d",
        sc, ref_ab, ref_sb, rfm_sb, victims, sc ? u_ddr1.sre_count : u_ddr0.sre_count,
        sc ? u_ddr1.srx_count : u_ddr0.srx_count, margin);
  end
endfunction

// Maintenance commands of one subchannel since a log position (ab or rank -1: any)
function automatic int maint_count(int sc, int from, int cmd, int ab = -1, int rank = -1);
  return sc ? u_ddr1.maint_count(from, cmd, ab, rank) : u_ddr0.maint_count(from, cmd, ab, rank);
endfunction

// BANK_ACT and BANK_MIT of every bank against the commands the device models saw
task automatic check_bank_counters();
  bit [31:0] data;
  repeat (200) @(posedge clk);
  for (int i = 0; i < 128; i++) begin
    int sc = i / 64;
    int b = i % 64;
    int acts = sc ? u_ddr1.act_count[b] : u_ddr0.act_count[b];
    int mits = sc ? u_ddr1.rfm_count[b] + u_ddr1.victim_refreshes[b] :
        u_ddr0.rfm_count[b] + u_ddr0.victim_refreshes[b];
    csr_read(`SL_CSR_BANK_ACT0 + 4 * i, data);
    check(data == 32'(acts), $sformatf("BANK_ACT[%0d] %0d, the DFI carried %0d ACTs", i, data, acts
          ));
    csr_read(`SL_CSR_BANK_MIT0 + 4 * i, data);
    check(data == 32'(mits), $sformatf(
          "BANK_MIT[%0d] %0d, the DFI carried %0d RFMs and victim refreshes", i, data, mits));
  end
endtask

// Reset in mid-operation, then an AXI write, an AXI read and an APB read in the first cycle after
// it. The BFMs leave reset one cycle early so that their first valid lands in that cycle.
task automatic reset_with_first_access(output sl_tb_burst w, output sl_tb_burst r,
                                       input bit [39:0] where);
  bit [31:0] data;
  bit error;
  @(posedge clk);
  rst_n <= 0;
  bfm_rst_n <= 0;
  u_ddr0.controller_reset();
  u_ddr1.controller_reset();
  repeat (20) @(posedge clk);
  model.fw_reset();
  model.clear_counters();
  w = new(0, 1, where, 1, 5, 1, 8'h31);
  w.fill_random();
  r = new(1, 0, where + 40'h1000, 1, 5, 1, 8'h32);
  submit(w);
  submit(r);
  bfm_rst_n <= 1;
  @(posedge clk);
  rst_n <= 1;
  u_apb.read(`SL_CSR_ID, data, error);
  check(data == `SL_ID_VALUE && !error, $sformatf(
        "first-cycle APB read 0x%08h pslverr %0d", data, error));
  check(w.t_issue == r.t_issue && w.t_issue > 0, "AXI requests not presented together");
  check_first_acceptance(w, r);
endtask

// An access presented in the first cycle after rst_n rises waits one cycle for its ready and is
// accepted at the second edge that samples rst_n high
task automatic check_first_acceptance(sl_tb_burst w, sl_tb_burst r);
  wait_accepted(w);
  wait_accepted(r);
  check(w.t_accept - w.t_issue == 1 && r.t_accept - r.t_issue == 1, $sformatf(
        "first-cycle AXI write accepted %0d and read %0d cycles after they were presented, expected 1",
        w.t_accept - w.t_issue,
        r.t_accept - r.t_issue
        ));
endtask

// The first-cycle requests are served once the controller is enabled again
task automatic serve_first_access(sl_tb_burst w, sl_tb_burst r);
  repeat (50) @(posedge clk);
  check(!w.done && !r.done, "AXI request served while the controller is disabled");
  boot();
  wait_done(w);
  wait_done(r);
  check(w.resp == 0 && r.resp == 0, "first-cycle requests not served OKAY");
  void'(read_burst(2, w.addr, 1));
  wait_idle();
endtask
