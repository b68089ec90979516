// Load tests: streaming latency, data-bus utilization and bandwidth shares

// Streaming ports at a fixed rate, host and write-back ports saturating
// The four streaming ports share one sequential stream, burst by burst
task automatic stream_source(int port, bit [39:0] base, int period, int bursts);
  for (int i = 0; i < bursts; i++) begin
    sl_tb_burst b = new(port, 0, base + 256 * (4 * i + port), 7, 5, 1, port);
    b.streaming = 1;
    submit(b);
    repeat (period) @(posedge clk);
  end
endtask

task automatic row_miss_source(int port, int bursts, int write_pct, int miss_pct,
                               int max_outstanding = 12);
  int sc = 0, rank = 0, bg = 0, ba = 0, row = 100, col = 0;
  for (int i = 0; i < bursts; i++) begin
    while (port_outstanding(port) >= max_outstanding) @(posedge clk);
    if ($urandom_range(99, 0) < miss_pct) begin
      sc   = $urandom_range(1, 0);
      rank = $urandom_range(1, 0);
      bg   = $urandom_range(7, 0);
      ba   = $urandom_range(3, 0);
      row  = $urandom_range(4000, 200);
      col  = $urandom_range(127, 0);
    end else col = (col + 1) % 128;
    if ($urandom_range(99, 0) < write_pct)
      void'(write_burst(port, address_at(sc, rank, bg, ba, row, col), 1));
    else void'(read_burst(port, address_at(sc, rank, bg, ba, row, col), 1));
  end
endtask

task automatic test_stream_latency();
  int cycles = 60000;
  int period = 27;
  void'($value$plusargs("CYCLES=%d", cycles));
  tim_value[6] = `SL_TIM6_RESET;
  frame_period = 20000;
  ref_window   = 2000;
  apply_reset();
  boot();
  fork
    stream_source(0, 40'h100_0000, period, cycles / period);
    stream_source(1, 40'h100_0000, period, cycles / period);
    stream_source(2, 40'h100_0000, period, cycles / period);
    stream_source(3, 40'h100_0000, period, cycles / period);
    row_miss_source(4, cycles / 3, 70, 50);
    row_miss_source(5, cycles / 3, 30, 50);
  join_any
  disable fork;
  wait_idle();
  $display("[tb] streaming requests %0d, worst AR-to-first-R latency %0d cycles (target 192)",
           model.streaming_count, model.streaming_worst);
  check(model.streaming_count > 0, "no streaming request measured");
  check(model.streaming_worst <= 192, $sformatf(
        "streaming latency %0d cycles exceeds 192", model.streaming_worst));
  check_port_counters();
endtask

// Data-bus utilization on the DFI over a window after warm-up
task automatic measure_utilization(int warmup, int window, output real utilization);
  int start_busy;
  repeat (warmup) @(posedge clk);
  start_busy = u_ddr0.busy_cycles + u_ddr1.busy_cycles;
  repeat (window) @(posedge clk);
  utilization = real'(u_ddr0.busy_cycles + u_ddr1.busy_cycles - start_busy) / (2.0 * window);
endtask

task automatic sequential_reader(int port, bit [39:0] base, int bursts);
  for (int i = 0; i < bursts; i++) begin
    while (port_outstanding(port) >= 8) @(posedge clk);
    void'(read_burst(port, base + 512 * (4 * i + port), 15));
  end
endtask

task automatic test_util_seq();
  real utilization;
  apply_reset();
  boot();
  fork
    sequential_reader(0, 40'h100_0000, 3000);
    sequential_reader(1, 40'h100_0000, 3000);
    sequential_reader(2, 40'h100_0000, 3000);
    sequential_reader(3, 40'h100_0000, 3000);
    begin
      measure_utilization(3000, 10000, utilization);
      $display("[tb] sequential streaming reads: data-bus utilization %0.1f%% (target 85%%)",
               utilization * 100.0);
      check(utilization >= 0.85, $sformatf(
            "sequential utilization %0.1f%% below 85%%", utilization * 100.0));
    end
  join_any
  disable fork;
  wait_idle();
endtask

task automatic test_util_mix();
  real utilization;
  apply_reset();
  boot();
  for (int p = 0; p < 6; p++)
  fork
    automatic int port = p;
    row_miss_source(port, 100000, 33, 100, 32);
  join_none
  measure_utilization(3000, 10000, utilization);
  $display("[tb] 2:1 random read/write mix: data-bus utilization %0.1f%% (target 55%%)",
           utilization * 100.0);
  check(utilization >= 0.55, $sformatf("mixed utilization %0.1f%% below 55%%", utilization * 100.0
        ));
  disable fork;
  wait_idle();
endtask

// Six saturated ports, delivered share per 20,000-cycle window
task automatic saturating_reader(int port, bit [39:0] base);
  forever begin
    while (port_outstanding(port) >= 16) @(posedge clk);
    void'(read_burst(port, base + 256 * $urandom_range(16383, 0), 7));
  end
endtask

// Single lines that all map to one subchannel, enough of them to fill the port's own limit
task automatic one_subchannel_reader(int port, int sc);
  forever begin
    int rank = $urandom_range(1, 0);
    int bg = $urandom_range(7, 0);
    int ba = $urandom_range(3, 0);
    int row = $urandom_range(4000, 200);
    int col = $urandom_range(127, 0);
    while (port_outstanding(port) >= 64) @(posedge clk);
    void'(read_burst(port, address_at(sc, rank, bg, ba, row, col), 1));
  end
endtask

// Best-effort shares: every queue limit in proportion to the weight, the read limits of one
// queue summing to the best-effort read cap, guarantees below the limits. A non-zero rate_total
// also splits that many bucket tokens per cycle (1/256 line) in proportion to the weights.
task automatic program_shares(int weight[6], int rate_total = 0);
  int read_cap = 48;
  int write_entries = 32;
  int weight_sum = 0;
  foreach (weight[p]) weight_sum += weight[p];
  csr_write(`SL_CSR_QOS_CFG, {8'd0, 8'd1, 1'b0, 7'(read_cap), 1'b0, 7'd64});
  csr_write(`SL_CSR_QOS_CLASS, 32'h0);
  for (int i = 0; i < 8; i++) csr_write(`SL_CSR_QOS_SLOT0 + 4 * i, 32'h0);
  for (int p = 0; p < 6; p++) begin
    bit [31:0] value = 0;
    value[`SL_QOS_PORT_WEIGHT]   = weight[p];
    value[`SL_QOS_PORT_RQ_LIMIT] = weight[p] * read_cap / weight_sum;
    value[`SL_QOS_PORT_WQ_LIMIT] = weight[p] * write_entries / weight_sum;
    value[`SL_QOS_PORT_RQ_GUAR]  = 2;
    value[`SL_QOS_PORT_WQ_GUAR]  = 2;
    csr_write(`SL_CSR_QOS_PORT0 + 4 * p, value);
  end
  if (rate_total > 0)
    for (int p = 0; p < 6; p++) begin
      bit [31:0] value = 0;
      value[`SL_QOS_BUCKET_RATE]  = weight[p] * rate_total / weight_sum;
      value[`SL_QOS_BUCKET_BURST] = 2;
      csr_write(`SL_CSR_QOS_BUCKET0 + 4 * p, value);
    end
  csr_write(`SL_CSR_QOS_COMMIT, 32'h1);
  csr_poll(`SL_CSR_STATUS, 32'h1 << `SL_STATUS_QOS_PENDING, 32'h0);
endtask

// Read bytes of every port against its weight, +-5% over each window after a warm-up
task automatic check_shares(int weight[6]);
  int windows_count = 3;
  int window = 20000;
  int weight_sum = 0;
  longint last_bytes[6];
  void'($value$plusargs("WINDOWS=%d", windows_count));
  foreach (weight[p]) weight_sum += weight[p];
  repeat (4000) @(posedge clk);
  for (int p = 0; p < 6; p++) last_bytes[p] = model.rd_bytes[p];
  for (int w = 0; w < windows_count; w++) begin
    longint delta[6];
    longint total = 0;
    repeat (window) @(posedge clk);
    for (int p = 0; p < 6; p++) begin
      delta[p] = model.rd_bytes[p] - last_bytes[p];
      last_bytes[p] = model.rd_bytes[p];
      total += delta[p];
    end
    for (int p = 0; p < 6; p++) begin
      real share = real'(weight[p]) / real'(weight_sum);
      real got = (total > 0) ? real'(delta[p]) / real'(total) : 0.0;
      $display("[tb] window %0d port %0d: %0d bytes, share %0.3f of %0.3f", w, p, delta[p], got,
               share);
      check(got >= share * 0.95 && got <= share * 1.05, $sformatf(
            "window %0d port %0d delivered share %0.3f outside %0.3f +-5%%", w, p, got, share));
    end
  end
endtask

task automatic test_share(bit one_subchannel);
  int weight[6] = '{8, 8, 4, 4, 4, 4};
  apply_reset();
  boot();

  // Port 0 on subchannel 0 alone puts 5/8 of the traffic there. A subchannel carries at most
  // half a line per cycle (RATE 128), so the bucket rates sum to 192, below 128 x 8/5.
  program_shares(weight, one_subchannel ? 192 : 0);
  for (int p = 0; p < 6; p++)
  fork
    automatic int port = p;
    if (one_subchannel && port == 0) one_subchannel_reader(port, 0);
    else saturating_reader(port, 40'h100_0000 * (port + 1));
  join_none
  check_shares(weight);
  disable fork;
  wait_idle();
endtask

task automatic run_load_test(string name, output bit found);
  found = 1;
  case (name)
    "stream_latency": test_stream_latency();
    "util_seq": test_util_seq();
    "util_mix": test_util_mix();
    "share": test_share(0);
    "share_one_sc": test_share(1);
    default: found = 0;
  endcase
endtask
