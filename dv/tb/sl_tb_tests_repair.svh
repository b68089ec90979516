// Repair and sparing tests: PPR, bank sparing, the copy window and their refusals

// ---------------------------------------------------------------------------
// Device model self-check

// Commands handed straight to the device model of subchannel 1 while the controller is held in
// reset, so that each PPR check of the model is seen to fire on the case it is meant to catch
typedef struct {
  int cmd;
  int cs;
  int bg;
  int ba;
  int addr;
  bit ab;
  int payload;
  int t;
} model_command_t;

function automatic void model_ppr_table();
  u_ddr1.ppr_table_step(0, `SL_CMD_MRW, 16'h1234, 10);
  u_ddr1.ppr_table_step(1, `SL_CMD_ACT, 0, 100);
  u_ddr1.ppr_table_step(2, `SL_CMD_PRE, 0, 20);
  u_ddr1.ppr_table_step(3, `SL_CMD_MRW, 16'h5678, 30);
  u_ddr1.ppr_table_steps(4);
endfunction

// Runs one command list on a fresh model and returns the failures it counted
function automatic int model_run(model_command_t commands[$], bit window_check = 0,
                                 bit expect_row = 1);
  int errors_at_start;
  u_ddr1.reset_state();
  u_ddr1.clear_faults();
  u_ddr1.ppr_log.delete();
  u_ddr1.ppr_expected.delete();
  u_ddr1.ppr_rank = -1;
  u_ddr1.ppr_quiet_until = 0;
  u_ddr1.frame_edges.delete();
  u_ddr1.frame_lengths.delete();
  u_ddr1.ctrl_enable = 1;
  u_ddr1.ppr_window_check = window_check;
  model_ppr_table();
  if (expect_row) u_ddr1.ppr_expect(0, 2, 1, 16'h55);
  u_ddr1.silent   = 1;
  errors_at_start = u_ddr1.errors;
  foreach (commands[i]) begin
    model_command_t c = commands[i];
    if (c.cmd inside {`SL_CMD_RD, `SL_CMD_WR})
      u_ddr1.column_command(c.cmd, c.cs, c.bg, c.ba, c.addr, c.ab, c.payload, c.t);
    else u_ddr1.row_command(c.cmd, c.cs, c.bg, c.ba, c.addr, c.ab, c.payload, c.t);
  end
  u_ddr1.silent = 0;
  u_ddr1.read_queue.delete();
  u_ddr1.write_queue.delete();
  return u_ddr1.errors - errors_at_start;
endfunction

function automatic void model_legal_sequence(ref model_command_t commands[$], input int t0);
  commands.push_back('{`SL_CMD_MRW, 1, 0, 0, 0, 0, 16'h1234, t0});
  commands.push_back('{`SL_CMD_ACT, 1, 2, 1, 16'h55, 0, 0, t0 + 10});
  commands.push_back('{`SL_CMD_PRE, 1, 2, 1, 0, 0, 0, t0 + 110});
  commands.push_back('{`SL_CMD_MRW, 1, 0, 0, 0, 0, 16'h5678, t0 + 130});
endfunction

// The redirect examples of the specification against the testbench's function
function automatic void check_redirect_examples();
  int cases[9][6] = '{
      '{5, 3, 16'h0000, 0, 16'hF800, 0},
      '{5, 3, 16'h07FF, 0, 16'hFFFF, 0},
      '{5, 3, 16'h1234, 2, 16'hFA34, 0},
      '{5, 3, 16'h1800, 4, 16'hF800, 0},
      '{5, 3, 16'hF7FF, 31, 16'hFFFF, 0},
      '{5, 0, 16'h0000, 1, 16'hF800, 0},
      '{5, 31, 16'hF7FF, 30, 16'hFFFF, 0},
      '{1, 3, 16'h7FFF, 16, 16'h87FF, 0},
      '{5, 5, 16'h2A00, 6, 16'hFA00, 0}
  };
  sl_tb_spare_map spare = new();
  spare.row_bits = 16;
  foreach (cases[i]) begin
    int bank, row;
    spare.reserve_j = cases[i][0];
    spare.redirect(cases[i][1], cases[i][2], bank, row);
    check(bank == cases[i][3] && row == cases[i][4], $sformatf(
          "redirect of row 0x%0h of bank %0d with RESERVE %0d gives bank %0d row 0x%0h, expected bank %0d row 0x%0h",
          cases[i][2],
          cases[i][1],
          cases[i][0],
          bank,
          row,
          cases[i][3],
          cases[i][4]
          ));
    check(spare.spared_row_at(cases[i][1], bank, row) == cases[i][2], $sformatf(
          "reserve row 0x%0h of bank %0d not traced back to row 0x%0h", row, bank, cases[i][2]));
  end
endfunction

task automatic test_repair_model_selfcheck();
  model_command_t commands[$];
  model_command_t bad[$];
  int failures;
  int bank = 2 * 4 + 1;
  int errors_before;
  int command_count_before[16];
  apply_reset();
  check_redirect_examples();
  errors_before = u_ddr1.errors;
  command_count_before = u_ddr1.command_count;
  rst_n <= 0;
  repeat (4) @(posedge clk);

  // A legal sequence: no failure, the row repaired, its fault gone and its data undefined
  model_legal_sequence(commands, 1000);
  u_ddr1.reset_state();
  u_ddr1.clear_faults();
  u_ddr1.fault_row(bank, 16'h55, 3, 64'h1234_5678_9ABC_DEF0);
  begin
    int errors_at_start = u_ddr1.errors;
    u_ddr1.ctrl_enable = 1;
    u_ddr1.ppr_log.delete();
    u_ddr1.ppr_expected.delete();
    model_ppr_table();
    u_ddr1.ppr_expect(0, 2, 1, 16'h55);
    u_ddr1.storage[u_ddr1.make_fold(bank, 16'h55, 9)] =
        encode_line('0, u_ddr1.make_fold(bank, 16'h55, 9));
    u_ddr1.silent = 1;
    foreach (commands[i])
    u_ddr1.row_command(commands[i].cmd, commands[i].cs, commands[i].bg, commands[i].ba,
                       commands[i].addr, commands[i].ab, commands[i].payload, commands[i].t);
    u_ddr1.silent = 0;
    check(u_ddr1.errors == errors_at_start, $sformatf(
          "device model: legal PPR sequence failed: %s", u_ddr1.silent_message));
    check(
        u_ddr1.ppr_log.size() == 1 && u_ddr1.ppr_log[0].bank == bank &&
              u_ddr1.ppr_log[0].row == 16'h55 && u_ddr1.ppr_log[0].finish == 1160,
        "device model: legal PPR sequence not logged with its row and end");
    check(!u_ddr1.row_has_fault(bank, 16'h55), "device model: repaired row keeps its fault");
    check(classify_image(
          u_ddr1.storage[u_ddr1.make_fold(bank, 16'h55, 9)], u_ddr1.make_fold(bank, 16'h55, 9)
          ) == 2, "device model: repaired row keeps its data");
  end

  // Each broken sequence must be caught
  bad = commands;
  bad[1].t = 1005;
  check(model_run(bad) > 0, "device model: ACT before the table's wait not caught");
  bad = commands;
  bad[1].addr = 16'h56;
  check(model_run(bad) > 0, "device model: ACT of another row not caught");
  bad = commands;
  bad[2].bg = 3;
  check(model_run(bad) > 0, "device model: PRE of another bank not caught");
  bad = commands;
  bad[3].payload = 16'h5679;
  check(model_run(bad) > 0, "device model: wrong MRW payload not caught");
  bad = commands;
  bad.insert(2, '{`SL_CMD_RD, 1, 2, 1, 5, 0, 0, 1050});
  check(model_run(bad) > 0, "device model: RD to the rank in its sequence not caught");
  bad = commands;
  bad.insert(2, '{`SL_CMD_ACT, 1, 4, 0, 16'h10, 0, 0, 1050});
  check(model_run(bad) > 0, "device model: ACT of another bank of the rank not caught");
  bad = commands;
  bad.push_back('{`SL_CMD_ACT, 1, 4, 0, 16'h10, 0, 0, 1140});
  check(model_run(bad) > 0, "device model: ACT in the sequence's last wait not caught");
  bad = commands;
  bad.delete(1);
  check(model_run(bad) > 0, "device model: sequence without its ACT not caught");
  bad = commands;
  bad.push_front('{`SL_CMD_ACT, 1, 2, 1, 16'h20, 0, 0, 960});
  check(model_run(bad) > 0, "device model: sequence started with a bank open not caught");
  check(model_run(commands, 1) > 0, "device model: automatic sequence outside a window not caught");
  check(model_run(commands, 0, 0) > 0, "device model: unexpected sequence not caught");

  // The other rank runs on, and a command after the last wait is fine
  bad = commands;
  bad.insert(2, '{`SL_CMD_ACT, 2, 4, 0, 16'h10, 0, 0, 1050});
  bad.insert(3, '{`SL_CMD_RD, 2, 4, 0, 3, 0, 0, 1060});
  bad.push_back('{`SL_CMD_ACT, 1, 4, 0, 16'h10, 0, 0, 1160});
  failures = model_run(bad);
  check(failures == 0, $sformatf(
        "device model: other rank beside a PPR sequence failed: %s", u_ddr1.silent_message));

  // Put the model back as a reset leaves it, keeping the failures it counted before
  check(u_ddr1.checks > 0, "device model made no check");
  u_ddr1.errors = errors_before;
  u_ddr1.command_count = command_count_before;
  u_ddr1.read_queue.delete();
  u_ddr1.write_queue.delete();
  u_ddr1.reset_state();
  u_ddr1.clear_faults();
  u_ddr1.ppr_log.delete();
  u_ddr1.ppr_expected.delete();
  u_ddr1.ppr_window_check = 0;
  u_ddr1.ppr_table_steps(0);
  u_ddr1.controller_reset();
  u_ddr1.storage.delete();
  rst_n <= 1;
  repeat (4) @(posedge clk);
endtask

// ---------------------------------------------------------------------------
// Lines, rows and banks

// Physical fold of a logical location after every completed sparing
function automatic bit [30:0] physical_fold(int sc, int rank, int bg, int ba, int row, int col);
  int bank;
  int new_row;
  model.spare.physical(sc, rank, bg * 4 + ba, row, bank, new_row);
  return fold_address(rank[0], bank[4:2], bank[1:0], new_row[17:0], col[6:0]);
endfunction

// One-line host accesses to every column of a row, at most eight outstanding on the port
task automatic row_reads(int port, int sc, int rank, int bg, int ba, int row);
  for (int col = 0; col < 128; col++) begin
    while (port_outstanding(port) >= 8) @(posedge clk);
    void'(read_burst(port, address_at(sc, rank, bg, ba, row, col), 1));
  end
endtask

task automatic row_writes(int port, int sc, int rank, int bg, int ba, int row);
  for (int col = 0; col < 128; col++) begin
    while (port_outstanding(port) >= 8) @(posedge clk);
    void'(write_burst(port, address_at(sc, rank, bg, ba, row, col), 1));
  end
endtask

// ---------------------------------------------------------------------------
// Repair configuration and requests

// PPR table of the tests: MRW, ACT of the row, PRE, MRW, with a programming wait after the ACT
int ppr_program_wait = 200;
bit [31:0] repair_cfg = `SL_REP_CFG_RESET;

function automatic bit [31:0] location_word(bit kind, int sc, int rank, int bg, int ba, int row);
  bit [31:0] word = 0;
  word[`SL_REP_LOC_ROW]  = row;
  word[`SL_REP_LOC_BA]   = ba;
  word[`SL_REP_LOC_BG]   = bg;
  word[`SL_REP_LOC_RANK] = rank;
  word[`SL_REP_LOC_SC]   = sc;
  word[`SL_REP_LOC_KIND] = kind;
  return word;
endfunction

// Location fields only, for comparing with a register that also shows AUTO, OUTCOME and VALID
function automatic bit [31:0] location_of(bit [31:0] word);
  return word & 32'h03FF_FFFF;
endfunction

function automatic string location_text(bit [31:0] word);
  return $sformatf(
      "%s sc %0d rank %0d bg %0d ba %0d row 0x%0h%s outcome %0d valid %0d",
      word[`SL_REP_LOC_KIND] ? "spare" : "PPR",
      word[`SL_REP_LOC_SC],
      word[`SL_REP_LOC_RANK],
      word[`SL_REP_LOC_BG],
      word[`SL_REP_LOC_BA],
      word[`SL_REP_LOC_ROW],
      word[`SL_REP_LOC_AUTO] ? " auto" : "",
      word[`SL_REP_LOC_OUTCOME],
      word[`SL_REP_LOC_VALID]
  );
endfunction

task automatic write_ppr_table(int program_wait = 200, int steps = 4);
  int waits[4] = '{7, 0, 19, 19};
  int cmds[4] = '{`SL_CMD_MRW, `SL_CMD_ACT, `SL_CMD_PRE, `SL_CMD_MRW};
  int payloads[4] = '{16'h0B21, 0, 0, 16'h0B20};
  waits[1] = program_wait;
  for (int i = 0; i < steps; i++) begin
    bit [31:0] word = 0;
    word[`SL_PPR_STEP_CMD] = cmds[i];
    word[`SL_PPR_STEP_PAYLOAD] = payloads[i];
    csr_write(`SL_CSR_PPR_STEP0 + i * `SL_PPR_STEP_STRIDE, word);
    csr_write(`SL_CSR_PPR_STEP0 + i * `SL_PPR_STEP_STRIDE + 4, waits[i]);
  end
  csr_write(`SL_CSR_PPR_CFG, steps);
endtask

function automatic longint ppr_table_length(int program_wait = 200);
  return 8 + program_wait + 1 + 20 + 20;
endfunction

// Map with a reserve, booted and enabled, with the PPR table, every PPR resource and the pace
task automatic repair_boot(int reserve_j = 5, int row_bits = 16, int pace = 1,
                           bit [31:0] thresholds = `SL_REP_THRESH_RESET);
  model.map.row_bits = row_bits;
  model.spare.row_bits = row_bits;
  model.spare.reserve_j = reserve_j;
  apply_reset();
  boot();
  ras_monitor_start();
  write_ppr_table(ppr_program_wait);
  csr_write(`SL_CSR_PPR_RES, 32'hFFFF_FFFF);
  csr_write(`SL_CSR_REP_PACE, pace);
  csr_write(`SL_CSR_REP_THRESH, thresholds);
  csr_write(`SL_CSR_REP_CFG, repair_cfg);
endtask

// The testbench's view of a repair it expects to start: the row or bank that the copy reads,
// the redirect that both locations can then hold, and the sequence the device model must see
function automatic void expect_ppr(int sc, int rank, int bg, int ba, int row,
                                   bit with_sequence = 1);
  int staged_bank, staged_row;
  model.spare.ppr_valid = 1;
  model.spare.ppr_sc = sc;
  model.spare.ppr_rank = rank;
  model.spare.ppr_bank = bg * 4 + ba;
  model.spare.ppr_row = row;
  model.spare.redirect(bg * 4 + ba, row, staged_bank, staged_row);
  model.copy_rows[{sc[0], rank[0], bg[2:0], ba[1:0], row[17:0]}] = 1;
  model.copy_rows[{sc[0], rank[0], staged_bank[4:0], staged_row[17:0]}] = 1;
  if (!with_sequence) return;
  if (sc == 0) u_ddr0.ppr_expect(rank, bg, ba, row);
  else u_ddr1.ppr_expect(rank, bg, ba, row);
endfunction

function automatic void expect_spare(int sc, int rank, int bg, int ba);
  model.spare.spared[sc][rank] = bg * 4 + ba;
  for (int row = 0; row < model.spare.reserve_first(); row++)
  model.copy_rows[{sc[0], rank[0], bg[2:0], ba[1:0], row[17:0]}] = 1;
endfunction

task automatic repair_request(bit kind, int sc, int rank, int bg, int ba, int row = 0);
  csr_write(`SL_CSR_REP_REQ, location_word(kind, sc, rank, bg, ba, row));
endtask

// Waits until no repair runs and none is queued, then returns REP_RESULT
task automatic repair_wait_idle(output bit [31:0] result, input int limit = 400000);
  bit [31:0] status;
  longint start = cycle;
  do begin
    repeat (50) @(posedge clk);
    csr_read(`SL_CSR_REP_STATUS, status);
  end while ((status[`SL_REP_STATUS_BUSY] || status[`SL_REP_STATUS_FIFO] != 0) &&
             cycle - start < limit);
  check(!status[`SL_REP_STATUS_BUSY] && status[`SL_REP_STATUS_FIFO] == 0, $sformatf(
        "repair still busy after %0d cycles, REP_STATUS 0x%08h", limit, status));
  csr_read(`SL_CSR_REP_RESULT, result);
endtask

task automatic wait_repair_busy(int limit = 20000);
  csr_poll(`SL_CSR_REP_STATUS, 32'h1 << `SL_REP_STATUS_BUSY, 32'h1 << `SL_REP_STATUS_BUSY, limit);
endtask

task automatic wait_repair_state(int state, int limit = 20000);
  bit [31:0] status;
  int tries = 0;
  do begin
    csr_read(`SL_CSR_REP_STATUS, status);
    tries++;
  end while (status[`SL_REP_STATUS_STATE] != state && tries < limit);
  check(status[`SL_REP_STATUS_STATE] == state, $sformatf(
        "repair never reached state %0d, REP_STATUS 0x%08h", state, status));
endtask

function automatic void check_result(bit [31:0] result, bit [31:0] location, int outcome,
                                     string where);
  check(location_of(result) == location_of(location) && result[`SL_REP_LOC_OUTCOME] == outcome,
        $sformatf(
        "%s: REP_RESULT %s, expected %s with outcome %0d",
        where,
        location_text(
            result
        ),
        location_text(
            location
        ),
        outcome
        ));
endfunction

// Row table, bank counts, candidates and failed devices against the model's tracking; the
// count of a bank that was spared is left out because sparing does not say what it becomes
task automatic check_repair_status(string where, int skip_bank = -1);
  bit [31:0] word0, word1, data;
  if (model.repair.unknown) begin
    $display("[tb] %s: repair tracking not predicted, an uncorrectable event of unknown finality",
             where);
    return;
  end
  for (int e = 0; e < 16; e++) begin
    repair_entry_t x = model.repair.entries[e];
    bit [31:0] expected1 = 0;
    csr_read(`SL_CSR_REP_ROW0 + e * `SL_REP_ROW_STRIDE, word0);
    csr_read(`SL_CSR_REP_ROW0 + e * `SL_REP_ROW_STRIDE + 4, word1);
    expected1[`SL_REP_ROW_COUNT] = x.count;
    expected1[`SL_REP_ROW_DEV] = x.dev;
    expected1[`SL_REP_ROW_DEV_VALID] = x.dev_valid;
    expected1[`SL_REP_ROW_UE] = x.ue;
    expected1[`SL_REP_ROW_CAND] = x.cand;
    check(word0[`SL_REP_LOC_VALID] == x.valid, $sformatf(
          "%s: REP_ROW %0d valid %0d, expected %0d", where, e, word0[`SL_REP_LOC_VALID], x.valid));
    if (x.valid)
      check(word0[24:0] == model.repair.location(x.sc, x.rank, x.bank, x.row
            ) && word1[14:0] == expected1[14:0], $sformatf(
            "%s: REP_ROW %0d %s count %0d dev %0d/%0d ue %0d cand %0d, expected %s word 0x%04h",
            where,
            e,
            location_text(
                word0
            ),
            word1[7:0],
            word1[11:8],
            word1[12],
            word1[13],
            word1[14],
            location_text(
                model.repair.location(x.sc, x.rank, x.bank, x.row)
            ),
            expected1[14:0]
            ));
  end
  for (int w = 0; w < 16; w++) begin
    csr_read(`SL_CSR_REP_BANK_CNT0 + 4 * w, data);
    for (int i = 0; i < 8; i++)
    if (8 * w + i != skip_bank)
      check(data[4*i+:4] == model.repair.bank_count[8*w+i], $sformatf(
            "%s: bank %0d count %0d, expected %0d",
            where,
            8 * w + i,
            data[4*i+:4],
            model.repair.bank_count[8*w+i]
            ));
  end
  csr_read(`SL_CSR_REP_CAND_ROW, data);
  check(data[24:0] == model.repair.cand_row[24:0], $sformatf(
        "%s: REP_CAND_ROW %s, expected %s",
        where,
        location_text(
            data
        ),
        location_text(
            model.repair.cand_row
        )
        ));
  csr_read(`SL_CSR_REP_CAND_BANK, data);
  check(data[24:0] == model.repair.cand_bank[24:0], $sformatf(
        "%s: REP_CAND_BANK %s, expected %s",
        where,
        location_text(
            data
        ),
        location_text(
            model.repair.cand_bank
        )
        ));
  csr_read(`SL_CSR_REP_DEV_FAIL, data);
  check(data[9:0] == model.repair.dev_failed[0] && data[25:16] == model.repair.dev_failed[1],
        $sformatf(
        "%s: REP_DEV_FAIL 0x%08h, expected 0x%03h and 0x%03h",
        where,
        data,
        model.repair.dev_failed[1],
        model.repair.dev_failed[0]
        ));
endtask

// IRQ_STATUS bits the repair must have raised, cleared afterwards
task automatic check_repair_irq(bit [14:0] expected, string where);
  bit [31:0] status;
  csr_read(`SL_CSR_IRQ_STATUS, status);
  check((status[14:8] & expected[14:8]) == expected[14:8], $sformatf(
        "%s: IRQ_STATUS 0x%04h, expected bits 0x%04h set", where, status, expected));
  csr_write(`SL_CSR_IRQ_STATUS, status & 32'h7F00);
endtask

function automatic int ppr_sequences(int sc);
  return sc ? u_ddr1.ppr_log.size() : u_ddr0.ppr_log.size();
endfunction

// Lines of a row with known data in the DRAM and the model
function automatic void preload_row(int sc, int rank, int bg, int ba, int row);
  for (int col = 0; col < 128; col++)
  preload_line(address_at(sc, rank, bg, ba, row, col) >> 6, random_line());
endfunction

// Every line of a row read once, every one checked by the reference model
task automatic read_row_back(int port, int sc, int rank, int bg, int ba, int row);
  row_reads(port, sc, rank, bg, ba, row);
  wait_idle(6'h1 << port);
endtask

// Random traffic from one port inside one rank of one subchannel, the rank given by the map's
// select of the rank bit
task automatic rank_traffic(int port, int sc, int rank, int bursts, int write_pct);
  for (int i = 0; i < bursts; i++) begin
    bit [39:0] addr;
    sl_tb_burst b;
    while (port_outstanding(port) >= 8) @(posedge clk);
    addr = address_at(
        sc,
        rank,
        $urandom_range(
            7
        ),
        $urandom_range(
            3
        ),
        $urandom_range(
            model.spare.reserve_first() - 1
        ),
        $urandom_range(
            127)
    );
    if ($urandom_range(99) < write_pct)
      b = write_burst(port, addr, 1, 5, 1, $urandom_range(1) ? 100 : 70);
    else b = read_burst(port, addr, 1);
    if ($urandom_range(3) == 0) @(posedge clk);
  end
endtask

// ---------------------------------------------------------------------------
// Software requests

// A PPR and a sparing asked for over APB, with host traffic on the rank, then every line of the
// repaired row and spared bank read back
task automatic test_repair_sw_requests();
  bit [31:0] result;
  bit [31:0] data;
  int sc = 0, rank = 0, bg = 3, ba = 1, row = 17;
  repair_boot(5, 5);
  check_ras_registers("after boot");
  preload_row(sc, rank, bg, ba, row);
  expect_ppr(sc, rank, bg, ba, row);
  repair_request(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
  fork
    rank_traffic(5, sc, rank, 600, 50);
    rank_traffic(4, sc, rank, 600, 50);
  join
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, rank, bg, ba, row), `SL_REP_OUT_DONE,
               "software PPR");
  check(ppr_sequences(sc) == 1, $sformatf("%0d PPR sequences, expected 1", ppr_sequences(sc)));
  csr_read(`SL_CSR_PPR_RES, data);
  check(data == ~(32'h1 << (16 * sc + 8 * rank + bg)), $sformatf(
        "PPR_RES 0x%08h after a PPR in bg %0d, expected its bit cleared", data, bg));
  check_repair_irq(15'h1 << `SL_IRQ_REP_DONE, "software PPR");
  model.repair.row_repaired(sc, rank, bg * 4 + ba, row);
  model.spare.ppr_valid = 0;
  wait_dram_idle();
  read_row_back(2, sc, rank, bg, ba, row);

  // Sparing of another bank of the other rank
  bg   = 5;
  ba   = 2;
  rank = 1;
  expect_spare(sc, rank, bg, ba);
  repair_request(`SL_REP_KIND_SPARE, sc, rank, bg, ba);
  fork
    rank_traffic(5, sc, rank, 600, 50);
    rank_traffic(4, sc, rank, 600, 50);
  join
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_SPARE, sc, rank, bg, ba, 0), `SL_REP_OUT_DONE,
               "software sparing");
  csr_read(`SL_CSR_REP_SPARE, data);
  check(data[8*(2*sc+rank)+:8] == {1'b1, 2'b0, 5'(bg * 4 + ba)}, $sformatf(
        "REP_SPARE 0x%08h after sparing bg %0d ba %0d of sc %0d rank %0d", data, bg, ba, sc, rank));
  check_repair_irq(15'h1 << `SL_IRQ_REP_DONE, "software sparing");
  wait_dram_idle();
  model.repair.bank_spared(sc, rank, bg * 4 + ba);
  for (int r = 0; r < model.spare.reserve_first(); r++) read_row_back(2, sc, rank, bg, ba, r);
  ras_settle();
  check_ras_registers("after the repairs");
  check_repair_status("after the repairs", sc * 64 + rank * 32 + bg * 4 + ba);
endtask

// ---------------------------------------------------------------------------
// Refusals

// A PPR with no reserve (design review row 57)
task automatic test_repair_refuse_no_reserve();
  bit [31:0] result;
  repair_boot(0, 16);
  preload_row(0, 0, 2, 2, 100);
  repair_request(`SL_REP_KIND_PPR, 0, 0, 2, 2, 100);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, 0, 0, 2, 2, 100), `SL_REP_OUT_NO_RESERVE,
               "PPR with RESERVE 0");
  repair_request(`SL_REP_KIND_SPARE, 1, 1, 2, 2);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_SPARE, 1, 1, 2, 2, 0), `SL_REP_OUT_NO_RESERVE,
               "sparing with RESERVE 0");
  check_repair_irq(15'h1 << `SL_IRQ_REP_REFUSED, "refusals");
  check(ppr_sequences(0) + ppr_sequences(1) == 0, "PPR sequence with no reserve");
  read_row_back(2, 0, 0, 2, 2, 100);
endtask

// A PPR on a rank with a spared bank, a second sparing of that rank, and a PPR whose bank group
// has no resource left
task automatic test_repair_refuse_spared_rank();
  bit [31:0] result;
  repair_boot(5, 5);
  expect_spare(1, 0, 6, 3);
  repair_request(`SL_REP_KIND_SPARE, 1, 0, 6, 3);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_SPARE, 1, 0, 6, 3, 0), `SL_REP_OUT_DONE,
               "sparing");
  repair_request(`SL_REP_KIND_PPR, 1, 0, 1, 0, 4);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, 1, 0, 1, 0, 4), `SL_REP_OUT_SPARED_RANK,
               "PPR on a rank with a spared bank");
  repair_request(`SL_REP_KIND_SPARE, 1, 0, 1, 0);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_SPARE, 1, 0, 1, 0, 0), `SL_REP_OUT_RANK_TAKEN,
               "second sparing of a rank");
  csr_write(`SL_CSR_PPR_RES, ~(32'h1 << (16 + 8 + 4)));
  repair_request(`SL_REP_KIND_PPR, 1, 1, 4, 0, 9);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, 1, 1, 4, 0, 9), `SL_REP_OUT_NO_RESOURCE,
               "PPR with no resource in its bank group");
  repair_request(`SL_REP_KIND_PPR, 1, 1, 4, 0, 31);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, 1, 1, 4, 0, 31), `SL_REP_OUT_RANGE,
               "PPR of a reserve row");
  check_repair_irq(15'h1 << `SL_IRQ_REP_REFUSED, "refusals");
  check(ppr_sequences(1) == 0, "PPR sequence on a refused request");
  for (int r = 0; r < model.spare.reserve_first(); r++) read_row_back(5, 1, 0, 6, 3, r);
endtask

// A sequence longer than the refresh debit room is refused after the row is copied back (design
// review row 58)
task automatic test_repair_refuse_debit_room();
  bit [31:0] result;
  bit [31:0] length;
  int room_cycles;
  int sc = 1, rank = 1, bg = 2, ba = 0, row = 300;
  repair_boot(5, 16);
  room_cycles = (ref_cfg[`SL_REF_CFG_DEBIT_CAP] + 1) * tim_value[6][`SL_TIM6_REFI];
  write_ppr_table(room_cycles);
  csr_read(`SL_CSR_PPR_LEN, length);
  check(length == ppr_table_length(room_cycles), $sformatf(
        "PPR_LEN %0d, expected %0d", length, ppr_table_length(room_cycles)));
  preload_row(sc, rank, bg, ba, row);
  expect_ppr(sc, rank, bg, ba, row, 0);
  repair_request(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
  fork
    rank_traffic(5, sc, rank, 400, 50);
  join
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, rank, bg, ba, row), `SL_REP_OUT_DEBIT,
               "PPR longer than the debit room");
  check(ppr_sequences(sc) == 0, "PPR sequence longer than the debit room was run");
  wait_dram_idle();
  read_row_back(2, sc, rank, bg, ba, row);
  report_maintenance();
endtask

// ---------------------------------------------------------------------------
// Copy window probes

// Copy order index of a line of a bank: column by column, then row by row
function automatic int copy_index(int row, int col);
  return row * 128 + col;
endfunction

// DFI column commands of subchannel sc to one physical line since a position of the monitor
function automatic int physical_columns(int from, int sc, bit [30:0] fold, bit write);
  int n = 0;
  for (int i = from; i < ras_columns.size(); i++)
  if (ras_columns[i].sc == sc && ras_columns[i].fold == fold && ras_columns[i].write == write) n++;
  return n;
endfunction

// Highest copy index of bank (rank, bank) read on the DFI since a position, -1 for none
int copy_seen_from = 0;
int copy_seen_index = -1;
task automatic follow_copy_reads(int sc, int rank, int bank);
  int scanned = copy_seen_from;
  forever begin
    @(posedge clk);
    for (; scanned < ras_columns.size(); scanned++) begin
      ras_column_t c = ras_columns[scanned];
      int index;
      if (c.sc != sc || c.write || c.fold[30] != rank[0] || c.fold[29:25] != bank[4:0]) continue;
      index = copy_index(c.fold[24:7], c.fold[6:0]);
      if (index > copy_seen_index) copy_seen_index = index;
    end
  end
endtask

task automatic wait_copy_index(int index, int limit = 100000);
  longint start = cycle;
  while (copy_seen_index < index && cycle - start < limit) @(posedge clk);
  check(copy_seen_index >= index, $sformatf(
        "the copy read line %0d last, %0d cycles after the probe began waiting for line %0d",
        copy_seen_index,
        limit,
        index
        ));
endtask

// Moves a UE fault of a copied line to the line's poison, as the poisoned copy write does
function automatic void line_relocated(bit [33:0] line);
  if (!model.line_fault.exists(line)) return;
  if (!model.line_poison.exists(line) || model.line_poison[line] < model.line_fault[line])
    model.line_poison[line] = model.line_fault[line];
  model.line_fault.delete(line);
endfunction

task automatic read_row_table(output bit [31:0] words[32]);
  for (int e = 0; e < 16; e++) begin
    csr_read(`SL_CSR_REP_ROW0 + e * `SL_REP_ROW_STRIDE, words[2*e]);
    csr_read(`SL_CSR_REP_ROW0 + e * `SL_REP_ROW_STRIDE + 4, words[2*e+1]);
  end
endtask

// ---------------------------------------------------------------------------
// Design review rows 56 to 60 and the copy-window counterexamples

task automatic bank_miss_reads(int port, int sc, int rank, int bg, int ba);
  forever begin
    while (port_outstanding(port) >= 8) @(posedge clk);
    void'(read_burst(
        port,
        address_at(
            sc, rank, bg, ba, $urandom_range(model.spare.reserve_first() - 1), $urandom_range(127)
        ),
        1
    ));
  end
endtask

// Full or partial writes to lines of a bank being spared, each presented as the copy reads a
// line 3 to 10 before it, then host reads of the line at once and later, under the cycle
// watchdog (design review row 56, copy-window switch COPY_WRITE_AT_FORWARD). A copy read served
// by a queued write shows on the DFI as a WR to the source line with no RD of it (a full write)
// or with only the merge read (a partial write).
task automatic copy_forward_trials(bit partial);
  bit [31:0] result;
  int sc = 0, rank = 0, bg = 2, ba = 3;
  int bank = bg * 4 + ba;
  int trials = 36;
  int forwarded = 0;
  int start_trace;
  int targets[$];
  bit [33:0] lines[$];
  repair_boot(5, 5, 4);
  watchdog_limit = cycle + 600000;
  start_trace = ras_columns.size();
  copy_seen_from = start_trace;
  copy_seen_index = -1;
  for (int i = 0; i < trials; i++) targets.push_back(40 + i * 107);
  fork
    follow_copy_reads(sc, rank, bank);
    // Best-effort reads to other rows of one bank of the other rank stay pending, so no drain
    // starts for the writes until they are old, and none of them becomes urgent
    bank_miss_reads(4, sc, 1, 7, 2);
    bank_miss_reads(5, sc, 1, 7, 2);
  join_none
  expect_spare(sc, rank, bg, ba);
  repair_request(`SL_REP_KIND_SPARE, sc, rank, bg, ba);
  foreach (targets[i]) begin
    int row = targets[i] / 128, col = targets[i] % 128;
    bit [39:0] addr = address_at(sc, rank, bg, ba, row, col);
    wait_copy_index(targets[i] - 1 - i % 6);
    if (copy_seen_index < targets[i] - 1 - i % 6) break;
    void'(write_burst(3, addr, 1, 5, 1, partial ? 60 : 100));
    lines.push_back(addr[39:6]);
    fork
      begin
        repeat (40) @(posedge clk);
        void'(read_burst(1, addr, 1));
        repeat (40) @(posedge clk);
        void'(read_burst(2, addr, 1));
      end
    join_none
  end
  repair_wait_idle(result);
  disable fork;
  check_result(result, location_word(`SL_REP_KIND_SPARE, sc, rank, bg, ba, 0), `SL_REP_OUT_DONE,
               "sparing with writes queued at the copy reads");
  wait_dram_idle();
  foreach (lines[i]) begin
    int row = targets[i] / 128, col = targets[i] % 128;
    bit [30:0] source = fold_address(rank[0], bg[2:0], ba[1:0], row[17:0], col[6:0]);
    if (physical_columns(
            start_trace, sc, source, 1
        ) > 0 && physical_columns(
            start_trace, sc, source, 0
        ) == (partial ? 1 : 0))
      forwarded++;
    void'(read_burst(2, lines[i] << 6, 1));
  end
  wait_idle();
  $display("[tb] %0d of %0d copy reads served from a queued %s write with no copy RD", forwarded,
           trials, partial ? "partial" : "full");
  check(forwarded > 0, "no copy read was forwarded from a queued write, the case was not built");
  for (int r = 0; r < model.spare.reserve_first(); r += 7) read_row_back(2, sc, rank, bg, ba, r);
endtask

task automatic test_repair_copy_forward_full_write();
  copy_forward_trials(0);
endtask

task automatic test_repair_copy_forward_partial_write();
  copy_forward_trials(1);
endtask

// Two devices of a line fail for the copy read and its retry, so the copy writes poison; the
// line then reads SLVERR, is logged POISON and makes no new candidate. A second line fails for
// the first read only and is copied from its retry (design review row 60).
task automatic test_repair_copy_uncorrectable_poison();
  bit [31:0] result;
  bit [31:0] table_before[32];
  bit [31:0] table_after[32];
  bit [31:0] candidate_before;
  bit [31:0] candidate_after;
  sl_tb_burst r;
  int sc = 0, rank = 1, bg = 6, ba = 1, row = 12;
  bit [39:0] x = address_at(sc, rank, bg, ba, row, 40);
  bit [39:0] y = address_at(sc, rank, bg, ba, row, 90);
  repair_boot(5, 5);
  preload_row(sc, rank, bg, ba, row);
  corrupt_reads_twice(x);
  model.line_fault[x[39:6]] = FAULT_SLVERR;
  corrupt_reads_twice(y, 1);
  expect_ppr(sc, rank, bg, ba, row);
  repair_request(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, rank, bg, ba, row), `SL_REP_OUT_DONE,
               "PPR of a row with an uncorrectable line");
  model.spare.ppr_valid = 0;
  model.copy_rows.delete();
  line_relocated(x[39:6]);
  model.repair.row_repaired(sc, rank, bg * 4 + ba, row);
  ras_settle();
  check_ras_registers("after the copies");
  check_repair_status("after the copies");
  pop_log_records("copy events", model.ras_log.size());
  csr_read(`SL_CSR_REP_CAND_ROW, candidate_before);
  read_row_table(table_before);

  // The poisoned line and the one copied from its retry
  r = read_burst(5, x, 1);
  wait_done(r);
  check(r.resp == 2'b10, $sformatf("read of the poisoned copy returned %0d, expected SLVERR", r.resp
        ));
  r = read_burst(5, y, 1);
  wait_done(r);
  check(r.resp == 2'b00, $sformatf("read of the line copied from its retry returned %0d", r.resp));
  ras_settle();
  check(model.err_count[4] >= 2, $sformatf(
        "%0d POISON events predicted, expected the copy back and the host read", model.err_count[4]
        ));
  check_ras_registers("after reading the poisoned line");
  csr_read(`SL_CSR_REP_CAND_ROW, candidate_after);
  read_row_table(table_after);
  check(candidate_after == candidate_before, $sformatf(
        "REP_CAND_ROW changed from %s to %s by a POISON read",
        location_text(
            candidate_before
        ),
        location_text(
            candidate_after
        )
        ));
  check(table_after == table_before, "row table changed by a POISON read");
  check_repair_status("after reading the poisoned line");

  // A full write clears the poison
  void'(write_burst(4, x, 1));
  wait_idle();
  model.line_poison.delete(x[39:6]);
  read_row_back(2, sc, rank, bg, ba, row);
endtask

// Reset in the middle of a bank copy or of a PPR sequence, an access in the first cycle after it,
// then re-initialization and traffic; no redirect survives (design review row 57)
task automatic reset_during_repair(bit in_sequence);
  bit [31:0] result;
  bit [31:0] data;
  sl_tb_burst w;
  sl_tb_burst r;
  int sc = 1, rank = 0, bg = 4, ba = 2, row = 20;
  int bank = bg * 4 + ba;
  bit [33:0] stale[$];
  if (in_sequence) ppr_program_wait = 3000;
  repair_boot(5, 5, 2);
  fork
    rank_traffic(5, sc, rank, 100000, 50);
    rank_traffic(4, sc, 1, 100000, 50);
  join_none
  if (in_sequence) begin
    preload_row(sc, rank, bg, ba, row);
    expect_ppr(sc, rank, bg, ba, row);
    u_ddr1.ppr_expected.delete();
    u_ddr1.ppr_unexpected_ok = 1;
    repair_request(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
    wait_repair_state(`SL_REP_STATE_SEQUENCE);
    repeat (200) @(posedge clk);
    check(u_ddr1.ppr_rank == rank, "reset not inside the PPR sequence on the DFI");
  end else begin
    expect_spare(sc, rank, bg, ba);
    repair_request(`SL_REP_KIND_SPARE, sc, rank, bg, ba);
    wait_repair_state(`SL_REP_STATE_SPARE_COPY);
    repeat (3000) @(posedge clk);
  end
  disable fork;
  reset_with_first_access(w, r, address_at(sc, rank, bg, ba, 3, 5));
  check(u_ddr1.ppr_aborted == (in_sequence ? 1 : 0), "device model saw no sequence cut short");

  // DRAM contents are undefined after the reset: the testbench re-initializes them with the
  // bank's own data in its rows and other data in the reserve rows it was being copied to
  foreach (model.lines[line]) if (line != w.addr[39:6]) stale.push_back(line);
  foreach (stale[i]) model.lines.delete(stale[i]);
  u_ddr0.storage.delete();
  u_ddr1.storage.delete();
  u_ddr0.clear_faults();
  u_ddr1.clear_faults();
  model.line_fault.delete();
  model.line_poison.delete();
  model.spare.clear();
  model.copy_rows.delete();
  for (int r2 = 0; r2 < 31; r2 += 3)
    for (int col = 0; col < 128; col += 9) begin
      int lender, staged;
      preload_line(address_at(sc, rank, bg, ba, r2, col) >> 6, random_line());
      model.spare.redirect(bank, r2, lender, staged);
      preload_line(address_at(sc, rank, lender / 4, lender % 4, 3, col) >> 6, random_line());
    end
  serve_first_access(w, r);
  csr_read(`SL_CSR_REP_SPARE, data);
  check(data == 0, $sformatf("REP_SPARE 0x%08h after reset", data));
  csr_read(`SL_CSR_REP_STATUS, data);
  check(data == 0, $sformatf("REP_STATUS 0x%08h after reset", data));
  csr_read(`SL_CSR_REP_CFG, data);
  check(data == 0, $sformatf("REP_CFG 0x%08h after reset", data));
  for (int r2 = 0; r2 < 31; r2 += 3)
    for (int col = 0; col < 128; col += 9)
      void'(read_burst(2, address_at(sc, rank, bg, ba, r2, col), 1));
  wait_idle();
  fork
    rank_traffic(5, sc, rank, 400, 50);
    rank_traffic(4, sc, rank, 400, 50);
  join
  wait_idle();
  check_port_counters();
  ppr_program_wait = 200;
endtask

task automatic test_repair_reset_mid_copy();
  reset_during_repair(0);
endtask

task automatic test_repair_reset_mid_sequence();
  reset_during_repair(1);
endtask

// A spared bank restored after a reset by a direct REP_SPARE write while the controller is
// disabled: reads of the bank come from the lenders' reserve rows, not from the bank itself
task automatic test_repair_spare_restore();
  bit [31:0] result;
  bit [31:0] data;
  bit [31:0] spare_word;
  int sc = 1, rank = 1, bg = 2, ba = 2;
  int bank = bg * 4 + ba;
  repair_boot(5, 5);
  expect_spare(sc, rank, bg, ba);
  repair_request(`SL_REP_KIND_SPARE, sc, rank, bg, ba);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_SPARE, sc, rank, bg, ba, 0), `SL_REP_OUT_DONE,
               "sparing before the reset");
  csr_read(`SL_CSR_REP_SPARE, spare_word);

  // Reset, then memory re-initialized: the lenders' rows hold the bank's data and the bank
  // itself other data, as software would restore it
  apply_reset();
  model.lines.delete();
  u_ddr0.storage.delete();
  u_ddr1.storage.delete();
  model.spare.spared[sc][rank] = bank;
  for (int row = 0; row < model.spare.reserve_first(); row += 2)
    for (int col = 0; col < 128; col += 5) begin
      bit [33:0] line = address_at(sc, rank, bg, ba, row, col) >> 6;
      bit [511:0] value = random_line();
      bit [30:0] own = fold_address(rank[0], bg[2:0], ba[1:0], row[17:0], col[6:0]);
      bit [30:0] moved = physical_fold(sc, rank, bg, ba, row, col);
      sl_tb_line li = model.get_line(line);
      li.base = value;
      u_ddr1.storage[moved] = encode_line(value, moved);
      u_ddr1.storage[own] = encode_line(random_line(), own);
    end
  boot(0);
  csr_write(`SL_CSR_REP_SPARE, spare_word);
  csr_read(`SL_CSR_REP_SPARE, data);
  check(data == spare_word, $sformatf(
        "REP_SPARE 0x%08h after a direct write of 0x%08h", data, spare_word));
  csr_write(`SL_CSR_CTRL, 32'h1);
  ras_monitor_start();
  for (int row = 0; row < model.spare.reserve_first(); row += 2)
    for (int col = 0; col < 128; col += 5) begin
      while (port_outstanding(5) >= 8) @(posedge clk);
      void'(read_burst(5, address_at(sc, rank, bg, ba, row, col), 1));
    end
  wait_idle();
  ras_settle();
  check_ras_registers("after the restore");
endtask

// PPR of rank 0 while ports saturate rank 1 of the same subchannel (design review row 59). The
// device model checks every command of both ranks and the sequence.
task automatic test_repair_ppr_other_rank_saturated();
  bit [31:0] result;
  int sc = 0, bg = 1, ba = 2, row = 4000;
  repair_boot(5, 16);
  preload_row(sc, 0, bg, ba, row);
  expect_ppr(sc, 0, bg, ba, row);
  fork
    rank_traffic(0, sc, 1, 2500, 40);
    rank_traffic(1, sc, 1, 2500, 40);
    rank_traffic(2, sc, 1, 2500, 40);
    rank_traffic(3, sc, 1, 2500, 40);
    begin
      repeat (500) @(posedge clk);
      repair_request(`SL_REP_KIND_PPR, sc, 0, bg, ba, row);
      repair_wait_idle(result);
    end
  join
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, 0, bg, ba, row), `SL_REP_OUT_DONE,
               "PPR beside a saturated rank");
  check(ppr_sequences(sc) == 1, "no PPR sequence");
  check(u_ddr0.command_count[`SL_CMD_ACT] > 1000, "rank 1 was not kept busy");
  model.spare.ppr_valid = 0;
  wait_dram_idle();
  read_row_back(2, sc, 0, bg, ba, row);
endtask

// Automatic PPR of a row whose lines keep failing on one device, with host traffic on the rank
// and frame windows; the sequence must lie inside a window, and with the window check on the
// device model also catches one that runs past the window's end
task automatic auto_ppr(bit near_end, output longint room);
  bit [31:0] result;
  bit [31:0] thresholds = `SL_REP_THRESH_RESET;
  int sc = 1, rank = 1, bg = 3, ba = 0, row = 777;
  thresholds[`SL_REP_THRESH_PPR] = 4;
  repair_cfg = 32'h1 << `SL_REP_CFG_PPR_EN;
  frame_period = 12000;
  // A sequence that fits a window only when started early in it
  if (near_end) begin
    ppr_program_wait = ref_window[`SL_REF_WINDOW_LEN] - 500;
    frame_period = 0;
  end
  repair_boot(5, 16, 1, thresholds);
  u_ddr1.ppr_window_check = 1;
  preload_row(sc, rank, bg, ba, row);
  u_ddr1.fault_row(bank_index(rank, bg, ba), row, 7, 64'h0102_0408_1020_4080);
  expect_ppr(sc, rank, bg, ba, row);
  fork
    rank_traffic(4, sc, rank, 1500, 30);
    begin
      // The row is read until it becomes a candidate
      for (int i = 0; i < 12; i++) begin
        void'(read_burst(5, address_at(sc, rank, bg, ba, row, i * 11), 1));
        repeat (300) @(posedge clk);
      end
    end
    if (near_end) begin
      bit [31:0] window = ref_window;
      // Held with no window, then a window too short for the sequence, then a full one
      wait_repair_state(`SL_REP_STATE_WAIT_WINDOW, 40000);
      window[`SL_REF_WINDOW_LEN] = ppr_table_length(ppr_program_wait) + 16 - 100;
      csr_write(`SL_CSR_REF_WINDOW, window);
      frame_pulse();
      repeat (window[`SL_REF_WINDOW_LEN] + 200) @(posedge clk);
      check(ppr_sequences(sc) == 0, "PPR sequence started in a window too short for it");
      check_repair_irq(0, "short window");
      csr_write(`SL_CSR_REF_WINDOW, ref_window);
      repeat (100) @(posedge clk);
      frame_pulse();
    end
  join
  repair_wait_idle(result, 600000);
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, rank, bg, ba, row), `SL_REP_OUT_DONE,
               "automatic PPR");
  check(result[`SL_REP_LOC_AUTO], "automatic PPR not flagged AUTO");
  check(ppr_sequences(sc) == 1, "no PPR sequence");
  room = u_ddr1.ppr_window_worst;
  $display("[tb] PPR sequence of %0d cycles ended %0d cycles before its window closed",
           ppr_table_length(ppr_program_wait), room);
  model.spare.ppr_valid = 0;
  model.copy_rows.delete();
  model.repair.row_repaired(sc, rank, bg * 4 + ba, row);
  wait_dram_idle();
  read_row_back(2, sc, rank, bg, ba, row);
  check(!u_ddr1.row_has_fault(bank_index(rank, bg, ba), row), "repaired row keeps its fault");
  ras_settle();
  check_ras_registers("after the automatic PPR");
  check_repair_status("after the automatic PPR");
  report_maintenance();
  frame_period = 0;
  repair_cfg = `SL_REP_CFG_RESET;
  ppr_program_wait = 200;
endtask

task automatic test_repair_ppr_auto_frame_end();
  longint room;
  auto_ppr(0, room);
endtask

// An automatic repair that is ready late in a window waits for the next one (design review
// row 58): the sequence is long enough to fit only when started early in a window
task automatic test_repair_auto_window_wait();
  longint room;
  auto_ppr(1, room);
  check(room < 500, $sformatf(
        "sequence ended %0d cycles before its window closed, so it did not start late", room));
endtask

// A full request FIFO: one sparing runs, four requests wait and two are dropped
task automatic test_repair_fifo_full();
  bit [31:0] result;
  bit [31:0] data;
  repair_boot(5, 5, 8);
  expect_spare(0, 1, 7, 3);
  repair_request(`SL_REP_KIND_SPARE, 0, 1, 7, 3);
  wait_repair_busy();
  for (int i = 0; i < 6; i++) repair_request(`SL_REP_KIND_PPR, 0, 1, i, 0, 3);
  csr_read(`SL_CSR_REP_STATUS, data);
  check(data[`SL_REP_STATUS_FIFO] == 4 && data[`SL_REP_STATUS_BUSY], $sformatf(
        "REP_STATUS 0x%08h with a sparing running and six requests written", data));
  csr_read(`SL_CSR_REP_DROPS, data);
  check(data == 2, $sformatf("REP_DROPS %0d, expected 2", data));
  check_repair_irq(15'h1 << `SL_IRQ_REP_DROP, "full FIFO");
  repair_wait_idle(result);
  // The four queued PPRs are refused one by one, since their rank now has a spared bank
  check_result(result, location_word(`SL_REP_KIND_PPR, 0, 1, 3, 0, 3), `SL_REP_OUT_SPARED_RANK,
               "last queued request");
  check(ppr_sequences(0) == 0, "PPR sequence on a rank with a spared bank");
endtask

// A host read and a host write to every line of the copy window at each step of its copy: the
// probes go to the line the copy reads and the three after it, for successive lines
task automatic test_repair_window_each_step();
  bit [31:0] result;
  int sc = 1, rank = 1, bg = 0, ba = 1, row = 9;
  int bank = bg * 4 + ba;
  repair_boot(5, 5, 3);
  preload_row(sc, rank, bg, ba, row);
  copy_seen_from  = ras_columns.size();
  copy_seen_index = -1;
  fork
    follow_copy_reads(sc, rank, bank);
  join_none
  expect_ppr(sc, rank, bg, ba, row);
  repair_request(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
  for (int step = 0; step < 128; step += 3) begin
    wait_copy_index(copy_index(row, step));
    for (int k = 0; k < 4 && step + k < 128; k++) begin
      bit [39:0] addr = address_at(sc, rank, bg, ba, row, step + k);
      void'(read_burst(k, addr, 1));
      void'(write_burst(4, addr, 1, 5, 1, (k % 2) ? 50 : 100));
    end
  end
  repair_wait_idle(result);
  disable fork;
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, rank, bg, ba, row), `SL_REP_OUT_DONE,
               "PPR with host accesses to the copy window");
  model.spare.ppr_valid = 0;
  wait_dram_idle();
  read_row_back(2, sc, rank, bg, ba, row);
endtask

// W1 to X queued just before X's copy read and W2 presented while it is in flight; W2 lands on
// the spare and a later read returns it (copy-window switch LOCK)
task automatic test_repair_lock_write_during_copy();
  bit [31:0] result;
  int sc = 0, rank = 1, bg = 5, ba = 0;
  int bank = bg * 4 + ba;
  repair_boot(5, 5, 4);
  copy_seen_from  = ras_columns.size();
  copy_seen_index = -1;
  fork
    follow_copy_reads(sc, rank, bank);
    rank_traffic(0, sc, 0, 3000, 0);
  join_none
  expect_spare(sc, rank, bg, ba);
  repair_request(`SL_REP_KIND_SPARE, sc, rank, bg, ba);
  for (int t = 30; t < 3800; t += 157) begin
    bit [39:0] addr = address_at(sc, rank, bg, ba, t / 128, t % 128);
    wait_copy_index(t - 1);
    void'(write_burst(4, addr, 1));
    wait_copy_index(t);
    void'(write_burst(5, addr, 1));
    fork
      begin
        repeat (60) @(posedge clk);
        void'(read_burst(3, addr, 1));
      end
    join_none
  end
  repair_wait_idle(result);
  disable fork;
  check_result(result, location_word(`SL_REP_KIND_SPARE, sc, rank, bg, ba, 0), `SL_REP_OUT_DONE,
               "sparing with writes around the copy reads");
  wait_dram_idle();
  for (int t = 30; t < 3800; t += 157)
    void'(read_burst(2, address_at(sc, rank, bg, ba, t / 128, t % 128), 1));
  wait_idle();
endtask

// Reads of X in every cycle from before its copy read to after its copy write, with the reserve
// rows holding other data (copy-window switches COPY_WRITE_AT_DECODE and REDIRECT_AT_INSERT)
task automatic test_repair_read_at_copy_decode();
  bit [31:0] result;
  int sc = 1, rank = 0, bg = 7, ba = 3, row = 5;
  int bank = bg * 4 + ba;
  int lender, staged;
  repair_boot(5, 5, 6);
  preload_row(sc, rank, bg, ba, row);
  model.spare.redirect(bank, row, lender, staged);
  for (int col = 0; col < 128; col++) begin
    bit [30:0] fold = fold_address(rank[0], lender[4:2], lender[1:0], staged[17:0], col[6:0]);
    u_ddr1.storage[fold] = encode_line(random_line(), fold);
  end
  copy_seen_from  = ras_columns.size();
  copy_seen_index = -1;
  fork
    follow_copy_reads(sc, rank, bank);
  join_none
  expect_ppr(sc, rank, bg, ba, row);
  repair_request(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
  for (int col = 10; col < 128; col += 13) begin
    bit [39:0] addr = address_at(sc, rank, bg, ba, row, col);
    wait_copy_index(copy_index(row, col - 2));
    for (int i = 0; i < 60; i++) begin
      int port = i % 4;
      if (port_outstanding(port) < 8) void'(read_burst(port, addr, 1));
      @(posedge clk);
    end
  end
  repair_wait_idle(result);
  disable fork;
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, rank, bg, ba, row), `SL_REP_OUT_DONE,
               "PPR with reads around each copy");
  model.spare.ppr_valid = 0;
endtask

// Writes of X in every cycle around its copy write, then a read of X
task automatic test_repair_write_after_copy_insert();
  bit [31:0] result;
  int sc = 0, rank = 0, bg = 4, ba = 1, row = 22;
  int bank = bg * 4 + ba;
  repair_boot(5, 5, 6);
  preload_row(sc, rank, bg, ba, row);
  copy_seen_from  = ras_columns.size();
  copy_seen_index = -1;
  fork
    follow_copy_reads(sc, rank, bank);
  join_none
  expect_ppr(sc, rank, bg, ba, row);
  repair_request(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
  for (int col = 7; col < 128; col += 17) begin
    bit [39:0] addr = address_at(sc, rank, bg, ba, row, col);
    wait_copy_index(copy_index(row, col - 1));
    for (int i = 0; i < 40; i++) begin
      if (port_outstanding(4) < 8) void'(write_burst(4, addr, 1, 5, 1, (i % 3) ? 100 : 40));
      @(posedge clk);
    end
    void'(read_burst(5, addr, 1));
  end
  repair_wait_idle(result);
  disable fork;
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, rank, bg, ba, row), `SL_REP_OUT_DONE,
               "PPR with writes around each copy write");
  model.spare.ppr_valid = 0;
  wait_dram_idle();
  read_row_back(2, sc, rank, bg, ba, row);
endtask

// A bank copy while other ports keep the subchannel's write queue full with writes to other
// banks, then reads of every line of the spared bank (copy-window switch RESERVE)
task automatic test_repair_copy_full_write_queue();
  bit [31:0] result;
  int sc = 1, rank = 1, bg = 1, ba = 1;
  repair_boot(5, 5, 1);
  for (int r = 0; r < 31; r++) preload_row(sc, rank, bg, ba, r);
  expect_spare(sc, rank, bg, ba);
  fork
    rank_traffic(0, sc, 0, 100000, 100);
    rank_traffic(1, sc, 0, 100000, 100);
    rank_traffic(2, sc, 0, 100000, 100);
    rank_traffic(3, sc, 0, 100000, 100);
    rank_traffic(4, sc, 0, 100000, 100);
    rank_traffic(5, sc, 0, 100000, 100);
  join_none
  repeat (300) @(posedge clk);
  repair_request(`SL_REP_KIND_SPARE, sc, rank, bg, ba);
  repair_wait_idle(result);
  disable fork;
  check_result(result, location_word(`SL_REP_KIND_SPARE, sc, rank, bg, ba, 0), `SL_REP_OUT_DONE,
               "sparing under a full write queue");
  wait_dram_idle();
  for (int r = 0; r < 31; r++) read_row_back(2, sc, rank, bg, ba, r);
endtask

// The scrubber's read of X just before X's copy read in a PPR, a host write to X after the
// redirect, then the sequence, the copy back and a read of X (copy-window switch
// SCRUB_DROP_ON_COPY)
task automatic test_repair_scrub_writeback_during_copy();
  bit [31:0] result;
  int sc = 0, rank = 0, bg = 0, ba = 2, row = 0;
  bit [39:0] x = address_at(sc, rank, bg, ba, row, 64);
  repair_boot(5, 5, 2);
  preload_row(sc, rank, bg, ba, row);
  corrupt_reads(x, 4, 64'h1111_1111_1111_1111);
  csr_write(`SL_CSR_SCRUB_INTERVAL, 1);
  model.scrub_wb_drops_known = 0;
  expect_ppr(sc, rank, bg, ba, row);
  copy_seen_from  = ras_columns.size();
  copy_seen_index = -1;
  fork
    follow_copy_reads(sc, rank, bank_index(rank, bg, ba));
  join_none
  // The scrub pass reaches row 0 of bank 2 at once, alongside the copy of the row
  csr_write(`SL_CSR_RAS_CFG, ras_cfg | (32'h1 << `SL_RAS_CFG_SCRUB_EN));
  repair_request(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
  wait_copy_index(copy_index(row, 70));
  void'(write_burst(5, x, 1));
  repair_wait_idle(result);
  disable fork;
  csr_write(`SL_CSR_RAS_CFG, ras_cfg);
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, rank, bg, ba, row), `SL_REP_OUT_DONE,
               "PPR beside the scrubber");
  model.spare.ppr_valid = 0;
  wait_dram_idle();
  read_row_back(2, sc, rank, bg, ba, row);
endtask

// Reads of the target row queued behind other traffic when its copy ends, one with an
// uncorrectable first decode; the sequence starts only after they complete
task automatic test_repair_ppr_queued_read_of_row();
  bit [31:0] result;
  int sc = 1, rank = 1, bg = 6, ba = 2, row = 11;
  sl_tb_burst reads[$];
  repair_boot(5, 5, 1);
  preload_row(sc, rank, bg, ba, row);
  corrupt_reads(address_at(sc, rank, bg, ba, row, 127), sl_tb_bad_device0, sl_tb_poison_pattern0,
                1);
  corrupt_reads(address_at(sc, rank, bg, ba, row, 127), sl_tb_bad_device1, sl_tb_poison_pattern1,
                1);
  expect_ppr(sc, rank, bg, ba, row);
  copy_seen_from  = ras_columns.size();
  copy_seen_index = -1;
  fork
    follow_copy_reads(sc, rank, bank_index(rank, bg, ba));
    rank_traffic(0, sc, rank, 3000, 50);
    rank_traffic(1, sc, rank, 3000, 50);
  join_none
  repair_request(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
  wait_copy_index(copy_index(row, 120));
  for (int col = 121; col < 128; col++)
    reads.push_back(read_burst(5, address_at(sc, rank, bg, ba, row, col), 1));
  foreach (reads[i]) wait_done(reads[i]);
  foreach (reads[i])
    check(
        u_ddr1.ppr_log.size() == 0 || reads[i].t_done < u_ddr1.ppr_log[0].start, $sformatf(
        "%s done at cycle %0d after the PPR sequence started", reads[i].describe(), reads[i].t_done
        ));
  repair_wait_idle(result);
  disable fork;
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, rank, bg, ba, row), `SL_REP_OUT_DONE,
               "PPR with queued reads of its row");
  model.spare.ppr_valid = 0;
  wait_dram_idle();
  read_row_back(2, sc, rank, bg, ba, row);
endtask

// ---------------------------------------------------------------------------
// Automatic bank sparing under random traffic

// Many failing rows of one bank on one device make it a sparing candidate; random traffic from
// all six ports runs during the copy, then every line of the bank is read
task automatic test_repair_auto_spare_random();
  bit [31:0] result;
  bit [31:0] thresholds = `SL_REP_THRESH_RESET;
  int sc = 0, rank = 0, bg = 5, ba = 1;
  bit [39:0] span;
  thresholds[`SL_REP_THRESH_PPR] = 1;
  thresholds[`SL_REP_THRESH_BANK] = 4;
  repair_cfg = 32'h1 << `SL_REP_CFG_SPARE_EN;
  repair_boot(5, 5, 1, thresholds);
  u_ddr0.fault_bank_rows(bank_index(rank, bg, ba), 2, 64'h0F0F_0F0F_0F0F_0F0F, 3, 6, 4);
  expect_spare(sc, rank, bg, ba);
  span = 40'h1 << model.map.range_bits();
  fork
    random_traffic(0, 150, 50, 40'h0, span);
    random_traffic(1, 150, 50, 40'h0, span);
    random_traffic(2, 150, 50, 40'h0, span);
    random_traffic(3, 150, 50, 40'h0, span);
    random_traffic(4, 150, 50, 40'h0, span);
    random_traffic(5, 150, 50, 40'h0, span);
    for (int i = 0; i < 6; i++) begin
      void'(read_burst(2, address_at(sc, rank, bg, ba, 3 + 4 * i, 0), 1));
      repeat (100) @(posedge clk);
    end
  join
  repair_wait_idle(result, 800000);
  check_result(result, location_word(`SL_REP_KIND_SPARE, sc, rank, bg, ba, 0), `SL_REP_OUT_DONE,
               "automatic sparing");
  check(result[`SL_REP_LOC_AUTO], "automatic sparing not flagged AUTO");
  model.repair.bank_spared(sc, rank, bg * 4 + ba);
  wait_dram_idle();
  for (int r = 0; r < model.spare.reserve_first(); r++) read_row_back(2, sc, rank, bg, ba, r);
  model.copy_rows.delete();
  ras_settle();
  check_ras_registers("after the automatic sparing");
  check_repair_status("after the automatic sparing", sc * 64 + rank * 32 + bg * 4 + ba);
  repair_cfg = `SL_REP_CFG_RESET;
endtask

// ---------------------------------------------------------------------------
// Streaming latency with a bank copy in progress

// The load of top_stream_latency while a bank of rank 1 is spared at the reset pace; streaming
// bursts to a line of that bank that was still waiting for its copy are not held to the target
task automatic test_stream_latency_copy();
  int cycles = 60000;
  int period = 27;
  int sc = 0, rank = 1, bg = 6, ba = 3;
  int excused = 0;
  int behind = 0;
  int worst = 0;
  int worst_copied = 0;
  int worst_behind = 0;
  longint held_until[4] = '{0, 0, 0, 0};
  bit [31:0] status;
  void'($value$plusargs("CYCLES=%d", cycles));
  program_stream_maintenance();
  model.spare.reserve_j = 5;
  model.spare.row_bits  = model.map.row_bits;
  apply_reset();
  boot();
  ras_monitor_start();
  csr_write(`SL_CSR_PPR_RES, 32'hFFFF_FFFF);
  expect_spare(sc, rank, bg, ba);
  repair_request(`SL_REP_KIND_SPARE, sc, rank, bg, ba);
  wait_repair_busy();
  fork
    begin
      fork
        stream_source(0, 40'h100_0000, period, cycles / period);
        stream_source(1, 40'h100_0000, period, cycles / period);
        stream_source(2, 40'h100_0000, period, cycles / period);
        stream_source(3, 40'h100_0000, period, cycles / period);
      join
    end
    row_miss_stream(4, 1, 50);
    row_miss_stream(4, 0, 50);
    row_miss_stream(5, 1, 50);
    row_miss_stream(5, 0, 50);
    count_address_valid();
    alternate_debit_cap();
  join_any
  disable fork;
  wait_idle();
  csr_read(`SL_CSR_REP_STATUS, status);
  check(status[`SL_REP_STATUS_BUSY], "the bank copy ended before the streaming run");
  // A burst to the bank being copied may meet a locked line, and a later burst of its port
  // accepted before that one's first data waits behind it
  foreach (stream_bursts[i]) begin
    sl_tb_burst b = stream_bursts[i];
    bit locked = 0;
    for (bit [33:0] line = b.addr[39:6]; line <= (b.addr + 255) >> 6; line++) begin
      int line_sc, line_rank, line_bg, line_ba, line_row, col;
      model.map.decode(line, line_sc, line_rank, line_bg, line_ba, line_row, col);
      if (line_sc == sc && line_rank == rank && line_bg == bg && line_ba == ba) locked = 1;
    end
    if (locked) begin
      excused++;
      if (b.latency > worst_copied) worst_copied = b.latency;
      if (b.t_first_valid > held_until[b.port]) held_until[b.port] = b.t_first_valid;
    end else if (b.t_accept < held_until[b.port]) begin
      behind++;
      if (b.latency > worst_behind) worst_behind = b.latency;
    end else if (b.latency > worst) worst = b.latency;
  end
  $display(
      "[tb] streaming requests %0d, worst AR-to-first-R latency %0d cycles with a bank copy in progress (target 192)",
      model.streaming_count, worst);
  $display(
      "[tb] not held to the target: %0d bursts to the bank being copied (worst %0d), %0d bursts behind them on their port (worst %0d)",
      excused, worst_copied, behind, worst_behind);
  check(model.streaming_count > 0, "no streaming request measured");
  check(worst <= 192, $sformatf(
        "streaming latency %0d cycles with a bank copy in progress exceeds 192", worst));
  report_stream_misses();
  report_maintenance();
endtask

// ---------------------------------------------------------------------------

task automatic run_repair_test(string name, output bit found);
  found = 1;
  // Each test in a fork of its own, so that Verilator makes it a separate coroutine
  case (name)
    "repair_model_selfcheck":
    fork
      test_repair_model_selfcheck();
    join
    "repair_sw_requests":
    fork
      test_repair_sw_requests();
    join
    "repair_refuse_no_reserve":
    fork
      test_repair_refuse_no_reserve();
    join
    "repair_refuse_spared_rank":
    fork
      test_repair_refuse_spared_rank();
    join
    "repair_refuse_debit_room":
    fork
      test_repair_refuse_debit_room();
    join
    "repair_spare_restore":
    fork
      test_repair_spare_restore();
    join
    "repair_copy_forward_full_write":
    fork
      test_repair_copy_forward_full_write();
    join
    "repair_copy_forward_partial_write":
    fork
      test_repair_copy_forward_partial_write();
    join
    "repair_copy_uncorrectable_poison":
    fork
      test_repair_copy_uncorrectable_poison();
    join
    "repair_reset_mid_copy":
    fork
      test_repair_reset_mid_copy();
    join
    "repair_reset_mid_sequence":
    fork
      test_repair_reset_mid_sequence();
    join
    "repair_ppr_other_rank_saturated":
    fork
      test_repair_ppr_other_rank_saturated();
    join
    "repair_ppr_auto_frame_end":
    fork
      test_repair_ppr_auto_frame_end();
    join
    "repair_auto_window_wait":
    fork
      test_repair_auto_window_wait();
    join
    "repair_fifo_full":
    fork
      test_repair_fifo_full();
    join
    "repair_window_each_step":
    fork
      test_repair_window_each_step();
    join
    "repair_lock_write_during_copy":
    fork
      test_repair_lock_write_during_copy();
    join
    "repair_read_at_copy_decode":
    fork
      test_repair_read_at_copy_decode();
    join
    "repair_write_after_copy_insert":
    fork
      test_repair_write_after_copy_insert();
    join
    "repair_copy_full_write_queue":
    fork
      test_repair_copy_full_write_queue();
    join
    "repair_scrub_writeback_during_copy":
    fork
      test_repair_scrub_writeback_during_copy();
    join
    "repair_ppr_queued_read_of_row":
    fork
      test_repair_ppr_queued_read_of_row();
    join
    "repair_auto_spare_random":
    fork
      test_repair_auto_spare_random();
    join
    "stream_latency_copy":
    fork
      test_stream_latency_copy();
    join
    default: found = 0;
  endcase
endtask
