// Directed tests for coverage holes

// Error image of one device with a nibble pattern on every beat
function automatic image_t device_image(int device, bit [63:0] pattern);
  image_t image = '0;
  for (int b = 0; b < 16; b++) image[40*b+4*device+:4] = pattern[4*b+:4];
  return image;
endfunction

// Every device corrected on a first read, on both subchannels, and on the retry of a read
// whose first decode was uncorrectable
task automatic test_cover_ecc_devices();
  bit [63:0] pattern = 64'h5A3C_96E1_0F7B_D248;
  bit [63:0] once_pattern = 64'h9876_5432_1FED_CBA9;
  apply_reset();
  boot();
  ras_monitor_start();
  for (int device = 0; device < 10; device++) begin
    sl_tb_burst w[3];
    sl_tb_burst r[3];
    bit [39:0] addr[3];
    bit [30:0] fold[3];
    int other = -1;
    addr[0] = address_at(0, 0, 2, 1, 300 + device, 5);
    addr[1] = address_at(1, 1, 4, 3, 700 + device, 17);
    addr[2] = address_at(0, 1, 6, 0, 900 + device, 33);
    for (int i = 0; i < 3; i++) begin
      fold[i] = fold_of(addr[i]);
      w[i] = write_burst(4, addr[i], 1);
    end
    for (int i = 0; i < 3; i++) wait_done(w[i]);
    wait_dram_idle();

    // Line 2 reads uncorrectable once (this device and another), then corrected on the retry
    for (int step = 1; step < 10 && other < 0; step++) begin
      int candidate = (device + step) % 10;
      decode_t outcome = decode_line(
          encode_line(
              '0, fold[2]
          ) ^ device_image(
              device, pattern
          ) ^ device_image(
              candidate, once_pattern
          ),
          fold[2]
      );
      if (outcome.result == DEC_UE) other = candidate;
    end
    check(other >= 0, $sformatf("no second device makes device %0d uncorrectable", device));
    u_ddr0.corrupt_line(fold[0], device, pattern);
    u_ddr1.corrupt_line(fold[1], device, pattern);
    u_ddr0.corrupt_line(fold[2], device, pattern);
    if (other >= 0) u_ddr0.corrupt_next_read(fold[2], other, once_pattern);

    for (int i = 0; i < 3; i++) r[i] = read_burst(5, addr[i], 1);
    for (int i = 0; i < 3; i++) begin
      wait_done(r[i]);
      check_line_read(r[i], merged_line(0, w[i]), 0, $sformatf(
                      "line %0d with device %0d corrupted", i, device));
    end
    wait_dram_idle();
    ras_settle();
    u_ddr0.clear_faults();
    u_ddr1.clear_faults();
  end
  check_ras_counter(`SL_CSR_ERR_CNT_CE, 30, 1, "ERR_CNT_CE");
  check_ras_registers("corrected devices");
  check_port_counters();
endtask

// Aggressors on the first and the last row of a bank, whose outer victims do not exist
task automatic test_cover_rh_edge_rows();
  int rows[$];
  int b = bank_index(0, 1, 2);
  int top = (1 << model.map.row_bits) - 1;
  rh_cfg1 = rh_cfg1_value(16);
  apply_reset();
  boot();
  rows = '{0, top};
  hammer_rows(5, 0, 0, 1, 2, rows, 600);
  finish_hammer(b);
endtask

// Boot with the init table as the test set it, the DFI checked against the table, then a
// write and a read
task automatic boot_checked_init();
  apply_reset();
  boot(0);
  for (int sc = 0; sc < 2; sc++) begin
    int index = 0;
    check_init_log(sc, index);
  end
  csr_write(`SL_CSR_CTRL, 32'h1);
  begin
    sl_tb_burst w = write_burst(5, 40'h2000, 1);
    wait_done(w);
    void'(read_burst(5, 40'h2000, 1));
    wait_idle();
  end
  check_port_counters(6'h20);
endtask

// Init steps aimed at one rank each, checked on the DFI against the table
task automatic test_cover_init_ranks();
  init_table[2].ranks = 1;
  init_table[3].ranks = 2;
  init_table[5].ranks = 1;
  boot_checked_init();
endtask

// A PREab step aimed at each rank alone, the only source of a one-rank PREab, because the
// scheduler closes banks one at a time
task automatic test_cover_init_preab_ranks();
  init_table[1].ranks = 1;
  init_table.insert(2, '{`SL_CMD_PRE, 2, 1, 0, 10});
  boot_checked_init();
endtask

// Reads and writes past the range of the map on every port answer DECERR
task automatic test_cover_decerr_ports();
  bit [39:0] top;
  apply_reset();
  boot();
  top = 40'h1 << model.map.range_bits();
  for (int p = 0; p < 6; p++) begin
    sl_tb_burst w = write_burst(p, top + 128 * p, 1);
    sl_tb_burst r = read_burst(p, top + 128 * p, 1);
    wait_done(w);
    wait_done(r);
    check(w.resp == 3, $sformatf("port %0d: write past the map answered %0d", p, w.resp));
    check(r.got_decerr, $sformatf("port %0d: read past the map without DECERR", p));
  end
  wait_idle();
  check_port_counters();
endtask

function automatic void set_r_stall(int port, bit stall);
  case (port)
    0: u_axi0.r_stall = stall;
    1: u_axi1.r_stall = stall;
    2: u_axi2.r_stall = stall;
    3: u_axi3.r_stall = stall;
    4: u_axi4.r_stall = stall;
    default: u_axi5.r_stall = stall;
  endcase
endfunction

// Each port in turn holds its R channel while another port reads and writes
task automatic test_cover_r_stall_ports();
  apply_reset();
  boot();
  for (int p = 0; p < 6; p++) begin
    int other = (p + 1) % 6;
    set_r_stall(p, 1);
    for (int i = 0; i < 8; i++) void'(read_burst(p, 40'h4_0000 + 40'h1000 * p + 256 * i, 3));
    random_traffic(other, 40, 50, 40'h6_0000, 40'h4000);
    wait_idle(6'h1 << other);
    check(!port_idle(p), $sformatf("port %0d finished its reads with R stalled", p));
    set_r_stall(p, 0);
    wait_idle();
  end
  check_port_counters();
endtask

// The widest map, 18 row bits, with lines on the highest rows of both subchannels
task automatic test_cover_map_all_rows();
  int rows[4] = '{18'h3FFFF, 18'h20001, 18'h1FFFF, 0};
  sl_tb_burst w[8];
  sl_tb_burst r[8];
  model.map.row_bits = 18;
  apply_reset();
  boot();
  for (int i = 0; i < 8; i++)
    w[i] = write_burst(5, address_at(i % 2, i / 4, 3, 1, rows[i%4], 9), 1);
  for (int i = 0; i < 8; i++) wait_done(w[i]);
  for (int i = 0; i < 8; i++) r[i] = read_burst(4, address_at(i % 2, i / 4, 3, 1, rows[i%4], 9), 1);
  for (int i = 0; i < 8; i++) begin
    wait_done(r[i]);
    check_line_read(r[i], merged_line(0, w[i]), 0, $sformatf("row 0x%05h", rows[i%4]));
  end
  wait_idle();
  check_port_counters();
endtask

// Reads and writes in turn to two rows of one bank, so that writes also meet held aggressors
task automatic test_cover_rh_write_rows();
  int rows[2];
  int b = bank_index(0, 1, 2);
  rows = '{0, (1 << model.map.row_bits) - 1};
  rh_cfg1 = rh_cfg1_value(16);
  apply_reset();
  boot();
  for (int i = 0; i < 600; i++) begin
    bit [39:0] addr = address_at(0, 0, 1, 2, rows[i%2], i % 128);
    while (port_outstanding(5) >= 2) @(posedge clk);
    if (i % 3 == 2) void'(write_burst(5, addr, 1));
    else void'(read_burst(5, addr, 1));
    @(posedge clk);
  end
  wait_idle(6'h20);
  finish_hammer(b);
endtask

// One row per bank and a tracker threshold of 1, so that every aggressor has no victim to refresh
task automatic test_cover_rh_no_victims();
  sl_tb_burst w[8];
  sl_tb_burst r[8];
  use_scrub_map();
  rh_cfg1 = rh_cfg1_value(1);
  apply_reset();
  boot();
  for (int i = 0; i < 8; i++) w[i] = write_burst(5, address_at(i % 2, 0, i, i % 4, 0, 3 * i), 1);
  for (int i = 0; i < 8; i++) wait_done(w[i]);
  for (int i = 0; i < 8; i++) r[i] = read_burst(4, address_at(i % 2, 0, i, i % 4, 0, 3 * i), 1);
  for (int i = 0; i < 8; i++) begin
    wait_done(r[i]);
    check_line_read(r[i], merged_line(0, w[i]), 0, $sformatf("line %0d", i));
  end
  wait_dram_idle();
  repeat (500) @(posedge clk);
  // Row 0 is the only row, so both victims fall outside and no victim ACT reaches the DFI
  for (int b = 0; b < 64; b++) begin
    check(u_ddr0.victim_refreshes[b] == 0 && u_ddr1.victim_refreshes[b] == 0, $sformatf(
          "bank %0d: a victim refresh with no row to refresh", b));
  end
  for (int i = 0; i < 8; i++) begin
    int b = bank_index(0, i, i % 4);
    int triggers = (i % 2) ? u_ddr1.mg_triggers[b] : u_ddr0.mg_triggers[b];
    check(triggers >= 1, $sformatf(
          "subchannel %0d bank %0d: row 0 never became an aggressor", i % 2, b));
  end
  // A victim refresh with both victims outside the rows is done at once and counted in BANK_MIT
  repeat (200) @(posedge clk);
  for (int i = 0; i < 128; i++) begin
    bit [31:0] data;
    int sc = i / 64;
    int b = i % 64;
    int acts = sc ? u_ddr1.act_count[b] : u_ddr0.act_count[b];
    int mits = sc ? u_ddr1.rfm_count[b] + u_ddr1.mg_triggers[b] :
        u_ddr0.rfm_count[b] + u_ddr0.mg_triggers[b];
    csr_read(`SL_CSR_BANK_ACT0 + 4 * i, data);
    check(data == 32'(acts), $sformatf("BANK_ACT[%0d] %0d, the DFI carried %0d ACTs", i, data, acts
          ));
    csr_read(`SL_CSR_BANK_MIT0 + 4 * i, data);
    check(data == 32'(mits), $sformatf(
          "BANK_MIT[%0d] %0d, expected %0d RFMs and aggressors", i, data, mits));
  end
  check_port_counters();
endtask

// One scrub pass that meets every decode outcome on both subchannels: each device corrupted on a
// line of each subchannel, a second device on two lines, and two lines whose image was encoded for
// a fold address one bit away
task automatic test_cover_scrub_outcomes();
  int from;
  int lines[$];
  int kinds[4];
  use_scrub_map();
  apply_reset();
  boot();
  ras_monitor_start();
  for (int i = 0; i < ScrubLines; i++) preload_line(scrub_line(i), random_line());

  // Single devices, then two devices, then a fold one bit away
  for (int device = 0; device < 10; device++) begin
    corrupt_store(scrub_line(200 * device + 10), device, {$urandom, $urandom} | 64'h1);
    corrupt_store(scrub_line(200 * device + 11), device, {$urandom, $urandom} | 64'h1);
    lines.push_back(200 * device + 10);
    lines.push_back(200 * device + 11);
  end
  for (int i = 4000; i < 4002; i++) begin
    corrupt_store(scrub_line(i), 3, 64'h5A5A_5A5A_5A5A_5A5A);
    corrupt_store(scrub_line(i), 8, 64'hF0F0_F0F0_F0F0_F0F0);
    lines.push_back(i);
  end
  for (int i = 6000; i < 6002; i++) begin
    bit [33:0] line = scrub_line(i);
    set_stored_image(line, encode_line(model.get_line(line).base, model.map.fold(line) ^ 31'h1));
    lines.push_back(i);
  end
  foreach (kinds[k]) kinds[k] = 0;
  foreach (lines[k])
    kinds[log_type(decode_line(stored_image(scrub_line(lines[k])), scrub_fold(lines[k])).result)]++;
  check(kinds[1] == 20 && kinds[2] == 2 && kinds[3] == 2, $sformatf(
        "%0d CE, %0d UE and %0d MISADDR lines prepared, expected 20, 2 and 2",
        kinds[1],
        kinds[2],
        kinds[3]
        ));

  // One pass, then the counters, log and interrupts against the model
  from = ras_columns.size();
  csr_write(`SL_CSR_SCRUB_INTERVAL, 1);
  csr_write(`SL_CSR_RAS_CFG, ras_cfg | (32'h1 << `SL_RAS_CFG_SCRUB_EN));
  csr_poll(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_SCRUB_PASS, 32'h1 << `SL_IRQ_SCRUB_PASS,
           8 * ScrubLines);
  scrub_stop();
  wait_dram_idle();
  ras_settle(200);
  check(every_line_read_once(from, ScrubLines), "not every line read once in the pass");
  check(model.err_count[1] >= 20 && model.err_count[2] >= 2 && model.err_count[3] >= 2, $sformatf(
        "%0d CE, %0d UE and %0d MISADDR decodes in the pass",
        model.err_count[1],
        model.err_count[2],
        model.err_count[3]
        ));
  model.irq_status[`SL_IRQ_SCRUB_PASS] = 1;
  check_ras_registers("scrub outcomes", 1);
endtask

task automatic run_cover_test(string name, output bit found);
  found = 1;
  case (name)
    "cover_ecc_devices":
    fork
      test_cover_ecc_devices();
    join
    "cover_rh_edge_rows":
    fork
      test_cover_rh_edge_rows();
    join
    "cover_init_ranks":
    fork
      test_cover_init_ranks();
    join
    "cover_init_preab_ranks":
    fork
      test_cover_init_preab_ranks();
    join
    "cover_decerr_ports":
    fork
      test_cover_decerr_ports();
    join
    "cover_r_stall_ports":
    fork
      test_cover_r_stall_ports();
    join
    "cover_map_all_rows":
    fork
      test_cover_map_all_rows();
    join
    "cover_rh_write_rows":
    fork
      test_cover_rh_write_rows();
    join
    "cover_rh_no_victims":
    fork
      test_cover_rh_no_victims();
    join
    "cover_scrub_outcomes":
    fork
      test_cover_scrub_outcomes();
    join
    default: found = 0;
  endcase
endtask
