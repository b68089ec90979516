// Top-level tests, included into tb_top

// ---------------------------------------------------------------------------
// Tests

task automatic test_boot();
  bit [31:0] data;
  int expected[$];
  int sc_log_size[2];

  apply_reset();

  // Refusals before init
  csr_read(16'h3000, data, 1);
  check(data == 0, $sformatf("unmapped read data 0x%08h", data));
  csr_write(16'h3000, 32'h1234, 1);
  csr_write(`SL_CSR_STATUS, 32'h0, 1);
  csr_write(`SL_CSR_ID, 32'h0, 1);
  phy_ready <= 0;
  repeat (4) @(posedge clk);
  write_init_table();
  csr_write(`SL_CSR_CTRL, 32'h2, 1);
  csr_read(`SL_CSR_STATUS, data);
  check(data[`SL_STATUS_INIT_BUSY] == 0 && data[`SL_STATUS_INIT_DONE] == 0, $sformatf(
        "init ran without phy_ready, STATUS 0x%08h", data));
  csr_write(`SL_CSR_IRQ_MASK, 32'hFF);

  boot(0);

  // Init sequence as seen on both subchannels
  for (int sc = 0; sc < 2; sc++) begin
    int index = 0;
    check_init_log(sc, index);
  end
  check(u_ddr0.command_log.size() == u_ddr1.command_log.size(),
        "init logs differ between subchannels");
  for (int i = 0; i < u_ddr0.command_log.size() && i < u_ddr1.command_log.size(); i++)
    check(u_ddr0.command_log[i].t == u_ddr1.command_log[i].t, $sformatf(
          "init step %0d at cycle %0d on subchannel 0 and %0d on 1",
          i,
          u_ddr0.command_log[i].t,
          u_ddr1.command_log[i].t
          ));

  csr_read(`SL_CSR_IRQ_STATUS, data);
  check(data[`SL_IRQ_INIT_DONE], $sformatf("IRQ_STATUS 0x%08h without INIT_DONE", data));
  repeat (3) @(posedge clk);
  check(irq == 1, "irq low with INIT_DONE pending and unmasked");
  csr_write(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_INIT_DONE);
  repeat (3) @(posedge clk);
  csr_read(`SL_CSR_IRQ_STATUS, data);
  check(!data[`SL_IRQ_INIT_DONE], "INIT_DONE interrupt not cleared by writing 1");
  check(irq == 0, "irq still high after clearing");

  // Enable, then the refusals that depend on it
  csr_write(`SL_CSR_CTRL, 32'h1);
  csr_write(`SL_CSR_TIM0, 32'h0101_0101, 1);
  csr_write(`SL_CSR_MAP_CFG, 32'h0000_0110, 1);
  csr_write(`SL_CSR_INIT_CFG, 32'h1, 1);
  csr_write(`SL_CSR_CTRL, 32'h3, 1);
  csr_read(`SL_CSR_TIM0, data);
  check(data == tim_value[0], $sformatf("TIM0 0x%08h after a refused write", data));
  csr_read(`SL_CSR_CTRL, data);
  check(data[`SL_CTRL_ENABLE] == 1, "ENABLE lost after a refused CTRL write");

  // One line through the enabled controller
  begin
    sl_tb_burst w = write_burst(0, 40'h1000, 1);
    wait_done(w);
    void'(read_burst(0, 40'h1000, 1));
    wait_idle();
  end
  check_port_counters(6'h01);
endtask

// The boot test compares the DFI log with the programmed table
task automatic check_init_log(int sc, inout int index);
  int last_t = -1;
  int last_wait = 0;
  int n = 0;
  for (int i = 0; i < init_table.size(); i++) begin
    int t, cmd, cs, payload;
    bit ab;
    if (init_table[i].cmd == `SL_CMD_NOP) continue;
    if (sc == 0) begin
      check(n < u_ddr0.command_log.size(), $sformatf("init step %0d missing on subchannel 0", i));
      if (n >= u_ddr0.command_log.size()) return;
      t = u_ddr0.command_log[n].t;
      cmd = u_ddr0.command_log[n].cmd;
      cs = u_ddr0.command_log[n].cs;
      payload = u_ddr0.command_log[n].payload;
      ab = u_ddr0.command_log[n].ab;
    end else begin
      check(n < u_ddr1.command_log.size(), $sformatf("init step %0d missing on subchannel 1", i));
      if (n >= u_ddr1.command_log.size()) return;
      t = u_ddr1.command_log[n].t;
      cmd = u_ddr1.command_log[n].cmd;
      cs = u_ddr1.command_log[n].cs;
      payload = u_ddr1.command_log[n].payload;
      ab = u_ddr1.command_log[n].ab;
    end
    check(
        cmd == init_table[i].cmd && cs == init_table[i].ranks && ab == init_table[i].ab &&
          payload == init_table[i].payload,
        $sformatf(
        "init step %0d on subchannel %0d: cmd %0d cs %0d ab %0d payload 0x%0h",
        i,
        sc,
        cmd,
        cs,
        ab,
        payload
        ));
    if (last_t >= 0)
      check(t - last_t >= last_wait + 1, $sformatf(
            "init step %0d on subchannel %0d %0d cycles after the previous one, wait was %0d",
            i,
            sc,
            t - last_t,
            last_wait
            ));
    $display("[tb] init step %0d on subchannel %0d at cycle %0d", i, sc, t);
    last_t = t;
    last_wait = init_table[i].wait_cycles;
    n++;
  end
  if (sc == 0) check(u_ddr0.command_log.size() == n, "extra commands during init on subchannel 0");
  else check(u_ddr1.command_log.size() == n, "extra commands during init on subchannel 1");
endtask

task automatic test_seq_rw();
  sl_tb_burst b;
  apply_reset();
  boot();

  // Full lines, then bursts of every length class
  for (int i = 0; i < 64; i++) void'(write_burst(0, 40'h10_0000 + 512 * i, 15));
  wait_idle();
  for (int i = 0; i < 64; i++) void'(read_burst(0, 40'h10_0000 + 512 * i, 15));
  wait_idle();
  b = write_burst(0, 40'h20_0000, 255);
  wait_done(b);
  b = read_burst(0, 40'h20_0000, 255);
  wait_done(b);
  for (int len = 0; len < 40; len++) begin
    void'(write_burst(0, 40'h30_0000 + 8192 * len + 32 * len, len));
    void'(read_burst(0, 40'h30_0000 + 8192 * len, len + 1));
  end
  wait_idle();
  read_back(0, 40'h10_0000, 512);
  check_port_counters(6'h01);
endtask

task automatic test_random();
  int bursts = 150;
  void'($value$plusargs("BURSTS=%d", bursts));
  apply_reset();
  boot();
  for (int p = 0; p < 6; p++) set_backpressure(p, 60 + 8 * p, p);
  fork
    random_traffic(0, bursts, 50, 40'h0, 40'h1_0000);
    random_traffic(1, bursts, 50, 40'h0, 40'h1_0000);
    random_traffic(2, bursts, 50, 40'h8000, 40'h1_0000);
    random_traffic(3, bursts, 40, 40'h10_0000, 40'h4_0000, 12, 63);
    random_traffic(4, bursts, 70, 40'h0, 40'h20_0000, 8, 255);
    random_traffic(5, bursts, 50, 40'h4000, 40'h1000);
  join
  wait_idle();
  for (int p = 0; p < 6; p++) set_backpressure(p, 100, 0);
  read_back(0, 40'h0, 1024);
  check_port_counters();
endtask

task automatic commit_firewall(int port, fw_set_t windows);
  for (int w = 0; w < 4; w++) begin
    csr_write(fw_base_address(port, w), windows.base[w]);
    csr_write(fw_base_address(port, w) + 4, windows.limit[w]);
  end
  model.fw_commit_started(port, windows, cycle + 1);
  csr_write(`SL_CSR_FW_COMMIT, 32'h1 << port);
  csr_poll(`SL_CSR_STATUS, 32'h1 << (8 + port), 32'h0);
  model.fw_commit_seen(port, cycle);
endtask

task automatic test_firewall();
  fw_set_t windows;
  sl_tb_burst b;
  bit [31:0] data;
  bit [39:0] top;
  apply_reset();
  boot();
  csr_write(`SL_CSR_IRQ_MASK, 32'h1 << `SL_IRQ_DECERR);

  // Port 1: read-write, read-only and write-only windows
  windows.base[0]  = 32'hC000_0100;
  windows.limit[0] = 32'h0000_01FF;
  windows.base[1]  = 32'h8000_0300;
  windows.limit[1] = 32'h0000_030F;
  windows.base[2]  = 32'h4000_0400;
  windows.limit[2] = 32'h0000_040F;
  windows.base[3]  = 32'h0000_0500;
  windows.limit[3] = 32'h0000_05FF;
  commit_firewall(1, windows);

  b = write_burst(1, 40'h1F_FFC0, 1);
  wait_done(b);
  check(b.resp == 0, "burst ending exactly at the window limit refused");
  b = read_burst(1, 40'h1F_FFC0, 1);
  wait_done(b);
  b = write_burst(1, 40'h1F_FFFF, 1, 0);
  wait_done(b);
  check(b.resp == 3, "burst one byte past the window limit accepted");
  b = read_burst(1, 40'h1F_FFE0, 1, 5);
  wait_done(b);
  check(b.got_decerr, "read one beat past the window limit accepted");
  b = read_burst(1, 40'h1F_FFE1, 1, 4);
  wait_done(b);
  b = read_burst(1, 40'h0F_FFFF, 0, 0);
  wait_done(b);
  void'(write_burst(1, 40'h30_0000, 3));
  void'(read_burst(1, 40'h30_0000, 3));
  void'(write_burst(1, 40'h40_0000, 3));
  void'(read_burst(1, 40'h40_0000, 3));
  void'(write_burst(1, 40'h50_0000, 3));
  void'(read_burst(1, 40'h50_0000, 3));
  void'(read_burst(1, 40'h1F_F000, 255));
  void'(write_burst(1, 40'h30_F000, 255));
  void'(read_burst(1, 40'h30_FF00, 15, 5, 2));
  wait_idle();
  read_back(0, 40'h1F_F000, 64);

  // Range limit of the map, the highest byte at and past 2^RANGE_BITS
  top = 40'h1 << model.map.range_bits();
  b   = write_burst(0, top - 64, 1);
  wait_done(b);
  b = read_burst(0, top - 64, 1);
  wait_done(b);
  b = write_burst(0, top - 32, 1);
  wait_done(b);
  b = read_burst(0, top - 16, 0, 5);
  wait_done(b);
  b = read_burst(0, top, 3);
  wait_done(b);

  // A commit on port 2 while it runs traffic
  fork
    random_traffic(2, 200, 50, 40'h0, 40'h2_0000);
    begin
      repeat (300) @(posedge clk);
      windows.base[0]  = 32'hC000_0000;
      windows.limit[0] = 32'h0000_000F;
      windows.base[1]  = 32'h8000_0010;
      windows.limit[1] = 32'h0000_0017;
      windows.base[2]  = 32'h0;
      windows.limit[2] = 32'h0;
      windows.base[3]  = 32'h4000_001C;
      windows.limit[3] = 32'h0000_001F;
      commit_firewall(2, windows);
    end
  join
  wait_idle();
  check_port_counters(6'h07);
  csr_read(`SL_CSR_IRQ_STATUS, data);
  check(data[`SL_IRQ_DECERR], "no DECERR interrupt");
  check(irq, "irq low with DECERR pending and unmasked");
endtask

task automatic test_partial();
  apply_reset();
  boot();
  for (int i = 0; i < 64; i++) void'(write_burst(0, 40'h8_0000 + 64 * i, 1));
  wait_idle();
  set_backpressure(0, 80, 2);
  set_backpressure(5, 70, 3);
  fork
    for (int i = 0; i < 300; i++) begin
      sl_tb_burst b;
      while (port_outstanding(0) >= 6) @(posedge clk);
      b = new(
          0,
          1,
          40'h8_0000 + $urandom_range(
              4095, 0
          ),
          $urandom_range(
              3, 0
          ),
          $urandom_range(
              5, 0
          ),
          1,
          $urandom
      );
      if (b.addr[11:0] + ((b.len + 1) << b.size) > 4096) b.addr -= 256;
      b.fill_random(50);
      submit(b);
      if ($urandom_range(2, 0) == 0) void'(read_burst(0, b.addr & ~40'h3F, 1));
    end
    random_traffic(5, 200, 60, 40'h8_0000, 40'h1000, 6, 3);
  join
  wait_idle();
  for (int p = 0; p < 6; p++) set_backpressure(p, 100, 0);
  read_back(0, 40'h8_0000, 64);
  read_back(0, 40'h9_0000, 64);
endtask

// A single killed device is corrected on every read
task automatic test_ecc_kill();
  int device0 = $urandom_range(9, 0);
  int device1 = $urandom_range(9, 0);
  apply_reset();
  boot();
  ras_monitor_start();
  csr_write(`SL_CSR_IRQ_MASK, 32'h1 << `SL_IRQ_CE | 32'h1 << `SL_IRQ_LOG_OVF);
  for (int i = 0; i < 128; i++) void'(write_burst(0, 40'hA_0000 + 128 * i, 3));
  wait_dram_idle();
  u_ddr0.kill_device   = device0;
  u_ddr0.kill_all_ones = 0;
  u_ddr1.kill_device   = device1;
  u_ddr1.kill_all_ones = 1;
  $display("[tb] device %0d dead on subchannel 0, device %0d on subchannel 1", device0, device1);
  fork
    random_traffic(1, 150, 40, 40'hA_0000, 40'h4000);
    random_traffic(4, 150, 60, 40'hA_0000, 40'h4000);
  join
  wait_idle();
  read_back(2, 40'hA_0000, 256);
  ras_settle();
  check_ras_counter(`SL_CSR_ERR_CNT_CE, 1, 1, "ERR_CNT_CE");
  check_ras_counter(`SL_CSR_ERR_CNT_UE, 0, 0, "ERR_CNT_UE");
  check_ras_counter(`SL_CSR_ERR_CNT_MISADDR, 0, 0, "ERR_CNT_MISADDR");
  check_ras_registers("killed devices");
  pop_log_records("killed devices", 8);
  check_ras_registers("log drained");
  u_ddr0.clear_faults();
  u_ddr1.clear_faults();
  read_back(3, 40'hA_0000, 256);
endtask

// Reads of a misrouted row are flagged and never returned as OKAY
task automatic test_ecc_misroute();
  int lines_sc0 = 0;
  bit [31:0] data;
  apply_reset();
  boot();
  ras_monitor_start();
  csr_write(`SL_CSR_IRQ_MASK, 32'h1 << `SL_IRQ_MISADDR);
  for (int i = 0; i < 64; i++) void'(write_burst(0, 40'hC_0000 + 64 * i, 1));
  wait_dram_idle();
  u_ddr0.misroute_mask = 18'h1;
  model.sc_fault[0] = FAULT_SLVERR;
  for (int i = 0; i < 64; i++) begin
    if (model.map.subchannel(34'((40'hC_0000 + 64 * i) >> 6)) == 0) lines_sc0++;
    void'(read_burst(1, 40'hC_0000 + 64 * i, 1));
  end
  wait_idle();
  ras_settle();
  check(model.slverr_beats[1] == 2 * lines_sc0, $sformatf(
        "%0d SLVERR beats, expected %0d", model.slverr_beats[1], 2 * lines_sc0));
  check_ras_counter(`SL_CSR_ERR_CNT_MISADDR, 2 * lines_sc0, 0, "ERR_CNT_MISADDR");
  check_ras_registers("misaddressed reads");
  csr_read(`SL_CSR_IRQ_STATUS, data);
  check(data[`SL_IRQ_MISADDR], "no MISADDR interrupt");
  csr_read(`SL_CSR_ERRLOG_STATUS, data);
  check(data[`SL_ERRLOG_STATUS_COUNT] > 0, "error log empty after misaddressed reads");
  csr_read(`SL_CSR_ERRLOG_INFO, data);
  check(
      data[`SL_ERRLOG_INFO_TYPE] == `SL_ECC_MISADDR && data[`SL_ERRLOG_INFO_SC] == 0 &&
        data[`SL_ERRLOG_INFO_PORT] == 1,
      $sformatf("error log info 0x%08h", data));
  pop_log_records("misaddressed reads", 8);
  u_ddr0.misroute_mask = 0;
  model.sc_fault[0] = FAULT_NONE;
  read_back(2, 40'hC_0000, 64);
endtask

// Two corrupted devices on chosen lines: SLVERR or correct data
task automatic test_ecc_double();
  int detected = 0;
  apply_reset();
  boot();
  ras_monitor_start();
  for (int i = 0; i < 128; i++) void'(write_burst(0, 40'hE_0000 + 64 * i, 1));
  wait_dram_idle();
  for (int i = 0; i < 128; i++) begin
    bit [33:0] line = 34'((40'hE_0000 + 64 * i) >> 6);
    bit [30:0] fold = model.map.fold(line);
    int first = $urandom_range(9, 0);
    int second = (first + 1 + $urandom_range(8, 0)) % 10;
    bit [63:0] pattern0 = {$urandom, $urandom} | 64'h1;
    bit [63:0] pattern1 = {$urandom, $urandom} | 64'h1;
    image_t error_image = '0;
    decode_t outcome;
    for (int b = 0; b < 16; b++) begin
      error_image[40*b+4*first+:4]  = pattern0[4*b+:4];
      error_image[40*b+4*second+:4] = pattern1[4*b+:4];
    end
    outcome = decode_line(encode_line('0, fold) ^ error_image, fold);
    if (model.map.subchannel(line) == 0) u_ddr0.corrupt_line(fold, first, pattern0);
    else u_ddr1.corrupt_line(fold, first, pattern0);
    if (model.map.subchannel(line) == 0) u_ddr0.corrupt_line(fold, second, pattern1);
    else u_ddr1.corrupt_line(fold, second, pattern1);
    model.line_fault[line] = (outcome.result == DEC_UE || outcome.result == DEC_MISADDR) ?
        FAULT_SLVERR : FAULT_EITHER;
    if (model.line_fault[line] == FAULT_SLVERR) detected++;
  end
  $display("[tb] testbench decoder detects %0d of 128 double-device patterns", detected);
  check(detected >= 116, "testbench decoder detects fewer than 90% of double-device faults");
  for (int i = 0; i < 128; i += 4) void'(read_burst(1, 40'hE_0000 + 64 * i, 7));
  wait_idle();
  $display("[tb] double-device reads %0d, returned OKAY with wrong data %0d", model.either_reads,
           model.either_misses);
  check(model.either_misses * 10 <= 256, "more than 10% of double-device reads miscorrected");
  ras_settle();
  check_ras_registers("double-device reads");
  pop_log_records("double-device reads", 8);
  u_ddr0.clear_faults();
  u_ddr1.clear_faults();
  model.line_fault.delete();
  read_back(2, 40'hE_0000, 128);
endtask

// Same-line sequences issued back to back
task automatic test_same_line_wrw(bit partial_first);
  apply_reset();
  boot();
  for (int round = 0; round < 4; round++) begin
    for (int i = 0; i < 32; i++) begin
      bit [39:0] addr = 40'h4_0000 + 64 * i + 4096 * round;
      int p0 = (round < 2) ? 0 : 0 + i % 6;
      int p1 = (round < 2) ? 0 : (i + 1) % 6;
      int p2 = (round < 2) ? 0 : (i + 2) % 6;
      void'(write_burst(p0, addr, 1, 5, 1, partial_first ? 60 : 100));
      void'(read_burst(p1, addr, 1));
      void'(write_burst(p2, addr, 1, 5, 1, 100));
    end
    wait_idle();
    read_back(0, 40'h4_0000 + 4096 * round, 32);
  end
endtask

// Reads of sixteen lines, then writes to the same lines, under the watchdog
task automatic test_same_line_deadlock();
  apply_reset();
  boot();
  for (int round = 0; round < 6; round++) begin
    bit [39:0] base = address_at(round % 2, 0, 0, 0, 5 + round, 0);
    for (int i = 0; i < 16; i++) void'(read_burst(0, base + 64 * i, 1));
    for (int i = 0; i < 16; i++)
    void'(write_burst(round < 3 ? 0 : 3, base + 64 * i, 1, 5, 1, round % 3 == 2 ? 50 : 100));
    for (int i = 0; i < 16; i++) void'(read_burst(round < 3 ? 0 : 4, base + 64 * i, 1));
    wait_idle();
  end
endtask

// A partial write after a full write, with a read in between
task automatic test_same_line_partial_after_full();
  apply_reset();
  boot();
  for (int i = 0; i < 48; i++) begin
    bit [39:0] addr = 40'h6_0000 + 64 * i;
    void'(write_burst(0, addr, 1, 5, 1, 100));
    void'(read_burst(i % 2 ? 1 : 0, addr, 1));
    void'(write_burst(0, addr + (i % 32), 0, i % 6, 1, 70));
    void'(read_burst(0, addr, 1));
  end
  wait_idle();
  read_back(2, 40'h6_0000, 48);
endtask

// FIXED writes with reads overlapping their beats, then reads ordered after their B
task automatic test_fixed();
  apply_reset();
  boot();
  for (int i = 0; i < 64; i++) void'(write_burst(0, 40'h5_0000 + 64 * i, 1));
  wait_idle();
  for (int round = 0; round < 4; round++) begin
    sl_tb_burst w[$];
    for (int i = 0; i < 64; i++) begin
      bit [39:0] addr = 40'h5_0000 + 64 * i + 8 * $urandom_range(7, 0);
      int len = $urandom_range(7, 1);
      int size = $urandom_range(3, 0);
      w.push_back(write_burst(i % 3, addr, len, size, 0, round % 2 ? 100 : 60));
      void'(read_burst(3 + i % 3, addr & ~40'h3F, 1));
    end
    foreach (w[i]) begin
      wait_done(w[i]);
      void'(read_burst(3 + i % 3, w[i].addr & ~40'h3F, 1));
    end
    wait_idle();
  end
  read_back(0, 40'h5_0000, 64);
endtask

// Reads ordered after writes that are still in a draining write queue
task automatic test_drain_read();
  sl_tb_burst w[$];
  apply_reset();
  boot();
  for (int round = 0; round < 4; round++) begin
    w.delete();
    for (int i = 0; i < 30; i++)
    w.push_back(write_burst(
                round % 2 ? 4 : 0,
                address_at(
                    0, 0, i % 8, i / 8, 40 + round, i
                ),
                1,
                5,
                1,
                round >= 2 ? 70 : 100
                ));
    for (int i = 0; i < 30; i++) begin
      wait_done(w[i]);
      void'(read_burst(1, w[i].addr, 1));
    end
    wait_idle();
  end
endtask

// A partial write over an uncorrectable line poisons it
task automatic test_poison();
  bit [39:0] addr[4];
  bit [31:0] data;
  int from;
  apply_reset();
  boot();
  ras_monitor_start();
  csr_write(`SL_CSR_IRQ_MASK, 32'h1 << `SL_IRQ_UE);
  for (int i = 0; i < 4; i++) addr[i] = address_at(i % 2, 0, 1, 2, 77, 3 + i);
  for (int i = 0; i < 4; i++) void'(write_burst(0, addr[i], 1));
  wait_dram_idle();
  for (int i = 0; i < 4; i++) begin
    bit [33:0] line = addr[i][39:6];
    bit [30:0] fold = model.map.fold(line);
    if (i % 2 == 0) begin
      u_ddr0.corrupt_line(fold, 1, sl_tb_poison_pattern0);
      u_ddr0.corrupt_line(fold, 6, sl_tb_poison_pattern1);
    end else begin
      u_ddr1.corrupt_line(fold, 1, sl_tb_poison_pattern0);
      u_ddr1.corrupt_line(fold, 6, sl_tb_poison_pattern1);
    end
    model.line_fault[line] = FAULT_SLVERR;
    if (i == 0) begin
      image_t  error_image = '0;
      decode_t outcome;
      for (int b = 0; b < 16; b++) begin
        error_image[40*b+4+:4]  = sl_tb_poison_pattern0[4*b+:4];
        error_image[40*b+24+:4] = sl_tb_poison_pattern1[4*b+:4];
      end
      outcome = decode_line(encode_line('0, fold) ^ error_image, fold);
      check(outcome.result == DEC_UE, "poison test corruption is not uncorrectable");
    end
  end

  // Partial write, then reads that forward or meet the merge. A line is read once by its merge
  // read, which is never retried, and twice more if the host read was admitted first.
  from = ras_columns.size();
  for (int i = 0; i < 4; i++) begin
    void'(write_burst(i < 2 ? 0 : 5, addr[i] + 8, 0, 3, 1, 100));
    void'(read_burst(i < 2 ? 0 : 2, addr[i], 1));
  end
  wait_idle();
  repeat (2000) @(posedge clk);
  for (int i = 0; i < 4; i++)
    check(line_columns(from, addr[i][39:6], 0) inside {1, 3}, $sformatf(
          "line 0x%0h read %0d times by a partial write and a read",
          addr[i][39:6],
          line_columns(
              from, addr[i][39:6], 0
          )
          ));
  u_ddr0.clear_faults();
  u_ddr1.clear_faults();
  model.line_fault.delete();
  check(u_ddr0.poisoned_writes + u_ddr1.poisoned_writes >= 4, $sformatf(
        "%0d poisoned lines written, expected 4", u_ddr0.poisoned_writes + u_ddr1.poisoned_writes));

  // The poison stays in DRAM until a full write
  for (int i = 0; i < 4; i++) void'(read_burst(3, addr[i], 1));
  wait_idle();
  ras_settle();
  check_ras_counter(`SL_CSR_ERR_CNT_UE, 4, 1, "ERR_CNT_UE");
  check_ras_registers("poisoned lines");
  pop_log_records("poisoned lines", 8);
  for (int i = 0; i < 4; i++) void'(write_burst(4, addr[i], 1));
  wait_idle();
  for (int i = 0; i < 4; i++) void'(read_burst(3, addr[i], 1));
  wait_idle();
endtask

// One port stalls its R channel while the others keep running
task automatic test_r_stall();
  apply_reset();
  boot();
  u_axi3.r_stall = 1;
  for (int i = 0; i < 40; i++) void'(read_burst(3, 40'h2_0000 + 256 * i, 7));
  fork
    random_traffic(0, 100, 50, 40'h2_0000, 40'h4000);
    random_traffic(1, 100, 50, 40'h3_0000, 40'h4000);
    random_traffic(2, 100, 50, 40'h2_0000, 40'h4000);
    random_traffic(4, 100, 50, 40'h3_0000, 40'h4000);
    random_traffic(5, 100, 50, 40'h2_0000, 40'h4000);
  join
  wait_idle(6'h37);
  check(!port_idle(3), "stalled port finished without R");
  u_axi3.r_stall = 0;
  wait_idle();
endtask

// Reset in mid-traffic, then AXI and APB accesses in the first cycle after it
task automatic test_reset();
  sl_tb_burst w;
  sl_tb_burst r;
  bit [31:0] data;
  bit error;
  apply_reset();
  boot();
  fork
    random_traffic(0, 60, 50, 40'h0, 40'h8000);
    random_traffic(3, 60, 50, 40'h0, 40'h8000);
    random_traffic(5, 60, 50, 40'h4000, 40'h8000);
  join_none
  repeat (1500) @(posedge clk);
  disable fork;

  @(posedge clk);
  rst_n <= 0;
  bfm_rst_n <= 0;
  u_ddr0.controller_reset();
  u_ddr1.controller_reset();
  repeat (20) @(posedge clk);
  model.fw_reset();
  model.clear_counters();

  // The BFMs leave reset one cycle early so their first valid lands in the first cycle
  w = new(0, 1, 40'h70_0000, 1, 5, 1, 8'h11);
  w.fill_random();
  r = new(1, 0, 40'h70_1000, 1, 5, 1, 8'h22);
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

  // Nothing may be served before the controller is enabled again
  repeat (50) @(posedge clk);
  check(!w.done && !r.done, "AXI request served while the controller is disabled");
  boot();
  wait_done(w);
  wait_done(r);
  check(w.resp == 0 && r.resp == 0, "first-cycle requests not served OKAY");
  void'(read_burst(2, 40'h70_0000, 1));
  wait_idle();
  random_traffic(0, 40, 50, 40'h70_0000, 40'h2000);
  wait_idle();
  check_port_counters();
endtask

// R2 admitted after two WRs must not be matched to the retired first write
task automatic test_order_stale_forward_retired_entry();
  int forward_first = 0;
  int reached = 0;
  apply_reset();
  boot();
  u_ddr0.trace_on = 1;
  for (int round = 0; round < 8; round++) begin
    bit [39:0] x = address_at(0, 0, 2, 1, 300 + round, 5);
    bit [30:0] fold = fold_of(x);
    int from = u_ddr0.trace.size();
    sl_tb_burst w1, w2, r1, r2;

    // Return path kept busy by four other ports reading the same subchannel
    fork
      for (int p = 1; p <= 4; p++)
      fork
        automatic int port = p;
        for (int i = 0; i < 24; i++)
        void'(read_burst(port, address_at(0, 1, i % 8, port - 1, 200 + round, 8 * (i / 8)), 7));
      join_none
    join
    repeat (20) @(posedge clk);

    w1 = write_burst(0, x, 1);
    wait_done(w1);
    r1 = read_burst(0, x, 1);
    wait_accepted(r1);
    repeat (4) @(posedge clk);
    w2 = write_burst(0, x, 1);
    wait_done(w2);
    wait_columns(from, `SL_CMD_WR, fold, 2, 4000);
    if (column_count(from, `SL_CMD_WR, fold) == 2 && !r1.done) reached++;
    r2 = read_burst(5, x, 1);
    wait_done(r1);
    wait_done(r2);

    if (line_read_is(r1, merged_line(0, w1), 0)) forward_first++;
    else check_line_read(r1, merged_line(0, w2), 0, "R1 after W1's B");
    check_line_read(r2, merged_line(0, w2), 0, "R2 after W2's B");
    $display("[tb] round %0d: %0d WRs to X before R2", round, column_count(from, `SL_CMD_WR, fold));
    wait_idle();
  end
  $display(
      "[tb] R1 returned W1 in %0d of 8 rounds, R2 sent after both WRs with R1 not yet returned in %0d",
      forward_first, reached);
  check(forward_first > 0, "R1 never admitted ahead of W2, the case was not reached");
endtask

// A write admitted behind a read with a bad first decode lands after the retry
task automatic test_order_retry_sees_old_data();
  int reached = 0;
  apply_reset();
  boot();
  u_ddr0.trace_on = 1;
  for (int round = 0; round < 8; round++) begin
    bit [39:0] x = address_at(0, 0, 3, 2, 400 + round, 9);
    bit [30:0] fold = fold_of(x);
    int from;
    int first_rd, second_rd, first_wr;
    sl_tb_burst w0, w1, r1, r3;

    w0 = write_burst(0, x, 1);
    wait_done(w0);
    wait_dram_idle();
    from = u_ddr0.trace.size();
    corrupt_first_read(fold);
    r1 = read_burst(0, x, 1);
    wait_accepted(r1);
    repeat (round % 4) @(posedge clk);
    w1 = write_burst(1, x, 1);
    wait_done(r1);
    wait_done(w1);
    wait_dram_idle();

    first_rd  = column_time(from, `SL_CMD_RD, fold, 0);
    second_rd = column_time(from, `SL_CMD_RD, fold, 1);
    first_wr  = column_time(from, `SL_CMD_WR, fold, 0);
    $display("[tb] round %0d: RD at %0d and %0d, WR at %0d", round, first_rd, second_rd, first_wr);
    check(first_wr >= 0, "W1 never issued its WR");
    if (first_rd >= 0 && first_rd < first_wr) begin
      reached++;
      check(second_rd >= 0 && second_rd < first_wr, $sformatf(
            "W1's WR at %0d before R1's retry RD at %0d", first_wr, second_rd));
      check_line_read(r1, merged_line(0, w0), 0, "R1 retried ahead of W1");
    end else check_line_read(r1, merged_line(0, w1), 0, "R1 ordered after W1");
    u_ddr0.clear_faults();

    r3 = read_burst(2, x, 1);
    wait_done(r3);
    check_line_read(r3, merged_line(0, w1), 0, "read after W1");
  end
  $display("[tb] R1 went to the DRAM ahead of W1's WR in %0d of 8 rounds", reached);
  check(reached > 0, "no round put R1's RD ahead of W1's WR");
endtask

// Two halves coalesced over an uncorrectable line leave it clean
task automatic test_poison_cleared_by_coalesced_halves();
  apply_reset();
  boot();
  u_ddr0.trace_on = 1;
  for (int round = 0; round < 4; round++) begin
    bit [39:0] x = address_at(0, 0, 4, 0, 500 + round, 11);
    bit [30:0] fold = fold_of(x);
    int from;
    int poisoned;
    bit [511:0] expected;
    sl_tb_burst w0, p1, p2, r1, r2;

    w0 = write_burst(0, x, 1);
    wait_done(w0);
    wait_dram_idle();
    from = u_ddr0.trace.size();
    poisoned = u_ddr0.poisoned_writes;
    corrupt_first_read(fold);

    p1 = write_burst(0, x, 0, 5);
    p2 = write_burst(0, x + 32, 0, 5);
    expected = merged_line(merged_line(0, p1), p2);
    wait_done(p1);
    wait_done(p2);
    r1 = read_burst(0, x, 1);
    wait_done(r1);
    check_line_read(r1, expected, 0, "read after both halves");
    wait_dram_idle();
    $display("[tb] round %0d: %0d RD and %0d WR to X", round, column_count(from, `SL_CMD_RD, fold),
             column_count(from, `SL_CMD_WR, fold));
    check(
        column_count(from, `SL_CMD_WR, fold) == 1, $sformatf(
        "%0d WRs to X, expected the halves coalesced into one", column_count(from, `SL_CMD_WR, fold)
        ));
    check(u_ddr0.poisoned_writes == poisoned && !u_ddr0.stored_poison.exists(fold),
          "line written with the poison pattern");
    u_ddr0.clear_faults();

    r2 = read_burst(1, x, 1);
    wait_done(r2);
    check_line_read(r2, expected, 0, "read from the DRAM");
  end
endtask

// A full write coalesced while the merge read is in flight clears the poison
task automatic test_poison_merge_overtaken();
  apply_reset();
  boot();
  u_ddr0.trace_on = 1;
  for (int round = 0; round < 4; round++) begin
    bit [39:0] x = address_at(0, 0, 5, 1, 600 + round, 13);
    bit [30:0] fold = fold_of(x);
    int from;
    int poisoned;
    sl_tb_burst w0, p, f, r1, r2;

    w0 = write_burst(0, x, 1);
    wait_done(w0);
    wait_dram_idle();
    from = u_ddr0.trace.size();
    poisoned = u_ddr0.poisoned_writes;
    corrupt_first_read(fold);

    p = write_burst(0, x + 8, 0, 3);
    wait_columns(from, `SL_CMD_RD, fold, 1, 4000);
    check(column_count(from, `SL_CMD_RD, fold) == 1, "no merge read for the partial write");
    repeat (round) @(posedge clk);
    f = write_burst(1, x, 1);
    wait_done(p);
    wait_done(f);
    r1 = read_burst(2, x, 1);
    wait_done(r1);
    check_line_read(r1, merged_line(0, f), 0, "read after the full write");
    wait_dram_idle();
    $display("[tb] round %0d: %0d RD and %0d WR to X, %0d poisoned", round, column_count(
             from, `SL_CMD_RD, fold), column_count(from, `SL_CMD_WR, fold),
             u_ddr0.poisoned_writes - poisoned);
    check(!u_ddr0.stored_poison.exists(fold), "line left with the poison pattern");
    u_ddr0.clear_faults();

    r2 = read_burst(3, x, 1);
    wait_done(r2);
    check_line_read(r2, merged_line(0, f), 0, "read from the DRAM");
  end
endtask

// A full and a partial write to closed banks of one rank as a drain starts
task automatic test_pick_act_after_act();
  sl_tb_burst w[$];
  bit [39:0] where[$];
  apply_reset();
  boot();
  u_ddr0.trace_on = 1;
  for (int round = 0; round < 32; round++) begin
    bit [39:0] a = address_at(0, 0, round % 8, 0, 700 + round, round % 16);
    bit [39:0] b = address_at(0, 0, (round + 1) % 8, 1, 700 + round, round % 16);
    if (round % 2) begin
      w.push_back(write_burst(1, b, 0, 3));
      w.push_back(write_burst(0, a, 1));
      where.push_back(b);
      where.push_back(a);
    end else begin
      w.push_back(write_burst(0, a, 1));
      w.push_back(write_burst(1, b, 0, 3));
      where.push_back(a);
      where.push_back(b);
    end
    if (round % 4 == 3) wait_dram_idle();
    else wait_idle();
  end
  check_bus_spacing();
  foreach (w[i]) begin
    sl_tb_burst r = read_burst(2, where[i], 1);
    wait_done(r);
    check_line_read(r, merged_line(0, w[i]), 0, "read back");
  end
endtask

// A read retry next to an RD of another bank
task automatic test_pick_retry_after_rd();
  apply_reset();
  boot();
  u_ddr0.trace_on = 1;
  for (int round = 0; round < 16; round++) begin
    bit [39:0] a = address_at(0, 0, round % 8, 0, 800 + round, 3);
    bit [39:0] b = address_at(0, 0, (round + 1) % 8, 0, 800 + round, 4);
    int from;
    sl_tb_burst wa, wb, ra, rb;
    wa = write_burst(0, a, 1);
    wb = write_burst(0, b, 1);
    wait_done(wb);
    wait_dram_idle();
    from = u_ddr0.trace.size();
    corrupt_first_read(fold_of(a));
    ra = read_burst(0, a, 1);
    rb = read_burst(1, b, 1);
    wait_done(ra);
    wait_done(rb);
    check(column_count(from, `SL_CMD_RD, fold_of(a)) == 2, $sformatf(
          "%0d RDs for the read with a bad first decode, expected 2",
          column_count(
              from, `SL_CMD_RD, fold_of(a)
          )
          ));
    check_line_read(ra, merged_line(0, wa), 0, "retried read");
    check_line_read(rb, merged_line(0, wb), 0, "read of the other bank");
  end
  check_bus_spacing();
endtask

// Scheduler settings written before the controller is enabled
task automatic boot_with_schedule(bit [31:0] cfg0, bit [31:0] cfg2,
                                  bit [31:0] cfg1 = `SL_SCHED_CFG1_RESET);
  boot(0);
  csr_write(`SL_CSR_SCHED_CFG0, cfg0);
  csr_write(`SL_CSR_SCHED_CFG1, cfg1);
  csr_write(`SL_CSR_SCHED_CFG2, cfg2);
  csr_write(`SL_CSR_CTRL, 32'h1);
endtask

// Two aged partial writes to two rows of one bank with no reads
task automatic test_pick_drain_partial_writes();
  bit [31:0] cfg0 = `SL_SCHED_CFG0_RESET;
  apply_reset();
  boot_with_schedule(cfg0, 32'd4);
  u_ddr0.trace_on = 1;
  for (int round = 0; round < 8; round++) begin
    bit [39:0] a = address_at(0, 0, 6, round % 4, 1000 + round, 20);
    bit [39:0] b = address_at(0, 0, 6, round % 4, 1100 + round, 21);
    int from = u_ddr0.trace.size();
    longint start = cycle;
    sl_tb_burst pa, pb, ra, rb;
    pa = write_burst(0, a + 16, 0, 3);
    pb = write_burst(1, b + 40, 0, 2);
    wait_columns(from, `SL_CMD_WR, fold_of(a), 1, 3000);
    wait_columns(from, `SL_CMD_WR, fold_of(b), 1, 3000);
    $display("[tb] round %0d: WRs at %0d and %0d, %0d cycles after the writes", round, column_time(
             from, `SL_CMD_WR, fold_of(a), 0), column_time(from, `SL_CMD_WR, fold_of(b), 0),
             cycle - start);
    check(column_count(from, `SL_CMD_RD, fold_of(a)) == 1 && column_count(
          from, `SL_CMD_RD, fold_of(b)) == 1, "merge reads missing");
    check(column_count(from, `SL_CMD_WR, fold_of(a)) == 1 && column_count(
          from, `SL_CMD_WR, fold_of(b)) == 1, $sformatf(
          "WRs of the partial writes missing %0d cycles after admission", cycle - start));
    check(column_time(from, `SL_CMD_RD, fold_of(a), 0) < column_time(from, `SL_CMD_WR, fold_of(a), 0
          ) && column_time(from, `SL_CMD_RD, fold_of(b), 0) < column_time(
          from, `SL_CMD_WR, fold_of(b), 0), "WR ahead of its merge read");
    wait_idle();
    ra = read_burst(2, a, 1);
    rb = read_burst(2, b, 1);
    wait_done(rb);
    check_line_read(ra, merged_line(0, pa), 0, "read back");
    check_line_read(rb, merged_line(0, pb), 0, "read back");
  end
  check_bus_spacing();
endtask

// One aged write behind reads to another row of its bank, low watermark 1 and 8
task automatic test_pick_drain_low_watermark_start();
  int write_cap = 16;
  apply_reset();
  boot_with_schedule(32'h0004_0118, write_cap);
  u_ddr0.trace_on = 1;
  for (int round = 0; round < 8; round++) begin
    bit [39:0] x = address_at(0, 0, 7, 3, 900, round);
    int from = u_ddr0.trace.size();
    int wr_time;
    sl_tb_burst w, r;
    sl_tb_burst reads[$];
    if (round == 4) begin
      wait_dram_idle();
      csr_write(`SL_CSR_CTRL, 32'h0);
      csr_write(`SL_CSR_SCHED_CFG0, `SL_SCHED_CFG0_RESET);
      csr_write(`SL_CSR_CTRL, 32'h1);
    end
    w = write_burst(0, x, 1);
    for (int i = 0; i < 24; i++)
    reads.push_back(read_burst(1 + i % 2, address_at(0, 0, 7, 3, 901 + round, i), 1));
    wait_accepted(w);
    wait_columns(from, `SL_CMD_WR, fold_of(x), 1, 20000);
    wr_time = column_time(from, `SL_CMD_WR, fold_of(x), 0);
    check(wr_time >= 0, "aged write never issued its WR");
    $display("[tb] round %0d (low watermark %0d): WR %0d cycles after the age cap", round,
             round < 4 ? 1 : 8, wr_time - (w.t_accept + write_cap));
    foreach (reads[i]) wait_done(reads[i]);
    foreach (reads[i]) check_line_read(reads[i], 0, 0, "read of the other row");
    wait_done(w);
    r = read_burst(3, x, 1);
    wait_done(r);
    check_line_read(r, merged_line(0, w), 0, "read of the aged write");
  end
  check_bus_spacing();
endtask

// An aged read to another row of the bank goes ahead of writes reaching the high watermark
task automatic test_pick_drain_aged_read_first();
  apply_reset();
  boot_with_schedule(`SL_SCHED_CFG0_RESET, `SL_SCHED_CFG2_RESET, 32'h0008_000F);
  u_ddr0.trace_on = 1;
  for (int round = 0; round < 6; round++) begin
    bit [39:0] y = address_at(0, 0, 2, 3, 1300 + round, 40);
    int from;
    int rd_time;
    int first_wr = -1;
    sl_tb_burst opener, r;
    sl_tb_burst w[$];
    opener = read_burst(0, address_at(0, 0, 2, 3, 1200 + round, 0), 1);
    wait_done(opener);
    from = u_ddr0.trace.size();
    r = read_burst(1, y, 1);
    for (int i = 0; i < 28; i++)
    w.push_back(write_burst(2 + i % 3, address_at(0, 0, 2, 3, 1200 + round, 1 + i), 1));
    wait_done(r);
    foreach (w[i]) wait_done(w[i]);
    wait_dram_idle();
    rd_time = column_time(from, `SL_CMD_RD, fold_of(y), 0);
    for (int i = from; i < u_ddr0.trace.size(); i++)
    if (u_ddr0.trace[i].cmd == `SL_CMD_WR) begin
      first_wr = u_ddr0.trace[i].t;
      break;
    end
    $display("[tb] round %0d: aged read RD at %0d, first WR at %0d", round, rd_time, first_wr);
    check(rd_time >= 0 && first_wr >= 0 && rd_time < first_wr, $sformatf(
          "WR at %0d ahead of the aged read's RD at %0d", first_wr, rd_time));
    check_line_read(r, 0, 0, "aged read");
  end
  check_bus_spacing();
endtask

// Stop flag of the readers below, a module variable because Verilator gives processes forked with
// join_none their own copy of the task's automatic variables
bit partial_under_reads_streaming = 0;

// An aged partial write under continuous reads to another row of its bank
task automatic test_pick_partial_write_under_reads();
  int write_cap = 16;
  int stream_cycles = 20000;
  apply_reset();
  boot_with_schedule(`SL_SCHED_CFG0_RESET, write_cap);
  u_ddr0.trace_on = 1;
  for (int round = 0; round < 2; round++) begin
    bit [39:0] y = address_at(0, 0, 4, 2, 1500 + round, 60);
    int from = u_ddr0.trace.size();
    int wr_time;
    sl_tb_burst p, r;
    partial_under_reads_streaming = 1;
    fork
      for (int q = 0; q < 2; q++)
      fork
        automatic int port = 1 + q;
        automatic int column = 0;
        while (partial_under_reads_streaming) begin
          while (port_outstanding(port) >= 8) @(posedge clk);
          void'(read_burst(port, address_at(0, 0, 4, 2, 1400 + round, column), 1));
          column = (column + 1) % 64;
        end
      join_none
    join
    repeat (200) @(posedge clk);
    p = write_burst(0, y + 8, 0, 3);
    wait_accepted(p);
    wait_columns(from, `SL_CMD_WR, fold_of(y), 1, stream_cycles);
    partial_under_reads_streaming = 0;
    wr_time = column_time(from, `SL_CMD_WR, fold_of(y), 0);
    if (wr_time >= 0)
      $display(
          "[tb] round %0d: partial write's WR %0d cycles after its admission",
          round,
          wr_time - p.t_accept
      );
    check(wr_time >= 0, $sformatf(
          "aged partial write has no WR after %0d cycles of reads to another row of its bank",
          stream_cycles
          ));
    wait_idle();
    wait_dram_idle();
    r = read_burst(3, y, 1);
    wait_done(r);
    check_line_read(r, merged_line(0, p), 0, "read of the partial write");
  end
endtask

task automatic run_test(string name);
  if ($test$plusargs("MAP_ALT")) use_alternate_map();
  // Each test in a fork of its own, so that Verilator makes it a separate coroutine
  case (name)
    "boot":
    fork
      test_boot();
    join
    "seq_rw":
    fork
      test_seq_rw();
    join
    "random":
    fork
      test_random();
    join
    "firewall":
    fork
      test_firewall();
    join
    "partial":
    fork
      test_partial();
    join
    "ecc_kill":
    fork
      test_ecc_kill();
    join
    "ecc_misroute":
    fork
      test_ecc_misroute();
    join
    "ecc_double":
    fork
      test_ecc_double();
    join
    "wrw_full":
    fork
      test_same_line_wrw(0);
    join
    "wrw_partial":
    fork
      test_same_line_wrw(1);
    join
    "deadlock":
    fork
      test_same_line_deadlock();
    join
    "partial_after_full":
    fork
      test_same_line_partial_after_full();
    join
    "drain_read":
    fork
      test_drain_read();
    join
    "fixed":
    fork
      test_fixed();
    join
    "poison":
    fork
      test_poison();
    join
    "r_stall":
    fork
      test_r_stall();
    join
    "reset":
    fork
      test_reset();
    join
    "order_stale_forward_retired_entry":
    fork
      test_order_stale_forward_retired_entry();
    join
    "order_retry_sees_old_data":
    fork
      test_order_retry_sees_old_data();
    join
    "poison_cleared_by_coalesced_halves":
    fork
      test_poison_cleared_by_coalesced_halves();
    join
    "poison_merge_overtaken":
    fork
      test_poison_merge_overtaken();
    join
    "pick_act_after_act":
    fork
      test_pick_act_after_act();
    join
    "pick_retry_after_rd":
    fork
      test_pick_retry_after_rd();
    join
    "pick_drain_partial_writes":
    fork
      test_pick_drain_partial_writes();
    join
    "pick_drain_low_watermark_start":
    fork
      test_pick_drain_low_watermark_start();
    join
    "pick_drain_aged_read_first":
    fork
      test_pick_drain_aged_read_first();
    join
    "pick_partial_write_under_reads":
    fork
      test_pick_partial_write_under_reads();
    join
    default: begin
      bit found;
      run_load_test(name, found);
      if (!found) run_refresh_test(name, found);
      if (!found) run_row_hammer_test(name, found);
      if (!found) run_reliability_test(name, found);
      if (!found) run_soak_test(name, found);
      if (!found) run_repair_test(name, found);
      if (!found) run_repair_rules_test(name, found);
      if (!found) run_repair_corner_test(name, found);
      if (!found) run_latency_test(name, found);
      if (!found) run_cover_bins_test(name, found);
      if (!found) run_legal_test(name, found);
      if (!found) run_urgent_order_test(name, found);
      if (!found) run_rank_share_test(name, found);
      if (!found) run_starve_test(name, found);
      if (!found) run_wr_stream_test(name, found);
      if (!found) run_pair_order_test(name, found);
      if (!found) run_wr_shapes_test(name, found);
      if (!found) fail($sformatf("unknown test %s", name));
    end
  endcase
endtask
