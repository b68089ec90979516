// Initialization sequencer
//
// A start walks the CSR step table from step 0. Each step drives its command for
// one cycle (a NOP step drives nothing) and then waits its WAIT cycles, so the next
// command follows WAIT + 1 cycles later. Done rises in the cycle in which the command
// after the last step would have appeared, and stays until the next start.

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
    output wire [`SL_DFI_PAYLOAD_W-1:0] m_init_payload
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

  assign step_idx       = idx_reg[`SL_INIT_IDX_W-1:0];
  assign init_busy      = busy_reg;
  assign init_done      = done_reg;
  assign m_init_valid   = valid_reg;
  assign m_init_cmd     = cmd_reg;
  assign m_init_cs      = cs_reg;
  assign m_init_ab      = ab_reg;
  assign m_init_payload = payload_reg;

endmodule
