// Unit testbench of the RAM wrapper: the macro build against the behavioural
// build, for every shape the design instantiates

`timescale 1ns / 1ps
`include "sl_defs.vh"

module tb_sl_ram;

  localparam int MG_WORD_W = `SL_MG_ENTRIES * (`SL_ROW_W + `SL_MG_CNT_W);

  logic clk = 1'b0;
  logic start;
  int cycles;
  logic [2:0] done;
  int checks[3];
  int errors[3];

  always #1.25 clk = ~clk;

  // Return buffer half, write-data buffer half, Misra-Gries table
  tb_sl_ram_pair #(
      .DEPTH (`SL_RTN_DEPTH),
      .ADDR_W(`SL_RTN_SLOT_W),
      .DATA_W(`SL_HALF_W),
      .BYTE_W(8)
  ) u_rtn (
      .clk   (clk),
      .start (start),
      .cycles(cycles),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  tb_sl_ram_pair #(
      .DEPTH (`SL_WQ_DEPTH),
      .ADDR_W(`SL_WQ_IDX_W),
      .DATA_W(`SL_HALF_W),
      .BYTE_W(8)
  ) u_wbuf (
      .clk   (clk),
      .start (start),
      .cycles(cycles),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  tb_sl_ram_pair #(
      .DEPTH (`SL_NUM_BANKS),
      .ADDR_W(`SL_BANK_W),
      .DATA_W(MG_WORD_W),
      .BYTE_W(MG_WORD_W)
  ) u_mg (
      .clk   (clk),
      .start (start),
      .cycles(cycles),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  initial begin
    int total_checks;
    int total_errors;
    bit short_run;

    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    start = 1'b0;
    repeat (4) @(posedge clk);
    start = 1'b1;
    fork
      wait (&done);
      begin
        repeat (cycles + 1000) @(posedge clk);
        $error("watchdog: the stimulus did not finish");
      end
    join_any
    disable fork;

    total_checks = 0;
    total_errors = 0;
    short_run = 1'b0;
    for (int i = 0; i < 3; i++) begin
      total_checks += checks[i];
      total_errors += errors[i];
      if (checks[i] < cycles) short_run = 1'b1;
    end
    if (u_rtn.collisions == 0 || u_wbuf.collisions == 0 || u_mg.collisions == 0) begin
      $display("TEST FAILED: a shape saw no read meeting a write");
    end else if (u_rtn.holds == 0 || u_wbuf.holds == 0 || u_mg.holds == 0) begin
      $display("TEST FAILED: a shape saw no cycle without a read");
    end else if (short_run || !(&done)) begin
      $display("TEST FAILED: a shape compared fewer than %0d cycles", cycles);
    end else if (total_errors != 0) begin
      $display("TEST FAILED: %0d mismatches", total_errors);
    end else begin
      $display("TEST PASSED checks=%0d", total_checks);
    end
    $finish;
  end

endmodule

// The behavioural build by default, the macro build for the two u_macro instances
config cfg_sl_ram;
  design work.tb_sl_ram;
  default liblist work ram_behav;
  instance tb_sl_ram.u_rtn.u_macro liblist ram_macro;
  instance tb_sl_ram.u_wbuf.u_macro liblist ram_macro;
  instance tb_sl_ram.u_mg.u_macro liblist ram_macro;
endconfig
