// AXI4 slave port
//
// Bursts are checked against the firewall and split into 64-byte line requests
// by a read side and a write side, which take turns on one request queue
// towards the map. Reads come back through the return buffer of the read side
// in AR order, writes are posted and answered once their lines are admitted.

`include "sl_defs.vh"

module sl_port #(
    parameter ID_W = `SL_AXI_ID_W
) (
    input wire clk,
    input wire rst_n,

    // AXI4 write address
    input  wire [           ID_W-1:0] s_axi_awid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi_awlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi_awsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi_awburst,
    input  wire                       s_axi_awlock,
    input  wire [                3:0] s_axi_awcache,
    input  wire [                2:0] s_axi_awprot,
    input  wire [                3:0] s_axi_awqos,
    input  wire                       s_axi_awvalid,
    output wire                       s_axi_awready,
    // AXI4 write data
    input  wire [ `SL_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [ `SL_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                       s_axi_wlast,
    input  wire                       s_axi_wvalid,
    output wire                       s_axi_wready,
    // AXI4 write response
    output wire [           ID_W-1:0] s_axi_bid,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi_bresp,
    output wire                       s_axi_bvalid,
    input  wire                       s_axi_bready,
    // AXI4 read address
    input  wire [           ID_W-1:0] s_axi_arid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi_arlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi_arsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi_arburst,
    input  wire                       s_axi_arlock,
    input  wire [                3:0] s_axi_arcache,
    input  wire [                2:0] s_axi_arprot,
    input  wire [                3:0] s_axi_arqos,
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,
    // AXI4 read data
    output wire [           ID_W-1:0] s_axi_rid,
    output wire [ `SL_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi_rresp,
    output wire                       s_axi_rlast,
    output wire                       s_axi_rvalid,
    input  wire                       s_axi_rready,

    // Line requests towards the map
    output wire                       m_req_valid,
    input  wire                       m_req_ready,
    output wire                       m_req_write,
    output wire [`SL_LINE_ADDR_W-1:0] m_req_addr,
    output wire [ `SL_RTN_SLOT_W-1:0] m_req_slot,
    output wire [     `SL_MASK_W-1:0] m_req_mask,
    output wire [     `SL_LINE_W-1:0] m_req_data,

    // Write line admitted into a write queue
    input wire wr_admit,

    // Returned read lines
    input wire                      s_rtn_valid,
    input wire [`SL_RTN_SLOT_W-1:0] s_rtn_slot,
    input wire [    `SL_LINE_W-1:0] s_rtn_data,
    input wire [`SL_AXI_RESP_W-1:0] s_rtn_resp,

    // Configuration
    input  wire [   `SL_APB_DATA_W-1:0] cfg_map_cfg,
    input  wire [ 8*`SL_APB_DATA_W-1:0] cfg_map_sel,
    input  wire [`SL_FW_WINDOWS*32-1:0] cfg_fw_base,
    input  wire [`SL_FW_WINDOWS*32-1:0] cfg_fw_limit,
    input  wire                         fw_commit_req,
    output wire                         fw_commit_ack,

    // Counters and events
    output wire [`SL_CNT_W-1:0] cnt_rd_bytes,
    output wire [`SL_CNT_W-1:0] cnt_wr_bytes,
    output wire [`SL_LAT_W-1:0] cnt_worst_lat,
    output wire [`SL_CNT_W-1:0] cnt_decerr,
    input  wire                 cnt_lat_clr,
    output wire                 ev_decerr
);

  // One read burst record per return-buffer slot. With fewer, a master whose
  // bursts are single lines runs out of records before slots and cannot reach
  // its RQ_LIMIT.
  localparam RD_BURSTS = `SL_RTN_DEPTH;
  localparam RD_BURST_IDX_W = `SL_RTN_SLOT_W;
  localparam Q_DEPTH = 2;
  localparam Q_CNT_W = 2;
  localparam BYTES_W = 6;
  localparam AW_IGNORED_W = 13;
  localparam AR_IGNORED_W = 12;

  // Lock, cache, protection and QoS are accepted and ignored, and the burst
  // length alone ends a write burst. These wires only show lint that the
  // inputs are left unread on purpose.
  (* unused *)
  wire [   AW_IGNORED_W-1:0] unused_aw;
  (* unused *)
  wire [   AR_IGNORED_W-1:0] unused_ar;

  // Firewall check
  wire                       commit;
  reg                        ar_taken_reg;
  reg                        aw_taken_reg;
  wire [  `SL_FW_PAGE_W-1:0] rd_lo_page;
  wire [   `SL_AXI_ADDR_W:0] rd_hi_addr;
  wire                       rd_legal;
  wire [  `SL_FW_PAGE_W-1:0] wr_lo_page;
  wire [   `SL_AXI_ADDR_W:0] wr_hi_addr;
  wire                       wr_legal;

  // Line requests from the two sides
  wire                       rd_want;
  wire                       rd_grant;
  wire [`SL_LINE_ADDR_W-1:0] rd_line;
  wire [ `SL_RTN_SLOT_W-1:0] rd_slot;
  wire                       wr_want;
  wire                       wr_grant;
  wire                       wr_nonzero;
  wire [`SL_LINE_ADDR_W-1:0] wr_line;
  wire [     `SL_MASK_W-1:0] wr_mask;
  wire [     `SL_LINE_W-1:0] wr_data;
  wire                       q_room;
  wire                       q_push;
  wire                       q_pop;
  reg                        last_wr_reg;

  // Request queue towards the map
  reg                        q_write_reg      [0:Q_DEPTH-1];
  reg  [`SL_LINE_ADDR_W-1:0] q_addr_reg       [0:Q_DEPTH-1];
  reg  [ `SL_RTN_SLOT_W-1:0] q_slot_reg       [0:Q_DEPTH-1];
  reg  [     `SL_MASK_W-1:0] q_mask_reg       [0:Q_DEPTH-1];
  reg  [     `SL_LINE_W-1:0] q_data_reg       [0:Q_DEPTH-1];
  reg                        q_wr_ptr_reg;
  reg                        q_rd_ptr_reg;
  reg  [        Q_CNT_W-1:0] q_count_reg;

  // Counters
  wire                       rd_ev_decerr;
  wire                       rd_ev_beat;
  wire [ `SL_AXI_SIZE_W-1:0] rd_ev_beat_size;
  wire                       rd_ev_lat;
  wire [      `SL_CNT_W-1:0] rd_ev_lat_cycles;
  wire                       wr_ev_decerr;
  wire                       wr_ev_beat;
  wire [ `SL_AXI_SIZE_W-1:0] wr_ev_beat_size;
  reg  [      `SL_CNT_W-1:0] now_reg;
  reg  [        BYTES_W-1:0] rd_inc_reg;
  reg  [        BYTES_W-1:0] wr_inc_reg;
  reg  [      `SL_CNT_W-1:0] rd_bytes_reg;
  reg  [      `SL_CNT_W-1:0] wr_bytes_reg;
  reg  [      `SL_CNT_W-1:0] decerr_reg;
  reg  [      `SL_LAT_W-1:0] worst_lat_reg;
  wire [      `SL_LAT_W-1:0] lat_sat;

  // -------------------------------------------------------------------------
  // Firewall
  // -------------------------------------------------------------------------
  // AR and AW are held off while a commit is requested. The commit waits one
  // cycle after a take, because that burst is checked only in the next cycle
  // and must see the windows in force at its handshake.
  assign commit        = rst_n && fw_commit_req && !ar_taken_reg && !aw_taken_reg;
  assign fw_commit_ack = commit;

  sl_port_fw u_fw (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_fw_base (cfg_fw_base),
      .cfg_fw_limit(cfg_fw_limit),
      .cfg_map_cfg (cfg_map_cfg),
      .cfg_map_sel (cfg_map_sel),
      .commit      (commit),
      .rd_lo_page  (rd_lo_page),
      .rd_hi_addr  (rd_hi_addr),
      .rd_legal    (rd_legal),
      .wr_lo_page  (wr_lo_page),
      .wr_hi_addr  (wr_hi_addr),
      .wr_legal    (wr_legal)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_taken_reg <= 1'b0;
      aw_taken_reg <= 1'b0;
    end else begin
      ar_taken_reg <= s_axi_arvalid && s_axi_arready;
      aw_taken_reg <= s_axi_awvalid && s_axi_awready;
    end
  end

  // -------------------------------------------------------------------------
  // Read and write sides
  // -------------------------------------------------------------------------
  sl_port_rd #(
      .ID_W       (ID_W),
      .BURSTS     (RD_BURSTS),
      .BURST_IDX_W(RD_BURST_IDX_W)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .ar_block     (fw_commit_req),
      .chk_lo_page  (rd_lo_page),
      .chk_hi_addr  (rd_hi_addr),
      .chk_legal    (rd_legal),
      .rd_want      (rd_want),
      .rd_grant     (rd_grant),
      .rd_line      (rd_line),
      .rd_slot      (rd_slot),
      .s_rtn_valid  (s_rtn_valid),
      .s_rtn_slot   (s_rtn_slot),
      .s_rtn_data   (s_rtn_data),
      .s_rtn_resp   (s_rtn_resp),
      .now          (now_reg),
      .ev_decerr    (rd_ev_decerr),
      .ev_beat      (rd_ev_beat),
      .ev_beat_size (rd_ev_beat_size),
      .ev_lat       (rd_ev_lat),
      .ev_lat_cycles(rd_ev_lat_cycles)
  );

  sl_port_wr #(
      .ID_W(ID_W)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .aw_block     (fw_commit_req),
      .chk_lo_page  (wr_lo_page),
      .chk_hi_addr  (wr_hi_addr),
      .chk_legal    (wr_legal),
      .wr_want      (wr_want),
      .wr_grant     (wr_grant),
      .wr_nonzero   (wr_nonzero),
      .wr_line      (wr_line),
      .wr_mask      (wr_mask),
      .wr_data      (wr_data),
      .wr_admit     (wr_admit),
      .ev_decerr    (wr_ev_decerr),
      .ev_beat      (wr_ev_beat),
      .ev_beat_size (wr_ev_beat_size)
  );

  // -------------------------------------------------------------------------
  // Request arbitration, reads and writes take turns when both wait
  // -------------------------------------------------------------------------
  assign q_room   = (q_count_reg != Q_DEPTH[Q_CNT_W-1:0]);
  assign rd_grant = q_room && rd_want && (!wr_want || last_wr_reg);
  assign wr_grant = q_room && wr_want && (!rd_want || !last_wr_reg);
  assign q_push   = rd_grant || (wr_grant && wr_nonzero);
  assign q_pop    = m_req_valid && m_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_wr_reg  <= 1'b0;
      q_wr_ptr_reg <= 1'b0;
      q_rd_ptr_reg <= 1'b0;
      q_count_reg  <= {Q_CNT_W{1'b0}};
    end else begin
      if (rd_grant) begin
        last_wr_reg <= 1'b0;
      end else if (wr_grant) begin
        last_wr_reg <= 1'b1;
      end
      if (q_push) begin
        q_wr_ptr_reg <= !q_wr_ptr_reg;
      end
      if (q_pop) begin
        q_rd_ptr_reg <= !q_rd_ptr_reg;
      end
      q_count_reg <= q_count_reg + {{(Q_CNT_W - 1) {1'b0}}, q_push} -
          {{(Q_CNT_W - 1) {1'b0}}, q_pop};
    end
  end

  always @(posedge clk) begin
    if (q_push) begin
      q_write_reg[q_wr_ptr_reg] <= !rd_grant;
      q_addr_reg[q_wr_ptr_reg]  <= rd_grant ? rd_line : wr_line;
      q_slot_reg[q_wr_ptr_reg]  <= rd_grant ? rd_slot : {`SL_RTN_SLOT_W{1'b0}};
      q_mask_reg[q_wr_ptr_reg]  <= rd_grant ? {`SL_MASK_W{1'b1}} : wr_mask;
      q_data_reg[q_wr_ptr_reg]  <= rd_grant ? {`SL_LINE_W{1'b0}} : wr_data;
    end
  end

  assign m_req_valid = rst_n && (q_count_reg != {Q_CNT_W{1'b0}});
  assign m_req_write = q_write_reg[q_rd_ptr_reg];
  assign m_req_addr = q_addr_reg[q_rd_ptr_reg];
  assign m_req_slot = q_slot_reg[q_rd_ptr_reg];
  assign m_req_mask = q_mask_reg[q_rd_ptr_reg];
  assign m_req_data = q_data_reg[q_rd_ptr_reg];

  // -------------------------------------------------------------------------
  // Counters
  // -------------------------------------------------------------------------
  assign lat_sat = (|rd_ev_lat_cycles[`SL_CNT_W-1:`SL_LAT_W]) ? {`SL_LAT_W{1'b1}} :
      rd_ev_lat_cycles[`SL_LAT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg       <= {`SL_CNT_W{1'b0}};
      rd_inc_reg    <= {BYTES_W{1'b0}};
      wr_inc_reg    <= {BYTES_W{1'b0}};
      rd_bytes_reg  <= {`SL_CNT_W{1'b0}};
      wr_bytes_reg  <= {`SL_CNT_W{1'b0}};
      decerr_reg    <= {`SL_CNT_W{1'b0}};
      worst_lat_reg <= {`SL_LAT_W{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
      rd_inc_reg   <= rd_ev_beat ? ({{(BYTES_W - 1) {1'b0}}, 1'b1} << rd_ev_beat_size) : {BYTES_W{1'b0}};
      wr_inc_reg   <= wr_ev_beat ? ({{(BYTES_W - 1) {1'b0}}, 1'b1} << wr_ev_beat_size) : {BYTES_W{1'b0}};
      rd_bytes_reg <= rd_bytes_reg + {{(`SL_CNT_W - BYTES_W) {1'b0}}, rd_inc_reg};
      wr_bytes_reg <= wr_bytes_reg + {{(`SL_CNT_W - BYTES_W) {1'b0}}, wr_inc_reg};
      decerr_reg   <= decerr_reg + {{(`SL_CNT_W - 1) {1'b0}}, rd_ev_decerr} +
          {{(`SL_CNT_W - 1) {1'b0}}, wr_ev_decerr};
      // A clear in the cycle of a sample keeps the sample
      if (cnt_lat_clr) begin
        worst_lat_reg <= rd_ev_lat ? lat_sat : {`SL_LAT_W{1'b0}};
      end else if (rd_ev_lat && (lat_sat > worst_lat_reg)) begin
        worst_lat_reg <= lat_sat;
      end
    end
  end

  assign cnt_rd_bytes  = rd_bytes_reg;
  assign cnt_wr_bytes  = wr_bytes_reg;
  assign cnt_worst_lat = worst_lat_reg;
  assign cnt_decerr    = decerr_reg;
  assign ev_decerr     = rd_ev_decerr || wr_ev_decerr;

  // Ignored fields
  assign unused_aw     = {s_axi_awlock, s_axi_awcache, s_axi_awprot, s_axi_awqos, s_axi_wlast};
  assign unused_ar     = {s_axi_arlock, s_axi_arcache, s_axi_arprot, s_axi_arqos};

endmodule
