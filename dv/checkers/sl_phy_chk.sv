// DFI-style port checker: slot use, chip selects, write data pairs, in-flight FIFO
`include "sl_defs.vh"

module sl_phy_chk #(
    parameter int FIFO_DEPTH = 32,
    parameter int CNT_W = 6
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ctrl_enable,
    input logic                         s_row_valid,
    input logic                         s_init_valid,
    input logic                         m_dfi_cmd0_valid,
    input logic [    `SL_DFI_CMD_W-1:0] m_dfi_cmd0_cmd,
    input logic [     `SL_DFI_CS_W-1:0] m_dfi_cmd0_cs,
    input logic [         `SL_BG_W-1:0] m_dfi_cmd0_bg,
    input logic [         `SL_BA_W-1:0] m_dfi_cmd0_ba,
    input logic [   `SL_DFI_ADDR_W-1:0] m_dfi_cmd0_addr,
    input logic                         m_dfi_cmd0_ab,
    input logic [`SL_DFI_PAYLOAD_W-1:0] m_dfi_cmd0_payload,
    input logic                         m_dfi_cmd1_valid,
    input logic [    `SL_DFI_CMD_W-1:0] m_dfi_cmd1_cmd,
    input logic [     `SL_DFI_CS_W-1:0] m_dfi_cmd1_cs,
    input logic [         `SL_BG_W-1:0] m_dfi_cmd1_bg,
    input logic [         `SL_BA_W-1:0] m_dfi_cmd1_ba,
    input logic [   `SL_DFI_ADDR_W-1:0] m_dfi_cmd1_addr,
    input logic                         m_dfi_wrdata_en,
    input logic                         rd_issue,
    input logic                         fifo_pop,
    input logic [            CNT_W-1:0] fifo_count,
    input logic                         gather_half,
    input logic                         gather_valid
);

  // At most 128 WRs fit in the longest write latency, two data cycles each
  localparam int PENDING_MAX = 256;

  logic from_row;
  logic from_init;
  logic wr_second;
  int   wr_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      from_row   <= 1'b0;
      from_init  <= 1'b0;
      wr_second  <= 1'b0;
      wr_pending <= 0;
    end else begin
      from_row  <= s_row_valid;
      from_init <= s_init_valid;
      if (m_dfi_wrdata_en) wr_second <= !wr_second;
      wr_pending <= wr_pending + ((m_dfi_cmd1_valid && m_dfi_cmd1_cmd == `SL_CMD_WR) ? 2 : 0) -
          (m_dfi_wrdata_en ? 1 : 0);
    end
  end

  // Slot use
  a_slot1_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dfi_cmd1_valid |-> (m_dfi_cmd1_cmd inside {`SL_CMD_RD, `SL_CMD_WR}));

  // An init step may carry any code but NOP, the scheduler only its own row codes
  a_slot0_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dfi_cmd0_valid |-> (from_row || from_init) && (m_dfi_cmd0_cmd != `SL_CMD_NOP));
  a_slot0_sched_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dfi_cmd0_valid && from_row |-> (m_dfi_cmd0_cmd inside {`SL_CMD_ACT, `SL_CMD_PRE,
          `SL_CMD_REF, `SL_CMD_RFM, `SL_CMD_SRE, `SL_CMD_SRX, `SL_CMD_MRW}));

  // Only an MRW of the scheduler carries a payload
  a_slot0_sched_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dfi_cmd0_valid && from_row && (m_dfi_cmd0_cmd != `SL_CMD_MRW) |-> m_dfi_cmd0_payload == 0);

  // One-hot chip select for scheduler commands
  a_cs1_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) m_dfi_cmd1_valid |-> $onehot(m_dfi_cmd1_cs));
  a_cs0_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) m_dfi_cmd0_valid && from_row |-> $onehot(
      m_dfi_cmd0_cs
  ));

  // Idle slots carry zeros
  a_slot0_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_dfi_cmd0_valid |-> (m_dfi_cmd0_cmd == `SL_CMD_NOP) && (m_dfi_cmd0_cs == '0) &&
          (m_dfi_cmd0_bg == '0) && (m_dfi_cmd0_ba == '0) && (m_dfi_cmd0_addr == '0) &&
          !m_dfi_cmd0_ab && (m_dfi_cmd0_payload == '0));
  a_slot1_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_dfi_cmd1_valid |-> (m_dfi_cmd1_cmd == `SL_CMD_NOP) && (m_dfi_cmd1_cs == '0) &&
          (m_dfi_cmd1_bg == '0) && (m_dfi_cmd1_ba == '0) && (m_dfi_cmd1_addr == '0));

  // Init commands only while the scheduler is idle
  a_init_collide :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_init_valid |-> !s_row_valid && !ctrl_enable);

  // Two wrdata_en cycles per WR
  a_wrdata_pair :
  assert property (@(posedge clk) disable iff (!rst_n) wr_second |-> m_dfi_wrdata_en);
  a_wrdata_owed :
  assert property (@(posedge clk) disable iff (!rst_n) m_dfi_wrdata_en |-> (wr_pending > 0));
  a_wrdata_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wr_pending <= PENDING_MAX);

  // In-flight FIFO
  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_issue |-> (fifo_count < FIFO_DEPTH) || fifo_pop);
  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> (fifo_count > 0));
  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= FIFO_DEPTH);

  // The second data cycle of a RD follows its first
  a_rddata_pair :
  assert property (@(posedge clk) disable iff (!rst_n) gather_half |-> gather_valid);

endmodule
