// Age cap in the scheduler: an urgent streaming read issues its RD within the
// terms of the worst case of the specification that follow the urgency, less
// the forced refresh, victim refresh and maintenance hand-over terms
//
// Commands are always legal here, so the timing of the DRAM is not part of
// the proof, and there is no refresh, RFM, victim refresh, row-hammer hold or
// decode error. Configuration is at its reset values.

`include "sl_defs.vh"

module sched_agecap #(
    parameter integer BOUND = 44
) (
    `include "sched_ports.svh"
);

  `include "sched_env.svh"
  `include "sched_inv.svh"

  // BOUND comes from the .sby, so that it can follow the latency table
  localparam WAIT_W = 7;

  always @(*) begin
    assume (cfg_sched0 == `SL_SCHED_CFG0_RESET);
    assume (cfg_sched1 == `SL_SCHED_CFG1_RESET);
    assume (cfg_sched2 == `SL_SCHED_CFG2_RESET);
    assume (cfg_tim4 == `SL_TIM4_RESET);
    assume (cfg_ras == `SL_RAS_CFG_RESET);
    assume (&bank_act_ok && &bank_rd_ok && &bank_wr_ok && &bank_pre_ok);
    assume (rh_act_hold == 0 && rh_agg_valid == 0);
    assume (dec_result == `SL_ECC_OK);
  end

  // One streaming host read that goes to the DRAM
  reg r_valid_reg;
  reg r_done_reg;
  reg [`SL_RQ_IDX_W-1:0] r_idx_reg;
  reg [WAIT_W-1:0] r_wait_reg;

  wire r_issue = rd_cmd && !m_col_tag[`SL_TAG_RMW] && (m_col_tag[`SL_RQ_IDX_W-1:0] == r_idx_reg);
  wire r_aged = u_sched.u_rq.aged_reg[r_idx_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      r_done_reg  <= 1'b0;
      r_wait_reg  <= {WAIT_W{1'b0}};
    end else if (!r_valid_reg) begin
      if (ins_read && ins_stream && (ins_port < `SL_REQ_SCRUB) && !u_sched.wq_ins_fwd && pick_a) begin
        r_valid_reg <= 1'b1;
        r_idx_reg   <= u_sched.rq_free_idx;
      end
    end else if (!r_done_reg) begin
      if (r_issue) r_done_reg <= 1'b1;
      else if (r_aged && r_wait_reg != {WAIT_W{1'b1}}) r_wait_reg <= r_wait_reg + 1'b1;
    end
  end

  always @(*) begin
    if (rst_n) a_aged_issue : assert (r_wait_reg <= BOUND);
  end

endmodule
