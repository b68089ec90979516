// Inputs, reset and AXI burst rules shared by the port proofs

`define SL_PORT_INPUTS(id_w) \
    input wire clk, \
    input wire rst_n, \
    input wire [id_w-1:0] s_axi_awid, \
    input wire [`SL_AXI_ADDR_W-1:0] s_axi_awaddr, \
    input wire [`SL_AXI_LEN_W-1:0] s_axi_awlen, \
    input wire [`SL_AXI_SIZE_W-1:0] s_axi_awsize, \
    input wire [`SL_AXI_BURST_W-1:0] s_axi_awburst, \
    input wire s_axi_awvalid, \
    input wire [`SL_AXI_STRB_W-1:0] s_axi_wstrb, \
    input wire s_axi_wvalid, \
    input wire s_axi_bready, \
    input wire [id_w-1:0] s_axi_arid, \
    input wire [`SL_AXI_ADDR_W-1:0] s_axi_araddr, \
    input wire [`SL_AXI_LEN_W-1:0] s_axi_arlen, \
    input wire [`SL_AXI_SIZE_W-1:0] s_axi_arsize, \
    input wire [`SL_AXI_BURST_W-1:0] s_axi_arburst, \
    input wire s_axi_arvalid, \
    input wire m_req_ready, \
    input wire wr_admit, \
    input wire s_rtn_valid, \
    input wire [`SL_RTN_SLOT_W-1:0] s_rtn_slot, \
    input wire [`SL_AXI_RESP_W-1:0] s_rtn_resp, \
    input wire [`SL_APB_DATA_W-1:0] cfg_map_cfg, \
    input wire [8*`SL_APB_DATA_W-1:0] cfg_map_sel, \
    input wire [`SL_FW_WINDOWS*32-1:0] cfg_fw_base, \
    input wire [`SL_FW_WINDOWS*32-1:0] cfg_fw_limit, \
    input wire fw_commit_req

// Reset in the first cycle, then run
`define SL_PORT_RESET \
  reg first_reg = 1'b1; \
  always @(posedge clk) first_reg <= 1'b0; \
  always @(*) begin \
    if (first_reg) assume (!rst_n); \
    else assume (rst_n); \
  end

// Legal bursts on the AW (aw) or AR (ar) channel, as statements
`define SL_PORT_LEGAL_BURST(ch) \
    assume (s_axi_``ch``burst != 2'd3); \
    assume (s_axi_``ch``size <= 3'd5); \
    if (s_axi_``ch``burst == `SL_BURST_WRAP) begin \
      assume (s_axi_``ch``len == 8'd1 || s_axi_``ch``len == 8'd3 || \
              s_axi_``ch``len == 8'd7 || s_axi_``ch``len == 8'd15); \
      assume ((s_axi_``ch``addr & ~({`SL_AXI_ADDR_W{1'b1}} << s_axi_``ch``size)) == 0); \
    end
