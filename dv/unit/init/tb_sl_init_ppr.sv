// Unit testbench for the PPR sequence of sl_init: step order, waits, target, holds
`timescale 1ns / 1ps
`include "sl_defs.vh"

module tb_sl_init_ppr;

  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  logic hold, start, sc, rank;
  logic [ 2:0] bg;
  logic [ 1:0] ba;
  logic [17:0] row;
  logic quiet_out, done_out;
  logic [31:0] ppr_cfg;
  logic [16*32-1:0] ppr_step;
  logic [1:0] hold_out, cmd_valid, quiet_in, cmd_done;
  logic rank_out;
  logic [3:0] cmd_out;
  logic [2:0] bg_out;
  logic [1:0] ba_out;
  logic [17:0] row_out;
  logic [15:0] payload_out;
  logic [3:0] quiesce_hold;

  sl_init dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_enable    (1'b1),
      .phy_ready      (1'b1),
      .init_start     (1'b0),
      .cfg_init_cfg   (32'd0),
      .step_idx       (),
      .step_word0     (32'd0),
      .step_word1     (32'd0),
      .init_busy      (),
      .init_done      (),
      .m_init_valid   (),
      .m_init_cmd     (),
      .m_init_cs      (),
      .m_init_ab      (),
      .m_init_payload (),
      .s_ppr_hold     (hold),
      .s_ppr_start    (start),
      .s_ppr_sc       (sc),
      .s_ppr_rank     (rank),
      .s_ppr_bg       (bg),
      .s_ppr_ba       (ba),
      .s_ppr_row      (row),
      .m_ppr_quiet    (quiet_out),
      .m_ppr_done     (done_out),
      .cfg_ppr_cfg    (ppr_cfg),
      .cfg_ppr_step   (ppr_step),
      .m_ppr_hold     (hold_out),
      .m_ppr_rank     (rank_out),
      .m_ppr_cmd_valid(cmd_valid),
      .m_ppr_cmd      (cmd_out),
      .m_ppr_bg       (bg_out),
      .m_ppr_ba       (ba_out),
      .m_ppr_row      (row_out),
      .m_ppr_payload  (payload_out),
      .s_ppr_quiet    (quiet_in),
      .s_ppr_cmd_done (cmd_done),
      .m_quiesce_hold (quiesce_hold)
  );

  int errors = 0;
  int checks = 0;
  int now = 0;
  int commands = 0;

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("%0t ERROR cycle %0d: %s", $time, now, message);
  endtask

  task automatic check(bit ok, string message);
    checks++;
    if (!ok) fail(message);
  endtask

  always @(posedge clk) begin
    now <= now + 1;
    if (now > WATCHDOG) begin
      $display("TEST FAILED errors=%0d checks=%0d (watchdog)", errors + 1, checks);
      $finish;
    end
  end

  // Scheduler stand-in: quiet after a delay, each command issued after a delay
  int done_lat_max = 6;
  int pending_done = -1;
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_in <= 2'b00;
      cmd_done <= 2'b00;
      pending_done = -1;
    end else begin
      quiet_in <= hold_out;
      cmd_done <= 2'b00;
      if ((cmd_valid != 0) && pending_done < 0 && cmd_done == 0)
        pending_done = now + ($urandom % done_lat_max);
      if (pending_done >= 0 && now >= pending_done) begin
        cmd_done <= cmd_valid;
        pending_done = -1;
      end
    end
  end

  // Expected commands of the table, and the cycle each may first appear
  int exp_cmd[$];
  int exp_payload[$];
  int exp_wait[$];
  int earliest;
  int done_seen;
  int last_issue;

  always @(negedge clk) begin
    if (rst_n) begin
      check(cmd_valid == 0 || cmd_valid == (2'b01 << sc), "command to the other subchannel");
      check(hold_out == 0 || hold_out == (2'b01 << sc), "hold of the other subchannel");
      check(quiesce_hold == (hold_out[sc] ? (4'b0001 << (2 * sc + rank)) : 4'b0000),
            "quiesce hold of the rank");
      if (cmd_valid != 0) begin
        check(hold_out[sc], "command without the hold");
        check(exp_cmd.size() > 0, "command beyond the table");
        if (exp_cmd.size() > 0) begin
          check(cmd_out == exp_cmd[0] && payload_out == exp_payload[0],
                "command or payload of the step");
          check(bg_out == bg && ba_out == ba && row_out == row && rank_out == rank,
                "target of the command");
        end
        if (last_issue != now - 1)
          check(now == earliest, $sformatf("command at %0d, expected at %0d", now, earliest));
        last_issue = now;
      end
    end
  end

  // Walk of the expected table at each issued command (done) and each pure wait
  always @(posedge clk) begin
    if (rst_n && (cmd_done & cmd_valid) != 0) begin
      commands++;
      earliest = now + exp_wait[0] + 2;
      void'(exp_cmd.pop_front());
      void'(exp_payload.pop_front());
      void'(exp_wait.pop_front());
      // Pure waits that follow take WAIT + 2 cycles each before the next issue
      while (exp_cmd.size() > 0 && !(exp_cmd[0] inside {`SL_CMD_MRW, `SL_CMD_ACT, `SL_CMD_PRE})) begin
        earliest += exp_wait[0] + 2;
        void'(exp_cmd.pop_front());
        void'(exp_payload.pop_front());
        void'(exp_wait.pop_front());
      end
    end
    if (rst_n && done_out) done_seen = now;
  end

  task automatic run(int steps_field, int cmd_pct, int wait_max);
    int steps, t_start, t_expect;
    steps   = steps_field > 8 ? 8 : steps_field;
    ppr_cfg = steps_field;
    exp_cmd.delete();
    exp_payload.delete();
    exp_wait.delete();
    for (int s = 0; s < 8; s++) begin
      int c, w;
      c = ($urandom % 100 < cmd_pct) ? ((($urandom % 3) == 0) ? `SL_CMD_MRW : (($urandom % 2) ? `SL_CMD_ACT : `SL_CMD_PRE)) :
          (($urandom % 2) ? `SL_CMD_NOP : `SL_CMD_REF);
      w = ($urandom % 4 == 0) ? 0 : $urandom % wait_max;
      ppr_step[64*s+:32] = {16'($urandom), 12'($urandom), 4'(c)};
      ppr_step[64*s+32+:32] = w;
      if (s < steps) begin
        exp_cmd.push_back(c);
        exp_payload.push_back(ppr_step[64*s+16+:16]);
        exp_wait.push_back(w);
      end
    end
    sc   = $urandom;
    rank = $urandom;
    bg   = $urandom;
    ba   = $urandom;
    row  = $urandom;
    @(negedge clk);
    hold = 1;
    while (!quiet_out) @(negedge clk);
    check(hold_out[sc], "hold reached the scheduler");
    start = 1;
    @(negedge clk);
    start = 0;
    t_start = now;
    // Leading pure waits
    earliest = t_start + 1;
    while (exp_cmd.size() > 0 && !(exp_cmd[0] inside {`SL_CMD_MRW, `SL_CMD_ACT, `SL_CMD_PRE})) begin
      earliest += exp_wait[0] + 2;
      void'(exp_cmd.pop_front());
      void'(exp_payload.pop_front());
      void'(exp_wait.pop_front());
    end
    last_issue = -10;
    done_seen  = -1;
    while (done_seen < 0) begin
      @(negedge clk);
      check(hold_out[sc] || done_seen >= 0, "hold dropped in the sequence");
    end
    check(exp_cmd.size() == 0, $sformatf("%0d steps not run", exp_cmd.size()));
    check(done_seen == earliest, $sformatf("done at %0d, expected at %0d", done_seen, earliest));
    hold = 0;
    repeat (3) @(negedge clk);
    check(hold_out == 0 && quiesce_hold == 0 && !quiet_out, "hold released");
  endtask

  initial begin
    hold = 0;
    start = 0;
    sc = 0;
    rank = 0;
    bg = 0;
    ba = 0;
    row = 0;
    ppr_cfg = 0;
    ppr_step = '0;
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    repeat (3) @(negedge clk);
    run(0, 50, 10);
    run(1, 100, 10);
    for (int k = 0; k < 20; k++) run(8, 70, (k % 4 == 3) ? 300 : 20);
    run(15, 60, 10);
    done_lat_max = 1;
    for (int k = 0; k < 5; k++) run(8, 100, 3);
    $display("commands checked %0d", commands);
    if (commands == 0) fail("no command was checked");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
      $error("sl_init PPR test failed");
    end
    $finish;
  end

endmodule
