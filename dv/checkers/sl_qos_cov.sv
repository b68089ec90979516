// Functional coverage of the channel arbiter

`include "sl_defs.vh"

module sl_qos_cov (
    input logic                     clk,
    input logic                     rst_n,
    input logic [`SL_NUM_PORTS-1:0] s_req_valid,
    input logic [`SL_NUM_PORTS-1:0] s_req_ready,
    input logic                     qos_commit_ack
);

  // Ports held back by the arbiter in the commit cycle
  int waiting;
  always_comb waiting = $countones(s_req_valid & ~s_req_ready);

  covergroup cg_qos with function sample (int ports_waiting);
    cp_commit_waiting: coverpoint ports_waiting {
      bins none = {0}; bins one = {1}; bins two_or_more = {[2 : `SL_NUM_PORTS]};
    }
  endgroup

  cg_qos qos_cg = new;

  always @(posedge clk) begin
    if (rst_n && qos_commit_ack) qos_cg.sample(waiting);
  end

endmodule

bind sl_qos sl_qos_cov u_qos_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_req_valid   (s_req_valid),
    .s_req_ready   (s_req_ready),
    .qos_commit_ack(qos_commit_ack)
);
