// Unit testbench for sl_init: step tables, waits, NOP steps, restarts and refused starts
`timescale 1ns / 1ps
`include "sl_defs.vh"

module tb_sl_init;

  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  logic ctrl_enable, phy_ready, init_start;
  logic [31:0] init_cfg;
  logic [`SL_INIT_IDX_W-1:0] step_idx;
  logic [31:0] table0[`SL_INIT_STEPS];
  logic [31:0] table1[`SL_INIT_STEPS];
  logic busy, done, valid, ab;
  logic [`SL_DFI_CMD_W-1:0] cmd;
  logic [`SL_DFI_CS_W-1:0] cs;
  logic [`SL_DFI_PAYLOAD_W-1:0] payload;

  sl_init dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_enable    (ctrl_enable),
      .phy_ready      (phy_ready),
      .init_start     (init_start),
      .cfg_init_cfg   (init_cfg),
      .step_idx       (step_idx),
      .step_word0     (table0[step_idx]),
      .step_word1     (table1[step_idx]),
      .init_busy      (busy),
      .init_done      (done),
      .m_init_valid   (valid),
      .m_init_cmd     (cmd),
      .m_init_cs      (cs),
      .m_init_ab      (ab),
      .m_init_payload (payload),
      .s_ppr_hold     (1'b0),
      .s_ppr_start    (1'b0),
      .s_ppr_sc       (1'b0),
      .s_ppr_rank     (1'b0),
      .s_ppr_bg       (3'd0),
      .s_ppr_ba       (2'd0),
      .s_ppr_row      (18'd0),
      .m_ppr_quiet    (),
      .m_ppr_done     (),
      .cfg_ppr_cfg    (32'd0),
      .cfg_ppr_step   (512'd0),
      .m_ppr_hold     (),
      .m_ppr_rank     (),
      .m_ppr_cmd_valid(),
      .m_ppr_cmd      (),
      .m_ppr_bg       (),
      .m_ppr_ba       (),
      .m_ppr_row      (),
      .m_ppr_payload  (),
      .s_ppr_quiet    (2'b00),
      .s_ppr_cmd_done (2'b00),
      .m_quiesce_hold ()
  );

  // Expected command per cycle {cmd, cs, ab, payload}
  logic [22:0] exp_cmd[int];
  int now;
  int busy_from, busy_to, done_from;
  bit done_model;
  int checks = 0;
  int errors = 0;
  int commands = 0;
  bit allow_bad;

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("%0t ERROR cycle %0d: %s", $time, now, message);
  endtask

  task automatic check_cycle();
    bit want_busy = (now >= busy_from) && (now <= busy_to);
    bit want_done;
    if (now == busy_from) done_model = 1'b0;
    if (now == done_from) done_model = 1'b1;
    want_done = done_model;
    checks++;
    if (busy !== want_busy) fail($sformatf("init_busy %b, expected %b", busy, want_busy));
    checks++;
    if (done !== want_done) fail($sformatf("init_done %b, expected %b", done, want_done));
    checks++;
    if (exp_cmd.exists(now)) begin
      commands++;
      if (valid !== 1'b1 || {cmd, cs, ab, payload} !== exp_cmd[now])
        fail($sformatf("command %b %h, expected %h", valid, {cmd, cs, ab, payload}, exp_cmd[now]));
    end else if (valid !== 1'b0 || cmd !== 0 || cs !== 0 || ab !== 0 || payload !== 0) begin
      fail("command while none expected");
    end
  endtask

  task automatic step();
    @(posedge clk);
    #0.1;
    now++;
    init_start = 1'b0;
    if (rst_n) check_cycle();
  endtask

  // Table of n random steps; nop_pct percent are NOP steps
  task automatic fill_table(int n, int nop_pct, int wait_max);
    for (int i = 0; i < `SL_INIT_STEPS; i++) begin
      int pick;
      logic [3:0] code;
      pick = $urandom_range(0, 5);
      code = (pick == 0) ? `SL_CMD_MRW : (pick == 1) ? `SL_CMD_MPC : (pick == 2) ? `SL_CMD_PRE :
          (pick == 3) ? `SL_CMD_REF : (pick == 4) ? `SL_CMD_SRX : `SL_CMD_SRE;
      if ($urandom_range(0, 99) < nop_pct) code = `SL_CMD_NOP;
      // Reserved bits are set at random, the sequencer must ignore them
      table0[i] = $urandom;
      table0[i][3:0] = code;
      table1[i] = $urandom;
      table1[i][15:0] = ($urandom_range(0, 9) == 0) ? $urandom_range(0, wait_max) :
          $urandom_range(0, 6);
    end
  endtask

  // Start at the current cycle and build the expected schedule
  task automatic start_run(int steps_field);
    int n = (steps_field > `SL_INIT_STEPS) ? `SL_INIT_STEPS : steps_field;
    int c = now + 2;
    init_cfg   = 32'($urandom) & ~32'h3F | 32'(steps_field);
    init_start = 1'b1;
    for (int i = 0; i < n; i++) begin
      if (table0[i][3:0] != `SL_CMD_NOP)
        exp_cmd[c] = {table0[i][3:0], table0[i][5:4], table0[i][8], table0[i][31:16]};
      c += table1[i][15:0] + 1;
    end
    busy_from = now + 1;
    busy_to   = c - 1;
    done_from = c;
  endtask

  task automatic run_to_done();
    while (now < done_from + 3) step();
  endtask

  // A start that must be ignored
  task automatic refused_start(string why);
    int before_from = busy_from;
    init_cfg   = 32'd4;
    init_start = 1'b1;
    $display("refused start: %s", why);
    step();
    if (busy_from != before_from) fail("model changed");
  endtask

  // Watchdog
  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED errors=%0d checks=%0d (watchdog)", errors + 1, checks);
      $error("watchdog");
      $finish;
    end
  end

  initial begin
    allow_bad = $test$plusargs("sl_init_allow_bad_start");
    now = 0;
    busy_from = -10;
    busy_to = -10;
    done_from = -10;
    done_model = 1'b0;
    ctrl_enable = 1'b0;
    phy_ready = 1'b0;
    init_start = 1'b0;
    init_cfg = '0;
    fill_table(32, 20, 50);
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    repeat (3) step();

    if (allow_bad) begin
      refused_start("phy not ready");
      repeat (5) step();
    end
    phy_ready = 1'b1;
    repeat (2) step();

    // Zero, one and 32 steps
    start_run(0);
    run_to_done();
    fill_table(32, 20, 40);
    start_run(1);
    run_to_done();
    for (int k = 0; k < 4; k++) begin
      fill_table(32, 25, (k == 3) ? 400 : 30);
      start_run(32);
      if (allow_bad && k == 1) begin
        repeat (5) step();
        refused_start("busy");
      end
      run_to_done();
    end

    // Oversized step count runs the whole table
    fill_table(32, 0, 10);
    start_run(40);
    run_to_done();

    // Refused while enabled, then a restart after done
    if (allow_bad) begin
      ctrl_enable = 1'b1;
      refused_start("controller enabled");
      ctrl_enable = 1'b0;
      step();
    end
    fill_table(32, 50, 20);
    start_run($urandom_range(2, 31));
    run_to_done();

    // Reset in the middle of a sequence, then a clean run
    fill_table(32, 10, 20);
    start_run(32);
    repeat (20) step();
    rst_n = 1'b0;
    repeat (2) step();
    exp_cmd.delete();
    busy_from = -10;
    busy_to = -10;
    done_from = -10;
    done_model = 1'b0;
    rst_n = 1'b1;
    repeat (3) step();
    start_run(7);
    run_to_done();

    $display("commands checked %0d", commands);
    if (commands == 0) fail("no command was checked");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
      $error("sl_init test failed");
    end
    $finish;
  end

endmodule
