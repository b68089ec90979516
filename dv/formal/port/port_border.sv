// B order and DECERR of one port: every write burst answers in AW order with its
// own ID, and with DECERR exactly when the firewall or the range rejects it.
// The read side of the port stays idle.

`include "sl_defs.vh"
`include "port_env.vh"

module port_border (
    `SL_PORT_INPUTS(2),
    input wire pick
);

  localparam OUT_W = 6;

  wire                      s_axi_awready;
  wire [               1:0] s_axi_bid;
  wire [`SL_AXI_RESP_W-1:0] s_axi_bresp;
  wire                      s_axi_bvalid;
  wire                      m_req_valid;
  wire                      m_req_write;
  wire                      fw_commit_ack;

  sl_port #(
      .ID_W(2)
  ) u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (1'b0),
      .s_axi_awcache(4'd0),
      .s_axi_awprot (3'd0),
      .s_axi_awqos  (4'd0),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  ({`SL_AXI_DATA_W{1'b0}}),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (1'b0),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_awaddr),
      .s_axi_arlen  (s_axi_awlen),
      .s_axi_arsize (s_axi_awsize),
      .s_axi_arburst(s_axi_awburst),
      .s_axi_arlock (1'b0),
      .s_axi_arcache(4'd0),
      .s_axi_arprot (3'd0),
      .s_axi_arqos  (4'd0),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(),
      .s_axi_rid    (),
      .s_axi_rdata  (),
      .s_axi_rresp  (),
      .s_axi_rlast  (),
      .s_axi_rvalid (),
      .s_axi_rready (1'b1),
      .m_req_valid  (m_req_valid),
      .m_req_ready  (m_req_ready),
      .m_req_write  (m_req_write),
      .m_req_addr   (),
      .m_req_slot   (),
      .m_req_mask   (),
      .m_req_data   (),
      .wr_admit     (wr_admit),
      .s_rtn_valid  (1'b0),
      .s_rtn_slot   ({`SL_RTN_SLOT_W{1'b0}}),
      .s_rtn_data   ({`SL_LINE_W{1'b0}}),
      .s_rtn_resp   (`SL_RESP_OKAY),
      .cfg_map_cfg  (cfg_map_cfg),
      .cfg_map_sel  (cfg_map_sel),
      .cfg_fw_base  (cfg_fw_base),
      .cfg_fw_limit (cfg_fw_limit),
      .fw_commit_req(fw_commit_req),
      .fw_commit_ack(fw_commit_ack),
      .cnt_rd_bytes (),
      .cnt_wr_bytes (),
      .cnt_worst_lat(),
      .cnt_decerr   (),
      .cnt_lat_clr  (1'b0),
      .ev_decerr    ()
  );

  `SL_PORT_RESET

  // Legal AW bursts and settings, and a line is admitted only after it was sent
  localparam ADM_W = 8;
  reg [ADM_W-1:0] unadmitted_reg;
  wire aw_take = s_axi_awvalid && s_axi_awready;
  wire req_write = m_req_valid && m_req_ready && m_req_write;

  always @(*) begin
    `SL_PORT_LEGAL_BURST(aw)
    assume (cfg_map_cfg[`SL_MAP_CFG_ROW_BITS] <= 5'd18);
    // The firewall model knows no spare reserve
    assume (cfg_map_cfg[`SL_MAP_CFG_RESERVE] == 3'd0);
    if (rst_n && wr_admit) assume (unadmitted_reg != {ADM_W{1'b0}});
  end

  always @(posedge clk) begin
    if (!rst_n) unadmitted_reg <= {ADM_W{1'b0}};
    else unadmitted_reg <= unadmitted_reg + req_write - wr_admit;
  end

  // Reference verdict of the burst taken in this cycle
  wire                    model_window_ok;
  wire [`SL_AXI_ADDR_W:0] model_hi;
  wire                    model_range_ok;
  reg  [`SL_AXI_ADDR_W:0] sel_hi_reg;

  port_fw_model #(
      .WRITE(1)
  ) u_model (
      .clk         (clk),
      .rst_n       (rst_n),
      .commit      (fw_commit_ack),
      .cfg_fw_base (cfg_fw_base),
      .cfg_fw_limit(cfg_fw_limit),
      .cfg_map_cfg (cfg_map_cfg),
      .addr        (s_axi_awaddr),
      .len         (s_axi_awlen),
      .size        (s_axi_awsize),
      .burst       (s_axi_awburst),
      .window_ok   (model_window_ok),
      .hi_addr     (model_hi),
      .range_addr  (sel_hi_reg),
      .range_ok    (model_range_ok)
  );

  // Bursts accepted and not yet answered
  wire b_take = s_axi_bvalid && s_axi_bready;
  reg [OUT_W-1:0] outstanding_reg;

  always @(posedge clk) begin
    if (!rst_n) outstanding_reg <= {OUT_W{1'b0}};
    else outstanding_reg <= outstanding_reg + aw_take - b_take;
  end

  // One chosen burst and the bursts in front of it
  reg              sel_valid_reg;
  reg              sel_judged_reg;
  reg              sel_done_reg;
  reg  [      1:0] sel_id_reg;
  reg              sel_window_reg;
  reg              sel_legal_reg;
  reg  [OUT_W-1:0] sel_ahead_reg;

  wire             sel_now = sel_valid_reg && !sel_done_reg && (sel_ahead_reg == {OUT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_reg  <= 1'b0;
      sel_judged_reg <= 1'b0;
      sel_done_reg   <= 1'b0;
      sel_ahead_reg  <= {OUT_W{1'b0}};
    end else if (!sel_valid_reg) begin
      if (aw_take && pick) begin
        sel_valid_reg  <= 1'b1;
        sel_id_reg     <= s_axi_awid;
        sel_window_reg <= model_window_ok;
        sel_hi_reg     <= model_hi;
        sel_ahead_reg  <= outstanding_reg - b_take;
      end
    end else begin
      // MAP_CFG as it stands one cycle after the handshake
      if (!sel_judged_reg) begin
        sel_judged_reg <= 1'b1;
        sel_legal_reg  <= sel_window_reg && model_range_ok;
      end
      if (b_take && sel_ahead_reg != {OUT_W{1'b0}}) sel_ahead_reg <= sel_ahead_reg - 1'b1;
      if (sel_now && b_take) sel_done_reg <= 1'b1;
    end
  end

  // The chosen burst's B carries its ID and its verdict. The checks are joined
  // into one, so the proof engine works on a single property.
  wire b_out = sel_now && s_axi_bvalid;
  wire outstanding_bound = outstanding_reg <= 6'd32;
  wire judged_first = !b_out || sel_judged_reg;
  wire bid_ok = !b_out || (s_axi_bid == sel_id_reg);
  wire decerr_ok = !b_out || ((s_axi_bresp == `SL_RESP_DECERR) == !sel_legal_reg);

  // Induction strengthening. The bursts in flight are, oldest first: the B
  // register, the B queue, the splitter, the check stage and the acceptance
  // stage. The chosen burst sits at its count of bursts ahead, with its ID and
  // verdict, and the working windows equal our copy.
  wire b_held = u_port.u_wr.b_valid_reg;
  wire [3:0] bq_count = u_port.u_wr.bq_count_reg;
  wire ws_held = u_port.u_wr.ws_active_reg;
  wire s1_held = u_port.u_wr.u_burst.s1_valid_reg;
  wire s0_held = u_port.u_wr.u_burst.s0_valid_reg;
  wire [OUT_W-1:0] end_b = {5'd0, b_held};
  wire [OUT_W-1:0] end_bq = end_b + {2'd0, bq_count};
  wire [OUT_W-1:0] end_ws = end_bq + {5'd0, ws_held};
  wire [OUT_W-1:0] end_s1 = end_ws + {5'd0, s1_held};
  wire [OUT_W-1:0] end_s0 = end_s1 + {5'd0, s0_held};
  wire [2:0] sel_bq_idx = u_port.u_wr.bq_rd_ptr_reg + sel_ahead_reg[2:0] - {2'd0, b_held};
  wire sel_live = sel_valid_reg && !sel_done_reg;
  wire sel_decerr = sel_legal_reg ? 1'b0 : 1'b1;

  wire idle_ok = sel_valid_reg || (!sel_judged_reg && !sel_done_reg);
  wire count_ok = (outstanding_reg == end_s0) && (bq_count <= 4'd8) &&
      (u_port.u_wr.bq_wr_ptr_reg == u_port.u_wr.bq_rd_ptr_reg + bq_count[2:0]);
  wire place_ok = !sel_live || (sel_ahead_reg < end_s0);
  wire in_b_ok = !sel_live || !(sel_ahead_reg < end_b) ||
      ((u_port.u_wr.b_id_reg == sel_id_reg) &&
       ((u_port.u_wr.b_resp_reg == `SL_RESP_DECERR) == sel_decerr));
  wire in_bq_ok = !sel_live || (sel_ahead_reg < end_b) || !(sel_ahead_reg < end_bq) ||
      ((u_port.u_wr.bq_id_reg[sel_bq_idx] == sel_id_reg) &&
       ((u_port.u_wr.bq_resp_reg[sel_bq_idx] == `SL_RESP_DECERR) == sel_decerr));
  wire in_ws_ok = !sel_live || (sel_ahead_reg != end_bq) || !ws_held ||
      ((u_port.u_wr.ws_id_reg == sel_id_reg) && (u_port.u_wr.ws_decerr_reg == sel_decerr));
  wire in_s1_ok = !sel_live || (sel_ahead_reg != end_ws) || !s1_held ||
      ((u_port.u_wr.u_burst.s1_id_reg == sel_id_reg) &&
       (u_port.u_wr.u_burst.s1_fresh_reg || (u_port.u_wr.u_burst.s1_legal_reg == sel_legal_reg)));
  wire in_s0_ok = !sel_live || (sel_ahead_reg != end_s1) || !s0_held ||
      ((u_port.u_wr.u_burst.s0_id_reg == sel_id_reg) &&
       (!u_port.u_wr.u_burst.s0_checked_reg || (u_port.u_wr.u_burst.s0_legal_reg == sel_legal_reg)));

  reg windows_ok;
  integer w;

  always @(*) begin
    windows_ok = 1'b1;
    for (w = 0; w < `SL_FW_WINDOWS; w = w + 1) begin
      if (u_port.u_fw.base_reg[w] != u_model.base_reg[w*32+:`SL_FW_PAGE_W]) windows_ok = 1'b0;
      if (u_port.u_fw.limit_reg[w] != u_model.limit_reg[w*32+:`SL_FW_PAGE_W]) windows_ok = 1'b0;
      if (u_port.u_fw.we_reg[w] != u_model.base_reg[w*32+`SL_FW_BASE_WE]) windows_ok = 1'b0;
    end
  end

  wire strengthen = idle_ok && count_ok && place_ok && in_b_ok && in_bq_ok && in_ws_ok && in_s1_ok &&
      in_s0_ok && windows_ok;

  always @(*) begin
    if (rst_n)
      a_b_order : assert (outstanding_bound && judged_first && bid_ok && decerr_ok && strengthen);
  end

endmodule
