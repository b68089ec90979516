// R order and DECERR of one port: every burst answers in AR order with its own
// ID and length, and with DECERR on every beat exactly when the firewall or the
// range rejects it. The write side of the port stays idle.

`include "sl_defs.vh"
`include "port_env.vh"

module port_rorder (
    `SL_PORT_INPUTS(2),
    input wire s_axi_rready,
    input wire pick
);

  localparam OUT_W = 6;

  wire                      s_axi_arready;
  wire [               1:0] s_axi_rid;
  wire [`SL_AXI_RESP_W-1:0] s_axi_rresp;
  wire                      s_axi_rlast;
  wire                      s_axi_rvalid;
  wire                      m_req_valid;
  wire                      m_req_write;
  wire [`SL_RTN_SLOT_W-1:0] m_req_slot;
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
      .s_axi_awvalid(1'b0),
      .s_axi_awready(),
      .s_axi_wdata  ({`SL_AXI_DATA_W{1'b0}}),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (1'b0),
      .s_axi_wvalid (1'b0),
      .s_axi_wready (),
      .s_axi_bid    (),
      .s_axi_bresp  (),
      .s_axi_bvalid (),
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
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .m_req_valid  (m_req_valid),
      .m_req_ready  (m_req_ready),
      .m_req_write  (m_req_write),
      .m_req_addr   (),
      .m_req_slot   (m_req_slot),
      .m_req_mask   (),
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
      .fw_commit_ack(fw_commit_ack),
      .cnt_rd_bytes (),
      .cnt_wr_bytes (),
      .cnt_worst_lat(),
      .cnt_decerr   (),
      .cnt_lat_clr  (1'b0),
      .ev_decerr    ()
  );

  `SL_PORT_RESET

  // Legal AR bursts and settings, lines come back as OKAY or SLVERR into waiting slots
  reg [`SL_RTN_DEPTH-1:0] awaiting_reg;
  wire ar_take = s_axi_arvalid && s_axi_arready;
  wire req_read = m_req_valid && m_req_ready && !m_req_write;

  always @(*) begin
    `SL_PORT_LEGAL_BURST(ar)
    assume (cfg_map_cfg[`SL_MAP_CFG_ROW_BITS] <= 5'd18);
    // The firewall model knows no spare reserve
    assume (cfg_map_cfg[`SL_MAP_CFG_RESERVE] == 3'd0);
    if (rst_n && s_rtn_valid) begin
      assume (awaiting_reg[s_rtn_slot]);
      assume (s_rtn_resp != `SL_RESP_DECERR);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      awaiting_reg <= {`SL_RTN_DEPTH{1'b0}};
    end else begin
      if (req_read) awaiting_reg[m_req_slot] <= 1'b1;
      if (s_rtn_valid) awaiting_reg[s_rtn_slot] <= 1'b0;
    end
  end

  // Reference verdict of the burst taken in this cycle
  wire                    model_window_ok;
  wire [`SL_AXI_ADDR_W:0] model_hi;
  wire                    model_range_ok;
  reg  [`SL_AXI_ADDR_W:0] sel_hi_reg;

  port_fw_model #(
      .WRITE(0)
  ) u_model (
      .clk         (clk),
      .rst_n       (rst_n),
      .commit      (fw_commit_ack),
      .cfg_fw_base (cfg_fw_base),
      .cfg_fw_limit(cfg_fw_limit),
      .cfg_map_cfg (cfg_map_cfg),
      .addr        (s_axi_araddr),
      .len         (s_axi_arlen),
      .size        (s_axi_arsize),
      .burst       (s_axi_arburst),
      .window_ok   (model_window_ok),
      .hi_addr     (model_hi),
      .range_addr  (sel_hi_reg),
      .range_ok    (model_range_ok)
  );

  // Bursts accepted and not yet answered in full
  wire r_take = s_axi_rvalid && s_axi_rready;
  wire r_end = r_take && s_axi_rlast;
  reg [OUT_W-1:0] outstanding_reg;

  always @(posedge clk) begin
    if (!rst_n) outstanding_reg <= {OUT_W{1'b0}};
    else outstanding_reg <= outstanding_reg + ar_take - r_end;
  end

  // One chosen burst, the bursts in front of it, and its beats so far
  reg sel_valid_reg;
  reg sel_judged_reg;
  reg sel_done_reg;
  reg [1:0] sel_id_reg;
  reg [`SL_AXI_LEN_W-1:0] sel_len_reg;
  reg sel_window_reg;
  reg sel_legal_reg;
  reg [OUT_W-1:0] sel_ahead_reg;
  reg [`SL_AXI_LEN_W-1:0] sel_beats_reg;

  wire sel_now = sel_valid_reg && !sel_done_reg && (sel_ahead_reg == {OUT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_reg  <= 1'b0;
      sel_judged_reg <= 1'b0;
      sel_done_reg   <= 1'b0;
      sel_ahead_reg  <= {OUT_W{1'b0}};
      sel_beats_reg  <= {`SL_AXI_LEN_W{1'b0}};
    end else if (!sel_valid_reg) begin
      if (ar_take && pick) begin
        sel_valid_reg  <= 1'b1;
        sel_id_reg     <= s_axi_arid;
        sel_len_reg    <= s_axi_arlen;
        sel_window_reg <= model_window_ok;
        sel_hi_reg     <= model_hi;
        sel_ahead_reg  <= outstanding_reg - r_end;
      end
    end else begin
      // MAP_CFG as it stands one cycle after the handshake
      if (!sel_judged_reg) begin
        sel_judged_reg <= 1'b1;
        sel_legal_reg  <= sel_window_reg && model_range_ok;
      end
      if (r_end && sel_ahead_reg != {OUT_W{1'b0}}) sel_ahead_reg <= sel_ahead_reg - 1'b1;
      if (sel_now && r_take) begin
        sel_beats_reg <= sel_beats_reg + 1'b1;
        if (s_axi_rlast) sel_done_reg <= 1'b1;
      end
    end
  end

  // The chosen burst's beats carry its ID, its length and its verdict. The
  // checks are joined into one, so the proof engine works on a single property.
  wire beat = sel_now && s_axi_rvalid;
  wire outstanding_bound = outstanding_reg <= 6'd32;
  wire judged_first = !beat || sel_judged_reg;
  wire rid_ok = !beat || (s_axi_rid == sel_id_reg);
  wire rlast_ok = !beat || (s_axi_rlast == (sel_beats_reg == sel_len_reg));
  wire decerr_ok = !beat || ((s_axi_rresp == `SL_RESP_DECERR) == !sel_legal_reg);

  // Induction strengthening. The bursts in flight are, oldest first: those
  // whose last beat waits in the R queue or the beat register, the walker's
  // burst, the burst records, the check stage and the acceptance stage. The
  // chosen burst sits at its count of bursts ahead, with its ID, length and
  // verdict, and the working windows equal our copy.
  wire [2:0] o_count = u_port.u_rd.o_count_reg;
  wire [1:0] o_rd = u_port.u_rd.o_rd_ptr_reg;
  wire p1_held = u_port.u_rd.p1_valid_reg;
  wire rw_held = u_port.u_rd.rw_active_reg;
  wire [4:0] d_count = u_port.u_rd.d_count_reg;
  wire s1_held = u_port.u_rd.u_burst.s1_valid_reg;
  wire s0_held = u_port.u_rd.u_burst.s0_valid_reg;
  wire sel_live = sel_valid_reg && !sel_done_reg;
  wire sel_decerr = !sel_legal_reg;
  wire [`SL_AXI_LEN_W:0] sel_total = {1'b0, sel_len_reg} + 1'b1;
  wire [`SL_AXI_LEN_W:0] sel_taken = sel_now ? {1'b0, sel_beats_reg} : {(`SL_AXI_LEN_W + 1) {1'b0}};

  // Burst ordinal of every queued beat, and the beats of the chosen burst
  reg [OUT_W-1:0] ord;
  reg [OUT_W-1:0] last_marks;
  reg [3:0] sel_queued;
  reg [3:0] open_beats;
  reg beats_ok;
  reg [1:0] entry;
  integer k;

  always @(*) begin
    ord = {OUT_W{1'b0}};
    sel_queued = 4'd0;
    open_beats = 4'd0;
    beats_ok = 1'b1;
    for (k = 0; k < 4; k = k + 1) begin
      entry = o_rd + k[1:0];
      if (k < o_count) begin
        if (sel_live && ord == sel_ahead_reg) begin
          sel_queued = sel_queued + 1'b1;
          if (u_port.u_rd.o_id_reg[entry] != sel_id_reg) beats_ok = 1'b0;
          if ((u_port.u_rd.o_resp_reg[entry] == `SL_RESP_DECERR) != sel_decerr) beats_ok = 1'b0;
        end
        if (u_port.u_rd.o_last_reg[entry]) begin
          ord = ord + 1'b1;
          open_beats = 4'd0;
        end else begin
          open_beats = open_beats + 1'b1;
        end
      end
    end
    if (p1_held) begin
      if (sel_live && ord == sel_ahead_reg) begin
        sel_queued = sel_queued + 1'b1;
        if (u_port.u_rd.p1_id_reg != sel_id_reg) beats_ok = 1'b0;
        if ((u_port.u_rd.p1_resp_reg == `SL_RESP_DECERR) != sel_decerr) beats_ok = 1'b0;
      end
      if (u_port.u_rd.p1_last_reg) begin
        ord = ord + 1'b1;
        open_beats = 4'd0;
      end else begin
        open_beats = open_beats + 1'b1;
      end
    end
    last_marks = ord;
  end

  wire [OUT_W-1:0] end_rw = last_marks + {5'd0, rw_held};
  wire [OUT_W-1:0] end_d = end_rw + {1'b0, d_count};
  wire [OUT_W-1:0] end_s1 = end_d + {5'd0, s1_held};
  wire [OUT_W-1:0] end_s0 = end_s1 + {5'd0, s0_held};
  wire [3:0] sel_d_idx = u_port.u_rd.d_rd_ptr_reg + sel_ahead_reg[3:0] - end_rw[3:0];
  wire [`SL_AXI_LEN_W:0] sel_queued_w = {5'd0, sel_queued};

  wire idle_ok = sel_valid_reg || (!sel_judged_reg && !sel_done_reg && (sel_beats_reg == 0));
  wire count_ok = (outstanding_reg == end_s0) && (o_count <= 3'd4) && (d_count <= 5'd16) &&
      (u_port.u_rd.o_wr_ptr_reg == o_rd + o_count[1:0]) &&
      (u_port.u_rd.d_wr_ptr_reg == u_port.u_rd.d_rd_ptr_reg + d_count[3:0]);
  // Beats after the last end of burst belong to the walker's burst under way
  wire open_ok = (open_beats == 4'd0) || (rw_held && !u_port.u_rd.rw_first_reg);
  wire place_ok = !sel_live || ((sel_ahead_reg < end_s0) &&
      ((sel_ahead_reg == {OUT_W{1'b0}}) ? (sel_beats_reg <= sel_len_reg) : (sel_beats_reg == 0)));
  wire in_queue_ok = !sel_live || !(sel_ahead_reg < last_marks) ||
      (sel_queued_w + sel_taken == sel_total);
  wire in_rw_ok = !sel_live || (sel_ahead_reg != last_marks) || !rw_held ||
      ((u_port.u_rd.rw_id_reg == sel_id_reg) && (u_port.u_rd.rw_decerr_reg == sel_decerr) &&
       (sel_queued_w + sel_taken + {1'b0, u_port.u_rd.rw_left_reg} + 1'b1 == sel_total));
  wire in_d_ok = !sel_live || (sel_ahead_reg < end_rw) || !(sel_ahead_reg < end_d) ||
      ((u_port.u_rd.d_id_reg[sel_d_idx] == sel_id_reg) &&
       (u_port.u_rd.d_len_reg[sel_d_idx] == sel_len_reg) &&
       (u_port.u_rd.d_decerr_reg[sel_d_idx] == sel_decerr) && (sel_queued == 4'd0) && (sel_beats_reg == 0));
  wire in_s1_ok = !sel_live || (sel_ahead_reg != end_d) || !s1_held ||
      ((u_port.u_rd.u_burst.s1_id_reg == sel_id_reg) &&
       (u_port.u_rd.u_burst.s1_len_reg == sel_len_reg) && (sel_queued == 4'd0) && (sel_beats_reg == 0) &&
       (u_port.u_rd.u_burst.s1_fresh_reg || (u_port.u_rd.u_burst.s1_legal_reg == sel_legal_reg)));
  wire in_s0_ok = !sel_live || (sel_ahead_reg != end_s1) || !s0_held ||
      ((u_port.u_rd.u_burst.s0_id_reg == sel_id_reg) &&
       (u_port.u_rd.u_burst.s0_len_reg == sel_len_reg) && (sel_queued == 4'd0) && (sel_beats_reg == 0) &&
       (!u_port.u_rd.u_burst.s0_checked_reg ||
        (u_port.u_rd.u_burst.s0_legal_reg == sel_legal_reg)));

  // Filled slots hold OKAY or SLVERR, and the walker's fill flag is its slot's
  reg slots_ok;
  integer slot;

  always @(*) begin
    slots_ok = u_port.u_rd.rw_filled_reg == u_port.u_rd.filled_reg[u_port.u_rd.rw_slot_reg];
    for (slot = 0; slot < `SL_RTN_DEPTH; slot = slot + 1) begin
      if (u_port.u_rd.filled_reg[slot] && (u_port.u_rd.slot_resp_reg[slot] == `SL_RESP_DECERR))
        slots_ok = 1'b0;
    end
  end

  reg     windows_ok;
  integer w;

  always @(*) begin
    windows_ok = 1'b1;
    for (w = 0; w < `SL_FW_WINDOWS; w = w + 1) begin
      if (u_port.u_fw.base_reg[w] != u_model.base_reg[w*32+:`SL_FW_PAGE_W]) windows_ok = 1'b0;
      if (u_port.u_fw.limit_reg[w] != u_model.limit_reg[w*32+:`SL_FW_PAGE_W]) windows_ok = 1'b0;
      if (u_port.u_fw.re_reg[w] != u_model.base_reg[w*32+`SL_FW_BASE_RE]) windows_ok = 1'b0;
    end
  end

  wire strengthen = idle_ok && open_ok && count_ok && place_ok && beats_ok && in_queue_ok && in_rw_ok && in_d_ok &&
      in_s1_ok && in_s0_ok && slots_ok && windows_ok;

  always @(*) begin
    if (rst_n)
      a_r_order :
      assert (outstanding_bound && judged_first && rid_ok && rlast_ok && decerr_ok && strengthen);
  end

endmodule
