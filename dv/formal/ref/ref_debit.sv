// Formal wrapper of sl_ref: the refresh debit against its cap

`include "sl_defs.vh"

module sl_ref_fv (
    input wire                  clk,
    input wire                  rst_in,
    input wire                  ctrl_enable,
    input wire                  ctrl_sr_req,
    input wire                  frame_sync,
    input wire                  m_ref_done,
    input wire [`SL_NUM_SB-1:0] rfm_pend
);

  localparam NR = `SL_NUM_RANKS;
  localparam DW = `SL_DEBIT_W;
  localparam TW = `SL_T_LONG_W;
  localparam LAT_W = 4;

  // Settings: symbolic, constant
  reg [`SL_APB_DATA_W-1:0] cfg_ref_cfg_reg;
  reg [`SL_APB_DATA_W-1:0] cfg_ref_window_reg;
  reg [`SL_APB_DATA_W-1:0] cfg_tim4_reg;
  reg [`SL_APB_DATA_W-1:0] cfg_tim5_reg;
  reg [`SL_APB_DATA_W-1:0] cfg_tim6_reg;
  reg [`SL_APB_DATA_W-1:0] cfg_map_cfg_reg;
  reg [         LAT_W-1:0] latency_reg;

  always @(posedge clk) begin
    cfg_ref_cfg_reg    <= cfg_ref_cfg_reg;
    cfg_ref_window_reg <= cfg_ref_window_reg;
    cfg_tim4_reg       <= cfg_tim4_reg;
    cfg_tim5_reg       <= cfg_tim5_reg;
    cfg_tim6_reg       <= cfg_tim6_reg;
    cfg_map_cfg_reg    <= cfg_map_cfg_reg;
    latency_reg        <= latency_reg;
  end

  wire        [   3:0] cap_field = cfg_ref_cfg_reg[`SL_REF_CFG_DEBIT_CAP];
  wire signed [DW-1:0] cap = (cap_field == 4'd0) ? 1 : $signed({1'b0, cap_field});
  wire        [TW-1:0] refi = cfg_tim6_reg[TW-1:0];
  wire        [TW-1:0] window_len = cfg_ref_window_reg[TW-1:0];
  wire        [TW-1:0] rfc1 = cfg_tim5_reg[TW-1:0];
  wire        [TW-1:0] txs = cfg_tim5_reg[16+:TW];

  // The timer fields fit the reduced timer width
  always @(*) begin
    assume (cfg_tim6_reg[15:TW] == 0);
    assume (cfg_ref_window_reg[15:TW] == 0);
    assume (cfg_tim5_reg[15:TW] == 0);
    assume (cfg_tim5_reg[31:16+TW] == 0);
  end

  // Reset in the first cycle, then whenever the environment asks
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  wire                     rst_n = started_reg & rst_in;

  wire                     m_ref_valid;
  wire [`SL_DFI_CMD_W-1:0] m_ref_cmd;
  wire                     m_ref_ab;
  wire [   `SL_RANK_W-1:0] m_ref_rank;
  wire [     `SL_BA_W-1:0] m_ref_ba;
  wire                     m_ref_force;
  wire [   `SL_NUM_SB-1:0] ref_soon;
  wire                     sr_active;

  sl_ref dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_enable   (ctrl_enable),
      .ctrl_sr_req   (ctrl_sr_req),
      .frame_sync    (frame_sync),
      .m_ref_valid   (m_ref_valid),
      .m_ref_cmd     (m_ref_cmd),
      .m_ref_ab      (m_ref_ab),
      .m_ref_rank    (m_ref_rank),
      .m_ref_ba      (m_ref_ba),
      .m_ref_force   (m_ref_force),
      .m_ref_done    (m_ref_done),
      .rfm_pend      (rfm_pend),
      .ref_soon      (ref_soon),
      .quiesce_hold  ({`SL_NUM_RANKS{1'b0}}),
      .ref_hold      ({`SL_NUM_RANKS{1'b0}}),
      .m_ref_room    (),
      .m_win_left    (),
      .cfg_ref_cfg   (cfg_ref_cfg_reg),
      .cfg_ref_window(cfg_ref_window_reg),
      .cfg_tim4      (cfg_tim4_reg),
      .cfg_tim5      (cfg_tim5_reg),
      .cfg_tim6      (cfg_tim6_reg),
      .cfg_map_cfg   (cfg_map_cfg_reg),
      .sr_active     (sr_active)
  );

  // Scheduler: answers only an offered request, and a forced one within
  // LATENCY cycles of the offer
  reg             valid_prev_reg;
  reg [LAT_W-1:0] forced_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_prev_reg  <= 1'b0;
      forced_wait_reg <= {LAT_W{1'b0}};
    end else begin
      valid_prev_reg <= m_ref_valid;
      if (!(m_ref_valid && m_ref_force) || m_ref_done) forced_wait_reg <= {LAT_W{1'b0}};
      else if (forced_wait_reg != {LAT_W{1'b1}}) forced_wait_reg <= forced_wait_reg + 1'b1;
    end
  end

  always @(*) begin
    assume (!m_ref_done || valid_prev_reg);
    if (m_ref_valid && m_ref_force && forced_wait_reg >= latency_reg) assume (m_ref_done);
  end

  // Debit of each rank, and whether it refreshes
  wire signed [DW-1:0] debit0 = dut.debit_reg[0];
  wire signed [DW-1:0] debit1 = dut.debit_reg[1];
  wire        [NR-1:0] refreshing = dut.refreshing;

  wire        [NR-1:0] at_cap = refreshing & {debit1 >= cap, debit0 >= cap};

  // At the cap the request is forced: a rank at the cap for three cycles
  // without a done has a forced request offered in one of the last two
  reg         [NR-1:0] at_cap_prev_reg;
  reg         [NR-1:0] at_cap_prev2_reg;
  reg                  done_prev_reg;
  reg                  done_prev2_reg;
  reg                  forced_prev_reg;
  reg         [   1:0] age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      at_cap_prev_reg  <= {NR{1'b0}};
      at_cap_prev2_reg <= {NR{1'b0}};
      done_prev_reg    <= 1'b0;
      done_prev2_reg   <= 1'b0;
      forced_prev_reg  <= 1'b0;
      age_reg          <= 2'd0;
    end else begin
      at_cap_prev_reg  <= at_cap;
      at_cap_prev2_reg <= at_cap_prev_reg;
      done_prev_reg    <= m_ref_done;
      done_prev2_reg   <= done_prev_reg;
      forced_prev_reg  <= m_ref_valid && m_ref_force;
      if (age_reg != 2'd3) age_reg <= age_reg + 2'd1;
    end
  end

  wire at_cap_held = |(at_cap & at_cap_prev_reg & at_cap_prev2_reg);

  a_forced_at_cap :
  assert property (@(posedge clk) !started_reg || age_reg != 2'd3 || !at_cap_held ||
      done_prev_reg || done_prev2_reg || (m_ref_valid && m_ref_force) || forced_prev_reg);

  // The debit never passes its cap while the scheduler answers forced
  // requests in time and a round of four forced REFsb of each rank fits in
  // tREFI. The cap 15 is the top of the debit, where ticks are lost.
`ifdef SL_REF_CAP_ENV
  always @(*) begin
    assume (refi > {latency_reg, 3'b000} + 8'd32);
    assume (cap_field != 4'd15);
  end
`endif

  // Debit of each rank against the cap
  a_debit0_cap :
  assert property (@(posedge clk) !started_reg || debit0 <= cap);
  a_debit1_cap :
  assert property (@(posedge clk) !started_reg || debit1 <= cap);

endmodule
