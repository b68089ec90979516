// Write-queue occupancy of each scheduler, for the tests that hold the queue full

`timescale 1ns / 1ps

`include "sl_defs.vh"

package sl_tb_wq_pkg;
  // By instance path, so that no instance needs a process of its own to take a number
  int peak[string];
  longint full_cycles[string];
  longint tight_cycles[string];
endpackage

module sl_tb_wq_watch (
    input logic                    clk,
    input logic                    rst_n,
    input logic [`SL_WQ_CNT_W-1:0] wq_count
);

  import sl_tb_wq_pkg::*;

  string path = "";

  // Tight means fewer than three free entries, where a scrub write-back is dropped
  always @(posedge clk) begin
    if (path == "") begin
      path = $sformatf("%m");
      peak[path] = 0;
      full_cycles[path] = 0;
      tight_cycles[path] = 0;
    end
    if (rst_n === 1'b1) begin
      if (wq_count > peak[path]) peak[path] = wq_count;
      if (wq_count == `SL_WQ_DEPTH) full_cycles[path]++;
      if (`SL_WQ_DEPTH - wq_count < 3) tight_cycles[path]++;
    end
  end

endmodule

bind sl_sched sl_tb_wq_watch u_tb_wq_watch (
    .clk     (clk),
    .rst_n   (rst_n),
    .wq_count(wq_count)
);
