// Slamet-DDRC top level: six AXI4 ports, one DDR5 channel of two subchannels
//
// The top holds the instances, their wiring and the reset registers. Ports feed
// their maps and the channel arbiter, which inserts one line per cycle into one
// of the two subchannel schedulers. Each subchannel has its own bank timers,
// ECC codec and DFI-style port, and decoded lines return to the ports through
// one crossbar. One repair unit for the channel runs the copies and repair
// sequences, and the arbiter applies its redirect and lock state at the grant.

`include "sl_defs.vh"

module sl_ddrc #(
    parameter ID_W = `SL_AXI_ID_W
) (
    input wire clk,
    input wire rst_n,

    // AXI4 port 0, backprojection engine 0
    input  wire [           ID_W-1:0] s_axi0_awid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi0_awaddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi0_awlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi0_awsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi0_awburst,
    input  wire                       s_axi0_awlock,
    input  wire [                3:0] s_axi0_awcache,
    input  wire [                2:0] s_axi0_awprot,
    input  wire [                3:0] s_axi0_awqos,
    input  wire                       s_axi0_awvalid,
    output wire                       s_axi0_awready,
    input  wire [ `SL_AXI_DATA_W-1:0] s_axi0_wdata,
    input  wire [ `SL_AXI_STRB_W-1:0] s_axi0_wstrb,
    input  wire                       s_axi0_wlast,
    input  wire                       s_axi0_wvalid,
    output wire                       s_axi0_wready,
    output wire [           ID_W-1:0] s_axi0_bid,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi0_bresp,
    output wire                       s_axi0_bvalid,
    input  wire                       s_axi0_bready,
    input  wire [           ID_W-1:0] s_axi0_arid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi0_araddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi0_arlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi0_arsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi0_arburst,
    input  wire                       s_axi0_arlock,
    input  wire [                3:0] s_axi0_arcache,
    input  wire [                2:0] s_axi0_arprot,
    input  wire [                3:0] s_axi0_arqos,
    input  wire                       s_axi0_arvalid,
    output wire                       s_axi0_arready,
    output wire [           ID_W-1:0] s_axi0_rid,
    output wire [ `SL_AXI_DATA_W-1:0] s_axi0_rdata,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi0_rresp,
    output wire                       s_axi0_rlast,
    output wire                       s_axi0_rvalid,
    input  wire                       s_axi0_rready,
    // AXI4 port 1, backprojection engine 1
    input  wire [           ID_W-1:0] s_axi1_awid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi1_awaddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi1_awlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi1_awsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi1_awburst,
    input  wire                       s_axi1_awlock,
    input  wire [                3:0] s_axi1_awcache,
    input  wire [                2:0] s_axi1_awprot,
    input  wire [                3:0] s_axi1_awqos,
    input  wire                       s_axi1_awvalid,
    output wire                       s_axi1_awready,
    input  wire [ `SL_AXI_DATA_W-1:0] s_axi1_wdata,
    input  wire [ `SL_AXI_STRB_W-1:0] s_axi1_wstrb,
    input  wire                       s_axi1_wlast,
    input  wire                       s_axi1_wvalid,
    output wire                       s_axi1_wready,
    output wire [           ID_W-1:0] s_axi1_bid,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi1_bresp,
    output wire                       s_axi1_bvalid,
    input  wire                       s_axi1_bready,
    input  wire [           ID_W-1:0] s_axi1_arid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi1_araddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi1_arlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi1_arsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi1_arburst,
    input  wire                       s_axi1_arlock,
    input  wire [                3:0] s_axi1_arcache,
    input  wire [                2:0] s_axi1_arprot,
    input  wire [                3:0] s_axi1_arqos,
    input  wire                       s_axi1_arvalid,
    output wire                       s_axi1_arready,
    output wire [           ID_W-1:0] s_axi1_rid,
    output wire [ `SL_AXI_DATA_W-1:0] s_axi1_rdata,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi1_rresp,
    output wire                       s_axi1_rlast,
    output wire                       s_axi1_rvalid,
    input  wire                       s_axi1_rready,
    // AXI4 port 2, backprojection engine 2
    input  wire [           ID_W-1:0] s_axi2_awid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi2_awaddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi2_awlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi2_awsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi2_awburst,
    input  wire                       s_axi2_awlock,
    input  wire [                3:0] s_axi2_awcache,
    input  wire [                2:0] s_axi2_awprot,
    input  wire [                3:0] s_axi2_awqos,
    input  wire                       s_axi2_awvalid,
    output wire                       s_axi2_awready,
    input  wire [ `SL_AXI_DATA_W-1:0] s_axi2_wdata,
    input  wire [ `SL_AXI_STRB_W-1:0] s_axi2_wstrb,
    input  wire                       s_axi2_wlast,
    input  wire                       s_axi2_wvalid,
    output wire                       s_axi2_wready,
    output wire [           ID_W-1:0] s_axi2_bid,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi2_bresp,
    output wire                       s_axi2_bvalid,
    input  wire                       s_axi2_bready,
    input  wire [           ID_W-1:0] s_axi2_arid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi2_araddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi2_arlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi2_arsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi2_arburst,
    input  wire                       s_axi2_arlock,
    input  wire [                3:0] s_axi2_arcache,
    input  wire [                2:0] s_axi2_arprot,
    input  wire [                3:0] s_axi2_arqos,
    input  wire                       s_axi2_arvalid,
    output wire                       s_axi2_arready,
    output wire [           ID_W-1:0] s_axi2_rid,
    output wire [ `SL_AXI_DATA_W-1:0] s_axi2_rdata,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi2_rresp,
    output wire                       s_axi2_rlast,
    output wire                       s_axi2_rvalid,
    input  wire                       s_axi2_rready,
    // AXI4 port 3, backprojection engine 3
    input  wire [           ID_W-1:0] s_axi3_awid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi3_awaddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi3_awlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi3_awsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi3_awburst,
    input  wire                       s_axi3_awlock,
    input  wire [                3:0] s_axi3_awcache,
    input  wire [                2:0] s_axi3_awprot,
    input  wire [                3:0] s_axi3_awqos,
    input  wire                       s_axi3_awvalid,
    output wire                       s_axi3_awready,
    input  wire [ `SL_AXI_DATA_W-1:0] s_axi3_wdata,
    input  wire [ `SL_AXI_STRB_W-1:0] s_axi3_wstrb,
    input  wire                       s_axi3_wlast,
    input  wire                       s_axi3_wvalid,
    output wire                       s_axi3_wready,
    output wire [           ID_W-1:0] s_axi3_bid,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi3_bresp,
    output wire                       s_axi3_bvalid,
    input  wire                       s_axi3_bready,
    input  wire [           ID_W-1:0] s_axi3_arid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi3_araddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi3_arlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi3_arsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi3_arburst,
    input  wire                       s_axi3_arlock,
    input  wire [                3:0] s_axi3_arcache,
    input  wire [                2:0] s_axi3_arprot,
    input  wire [                3:0] s_axi3_arqos,
    input  wire                       s_axi3_arvalid,
    output wire                       s_axi3_arready,
    output wire [           ID_W-1:0] s_axi3_rid,
    output wire [ `SL_AXI_DATA_W-1:0] s_axi3_rdata,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi3_rresp,
    output wire                       s_axi3_rlast,
    output wire                       s_axi3_rvalid,
    input  wire                       s_axi3_rready,
    // AXI4 port 4, write-back port
    input  wire [           ID_W-1:0] s_axi4_awid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi4_awaddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi4_awlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi4_awsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi4_awburst,
    input  wire                       s_axi4_awlock,
    input  wire [                3:0] s_axi4_awcache,
    input  wire [                2:0] s_axi4_awprot,
    input  wire [                3:0] s_axi4_awqos,
    input  wire                       s_axi4_awvalid,
    output wire                       s_axi4_awready,
    input  wire [ `SL_AXI_DATA_W-1:0] s_axi4_wdata,
    input  wire [ `SL_AXI_STRB_W-1:0] s_axi4_wstrb,
    input  wire                       s_axi4_wlast,
    input  wire                       s_axi4_wvalid,
    output wire                       s_axi4_wready,
    output wire [           ID_W-1:0] s_axi4_bid,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi4_bresp,
    output wire                       s_axi4_bvalid,
    input  wire                       s_axi4_bready,
    input  wire [           ID_W-1:0] s_axi4_arid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi4_araddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi4_arlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi4_arsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi4_arburst,
    input  wire                       s_axi4_arlock,
    input  wire [                3:0] s_axi4_arcache,
    input  wire [                2:0] s_axi4_arprot,
    input  wire [                3:0] s_axi4_arqos,
    input  wire                       s_axi4_arvalid,
    output wire                       s_axi4_arready,
    output wire [           ID_W-1:0] s_axi4_rid,
    output wire [ `SL_AXI_DATA_W-1:0] s_axi4_rdata,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi4_rresp,
    output wire                       s_axi4_rlast,
    output wire                       s_axi4_rvalid,
    input  wire                       s_axi4_rready,
    // AXI4 port 5, host bridge
    input  wire [           ID_W-1:0] s_axi5_awid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi5_awaddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi5_awlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi5_awsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi5_awburst,
    input  wire                       s_axi5_awlock,
    input  wire [                3:0] s_axi5_awcache,
    input  wire [                2:0] s_axi5_awprot,
    input  wire [                3:0] s_axi5_awqos,
    input  wire                       s_axi5_awvalid,
    output wire                       s_axi5_awready,
    input  wire [ `SL_AXI_DATA_W-1:0] s_axi5_wdata,
    input  wire [ `SL_AXI_STRB_W-1:0] s_axi5_wstrb,
    input  wire                       s_axi5_wlast,
    input  wire                       s_axi5_wvalid,
    output wire                       s_axi5_wready,
    output wire [           ID_W-1:0] s_axi5_bid,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi5_bresp,
    output wire                       s_axi5_bvalid,
    input  wire                       s_axi5_bready,
    input  wire [           ID_W-1:0] s_axi5_arid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi5_araddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi5_arlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi5_arsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi5_arburst,
    input  wire                       s_axi5_arlock,
    input  wire [                3:0] s_axi5_arcache,
    input  wire [                2:0] s_axi5_arprot,
    input  wire [                3:0] s_axi5_arqos,
    input  wire                       s_axi5_arvalid,
    output wire                       s_axi5_arready,
    output wire [           ID_W-1:0] s_axi5_rid,
    output wire [ `SL_AXI_DATA_W-1:0] s_axi5_rdata,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi5_rresp,
    output wire                       s_axi5_rlast,
    output wire                       s_axi5_rvalid,
    input  wire                       s_axi5_rready,
    // APB4 register port
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [ `SL_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [ `SL_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire [ `SL_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // DFI-style port, subchannel 0
    output wire                         m_dfi0_cmd0_valid,
    output wire [    `SL_DFI_CMD_W-1:0] m_dfi0_cmd0_cmd,
    output wire [     `SL_DFI_CS_W-1:0] m_dfi0_cmd0_cs,
    output wire [         `SL_BG_W-1:0] m_dfi0_cmd0_bg,
    output wire [         `SL_BA_W-1:0] m_dfi0_cmd0_ba,
    output wire [   `SL_DFI_ADDR_W-1:0] m_dfi0_cmd0_addr,
    output wire                         m_dfi0_cmd0_ab,
    output wire [`SL_DFI_PAYLOAD_W-1:0] m_dfi0_cmd0_payload,
    output wire                         m_dfi0_cmd1_valid,
    output wire [    `SL_DFI_CMD_W-1:0] m_dfi0_cmd1_cmd,
    output wire [     `SL_DFI_CS_W-1:0] m_dfi0_cmd1_cs,
    output wire [         `SL_BG_W-1:0] m_dfi0_cmd1_bg,
    output wire [         `SL_BA_W-1:0] m_dfi0_cmd1_ba,
    output wire [   `SL_DFI_ADDR_W-1:0] m_dfi0_cmd1_addr,
    output wire                         m_dfi0_cmd1_ab,
    output wire [`SL_DFI_PAYLOAD_W-1:0] m_dfi0_cmd1_payload,
    output wire [   `SL_DFI_DATA_W-1:0] m_dfi0_wrdata,
    output wire                         m_dfi0_wrdata_en,
    input  wire [   `SL_DFI_DATA_W-1:0] m_dfi0_rddata,
    input  wire                         m_dfi0_rddata_valid,
    // DFI-style port, subchannel 1
    output wire                         m_dfi1_cmd0_valid,
    output wire [    `SL_DFI_CMD_W-1:0] m_dfi1_cmd0_cmd,
    output wire [     `SL_DFI_CS_W-1:0] m_dfi1_cmd0_cs,
    output wire [         `SL_BG_W-1:0] m_dfi1_cmd0_bg,
    output wire [         `SL_BA_W-1:0] m_dfi1_cmd0_ba,
    output wire [   `SL_DFI_ADDR_W-1:0] m_dfi1_cmd0_addr,
    output wire                         m_dfi1_cmd0_ab,
    output wire [`SL_DFI_PAYLOAD_W-1:0] m_dfi1_cmd0_payload,
    output wire                         m_dfi1_cmd1_valid,
    output wire [    `SL_DFI_CMD_W-1:0] m_dfi1_cmd1_cmd,
    output wire [     `SL_DFI_CS_W-1:0] m_dfi1_cmd1_cs,
    output wire [         `SL_BG_W-1:0] m_dfi1_cmd1_bg,
    output wire [         `SL_BA_W-1:0] m_dfi1_cmd1_ba,
    output wire [   `SL_DFI_ADDR_W-1:0] m_dfi1_cmd1_addr,
    output wire                         m_dfi1_cmd1_ab,
    output wire [`SL_DFI_PAYLOAD_W-1:0] m_dfi1_cmd1_payload,
    output wire [   `SL_DFI_DATA_W-1:0] m_dfi1_wrdata,
    output wire                         m_dfi1_wrdata_en,
    input  wire [   `SL_DFI_DATA_W-1:0] m_dfi1_rddata,
    input  wire                         m_dfi1_rddata_valid,
    // PHY status, frame boundary and interrupt
    input  wire                         phy_ready,
    input  wire                         frame_sync,
    output wire                         irq
);

  // Port to map
  wire [                          `SL_NUM_PORTS-1:0] port_req_valid;
  wire [                          `SL_NUM_PORTS-1:0] port_req_ready;
  wire [                          `SL_NUM_PORTS-1:0] port_req_write;
  wire [          `SL_NUM_PORTS*`SL_LINE_ADDR_W-1:0] port_req_addr;
  wire [           `SL_NUM_PORTS*`SL_RTN_SLOT_W-1:0] port_req_slot;
  wire [               `SL_NUM_PORTS*`SL_MASK_W-1:0] port_req_mask;
  wire [               `SL_NUM_PORTS*`SL_LINE_W-1:0] port_req_data;

  // Map to arbiter
  wire [                          `SL_NUM_PORTS-1:0] map_req_valid;
  wire [                          `SL_NUM_PORTS-1:0] map_req_ready;
  wire [                          `SL_NUM_PORTS-1:0] map_req_write;
  wire [                          `SL_NUM_PORTS-1:0] map_req_sc;
  wire [               `SL_NUM_PORTS*`SL_BANK_W-1:0] map_req_bank;
  wire [                `SL_NUM_PORTS*`SL_ROW_W-1:0] map_req_row;
  wire [                `SL_NUM_PORTS*`SL_COL_W-1:0] map_req_col;
  wire [           `SL_NUM_PORTS*`SL_RTN_SLOT_W-1:0] map_req_slot;
  wire [               `SL_NUM_PORTS*`SL_MASK_W-1:0] map_req_mask;
  wire [               `SL_NUM_PORTS*`SL_LINE_W-1:0] map_req_data;
  wire [                          `SL_NUM_PORTS-1:0] map_req_oor;
  wire [           `SL_NUM_PORTS*`SL_REP_BANK_W-1:0] map_req_spare_idx;
  wire [                `SL_NUM_PORTS*`SL_ROW_W-1:0] map_req_spare_row;

  // Arbiter to schedulers
  wire [                             `SL_NUM_SC-1:0] ins_valid;
  wire [                             `SL_NUM_SC-1:0] ins_write;
  wire [                  `SL_NUM_SC*`SL_PORT_W-1:0] ins_port;
  wire [                             `SL_NUM_SC-1:0] ins_stream;
  wire [                  `SL_NUM_SC*`SL_BANK_W-1:0] ins_bank;
  wire [                   `SL_NUM_SC*`SL_ROW_W-1:0] ins_row;
  wire [                   `SL_NUM_SC*`SL_COL_W-1:0] ins_col;
  wire [              `SL_NUM_SC*`SL_RTN_SLOT_W-1:0] ins_slot;
  wire [                             `SL_MASK_W-1:0] ins_mask;
  wire [                             `SL_LINE_W-1:0] ins_data;
  wire [                          `SL_NUM_PORTS-1:0] wr_admit;
  wire [                           2*`SL_NUM_SC-1:0] rq_free_valid;
  wire [                2*`SL_NUM_SC*`SL_PORT_W-1:0] rq_free_port;
  wire [                             `SL_NUM_SC-1:0] wq_free_valid;
  wire [                  `SL_NUM_SC*`SL_PORT_W-1:0] wq_free_port;
  wire [                             `SL_NUM_SC-1:0] wq_alloc_valid;
  wire [                  `SL_NUM_SC*`SL_PORT_W-1:0] wq_alloc_port;

  // Return path
  wire [                             `SL_NUM_SC-1:0] sc_rtn_valid;
  wire [                             `SL_NUM_SC-1:0] sc_rtn_ready;
  wire [                  `SL_NUM_SC*`SL_PORT_W-1:0] sc_rtn_port;
  wire [              `SL_NUM_SC*`SL_RTN_SLOT_W-1:0] sc_rtn_slot;
  wire [                  `SL_NUM_SC*`SL_LINE_W-1:0] sc_rtn_data;
  wire [              `SL_NUM_SC*`SL_AXI_RESP_W-1:0] sc_rtn_resp;
  wire [                          `SL_NUM_PORTS-1:0] rtn_valid;
  wire [           `SL_NUM_PORTS*`SL_RTN_SLOT_W-1:0] rtn_slot;
  wire [               `SL_NUM_PORTS*`SL_LINE_W-1:0] rtn_data;
  wire [           `SL_NUM_PORTS*`SL_AXI_RESP_W-1:0] rtn_resp;

  // Reliability
  wire [                             `SL_NUM_SC-1:0] err_valid;
  wire [               `SL_NUM_SC*`SL_ECC_RES_W-1:0] err_type;
  wire [                  `SL_NUM_SC*`SL_PORT_W-1:0] err_port;
  wire [                             `SL_NUM_SC-1:0] err_retry;
  wire [                  `SL_NUM_SC*`SL_FOLD_W-1:0] err_fold;
  wire [              `SL_NUM_SC*`SL_ERR_SYND_W-1:0] err_synd;
  wire [                             `SL_NUM_SC-1:0] scrub_done;
  wire [                             `SL_NUM_SC-1:0] swb_drop;
  wire                                               scrub_valid;
  wire                                               scrub_ready;
  wire                                               scrub_sc;
  wire [                             `SL_BANK_W-1:0] scrub_bank;
  wire [                              `SL_ROW_W-1:0] scrub_row;
  wire [                              `SL_COL_W-1:0] scrub_col;
  wire [                         `SL_REP_BANK_W-1:0] scrub_spare_idx;
  wire [                              `SL_ROW_W-1:0] scrub_spare_row;
  wire [                             `SL_NUM_SC-1:0] err_final;
  wire                                               ev_poison;
  wire                                               event_valid;
  wire [                          `SL_ECC_RES_W-1:0] event_type;
  wire [                             `SL_PORT_W-1:0] event_port;
  wire                                               event_sc;
  wire                                               event_final;
  wire [                             `SL_FOLD_W-1:0] event_fold;
  wire [                          `SL_REP_DEV_W-1:0] event_dev;

  // Repair unit: copy reads, window destinations, redirect and lock state
  wire                                               copy_valid;
  wire                                               copy_ready;
  wire                                               copy_sc;
  wire [                             `SL_BANK_W-1:0] copy_bank;
  wire [                              `SL_ROW_W-1:0] copy_row;
  wire [                              `SL_COL_W-1:0] copy_col;
  wire [                          `SL_REP_WIN_W-1:0] copy_slot;
  wire [                 `SL_REP_WIN*`SL_BANK_W-1:0] copy_dst_bank;
  wire [                  `SL_REP_WIN*`SL_ROW_W-1:0] copy_dst_row;
  wire [                  `SL_REP_WIN*`SL_COL_W-1:0] copy_dst_col;
  wire [                             `SL_NUM_SC-1:0] copy_done;
  wire [               `SL_NUM_SC*`SL_REP_WIN_W-1:0] copy_done_slot;
  wire [                          `SL_REP_RANKS-1:0] spare_valid;
  wire [           `SL_REP_RANKS*`SL_REP_BANK_W-1:0] spare_bank;
  wire                                               spare_busy;
  wire [                         `SL_REP_RANK_W-1:0] spare_sel;
  wire [                              `SL_ROW_W-1:0] copy_next_row;
  wire [                              `SL_COL_W-1:0] copy_next_col;
  wire                                               redir_valid;
  wire                                               redir_sc;
  wire [                             `SL_BANK_W-1:0] redir_bank;
  wire [                              `SL_ROW_W-1:0] redir_row;
  wire [                        `SL_REP_PHASE_W-1:0] redir_phase;
  wire [                             `SL_BANK_W-1:0] redir_dst_bank;
  wire [                              `SL_ROW_W-1:0] redir_dst_row;
  wire [                            `SL_REP_WIN-1:0] lock_valid;
  wire [                            `SL_REP_WIN-1:0] lock_sc;
  wire [                 `SL_REP_WIN*`SL_BANK_W-1:0] lock_bank;
  wire [                  `SL_REP_WIN*`SL_ROW_W-1:0] lock_row;
  wire [                  `SL_REP_WIN*`SL_COL_W-1:0] lock_col;

  // Repair sequence: hold and start from the repair unit, steps through sl_init
  wire                                               rep_ppr_hold;
  wire                                               rep_ppr_start;
  wire                                               rep_ppr_sc;
  wire                                               rep_ppr_rank;
  wire [                               `SL_BG_W-1:0] rep_ppr_bg;
  wire [                               `SL_BA_W-1:0] rep_ppr_ba;
  wire [                              `SL_ROW_W-1:0] rep_ppr_row;
  wire                                               rep_ppr_quiet;
  wire                                               rep_ppr_done;
  wire [                             `SL_NUM_SC-1:0] ppr_hold;
  wire                                               ppr_rank;
  wire [                             `SL_NUM_SC-1:0] ppr_cmd_valid;
  wire [                          `SL_DFI_CMD_W-1:0] ppr_cmd;
  wire [                               `SL_BG_W-1:0] ppr_bg;
  wire [                               `SL_BA_W-1:0] ppr_ba;
  wire [                              `SL_ROW_W-1:0] ppr_row;
  wire [                      `SL_DFI_PAYLOAD_W-1:0] ppr_payload;
  wire [                             `SL_NUM_SC-1:0] ppr_quiet;
  wire [                             `SL_NUM_SC-1:0] ppr_cmd_done;
  wire [               `SL_NUM_SC*`SL_NUM_RANKS-1:0] quiesce_hold;
  wire [               `SL_NUM_SC*`SL_NUM_RANKS-1:0] ref_hold;
  wire [`SL_NUM_SC*`SL_NUM_RANKS*`SL_REF_ROOM_W-1:0] ref_room;
  wire [              `SL_NUM_SC*`SL_REF_LEFT_W-1:0] win_left;
  wire                                               ev_ce;
  wire                                               ev_ue;
  wire                                               ev_misaddr;
  wire                                               ev_log_ovf;
  wire                                               ev_scrub_pass;
  wire                                               ev_swb_drop;
  wire [                       `SL_ERRLOG_CNT_W-1:0] log_count;
  wire                                               log_ovf;
  wire [                         `SL_APB_DATA_W-1:0] log_info;
  wire [                         `SL_APB_DATA_W-1:0] log_addr;
  wire [                         `SL_APB_DATA_W-1:0] log_synd;
  wire                                               log_pop;
  wire                                               log_ovf_clr;

  // Register file outputs
  wire                                               ctrl_enable;
  wire                                               ctrl_sr_req;
  wire                                               init_start;
  wire [                       7*`SL_APB_DATA_W-1:0] cfg_tim;
  wire [                         `SL_APB_DATA_W-1:0] cfg_map_cfg;
  wire [                       8*`SL_APB_DATA_W-1:0] cfg_map_sel;
  wire [                       5*`SL_APB_DATA_W-1:0] cfg_hash;
  wire [        `SL_NUM_PORTS*`SL_FW_WINDOWS*32-1:0] cfg_fw_base;
  wire [        `SL_NUM_PORTS*`SL_FW_WINDOWS*32-1:0] cfg_fw_limit;
  wire [                          `SL_NUM_PORTS-1:0] fw_commit_req;
  wire [                          `SL_NUM_PORTS-1:0] fw_commit_ack;
  wire [                         `SL_APB_DATA_W-1:0] cfg_qos_cfg;
  wire [                         `SL_APB_DATA_W-1:0] cfg_qos_class;
  wire [                       8*`SL_APB_DATA_W-1:0] cfg_qos_slot;
  wire [           `SL_NUM_PORTS*`SL_APB_DATA_W-1:0] cfg_qos_port;
  wire [           `SL_NUM_PORTS*`SL_APB_DATA_W-1:0] cfg_qos_bucket;
  wire                                               qos_commit_req;
  wire                                               qos_commit_ack;
  wire [                       3*`SL_APB_DATA_W-1:0] cfg_sched;
  wire [                         `SL_APB_DATA_W-1:0] cfg_ref_cfg;
  wire [                         `SL_APB_DATA_W-1:0] cfg_ref_window;
  wire [                       2*`SL_APB_DATA_W-1:0] cfg_rh;
  wire [                         `SL_APB_DATA_W-1:0] cfg_ras;
  wire [                         `SL_APB_DATA_W-1:0] cfg_scrub_interval;
  wire [                         `SL_APB_DATA_W-1:0] cfg_init_cfg;
  wire [                         `SL_INIT_IDX_W-1:0] init_step_idx;
  wire [                         `SL_APB_DATA_W-1:0] init_step_word0;
  wire [                         `SL_APB_DATA_W-1:0] init_step_word1;
  wire                                               init_busy;
  wire                                               init_done;
  wire [                             `SL_NUM_SC-1:0] sched_idle;
  wire [                             `SL_NUM_SC-1:0] sr_active;
  wire [                             `SL_NUM_SC-1:0] ev_rd_unexp;
  wire [                          `SL_NUM_PORTS-1:0] ev_decerr;
  wire [                `SL_NUM_PORTS*`SL_CNT_W-1:0] port_rd_bytes;
  wire [                `SL_NUM_PORTS*`SL_CNT_W-1:0] port_wr_bytes;
  wire [                `SL_NUM_PORTS*`SL_LAT_W-1:0] port_worst_lat;
  wire [                `SL_NUM_PORTS*`SL_CNT_W-1:0] port_decerr;
  wire [                          `SL_NUM_PORTS-1:0] port_lat_clr;
  wire [                             `SL_BANK_W-1:0] bank_cnt_idx;
  wire [                   `SL_NUM_SC*`SL_CNT_W-1:0] bank_act_cnt;
  wire [                   `SL_NUM_SC*`SL_CNT_W-1:0] bank_mit_cnt;
  wire [                             `SL_NUM_SC-1:0] mit_charge;
  wire [                         `SL_APB_DATA_W-1:0] cfg_rep_cfg;
  wire [                         `SL_APB_DATA_W-1:0] cfg_rep_thresh;
  wire [                         `SL_APB_DATA_W-1:0] cfg_rep_pace;
  wire [                         `SL_APB_DATA_W-1:0] cfg_ppr_cfg;
  wire [         2*`SL_PPR_STEPS*`SL_APB_DATA_W-1:0] cfg_ppr_step;
  wire                                               rep_req_valid;
  wire                                               rep_spare_wr;
  wire                                               rep_ppr_res_wr;
  wire [                         `SL_APB_DATA_W-1:0] rep_wr_data;
  wire [                                        3:0] rep_wr_strb;
  wire [                         `SL_APB_DATA_W-1:0] rep_status;
  wire [                         `SL_APB_DATA_W-1:0] rep_current;
  wire [                         `SL_APB_DATA_W-1:0] rep_result;
  wire [                         `SL_APB_DATA_W-1:0] rep_cand_row;
  wire [                         `SL_APB_DATA_W-1:0] rep_cand_bank;
  wire [                         `SL_APB_DATA_W-1:0] rep_dev_fail;
  wire [                         `SL_APB_DATA_W-1:0] rep_spare;
  wire [                         `SL_APB_DATA_W-1:0] rep_ppr_res;
  wire [                         `SL_APB_DATA_W-1:0] rep_ppr_len;
  wire [                         `SL_APB_DATA_W-1:0] rep_drops;
  wire [                      `SL_REP_TAB_IDX_W-1:0] rep_tab_idx;
  wire [                         `SL_APB_DATA_W-1:0] rep_tab_data;
  wire                                               ev_rep_row;
  wire                                               ev_rep_bank;
  wire                                               ev_rep_dev;
  wire                                               ev_rep_done;
  wire                                               ev_rep_refused;
  wire                                               ev_rep_drop;

  // Initialization commands
  wire                                               init_cmd_valid;
  wire [                          `SL_DFI_CMD_W-1:0] init_cmd_cmd;
  wire [                           `SL_DFI_CS_W-1:0] init_cmd_cs;
  wire                                               init_cmd_ab;
  wire [                      `SL_DFI_PAYLOAD_W-1:0] init_cmd_payload;

  // Frame boundary, synchronized
  wire                                               frame_sync_q;

  // DFI-style ports, packed per subchannel
  wire [                             `SL_NUM_SC-1:0] dfi_cmd0_valid;
  wire [               `SL_NUM_SC*`SL_DFI_CMD_W-1:0] dfi_cmd0_cmd;
  wire [                `SL_NUM_SC*`SL_DFI_CS_W-1:0] dfi_cmd0_cs;
  wire [                    `SL_NUM_SC*`SL_BG_W-1:0] dfi_cmd0_bg;
  wire [                    `SL_NUM_SC*`SL_BA_W-1:0] dfi_cmd0_ba;
  wire [              `SL_NUM_SC*`SL_DFI_ADDR_W-1:0] dfi_cmd0_addr;
  wire [                             `SL_NUM_SC-1:0] dfi_cmd0_ab;
  wire [           `SL_NUM_SC*`SL_DFI_PAYLOAD_W-1:0] dfi_cmd0_payload;
  wire [                             `SL_NUM_SC-1:0] dfi_cmd1_valid;
  wire [               `SL_NUM_SC*`SL_DFI_CMD_W-1:0] dfi_cmd1_cmd;
  wire [                `SL_NUM_SC*`SL_DFI_CS_W-1:0] dfi_cmd1_cs;
  wire [                    `SL_NUM_SC*`SL_BG_W-1:0] dfi_cmd1_bg;
  wire [                    `SL_NUM_SC*`SL_BA_W-1:0] dfi_cmd1_ba;
  wire [              `SL_NUM_SC*`SL_DFI_ADDR_W-1:0] dfi_cmd1_addr;
  wire [                             `SL_NUM_SC-1:0] dfi_cmd1_ab;
  wire [           `SL_NUM_SC*`SL_DFI_PAYLOAD_W-1:0] dfi_cmd1_payload;
  wire [              `SL_NUM_SC*`SL_DFI_DATA_W-1:0] dfi_wrdata;
  wire [                             `SL_NUM_SC-1:0] dfi_wrdata_en;
  wire [              `SL_NUM_SC*`SL_DFI_DATA_W-1:0] dfi_rddata;
  wire [                             `SL_NUM_SC-1:0] dfi_rddata_valid;

  // Reset registers. rst_n is registered once per unit instance, so that each
  // copy drives the tree of one unit and meets the clock like any data path.
  // The units therefore enter and leave reset one cycle after rst_n. To keep
  // the ports closed in the cycle that follows the first edge that samples
  // rst_n low, every ready and valid output, irq and every DFI field are held
  // low while the driving unit's copy is low.
  reg  [                          `SL_NUM_PORTS-1:0] rst_port_reg;
  reg  [                          `SL_NUM_PORTS-1:0] rst_amap_reg;
  reg                                                rst_qos_reg;
  reg  [                             `SL_NUM_SC-1:0] rst_sched_reg;
  reg  [                             `SL_NUM_SC-1:0] rst_bank_reg;
  reg  [                             `SL_NUM_SC-1:0] rst_rh_reg;
  reg  [                             `SL_NUM_SC-1:0] rst_ref_reg;
  reg  [                             `SL_NUM_SC-1:0] rst_ecc_reg;
  reg  [                             `SL_NUM_SC-1:0] rst_phy_reg;
  reg                                                rst_xbar_reg;
  reg                                                rst_init_reg;
  reg                                                rst_sync_reg;
  reg                                                rst_ras_reg;
  reg                                                rst_repair_reg;
  reg                                                rst_csr_reg;

  // Copies kept apart, one per unit instance
  (* keep *)
  always @(posedge clk) begin
    rst_port_reg  <= {`SL_NUM_PORTS{rst_n}};
    rst_amap_reg  <= {`SL_NUM_PORTS{rst_n}};
    rst_qos_reg   <= rst_n;
    rst_sched_reg <= {`SL_NUM_SC{rst_n}};
    rst_bank_reg  <= {`SL_NUM_SC{rst_n}};
    rst_rh_reg    <= {`SL_NUM_SC{rst_n}};
    rst_ref_reg   <= {`SL_NUM_SC{rst_n}};
    rst_ecc_reg   <= {`SL_NUM_SC{rst_n}};
    rst_phy_reg   <= {`SL_NUM_SC{rst_n}};
    rst_xbar_reg  <= rst_n;
    rst_init_reg  <= rst_n;
    rst_sync_reg  <= rst_n;
    rst_ras_reg   <= rst_n;
    rst_repair_reg <= rst_n;
    rst_csr_reg   <= rst_n;
  end

  // Port hold
  wire [               `SL_NUM_PORTS-1:0] port_out_en = rst_port_reg;
  wire [                  `SL_NUM_SC-1:0] phy_out_en = rst_phy_reg;
  wire                                    csr_out_en = rst_csr_reg;
  wire [               `SL_NUM_PORTS-1:0] port_awready;
  wire [               `SL_NUM_PORTS-1:0] port_wready;
  wire [               `SL_NUM_PORTS-1:0] port_bvalid;
  wire [               `SL_NUM_PORTS-1:0] port_arready;
  wire [               `SL_NUM_PORTS-1:0] port_rvalid;
  wire                                    csr_pready;
  wire [          `SL_NUM_PORTS*ID_W-1:0] port_bid;
  wire [`SL_NUM_PORTS*`SL_AXI_RESP_W-1:0] port_bresp;
  wire [          `SL_NUM_PORTS*ID_W-1:0] port_rid;
  wire [`SL_NUM_PORTS*`SL_AXI_DATA_W-1:0] port_rdata;
  wire [`SL_NUM_PORTS*`SL_AXI_RESP_W-1:0] port_rresp;
  wire [               `SL_NUM_PORTS-1:0] port_rlast;
  wire                                    csr_irq;

  assign s_axi0_awready = port_awready[0] & port_out_en[0];
  assign s_axi0_wready = port_wready[0] & port_out_en[0];
  assign s_axi0_bvalid = port_bvalid[0] & port_out_en[0];
  assign s_axi0_arready = port_arready[0] & port_out_en[0];
  assign s_axi0_rvalid = port_rvalid[0] & port_out_en[0];
  assign s_axi1_awready = port_awready[1] & port_out_en[1];
  assign s_axi1_wready = port_wready[1] & port_out_en[1];
  assign s_axi1_bvalid = port_bvalid[1] & port_out_en[1];
  assign s_axi1_arready = port_arready[1] & port_out_en[1];
  assign s_axi1_rvalid = port_rvalid[1] & port_out_en[1];
  assign s_axi2_awready = port_awready[2] & port_out_en[2];
  assign s_axi2_wready = port_wready[2] & port_out_en[2];
  assign s_axi2_bvalid = port_bvalid[2] & port_out_en[2];
  assign s_axi2_arready = port_arready[2] & port_out_en[2];
  assign s_axi2_rvalid = port_rvalid[2] & port_out_en[2];
  assign s_axi3_awready = port_awready[3] & port_out_en[3];
  assign s_axi3_wready = port_wready[3] & port_out_en[3];
  assign s_axi3_bvalid = port_bvalid[3] & port_out_en[3];
  assign s_axi3_arready = port_arready[3] & port_out_en[3];
  assign s_axi3_rvalid = port_rvalid[3] & port_out_en[3];
  assign s_axi4_awready = port_awready[4] & port_out_en[4];
  assign s_axi4_wready = port_wready[4] & port_out_en[4];
  assign s_axi4_bvalid = port_bvalid[4] & port_out_en[4];
  assign s_axi4_arready = port_arready[4] & port_out_en[4];
  assign s_axi4_rvalid = port_rvalid[4] & port_out_en[4];
  assign s_axi5_awready = port_awready[5] & port_out_en[5];
  assign s_axi5_wready = port_wready[5] & port_out_en[5];
  assign s_axi5_bvalid = port_bvalid[5] & port_out_en[5];
  assign s_axi5_arready = port_arready[5] & port_out_en[5];
  assign s_axi5_rvalid = port_rvalid[5] & port_out_en[5];
  assign s_apb_pready = csr_pready & csr_out_en;
  assign irq = csr_irq & csr_out_en;

  // Response payloads are 0 while their valid is low, so that no output is
  // unknown after reset (the port leaves its payload registers unreset)
  assign s_axi0_bid = port_bid[0*ID_W+:ID_W] & {ID_W{s_axi0_bvalid}};
  assign s_axi0_bresp = port_bresp[0*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] & {`SL_AXI_RESP_W{s_axi0_bvalid}};
  assign s_axi0_rid = port_rid[0*ID_W+:ID_W] & {ID_W{s_axi0_rvalid}};
  assign s_axi0_rdata = port_rdata[0*`SL_AXI_DATA_W+:`SL_AXI_DATA_W] & {`SL_AXI_DATA_W{s_axi0_rvalid}};
  assign s_axi0_rresp = port_rresp[0*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] & {`SL_AXI_RESP_W{s_axi0_rvalid}};
  assign s_axi0_rlast = port_rlast[0] & s_axi0_rvalid;
  assign s_axi1_bid = port_bid[1*ID_W+:ID_W] & {ID_W{s_axi1_bvalid}};
  assign s_axi1_bresp = port_bresp[1*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] & {`SL_AXI_RESP_W{s_axi1_bvalid}};
  assign s_axi1_rid = port_rid[1*ID_W+:ID_W] & {ID_W{s_axi1_rvalid}};
  assign s_axi1_rdata = port_rdata[1*`SL_AXI_DATA_W+:`SL_AXI_DATA_W] & {`SL_AXI_DATA_W{s_axi1_rvalid}};
  assign s_axi1_rresp = port_rresp[1*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] & {`SL_AXI_RESP_W{s_axi1_rvalid}};
  assign s_axi1_rlast = port_rlast[1] & s_axi1_rvalid;
  assign s_axi2_bid = port_bid[2*ID_W+:ID_W] & {ID_W{s_axi2_bvalid}};
  assign s_axi2_bresp = port_bresp[2*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] & {`SL_AXI_RESP_W{s_axi2_bvalid}};
  assign s_axi2_rid = port_rid[2*ID_W+:ID_W] & {ID_W{s_axi2_rvalid}};
  assign s_axi2_rdata = port_rdata[2*`SL_AXI_DATA_W+:`SL_AXI_DATA_W] & {`SL_AXI_DATA_W{s_axi2_rvalid}};
  assign s_axi2_rresp = port_rresp[2*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] & {`SL_AXI_RESP_W{s_axi2_rvalid}};
  assign s_axi2_rlast = port_rlast[2] & s_axi2_rvalid;
  assign s_axi3_bid = port_bid[3*ID_W+:ID_W] & {ID_W{s_axi3_bvalid}};
  assign s_axi3_bresp = port_bresp[3*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] & {`SL_AXI_RESP_W{s_axi3_bvalid}};
  assign s_axi3_rid = port_rid[3*ID_W+:ID_W] & {ID_W{s_axi3_rvalid}};
  assign s_axi3_rdata = port_rdata[3*`SL_AXI_DATA_W+:`SL_AXI_DATA_W] & {`SL_AXI_DATA_W{s_axi3_rvalid}};
  assign s_axi3_rresp = port_rresp[3*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] & {`SL_AXI_RESP_W{s_axi3_rvalid}};
  assign s_axi3_rlast = port_rlast[3] & s_axi3_rvalid;
  assign s_axi4_bid = port_bid[4*ID_W+:ID_W] & {ID_W{s_axi4_bvalid}};
  assign s_axi4_bresp = port_bresp[4*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] & {`SL_AXI_RESP_W{s_axi4_bvalid}};
  assign s_axi4_rid = port_rid[4*ID_W+:ID_W] & {ID_W{s_axi4_rvalid}};
  assign s_axi4_rdata = port_rdata[4*`SL_AXI_DATA_W+:`SL_AXI_DATA_W] & {`SL_AXI_DATA_W{s_axi4_rvalid}};
  assign s_axi4_rresp = port_rresp[4*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] & {`SL_AXI_RESP_W{s_axi4_rvalid}};
  assign s_axi4_rlast = port_rlast[4] & s_axi4_rvalid;
  assign s_axi5_bid = port_bid[5*ID_W+:ID_W] & {ID_W{s_axi5_bvalid}};
  assign s_axi5_bresp = port_bresp[5*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] & {`SL_AXI_RESP_W{s_axi5_bvalid}};
  assign s_axi5_rid = port_rid[5*ID_W+:ID_W] & {ID_W{s_axi5_rvalid}};
  assign s_axi5_rdata = port_rdata[5*`SL_AXI_DATA_W+:`SL_AXI_DATA_W] & {`SL_AXI_DATA_W{s_axi5_rvalid}};
  assign s_axi5_rresp = port_rresp[5*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] & {`SL_AXI_RESP_W{s_axi5_rvalid}};
  assign s_axi5_rlast = port_rlast[5] & s_axi5_rvalid;

  // DFI outputs, every field 0 while the port is held
  assign m_dfi0_cmd0_valid = dfi_cmd0_valid[0] & phy_out_en[0];
  assign m_dfi0_cmd0_cmd = dfi_cmd0_cmd[0*`SL_DFI_CMD_W+:`SL_DFI_CMD_W] & {`SL_DFI_CMD_W{phy_out_en[0]}};
  assign m_dfi0_cmd0_cs = dfi_cmd0_cs[0*`SL_DFI_CS_W+:`SL_DFI_CS_W] & {`SL_DFI_CS_W{phy_out_en[0]}};
  assign m_dfi0_cmd0_bg = dfi_cmd0_bg[0*`SL_BG_W+:`SL_BG_W] & {`SL_BG_W{phy_out_en[0]}};
  assign m_dfi0_cmd0_ba = dfi_cmd0_ba[0*`SL_BA_W+:`SL_BA_W] & {`SL_BA_W{phy_out_en[0]}};
  assign m_dfi0_cmd0_addr = dfi_cmd0_addr[0*`SL_DFI_ADDR_W+:`SL_DFI_ADDR_W] & {`SL_DFI_ADDR_W{phy_out_en[0]}};
  assign m_dfi0_cmd0_ab = dfi_cmd0_ab[0] & phy_out_en[0];
  assign m_dfi0_cmd0_payload = dfi_cmd0_payload[0*`SL_DFI_PAYLOAD_W+:`SL_DFI_PAYLOAD_W] & {`SL_DFI_PAYLOAD_W{phy_out_en[0]}};
  assign m_dfi0_cmd1_valid = dfi_cmd1_valid[0] & phy_out_en[0];
  assign m_dfi0_cmd1_cmd = dfi_cmd1_cmd[0*`SL_DFI_CMD_W+:`SL_DFI_CMD_W] & {`SL_DFI_CMD_W{phy_out_en[0]}};
  assign m_dfi0_cmd1_cs = dfi_cmd1_cs[0*`SL_DFI_CS_W+:`SL_DFI_CS_W] & {`SL_DFI_CS_W{phy_out_en[0]}};
  assign m_dfi0_cmd1_bg = dfi_cmd1_bg[0*`SL_BG_W+:`SL_BG_W] & {`SL_BG_W{phy_out_en[0]}};
  assign m_dfi0_cmd1_ba = dfi_cmd1_ba[0*`SL_BA_W+:`SL_BA_W] & {`SL_BA_W{phy_out_en[0]}};
  assign m_dfi0_cmd1_addr = dfi_cmd1_addr[0*`SL_DFI_ADDR_W+:`SL_DFI_ADDR_W] & {`SL_DFI_ADDR_W{phy_out_en[0]}};
  assign m_dfi0_cmd1_ab = dfi_cmd1_ab[0] & phy_out_en[0];
  assign m_dfi0_cmd1_payload = dfi_cmd1_payload[0*`SL_DFI_PAYLOAD_W+:`SL_DFI_PAYLOAD_W] & {`SL_DFI_PAYLOAD_W{phy_out_en[0]}};
  assign m_dfi0_wrdata = dfi_wrdata[0*`SL_DFI_DATA_W+:`SL_DFI_DATA_W] & {`SL_DFI_DATA_W{phy_out_en[0]}};
  assign m_dfi0_wrdata_en = dfi_wrdata_en[0] & phy_out_en[0];
  assign m_dfi1_cmd0_valid = dfi_cmd0_valid[1] & phy_out_en[1];
  assign m_dfi1_cmd0_cmd = dfi_cmd0_cmd[1*`SL_DFI_CMD_W+:`SL_DFI_CMD_W] & {`SL_DFI_CMD_W{phy_out_en[1]}};
  assign m_dfi1_cmd0_cs = dfi_cmd0_cs[1*`SL_DFI_CS_W+:`SL_DFI_CS_W] & {`SL_DFI_CS_W{phy_out_en[1]}};
  assign m_dfi1_cmd0_bg = dfi_cmd0_bg[1*`SL_BG_W+:`SL_BG_W] & {`SL_BG_W{phy_out_en[1]}};
  assign m_dfi1_cmd0_ba = dfi_cmd0_ba[1*`SL_BA_W+:`SL_BA_W] & {`SL_BA_W{phy_out_en[1]}};
  assign m_dfi1_cmd0_addr = dfi_cmd0_addr[1*`SL_DFI_ADDR_W+:`SL_DFI_ADDR_W] & {`SL_DFI_ADDR_W{phy_out_en[1]}};
  assign m_dfi1_cmd0_ab = dfi_cmd0_ab[1] & phy_out_en[1];
  assign m_dfi1_cmd0_payload = dfi_cmd0_payload[1*`SL_DFI_PAYLOAD_W+:`SL_DFI_PAYLOAD_W] & {`SL_DFI_PAYLOAD_W{phy_out_en[1]}};
  assign m_dfi1_cmd1_valid = dfi_cmd1_valid[1] & phy_out_en[1];
  assign m_dfi1_cmd1_cmd = dfi_cmd1_cmd[1*`SL_DFI_CMD_W+:`SL_DFI_CMD_W] & {`SL_DFI_CMD_W{phy_out_en[1]}};
  assign m_dfi1_cmd1_cs = dfi_cmd1_cs[1*`SL_DFI_CS_W+:`SL_DFI_CS_W] & {`SL_DFI_CS_W{phy_out_en[1]}};
  assign m_dfi1_cmd1_bg = dfi_cmd1_bg[1*`SL_BG_W+:`SL_BG_W] & {`SL_BG_W{phy_out_en[1]}};
  assign m_dfi1_cmd1_ba = dfi_cmd1_ba[1*`SL_BA_W+:`SL_BA_W] & {`SL_BA_W{phy_out_en[1]}};
  assign m_dfi1_cmd1_addr = dfi_cmd1_addr[1*`SL_DFI_ADDR_W+:`SL_DFI_ADDR_W] & {`SL_DFI_ADDR_W{phy_out_en[1]}};
  assign m_dfi1_cmd1_ab = dfi_cmd1_ab[1] & phy_out_en[1];
  assign m_dfi1_cmd1_payload = dfi_cmd1_payload[1*`SL_DFI_PAYLOAD_W+:`SL_DFI_PAYLOAD_W] & {`SL_DFI_PAYLOAD_W{phy_out_en[1]}};
  assign m_dfi1_wrdata = dfi_wrdata[1*`SL_DFI_DATA_W+:`SL_DFI_DATA_W] & {`SL_DFI_DATA_W{phy_out_en[1]}};
  assign m_dfi1_wrdata_en = dfi_wrdata_en[1] & phy_out_en[1];
  assign dfi_rddata = {m_dfi1_rddata, m_dfi0_rddata};
  assign dfi_rddata_valid = {m_dfi1_rddata_valid, m_dfi0_rddata_valid};

  sl_port #(
      .ID_W(ID_W)
  ) u_port0 (
      .clk          (clk),
      .rst_n        (rst_port_reg[0]),
      .s_axi_awid   (s_axi0_awid),
      .s_axi_awaddr (s_axi0_awaddr),
      .s_axi_awlen  (s_axi0_awlen),
      .s_axi_awsize (s_axi0_awsize),
      .s_axi_awburst(s_axi0_awburst),
      .s_axi_awlock (s_axi0_awlock),
      .s_axi_awcache(s_axi0_awcache),
      .s_axi_awprot (s_axi0_awprot),
      .s_axi_awqos  (s_axi0_awqos),
      .s_axi_awvalid(s_axi0_awvalid),
      .s_axi_awready(port_awready[0]),
      .s_axi_wdata  (s_axi0_wdata),
      .s_axi_wstrb  (s_axi0_wstrb),
      .s_axi_wlast  (s_axi0_wlast),
      .s_axi_wvalid (s_axi0_wvalid),
      .s_axi_wready (port_wready[0]),
      .s_axi_bid    (port_bid[0*ID_W+:ID_W]),
      .s_axi_bresp  (port_bresp[0*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .s_axi_bvalid (port_bvalid[0]),
      .s_axi_bready (s_axi0_bready),
      .s_axi_arid   (s_axi0_arid),
      .s_axi_araddr (s_axi0_araddr),
      .s_axi_arlen  (s_axi0_arlen),
      .s_axi_arsize (s_axi0_arsize),
      .s_axi_arburst(s_axi0_arburst),
      .s_axi_arlock (s_axi0_arlock),
      .s_axi_arcache(s_axi0_arcache),
      .s_axi_arprot (s_axi0_arprot),
      .s_axi_arqos  (s_axi0_arqos),
      .s_axi_arvalid(s_axi0_arvalid),
      .s_axi_arready(port_arready[0]),
      .s_axi_rid    (port_rid[0*ID_W+:ID_W]),
      .s_axi_rdata  (port_rdata[0*`SL_AXI_DATA_W+:`SL_AXI_DATA_W]),
      .s_axi_rresp  (port_rresp[0*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .s_axi_rlast  (port_rlast[0]),
      .s_axi_rvalid (port_rvalid[0]),
      .s_axi_rready (s_axi0_rready),
      .m_req_valid  (port_req_valid[0]),
      .m_req_ready  (port_req_ready[0]),
      .m_req_write  (port_req_write[0]),
      .m_req_addr   (port_req_addr[0*`SL_LINE_ADDR_W+:`SL_LINE_ADDR_W]),
      .m_req_slot   (port_req_slot[0*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .m_req_mask   (port_req_mask[0*`SL_MASK_W+:`SL_MASK_W]),
      .m_req_data   (port_req_data[0*`SL_LINE_W+:`SL_LINE_W]),
      .wr_admit     (wr_admit[0]),
      .s_rtn_valid  (rtn_valid[0]),
      .s_rtn_slot   (rtn_slot[0*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .s_rtn_data   (rtn_data[0*`SL_LINE_W+:`SL_LINE_W]),
      .s_rtn_resp   (rtn_resp[0*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .cfg_map_cfg  (cfg_map_cfg),
      .cfg_map_sel  (cfg_map_sel),
      .cfg_fw_base  (cfg_fw_base[0*`SL_FW_WINDOWS*32+:`SL_FW_WINDOWS*32]),
      .cfg_fw_limit (cfg_fw_limit[0*`SL_FW_WINDOWS*32+:`SL_FW_WINDOWS*32]),
      .fw_commit_req(fw_commit_req[0]),
      .fw_commit_ack(fw_commit_ack[0]),
      .cnt_rd_bytes (port_rd_bytes[0*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_wr_bytes (port_wr_bytes[0*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_worst_lat(port_worst_lat[0*`SL_LAT_W+:`SL_LAT_W]),
      .cnt_decerr   (port_decerr[0*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_lat_clr  (port_lat_clr[0]),
      .ev_decerr    (ev_decerr[0])
  );

  sl_amap u_amap0 (
      .clk            (clk),
      .rst_n          (rst_amap_reg[0]),
      .ctrl_enable    (ctrl_enable),
      .s_req_valid    (port_req_valid[0]),
      .s_req_ready    (port_req_ready[0]),
      .s_req_write    (port_req_write[0]),
      .s_req_addr     (port_req_addr[0*`SL_LINE_ADDR_W+:`SL_LINE_ADDR_W]),
      .s_req_slot     (port_req_slot[0*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .s_req_mask     (port_req_mask[0*`SL_MASK_W+:`SL_MASK_W]),
      .s_req_data     (port_req_data[0*`SL_LINE_W+:`SL_LINE_W]),
      .m_req_valid    (map_req_valid[0]),
      .m_req_ready    (map_req_ready[0]),
      .m_req_write    (map_req_write[0]),
      .m_req_sc       (map_req_sc[0]),
      .m_req_bank     (map_req_bank[0*`SL_BANK_W+:`SL_BANK_W]),
      .m_req_row      (map_req_row[0*`SL_ROW_W+:`SL_ROW_W]),
      .m_req_col      (map_req_col[0*`SL_COL_W+:`SL_COL_W]),
      .m_req_slot     (map_req_slot[0*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .m_req_mask     (map_req_mask[0*`SL_MASK_W+:`SL_MASK_W]),
      .m_req_data     (map_req_data[0*`SL_LINE_W+:`SL_LINE_W]),
      .m_req_oor      (map_req_oor[0]),
      .m_req_spare_idx(map_req_spare_idx[0*`SL_REP_BANK_W+:`SL_REP_BANK_W]),
      .m_req_spare_row(map_req_spare_row[0*`SL_ROW_W+:`SL_ROW_W]),
      .cfg_map_cfg    (cfg_map_cfg),
      .cfg_map_sel    (cfg_map_sel),
      .cfg_hash       (cfg_hash)
  );

  sl_port #(
      .ID_W(ID_W)
  ) u_port1 (
      .clk          (clk),
      .rst_n        (rst_port_reg[1]),
      .s_axi_awid   (s_axi1_awid),
      .s_axi_awaddr (s_axi1_awaddr),
      .s_axi_awlen  (s_axi1_awlen),
      .s_axi_awsize (s_axi1_awsize),
      .s_axi_awburst(s_axi1_awburst),
      .s_axi_awlock (s_axi1_awlock),
      .s_axi_awcache(s_axi1_awcache),
      .s_axi_awprot (s_axi1_awprot),
      .s_axi_awqos  (s_axi1_awqos),
      .s_axi_awvalid(s_axi1_awvalid),
      .s_axi_awready(port_awready[1]),
      .s_axi_wdata  (s_axi1_wdata),
      .s_axi_wstrb  (s_axi1_wstrb),
      .s_axi_wlast  (s_axi1_wlast),
      .s_axi_wvalid (s_axi1_wvalid),
      .s_axi_wready (port_wready[1]),
      .s_axi_bid    (port_bid[1*ID_W+:ID_W]),
      .s_axi_bresp  (port_bresp[1*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .s_axi_bvalid (port_bvalid[1]),
      .s_axi_bready (s_axi1_bready),
      .s_axi_arid   (s_axi1_arid),
      .s_axi_araddr (s_axi1_araddr),
      .s_axi_arlen  (s_axi1_arlen),
      .s_axi_arsize (s_axi1_arsize),
      .s_axi_arburst(s_axi1_arburst),
      .s_axi_arlock (s_axi1_arlock),
      .s_axi_arcache(s_axi1_arcache),
      .s_axi_arprot (s_axi1_arprot),
      .s_axi_arqos  (s_axi1_arqos),
      .s_axi_arvalid(s_axi1_arvalid),
      .s_axi_arready(port_arready[1]),
      .s_axi_rid    (port_rid[1*ID_W+:ID_W]),
      .s_axi_rdata  (port_rdata[1*`SL_AXI_DATA_W+:`SL_AXI_DATA_W]),
      .s_axi_rresp  (port_rresp[1*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .s_axi_rlast  (port_rlast[1]),
      .s_axi_rvalid (port_rvalid[1]),
      .s_axi_rready (s_axi1_rready),
      .m_req_valid  (port_req_valid[1]),
      .m_req_ready  (port_req_ready[1]),
      .m_req_write  (port_req_write[1]),
      .m_req_addr   (port_req_addr[1*`SL_LINE_ADDR_W+:`SL_LINE_ADDR_W]),
      .m_req_slot   (port_req_slot[1*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .m_req_mask   (port_req_mask[1*`SL_MASK_W+:`SL_MASK_W]),
      .m_req_data   (port_req_data[1*`SL_LINE_W+:`SL_LINE_W]),
      .wr_admit     (wr_admit[1]),
      .s_rtn_valid  (rtn_valid[1]),
      .s_rtn_slot   (rtn_slot[1*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .s_rtn_data   (rtn_data[1*`SL_LINE_W+:`SL_LINE_W]),
      .s_rtn_resp   (rtn_resp[1*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .cfg_map_cfg  (cfg_map_cfg),
      .cfg_map_sel  (cfg_map_sel),
      .cfg_fw_base  (cfg_fw_base[1*`SL_FW_WINDOWS*32+:`SL_FW_WINDOWS*32]),
      .cfg_fw_limit (cfg_fw_limit[1*`SL_FW_WINDOWS*32+:`SL_FW_WINDOWS*32]),
      .fw_commit_req(fw_commit_req[1]),
      .fw_commit_ack(fw_commit_ack[1]),
      .cnt_rd_bytes (port_rd_bytes[1*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_wr_bytes (port_wr_bytes[1*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_worst_lat(port_worst_lat[1*`SL_LAT_W+:`SL_LAT_W]),
      .cnt_decerr   (port_decerr[1*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_lat_clr  (port_lat_clr[1]),
      .ev_decerr    (ev_decerr[1])
  );

  sl_amap u_amap1 (
      .clk            (clk),
      .rst_n          (rst_amap_reg[1]),
      .ctrl_enable    (ctrl_enable),
      .s_req_valid    (port_req_valid[1]),
      .s_req_ready    (port_req_ready[1]),
      .s_req_write    (port_req_write[1]),
      .s_req_addr     (port_req_addr[1*`SL_LINE_ADDR_W+:`SL_LINE_ADDR_W]),
      .s_req_slot     (port_req_slot[1*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .s_req_mask     (port_req_mask[1*`SL_MASK_W+:`SL_MASK_W]),
      .s_req_data     (port_req_data[1*`SL_LINE_W+:`SL_LINE_W]),
      .m_req_valid    (map_req_valid[1]),
      .m_req_ready    (map_req_ready[1]),
      .m_req_write    (map_req_write[1]),
      .m_req_sc       (map_req_sc[1]),
      .m_req_bank     (map_req_bank[1*`SL_BANK_W+:`SL_BANK_W]),
      .m_req_row      (map_req_row[1*`SL_ROW_W+:`SL_ROW_W]),
      .m_req_col      (map_req_col[1*`SL_COL_W+:`SL_COL_W]),
      .m_req_slot     (map_req_slot[1*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .m_req_mask     (map_req_mask[1*`SL_MASK_W+:`SL_MASK_W]),
      .m_req_data     (map_req_data[1*`SL_LINE_W+:`SL_LINE_W]),
      .m_req_oor      (map_req_oor[1]),
      .m_req_spare_idx(map_req_spare_idx[1*`SL_REP_BANK_W+:`SL_REP_BANK_W]),
      .m_req_spare_row(map_req_spare_row[1*`SL_ROW_W+:`SL_ROW_W]),
      .cfg_map_cfg    (cfg_map_cfg),
      .cfg_map_sel    (cfg_map_sel),
      .cfg_hash       (cfg_hash)
  );

  sl_port #(
      .ID_W(ID_W)
  ) u_port2 (
      .clk          (clk),
      .rst_n        (rst_port_reg[2]),
      .s_axi_awid   (s_axi2_awid),
      .s_axi_awaddr (s_axi2_awaddr),
      .s_axi_awlen  (s_axi2_awlen),
      .s_axi_awsize (s_axi2_awsize),
      .s_axi_awburst(s_axi2_awburst),
      .s_axi_awlock (s_axi2_awlock),
      .s_axi_awcache(s_axi2_awcache),
      .s_axi_awprot (s_axi2_awprot),
      .s_axi_awqos  (s_axi2_awqos),
      .s_axi_awvalid(s_axi2_awvalid),
      .s_axi_awready(port_awready[2]),
      .s_axi_wdata  (s_axi2_wdata),
      .s_axi_wstrb  (s_axi2_wstrb),
      .s_axi_wlast  (s_axi2_wlast),
      .s_axi_wvalid (s_axi2_wvalid),
      .s_axi_wready (port_wready[2]),
      .s_axi_bid    (port_bid[2*ID_W+:ID_W]),
      .s_axi_bresp  (port_bresp[2*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .s_axi_bvalid (port_bvalid[2]),
      .s_axi_bready (s_axi2_bready),
      .s_axi_arid   (s_axi2_arid),
      .s_axi_araddr (s_axi2_araddr),
      .s_axi_arlen  (s_axi2_arlen),
      .s_axi_arsize (s_axi2_arsize),
      .s_axi_arburst(s_axi2_arburst),
      .s_axi_arlock (s_axi2_arlock),
      .s_axi_arcache(s_axi2_arcache),
      .s_axi_arprot (s_axi2_arprot),
      .s_axi_arqos  (s_axi2_arqos),
      .s_axi_arvalid(s_axi2_arvalid),
      .s_axi_arready(port_arready[2]),
      .s_axi_rid    (port_rid[2*ID_W+:ID_W]),
      .s_axi_rdata  (port_rdata[2*`SL_AXI_DATA_W+:`SL_AXI_DATA_W]),
      .s_axi_rresp  (port_rresp[2*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .s_axi_rlast  (port_rlast[2]),
      .s_axi_rvalid (port_rvalid[2]),
      .s_axi_rready (s_axi2_rready),
      .m_req_valid  (port_req_valid[2]),
      .m_req_ready  (port_req_ready[2]),
      .m_req_write  (port_req_write[2]),
      .m_req_addr   (port_req_addr[2*`SL_LINE_ADDR_W+:`SL_LINE_ADDR_W]),
      .m_req_slot   (port_req_slot[2*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .m_req_mask   (port_req_mask[2*`SL_MASK_W+:`SL_MASK_W]),
      .m_req_data   (port_req_data[2*`SL_LINE_W+:`SL_LINE_W]),
      .wr_admit     (wr_admit[2]),
      .s_rtn_valid  (rtn_valid[2]),
      .s_rtn_slot   (rtn_slot[2*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .s_rtn_data   (rtn_data[2*`SL_LINE_W+:`SL_LINE_W]),
      .s_rtn_resp   (rtn_resp[2*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .cfg_map_cfg  (cfg_map_cfg),
      .cfg_map_sel  (cfg_map_sel),
      .cfg_fw_base  (cfg_fw_base[2*`SL_FW_WINDOWS*32+:`SL_FW_WINDOWS*32]),
      .cfg_fw_limit (cfg_fw_limit[2*`SL_FW_WINDOWS*32+:`SL_FW_WINDOWS*32]),
      .fw_commit_req(fw_commit_req[2]),
      .fw_commit_ack(fw_commit_ack[2]),
      .cnt_rd_bytes (port_rd_bytes[2*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_wr_bytes (port_wr_bytes[2*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_worst_lat(port_worst_lat[2*`SL_LAT_W+:`SL_LAT_W]),
      .cnt_decerr   (port_decerr[2*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_lat_clr  (port_lat_clr[2]),
      .ev_decerr    (ev_decerr[2])
  );

  sl_amap u_amap2 (
      .clk            (clk),
      .rst_n          (rst_amap_reg[2]),
      .ctrl_enable    (ctrl_enable),
      .s_req_valid    (port_req_valid[2]),
      .s_req_ready    (port_req_ready[2]),
      .s_req_write    (port_req_write[2]),
      .s_req_addr     (port_req_addr[2*`SL_LINE_ADDR_W+:`SL_LINE_ADDR_W]),
      .s_req_slot     (port_req_slot[2*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .s_req_mask     (port_req_mask[2*`SL_MASK_W+:`SL_MASK_W]),
      .s_req_data     (port_req_data[2*`SL_LINE_W+:`SL_LINE_W]),
      .m_req_valid    (map_req_valid[2]),
      .m_req_ready    (map_req_ready[2]),
      .m_req_write    (map_req_write[2]),
      .m_req_sc       (map_req_sc[2]),
      .m_req_bank     (map_req_bank[2*`SL_BANK_W+:`SL_BANK_W]),
      .m_req_row      (map_req_row[2*`SL_ROW_W+:`SL_ROW_W]),
      .m_req_col      (map_req_col[2*`SL_COL_W+:`SL_COL_W]),
      .m_req_slot     (map_req_slot[2*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .m_req_mask     (map_req_mask[2*`SL_MASK_W+:`SL_MASK_W]),
      .m_req_data     (map_req_data[2*`SL_LINE_W+:`SL_LINE_W]),
      .m_req_oor      (map_req_oor[2]),
      .m_req_spare_idx(map_req_spare_idx[2*`SL_REP_BANK_W+:`SL_REP_BANK_W]),
      .m_req_spare_row(map_req_spare_row[2*`SL_ROW_W+:`SL_ROW_W]),
      .cfg_map_cfg    (cfg_map_cfg),
      .cfg_map_sel    (cfg_map_sel),
      .cfg_hash       (cfg_hash)
  );

  sl_port #(
      .ID_W(ID_W)
  ) u_port3 (
      .clk          (clk),
      .rst_n        (rst_port_reg[3]),
      .s_axi_awid   (s_axi3_awid),
      .s_axi_awaddr (s_axi3_awaddr),
      .s_axi_awlen  (s_axi3_awlen),
      .s_axi_awsize (s_axi3_awsize),
      .s_axi_awburst(s_axi3_awburst),
      .s_axi_awlock (s_axi3_awlock),
      .s_axi_awcache(s_axi3_awcache),
      .s_axi_awprot (s_axi3_awprot),
      .s_axi_awqos  (s_axi3_awqos),
      .s_axi_awvalid(s_axi3_awvalid),
      .s_axi_awready(port_awready[3]),
      .s_axi_wdata  (s_axi3_wdata),
      .s_axi_wstrb  (s_axi3_wstrb),
      .s_axi_wlast  (s_axi3_wlast),
      .s_axi_wvalid (s_axi3_wvalid),
      .s_axi_wready (port_wready[3]),
      .s_axi_bid    (port_bid[3*ID_W+:ID_W]),
      .s_axi_bresp  (port_bresp[3*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .s_axi_bvalid (port_bvalid[3]),
      .s_axi_bready (s_axi3_bready),
      .s_axi_arid   (s_axi3_arid),
      .s_axi_araddr (s_axi3_araddr),
      .s_axi_arlen  (s_axi3_arlen),
      .s_axi_arsize (s_axi3_arsize),
      .s_axi_arburst(s_axi3_arburst),
      .s_axi_arlock (s_axi3_arlock),
      .s_axi_arcache(s_axi3_arcache),
      .s_axi_arprot (s_axi3_arprot),
      .s_axi_arqos  (s_axi3_arqos),
      .s_axi_arvalid(s_axi3_arvalid),
      .s_axi_arready(port_arready[3]),
      .s_axi_rid    (port_rid[3*ID_W+:ID_W]),
      .s_axi_rdata  (port_rdata[3*`SL_AXI_DATA_W+:`SL_AXI_DATA_W]),
      .s_axi_rresp  (port_rresp[3*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .s_axi_rlast  (port_rlast[3]),
      .s_axi_rvalid (port_rvalid[3]),
      .s_axi_rready (s_axi3_rready),
      .m_req_valid  (port_req_valid[3]),
      .m_req_ready  (port_req_ready[3]),
      .m_req_write  (port_req_write[3]),
      .m_req_addr   (port_req_addr[3*`SL_LINE_ADDR_W+:`SL_LINE_ADDR_W]),
      .m_req_slot   (port_req_slot[3*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .m_req_mask   (port_req_mask[3*`SL_MASK_W+:`SL_MASK_W]),
      .m_req_data   (port_req_data[3*`SL_LINE_W+:`SL_LINE_W]),
      .wr_admit     (wr_admit[3]),
      .s_rtn_valid  (rtn_valid[3]),
      .s_rtn_slot   (rtn_slot[3*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .s_rtn_data   (rtn_data[3*`SL_LINE_W+:`SL_LINE_W]),
      .s_rtn_resp   (rtn_resp[3*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .cfg_map_cfg  (cfg_map_cfg),
      .cfg_map_sel  (cfg_map_sel),
      .cfg_fw_base  (cfg_fw_base[3*`SL_FW_WINDOWS*32+:`SL_FW_WINDOWS*32]),
      .cfg_fw_limit (cfg_fw_limit[3*`SL_FW_WINDOWS*32+:`SL_FW_WINDOWS*32]),
      .fw_commit_req(fw_commit_req[3]),
      .fw_commit_ack(fw_commit_ack[3]),
      .cnt_rd_bytes (port_rd_bytes[3*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_wr_bytes (port_wr_bytes[3*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_worst_lat(port_worst_lat[3*`SL_LAT_W+:`SL_LAT_W]),
      .cnt_decerr   (port_decerr[3*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_lat_clr  (port_lat_clr[3]),
      .ev_decerr    (ev_decerr[3])
  );

  sl_amap u_amap3 (
      .clk            (clk),
      .rst_n          (rst_amap_reg[3]),
      .ctrl_enable    (ctrl_enable),
      .s_req_valid    (port_req_valid[3]),
      .s_req_ready    (port_req_ready[3]),
      .s_req_write    (port_req_write[3]),
      .s_req_addr     (port_req_addr[3*`SL_LINE_ADDR_W+:`SL_LINE_ADDR_W]),
      .s_req_slot     (port_req_slot[3*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .s_req_mask     (port_req_mask[3*`SL_MASK_W+:`SL_MASK_W]),
      .s_req_data     (port_req_data[3*`SL_LINE_W+:`SL_LINE_W]),
      .m_req_valid    (map_req_valid[3]),
      .m_req_ready    (map_req_ready[3]),
      .m_req_write    (map_req_write[3]),
      .m_req_sc       (map_req_sc[3]),
      .m_req_bank     (map_req_bank[3*`SL_BANK_W+:`SL_BANK_W]),
      .m_req_row      (map_req_row[3*`SL_ROW_W+:`SL_ROW_W]),
      .m_req_col      (map_req_col[3*`SL_COL_W+:`SL_COL_W]),
      .m_req_slot     (map_req_slot[3*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .m_req_mask     (map_req_mask[3*`SL_MASK_W+:`SL_MASK_W]),
      .m_req_data     (map_req_data[3*`SL_LINE_W+:`SL_LINE_W]),
      .m_req_oor      (map_req_oor[3]),
      .m_req_spare_idx(map_req_spare_idx[3*`SL_REP_BANK_W+:`SL_REP_BANK_W]),
      .m_req_spare_row(map_req_spare_row[3*`SL_ROW_W+:`SL_ROW_W]),
      .cfg_map_cfg    (cfg_map_cfg),
      .cfg_map_sel    (cfg_map_sel),
      .cfg_hash       (cfg_hash)
  );

  sl_port #(
      .ID_W(ID_W)
  ) u_port4 (
      .clk          (clk),
      .rst_n        (rst_port_reg[4]),
      .s_axi_awid   (s_axi4_awid),
      .s_axi_awaddr (s_axi4_awaddr),
      .s_axi_awlen  (s_axi4_awlen),
      .s_axi_awsize (s_axi4_awsize),
      .s_axi_awburst(s_axi4_awburst),
      .s_axi_awlock (s_axi4_awlock),
      .s_axi_awcache(s_axi4_awcache),
      .s_axi_awprot (s_axi4_awprot),
      .s_axi_awqos  (s_axi4_awqos),
      .s_axi_awvalid(s_axi4_awvalid),
      .s_axi_awready(port_awready[4]),
      .s_axi_wdata  (s_axi4_wdata),
      .s_axi_wstrb  (s_axi4_wstrb),
      .s_axi_wlast  (s_axi4_wlast),
      .s_axi_wvalid (s_axi4_wvalid),
      .s_axi_wready (port_wready[4]),
      .s_axi_bid    (port_bid[4*ID_W+:ID_W]),
      .s_axi_bresp  (port_bresp[4*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .s_axi_bvalid (port_bvalid[4]),
      .s_axi_bready (s_axi4_bready),
      .s_axi_arid   (s_axi4_arid),
      .s_axi_araddr (s_axi4_araddr),
      .s_axi_arlen  (s_axi4_arlen),
      .s_axi_arsize (s_axi4_arsize),
      .s_axi_arburst(s_axi4_arburst),
      .s_axi_arlock (s_axi4_arlock),
      .s_axi_arcache(s_axi4_arcache),
      .s_axi_arprot (s_axi4_arprot),
      .s_axi_arqos  (s_axi4_arqos),
      .s_axi_arvalid(s_axi4_arvalid),
      .s_axi_arready(port_arready[4]),
      .s_axi_rid    (port_rid[4*ID_W+:ID_W]),
      .s_axi_rdata  (port_rdata[4*`SL_AXI_DATA_W+:`SL_AXI_DATA_W]),
      .s_axi_rresp  (port_rresp[4*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .s_axi_rlast  (port_rlast[4]),
      .s_axi_rvalid (port_rvalid[4]),
      .s_axi_rready (s_axi4_rready),
      .m_req_valid  (port_req_valid[4]),
      .m_req_ready  (port_req_ready[4]),
      .m_req_write  (port_req_write[4]),
      .m_req_addr   (port_req_addr[4*`SL_LINE_ADDR_W+:`SL_LINE_ADDR_W]),
      .m_req_slot   (port_req_slot[4*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .m_req_mask   (port_req_mask[4*`SL_MASK_W+:`SL_MASK_W]),
      .m_req_data   (port_req_data[4*`SL_LINE_W+:`SL_LINE_W]),
      .wr_admit     (wr_admit[4]),
      .s_rtn_valid  (rtn_valid[4]),
      .s_rtn_slot   (rtn_slot[4*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .s_rtn_data   (rtn_data[4*`SL_LINE_W+:`SL_LINE_W]),
      .s_rtn_resp   (rtn_resp[4*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .cfg_map_cfg  (cfg_map_cfg),
      .cfg_map_sel  (cfg_map_sel),
      .cfg_fw_base  (cfg_fw_base[4*`SL_FW_WINDOWS*32+:`SL_FW_WINDOWS*32]),
      .cfg_fw_limit (cfg_fw_limit[4*`SL_FW_WINDOWS*32+:`SL_FW_WINDOWS*32]),
      .fw_commit_req(fw_commit_req[4]),
      .fw_commit_ack(fw_commit_ack[4]),
      .cnt_rd_bytes (port_rd_bytes[4*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_wr_bytes (port_wr_bytes[4*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_worst_lat(port_worst_lat[4*`SL_LAT_W+:`SL_LAT_W]),
      .cnt_decerr   (port_decerr[4*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_lat_clr  (port_lat_clr[4]),
      .ev_decerr    (ev_decerr[4])
  );

  sl_amap u_amap4 (
      .clk            (clk),
      .rst_n          (rst_amap_reg[4]),
      .ctrl_enable    (ctrl_enable),
      .s_req_valid    (port_req_valid[4]),
      .s_req_ready    (port_req_ready[4]),
      .s_req_write    (port_req_write[4]),
      .s_req_addr     (port_req_addr[4*`SL_LINE_ADDR_W+:`SL_LINE_ADDR_W]),
      .s_req_slot     (port_req_slot[4*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .s_req_mask     (port_req_mask[4*`SL_MASK_W+:`SL_MASK_W]),
      .s_req_data     (port_req_data[4*`SL_LINE_W+:`SL_LINE_W]),
      .m_req_valid    (map_req_valid[4]),
      .m_req_ready    (map_req_ready[4]),
      .m_req_write    (map_req_write[4]),
      .m_req_sc       (map_req_sc[4]),
      .m_req_bank     (map_req_bank[4*`SL_BANK_W+:`SL_BANK_W]),
      .m_req_row      (map_req_row[4*`SL_ROW_W+:`SL_ROW_W]),
      .m_req_col      (map_req_col[4*`SL_COL_W+:`SL_COL_W]),
      .m_req_slot     (map_req_slot[4*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .m_req_mask     (map_req_mask[4*`SL_MASK_W+:`SL_MASK_W]),
      .m_req_data     (map_req_data[4*`SL_LINE_W+:`SL_LINE_W]),
      .m_req_oor      (map_req_oor[4]),
      .m_req_spare_idx(map_req_spare_idx[4*`SL_REP_BANK_W+:`SL_REP_BANK_W]),
      .m_req_spare_row(map_req_spare_row[4*`SL_ROW_W+:`SL_ROW_W]),
      .cfg_map_cfg    (cfg_map_cfg),
      .cfg_map_sel    (cfg_map_sel),
      .cfg_hash       (cfg_hash)
  );

  sl_port #(
      .ID_W(ID_W)
  ) u_port5 (
      .clk          (clk),
      .rst_n        (rst_port_reg[5]),
      .s_axi_awid   (s_axi5_awid),
      .s_axi_awaddr (s_axi5_awaddr),
      .s_axi_awlen  (s_axi5_awlen),
      .s_axi_awsize (s_axi5_awsize),
      .s_axi_awburst(s_axi5_awburst),
      .s_axi_awlock (s_axi5_awlock),
      .s_axi_awcache(s_axi5_awcache),
      .s_axi_awprot (s_axi5_awprot),
      .s_axi_awqos  (s_axi5_awqos),
      .s_axi_awvalid(s_axi5_awvalid),
      .s_axi_awready(port_awready[5]),
      .s_axi_wdata  (s_axi5_wdata),
      .s_axi_wstrb  (s_axi5_wstrb),
      .s_axi_wlast  (s_axi5_wlast),
      .s_axi_wvalid (s_axi5_wvalid),
      .s_axi_wready (port_wready[5]),
      .s_axi_bid    (port_bid[5*ID_W+:ID_W]),
      .s_axi_bresp  (port_bresp[5*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .s_axi_bvalid (port_bvalid[5]),
      .s_axi_bready (s_axi5_bready),
      .s_axi_arid   (s_axi5_arid),
      .s_axi_araddr (s_axi5_araddr),
      .s_axi_arlen  (s_axi5_arlen),
      .s_axi_arsize (s_axi5_arsize),
      .s_axi_arburst(s_axi5_arburst),
      .s_axi_arlock (s_axi5_arlock),
      .s_axi_arcache(s_axi5_arcache),
      .s_axi_arprot (s_axi5_arprot),
      .s_axi_arqos  (s_axi5_arqos),
      .s_axi_arvalid(s_axi5_arvalid),
      .s_axi_arready(port_arready[5]),
      .s_axi_rid    (port_rid[5*ID_W+:ID_W]),
      .s_axi_rdata  (port_rdata[5*`SL_AXI_DATA_W+:`SL_AXI_DATA_W]),
      .s_axi_rresp  (port_rresp[5*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .s_axi_rlast  (port_rlast[5]),
      .s_axi_rvalid (port_rvalid[5]),
      .s_axi_rready (s_axi5_rready),
      .m_req_valid  (port_req_valid[5]),
      .m_req_ready  (port_req_ready[5]),
      .m_req_write  (port_req_write[5]),
      .m_req_addr   (port_req_addr[5*`SL_LINE_ADDR_W+:`SL_LINE_ADDR_W]),
      .m_req_slot   (port_req_slot[5*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .m_req_mask   (port_req_mask[5*`SL_MASK_W+:`SL_MASK_W]),
      .m_req_data   (port_req_data[5*`SL_LINE_W+:`SL_LINE_W]),
      .wr_admit     (wr_admit[5]),
      .s_rtn_valid  (rtn_valid[5]),
      .s_rtn_slot   (rtn_slot[5*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .s_rtn_data   (rtn_data[5*`SL_LINE_W+:`SL_LINE_W]),
      .s_rtn_resp   (rtn_resp[5*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
      .cfg_map_cfg  (cfg_map_cfg),
      .cfg_map_sel  (cfg_map_sel),
      .cfg_fw_base  (cfg_fw_base[5*`SL_FW_WINDOWS*32+:`SL_FW_WINDOWS*32]),
      .cfg_fw_limit (cfg_fw_limit[5*`SL_FW_WINDOWS*32+:`SL_FW_WINDOWS*32]),
      .fw_commit_req(fw_commit_req[5]),
      .fw_commit_ack(fw_commit_ack[5]),
      .cnt_rd_bytes (port_rd_bytes[5*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_wr_bytes (port_wr_bytes[5*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_worst_lat(port_worst_lat[5*`SL_LAT_W+:`SL_LAT_W]),
      .cnt_decerr   (port_decerr[5*`SL_CNT_W+:`SL_CNT_W]),
      .cnt_lat_clr  (port_lat_clr[5]),
      .ev_decerr    (ev_decerr[5])
  );

  sl_amap u_amap5 (
      .clk            (clk),
      .rst_n          (rst_amap_reg[5]),
      .ctrl_enable    (ctrl_enable),
      .s_req_valid    (port_req_valid[5]),
      .s_req_ready    (port_req_ready[5]),
      .s_req_write    (port_req_write[5]),
      .s_req_addr     (port_req_addr[5*`SL_LINE_ADDR_W+:`SL_LINE_ADDR_W]),
      .s_req_slot     (port_req_slot[5*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .s_req_mask     (port_req_mask[5*`SL_MASK_W+:`SL_MASK_W]),
      .s_req_data     (port_req_data[5*`SL_LINE_W+:`SL_LINE_W]),
      .m_req_valid    (map_req_valid[5]),
      .m_req_ready    (map_req_ready[5]),
      .m_req_write    (map_req_write[5]),
      .m_req_sc       (map_req_sc[5]),
      .m_req_bank     (map_req_bank[5*`SL_BANK_W+:`SL_BANK_W]),
      .m_req_row      (map_req_row[5*`SL_ROW_W+:`SL_ROW_W]),
      .m_req_col      (map_req_col[5*`SL_COL_W+:`SL_COL_W]),
      .m_req_slot     (map_req_slot[5*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
      .m_req_mask     (map_req_mask[5*`SL_MASK_W+:`SL_MASK_W]),
      .m_req_data     (map_req_data[5*`SL_LINE_W+:`SL_LINE_W]),
      .m_req_oor      (map_req_oor[5]),
      .m_req_spare_idx(map_req_spare_idx[5*`SL_REP_BANK_W+:`SL_REP_BANK_W]),
      .m_req_spare_row(map_req_spare_row[5*`SL_ROW_W+:`SL_ROW_W]),
      .cfg_map_cfg    (cfg_map_cfg),
      .cfg_map_sel    (cfg_map_sel),
      .cfg_hash       (cfg_hash)
  );

  // Channel arbiter
  sl_qos u_qos (
      .clk              (clk),
      .rst_n            (rst_qos_reg),
      .ctrl_enable      (ctrl_enable),
      .s_req_valid      (map_req_valid),
      .s_req_ready      (map_req_ready),
      .s_req_write      (map_req_write),
      .s_req_sc         (map_req_sc),
      .s_req_bank       (map_req_bank),
      .s_req_row        (map_req_row),
      .s_req_col        (map_req_col),
      .s_req_slot       (map_req_slot),
      .s_req_mask       (map_req_mask),
      .s_req_data       (map_req_data),
      .s_scrub_valid    (scrub_valid),
      .s_scrub_ready    (scrub_ready),
      .s_scrub_sc       (scrub_sc),
      .s_scrub_bank     (scrub_bank),
      .s_scrub_row      (scrub_row),
      .s_scrub_col      (scrub_col),
      .s_req_spare_idx  (map_req_spare_idx),
      .s_req_spare_row  (map_req_spare_row),
      .s_scrub_spare_idx(scrub_spare_idx),
      .s_scrub_spare_row(scrub_spare_row),
      .s_copy_valid     (copy_valid),
      .s_copy_ready     (copy_ready),
      .s_copy_sc        (copy_sc),
      .s_copy_bank      (copy_bank),
      .s_copy_row       (copy_row),
      .s_copy_col       (copy_col),
      .s_copy_slot      (copy_slot),
      .s_spare_valid    (spare_valid),
      .s_spare_bank     (spare_bank),
      .s_spare_busy     (spare_busy),
      .s_spare_sel      (spare_sel),
      .s_copy_next_row  (copy_next_row),
      .s_copy_next_col  (copy_next_col),
      .s_redir_valid    (redir_valid),
      .s_redir_sc       (redir_sc),
      .s_redir_bank     (redir_bank),
      .s_redir_row      (redir_row),
      .s_redir_phase    (redir_phase),
      .s_redir_dst_bank (redir_dst_bank),
      .s_redir_dst_row  (redir_dst_row),
      .s_lock_valid     (lock_valid),
      .s_lock_sc        (lock_sc),
      .s_lock_bank      (lock_bank),
      .s_lock_row       (lock_row),
      .s_lock_col       (lock_col),
      .m_ins_valid      (ins_valid),
      .m_ins_write      (ins_write),
      .m_ins_port       (ins_port),
      .m_ins_stream     (ins_stream),
      .m_ins_bank       (ins_bank),
      .m_ins_row        (ins_row),
      .m_ins_col        (ins_col),
      .m_ins_slot       (ins_slot),
      .m_ins_mask       (ins_mask),
      .m_ins_data       (ins_data),
      .wr_admit         (wr_admit),
      .s_rq_free_valid  (rq_free_valid),
      .s_rq_free_port   (rq_free_port),
      .s_wq_free_valid  (wq_free_valid),
      .s_wq_free_port   (wq_free_port),
      .s_wq_alloc_valid (wq_alloc_valid),
      .s_wq_alloc_port  (wq_alloc_port),
      .mit_charge       (mit_charge),
      .cfg_qos_cfg      (cfg_qos_cfg),
      .cfg_qos_class    (cfg_qos_class),
      .cfg_qos_slot     (cfg_qos_slot),
      .cfg_qos_port     (cfg_qos_port),
      .cfg_qos_bucket   (cfg_qos_bucket),
      .qos_commit_req   (qos_commit_req),
      .qos_commit_ack   (qos_commit_ack)
  );

  // Subchannels
  genvar sc;
  generate
    for (sc = 0; sc < `SL_NUM_SC; sc = sc + 1) begin : g_sc
      wire [    `SL_NUM_BANKS-1:0] bank_act_ok;
      wire [    `SL_NUM_BANKS-1:0] bank_rd_ok;
      wire [    `SL_NUM_BANKS-1:0] bank_wr_ok;
      wire [    `SL_NUM_BANKS-1:0] bank_pre_ok;
      wire [    `SL_NUM_BANKS-1:0] bank_rd_near;
      wire [       `SL_NUM_SB-1:0] group_ref_ok;
      wire [    `SL_NUM_RANKS-1:0] rank_ref_ok;
      wire                         ref_valid;
      wire [    `SL_DFI_CMD_W-1:0] ref_cmd;
      wire                         ref_ab;
      wire [       `SL_RANK_W-1:0] ref_rank;
      wire [         `SL_BA_W-1:0] ref_ba;
      wire                         ref_force;
      wire                         ref_done;
      wire [       `SL_NUM_SB-1:0] ref_soon;
      wire [       `SL_NUM_SB-1:0] rfm_pend;
      wire                         row_valid;
      wire [    `SL_DFI_CMD_W-1:0] row_cmd;
      wire [       `SL_RANK_W-1:0] row_rank;
      wire [         `SL_BG_W-1:0] row_bg;
      wire [         `SL_BA_W-1:0] row_ba;
      wire [        `SL_ROW_W-1:0] row_row;
      wire                         row_ab;
      wire                         col_valid;
      wire [    `SL_DFI_CMD_W-1:0] col_cmd;
      wire [       `SL_RANK_W-1:0] col_rank;
      wire [         `SL_BG_W-1:0] col_bg;
      wire [         `SL_BA_W-1:0] col_ba;
      wire [        `SL_COL_W-1:0] col_col;
      wire [        `SL_TAG_W-1:0] col_tag;
      wire [       `SL_FOLD_W-1:0] col_fold;
      wire                         wdata_valid;
      wire                         wdata_half;
      wire [       `SL_HALF_W-1:0] wdata;
      wire [       `SL_FOLD_W-1:0] wdata_fold;
      wire                         wdata_poison;
      wire                         enc_valid;
      wire [   `SL_DFI_DATA_W-1:0] enc_data;
      wire                         rd_valid;
      wire                         rd_half;
      wire [   `SL_DFI_DATA_W-1:0] rd_data;
      wire [        `SL_TAG_W-1:0] rd_tag;
      wire [       `SL_FOLD_W-1:0] rd_fold;
      wire                         dec_valid;
      wire [        `SL_TAG_W-1:0] dec_tag;
      wire [       `SL_LINE_W-1:0] dec_data;
      wire [    `SL_ECC_RES_W-1:0] dec_result;
      wire [   `SL_ERR_SYND_W-1:0] dec_synd;
      wire [       `SL_FOLD_W-1:0] dec_fold;
      wire [`SL_DFI_PAYLOAD_W-1:0] row_payload;

      // Row-hammer control
      localparam AGG_ROW_W = `SL_NUM_BANKS * `SL_ROW_W;
      wire                     rfm_valid;
      wire [   `SL_RANK_W-1:0] rfm_rank;
      wire [     `SL_BA_W-1:0] rfm_ba;
      wire                     rfm_force;
      wire                     rfm_done;
      wire                     vr_valid;
      wire [   `SL_BANK_W-1:0] vr_bank;
      wire [`SL_NUM_BANKS-1:0] vr_hot;
      wire [    `SL_ROW_W-1:0] vr_row;
      wire                     vr_done;
      wire [`SL_NUM_BANKS-1:0] act_hold;
      wire [`SL_NUM_BANKS-1:0] agg_valid;
      wire [    AGG_ROW_W-1:0] agg_row;
      wire [`SL_NUM_BANKS-1:0] vr_prefer;

      sl_sched u_sched (
          .clk             (clk),
          .rst_n           (rst_sched_reg[sc]),
          .ctrl_enable     (ctrl_enable),
          .s_ins_valid     (ins_valid[sc]),
          .s_ins_write     (ins_write[sc]),
          .s_ins_port      (ins_port[sc*`SL_PORT_W+:`SL_PORT_W]),
          .s_ins_stream    (ins_stream[sc]),
          .s_ins_bank      (ins_bank[sc*`SL_BANK_W+:`SL_BANK_W]),
          .s_ins_row       (ins_row[sc*`SL_ROW_W+:`SL_ROW_W]),
          .s_ins_col       (ins_col[sc*`SL_COL_W+:`SL_COL_W]),
          .s_ins_slot      (ins_slot[sc*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
          .s_ins_mask      (ins_mask),
          .s_ins_data      (ins_data),
          .s_copy_dst_bank (copy_dst_bank),
          .s_copy_dst_row  (copy_dst_row),
          .s_copy_dst_col  (copy_dst_col),
          .m_copy_done     (copy_done[sc]),
          .m_copy_done_slot(copy_done_slot[sc*`SL_REP_WIN_W+:`SL_REP_WIN_W]),
          .m_rq_free_valid (rq_free_valid[sc*2+:2]),
          .m_rq_free_port  (rq_free_port[sc*2*`SL_PORT_W+:2*`SL_PORT_W]),
          .m_wq_free_valid (wq_free_valid[sc]),
          .m_wq_free_port  (wq_free_port[sc*`SL_PORT_W+:`SL_PORT_W]),
          .m_wq_alloc_valid(wq_alloc_valid[sc]),
          .m_wq_alloc_port (wq_alloc_port[sc*`SL_PORT_W+:`SL_PORT_W]),
          .bank_act_ok     (bank_act_ok),
          .bank_rd_ok      (bank_rd_ok),
          .bank_wr_ok      (bank_wr_ok),
          .bank_pre_ok     (bank_pre_ok),
          .bank_rd_near    (bank_rd_near),
          .group_ref_ok    (group_ref_ok),
          .rank_ref_ok     (rank_ref_ok),
          .m_row_valid     (row_valid),
          .m_row_cmd       (row_cmd),
          .m_row_rank      (row_rank),
          .m_row_bg        (row_bg),
          .m_row_ba        (row_ba),
          .m_row_row       (row_row),
          .m_row_ab        (row_ab),
          .m_row_payload   (row_payload),
          .m_col_valid     (col_valid),
          .m_col_cmd       (col_cmd),
          .m_col_rank      (col_rank),
          .m_col_bg        (col_bg),
          .m_col_ba        (col_ba),
          .m_col_col       (col_col),
          .m_col_tag       (col_tag),
          .m_col_fold      (col_fold),
          .m_wdata_valid   (wdata_valid),
          .m_wdata_half    (wdata_half),
          .m_wdata         (wdata),
          .m_wdata_fold    (wdata_fold),
          .m_wdata_poison  (wdata_poison),
          .s_dec_valid     (dec_valid),
          .s_dec_tag       (dec_tag),
          .s_dec_data      (dec_data),
          .s_dec_result    (dec_result),
          .s_dec_synd      (dec_synd),
          .s_dec_fold      (dec_fold),
          .m_rtn_valid     (sc_rtn_valid[sc]),
          .m_rtn_ready     (sc_rtn_ready[sc]),
          .m_rtn_port      (sc_rtn_port[sc*`SL_PORT_W+:`SL_PORT_W]),
          .m_rtn_slot      (sc_rtn_slot[sc*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W]),
          .m_rtn_data      (sc_rtn_data[sc*`SL_LINE_W+:`SL_LINE_W]),
          .m_rtn_resp      (sc_rtn_resp[sc*`SL_AXI_RESP_W+:`SL_AXI_RESP_W]),
          .m_err_valid     (err_valid[sc]),
          .m_err_type      (err_type[sc*`SL_ECC_RES_W+:`SL_ECC_RES_W]),
          .m_err_port      (err_port[sc*`SL_PORT_W+:`SL_PORT_W]),
          .m_err_retry     (err_retry[sc]),
          .m_err_final     (err_final[sc]),
          .m_err_fold      (err_fold[sc*`SL_FOLD_W+:`SL_FOLD_W]),
          .m_err_synd      (err_synd[sc*`SL_ERR_SYND_W+:`SL_ERR_SYND_W]),
          .m_scrub_done    (scrub_done[sc]),
          .m_swb_drop      (swb_drop[sc]),
          .s_ref_valid     (ref_valid),
          .s_ref_cmd       (ref_cmd),
          .s_ref_ab        (ref_ab),
          .s_ref_rank      (ref_rank),
          .s_ref_ba        (ref_ba),
          .s_ref_force     (ref_force),
          .s_ref_done      (ref_done),
          .s_rfm_valid     (rfm_valid),
          .s_rfm_rank      (rfm_rank),
          .s_rfm_ba        (rfm_ba),
          .s_rfm_force     (rfm_force),
          .s_rfm_done      (rfm_done),
          .s_vr_valid      (vr_valid),
          .s_vr_bank       (vr_bank),
          .s_vr_hot        (vr_hot),
          .s_vr_row        (vr_row),
          .s_vr_done       (vr_done),
          .rh_act_hold     (act_hold),
          .rh_agg_valid    (agg_valid),
          .rh_agg_row      (agg_row),
          .m_vr_prefer     (vr_prefer),
          .s_ppr_hold      (ppr_hold[sc]),
          .s_ppr_rank      (ppr_rank),
          .m_ppr_quiet     (ppr_quiet[sc]),
          .s_ppr_cmd_valid (ppr_cmd_valid[sc]),
          .s_ppr_cmd       (ppr_cmd),
          .s_ppr_bg        (ppr_bg),
          .s_ppr_ba        (ppr_ba),
          .s_ppr_row       (ppr_row),
          .s_ppr_payload   (ppr_payload),
          .m_ppr_cmd_done  (ppr_cmd_done[sc]),
          .m_ref_hold      (ref_hold[sc*`SL_NUM_RANKS+:`SL_NUM_RANKS]),
          .cfg_sched0      (cfg_sched[0*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
          .cfg_sched1      (cfg_sched[1*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
          .cfg_sched2      (cfg_sched[2*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
          .cfg_tim4        (cfg_tim[4*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
          .cfg_ras         (cfg_ras),
          .idle            (sched_idle[sc])
      );

      sl_bank u_bank (
          .clk         (clk),
          .rst_n       (rst_bank_reg[sc]),
          .s_row_valid (row_valid),
          .s_row_cmd   (row_cmd),
          .s_row_rank  (row_rank),
          .s_row_bg    (row_bg),
          .s_row_ba    (row_ba),
          .s_row_ab    (row_ab),
          .s_col_valid (col_valid),
          .s_col_cmd   (col_cmd),
          .s_col_rank  (col_rank),
          .s_col_bg    (col_bg),
          .s_col_ba    (col_ba),
          .bank_act_ok (bank_act_ok),
          .bank_rd_ok  (bank_rd_ok),
          .bank_wr_ok  (bank_wr_ok),
          .bank_pre_ok (bank_pre_ok),
          .group_ref_ok(group_ref_ok),
          .rank_ref_ok (rank_ref_ok),
          .bank_rd_near(bank_rd_near),
          .cfg_tim0    (cfg_tim[0*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
          .cfg_tim1    (cfg_tim[1*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
          .cfg_tim2    (cfg_tim[2*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
          .cfg_tim3    (cfg_tim[3*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
          .cfg_tim4    (cfg_tim[4*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
          .cfg_tim5    (cfg_tim[5*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
          .cnt_idx     (bank_cnt_idx),
          .cnt_act     (bank_act_cnt[sc*`SL_CNT_W+:`SL_CNT_W])
      );

      sl_rh u_rh (
          .clk         (clk),
          .rst_n       (rst_rh_reg[sc]),
          .ctrl_enable (ctrl_enable),
          .s_row_valid (row_valid),
          .s_row_cmd   (row_cmd),
          .s_row_rank  (row_rank),
          .s_row_bg    (row_bg),
          .s_row_ba    (row_ba),
          .s_row_row   (row_row),
          .s_row_ab    (row_ab),
          .m_rfm_valid (rfm_valid),
          .m_rfm_rank  (rfm_rank),
          .m_rfm_ba    (rfm_ba),
          .m_rfm_force (rfm_force),
          .m_rfm_done  (rfm_done),
          .m_vr_valid  (vr_valid),
          .m_vr_bank   (vr_bank),
          .m_vr_row    (vr_row),
          .m_vr_hot    (vr_hot),
          .m_vr_done   (vr_done),
          .rh_act_hold (act_hold),
          .rh_agg_valid(agg_valid),
          .rh_agg_row  (agg_row),
          .vr_prefer   (vr_prefer),
          .mit_charge  (mit_charge[sc]),
          .rfm_pend    (rfm_pend),
          .ref_soon    (ref_soon),
          .cfg_rh      (cfg_rh),
          .cfg_tim6    (cfg_tim[6*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
          .cfg_map_cfg (cfg_map_cfg),
          .cnt_idx     (bank_cnt_idx),
          .cnt_mit     (bank_mit_cnt[sc*`SL_CNT_W+:`SL_CNT_W])
      );

      sl_ref u_ref (
          .clk           (clk),
          .rst_n         (rst_ref_reg[sc]),
          .ctrl_enable   (ctrl_enable),
          .ctrl_sr_req   (ctrl_sr_req),
          .frame_sync    (frame_sync_q),
          .m_ref_valid   (ref_valid),
          .m_ref_cmd     (ref_cmd),
          .m_ref_ab      (ref_ab),
          .m_ref_rank    (ref_rank),
          .m_ref_ba      (ref_ba),
          .m_ref_force   (ref_force),
          .m_ref_done    (ref_done),
          .rfm_pend      (rfm_pend),
          .ref_soon      (ref_soon),
          .cfg_ref_cfg   (cfg_ref_cfg),
          .cfg_ref_window(cfg_ref_window),
          .cfg_tim4      (cfg_tim[4*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
          .cfg_tim5      (cfg_tim[5*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
          .cfg_tim6      (cfg_tim[6*`SL_APB_DATA_W+:`SL_APB_DATA_W]),
          .cfg_map_cfg   (cfg_map_cfg),
          .quiesce_hold  (quiesce_hold[sc*`SL_NUM_RANKS+:`SL_NUM_RANKS]),
          .ref_hold      (ref_hold[sc*`SL_NUM_RANKS+:`SL_NUM_RANKS]),
          .m_ref_room    (ref_room[sc*`SL_NUM_RANKS*`SL_REF_ROOM_W+:`SL_NUM_RANKS*`SL_REF_ROOM_W]),
          .m_win_left    (win_left[sc*`SL_REF_LEFT_W+:`SL_REF_LEFT_W]),
          .sr_active     (sr_active[sc])
      );

      sl_ecc u_ecc (
          .clk           (clk),
          .rst_n         (rst_ecc_reg[sc]),
          .s_wdata_valid (wdata_valid),
          .s_wdata_half  (wdata_half),
          .s_wdata       (wdata),
          .s_wdata_fold  (wdata_fold),
          .s_wdata_poison(wdata_poison),
          .m_wdata_valid (enc_valid),
          .m_wdata       (enc_data),
          .s_rd_valid    (rd_valid),
          .s_rd_half     (rd_half),
          .s_rd_data     (rd_data),
          .s_rd_tag      (rd_tag),
          .s_rd_fold     (rd_fold),
          .m_dec_valid   (dec_valid),
          .m_dec_tag     (dec_tag),
          .m_dec_data    (dec_data),
          .m_dec_result  (dec_result),
          .m_dec_synd    (dec_synd),
          .m_dec_fold    (dec_fold)
      );

      sl_phy u_phy (
          .clk               (clk),
          .rst_n             (rst_phy_reg[sc]),
          .ctrl_enable       (ctrl_enable),
          .s_row_valid       (row_valid),
          .s_row_cmd         (row_cmd),
          .s_row_rank        (row_rank),
          .s_row_bg          (row_bg),
          .s_row_ba          (row_ba),
          .s_row_row         (row_row),
          .s_row_ab          (row_ab),
          .s_row_payload     (row_payload),
          .s_col_valid       (col_valid),
          .s_col_cmd         (col_cmd),
          .s_col_rank        (col_rank),
          .s_col_bg          (col_bg),
          .s_col_ba          (col_ba),
          .s_col_col         (col_col),
          .s_col_tag         (col_tag),
          .s_col_fold        (col_fold),
          .s_init_valid      (init_cmd_valid),
          .s_init_cmd        (init_cmd_cmd),
          .s_init_cs         (init_cmd_cs),
          .s_init_ab         (init_cmd_ab),
          .s_init_payload    (init_cmd_payload),
          .s_wdata_valid     (enc_valid),
          .s_wdata           (enc_data),
          .m_rd_valid        (rd_valid),
          .m_rd_half         (rd_half),
          .m_rd_data         (rd_data),
          .m_rd_tag          (rd_tag),
          .m_rd_fold         (rd_fold),
          .ev_rd_unexp       (ev_rd_unexp[sc]),
          .m_dfi_cmd0_valid  (dfi_cmd0_valid[sc]),
          .m_dfi_cmd0_cmd    (dfi_cmd0_cmd[sc*`SL_DFI_CMD_W+:`SL_DFI_CMD_W]),
          .m_dfi_cmd0_cs     (dfi_cmd0_cs[sc*`SL_DFI_CS_W+:`SL_DFI_CS_W]),
          .m_dfi_cmd0_bg     (dfi_cmd0_bg[sc*`SL_BG_W+:`SL_BG_W]),
          .m_dfi_cmd0_ba     (dfi_cmd0_ba[sc*`SL_BA_W+:`SL_BA_W]),
          .m_dfi_cmd0_addr   (dfi_cmd0_addr[sc*`SL_DFI_ADDR_W+:`SL_DFI_ADDR_W]),
          .m_dfi_cmd0_ab     (dfi_cmd0_ab[sc]),
          .m_dfi_cmd0_payload(dfi_cmd0_payload[sc*`SL_DFI_PAYLOAD_W+:`SL_DFI_PAYLOAD_W]),
          .m_dfi_cmd1_valid  (dfi_cmd1_valid[sc]),
          .m_dfi_cmd1_cmd    (dfi_cmd1_cmd[sc*`SL_DFI_CMD_W+:`SL_DFI_CMD_W]),
          .m_dfi_cmd1_cs     (dfi_cmd1_cs[sc*`SL_DFI_CS_W+:`SL_DFI_CS_W]),
          .m_dfi_cmd1_bg     (dfi_cmd1_bg[sc*`SL_BG_W+:`SL_BG_W]),
          .m_dfi_cmd1_ba     (dfi_cmd1_ba[sc*`SL_BA_W+:`SL_BA_W]),
          .m_dfi_cmd1_addr   (dfi_cmd1_addr[sc*`SL_DFI_ADDR_W+:`SL_DFI_ADDR_W]),
          .m_dfi_cmd1_ab     (dfi_cmd1_ab[sc]),
          .m_dfi_cmd1_payload(dfi_cmd1_payload[sc*`SL_DFI_PAYLOAD_W+:`SL_DFI_PAYLOAD_W]),
          .m_dfi_wrdata      (dfi_wrdata[sc*`SL_DFI_DATA_W+:`SL_DFI_DATA_W]),
          .m_dfi_wrdata_en   (dfi_wrdata_en[sc]),
          .m_dfi_rddata      (dfi_rddata[sc*`SL_DFI_DATA_W+:`SL_DFI_DATA_W]),
          .m_dfi_rddata_valid(dfi_rddata_valid[sc])
      );
    end
  endgenerate

  // Return crossbar
  sl_rtn_xbar u_rtn_xbar (
      .clk        (clk),
      .rst_n      (rst_xbar_reg),
      .s_rtn_valid(sc_rtn_valid),
      .s_rtn_ready(sc_rtn_ready),
      .s_rtn_port (sc_rtn_port),
      .s_rtn_slot (sc_rtn_slot),
      .s_rtn_data (sc_rtn_data),
      .s_rtn_resp (sc_rtn_resp),
      .m_rtn_valid(rtn_valid),
      .m_rtn_slot (rtn_slot),
      .m_rtn_data (rtn_data),
      .m_rtn_resp (rtn_resp)
  );

  // Initialization sequencer
  sl_init u_init (
      .clk            (clk),
      .rst_n          (rst_init_reg),
      .ctrl_enable    (ctrl_enable),
      .phy_ready      (phy_ready),
      .init_start     (init_start),
      .cfg_init_cfg   (cfg_init_cfg),
      .step_idx       (init_step_idx),
      .step_word0     (init_step_word0),
      .step_word1     (init_step_word1),
      .init_busy      (init_busy),
      .init_done      (init_done),
      .m_init_valid   (init_cmd_valid),
      .m_init_cmd     (init_cmd_cmd),
      .m_init_cs      (init_cmd_cs),
      .m_init_ab      (init_cmd_ab),
      .m_init_payload (init_cmd_payload),
      .s_ppr_hold     (rep_ppr_hold),
      .s_ppr_start    (rep_ppr_start),
      .s_ppr_sc       (rep_ppr_sc),
      .s_ppr_rank     (rep_ppr_rank),
      .s_ppr_bg       (rep_ppr_bg),
      .s_ppr_ba       (rep_ppr_ba),
      .s_ppr_row      (rep_ppr_row),
      .m_ppr_quiet    (rep_ppr_quiet),
      .m_ppr_done     (rep_ppr_done),
      .cfg_ppr_cfg    (cfg_ppr_cfg),
      .cfg_ppr_step   (cfg_ppr_step),
      .m_ppr_hold     (ppr_hold),
      .m_ppr_rank     (ppr_rank),
      .m_ppr_cmd_valid(ppr_cmd_valid),
      .m_ppr_cmd      (ppr_cmd),
      .m_ppr_bg       (ppr_bg),
      .m_ppr_ba       (ppr_ba),
      .m_ppr_row      (ppr_row),
      .m_ppr_payload  (ppr_payload),
      .s_ppr_quiet    (ppr_quiet),
      .s_ppr_cmd_done (ppr_cmd_done),
      .m_quiesce_hold (quiesce_hold)
  );

  // Frame boundary synchronizer, consumed by refresh
  sl_sync u_frame_sync (
      .clk     (clk),
      .rst_n   (rst_sync_reg),
      .async_in(frame_sync),
      .sync_out(frame_sync_q)
  );

  // Reliability unit
  sl_ras u_ras (
      .clk               (clk),
      .rst_n             (rst_ras_reg),
      .s_err_valid       (err_valid),
      .s_err_type        (err_type),
      .s_err_port        (err_port),
      .s_err_retry       (err_retry),
      .s_err_final       (err_final),
      .s_err_fold        (err_fold),
      .s_err_synd        (err_synd),
      .s_scrub_done      (scrub_done),
      .s_swb_drop        (swb_drop),
      .m_scrub_valid     (scrub_valid),
      .m_scrub_ready     (scrub_ready),
      .m_scrub_sc        (scrub_sc),
      .m_scrub_bank      (scrub_bank),
      .m_scrub_row       (scrub_row),
      .m_scrub_col       (scrub_col),
      .m_scrub_spare_idx (scrub_spare_idx),
      .m_scrub_spare_row (scrub_spare_row),
      .m_event_valid     (event_valid),
      .m_event_type      (event_type),
      .m_event_port      (event_port),
      .m_event_sc        (event_sc),
      .m_event_final     (event_final),
      .m_event_fold      (event_fold),
      .m_event_dev       (event_dev),
      .ev_ce             (ev_ce),
      .ev_ue             (ev_ue),
      .ev_misaddr        (ev_misaddr),
      .ev_poison         (ev_poison),
      .ev_log_ovf        (ev_log_ovf),
      .ev_scrub_pass     (ev_scrub_pass),
      .ev_swb_drop       (ev_swb_drop),
      .log_count         (log_count),
      .log_ovf           (log_ovf),
      .log_info          (log_info),
      .log_addr          (log_addr),
      .log_synd          (log_synd),
      .log_pop           (log_pop),
      .log_ovf_clr       (log_ovf_clr),
      .cfg_ras           (cfg_ras),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_map_cfg       (cfg_map_cfg)
  );

  // Repair unit
  sl_repair u_repair (
      .clk             (clk),
      .rst_n           (rst_repair_reg),
      .ctrl_enable     (ctrl_enable),
      .s_event_valid   (event_valid),
      .s_event_type    (event_type),
      .s_event_port    (event_port),
      .s_event_sc      (event_sc),
      .s_event_final   (event_final),
      .s_event_fold    (event_fold),
      .s_event_dev     (event_dev),
      .m_copy_valid    (copy_valid),
      .m_copy_ready    (copy_ready),
      .m_copy_sc       (copy_sc),
      .m_copy_bank     (copy_bank),
      .m_copy_row      (copy_row),
      .m_copy_col      (copy_col),
      .m_copy_slot     (copy_slot),
      .m_copy_dst_bank (copy_dst_bank),
      .m_copy_dst_row  (copy_dst_row),
      .m_copy_dst_col  (copy_dst_col),
      .s_copy_done     (copy_done),
      .s_copy_done_slot(copy_done_slot),
      .m_spare_valid   (spare_valid),
      .m_spare_bank    (spare_bank),
      .m_spare_busy    (spare_busy),
      .m_spare_sel     (spare_sel),
      .m_copy_next_row (copy_next_row),
      .m_copy_next_col (copy_next_col),
      .m_redir_valid   (redir_valid),
      .m_redir_sc      (redir_sc),
      .m_redir_bank    (redir_bank),
      .m_redir_row     (redir_row),
      .m_redir_phase   (redir_phase),
      .m_redir_dst_bank(redir_dst_bank),
      .m_redir_dst_row (redir_dst_row),
      .m_lock_valid    (lock_valid),
      .m_lock_sc       (lock_sc),
      .m_lock_bank     (lock_bank),
      .m_lock_row      (lock_row),
      .m_lock_col      (lock_col),
      .m_ppr_hold      (rep_ppr_hold),
      .m_ppr_start     (rep_ppr_start),
      .m_ppr_sc        (rep_ppr_sc),
      .m_ppr_rank      (rep_ppr_rank),
      .m_ppr_bg        (rep_ppr_bg),
      .m_ppr_ba        (rep_ppr_ba),
      .m_ppr_row       (rep_ppr_row),
      .s_ppr_quiet     (rep_ppr_quiet),
      .s_ppr_done      (rep_ppr_done),
      .s_ref_room      (ref_room),
      .s_win_left      (win_left),
      .cfg_map_cfg     (cfg_map_cfg),
      .cfg_ref_window  (cfg_ref_window),
      .cfg_rep_cfg     (cfg_rep_cfg),
      .cfg_rep_thresh  (cfg_rep_thresh),
      .cfg_rep_pace    (cfg_rep_pace),
      .cfg_ppr_cfg     (cfg_ppr_cfg),
      .cfg_ppr_step    (cfg_ppr_step),
      .req_valid       (rep_req_valid),
      .req_data        (rep_wr_data),
      .spare_wr        (rep_spare_wr),
      .ppr_res_wr      (rep_ppr_res_wr),
      .wr_data         (rep_wr_data),
      .wr_strb         (rep_wr_strb),
      .rep_status      (rep_status),
      .rep_current     (rep_current),
      .rep_result      (rep_result),
      .rep_cand_row    (rep_cand_row),
      .rep_cand_bank   (rep_cand_bank),
      .rep_dev_fail    (rep_dev_fail),
      .rep_spare       (rep_spare),
      .ppr_res         (rep_ppr_res),
      .ppr_len         (rep_ppr_len),
      .rep_drops       (rep_drops),
      .tab_idx         (rep_tab_idx),
      .tab_data        (rep_tab_data),
      .ev_row          (ev_rep_row),
      .ev_bank         (ev_rep_bank),
      .ev_dev          (ev_rep_dev),
      .ev_done         (ev_rep_done),
      .ev_refused      (ev_rep_refused),
      .ev_drop         (ev_rep_drop)
  );

  // Register file
  sl_csr u_csr (
      .clk               (clk),
      .rst_n             (rst_csr_reg),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (csr_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .ctrl_enable       (ctrl_enable),
      .ctrl_sr_req       (ctrl_sr_req),
      .init_start        (init_start),
      .cfg_tim           (cfg_tim),
      .cfg_map_cfg       (cfg_map_cfg),
      .cfg_map_sel       (cfg_map_sel),
      .cfg_hash          (cfg_hash),
      .cfg_fw_base       (cfg_fw_base),
      .cfg_fw_limit      (cfg_fw_limit),
      .fw_commit_req     (fw_commit_req),
      .fw_commit_ack     (fw_commit_ack),
      .cfg_qos_cfg       (cfg_qos_cfg),
      .cfg_qos_class     (cfg_qos_class),
      .cfg_qos_slot      (cfg_qos_slot),
      .cfg_qos_port      (cfg_qos_port),
      .cfg_qos_bucket    (cfg_qos_bucket),
      .qos_commit_req    (qos_commit_req),
      .qos_commit_ack    (qos_commit_ack),
      .cfg_sched         (cfg_sched),
      .cfg_ref_cfg       (cfg_ref_cfg),
      .cfg_ref_window    (cfg_ref_window),
      .cfg_rh            (cfg_rh),
      .cfg_ras           (cfg_ras),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_init_cfg      (cfg_init_cfg),
      .init_step_idx     (init_step_idx),
      .init_step_word0   (init_step_word0),
      .init_step_word1   (init_step_word1),
      .phy_ready         (phy_ready),
      .init_busy         (init_busy),
      .init_done         (init_done),
      .sr_active         (sr_active),
      .sched_idle        (sched_idle),
      .ev_ce             (ev_ce),
      .ev_ue             (ev_ue),
      .ev_misaddr        (ev_misaddr),
      .ev_poison         (ev_poison),
      .ev_log_ovf        (ev_log_ovf),
      .ev_rd_unexp       (ev_rd_unexp),
      .ev_scrub_pass     (ev_scrub_pass),
      .ev_swb_drop       (ev_swb_drop),
      .ev_decerr         (ev_decerr),
      .irq               (csr_irq),
      .log_count         (log_count),
      .log_ovf           (log_ovf),
      .log_info          (log_info),
      .log_addr          (log_addr),
      .log_synd          (log_synd),
      .log_pop           (log_pop),
      .log_ovf_clr       (log_ovf_clr),
      .port_rd_bytes     (port_rd_bytes),
      .port_wr_bytes     (port_wr_bytes),
      .port_worst_lat    (port_worst_lat),
      .port_decerr       (port_decerr),
      .port_lat_clr      (port_lat_clr),
      .bank_cnt_idx      (bank_cnt_idx),
      .bank_act_cnt      (bank_act_cnt),
      .bank_mit_cnt      (bank_mit_cnt),
      .cfg_rep_cfg       (cfg_rep_cfg),
      .cfg_rep_thresh    (cfg_rep_thresh),
      .cfg_rep_pace      (cfg_rep_pace),
      .cfg_ppr_cfg       (cfg_ppr_cfg),
      .cfg_ppr_step      (cfg_ppr_step),
      .rep_req_valid     (rep_req_valid),
      .rep_spare_wr      (rep_spare_wr),
      .rep_ppr_res_wr    (rep_ppr_res_wr),
      .rep_wr_data       (rep_wr_data),
      .rep_wr_strb       (rep_wr_strb),
      .rep_status        (rep_status),
      .rep_current       (rep_current),
      .rep_result        (rep_result),
      .rep_cand_row      (rep_cand_row),
      .rep_cand_bank     (rep_cand_bank),
      .rep_dev_fail      (rep_dev_fail),
      .rep_spare         (rep_spare),
      .rep_ppr_res       (rep_ppr_res),
      .rep_ppr_len       (rep_ppr_len),
      .rep_drops         (rep_drops),
      .rep_tab_idx       (rep_tab_idx),
      .rep_tab_data      (rep_tab_data),
      .ev_rep_row        (ev_rep_row),
      .ev_rep_bank       (ev_rep_bank),
      .ev_rep_dev        (ev_rep_dev),
      .ev_rep_done       (ev_rep_done),
      .ev_rep_refused    (ev_rep_refused),
      .ev_rep_drop       (ev_rep_drop)
  );

endmodule
