// Reliability tests: error log, counters, retry, poison and scrubbing

// ---------------------------------------------------------------------------
// DFI monitor for the reference model

// Every RD on the DFI is paired with its returned line and decoded by the model. Column commands
// are also kept with their fold address for the directed scrub cases.
typedef struct {
  longint t;
  int sc;
  bit write;
  bit [30:0] fold;
} ras_column_t;

bit ras_monitor_on = 0;
bit ras_trace_on = 0;
ras_column_t ras_columns[$];
int ras_open_row[2][64];
bit [30:0] ras_read_fold[2][$];
int ras_read_epoch[2][$];
bit ras_half[2];
bit [319:0] ras_first_half[2];
int ras_epoch = 0;
longint ras_irq_rise = -1;
longint ras_apb_write_cycle[bit [15:0]];
bit ras_irq_last = 0;
bit ras_in_reset = 0;

function automatic void ras_dfi_observe(
    int sc, logic cmd0_valid, logic [`SL_DFI_CMD_W-1:0] cmd0_cmd, logic [`SL_DFI_CS_W-1:0] cmd0_cs,
    logic [`SL_BG_W-1:0] cmd0_bg, logic [`SL_BA_W-1:0] cmd0_ba,
    logic [`SL_DFI_ADDR_W-1:0] cmd0_addr, logic cmd1_valid, logic [`SL_DFI_CMD_W-1:0] cmd1_cmd,
    logic [`SL_DFI_CS_W-1:0] cmd1_cs, logic [`SL_BG_W-1:0] cmd1_bg, logic [`SL_BA_W-1:0] cmd1_ba,
    logic [`SL_DFI_ADDR_W-1:0] cmd1_addr, logic rddata_valid, logic [`SL_DFI_DATA_W-1:0] rddata);
  if (cmd0_valid === 1'b1 && cmd0_cmd == `SL_CMD_ACT)
    for (int rank = 0; rank < 2; rank++)
    if (cmd0_cs[rank]) ras_open_row[sc][rank*32+cmd0_bg*4+cmd0_ba] = cmd0_addr;

  if (cmd1_valid === 1'b1 && cmd1_cmd inside {`SL_CMD_RD, `SL_CMD_WR}) begin
    int rank = cmd1_cs[1] ? 1 : 0;
    int row = ras_open_row[sc][rank*32+cmd1_bg*4+cmd1_ba];
    bit [30:0] fold = fold_address(rank[0], cmd1_bg, cmd1_ba, row[17:0], cmd1_addr[6:0]);
    if (cmd1_cmd == `SL_CMD_RD) begin
      ras_read_fold[sc].push_back(fold);
      ras_read_epoch[sc].push_back(ras_epoch);
    end
    if (ras_trace_on) ras_columns.push_back('{cycle, sc, cmd1_cmd == `SL_CMD_WR, fold});
  end

  // Read data in two halves, in RD order
  if (rddata_valid === 1'b1) begin
    if (!ras_half[sc]) begin
      ras_first_half[sc] = rddata;
      ras_half[sc] = 1;
    end else begin
      ras_half[sc] = 0;
      if (ras_read_fold[sc].size() > 0) begin
        bit [30:0] fold = ras_read_fold[sc].pop_front();
        int epoch = ras_read_epoch[sc].pop_front();
        if (ras_monitor_on && epoch == ras_epoch && rst_n)
          model.dram_decode(sc, fold, {rddata, ras_first_half[sc]}, cycle);
      end
    end
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    if (!ras_in_reset) ras_epoch++;
    ras_in_reset = 1;
  end else ras_in_reset = 0;

  // Register writes reach the model in their access cycle
  if (rst_n && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && !s_apb_pslverr) begin
    model.register_written(s_apb_paddr, s_apb_pwdata);
    ras_apb_write_cycle[s_apb_paddr] = cycle;
  end

  if (irq === 1'b1 && !ras_irq_last && ras_irq_rise < 0) ras_irq_rise = cycle;
  ras_irq_last = (irq === 1'b1);

  ras_dfi_observe(0, m_dfi0_cmd0_valid, m_dfi0_cmd0_cmd, m_dfi0_cmd0_cs, m_dfi0_cmd0_bg,
                  m_dfi0_cmd0_ba, m_dfi0_cmd0_addr, m_dfi0_cmd1_valid, m_dfi0_cmd1_cmd,
                  m_dfi0_cmd1_cs, m_dfi0_cmd1_bg, m_dfi0_cmd1_ba, m_dfi0_cmd1_addr,
                  m_dfi0_rddata_valid, m_dfi0_rddata);
  ras_dfi_observe(1, m_dfi1_cmd0_valid, m_dfi1_cmd0_cmd, m_dfi1_cmd0_cs, m_dfi1_cmd0_bg,
                  m_dfi1_cmd0_ba, m_dfi1_cmd0_addr, m_dfi1_cmd1_valid, m_dfi1_cmd1_cmd,
                  m_dfi1_cmd1_cs, m_dfi1_cmd1_bg, m_dfi1_cmd1_ba, m_dfi1_cmd1_addr,
                  m_dfi1_rddata_valid, m_dfi1_rddata);
end

task automatic ras_monitor_start();
  string mismatch = worked_example_mismatch();
  check(mismatch == "", {"code model disagrees with the worked example: ", mismatch});
  ras_monitor_on = 1;
  ras_trace_on   = 1;
endtask

// ---------------------------------------------------------------------------
// Register checks against the model

// No DRAM read left on the DFI, then time for the decode and log pipeline
task automatic ras_settle(int extra = 40);
  while (ras_read_fold[0].size() > 0 || ras_read_fold[1].size() > 0) @(posedge clk);
  repeat (extra) @(posedge clk);
endtask

task automatic check_ras_registers(string where, bit pass_known = 0);
  bit [31:0] data;
  bit [31:0] status;
  string names[4] = '{"", "ERR_CNT_CE", "ERR_CNT_UE", "ERR_CNT_MISADDR"};
  for (int kind = 1; kind <= 3; kind++) begin
    csr_read(`SL_CSR_ERR_CNT_CE + 4 * (kind - 1), data);
    check(data == 32'(model.err_count[kind]), $sformatf(
          "%s: %s %0d, expected %0d", where, names[kind], data, model.err_count[kind]));
  end
  csr_read(`SL_CSR_SCRUB_WB_DROPS, data);
  if (model.scrub_wb_drops_known)
    check(data == 32'(model.scrub_wb_drops), $sformatf(
          "%s: SCRUB_WB_DROPS %0d, expected %0d", where, data, model.scrub_wb_drops));
  else $display("[tb] %s: SCRUB_WB_DROPS %0d, not predicted", where, data);

  csr_read(`SL_CSR_ERRLOG_STATUS, data);
  check(
      data[`SL_ERRLOG_STATUS_COUNT] == model.ras_log.size() &&
          data[`SL_ERRLOG_STATUS_OVF] == model.ras_log_ovf,
      $sformatf(
      "%s: ERRLOG_STATUS 0x%08h, expected count %0d overflow %0d",
      where,
      data,
      model.ras_log.size(),
      model.ras_log_ovf
      ));

  csr_read(`SL_CSR_IRQ_STATUS, status);
  check(status[3:0] == model.irq_status[3:0], $sformatf(
        "%s: IRQ_STATUS 0x%02h, expected CE/UE/MISADDR/LOG_OVF 0x%0h",
        where,
        status,
        model.irq_status[3:0]
        ));
  if (pass_known)
    check(status[`SL_IRQ_SCRUB_PASS] == model.irq_status[`SL_IRQ_SCRUB_PASS], $sformatf(
          "%s: IRQ_STATUS.SCRUB_PASS %0d, expected %0d",
          where,
          status[`SL_IRQ_SCRUB_PASS],
          model.irq_status[`SL_IRQ_SCRUB_PASS]
          ));
  csr_read(`SL_CSR_IRQ_MASK, data);
  check(data[7:0] == model.irq_mask, $sformatf(
        "%s: IRQ_MASK 0x%02h, expected 0x%02h", where, data, model.irq_mask));
  check(irq === |(status[7:0] & model.irq_mask), $sformatf(
        "%s: irq %b with IRQ_STATUS 0x%02h and IRQ_MASK 0x%02h", where, irq, status, model.irq_mask
        ));
  check_log_head(where, 0);
endtask

// The head record against the model, removed with ERRLOG_POP when asked
task automatic check_log_head(string where, bit pop);
  bit [31:0] info, addr, synd;
  int index;
  csr_read(`SL_CSR_ERRLOG_INFO, info);
  csr_read(`SL_CSR_ERRLOG_ADDR, addr);
  csr_read(`SL_CSR_ERRLOG_SYND, synd);
  if (model.ras_log.size() == 0) begin
    check(info == 0 && addr == 0 && synd == 0, $sformatf(
          "%s: empty log shows INFO 0x%08h ADDR 0x%08h SYND 0x%08h", where, info, addr, synd));
    if (pop) csr_write(`SL_CSR_ERRLOG_POP, 32'h1);
    return;
  end
  index = model.find_log_record(info, addr, synd);
  check(index >= 0, $sformatf(
        "%s: log head INFO 0x%08h ADDR 0x%08h SYND 0x%08h, expected %s",
        where,
        info,
        addr,
        synd,
        model.ras_log[0].describe()
        ));
  if (index > 0) begin
    sl_tb_ras_event e = model.ras_log[index];
    model.ras_log.delete(index);
    model.ras_log.push_front(e);
  end
  if (pop) csr_write(`SL_CSR_ERRLOG_POP, 32'h1);
endtask

task automatic pop_log_records(string where, int count);
  for (int i = 0; i < count; i++) check_log_head($sformatf("%s, record %0d", where, i), 1);
endtask

// ---------------------------------------------------------------------------
// Small mapped range for the scrubber and backdoor line images

// One rank and no row bits give RANGE_BITS 19, so a pass has 8192 lines
function automatic void use_scrub_map();
  model.map.row_bits = 0;
  model.map.rank_en  = 0;
endfunction

localparam int ScrubLines = 8192;

// Line of scrub index i: the subchannel is the lowest counter bit, then column, bank and group
function automatic bit [33:0] scrub_line(int i);
  bit [12:0] n = i;
  return model.map.line_of(n[0], 0, n[12:10], n[9:8], 0, n[7:1]);
endfunction

function automatic bit [30:0] scrub_fold(int i);
  return model.map.fold(scrub_line(i));
endfunction

function automatic int line_subchannel(bit [33:0] line);
  return model.map.subchannel(line);
endfunction

function automatic image_t stored_image(bit [33:0] line);
  bit [30:0] fold = model.map.fold(line);
  if (line_subchannel(line) == 0) return u_ddr0.line_image(fold);
  return u_ddr1.line_image(fold);
endfunction

function automatic void set_stored_image(bit [33:0] line, image_t image);
  bit [30:0] fold = model.map.fold(line);
  if (line_subchannel(line) == 0) u_ddr0.storage[fold] = image;
  else u_ddr1.storage[fold] = image;
endfunction

// The line holds data in the DRAM and in the model, as if written long ago
function automatic void preload_line(bit [33:0] line, bit [511:0] data);
  sl_tb_line li = model.get_line(line);
  set_stored_image(line, encode_line(data, model.map.fold(line)));
  li.base = data;
  li.records.delete();
endfunction

// Stored symbols of one device changed: XOR with a pattern, or stuck at ones
function automatic void corrupt_store(bit [33:0] line, int device, bit [63:0] pattern,
                                      bit stuck = 0);
  image_t image = stored_image(line);
  for (int b = 0; b < 16; b++)
  if (stuck) image[40*b+4*device+:4] = 4'hF;
  else image[40*b+4*device+:4] ^= pattern[4*b+:4];
  set_stored_image(line, image);
endfunction

// Read-side corruption of one device on the subchannel of an address, on every read or once
function automatic void corrupt_reads(bit [39:0] addr, int device, bit [63:0] pattern,
                                      bit once = 0);
  bit [30:0] fold = fold_of(addr);
  if (line_subchannel(addr[39:6]) == 0) begin
    if (once) u_ddr0.corrupt_next_read(fold, device, pattern);
    else u_ddr0.corrupt_line(fold, device, pattern);
  end else begin
    if (once) u_ddr1.corrupt_next_read(fold, device, pattern);
    else u_ddr1.corrupt_line(fold, device, pattern);
  end
endfunction

// Two devices, which the code cannot correct
function automatic void corrupt_reads_twice(bit [39:0] addr, bit once = 0);
  check_double_fault_is_ue(fold_of(addr));
  corrupt_reads(addr, sl_tb_bad_device0, sl_tb_poison_pattern0, once);
  corrupt_reads(addr, sl_tb_bad_device1, sl_tb_poison_pattern1, once);
endfunction

function automatic bit [511:0] random_line();
  bit [511:0] data;
  for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom;
  return data;
endfunction

task automatic scrub_start(int interval);
  csr_write(`SL_CSR_SCRUB_INTERVAL, interval);
  csr_write(`SL_CSR_RAS_CFG, ras_cfg | (32'h1 << `SL_RAS_CFG_SCRUB_EN));
endtask

task automatic scrub_stop();
  csr_write(`SL_CSR_RAS_CFG, ras_cfg & ~(32'h1 << `SL_RAS_CFG_SCRUB_EN));
endtask

// Column commands to one line since a position of the monitor's list
function automatic int line_columns(int from, bit [33:0] line, bit write);
  int n = 0;
  bit [30:0] fold = model.map.fold(line);
  int sc = line_subchannel(line);
  for (int i = from; i < ras_columns.size(); i++)
  if (ras_columns[i].sc == sc && ras_columns[i].fold == fold && ras_columns[i].write == write) n++;
  return n;
endfunction

function automatic longint line_column_time(int from, bit [33:0] line, bit write, int nth);
  int n = 0;
  bit [30:0] fold = model.map.fold(line);
  int sc = line_subchannel(line);
  for (int i = from; i < ras_columns.size(); i++)
  if (ras_columns[i].sc == sc && ras_columns[i].fold == fold && ras_columns[i].write == write) begin
    if (n == nth) return ras_columns[i].t;
    n++;
  end
  return -1;
endfunction

function automatic int reads_since(int from);
  int n = 0;
  for (int i = from; i < ras_columns.size(); i++) if (!ras_columns[i].write) n++;
  return n;
endfunction

task automatic wait_reads(int from, int count, int limit);
  int waited = 0;
  while (reads_since(
      from
  ) < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
endtask

task automatic wait_line_read(int from, bit [33:0] line, int limit);
  int waited = 0;
  while (line_columns(
      from, line, 0
  ) == 0 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
endtask

// ---------------------------------------------------------------------------
// Tests

// Error log: records, overflow, pop, OVF clear, and the interrupt bits that go with them
task automatic test_ras_log();
  bit [39:0] addr [12];
  bit [31:0] data;
  apply_reset();
  boot();
  ras_monitor_start();
  csr_write(`SL_CSR_IRQ_MASK, 32'h0F);

  // Empty log, and a pop that finds nothing
  check_ras_registers("after boot");
  csr_write(`SL_CSR_ERRLOG_POP, 32'h1);
  check_ras_registers("pop of the empty log");

  for (int i = 0; i < 12; i++) begin
    addr[i] = address_at(i % 2, i / 6, i % 8, (i / 2) % 4, 60 + i, 5 + i);
    void'(write_burst(0, addr[i], 1));
  end
  wait_dram_idle();
  for (int i = 0; i < 10; i++) corrupt_reads(addr[i], i, {$urandom, $urandom} | 64'h1);

  // Six correctable reads, one at a time
  for (int i = 0; i < 6; i++) begin
    sl_tb_burst r = read_burst(1 + i % 3, addr[i], 1);
    wait_done(r);
  end
  ras_settle();
  check(model.err_count[1] == 6, $sformatf("%0d CE decodes seen, expected 6", model.err_count[1]));
  check_ras_registers("six CE");

  // An intermittent fault: UE, then a clean retry and OKAY
  corrupt_reads_twice(addr[10], 1);
  begin
    sl_tb_burst r = read_burst(4, addr[10], 1);
    wait_done(r);
    check(r.resp == 0, "read with a clean retry not OKAY");
  end
  ras_settle();
  check(model.err_count[2] == 1, $sformatf("%0d UE decodes seen, expected 1", model.err_count[2]));
  check_ras_registers("intermittent UE");

  // A solid double fault: two UE events and SLVERR, the second one overflows the log
  corrupt_reads_twice(addr[11]);
  model.line_fault[addr[11][39:6]] = FAULT_SLVERR;
  begin
    sl_tb_burst r = read_burst(5, addr[11], 1);
    wait_done(r);
  end
  ras_settle();
  check(model.err_count[2] == 3 && model.ras_log_ovf, $sformatf(
        "%0d UE decodes seen, overflow %0d, expected 3 and an overflow",
        model.err_count[2],
        model.ras_log_ovf
        ));
  check_ras_registers("log overflow");

  // COUNT ignores writes, OVF clears only on a 1
  csr_write(`SL_CSR_ERRLOG_STATUS, 32'h0000_000F);
  check_ras_registers("ERRLOG_STATUS write of COUNT");
  pop_log_records("first pops", 3);
  check_ras_registers("after three pops");

  // Four more CE, one past the full log again
  for (int i = 6; i < 10; i++) begin
    sl_tb_burst r = read_burst(0, addr[i], 1);
    wait_done(r);
  end
  ras_settle();
  check_ras_registers("refilled log");
  csr_write(`SL_CSR_ERRLOG_STATUS, 32'h1 << `SL_ERRLOG_STATUS_OVF);
  check_ras_registers("OVF cleared");
  csr_write(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_LOG_OVF);
  check_ras_registers("LOG_OVF cleared");
  pop_log_records("drain", 8);
  check_ras_registers("log drained");

  // Retry off: one UE event and SLVERR
  csr_write(`SL_CSR_RAS_CFG, ras_cfg & ~(32'h1 << `SL_RAS_CFG_RETRY_EN));
  begin
    int previous = model.err_count[2];
    sl_tb_burst r = read_burst(2, addr[11], 1);
    wait_done(r);
    ras_settle();
    check(model.err_count[2] == previous + 1, $sformatf(
          "%0d UE decodes with RETRY_EN 0, expected 1", model.err_count[2] - previous));
  end
  check_ras_registers("UE with retry off");
  csr_write(`SL_CSR_RAS_CFG, ras_cfg);
  model.line_fault.delete();
  u_ddr0.clear_faults();
  u_ddr1.clear_faults();

  // Misaddressed reads on subchannel 0, each retried
  u_ddr0.misroute_mask = 18'h4;
  model.sc_fault[0] = FAULT_SLVERR;
  for (int i = 0; i < 12; i += 2) begin
    sl_tb_burst r = read_burst(3, addr[i], 1);
    wait_done(r);
  end
  ras_settle();
  u_ddr0.misroute_mask = 0;
  model.sc_fault[0] = FAULT_NONE;
  check(model.err_count[3] == 12, $sformatf(
        "%0d MISADDR decodes seen, expected 12", model.err_count[3]));
  check_ras_registers("misaddressed reads");
  pop_log_records("misaddressed", 8);

  // Clear every source, then the mask alone keeps irq low
  csr_write(`SL_CSR_IRQ_STATUS, 32'hFF);
  csr_write(`SL_CSR_ERRLOG_STATUS, 32'h1 << `SL_ERRLOG_STATUS_OVF);
  repeat (3) @(posedge clk);
  check_ras_registers("all cleared");
  check(irq === 1'b0, "irq high with every status bit cleared");
  for (int i = 0; i < 12; i++) void'(read_burst(0, addr[i], 1));
  wait_idle();
endtask

// IRQ_MASK and IRQ_STATUS, and a clearing write in the cycle of the event
task automatic test_ras_irq();
  bit [39:0] x;
  bit [30:0] fold;
  bit [31:0] data;
  longint a_offset = -1;
  longint event_offset = -1;
  int same_cycle = 0;
  int trials = 0;
  apply_reset();
  boot();
  ras_monitor_start();
  x = address_at(0, 0, 3, 1, 90, 17);
  fold = fold_of(x);
  void'(write_burst(0, x, 1));
  wait_dram_idle();
  u_ddr0.corrupt_line(fold, 4, 64'h0123_4567_89AB_CDEF);

  // Status set with the mask off, then irq follows the mask
  begin
    sl_tb_burst r = read_burst(1, x, 1);
    wait_done(r);
  end
  ras_settle();
  check_ras_registers("CE with the mask off");
  check(irq === 1'b0, "irq high with IRQ_MASK 0");
  csr_write(`SL_CSR_IRQ_MASK, 32'h1 << `SL_IRQ_CE);
  repeat (3) @(posedge clk);
  check(irq === 1'b1, "irq low with CE pending and unmasked");
  csr_write(`SL_CSR_IRQ_STATUS, ~(32'h1 << `SL_IRQ_CE));
  repeat (3) @(posedge clk);
  check_ras_registers("W1C of the other bits");
  csr_write(`SL_CSR_IRQ_MASK, 32'h0);
  repeat (3) @(posedge clk);
  check(irq === 1'b0, "irq high after the mask was cleared");
  csr_write(`SL_CSR_IRQ_MASK, 32'h1 << `SL_IRQ_CE);
  csr_write(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_CE);
  repeat (3) @(posedge clk);
  check_ras_registers("CE cleared");
  check(irq === 1'b0, "irq high after CE was cleared");

  // A clearing write swept across the event. The event cycle t is two cycles before irq rises,
  // and the bit must end set exactly when the write's access cycle a is t or earlier.
  for (int trial = 0; trial < 12; trial++) begin
    int from = ras_columns.size();
    longint rd_cycle;
    longint call_cycle;
    longint a, t;
    int delay;
    bit expected;
    sl_tb_burst r;
    csr_write(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_CE);
    repeat (4) @(posedge clk);
    ras_irq_rise = -1;
    ras_apb_write_cycle.delete();
    r = read_burst(1, x, 1);
    wait_line_read(from, x[39:6], 2000);
    rd_cycle = line_column_time(from, x[39:6], 0, 0);
    if (trial == 0) delay = 60;
    else delay = event_offset - a_offset + (trial - 1) % 7 - 3;
    if (delay < 3) delay = 3;
    while (cycle < rd_cycle + delay) @(posedge clk);
    call_cycle = cycle;
    begin
      bit error;
      u_apb.write(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_CE, error);
    end
    wait_done(r);
    ras_settle();
    check(ras_irq_rise >= 0 && ras_apb_write_cycle.exists(`SL_CSR_IRQ_STATUS), $sformatf(
          "trial %0d: irq never rose or the write was not seen", trial));
    if (ras_irq_rise < 0 || !ras_apb_write_cycle.exists(`SL_CSR_IRQ_STATUS)) continue;
    a = ras_apb_write_cycle[`SL_CSR_IRQ_STATUS];
    t = ras_irq_rise - 2;
    if (trial == 0) begin
      a_offset = a - call_cycle;
      event_offset = t - rd_cycle;
      $display("[tb] CE event %0d cycles after its RD, APB access %0d cycles after the call",
               event_offset, a_offset);
    end
    expected = (a <= t);
    csr_read(`SL_CSR_IRQ_STATUS, data);
    check(data[`SL_IRQ_CE] == expected, $sformatf(
          "trial %0d: clearing write in cycle %0d, event in cycle %0d, CE status %0d, expected %0d",
          trial,
          a,
          t,
          data[`SL_IRQ_CE],
          expected
          ));
    model.irq_status[`SL_IRQ_CE] = expected;
    trials++;
    if (a == t) same_cycle++;
  end
  $display("[tb] %0d trials, %0d with the clearing write in the event cycle", trials, same_cycle);
  check(same_cycle > 0, "no trial put the clearing write in the cycle of the event");
  check_ras_registers("after the sweep");
  u_ddr0.clear_faults();
endtask

// Streaming reads with a double-device fault on some lines: UE, the retry, then SLVERR
sl_tb_burst ras_stream_bursts[$];

task automatic ras_stream_source(int port, bit [39:0] base, int period, int bursts);
  for (int i = 0; i < bursts; i++) begin
    sl_tb_burst b = new(port, 0, base + 256 * (4 * i + port), 7, 5, 1, port);
    b.streaming = 1;
    ras_stream_bursts.push_back(b);
    submit(b);
    repeat (period) @(posedge clk);
  end
endtask

task automatic test_ras_stream_retry();
  int cycles = 30000;
  int period = 27;
  int bursts;
  bit [33:0] bad[$];
  int worst_other = 0;
  int worst_bad = 0;
  int bad_bursts = 0;
  bit [39:0] base = 40'h100_0000;
  void'($value$plusargs("CYCLES=%d", cycles));
  bursts = cycles / period;
  // Refresh runs at its reset rate with frame windows of length 0. The pulled-in REFab of a
  // frame window is measured by the streaming latency test, so here only the retries add.
  tim_value[6] = `SL_TIM6_RESET;
  frame_period = 20000;
  ref_window = 0;
  apply_reset();
  boot();
  ras_monitor_start();
  ras_stream_bursts.delete();

  // Second line of every 97th burst, spread over the four streaming ports
  for (int i = 20; i < bursts; i += 97) begin
    bit [39:0] burst_addr = base + 256 * (4 * i + i % 4);
    bit [33:0] line = burst_addr[39:6] + 1;
    corrupt_reads_twice({line, 6'd0});
    model.line_fault[line] = FAULT_SLVERR;
    bad.push_back(line);
  end

  fork
    ras_stream_source(0, base, period, bursts);
    ras_stream_source(1, base, period, bursts);
    ras_stream_source(2, base, period, bursts);
    ras_stream_source(3, base, period, bursts);
    row_miss_source(4, cycles / 3, 70, 50);
    row_miss_source(5, cycles / 3, 30, 50);
  join_any
  disable fork;
  wait_idle();
  ras_settle();

  // Latency of the bursts that hold a bad line, and of every other one
  foreach (ras_stream_bursts[i]) begin
    sl_tb_burst b = ras_stream_bursts[i];
    bit hit = 0;
    foreach (bad[j]) if (b.addr[39:6] <= bad[j] && b.addr[39:6] + 3 >= bad[j]) hit = 1;
    if (!b.done) continue;
    if (hit) begin
      bad_bursts++;
      if (b.latency > worst_bad) worst_bad = b.latency;
      check(b.rresp_beats.size() == 8 && b.rresp_beats[2] == 2'b10 && b.rresp_beats[3] == 2'b10,
            $sformatf("%s: bad line not answered SLVERR", b.describe()));
    end else if (b.latency > worst_other) worst_other = b.latency;
  end
  $display("[tb] %0d streaming bursts, %0d with a bad line (worst latency %0d), others worst %0d",
           ras_stream_bursts.size(), bad_bursts, worst_bad, worst_other);
  check(bad_bursts == bad.size(), $sformatf(
        "%0d bursts with a bad line completed, expected %0d", bad_bursts, bad.size()));
  check(worst_other <= 192, $sformatf(
        "streaming latency %0d cycles beside the retries exceeds 192", worst_other));

  // Two decodes and two UE events per bad line: the first read and its retry
  foreach (bad[j]) begin
    int reads = line_columns(0, bad[j], 0);
    check(reads == 2, $sformatf("line 0x%0h read %0d times, expected 2", bad[j], reads));
  end
  check(model.err_count[2] == 2 * bad.size(), $sformatf(
        "%0d UE decodes, expected %0d", model.err_count[2], 2 * bad.size()));
  for (int i = 0; i < model.ras_log.size(); i++)
    check(model.ras_log[i].retry == i % 2 && model.ras_log[i].requesters != 0, $sformatf(
          "predicted record %0d is %s", i, model.ras_log[i].describe()));
  check_ras_registers("streaming retries");
  pop_log_records("streaming retries", 8);
  u_ddr0.clear_faults();
  u_ddr1.clear_faults();
  model.line_fault.delete();
endtask

// A killed device under a scrub pass with no host traffic: every line rewritten corrected
task automatic test_scrub_kill();
  int device[2];
  int corrupted = 0;
  int from;
  int passes = 0;
  int writes;
  bit [31:0] data;
  bit [31:0] seen[bit [31:0]];
  use_scrub_map();
  apply_reset();
  boot();
  ras_monitor_start();
  csr_write(`SL_CSR_IRQ_MASK, 32'h1 << `SL_IRQ_SCRUB_PASS);
  device[0] = $urandom_range(9, 0);
  device[1] = $urandom_range(9, 0);
  $display("[tb] device %0d corrupted on subchannel 0, device %0d stuck at ones on 1", device[0],
           device[1]);
  for (int i = 0; i < ScrubLines; i++) begin
    bit [33:0] line = scrub_line(i);
    decode_t outcome;
    preload_line(line, random_line());
    corrupt_store(line, device[i%2], {$urandom, $urandom}, i % 2);
    outcome = decode_line(stored_image(line), model.map.fold(line));
    check(outcome.result inside {DEC_OK, DEC_CE}, $sformatf(
          "preloaded line 0x%0h decodes %0d", line, outcome.result));
    if (outcome.result == DEC_CE) corrupted++;
  end
  $display("[tb] %0d of %0d lines stored with a bad device", corrupted, ScrubLines);

  from = ras_columns.size();
  scrub_start(8);

  // First pass: no pass interrupt before its last line
  wait_reads(from, ScrubLines - 16, 12 * 8 * ScrubLines);
  csr_read(`SL_CSR_IRQ_STATUS, data);
  check(!data[`SL_IRQ_SCRUB_PASS], "SCRUB_PASS set before the last line of the pass");
  csr_poll(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_SCRUB_PASS, 32'h1 << `SL_IRQ_SCRUB_PASS, 4000);
  passes++;
  repeat (3) @(posedge clk);
  check(irq === 1'b1, "irq low with SCRUB_PASS pending and unmasked");
  csr_write(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_SCRUB_PASS);

  // Every line read exactly once in the first pass
  for (int i = from, n = 0; i < ras_columns.size() && n < ScrubLines; i++) begin
    if (ras_columns[i].write) continue;
    n++;
    if (seen.exists({ras_columns[i].sc[0], ras_columns[i].fold}))
      fail($sformatf(
           "fold 0x%08h of subchannel %0d read twice in the first pass",
           ras_columns[i].fold,
           ras_columns[i].sc
           ));
    seen[{ras_columns[i].sc[0], ras_columns[i].fold}] = 1;
  end
  for (int i = 0; i < ScrubLines; i++)
    check(seen.exists({i[0], scrub_fold(i)}), $sformatf(
          "scrub index %0d (fold 0x%08h) not read in the first pass", i, scrub_fold(i)));

  // Second pass reads clean lines only, so it writes nothing back
  csr_poll(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_SCRUB_PASS, 32'h1 << `SL_IRQ_SCRUB_PASS,
           4 * 8 * ScrubLines);
  passes++;
  scrub_stop();
  wait_dram_idle();
  ras_settle();
  writes = 0;
  for (int i = from; i < ras_columns.size(); i++) if (ras_columns[i].write) writes++;
  $display("[tb] %0d scrub passes, %0d write-backs, %0d CE events", passes, writes,
           model.err_count[1]);
  check(model.err_count[1] == corrupted, $sformatf(
        "%0d CE decodes, expected one per bad line (%0d)", model.err_count[1], corrupted));
  check(writes == corrupted, $sformatf(
        "%0d write-backs, expected one per bad line (%0d)", writes, corrupted));
  model.irq_status[`SL_IRQ_SCRUB_PASS] = 1;
  check_ras_registers("two scrub passes", 1);
  for (int i = 0; i < model.ras_log.size(); i++)
    check(model.ras_log[i].requesters == 7'h40 && model.ras_log[i].kind == 1, $sformatf(
          "predicted record %0d is %s", i, model.ras_log[i].describe()));
  pop_log_records("scrub", 8);

  // The device model holds the corrected line everywhere
  for (int i = 0; i < ScrubLines; i++) begin
    bit [33:0] line = scrub_line(i);
    image_t expected = encode_line(model.settled_line(line), model.map.fold(line));
    check(stored_image(line) == expected, $sformatf(
          "scrub index %0d (line 0x%0h) not rewritten with the corrected data", i, line));
  end
  read_back(2, {scrub_line(0), 6'd0}, 64);
endtask

// A reset in the middle of a scrub pass, then accesses in the first cycle after it
task automatic test_scrub_reset();
  int from;
  sl_tb_burst w, r;
  bit [31:0] data;
  bit error;
  use_scrub_map();
  apply_reset();
  boot();
  ras_monitor_start();
  for (int i = 0; i < ScrubLines; i++) begin
    preload_line(scrub_line(i), random_line());
    if (i % 4 == 1) corrupt_store(scrub_line(i), 7, {$urandom, $urandom});
  end

  from = ras_columns.size();
  scrub_start(4);
  wait_reads(from, 1, 200);
  check(reads_since(from) > 0 && ras_columns[from].fold == scrub_fold(0
        ) && ras_columns[from].sc == 0, "first scrub read is not the first line");
  wait_reads(from, 3000 + $urandom_range(40, 0), 8 * ScrubLines);
  check(model.err_count[1] > 0, "no scrub correction before the reset");

  @(posedge clk);
  rst_n <= 0;
  bfm_rst_n <= 0;
  u_ddr0.controller_reset();
  u_ddr1.controller_reset();
  repeat (20) @(posedge clk);
  model.fw_reset();
  model.clear_counters();

  w = new(0, 1, {scrub_line(64), 6'd0}, 1, 5, 1, 8'h31);
  w.fill_random();
  r = new(1, 0, {scrub_line(200), 6'd0}, 1, 5, 1, 8'h32);
  submit(w);
  submit(r);
  bfm_rst_n <= 1;
  @(posedge clk);
  rst_n <= 1;
  u_apb.read(`SL_CSR_RAS_CFG, data, error);
  check(data == `SL_RAS_CFG_RESET && !error, $sformatf(
        "first-cycle RAS_CFG read 0x%08h pslverr %0d", data, error));
  check(w.t_issue == r.t_issue && w.t_issue > 0, "AXI requests not presented together");

  // Registers back at reset, no DRAM command while disabled
  from = ras_columns.size();
  check_ras_registers("after reset", 1);
  csr_read(`SL_CSR_SCRUB_INTERVAL, data);
  check(data == `SL_SCRUB_INTERVAL_RESET, $sformatf("SCRUB_INTERVAL 0x%08h after reset", data));
  csr_read(`SL_CSR_IRQ_STATUS, data);
  check(data == 0, $sformatf("IRQ_STATUS 0x%08h after reset", data));
  repeat (50) @(posedge clk);
  check(ras_columns.size() == from, "DRAM command issued while the controller is disabled");
  check(!w.done && !r.done, "AXI request served while the controller is disabled");

  boot();
  wait_done(w);
  wait_done(r);
  check(w.resp == 0 && r.resp == 0, "first-cycle requests not served OKAY");
  repeat (2000) @(posedge clk);
  check(reads_since(from) == line_columns(from, scrub_line(200), 0) + line_columns(
        from, scrub_line(64), 0), "reads other than the host's after the reset: scrubber still on");

  // A new pass starts at the first line and still finds the bad lines
  from = ras_columns.size();
  csr_write(`SL_CSR_IRQ_STATUS, 32'hFF);
  scrub_start(4);
  wait_reads(from, 1, 200);
  check(reads_since(from) > 0 && ras_columns[from].fold == scrub_fold(0
        ) && ras_columns[from].sc == 0,
        "scrub pass after the reset does not start at the first line");
  csr_poll(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_SCRUB_PASS, 32'h1 << `SL_IRQ_SCRUB_PASS,
           4 * 4 * ScrubLines);
  scrub_stop();
  wait_dram_idle();
  ras_settle();
  model.irq_status[`SL_IRQ_SCRUB_PASS] = 1;
  check(model.err_count[1] > 0, "no scrub correction after the reset");
  check_ras_registers("scrub pass after the reset", 1);
  void'(read_burst(2, {scrub_line(64), 6'd0}, 1));
  read_back(3, {scrub_line(0), 6'd0}, 256);
endtask

// Partial host writes to lines as the scrubber reaches them. Each round is classified from the
// column commands of its line: held and dropped (two RDs, one WR), coalesced into the write-back
// (one RD, one WR, the RD ahead of the write's AW) or behind it (two WRs).
task automatic scrub_race(int first_offset, int last_offset, int rounds, output int dropped,
                          output int coalesced, output int behind, output int host_first);
  int interval = 64;
  int from;
  bit [31:0] data;
  bit [33:0] lines[$];
  sl_tb_burst writes[$];
  int scrub_reads;
  use_scrub_map();
  apply_reset();
  boot();
  ras_monitor_start();
  for (int i = 0; i < ScrubLines; i++) preload_line(scrub_line(i), random_line());
  for (int k = 0; k < rounds; k++) begin
    bit [33:0] line = scrub_line(32 * (k + 1));
    corrupt_store(line, k % 10, {$urandom, $urandom} | 64'h1);
    lines.push_back(line);
  end

  from = ras_columns.size();
  scrub_start(interval);
  for (int k = 0; k < rounds; k++) begin
    int offset = first_offset + k % (last_offset - first_offset + 1);
    bit [33:0] previous = scrub_line(32 * (k + 1) - 1);
    longint previous_rd;
    sl_tb_burst w;
    wait_line_read(from, previous, 4 * interval * 40);
    previous_rd = line_column_time(from, previous, 0, 0);
    check(previous_rd >= 0, $sformatf("round %0d: scrub never read the line before", k));
    while (cycle < previous_rd + interval + offset) @(posedge clk);
    w = new(4, 1, {lines[k], 6'd0} + 8 * (k % 8), 0, 3, 1, k);
    w.fill_random();
    submit(w);
    writes.push_back(w);
  end
  foreach (writes[k]) wait_done(writes[k]);
  scrub_stop();
  wait_dram_idle();
  ras_settle();

  dropped = 0;
  coalesced = 0;
  behind = 0;
  host_first = 0;
  foreach (lines[k]) begin
    int rds = line_columns(from, lines[k], 0);
    int wrs = line_columns(from, lines[k], 1);
    longint first_rd = line_column_time(from, lines[k], 0, 0);
    string outcome;
    if (rds == 2 && wrs == 1 && line_column_time(
            from, lines[k], 0, 1
        ) < line_column_time(
            from, lines[k], 1, 0
        )) begin
      dropped++;
      outcome = "held, write-back dropped";
    end else if (rds == 2 && wrs == 1) begin
      host_first++;
      outcome = "host write first, scrub read after its WR";
    end else if (rds == 1 && wrs == 1 && first_rd < writes[k].t_accept) begin
      coalesced++;
      outcome = "coalesced into the write-back";
    end else if (rds == 1 && wrs == 1) begin
      host_first++;
      outcome = "host write first, no scrub read";
    end else if (rds == 2 && wrs == 2 && line_column_time(
            from, lines[k], 1, 0
        ) < line_column_time(
            from, lines[k], 0, 1
        )) begin
      behind++;
      outcome = "behind the write-back";
    end else begin
      outcome = "not an outcome of the specification";
      fail($sformatf("round %0d line 0x%0h: %0d RDs and %0d WRs", k, lines[k], rds, wrs));
    end
    $display("[tb] round %0d: AW at %0d, RDs at %0d and %0d, WRs at %0d and %0d: %s", k,
             writes[k].t_accept, first_rd, line_column_time(from, lines[k], 0, 1), line_column_time(
             from, lines[k], 1, 0), line_column_time(from, lines[k], 1, 1), outcome);
  end
  model.scrub_wb_drops = dropped;
  $display("[tb] %0d held and dropped, %0d coalesced, %0d behind, %0d host write first", dropped,
           coalesced, behind, host_first);
  check_ras_registers("scrub races");

  // Every line ends with the host bytes over the corrected line
  foreach (lines[k]) begin
    sl_tb_burst r = read_burst(k % 4, {lines[k], 6'd0}, 1);
    wait_done(r);
    check_line_read(r, model.settled_line(lines[k]), 0, "line after the scrub race");
  end
endtask

task automatic test_scrub_write_during_scrub_read();
  int dropped, coalesced, behind, host_first;
  scrub_race(-6, 14, 42, dropped, coalesced, behind, host_first);
  check(dropped > 0, "no host write arrived while a scrub read was in flight");
endtask

task automatic test_scrub_write_after_scrub_decode();
  int dropped, coalesced, behind, host_first;
  scrub_race(8, 40, 33, dropped, coalesced, behind, host_first);
  check(coalesced + behind > 0, "no host write arrived after a scrub decode");
endtask

// A failed device, the scrubber running, and host writes to the lines it is reading
task automatic test_scrub_host_writes();
  int interval = 6;
  int from;
  longint start;
  bit running = 1;
  int near = 0;
  sl_tb_burst host_writes[$];
  use_scrub_map();
  apply_reset();
  boot();
  ras_monitor_start();
  model.scrub_wb_drops_known = 0;
  for (int i = 0; i < ScrubLines; i++) preload_line(scrub_line(i), random_line());
  u_ddr0.kill_device = $urandom_range(9, 0);
  u_ddr0.kill_all_ones = 0;
  u_ddr1.kill_device = $urandom_range(9, 0);
  u_ddr1.kill_all_ones = 1;

  from = ras_columns.size();
  scrub_start(interval);
  start = cycle;
  fork
    for (int q = 0; q < 2; q++)
    fork
      automatic int port = 4 + q;
      while (running) begin
        int index = (cycle - start) / interval + $urandom_range(6, 0) - 2;
        sl_tb_burst b;
        while (port_outstanding(port) >= 4) @(posedge clk);
        if (index < 0) index = 0;
        index = index % ScrubLines;
        case ($urandom_range(
            2, 0
        ))
          0: b = new(port, 1, {scrub_line(index), 6'd0}, 1, 5, 1, $urandom);
          1:
          b = new(port, 1, {scrub_line(index), 6'd0} + 8 * $urandom_range(7, 0), 0, 3, 1, $urandom);
          default: b = new(port, 0, {scrub_line(index), 6'd0}, 1, 5, 1, $urandom);
        endcase
        if (b.write) begin
          b.fill_random($urandom_range(1, 0) ? 100 : 60);
          host_writes.push_back(b);
        end
        submit(b);
        repeat ($urandom_range(20, 0)) @(posedge clk);
      end
    join_none
  join
  repeat (interval * 3000) @(posedge clk);
  running = 0;
  wait_idle();
  scrub_stop();
  wait_dram_idle();
  ras_settle();
  $display("[tb] %0d scrub and host reads, %0d CE events", reads_since(from), model.err_count[1]);
  check(model.err_count[1] > 1000, "too few corrections for a failed device");

  // Host writes accepted within 24 cycles of a read of their line
  foreach (host_writes[i]) begin
    bit [33:0] line = host_writes[i].addr[39:6];
    bit [30:0] fold = model.map.fold(line);
    int sc = line_subchannel(line);
    for (int j = from; j < ras_columns.size(); j++)
    if (!ras_columns[j].write && ras_columns[j].sc == sc && ras_columns[j].fold == fold &&
        ras_columns[j].t > host_writes[i].t_accept - 24 && ras_columns[j].t < host_writes[i].t_accept + 24) begin
      near++;
      break;
    end
  end
  $display("[tb] %0d host writes, %0d of them within 24 cycles of a read of their line",
           host_writes.size(), near);
  check(near > 0, "no host write met a scrub read of its line");
  check_ras_registers("scrub with host writes");

  // Every line read back through the failed device
  fork
    read_back(0, 40'h0_0000, 2048);
    read_back(1, 40'h2_0000, 2048);
    read_back(2, 40'h4_0000, 2048);
    read_back(3, 40'h6_0000, 2048);
  join
  ras_settle();
  check_ras_registers("read back");
  u_ddr0.clear_faults();
  u_ddr1.clear_faults();
endtask

task automatic run_reliability_test(string name, output bit found);
  found = 1;
  // Each test in a fork of its own, so that Verilator makes it a separate coroutine
  case (name)
    "ras_log":
    fork
      test_ras_log();
    join
    "ras_irq":
    fork
      test_ras_irq();
    join
    "ras_stream_retry":
    fork
      test_ras_stream_retry();
    join
    "scrub_kill":
    fork
      test_scrub_kill();
    join
    "scrub_reset":
    fork
      test_scrub_reset();
    join
    "scrub_write_during_scrub_read":
    fork
      test_scrub_write_during_scrub_read();
    join
    "scrub_write_after_scrub_decode":
    fork
      test_scrub_write_after_scrub_decode();
    join
    "scrub_host_writes":
    fork
      test_scrub_host_writes();
    join
    default: found = 0;
  endcase
endtask
