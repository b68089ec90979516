// Initialization sequencer, and the PPR sequence at run time
//
// A start walks the CSR step table from step 0. Each step drives its command for
// one cycle (a NOP step drives nothing) and then waits its WAIT cycles, so the next
// command follows WAIT + 1 cycles later. Done rises in the cycle in which the command
// after the last step would have appeared, and stays until the next start.
// The PPR table is walked the same way for the repair unit, but its commands go
// to the scheduler of the held rank, and a step's wait starts when the scheduler
// reports its command issued.

`include "sl_defs.vh"

module sl_init (
    input wire clk,
    input wire rst_n,
    input wire ctrl_enable,
    input wire phy_ready,

    // Control from the register file
    input  wire                      init_start,
    // Reserved bits of the configuration and step words are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SL_APB_DATA_W-1:0] cfg_init_cfg,
    output wire [`SL_INIT_IDX_W-1:0] step_idx,
    input  wire [`SL_APB_DATA_W-1:0] step_word0,
    input  wire [`SL_APB_DATA_W-1:0] step_word1,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      init_busy,
    output wire                      init_done,

    // Commands to both subchannels
    output wire                         m_init_valid,
    output wire [    `SL_DFI_CMD_W-1:0] m_init_cmd,
    output wire [     `SL_DFI_CS_W-1:0] m_init_cs,
    output wire                         m_init_ab,
    output wire [`SL_DFI_PAYLOAD_W-1:0] m_init_payload,

    // PPR sequence for the repair unit
    input  wire                         s_ppr_hold,
    input  wire                         s_ppr_start,
    input  wire                         s_ppr_sc,
    input  wire                         s_ppr_rank,
    input  wire [         `SL_BG_W-1:0] s_ppr_bg,
    input  wire [         `SL_BA_W-1:0] s_ppr_ba,
    input  wire [        `SL_ROW_W-1:0] s_ppr_row,
    output reg                          m_ppr_quiet,
    output reg                          m_ppr_done,
    // Reserved bits of the PPR configuration and step words are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `SL_APB_DATA_W-1:0] cfg_ppr_cfg,
    input  wire [16*`SL_APB_DATA_W-1:0] cfg_ppr_step,
    /* verilator lint_on UNUSEDSIGNAL */

    // PPR commands to the schedulers
    output wire [              `SL_NUM_SC-1:0] m_ppr_hold,
    output wire                                m_ppr_rank,
    output wire [              `SL_NUM_SC-1:0] m_ppr_cmd_valid,
    output wire [           `SL_DFI_CMD_W-1:0] m_ppr_cmd,
    output wire [                `SL_BG_W-1:0] m_ppr_bg,
    output wire [                `SL_BA_W-1:0] m_ppr_ba,
    output wire [               `SL_ROW_W-1:0] m_ppr_row,
    output wire [       `SL_DFI_PAYLOAD_W-1:0] m_ppr_payload,
    input  wire [              `SL_NUM_SC-1:0] s_ppr_quiet,
    input  wire [              `SL_NUM_SC-1:0] s_ppr_cmd_done,
    output wire [`SL_NUM_SC*`SL_NUM_RANKS-1:0] m_quiesce_hold
);

  localparam STEP_CNT_W = `SL_INIT_IDX_W + 1;
  localparam [STEP_CNT_W-1:0] STEPS_MAX = `SL_INIT_STEPS;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ISSUE = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;

  reg [1:0] state_reg;
  reg [STEP_CNT_W-1:0] idx_reg;
  reg [STEP_CNT_W-1:0] steps_reg;
  reg [`SL_INIT_WAIT_W-1:0] wait_reg;
  reg busy_reg;
  reg done_reg;
  reg valid_reg;
  reg [`SL_DFI_CMD_W-1:0] cmd_reg;
  reg [`SL_DFI_CS_W-1:0] cs_reg;
  reg ab_reg;
  reg [`SL_DFI_PAYLOAD_W-1:0] payload_reg;

  // The register file refuses the other cases, a stray start is ignored
  wire start_ok = init_start && phy_ready && !ctrl_enable && !busy_reg;
  wire [STEP_CNT_W-1:0] steps_cfg = cfg_init_cfg[`SL_INIT_CFG_STEPS];
  wire [`SL_DFI_CMD_W-1:0] step_cmd = step_word0[`SL_INIT_CMD];
  wire [`SL_INIT_WAIT_W-1:0] step_wait = step_word1[`SL_INIT_WAIT];
  wire all_issued = (idx_reg == steps_reg);
  wire issue = (state_reg == ST_ISSUE) && !all_issued;
  wire wait_last = (state_reg == ST_WAIT) && (wait_reg == {{(`SL_INIT_WAIT_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      idx_reg   <= {STEP_CNT_W{1'b0}};
      steps_reg <= {STEP_CNT_W{1'b0}};
      wait_reg  <= {`SL_INIT_WAIT_W{1'b0}};
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start_ok) begin
            state_reg <= ST_ISSUE;
            idx_reg   <= {STEP_CNT_W{1'b0}};
            steps_reg <= (steps_cfg > STEPS_MAX) ? STEPS_MAX : steps_cfg;
            busy_reg  <= 1'b1;
            done_reg  <= 1'b0;
          end
        end
        ST_ISSUE: begin
          if (all_issued) begin
            state_reg <= ST_IDLE;
            busy_reg  <= 1'b0;
            done_reg  <= 1'b1;
          end else if (step_wait == {`SL_INIT_WAIT_W{1'b0}}) begin
            idx_reg <= idx_reg + 1'b1;
          end else begin
            state_reg <= ST_WAIT;
            wait_reg  <= step_wait;
          end
        end
        ST_WAIT: begin
          if (wait_last) begin
            state_reg <= ST_ISSUE;
            idx_reg   <= idx_reg + 1'b1;
          end
          wait_reg <= wait_reg - 1'b1;
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Command register
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= 1'b0;
      cmd_reg     <= `SL_CMD_NOP;
      cs_reg      <= {`SL_DFI_CS_W{1'b0}};
      ab_reg      <= 1'b0;
      payload_reg <= {`SL_DFI_PAYLOAD_W{1'b0}};
    end else if (issue && (step_cmd != `SL_CMD_NOP)) begin
      valid_reg   <= 1'b1;
      cmd_reg     <= step_cmd;
      cs_reg      <= step_word0[`SL_INIT_RANK_MASK];
      ab_reg      <= step_word0[`SL_INIT_AB];
      payload_reg <= step_word0[`SL_INIT_PAYLOAD];
    end else begin
      valid_reg   <= 1'b0;
      cmd_reg     <= `SL_CMD_NOP;
      cs_reg      <= {`SL_DFI_CS_W{1'b0}};
      ab_reg      <= 1'b0;
      payload_reg <= {`SL_DFI_PAYLOAD_W{1'b0}};
    end
  end

  // PPR sequence. The target is taken while no sequence runs and kept through it.
  localparam [1:0] PS_IDLE = 2'd0;
  localparam [1:0] PS_ISSUE = 2'd1;
  localparam [1:0] PS_CMD = 2'd2;
  localparam [1:0] PS_WAIT = 2'd3;
  localparam PPR_CNT_W = `SL_PPR_IDX_W + 1;
  localparam PPR_WAIT_W = `SL_PPR_LEN_W + 1;

  reg [1:0] ppr_state_reg;
  reg ppr_hold_reg;
  reg ppr_sc_reg;
  reg ppr_rank_reg;
  reg [`SL_BG_W-1:0] ppr_bg_reg;
  reg [`SL_BA_W-1:0] ppr_ba_reg;
  reg [`SL_ROW_W-1:0] ppr_row_reg;
  reg [PPR_CNT_W-1:0] ppr_idx_reg;
  reg [PPR_CNT_W-1:0] ppr_steps_reg;
  reg [PPR_WAIT_W-1:0] ppr_wait_reg;
  reg ppr_cmd_valid_reg;
  reg [`SL_DFI_CMD_W-1:0] ppr_cmd_reg;
  reg [`SL_DFI_PAYLOAD_W-1:0] ppr_payload_reg;

  wire ppr_busy = (ppr_state_reg != PS_IDLE);
  wire [3:0] ppr_steps_cfg = cfg_ppr_cfg[`SL_PPR_CFG_STEPS];
  // Only CMD and PAYLOAD of the command word are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`SL_APB_DATA_W-1:0] ppr_word0 =
      cfg_ppr_step[{ppr_idx_reg[`SL_PPR_IDX_W-1:0], 1'b0}*`SL_APB_DATA_W+:`SL_APB_DATA_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`SL_APB_DATA_W-1:0] ppr_word1 =
      cfg_ppr_step[{ppr_idx_reg[`SL_PPR_IDX_W-1:0], 1'b1}*`SL_APB_DATA_W+:`SL_APB_DATA_W];
  wire [`SL_DFI_CMD_W-1:0] ppr_step_cmd = ppr_word0[`SL_PPR_STEP_CMD];
  wire ppr_is_cmd = (ppr_step_cmd == `SL_CMD_MRW) || (ppr_step_cmd == `SL_CMD_ACT) ||
      (ppr_step_cmd == `SL_CMD_PRE);
  wire [PPR_WAIT_W-1:0] ppr_step_wait = {1'b0, ppr_word1[`SL_PPR_STEP_WAIT]};
  wire ppr_cmd_done = s_ppr_cmd_done[ppr_sc_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      ppr_state_reg     <= PS_IDLE;
      ppr_hold_reg      <= 1'b0;
      ppr_sc_reg        <= 1'b0;
      ppr_rank_reg      <= 1'b0;
      ppr_bg_reg        <= {`SL_BG_W{1'b0}};
      ppr_ba_reg        <= {`SL_BA_W{1'b0}};
      ppr_row_reg       <= {`SL_ROW_W{1'b0}};
      ppr_idx_reg       <= {PPR_CNT_W{1'b0}};
      ppr_steps_reg     <= {PPR_CNT_W{1'b0}};
      ppr_wait_reg      <= {PPR_WAIT_W{1'b0}};
      ppr_cmd_valid_reg <= 1'b0;
      ppr_cmd_reg       <= `SL_CMD_NOP;
      ppr_payload_reg   <= {`SL_DFI_PAYLOAD_W{1'b0}};
      m_ppr_quiet       <= 1'b0;
      m_ppr_done        <= 1'b0;
    end else begin
      ppr_hold_reg <= s_ppr_hold || ppr_busy;
      m_ppr_quiet  <= s_ppr_hold && ppr_hold_reg && s_ppr_quiet[ppr_sc_reg];
      m_ppr_done   <= 1'b0;
      if (!ppr_busy && !ppr_hold_reg) begin
        ppr_sc_reg   <= s_ppr_sc;
        ppr_rank_reg <= s_ppr_rank;
        ppr_bg_reg   <= s_ppr_bg;
        ppr_ba_reg   <= s_ppr_ba;
        ppr_row_reg  <= s_ppr_row;
      end
      case (ppr_state_reg)
        PS_IDLE: begin
          if (s_ppr_start && ppr_hold_reg) begin
            ppr_state_reg <= PS_ISSUE;
            ppr_idx_reg   <= {PPR_CNT_W{1'b0}};
            ppr_steps_reg <= (ppr_steps_cfg > `SL_PPR_STEPS) ? `SL_PPR_STEPS : ppr_steps_cfg;
          end
        end
        PS_ISSUE: begin
          if (ppr_idx_reg == ppr_steps_reg) begin
            ppr_state_reg <= PS_IDLE;
            m_ppr_done    <= 1'b1;
          end else if (ppr_is_cmd) begin
            ppr_state_reg     <= PS_CMD;
            ppr_cmd_valid_reg <= 1'b1;
            ppr_cmd_reg       <= ppr_step_cmd;
            ppr_payload_reg   <= ppr_word0[`SL_PPR_STEP_PAYLOAD];
          end else begin
            ppr_state_reg <= PS_WAIT;
            ppr_wait_reg  <= ppr_step_wait + 1'b1;
          end
        end
        PS_CMD: begin
          // The wait is loaded in every cycle of the step, so the late done
          // only moves the state
          ppr_wait_reg <= ppr_step_wait;
          if (ppr_cmd_done) begin
            ppr_cmd_valid_reg <= 1'b0;
            if (ppr_step_wait == {PPR_WAIT_W{1'b0}}) begin
              ppr_state_reg <= PS_ISSUE;
              ppr_idx_reg   <= ppr_idx_reg + 1'b1;
            end else begin
              ppr_state_reg <= PS_WAIT;
            end
          end
        end
        PS_WAIT: begin
          ppr_wait_reg <= ppr_wait_reg - 1'b1;
          if (ppr_wait_reg == {{(PPR_WAIT_W - 1) {1'b0}}, 1'b1}) begin
            ppr_state_reg <= PS_ISSUE;
            ppr_idx_reg   <= ppr_idx_reg + 1'b1;
          end
        end
        default: ppr_state_reg <= PS_IDLE;
      endcase
    end
  end

  genvar sc_i;
  generate
    for (sc_i = 0; sc_i < `SL_NUM_SC; sc_i = sc_i + 1) begin : g_ppr_sc
      assign m_ppr_hold[sc_i] = ppr_hold_reg && (ppr_sc_reg == sc_i);
      assign m_ppr_cmd_valid[sc_i] = ppr_cmd_valid_reg && (ppr_sc_reg == sc_i);
      assign m_quiesce_hold[sc_i*`SL_NUM_RANKS+:`SL_NUM_RANKS] = {
        ppr_hold_reg && (ppr_sc_reg == sc_i) && ppr_rank_reg,
        ppr_hold_reg && (ppr_sc_reg == sc_i) && !ppr_rank_reg
      };
    end
  endgenerate

  assign m_ppr_rank     = ppr_rank_reg;
  assign m_ppr_cmd      = ppr_cmd_reg;
  assign m_ppr_bg       = ppr_bg_reg;
  assign m_ppr_ba       = ppr_ba_reg;
  assign m_ppr_row      = ppr_row_reg;
  assign m_ppr_payload  = ppr_payload_reg;

  assign step_idx       = idx_reg[`SL_INIT_IDX_W-1:0];
  assign init_busy      = busy_reg;
  assign init_done      = done_reg;
  assign m_init_valid   = valid_reg;
  assign m_init_cmd     = cmd_reg;
  assign m_init_cs      = cs_reg;
  assign m_init_ab      = ab_reg;
  assign m_init_payload = payload_reg;

endmodule
