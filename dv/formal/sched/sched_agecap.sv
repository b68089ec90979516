// Age cap in the scheduler: an urgent streaming read issues its RD within the
// terms of the worst case of the specification that follow the urgency, less
// the forced refresh, victim refresh and maintenance hand-over terms
//
// Every command is legal here, and there is no refresh, RFM, victim refresh,
// row-hammer hold or decode error. STREAM_CAP and the timing values are the
// smallest the registers allow, so that a read turns urgent one cycle after
// it enters the queue and the bound is short enough for the bounded check to
// pass it.

`include "sl_defs.vh"

module sched_agecap (
    `include "sched_ports.svh"
);

  `include "sched_env.svh"
  `include "sched_inv.svh"

  // Configuration
  localparam integer STREAM_CAP = 0;
  localparam integer T_RCD = 1;
  localparam integer T_RP = 1;
  localparam integer T_WR = 1;
  localparam integer T_RRD_S = 1;
  localparam integer T_FAW = 1;
  localparam integer T_RTR = 2;
  localparam integer T_WL = 3;

  // Terms of the worst case from the urgency on. The scheduler sees none of
  // the DRAM timing but WL, because the bank legality is tied true, so these
  // terms only size the bound. The pick needs two cycles from one command of
  // a read to its next (its bank state is registered), so every timing term
  // counts at least 2 here, as tRP and tRCD cover those cycles at the reset
  // values. The ACT window counts at least the cycle that an ACT of another
  // request to the rank costs, and the column slot counts a column command of
  // another request issued just before the read's RD is legal (RTR - 1). The
  // REF offer of the column term is maintenance, which is tied off.
  localparam integer PICK = 2;
  localparam integer WR_PICKED = 1;
  localparam integer WR_RECOVERY = ((T_WR > PICK) ? T_WR : PICK) + ((T_RP > PICK) ? T_RP : PICK);
  localparam integer ACT_WINDOW = (T_FAW > 3 * T_RRD_S + 1) ? T_FAW - 3 * T_RRD_S : 1;
  localparam integer ACT_TO_RD = (T_RCD > PICK) ? T_RCD : PICK;
  localparam integer COLUMN_SLOT = 2 * T_RTR + (T_RTR - 1);
  localparam integer BOUND = WR_PICKED + WR_RECOVERY + ACT_WINDOW + ACT_TO_RD + COLUMN_SLOT;
  localparam WAIT_W = 7;

  always @(*) begin
    assume (cfg_sched0 == `SL_SCHED_CFG0_RESET);
    assume (cfg_sched1[31:12] == `SL_SCHED_CFG1_RESET >> 12);
    assume (cfg_sched1[`SL_SCHED_STREAM_CAP] == STREAM_CAP);
    assume (cfg_sched2 == `SL_SCHED_CFG2_RESET);
    assume (cfg_tim4[31:8] == `SL_TIM4_RESET >> 8);
    assume (cfg_tim4[`SL_TIM4_WL] == T_WL);
    assume (cfg_ras == `SL_RAS_CFG_RESET);
    assume (&bank_act_ok && &bank_rd_ok && &bank_wr_ok && &bank_pre_ok && &bank_rd_near);
    assume (rh_act_hold == 0 && rh_agg_valid == 0);
    assume (dec_result == `SL_ECC_OK);
  end

  // Streaming traffic of the worst case. The table counts two older urgent
  // reads to the same row of the bank, so the streaming reads to a bank read
  // one row, and at most three of them wait for their RD at a time.
  integer k;
  reg [`SL_RQ_CNT_W-1:0] stream_waiting;

  always @(*) begin
    stream_waiting = {`SL_RQ_CNT_W{1'b0}};
    for (k = 0; k < RN; k = k + 1)
    stream_waiting = stream_waiting + (u_sched.u_rq.stream_reg[k] & u_sched.u_rq.wait_vec[k]);
  end

  always @(*) begin
    if (ins_read && ins_stream) begin
      assume (ins_row[0] == held_a[ins_bank[0]]);
      assume (stream_waiting < 3);
    end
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
