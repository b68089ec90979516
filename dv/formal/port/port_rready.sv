// R ready of one port: two copies of the port see the same inputs but their own
// R ready, and their line requests and address and write channels agree until
// the return buffer or the burst records of either copy fill up

`include "sl_defs.vh"
`include "port_env.vh"

module port_rready (
    `SL_PORT_INPUTS(1),
    input wire stall_rready,
    input wire free_rready
);

  wire                       stall_awready;
  wire                       stall_wready;
  wire [                0:0] stall_bid;
  wire [ `SL_AXI_RESP_W-1:0] stall_bresp;
  wire                       stall_bvalid;
  wire                       stall_arready;
  wire                       stall_req_valid;
  wire                       stall_req_write;
  wire [`SL_LINE_ADDR_W-1:0] stall_req_addr;
  wire [ `SL_RTN_SLOT_W-1:0] stall_req_slot;
  wire [     `SL_MASK_W-1:0] stall_req_mask;
  wire                       stall_commit_ack;

  wire                       free_awready;
  wire                       free_wready;
  wire [                0:0] free_bid;
  wire [ `SL_AXI_RESP_W-1:0] free_bresp;
  wire                       free_bvalid;
  wire                       free_arready;
  wire                       free_req_valid;
  wire                       free_req_write;
  wire [`SL_LINE_ADDR_W-1:0] free_req_addr;
  wire [ `SL_RTN_SLOT_W-1:0] free_req_slot;
  wire [     `SL_MASK_W-1:0] free_req_mask;
  wire                       free_commit_ack;

  sl_port #(
      .ID_W(1)
  ) stall (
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
      .s_axi_awready(stall_awready),
      .s_axi_wdata  ({`SL_AXI_DATA_W{1'b0}}),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (1'b0),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (stall_wready),
      .s_axi_bid    (stall_bid),
      .s_axi_bresp  (stall_bresp),
      .s_axi_bvalid (stall_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (1'b0),
      .s_axi_arcache(4'd0),
      .s_axi_arprot (3'd0),
      .s_axi_arqos  (4'd0),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(stall_arready),
      .s_axi_rid    (),
      .s_axi_rdata  (),
      .s_axi_rresp  (),
      .s_axi_rlast  (),
      .s_axi_rvalid (),
      .s_axi_rready (stall_rready),
      .m_req_valid  (stall_req_valid),
      .m_req_ready  (m_req_ready),
      .m_req_write  (stall_req_write),
      .m_req_addr   (stall_req_addr),
      .m_req_slot   (stall_req_slot),
      .m_req_mask   (stall_req_mask),
      .m_req_data   (),
      .wr_admit     (wr_admit),
      .s_rtn_valid  (s_rtn_valid),
      .s_rtn_slot   (s_rtn_slot),
      .s_rtn_data   ({`SL_LINE_W{1'b0}}),
      .s_rtn_resp   (s_rtn_resp),
      .cfg_map_cfg  (cfg_map_cfg),
      .cfg_map_sel  (cfg_map_sel),
      .cfg_fw_base  (cfg_fw_base),
      .cfg_fw_limit (cfg_fw_limit),
      .fw_commit_req(fw_commit_req),
      .fw_commit_ack(stall_commit_ack),
      .cnt_rd_bytes (),
      .cnt_wr_bytes (),
      .cnt_worst_lat(),
      .cnt_decerr   (),
      .cnt_lat_clr  (1'b0),
      .ev_decerr    ()
  );

  sl_port #(
      .ID_W(1)
  ) free (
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
      .s_axi_awready(free_awready),
      .s_axi_wdata  ({`SL_AXI_DATA_W{1'b0}}),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (1'b0),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (free_wready),
      .s_axi_bid    (free_bid),
      .s_axi_bresp  (free_bresp),
      .s_axi_bvalid (free_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (1'b0),
      .s_axi_arcache(4'd0),
      .s_axi_arprot (3'd0),
      .s_axi_arqos  (4'd0),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(free_arready),
      .s_axi_rid    (),
      .s_axi_rdata  (),
      .s_axi_rresp  (),
      .s_axi_rlast  (),
      .s_axi_rvalid (),
      .s_axi_rready (free_rready),
      .m_req_valid  (free_req_valid),
      .m_req_ready  (m_req_ready),
      .m_req_write  (free_req_write),
      .m_req_addr   (free_req_addr),
      .m_req_slot   (free_req_slot),
      .m_req_mask   (free_req_mask),
      .m_req_data   (),
      .wr_admit     (wr_admit),
      .s_rtn_valid  (s_rtn_valid),
      .s_rtn_slot   (s_rtn_slot),
      .s_rtn_data   ({`SL_LINE_W{1'b0}}),
      .s_rtn_resp   (s_rtn_resp),
      .cfg_map_cfg  (cfg_map_cfg),
      .cfg_map_sel  (cfg_map_sel),
      .cfg_fw_base  (cfg_fw_base),
      .cfg_fw_limit (cfg_fw_limit),
      .fw_commit_req(fw_commit_req),
      .fw_commit_ack(free_commit_ack),
      .cnt_rd_bytes (),
      .cnt_wr_bytes (),
      .cnt_worst_lat(),
      .cnt_decerr   (),
      .cnt_lat_clr  (1'b0),
      .ev_decerr    ()
  );

  `SL_PORT_RESET

  // Legal AR bursts, and lines come back only into slots that wait for one
  reg  [`SL_RTN_DEPTH-1:0] awaiting_reg;
  wire                     req_read = stall_req_valid && m_req_ready && !stall_req_write;

  always @(*) begin
    `SL_PORT_LEGAL_BURST(ar)
    if (rst_n && s_rtn_valid) assume (awaiting_reg[s_rtn_slot]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      awaiting_reg <= {`SL_RTN_DEPTH{1'b0}};
    end else begin
      if (req_read) awaiting_reg[stall_req_slot] <= 1'b1;
      if (s_rtn_valid) awaiting_reg[s_rtn_slot] <= 1'b0;
    end
  end

  // Registers in front of the walker, which R ready cannot reach
  wire front_equal =
      (stall.ar_taken_reg == free.ar_taken_reg) &&
      (stall.aw_taken_reg == free.aw_taken_reg) &&
      (stall.last_wr_reg == free.last_wr_reg) &&
      (stall.q_wr_ptr_reg == free.q_wr_ptr_reg) &&
      (stall.q_rd_ptr_reg == free.q_rd_ptr_reg) &&
      (stall.q_count_reg == free.q_count_reg) &&
      (stall.u_fw.re_reg == free.u_fw.re_reg) &&
      (stall.u_fw.we_reg == free.u_fw.we_reg) &&
      (stall.u_fw.range_mask_reg == free.u_fw.range_mask_reg) &&
      (stall.u_fw.reserve_mask_reg == free.u_fw.reserve_mask_reg) &&
      (stall.u_fw.reserve_on_reg == free.u_fw.reserve_on_reg) &&
      (stall.u_rd.sp_active_reg == free.u_rd.sp_active_reg) &&
      (stall.u_rd.sp_line_reg == free.u_rd.sp_line_reg) &&
      (stall.u_rd.sp_left_reg == free.u_rd.sp_left_reg) &&
      (stall.u_rd.sp_wrap_reg == free.u_rd.sp_wrap_reg) &&
      (stall.u_rd.sp_fixed_reg == free.u_rd.sp_fixed_reg) &&
      (stall.u_rd.sp_lmask_reg == free.u_rd.sp_lmask_reg) &&
      (stall.u_rd.nx_valid_reg == free.u_rd.nx_valid_reg) &&
      (stall.u_rd.nx_line_reg == free.u_rd.nx_line_reg) &&
      (stall.u_rd.nx_left_reg == free.u_rd.nx_left_reg) &&
      (stall.u_rd.nx_wrap_reg == free.u_rd.nx_wrap_reg) &&
      (stall.u_rd.nx_fixed_reg == free.u_rd.nx_fixed_reg) &&
      (stall.u_rd.nx_lmask_reg == free.u_rd.nx_lmask_reg) &&
      (stall.u_rd.alloc_ptr_reg == free.u_rd.alloc_ptr_reg) &&
      (stall.u_rd.d_wr_ptr_reg == free.u_rd.d_wr_ptr_reg) &&
      (stall.u_rd.u_burst.s0_valid_reg == free.u_rd.u_burst.s0_valid_reg) &&
      (stall.u_rd.u_burst.s0_fresh_reg == free.u_rd.u_burst.s0_fresh_reg) &&
      (stall.u_rd.u_burst.s0_checked_reg == free.u_rd.u_burst.s0_checked_reg) &&
      (stall.u_rd.u_burst.s0_legal_reg == free.u_rd.u_burst.s0_legal_reg) &&
      (stall.u_rd.u_burst.s0_id_reg == free.u_rd.u_burst.s0_id_reg) &&
      (stall.u_rd.u_burst.s0_addr_reg == free.u_rd.u_burst.s0_addr_reg) &&
      (stall.u_rd.u_burst.s0_len_reg == free.u_rd.u_burst.s0_len_reg) &&
      (stall.u_rd.u_burst.s0_size_reg == free.u_rd.u_burst.s0_size_reg) &&
      (stall.u_rd.u_burst.s0_burst_reg == free.u_rd.u_burst.s0_burst_reg) &&
      (stall.u_rd.u_burst.s0_hi_reg == free.u_rd.u_burst.s0_hi_reg) &&
      (stall.u_rd.u_burst.s1_valid_reg == free.u_rd.u_burst.s1_valid_reg) &&
      (stall.u_rd.u_burst.s1_fresh_reg == free.u_rd.u_burst.s1_fresh_reg) &&
      (stall.u_rd.u_burst.s1_legal_reg == free.u_rd.u_burst.s1_legal_reg) &&
      (stall.u_rd.u_burst.s1_id_reg == free.u_rd.u_burst.s1_id_reg) &&
      (stall.u_rd.u_burst.s1_addr_reg == free.u_rd.u_burst.s1_addr_reg) &&
      (stall.u_rd.u_burst.s1_len_reg == free.u_rd.u_burst.s1_len_reg) &&
      (stall.u_rd.u_burst.s1_size_reg == free.u_rd.u_burst.s1_size_reg) &&
      (stall.u_rd.u_burst.s1_wrap_reg == free.u_rd.u_burst.s1_wrap_reg) &&
      (stall.u_rd.u_burst.s1_fixed_reg == free.u_rd.u_burst.s1_fixed_reg) &&
      (stall.u_rd.u_burst.s1_hi_reg == free.u_rd.u_burst.s1_hi_reg) &&
      (stall.u_wr.u_burst.s0_valid_reg == free.u_wr.u_burst.s0_valid_reg) &&
      (stall.u_wr.u_burst.s0_fresh_reg == free.u_wr.u_burst.s0_fresh_reg) &&
      (stall.u_wr.u_burst.s0_checked_reg == free.u_wr.u_burst.s0_checked_reg) &&
      (stall.u_wr.u_burst.s0_legal_reg == free.u_wr.u_burst.s0_legal_reg) &&
      (stall.u_wr.u_burst.s0_id_reg == free.u_wr.u_burst.s0_id_reg) &&
      (stall.u_wr.u_burst.s0_addr_reg == free.u_wr.u_burst.s0_addr_reg) &&
      (stall.u_wr.u_burst.s0_len_reg == free.u_wr.u_burst.s0_len_reg) &&
      (stall.u_wr.u_burst.s0_size_reg == free.u_wr.u_burst.s0_size_reg) &&
      (stall.u_wr.u_burst.s0_burst_reg == free.u_wr.u_burst.s0_burst_reg) &&
      (stall.u_wr.u_burst.s0_hi_reg == free.u_wr.u_burst.s0_hi_reg) &&
      (stall.u_wr.u_burst.s1_valid_reg == free.u_wr.u_burst.s1_valid_reg) &&
      (stall.u_wr.u_burst.s1_fresh_reg == free.u_wr.u_burst.s1_fresh_reg) &&
      (stall.u_wr.u_burst.s1_legal_reg == free.u_wr.u_burst.s1_legal_reg) &&
      (stall.u_wr.u_burst.s1_id_reg == free.u_wr.u_burst.s1_id_reg) &&
      (stall.u_wr.u_burst.s1_addr_reg == free.u_wr.u_burst.s1_addr_reg) &&
      (stall.u_wr.u_burst.s1_len_reg == free.u_wr.u_burst.s1_len_reg) &&
      (stall.u_wr.u_burst.s1_size_reg == free.u_wr.u_burst.s1_size_reg) &&
      (stall.u_wr.u_burst.s1_wrap_reg == free.u_wr.u_burst.s1_wrap_reg) &&
      (stall.u_wr.u_burst.s1_fixed_reg == free.u_wr.u_burst.s1_fixed_reg) &&
      (stall.u_wr.u_burst.s1_hi_reg == free.u_wr.u_burst.s1_hi_reg) &&
      (stall.u_wr.wq_wr_ptr_reg == free.u_wr.wq_wr_ptr_reg) &&
      (stall.u_wr.wq_rd_ptr_reg == free.u_wr.wq_rd_ptr_reg) &&
      (stall.u_wr.wq_count_reg == free.u_wr.wq_count_reg) &&
      (stall.u_wr.ws_active_reg == free.u_wr.ws_active_reg) &&
      (stall.u_wr.ws_id_reg == free.u_wr.ws_id_reg) &&
      (stall.u_wr.ws_line_reg == free.u_wr.ws_line_reg) &&
      (stall.u_wr.ws_addr_reg == free.u_wr.ws_addr_reg) &&
      (stall.u_wr.ws_left_reg == free.u_wr.ws_left_reg) &&
      (stall.u_wr.ws_size_reg == free.u_wr.ws_size_reg) &&
      (stall.u_wr.ws_wrap_reg == free.u_wr.ws_wrap_reg) &&
      (stall.u_wr.ws_fixed_reg == free.u_wr.ws_fixed_reg) &&
      (stall.u_wr.ws_decerr_reg == free.u_wr.ws_decerr_reg) &&
      (stall.u_wr.ws_cmask_reg == free.u_wr.ws_cmask_reg) &&
      (stall.u_wr.ws_lmask_reg == free.u_wr.ws_lmask_reg) &&
      (stall.u_wr.ws_cross_reg == free.u_wr.ws_cross_reg) &&
      (stall.u_wr.ws_low_reg == free.u_wr.ws_low_reg) &&
      (stall.u_wr.ws_revisit_reg == free.u_wr.ws_revisit_reg) &&
      (stall.u_wr.ws_head_reg == free.u_wr.ws_head_reg) &&
      (stall.u_wr.ws_last_reg == free.u_wr.ws_last_reg) &&
      (stall.u_wr.ws_line_next_reg == free.u_wr.ws_line_next_reg) &&
      (stall.u_wr.acc_mask_reg == free.u_wr.acc_mask_reg) &&
      (stall.u_wr.hold_mask_reg == free.u_wr.hold_mask_reg) &&
      (stall.u_wr.bq_wr_ptr_reg == free.u_wr.bq_wr_ptr_reg) &&
      (stall.u_wr.bq_rd_ptr_reg == free.u_wr.bq_rd_ptr_reg) &&
      (stall.u_wr.bq_count_reg == free.u_wr.bq_count_reg) &&
      (stall.u_wr.sent_seq_reg == free.u_wr.sent_seq_reg) &&
      (stall.u_wr.adm_seq_reg == free.u_wr.adm_seq_reg) &&
      (stall.u_wr.b_valid_reg == free.u_wr.b_valid_reg) &&
      (stall.u_wr.b_id_reg == free.u_wr.b_id_reg) &&
      (stall.u_wr.b_resp_reg == free.u_wr.b_resp_reg) &&
      (stall.q_write_reg[0] == free.q_write_reg[0]) &&
      (stall.q_write_reg[1] == free.q_write_reg[1]) &&
      (stall.q_addr_reg[0] == free.q_addr_reg[0]) &&
      (stall.q_addr_reg[1] == free.q_addr_reg[1]) &&
      (stall.q_slot_reg[0] == free.q_slot_reg[0]) &&
      (stall.q_slot_reg[1] == free.q_slot_reg[1]) &&
      (stall.q_mask_reg[0] == free.q_mask_reg[0]) &&
      (stall.q_mask_reg[1] == free.q_mask_reg[1]) &&
      (stall.u_fw.base_reg[0] == free.u_fw.base_reg[0]) &&
      (stall.u_fw.base_reg[1] == free.u_fw.base_reg[1]) &&
      (stall.u_fw.base_reg[2] == free.u_fw.base_reg[2]) &&
      (stall.u_fw.base_reg[3] == free.u_fw.base_reg[3]) &&
      (stall.u_fw.limit_reg[0] == free.u_fw.limit_reg[0]) &&
      (stall.u_fw.limit_reg[1] == free.u_fw.limit_reg[1]) &&
      (stall.u_fw.limit_reg[2] == free.u_fw.limit_reg[2]) &&
      (stall.u_fw.limit_reg[3] == free.u_fw.limit_reg[3]) &&
      (stall.u_wr.wq_strb_reg[0] == free.u_wr.wq_strb_reg[0]) &&
      (stall.u_wr.wq_strb_reg[1] == free.u_wr.wq_strb_reg[1]) &&
      (stall.u_wr.wq_strb_reg[2] == free.u_wr.wq_strb_reg[2]) &&
      (stall.u_wr.wq_strb_reg[3] == free.u_wr.wq_strb_reg[3]) &&
      (stall.u_wr.bq_id_reg[0] == free.u_wr.bq_id_reg[0]) &&
      (stall.u_wr.bq_id_reg[1] == free.u_wr.bq_id_reg[1]) &&
      (stall.u_wr.bq_id_reg[2] == free.u_wr.bq_id_reg[2]) &&
      (stall.u_wr.bq_id_reg[3] == free.u_wr.bq_id_reg[3]) &&
      (stall.u_wr.bq_id_reg[4] == free.u_wr.bq_id_reg[4]) &&
      (stall.u_wr.bq_id_reg[5] == free.u_wr.bq_id_reg[5]) &&
      (stall.u_wr.bq_id_reg[6] == free.u_wr.bq_id_reg[6]) &&
      (stall.u_wr.bq_id_reg[7] == free.u_wr.bq_id_reg[7]) &&
      (stall.u_wr.bq_resp_reg[0] == free.u_wr.bq_resp_reg[0]) &&
      (stall.u_wr.bq_resp_reg[1] == free.u_wr.bq_resp_reg[1]) &&
      (stall.u_wr.bq_resp_reg[2] == free.u_wr.bq_resp_reg[2]) &&
      (stall.u_wr.bq_resp_reg[3] == free.u_wr.bq_resp_reg[3]) &&
      (stall.u_wr.bq_resp_reg[4] == free.u_wr.bq_resp_reg[4]) &&
      (stall.u_wr.bq_resp_reg[5] == free.u_wr.bq_resp_reg[5]) &&
      (stall.u_wr.bq_resp_reg[6] == free.u_wr.bq_resp_reg[6]) &&
      (stall.u_wr.bq_resp_reg[7] == free.u_wr.bq_resp_reg[7]) &&
      (stall.u_wr.bq_seq_reg[0] == free.u_wr.bq_seq_reg[0]) &&
      (stall.u_wr.bq_seq_reg[1] == free.u_wr.bq_seq_reg[1]) &&
      (stall.u_wr.bq_seq_reg[2] == free.u_wr.bq_seq_reg[2]) &&
      (stall.u_wr.bq_seq_reg[3] == free.u_wr.bq_seq_reg[3]) &&
      (stall.u_wr.bq_seq_reg[4] == free.u_wr.bq_seq_reg[4]) &&
      (stall.u_wr.bq_seq_reg[5] == free.u_wr.bq_seq_reg[5]) &&
      (stall.u_wr.bq_seq_reg[6] == free.u_wr.bq_seq_reg[6]) &&
      (stall.u_wr.bq_seq_reg[7] == free.u_wr.bq_seq_reg[7]);

  // Both copies start from one power-up state, because they stand for one
  // port. The free pointer and record count join in, because they reach the
  // request queue in the reset cycle.
  always @(*) begin
    if (first_reg)
      assume (front_equal && (stall.u_rd.free_ptr_reg == free.u_rd.free_ptr_reg) &&
              (stall.u_rd.d_count_reg == free.u_rd.d_count_reg));
  end

  // Own buffers of either copy full, now or before
  wire stall_full = stall.u_rd.used[`SL_RTN_SLOT_W] || (stall.u_rd.d_count_reg == 5'd16);
  wire free_full = free.u_rd.used[`SL_RTN_SLOT_W] || (free.u_rd.d_count_reg == 5'd16);
  reg  filled_reg;

  always @(posedge clk) begin
    if (!rst_n) filled_reg <= 1'b0;
    else if (stall_full || free_full) filled_reg <= 1'b1;
  end

  always @(*) begin
    if (rst_n && !filled_reg && !stall_full && !free_full) begin
      a_req_valid : assert (stall_req_valid == free_req_valid);
      if (stall_req_valid) begin
        a_req_write : assert (stall_req_write == free_req_write);
        a_req_addr : assert (stall_req_addr == free_req_addr);
        a_req_slot : assert (stall_req_slot == free_req_slot);
        a_req_mask : assert (stall_req_mask == free_req_mask);
      end
      a_arready : assert (stall_arready == free_arready);
      a_awready : assert (stall_awready == free_awready);
      a_wready : assert (stall_wready == free_wready);
      a_bvalid : assert (stall_bvalid == free_bvalid);
      if (stall_bvalid) a_b : assert ({stall_bid, stall_bresp} == {free_bid, free_bresp});
      a_commit : assert (stall_commit_ack == free_commit_ack);
      a_front : assert (front_equal);
    end
  end

endmodule
