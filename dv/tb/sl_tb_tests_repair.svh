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
  u_ddr1.silent = 1;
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

task automatic test_repair_model_selfcheck();
  model_command_t commands[$];
  model_command_t bad[$];
  int failures;
  int bank = 2 * 4 + 1;
  int errors_before;
  int command_count_before[16];
  apply_reset();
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
    u_ddr1.storage[u_ddr1.make_fold(bank, 16'h55, 9)] = encode_line('0, u_ddr1.make_fold(
                                                                    bank, 16'h55, 9));
    u_ddr1.silent = 1;
    foreach (commands[i])
    u_ddr1.row_command(commands[i].cmd, commands[i].cs, commands[i].bg, commands[i].ba,
                       commands[i].addr, commands[i].ab, commands[i].payload, commands[i].t);
    u_ddr1.silent = 0;
    check(u_ddr1.errors == errors_at_start, $sformatf(
          "device model: legal PPR sequence failed: %s", u_ddr1.silent_message));
    check(u_ddr1.ppr_log.size() == 1 && u_ddr1.ppr_log[0].bank == bank &&
              u_ddr1.ppr_log[0].row == 16'h55 && u_ddr1.ppr_log[0].finish == 1160,
          "device model: legal PPR sequence not logged with its row and end");
    check(!u_ddr1.row_has_fault(bank, 16'h55), "device model: repaired row keeps its fault");
    check(classify_image(u_ddr1.storage[u_ddr1.make_fold(bank, 16'h55, 9)], u_ddr1.make_fold(
                         bank, 16'h55, 9)) == 2, "device model: repaired row keeps its data");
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

task automatic run_repair_test(string name, output bit found);
  found = 1;
  // Each test in a fork of its own, so that Verilator makes it a separate coroutine
  case (name)
    "repair_model_selfcheck":
    fork
      test_repair_model_selfcheck();
    join
    default: found = 0;
  endcase
endtask
