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
longint ras_irq_fall = -1;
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

  // Read data in two halves, in RD order. Data for an RD issued before the last reset, or for
  // none at all, is unexpected to the block.
  if (rddata_valid === 1'b1 && rst_n && (ras_read_fold[sc].size() == 0 ||
                                         ras_read_epoch[sc][0] != ras_epoch))
    model.unexpected_read_data();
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
  if (irq === 1'b0 && ras_irq_last && ras_irq_fall < 0) ras_irq_fall = cycle;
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
  csr_read(`SL_CSR_ERR_CNT_POISON, data);
  check(data == 32'(model.err_count[4]), $sformatf(
        "%s: ERR_CNT_POISON %0d, expected %0d", where, data, model.err_count[4]));
  csr_read(`SL_CSR_SCRUB_WB_DROPS, data);
  if (model.scrub_wb_drops_known)
    check(data == 32'(model.scrub_wb_drops), $sformatf(
          "%s: SCRUB_WB_DROPS %0d, expected %0d", where, data, model.scrub_wb_drops));
  else $display("[tb] %s: SCRUB_WB_DROPS %0d, not predicted", where, data);

  csr_read(`SL_CSR_RD_UNEXP_CNT, data);
  check(data == 32'(model.rd_unexpected), $sformatf(
        "%s: RD_UNEXP_CNT %0d, expected %0d", where, data, model.rd_unexpected));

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
  check(status[`SL_IRQ_POISON] == model.irq_status[`SL_IRQ_POISON], $sformatf(
        "%s: IRQ_STATUS.POISON %0d, expected %0d",
        where,
        status[`SL_IRQ_POISON],
        model.irq_status[`SL_IRQ_POISON]
        ));
  check(status[3:0] == model.irq_status[3:0], $sformatf(
        "%s: IRQ_STATUS 0x%02h, expected CE/UE/MISADDR/LOG_OVF 0x%0h",
        where,
        status,
        model.irq_status[3:0]
        ));
  check(status[`SL_IRQ_RD_UNEXP] == model.irq_status[`SL_IRQ_RD_UNEXP], $sformatf(
        "%s: IRQ_STATUS.RD_UNEXP %0d, expected %0d",
        where,
        status[`SL_IRQ_RD_UNEXP],
        model.irq_status[`SL_IRQ_RD_UNEXP]
        ));
  if (pass_known)
    check(status[`SL_IRQ_SCRUB_PASS] == model.irq_status[`SL_IRQ_SCRUB_PASS], $sformatf(
          "%s: IRQ_STATUS.SCRUB_PASS %0d, expected %0d",
          where,
          status[`SL_IRQ_SCRUB_PASS],
          model.irq_status[`SL_IRQ_SCRUB_PASS]
          ));
  csr_read(`SL_CSR_IRQ_MASK, data);
  check(data[14:0] == model.irq_mask, $sformatf(
        "%s: IRQ_MASK 0x%04h, expected 0x%04h", where, data, model.irq_mask));
  check(irq === |(status[14:0] & model.irq_mask), $sformatf(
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

  // Scrub reads misaddressed on subchannel 0: events of requester 6, never retried or written
  begin
    int from = ras_columns.size();
    int previous = model.err_count[3];
    int reads_sc0 = 0;
    u_ddr0.misroute_mask = 18'h1;
    scrub_start(4);
    wait_reads(from, 64, 4000);
    scrub_stop();
    wait_dram_idle();
    ras_settle();
    u_ddr0.misroute_mask = 0;
    for (int i = from; i < ras_columns.size(); i++)
    if (!ras_columns[i].write && ras_columns[i].sc == 0) reads_sc0++;
    check(reads_sc0 >= 32 && model.err_count[3] == previous + reads_sc0 && writes_since(from) == 0,
          $sformatf(
          "%0d scrub reads on subchannel 0, %0d MISADDR events and %0d writes",
          reads_sc0,
          model.err_count[3] - previous,
          writes_since(
              from
          )
          ));
    check(every_line_read_once(from, reads_since(from)), "a scrub read repeated");
    check_ras_registers("misaddressed scrub reads");
    pop_log_records("misaddressed scrub reads", 8);
  end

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
  // irq is registered: it follows a mask or status write two cycles after the access cycle
  ras_irq_rise = -1;
  ras_apb_write_cycle.delete();
  csr_write(`SL_CSR_IRQ_MASK, 32'h1 << `SL_IRQ_CE);
  repeat (3) @(posedge clk);
  check(irq === 1'b1 && ras_irq_rise == ras_apb_write_cycle[`SL_CSR_IRQ_MASK] + 2, $sformatf(
        "irq rose in cycle %0d after the IRQ_MASK write in cycle %0d, expected two cycles later",
        ras_irq_rise,
        ras_apb_write_cycle[`SL_CSR_IRQ_MASK]
        ));
  csr_write(`SL_CSR_IRQ_STATUS, ~(32'h1 << `SL_IRQ_CE));
  repeat (3) @(posedge clk);
  check_ras_registers("W1C of the other bits");
  ras_irq_fall = -1;
  csr_write(`SL_CSR_IRQ_MASK, 32'h0);
  repeat (3) @(posedge clk);
  check(irq === 1'b0 && ras_irq_fall == ras_apb_write_cycle[`SL_CSR_IRQ_MASK] + 2, $sformatf(
        "irq fell in cycle %0d after the IRQ_MASK clear in cycle %0d, expected two cycles later",
        ras_irq_fall,
        ras_apb_write_cycle[`SL_CSR_IRQ_MASK]
        ));
  csr_write(`SL_CSR_IRQ_MASK, 32'h1 << `SL_IRQ_CE);
  repeat (3) @(posedge clk);
  ras_irq_fall = -1;
  csr_write(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_CE);
  repeat (3) @(posedge clk);
  check_ras_registers("CE cleared");
  check(irq === 1'b0 && ras_irq_fall == ras_apb_write_cycle[`SL_CSR_IRQ_STATUS] + 2, $sformatf(
        "irq fell in cycle %0d after the CE clear in cycle %0d, expected two cycles later",
        ras_irq_fall,
        ras_apb_write_cycle[`SL_CSR_IRQ_STATUS]
        ));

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

// One CE read of a line, with an APB write started a set number of cycles after its RD. Gives
// the write's access cycle and the cycle two before irq rose (-1 if it did not).
task automatic timed_write_after_read(bit [39:0] x, int port, int delay, bit [15:0] addr,
                                      bit [31:0] value, output longint rd_cycle,
                                      output longint access, output longint event_cycle);
  int from = ras_columns.size();
  bit error;
  sl_tb_burst r;
  ras_irq_rise = -1;
  ras_apb_write_cycle.delete();
  r = read_burst(port, x, 1);
  wait_line_read(from, x[39:6], 2000);
  rd_cycle = line_column_time(from, x[39:6], 0, 0);
  while (cycle < rd_cycle + delay) @(posedge clk);
  u_apb.write(addr, value, error);
  wait_done(r);
  ras_settle();
  access = ras_apb_write_cycle.exists(addr) ? ras_apb_write_cycle[addr] : -1;
  event_cycle = ras_irq_rise >= 0 ? ras_irq_rise - 2 : -1;
endtask

// An OVF clear and an ERRLOG_POP swept across the arrival of a record at the full log. The
// arrival cycle is not visible, but both same-cycle rules put the last action cycle that keeps OVF
// set and the last one that keeps the record at that same cycle. Both actions take place in the
// cycle after the write's access cycle.
task automatic test_ras_log_race();
  bit [39:0] x;
  bit [31:0] data;
  longint rd_cycle, access, event_cycle;
  int irq_offset = -1;
  int access_offset = 2;
  int last_set = -100;
  int first_clear = 100;
  int last_kept = -100;
  int first_dropped = 100;
  bit ordered = 1;
  apply_reset();
  boot();
  ras_monitor_start();
  x = address_at(0, 1, 6, 2, 120, 33);
  void'(write_burst(0, x, 1));
  wait_dram_idle();
  corrupt_reads(x, 3, 64'h5A5A_1234_8765_0F0F);
  csr_write(`SL_CSR_IRQ_MASK, 32'h1 << `SL_IRQ_LOG_OVF);
  for (int i = 0; i < 8; i++) begin
    sl_tb_burst r = read_burst(1, x, 1);
    wait_done(r);
  end
  ras_settle();
  check_ras_registers("full log");

  // Where the drop lies, from LOG_OVF raising irq, with a write that changes nothing
  timed_write_after_read(x, 1, 60, `SL_CSR_IRQ_MASK, 32'h1 << `SL_IRQ_LOG_OVF, rd_cycle, access,
                         event_cycle);
  check(event_cycle >= 0, "no LOG_OVF interrupt from a record that met the full log");
  if (event_cycle >= 0) irq_offset = event_cycle - rd_cycle;
  access_offset = access - (rd_cycle + 60);
  check_ras_registers("drop");

  // OVF cleared around the drop
  for (int trial = 0; trial < 12 && irq_offset >= 0; trial++) begin
    int delay = irq_offset - access_offset + trial - 9;
    int action;
    if (delay < 3) delay = 3;
    csr_write(`SL_CSR_ERRLOG_STATUS, 32'h1 << `SL_ERRLOG_STATUS_OVF);
    repeat (4) @(posedge clk);
    timed_write_after_read(x, 1, delay, `SL_CSR_ERRLOG_STATUS, 32'h1 << `SL_ERRLOG_STATUS_OVF,
                           rd_cycle, access, event_cycle);
    action = access + 1 - rd_cycle;
    csr_read(`SL_CSR_ERRLOG_STATUS, data);
    $display("[tb] OVF clear %0d cycles after the RD: ERRLOG_STATUS 0x%03h", action, data);
    check(data[`SL_ERRLOG_STATUS_COUNT] == 8, $sformatf(
          "OVF trial %0d: count %0d", trial, data[`SL_ERRLOG_STATUS_COUNT]));
    if (data[`SL_ERRLOG_STATUS_OVF]) begin
      if (action > first_clear) ordered = 0;
      if (action > last_set) last_set = action;
    end else begin
      if (action <= last_set) ordered = 0;
      if (action < first_clear) first_clear = action;
    end
  end
  check(ordered && last_set > -100 && first_clear == last_set + 1, $sformatf(
        "OVF after a clear acting up to %0d cycles after the RD, cleared from %0d: not one step",
        last_set,
        first_clear
        ));

  // A pop around the arrival of the record
  for (int trial = 0; trial < 12 && irq_offset >= 0; trial++) begin
    int delay = irq_offset - access_offset + trial - 9;
    int action;
    bit kept;
    if (delay < 3) delay = 3;
    csr_write(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_LOG_OVF);
    csr_write(`SL_CSR_ERRLOG_STATUS, 32'h1 << `SL_ERRLOG_STATUS_OVF);
    csr_read(`SL_CSR_ERRLOG_STATUS, data);
    if (data[`SL_ERRLOG_STATUS_COUNT] < 8) begin
      sl_tb_burst r = read_burst(1, x, 1);
      wait_done(r);
      ras_settle();
    end
    repeat (4) @(posedge clk);
    timed_write_after_read(x, 1, delay, `SL_CSR_ERRLOG_POP, 32'h1, rd_cycle, access, event_cycle);
    action = access + 1 - rd_cycle;
    csr_read(`SL_CSR_ERRLOG_STATUS, data);
    $display("[tb] pop %0d cycles after the RD: ERRLOG_STATUS 0x%03h, LOG_OVF %0s", action, data,
             event_cycle >= 0 ? "raised" : "not raised");
    kept = (data[`SL_ERRLOG_STATUS_COUNT] == 8);
    check(
        kept ? !data[`SL_ERRLOG_STATUS_OVF] && event_cycle < 0 :
          data[`SL_ERRLOG_STATUS_COUNT] == 7 && data[`SL_ERRLOG_STATUS_OVF] && event_cycle >= 0,
        $sformatf(
        "pop trial %0d: ERRLOG_STATUS 0x%08h with LOG_OVF %0s",
        trial,
        data,
        event_cycle >= 0 ? "raised" : "not raised"
        ));
    if (kept) begin
      if (action > first_dropped) ordered = 0;
      if (action > last_kept) last_kept = action;
    end else begin
      if (action <= last_kept) ordered = 0;
      if (action < first_dropped) first_dropped = action;
    end
  end
  check(ordered && last_kept > -100 && first_dropped == last_kept + 1, $sformatf(
        "record kept for pops acting up to %0d cycles after the RD, dropped from %0d: not one step",
        last_kept,
        first_dropped
        ));
  $display("[tb] OVF kept by clears up to %0d cycles after the RD, record kept by pops up to %0d",
           last_set, last_kept);
  check(last_set == last_kept, $sformatf(
        "the same-cycle rules disagree: OVF stays set up to %0d, a pop keeps the record up to %0d",
        last_set,
        last_kept
        ));

  // Empty the log and compare everything else with the model
  csr_write(`SL_CSR_ERRLOG_STATUS, 32'h1 << `SL_ERRLOG_STATUS_OVF);
  for (int i = 0; i < 9; i++) csr_write(`SL_CSR_ERRLOG_POP, 32'h1);
  csr_write(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_LOG_OVF);
  ras_settle();
  model.ras_log.delete();
  model.ras_log_ovf = 0;
  model.irq_status[`SL_IRQ_LOG_OVF] = 0;
  check_ras_registers("after the sweeps");
  u_ddr0.clear_faults();
  u_ddr1.clear_faults();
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
      $display("[tb] burst with a bad line: %s, AR at %0d, latency %0d", b.describe(), b.t_accept,
               b.latency);
    end else begin
      if (b.latency > worst_other) worst_other = b.latency;
      if (b.latency > 192)
        $display(
            "[tb] slow burst: %s, AR at %0d, latency %0d", b.describe(), b.t_accept, b.latency
        );
    end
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

// A killed device under scrub passes with no host traffic: first with the write-back off, then
// on, when every line must be rewritten corrected. A few lines also have a second bad device.
function automatic bit every_line_read_once(int from, int count);
  bit seen  [bit [31:0]];
  int n = 0;
  for (int i = from; i < ras_columns.size() && n < count; i++) begin
    if (ras_columns[i].write) continue;
    n++;
    if (seen.exists({ras_columns[i].sc[0], ras_columns[i].fold})) return 0;
    seen[{ras_columns[i].sc[0], ras_columns[i].fold}] = 1;
  end
  for (int i = 0; i < count; i++) if (!seen.exists({i[0], scrub_fold(i)})) return 0;
  return 1;
endfunction

function automatic int writes_since(int from);
  int n = 0;
  for (int i = from; i < ras_columns.size(); i++) if (ras_columns[i].write) n++;
  return n;
endfunction

task automatic test_scrub_kill();
  int device[2];
  int bad_kind[ScrubLines];
  int corrected = 0;
  int uncorrectable = 0;
  int from;
  int reads;
  int expected[3];
  bit [31:0] data;
  int double_fault[4] = '{100, 1001, 4000, 7777};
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
    if (i inside {double_fault}) begin
      corrupt_store(line, (device[i%2] + 5) % 10, 64'hF0F0_F0F0_F0F0_F0F0);
      model.line_fault[line] = FAULT_SLVERR;
    end
    outcome = decode_line(stored_image(line), model.map.fold(line));
    bad_kind[i] = log_type(outcome.result);
    if (outcome.result == DEC_CE) corrected++;
    else if (outcome.result != DEC_OK) uncorrectable++;
  end
  $display("[tb] %0d of %0d lines correctable, %0d uncorrectable", corrected, ScrubLines,
           uncorrectable);
  check(uncorrectable == 4, $sformatf("%0d uncorrectable lines, expected 4", uncorrectable));

  // One pass with the write-back off: events only, nothing written
  from = ras_columns.size();
  csr_write(`SL_CSR_SCRUB_INTERVAL, 4);
  csr_write(`SL_CSR_RAS_CFG, 32'h1 << `SL_RAS_CFG_RETRY_EN | 32'h1 << `SL_RAS_CFG_SCRUB_EN);
  csr_poll(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_SCRUB_PASS, 32'h1 << `SL_IRQ_SCRUB_PASS,
           4 * 4 * ScrubLines);
  csr_write(`SL_CSR_RAS_CFG, 32'h1 << `SL_RAS_CFG_RETRY_EN);
  ras_settle(200);
  reads = reads_since(from);
  repeat (300) @(posedge clk);
  check(reads_since(from) == reads, "scrub reads after SCRUB_EN was cleared");
  check(reads >= ScrubLines && every_line_read_once(from, ScrubLines), $sformatf(
        "%0d reads in the pass with the write-back off, not every line once", reads));
  check(writes_since(from) == 0, $sformatf("%0d writes with SCRUB_WB_EN 0", writes_since(from)));
  for (int i = from; i < ras_columns.size(); i++)
    if (ras_columns[i].write)
      $display(
          "[tb] WR of fold 0x%08h on subchannel %0d at cycle %0d with SCRUB_WB_EN 0",
          ras_columns[i].fold,
          ras_columns[i].sc,
          ras_columns[i].t
      );

  // Reads past the end of the pass are the first lines of the next one
  foreach (expected[k]) expected[k] = 0;
  for (int i = 0; i < reads; i++)
    if (bad_kind[i%ScrubLines] > 0) expected[bad_kind[i%ScrubLines]-1]++;
  check(
      model.err_count[1] == expected[0] && model.err_count[2] == expected[1] &&
          model.err_count[3] == expected[2],
      $sformatf(
      "%0d CE, %0d UE and %0d MISADDR decodes in %0d reads, expected %0d, %0d and %0d",
      model.err_count[1],
      model.err_count[2],
      model.err_count[3],
      reads,
      expected[0],
      expected[1],
      expected[2]
      ));
  model.irq_status[`SL_IRQ_SCRUB_PASS] = 1;
  check_ras_registers("pass with the write-back off", 1);
  csr_write(`SL_CSR_IRQ_STATUS, 32'hFF);
  model.irq_status[`SL_IRQ_SCRUB_PASS] = 0;
  check_ras_registers("interrupts cleared", 1);

  // Write-back on, a new pass from the first line
  from = ras_columns.size();
  scrub_start(8);
  wait_reads(from, 1, 200);
  check(reads_since(from) > 0 && ras_columns[from].fold == scrub_fold(0
        ) && ras_columns[from].sc == 0, "scrub restart does not begin at the first line");
  wait_reads(from, ScrubLines - 16, 12 * 8 * ScrubLines);
  csr_read(`SL_CSR_IRQ_STATUS, data);
  check(!data[`SL_IRQ_SCRUB_PASS], "SCRUB_PASS set before the last line of the pass");
  csr_poll(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_SCRUB_PASS, 32'h1 << `SL_IRQ_SCRUB_PASS, 4000);
  repeat (3) @(posedge clk);
  check(irq === 1'b1, "irq low with SCRUB_PASS pending and unmasked");
  csr_write(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_SCRUB_PASS);
  check(every_line_read_once(from, ScrubLines), "not every line read once in the pass");

  // The second pass finds only the uncorrectable lines and writes nothing back
  csr_poll(`SL_CSR_IRQ_STATUS, 32'h1 << `SL_IRQ_SCRUB_PASS, 32'h1 << `SL_IRQ_SCRUB_PASS,
           4 * 8 * ScrubLines);
  scrub_stop();
  wait_dram_idle();
  ras_settle(200);
  $display("[tb] %0d reads and %0d write-backs with the write-back on, %0d CE and %0d UE events",
           reads_since(from), writes_since(from), model.err_count[1], model.err_count[2]);
  check(writes_since(from) == corrected, $sformatf(
        "%0d write-backs, expected one per correctable line (%0d)", writes_since(from), corrected));
  check(model.err_count[1] == expected[0] + corrected, $sformatf(
        "%0d CE decodes, expected %0d", model.err_count[1], expected[0] + corrected));
  for (int i = 0; i < model.ras_log.size(); i++)
    check(model.ras_log[i].requesters == 7'h40 && model.ras_log[i].retry == 0, $sformatf(
          "predicted record %0d is %s", i, model.ras_log[i].describe()));
  foreach (double_fault[k])
    check(line_columns(0, scrub_line(double_fault[k]), 0) == reads_since(0) / ScrubLines, $sformatf(
          "uncorrectable scrub line %0d read %0d times",
          double_fault[k],
          line_columns(
              0, scrub_line(double_fault[k]), 0
          )
          ));
  model.irq_status[`SL_IRQ_SCRUB_PASS] = 1;
  check_ras_registers("two scrub passes", 1);
  pop_log_records("scrub", 8);

  // The device model holds the corrected line wherever the code could correct it
  for (int i = 0; i < ScrubLines; i++) begin
    bit [33:0] line = scrub_line(i);
    image_t expected_image = encode_line(model.settled_line(line), model.map.fold(line));
    if (i inside {double_fault})
      check(stored_image(line) != expected_image, $sformatf(
            "uncorrectable scrub index %0d was written", i));
    else
      check(stored_image(line) == expected_image, $sformatf(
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

// The stop flag of the host writers is a module variable. Verilator gives a process forked with
// join_none its own copy of the task's automatic variables, so a local flag never stopped them
// there and they kept reading while the registers were compared.
bit scrub_host_running = 0;

// A failed device, the scrubber running, and host writes to the lines it is reading
task automatic test_scrub_host_writes();
  int interval = 6;
  int from;
  longint start;
  int submitted;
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
  scrub_host_running = 1;
  fork
    for (int q = 0; q < 2; q++)
    fork
      automatic int port = 4 + q;
      while (scrub_host_running) begin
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
  scrub_host_running = 0;
  wait_idle();
  submitted = host_writes.size();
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
  check(host_writes.size() == submitted, $sformatf(
        "%0d host writes submitted after the writers were stopped", host_writes.size() - submitted
        ));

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

// ---------------------------------------------------------------------------
// Scrub write-backs against a full write queue

// Host lines of the margin test, on rows 1 to 63 so that they never meet a scrub line of row 0
function automatic bit [39:0] margin_host_line();
  return address_at(
      $urandom_range(
          1, 0
      ),
      $urandom_range(
          1, 0
      ),
      $urandom_range(
          7, 0
      ),
      $urandom_range(
          3, 0
      ),
      $urandom_range(
          63, 1
      ),
      $urandom_range(
          127, 0)
  );
endfunction

function automatic bit scrub_fold_row0(bit [30:0] fold);
  return fold[30] == 0 && fold[24:7] == 0;
endfunction

// A killed device on each subchannel, so every scrub read corrects, and four writer ports that
// keep both write queues at their limit, while two reader ports keep reads pending so that a
// drain starts only at WR_HIGH 32 and ends at WR_LOW 28. The scrubber offers a read every second
// cycle. The scrubber walks row 0 of rank 0, which
// no host request touches, so every WR to a line there is a write-back and every write-back is
// dropped only for want of free entries or behind another waiting write-back. Each line of the
// walk is read once, and must end either written back once with its data or counted in
// SCRUB_WB_DROPS.
// Stop flag of the host traffic below, a module variable for the same reason as in
// test_scrub_host_writes
bit wb_queue_full_running = 0;

task automatic test_scrub_wb_queue_full();
  int scrub_target = 4000;
  int from;
  sl_tb_burst host_writes[$];
  int scrub_reads = 0;
  int written_back = 0;
  int not_written = 0;
  int scrub_ce = 0;
  int index_of[bit [31:0]];
  int reads_of[ScrubLines];
  int writes_of[ScrubLines];
  longint read_at[ScrubLines];
  longint full_before[string];
  longint tight_before[string];
  bit [31:0] sched_cfg0 = `SL_SCHED_CFG0_RESET;
  bit [31:0] drops;

  apply_reset();
  boot(0);
  sched_cfg0[`SL_SCHED_WR_HIGH] = `SL_WQ_DEPTH;
  sched_cfg0[`SL_SCHED_WR_LOW]  = `SL_WQ_DEPTH - 4;
  csr_write(`SL_CSR_SCHED_CFG0, sched_cfg0);
  csr_write(`SL_CSR_SCHED_CFG2, 32'hFFF);
  // The reader ports keep no write entries, which would otherwise stay free
  for (int p = 0; p < 2; p++) begin
    bit [31:0] port_cfg = `SL_QOS_PORT_RESET;
    port_cfg[`SL_QOS_PORT_WQ_GUAR] = 0;
    csr_write(`SL_CSR_QOS_PORT0 + 4 * p, port_cfg);
  end
  csr_write(`SL_CSR_QOS_COMMIT, 32'h1);
  csr_write(`SL_CSR_CTRL, 32'h1);
  csr_poll(`SL_CSR_STATUS, 32'h1 << `SL_STATUS_QOS_PENDING, 32'h0);
  ras_monitor_start();
  for (int i = 0; i < ScrubLines; i++) begin
    preload_line(scrub_line(i), random_line());
    index_of[{i[0], scrub_fold(i)}] = i;
  end
  u_ddr0.kill_device   = $urandom_range(9, 0);
  u_ddr0.kill_all_ones = 0;
  u_ddr1.kill_device   = $urandom_range(9, 0);
  u_ddr1.kill_all_ones = 1;
  foreach (sl_tb_wq_pkg::full_cycles[path]) begin
    full_before[path]  = sl_tb_wq_pkg::full_cycles[path];
    tight_before[path] = sl_tb_wq_pkg::tight_cycles[path];
  end

  // Writers first, so the queues are full when the scrubber starts
  from = ras_columns.size();
  wb_queue_full_running = 1;
  fork
    for (int q = 0; q < 6; q++)
    fork
      automatic int port = q;
      while (wb_queue_full_running) begin
        if (port_outstanding(port) >= (port < 2 ? 8 : 16)) begin
          @(posedge clk);
          continue;
        end
        if (port < 2) void'(read_burst(port, margin_host_line(), 1));
        else host_writes.push_back(write_burst(port, margin_host_line(), 1));
      end
    join_none
  join
  repeat (400) @(posedge clk);
  scrub_start(2);
  while (scrub_reads < scrub_target && cycle < 400 * scrub_target) begin
    repeat (100) @(posedge clk);
    scrub_reads = 0;
    for (int i = from; i < ras_columns.size(); i++)
    if (!ras_columns[i].write && scrub_fold_row0(ras_columns[i].fold)) scrub_reads++;
  end
  scrub_stop();
  wb_queue_full_running = 0;
  wait_idle();
  wait_dram_idle();
  ras_settle(200);

  // Every scrubbed line once, then written back once after its read or counted as dropped
  foreach (reads_of[i]) begin
    reads_of[i]  = 0;
    writes_of[i] = 0;
    read_at[i]   = -1;
  end
  for (int i = from; i < ras_columns.size(); i++) begin
    bit [31:0] key = {ras_columns[i].sc[0], ras_columns[i].fold};
    int index;
    if (!scrub_fold_row0(ras_columns[i].fold)) continue;
    if (!index_of.exists(key)) begin
      fail($sformatf(
           "%s of fold 0x%08h on subchannel %0d outside the scrubbed lines",
           ras_columns[i].write ? "WR" : "RD",
           ras_columns[i].fold,
           ras_columns[i].sc
           ));
      continue;
    end
    index = index_of[key];
    if (ras_columns[i].write) begin
      writes_of[index]++;
      check(read_at[index] >= 0 && ras_columns[i].t > read_at[index], $sformatf(
            "write-back of scrub index %0d at cycle %0d before its read", index, ras_columns[i].t));
    end else begin
      reads_of[index]++;
      read_at[index] = ras_columns[i].t;
    end
  end
  scrub_reads = 0;
  foreach (reads_of[i]) begin
    check(reads_of[i] <= 1, $sformatf("scrub index %0d read %0d times", i, reads_of[i]));
    check(writes_of[i] <= reads_of[i], $sformatf(
          "scrub index %0d written %0d times after %0d reads", i, writes_of[i], reads_of[i]));
    scrub_reads += reads_of[i];
    written_back += writes_of[i];
    if (reads_of[i] > writes_of[i]) not_written++;
  end
  foreach (model.ras_events[k])
    if (model.ras_events[k].kind == 1 && scrub_fold_row0(model.ras_events[k].fold)) scrub_ce++;
  check(scrub_ce == scrub_reads, $sformatf(
        "%0d CE events on scrubbed lines for %0d scrub reads through a killed device",
        scrub_ce,
        scrub_reads
        ));

  csr_read(`SL_CSR_SCRUB_WB_DROPS, drops);
  $display("[tb] %0d scrub reads, all CE: %0d written back, %0d not written, SCRUB_WB_DROPS %0d",
           scrub_reads, written_back, not_written, drops);
  foreach (sl_tb_wq_pkg::full_cycles[path])
    $display(
        "[tb] %s: peak %0d of %0d entries, %0d cycles full, %0d cycles with fewer than 3 free",
        path,
        sl_tb_wq_pkg::peak[path],
        `SL_WQ_DEPTH,
        sl_tb_wq_pkg::full_cycles[path] - full_before[path],
        sl_tb_wq_pkg::tight_cycles[path] - tight_before[path]
    );
  check(sl_tb_wq_pkg::full_cycles.size() == 2, $sformatf(
        "%0d write-queue watchers, expected 2", sl_tb_wq_pkg::full_cycles.size()));
  foreach (sl_tb_wq_pkg::full_cycles[path])
    check(sl_tb_wq_pkg::full_cycles[path] > full_before[path], {path, ": write queue never full"});
  check(scrub_reads >= scrub_target, $sformatf(
        "%0d scrub reads, expected %0d", scrub_reads, scrub_target));
  check(written_back > 0 && not_written > 0, "write-backs not both inserted and dropped");
  model.scrub_wb_drops = not_written;
  model.scrub_wb_drops_known = 1;
  check_ras_registers("write queue held full");

  // Every scrubbed line and every host line read back through the killed devices
  for (int i = 0; i < ScrubLines; i++) begin
    if (reads_of[i] == 0) continue;
    while (port_outstanding(i % 4) >= 8) @(posedge clk);
    void'(read_burst(i % 4, {scrub_line(i), 6'd0}, 1));
  end
  foreach (host_writes[k]) begin
    while (port_outstanding(4 + k % 2) >= 8) @(posedge clk);
    void'(read_burst(4 + k % 2, host_writes[k].addr, 1));
  end
  wait_idle();
  ras_settle();
  check_ras_registers("read back");
  u_ddr0.clear_faults();
  u_ddr1.clear_faults();
endtask

// ---------------------------------------------------------------------------
// Retry waiting for a forced refresh of its bank

// Single-line reads of subchannel 0 on rank 1 and on bank addresses 0, 2 and 3 of rank 0
task automatic other_bank_reader(int port);
  int choices[3] = '{0, 2, 3};
  while (maint_traffic) begin
    int rank = $urandom_range(1, 0);
    int ba = rank ? $urandom_range(3, 0) : choices[$urandom_range(2, 0)];
    while (maint_traffic && port_outstanding(port) >= 8) @(posedge clk);
    if (!maint_traffic) break;
    void'(read_burst(
        port,
        address_at(
            0, rank, $urandom_range(7, 0), ba, $urandom_range(520, 500), $urandom_range(127, 0)
        ),
        1
    ));
    @(posedge clk);
  end
endtask

typedef struct {
  bit [30:0]  fold;
  int from;
  sl_tb_burst r;
  sl_tb_burst w;
} retry_round_t;

// Streaming row hits on a bank of bank address 1 hold back the postponable REFsb of that bank
// address, so that it is forced at the debit cap of 2 in most intervals. Fresh lines of other banks
// of bank address 1 are read with two devices corrupted for their first RD, so each is retried,
// and a write to the line from another port follows each read. Best-effort reads keep the banks
// of bank addresses 0, 2 and 3 busy. Where the REFsb of bank address 1 falls between the two RDs
// of a line, the retry waits for it, and reads to the other banks must go on meanwhile. Every
// eighth line is followed by a write to it.
task automatic test_retry_hold_refresh();
  int lines_count = 800;
  int held = 0;
  int compared = 0;
  int writes_pending = 0;
  int worst = 0;
  retry_round_t rounds[$];
  void'($value$plusargs("LINES=%d", lines_count));
  ref_cfg = ref_cfg_value(1, 2, 0);
  rh_cfg0 = 0;
  apply_reset();
  boot();
  ras_monitor_start();
  ras_trace_on = 0;
  u_ddr0.trace_on = 1;
  maint_traffic = 1;
  fork
    row_hit_reader(0, 0, 0, 0, 1, 321, 4, 1);
    row_hit_reader(1, 0, 0, 0, 1, 321, 4, 1);
    other_bank_reader(5);
  join_none

  for (int i = 0; i < lines_count; i++) begin
    retry_round_t round;
    bit [39:0] x = address_at(0, 0, 1 + i % 7, 1, 700 + i, i % 128);
    round.fold = fold_of(x);
    round.from = u_ddr0.trace.size();
    corrupt_first_read(round.fold);
    round.r = read_burst(4, x, 1);
    round.w = null;
    rounds.push_back(round);

    // The write is sent once the read's first RD is on the DFI, so that it is admitted after
    // the read, which the ports alone do not order
    if (i % 8 == 1) begin
      writes_pending++;
      fork
        automatic int index = rounds.size() - 1;
        begin
          wait_columns(rounds[index].from, `SL_CMD_RD, rounds[index].fold, 1, 200000);
          rounds[index].w = write_burst(2, rounds[index].r.addr, 1);
          writes_pending--;
        end
      join_none
    end
    repeat ($urandom_range(30, 10)) @(posedge clk);
  end
  while (writes_pending > 0) @(posedge clk);
  wait_idle(6'b010100);
  maint_traffic = 0;
  disable fork;
  repeat (2) @(posedge clk);
  wait_dram_idle();
  u_ddr0.trace_on = 0;

  foreach (rounds[k]) begin
    int rd1 = column_time(rounds[k].from, `SL_CMD_RD, rounds[k].fold, 0);
    int rd2 = column_time(rounds[k].from, `SL_CMD_RD, rounds[k].fold, 1);
    int wr = rounds[k].w != null ? column_time(rounds[k].from, `SL_CMD_WR, rounds[k].fold, 0) : -1;
    int ref_t = -1;
    int others = 0;
    bit other_refresh = 0;
    bit write_queued = 0;
    check(rd1 >= 0 && rd2 > rd1, $sformatf(
          "line %0d: RDs at %0d and %0d, expected a first RD and its retry", k, rd1, rd2));
    if (rounds[k].w != null)
      check(wr > rd2, $sformatf(
            "line %0d: the write's WR at %0d is not after the retry RD at %0d", k, wr, rd2));
    check_line_read(rounds[k].r, '0, 0, $sformatf("retried read of line %0d", k));
    if (rd1 < 0 || rd2 <= rd1) continue;
    for (int i = rounds[k].from; i < u_ddr0.trace.size() && u_ddr0.trace[i].t < rd2; i++)
    if (u_ddr0.trace[i].t > rd1 && u_ddr0.trace[i].cmd == `SL_CMD_REF && u_ddr0.trace[i].cs[0] &&
        u_ddr0.trace[i].bank % 4 == 1)
      ref_t = u_ddr0.trace[i].t;
    if (ref_t < 0) continue;
    held++;
    for (int i = 0; i < u_ddr0.trace.size() && u_ddr0.trace[i].t < rd2; i++) begin
      if (u_ddr0.trace[i].t <= ref_t - u_ddr0.t_rfcsb) continue;
      if (u_ddr0.trace[i].t > ref_t && u_ddr0.trace[i].cmd == `SL_CMD_RD &&
          !(u_ddr0.trace[i].cs[0] && u_ddr0.trace[i].bank % 4 == 1))
        others++;
      if (u_ddr0.trace[i].cmd == `SL_CMD_REF && u_ddr0.trace[i].cs[1]) other_refresh = 1;
    end
    $display(
        "[tb] line %0d: RD at %0d, REFsb of its banks at %0d, retry RD at %0d, %0d other RDs between%s",
        k, rd1, ref_t, rd2, others, other_refresh ? ", a REFsb of rank 1 beside it" : "");
    if (rd2 - ref_t > worst) worst = rd2 - ref_t;

    // Without other RDs there must be a reason: a REFsb of rank 1 beside it, or a queued write
    // that can start a drain in which reads wait by the drain rule
    foreach (rounds[j])
    if (rounds[j].w != null && rounds[j].w.t_accept >= 0 && rounds[j].w.t_accept < rd2 &&
        column_time(
            rounds[j].from, `SL_CMD_WR, rounds[j].fold, 0
        ) > ref_t)
      write_queued = 1;
    if (others > 0) compared++;
    else
      check(other_refresh || write_queued, $sformatf(
            "line %0d: no RD to another bank between the REFsb at %0d and the retry RD at %0d",
            k,
            ref_t,
            rd2
            ));
  end
  $display(
      "[tb] %0d of %0d retries waited for a REFsb of their banks, the longest %0d cycles from the REFsb to the retry RD (tRFCsb + tRCD is %0d), %0d with other RDs between",
      held, rounds.size(), worst, u_ddr0.t_rfcsb + u_ddr0.t_rcd, compared);
  check(compared > 0, "no held retry saw other RDs issue while it waited");
  ras_settle();
  check_ras_registers("retry hold");
  report_maintenance();
  check_port_counters();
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
    "ras_log_race":
    fork
      test_ras_log_race();
    join
    "ras_stream_retry":
    fork
      test_ras_stream_retry();
    join
    "retry_hold_refresh":
    fork
      test_retry_hold_refresh();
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
    "scrub_wb_queue_full":
    fork
      test_scrub_wb_queue_full();
    join
    default: found = 0;
  endcase
endtask
