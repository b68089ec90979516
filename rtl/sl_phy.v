// DFI-style boundary of one subchannel
//
// Row and init commands leave on slot 0 and column commands on slot 1, one cycle
// after the issue bus. Write data arrives already timed from the encoder and is
// only registered. Every RD pushes its tag and fold address into an in-flight FIFO,
// and each pair of rddata_valid cycles is matched to the head entry in command order.

`include "sl_defs.vh"

module sl_phy (
    input wire clk,
    input wire rst_n,
    input wire ctrl_enable,

    // Issued commands from the scheduler
    input wire                         s_row_valid,
    input wire [    `SL_DFI_CMD_W-1:0] s_row_cmd,
    input wire [       `SL_RANK_W-1:0] s_row_rank,
    input wire [         `SL_BG_W-1:0] s_row_bg,
    input wire [         `SL_BA_W-1:0] s_row_ba,
    input wire [        `SL_ROW_W-1:0] s_row_row,
    input wire                         s_row_ab,
    input wire [`SL_DFI_PAYLOAD_W-1:0] s_row_payload,
    input wire                         s_col_valid,
    input wire [    `SL_DFI_CMD_W-1:0] s_col_cmd,
    input wire [       `SL_RANK_W-1:0] s_col_rank,
    input wire [         `SL_BG_W-1:0] s_col_bg,
    input wire [         `SL_BA_W-1:0] s_col_ba,
    input wire [        `SL_COL_W-1:0] s_col_col,
    input wire [        `SL_TAG_W-1:0] s_col_tag,
    input wire [       `SL_FOLD_W-1:0] s_col_fold,

    // Initialization commands
    input wire                         s_init_valid,
    input wire [    `SL_DFI_CMD_W-1:0] s_init_cmd,
    input wire [     `SL_DFI_CS_W-1:0] s_init_cs,
    input wire                         s_init_ab,
    input wire [`SL_DFI_PAYLOAD_W-1:0] s_init_payload,

    // Encoded write data
    input wire                      s_wdata_valid,
    input wire [`SL_DFI_DATA_W-1:0] s_wdata,

    // Read data half-lines towards the decoder
    output wire                      m_rd_valid,
    output wire                      m_rd_half,
    output wire [`SL_DFI_DATA_W-1:0] m_rd_data,
    output wire [     `SL_TAG_W-1:0] m_rd_tag,
    output wire [    `SL_FOLD_W-1:0] m_rd_fold,
    output wire                      ev_rd_unexp,

    // DFI-style command slot 0, row commands
    output wire                         m_dfi_cmd0_valid,
    output wire [    `SL_DFI_CMD_W-1:0] m_dfi_cmd0_cmd,
    output wire [     `SL_DFI_CS_W-1:0] m_dfi_cmd0_cs,
    output wire [         `SL_BG_W-1:0] m_dfi_cmd0_bg,
    output wire [         `SL_BA_W-1:0] m_dfi_cmd0_ba,
    output wire [   `SL_DFI_ADDR_W-1:0] m_dfi_cmd0_addr,
    output wire                         m_dfi_cmd0_ab,
    output wire [`SL_DFI_PAYLOAD_W-1:0] m_dfi_cmd0_payload,
    // DFI-style command slot 1, column commands
    output wire                         m_dfi_cmd1_valid,
    output wire [    `SL_DFI_CMD_W-1:0] m_dfi_cmd1_cmd,
    output wire [     `SL_DFI_CS_W-1:0] m_dfi_cmd1_cs,
    output wire [         `SL_BG_W-1:0] m_dfi_cmd1_bg,
    output wire [         `SL_BA_W-1:0] m_dfi_cmd1_ba,
    output wire [   `SL_DFI_ADDR_W-1:0] m_dfi_cmd1_addr,
    output wire                         m_dfi_cmd1_ab,
    output wire [`SL_DFI_PAYLOAD_W-1:0] m_dfi_cmd1_payload,
    // DFI-style data
    output wire [   `SL_DFI_DATA_W-1:0] m_dfi_wrdata,
    output wire                         m_dfi_wrdata_en,
    input  wire [   `SL_DFI_DATA_W-1:0] m_dfi_rddata,
    input  wire                         m_dfi_rddata_valid
);

  // The FIFO covers a read latency of up to RD_LAT_MAX cycles from the DFI RD to
  // its first rddata_valid. An entry lives from the cycle after the RD on the issue
  // bus to its second data cycle plus the capture register, RD_LAT_MAX + 3 cycles,
  // and RDs are at least two cycles apart, so (RD_LAT_MAX + 4) / 2 entries suffice.
  localparam RD_LAT_MAX = 60;
  localparam FIFO_DEPTH = (RD_LAT_MAX + 4) / 2;
  localparam FIFO_PTR_W = 5;
  localparam FIFO_CNT_W = FIFO_PTR_W + 1;
  localparam ENTRY_W = `SL_TAG_W + `SL_FOLD_W;
  localparam [FIFO_PTR_W-1:0] FIFO_LAST = FIFO_DEPTH[FIFO_PTR_W-1:0] - 1'b1;
  localparam [FIFO_CNT_W-1:0] FIFO_FULL = FIFO_DEPTH[FIFO_CNT_W-1:0];

  // Slot 0 source
  wire row_sel = s_row_valid;
  wire init_sel = !s_row_valid && s_init_valid && !ctrl_enable;
  wire [`SL_DFI_CMD_W-1:0] slot0_cmd = row_sel ? s_row_cmd : s_init_cmd;
  wire slot0_scope = (slot0_cmd == `SL_CMD_PRE) || (slot0_cmd == `SL_CMD_REF) ||
      (slot0_cmd == `SL_CMD_RFM);
  wire slot0_ab = slot0_scope && (row_sel ? s_row_ab : s_init_ab);
  wire row_act = (s_row_cmd == `SL_CMD_ACT);
  wire row_bank_cmd = row_act || ((s_row_cmd == `SL_CMD_PRE) && !s_row_ab);
  wire row_group_cmd = ((s_row_cmd == `SL_CMD_REF) || (s_row_cmd == `SL_CMD_RFM)) && !s_row_ab;
  wire init_payload = (s_init_cmd == `SL_CMD_MRW) || (s_init_cmd == `SL_CMD_MPC);
  wire row_payload = (s_row_cmd == `SL_CMD_MRW);
  wire [`SL_DFI_CS_W-1:0] row_cs = {{(`SL_DFI_CS_W - 1) {1'b0}}, 1'b1} << s_row_rank;
  wire [`SL_DFI_CS_W-1:0] col_cs = {{(`SL_DFI_CS_W - 1) {1'b0}}, 1'b1} << s_col_rank;

  // Command slots
  reg cmd0_valid_reg;
  reg [`SL_DFI_CMD_W-1:0] cmd0_cmd_reg;
  reg [`SL_DFI_CS_W-1:0] cmd0_cs_reg;
  reg [`SL_BG_W-1:0] cmd0_bg_reg;
  reg [`SL_BA_W-1:0] cmd0_ba_reg;
  reg [`SL_DFI_ADDR_W-1:0] cmd0_addr_reg;
  reg cmd0_ab_reg;
  reg [`SL_DFI_PAYLOAD_W-1:0] cmd0_payload_reg;
  reg cmd1_valid_reg;
  reg [`SL_DFI_CMD_W-1:0] cmd1_cmd_reg;
  reg [`SL_DFI_CS_W-1:0] cmd1_cs_reg;
  reg [`SL_BG_W-1:0] cmd1_bg_reg;
  reg [`SL_BA_W-1:0] cmd1_ba_reg;
  reg [`SL_DFI_ADDR_W-1:0] cmd1_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd0_valid_reg   <= 1'b0;
      cmd0_cmd_reg     <= `SL_CMD_NOP;
      cmd0_cs_reg      <= {`SL_DFI_CS_W{1'b0}};
      cmd0_bg_reg      <= {`SL_BG_W{1'b0}};
      cmd0_ba_reg      <= {`SL_BA_W{1'b0}};
      cmd0_addr_reg    <= {`SL_DFI_ADDR_W{1'b0}};
      cmd0_ab_reg      <= 1'b0;
      cmd0_payload_reg <= {`SL_DFI_PAYLOAD_W{1'b0}};
    end else if (row_sel || init_sel) begin
      cmd0_valid_reg <= 1'b1;
      cmd0_cmd_reg <= slot0_cmd;
      cmd0_cs_reg <= row_sel ? row_cs : s_init_cs;
      cmd0_bg_reg <= (row_sel && row_bank_cmd) ? s_row_bg : {`SL_BG_W{1'b0}};
      cmd0_ba_reg <= (row_sel && (row_bank_cmd || row_group_cmd)) ? s_row_ba : {`SL_BA_W{1'b0}};
      cmd0_addr_reg <= (row_sel && row_act) ? s_row_row : {`SL_DFI_ADDR_W{1'b0}};
      cmd0_ab_reg <= slot0_ab;
      cmd0_payload_reg <= (row_sel && row_payload) ? s_row_payload :
          ((init_sel && init_payload) ? s_init_payload : {`SL_DFI_PAYLOAD_W{1'b0}});
    end else begin
      cmd0_valid_reg   <= 1'b0;
      cmd0_cmd_reg     <= `SL_CMD_NOP;
      cmd0_cs_reg      <= {`SL_DFI_CS_W{1'b0}};
      cmd0_bg_reg      <= {`SL_BG_W{1'b0}};
      cmd0_ba_reg      <= {`SL_BA_W{1'b0}};
      cmd0_addr_reg    <= {`SL_DFI_ADDR_W{1'b0}};
      cmd0_ab_reg      <= 1'b0;
      cmd0_payload_reg <= {`SL_DFI_PAYLOAD_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd1_valid_reg <= 1'b0;
      cmd1_cmd_reg   <= `SL_CMD_NOP;
      cmd1_cs_reg    <= {`SL_DFI_CS_W{1'b0}};
      cmd1_bg_reg    <= {`SL_BG_W{1'b0}};
      cmd1_ba_reg    <= {`SL_BA_W{1'b0}};
      cmd1_addr_reg  <= {`SL_DFI_ADDR_W{1'b0}};
    end else if (s_col_valid) begin
      cmd1_valid_reg <= 1'b1;
      cmd1_cmd_reg   <= s_col_cmd;
      cmd1_cs_reg    <= col_cs;
      cmd1_bg_reg    <= s_col_bg;
      cmd1_ba_reg    <= s_col_ba;
      cmd1_addr_reg  <= {{(`SL_DFI_ADDR_W - `SL_COL_W) {1'b0}}, s_col_col};
    end else begin
      cmd1_valid_reg <= 1'b0;
      cmd1_cmd_reg   <= `SL_CMD_NOP;
      cmd1_cs_reg    <= {`SL_DFI_CS_W{1'b0}};
      cmd1_bg_reg    <= {`SL_BG_W{1'b0}};
      cmd1_ba_reg    <= {`SL_BA_W{1'b0}};
      cmd1_addr_reg  <= {`SL_DFI_ADDR_W{1'b0}};
    end
  end

  assign m_dfi_cmd0_valid   = cmd0_valid_reg;
  assign m_dfi_cmd0_cmd     = cmd0_cmd_reg;
  assign m_dfi_cmd0_cs      = cmd0_cs_reg;
  assign m_dfi_cmd0_bg      = cmd0_bg_reg;
  assign m_dfi_cmd0_ba      = cmd0_ba_reg;
  assign m_dfi_cmd0_addr    = cmd0_addr_reg;
  assign m_dfi_cmd0_ab      = cmd0_ab_reg;
  assign m_dfi_cmd0_payload = cmd0_payload_reg;
  assign m_dfi_cmd1_valid   = cmd1_valid_reg;
  assign m_dfi_cmd1_cmd     = cmd1_cmd_reg;
  assign m_dfi_cmd1_cs      = cmd1_cs_reg;
  assign m_dfi_cmd1_bg      = cmd1_bg_reg;
  assign m_dfi_cmd1_ba      = cmd1_ba_reg;
  assign m_dfi_cmd1_addr    = cmd1_addr_reg;
  assign m_dfi_cmd1_ab      = 1'b0;
  assign m_dfi_cmd1_payload = {`SL_DFI_PAYLOAD_W{1'b0}};

  // Write data
  reg                      wrdata_en_reg;
  reg [`SL_DFI_DATA_W-1:0] wrdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wrdata_en_reg <= 1'b0;
      wrdata_reg    <= {`SL_DFI_DATA_W{1'b0}};
    end else begin
      wrdata_en_reg <= s_wdata_valid;
      wrdata_reg    <= s_wdata_valid ? s_wdata : {`SL_DFI_DATA_W{1'b0}};
    end
  end

  assign m_dfi_wrdata    = wrdata_reg;
  assign m_dfi_wrdata_en = wrdata_en_reg;

  // In-flight reads
  reg [ENTRY_W-1:0] fifo_reg[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] wr_ptr_reg;
  reg [FIFO_PTR_W-1:0] rd_ptr_reg;
  reg [FIFO_CNT_W-1:0] count_reg;
  wire fifo_empty = (count_reg == {FIFO_CNT_W{1'b0}});
  wire fifo_full = (count_reg == FIFO_FULL);
  wire fifo_push = s_col_valid && (s_col_cmd == `SL_CMD_RD) && !fifo_full;
  wire fifo_pop;
  wire [ENTRY_W-1:0] fifo_head = fifo_reg[rd_ptr_reg];

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_reg[wr_ptr_reg] <= {s_col_tag, s_col_fold};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {FIFO_PTR_W{1'b0}};
      rd_ptr_reg <= {FIFO_PTR_W{1'b0}};
      count_reg  <= {FIFO_CNT_W{1'b0}};
    end else begin
      if (fifo_push) begin
        wr_ptr_reg <= (wr_ptr_reg == FIFO_LAST) ? {FIFO_PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (fifo_pop) begin
        rd_ptr_reg <= (rd_ptr_reg == FIFO_LAST) ? {FIFO_PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Read data capture
  reg                      rddata_valid_reg;
  reg [`SL_DFI_DATA_W-1:0] rddata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rddata_valid_reg <= 1'b0;
      rddata_reg       <= {`SL_DFI_DATA_W{1'b0}};
    end else begin
      rddata_valid_reg <= m_dfi_rddata_valid;
      rddata_reg       <= m_dfi_rddata;
    end
  end

  // Gather two cycles per RD; a second half always belongs to the head entry
  reg                       half_reg;
  reg                       rd_valid_reg;
  reg                       rd_half_reg;
  reg  [`SL_DFI_DATA_W-1:0] rd_data_reg;
  reg  [     `SL_TAG_W-1:0] rd_tag_reg;
  reg  [    `SL_FOLD_W-1:0] rd_fold_reg;
  reg                       unexp_reg;
  wire                      take = rddata_valid_reg && (half_reg || !fifo_empty);

  assign fifo_pop = rddata_valid_reg && half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      half_reg     <= 1'b0;
      rd_valid_reg <= 1'b0;
      rd_half_reg  <= 1'b0;
      rd_data_reg  <= {`SL_DFI_DATA_W{1'b0}};
      rd_tag_reg   <= {`SL_TAG_W{1'b0}};
      rd_fold_reg  <= {`SL_FOLD_W{1'b0}};
      unexp_reg    <= 1'b0;
    end else begin
      rd_valid_reg <= take;
      unexp_reg    <= rddata_valid_reg && !take;
      if (take) begin
        half_reg    <= !half_reg;
        rd_half_reg <= half_reg;
        rd_data_reg <= rddata_reg;
        rd_tag_reg  <= fifo_head[ENTRY_W-1-:`SL_TAG_W];
        rd_fold_reg <= fifo_head[`SL_FOLD_W-1:0];
      end
    end
  end

  assign m_rd_valid  = rd_valid_reg;
  assign m_rd_half   = rd_half_reg;
  assign m_rd_data   = rd_data_reg;
  assign m_rd_tag    = rd_tag_reg;
  assign m_rd_fold   = rd_fold_reg;
  assign ev_rd_unexp = unexp_reg;

endmodule
