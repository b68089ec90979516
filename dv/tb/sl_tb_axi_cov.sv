// Functional coverage of R-channel stalls across the six ports

`include "sl_defs.vh"

module sl_tb_axi_cov (
    input logic                     clk,
    input logic                     rst_n,
    input logic [`SL_NUM_PORTS-1:0] rvalid,
    input logic [`SL_NUM_PORTS-1:0] rready
);

  // A port counts as stalled after this many cycles of rvalid without rready
  localparam int STALL_CYCLES = 32;

  int stall_count[`SL_NUM_PORTS];

  covergroup cg_r_stall with function sample (int port);
    cp_stalled_port_while_others_run: coverpoint port {bins port[] = {[0 : `SL_NUM_PORTS - 1]};}
  endgroup

  cg_r_stall r_stall_cg = new;

  always @(posedge clk) begin
    logic [`SL_NUM_PORTS-1:0] moving;
    moving = rvalid & rready;
    for (int p = 0; p < `SL_NUM_PORTS; p++) begin
      if (!rst_n || !rvalid[p] || rready[p]) stall_count[p] = 0;
      else if (stall_count[p] < STALL_CYCLES) stall_count[p]++;
      if (rst_n && stall_count[p] == STALL_CYCLES && |(moving & ~(1 << p))) r_stall_cg.sample(p);
    end
  end

endmodule
