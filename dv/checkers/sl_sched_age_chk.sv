// Age-cap bound of the subchannel scheduler
module sl_sched_age_chk #(
    parameter integer AGE_BOUND = 136
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [  `SL_RQ_DEPTH-1:0] rq_valid,
    input logic [  `SL_RQ_DEPTH-1:0] rq_stream,
    input logic [  `SL_RQ_DEPTH-1:0] rq_aged,
    input logic [  `SL_RQ_DEPTH-1:0] rq_retried,
    input logic [2*`SL_RQ_DEPTH-1:0] rq_state,
    input logic [`SL_APB_DATA_W-1:0] cfg_sched0,
    input logic [`SL_APB_DATA_W-1:0] cfg_sched1,
    input logic [`SL_APB_DATA_W-1:0] cfg_sched2,
    input logic [`SL_APB_DATA_W-1:0] cfg_tim4
);

  localparam N = `SL_RQ_DEPTH;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam WAIT_W = 10;

  // The bound of the streaming-latency table holds for the reset settings, so
  // the check is off under any other and for a read that has been retried
  logic reset_settings;

  assign reset_settings = cfg_sched0 == `SL_SCHED_CFG0_RESET && cfg_sched1 == `SL_SCHED_CFG1_RESET &&
      cfg_sched2 == `SL_SCHED_CFG2_RESET && cfg_tim4 == `SL_TIM4_RESET;

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_entry
      logic [WAIT_W-1:0] waited;
      logic              waiting;

      assign waiting = rq_valid[i] && rq_stream[i] && rq_aged[i] && !rq_retried[i] &&
          rq_state[i*2+:2] == ST_WAIT;

      always_ff @(posedge clk) begin
        if (!rst_n || !waiting || !reset_settings) waited <= '0;
        else if (waited != '1) waited <= waited + 1'b1;
      end

      a_aged_issue :
      assert property (@(posedge clk) disable iff (!rst_n) waited <= AGE_BOUND);
    end
  endgenerate

endmodule
