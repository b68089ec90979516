// Return buffer slots of one port: a read line request only takes a free slot.
// The write side of the port stays idle.

`include "sl_defs.vh"
`include "port_env.vh"

module port_rbuf (
    `SL_PORT_INPUTS(1),
    input wire s_axi_rready
);

  localparam FREE = 2'd0;
  localparam AWAIT = 2'd1;
  localparam LANDED = 2'd2;

  wire                      m_req_valid;
  wire                      m_req_write;
  wire [`SL_RTN_SLOT_W-1:0] m_req_slot;

  sl_port #(
      .ID_W(1)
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
      .s_axi_arready(),
      .s_axi_rid    (),
      .s_axi_rdata  (),
      .s_axi_rresp  (),
      .s_axi_rlast  (),
      .s_axi_rvalid (),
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
      .fw_commit_ack(),
      .cnt_rd_bytes (),
      .cnt_wr_bytes (),
      .cnt_worst_lat(),
      .cnt_decerr   (),
      .cnt_lat_clr  (1'b0),
      .ev_decerr    ()
  );

  `SL_PORT_RESET

  // Symbolic slot, chosen once
  reg [`SL_RTN_SLOT_W-1:0] sel_slot;

  always @(posedge clk) sel_slot <= sel_slot;

  // Slots waiting for their line, and the state of the chosen one
  reg  [ `SL_RTN_DEPTH-1:0] awaiting_reg;
  reg  [               1:0] sel_state_reg;

  wire                      req_read = m_req_valid && m_req_ready && !m_req_write;
  wire                      rbuf_read = u_port.u_rd.ram_rd0 || u_port.u_rd.ram_rd1;
  wire [`SL_RTN_SLOT_W-1:0] rbuf_slot = u_port.u_rd.rw_slot_reg;
  wire                      slot_freed = u_port.u_rd.free_now;
  wire [`SL_RTN_SLOT_W-1:0] freed_slot = u_port.u_rd.free_ptr_reg[`SL_RTN_SLOT_W-1:0];

  // Legal AR bursts, and lines come back only into slots that wait for one
  always @(*) begin
    `SL_PORT_LEGAL_BURST(ar)
    if (rst_n && s_rtn_valid) assume (awaiting_reg[s_rtn_slot]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      awaiting_reg  <= {`SL_RTN_DEPTH{1'b0}};
      sel_state_reg <= FREE;
    end else begin
      if (req_read) awaiting_reg[m_req_slot] <= 1'b1;
      if (s_rtn_valid) awaiting_reg[s_rtn_slot] <= 1'b0;
      if (req_read && m_req_slot == sel_slot) sel_state_reg <= AWAIT;
      else if (s_rtn_valid && s_rtn_slot == sel_slot) sel_state_reg <= LANDED;
      else if (slot_freed && freed_slot == sel_slot) sel_state_reg <= FREE;
    end
  end

  // A read request takes only a free slot, a slot is read and freed only once
  // filled, and the buffer never holds more lines than it has. The checks are
  // joined into one, so the proof engine works on a single property.
  wire alloc_free = !(req_read && m_req_slot == sel_slot) || (sel_state_reg == FREE);
  wire read_landed = !(rbuf_read && rbuf_slot == sel_slot) || (sel_state_reg == LANDED);
  wire free_landed = !(slot_freed && freed_slot == sel_slot) || (sel_state_reg == LANDED);
  wire used_bound = u_port.u_rd.used <= `SL_RTN_DEPTH;

  // Induction strengthening. Slots are taken at the allocation pointer, read
  // by the walker and handed back through the pending frees at the free
  // pointer. A WRAP burst gives all its slots back at its last beat, so the
  // lines it has walked are worked out from its current beat, its beats left
  // and its container.
  wire [`SL_RTN_SLOT_W:0] used = u_port.u_rd.used;
  wire [`SL_RTN_SLOT_W:0] pend = u_port.u_rd.pend_free_reg;
  wire [`SL_RTN_SLOT_W:0] drained = u_port.u_rd.free_ptr_reg + pend;
  wire [`SL_RTN_SLOT_W-1:0] sel_off = sel_slot - u_port.u_rd.free_ptr_reg[`SL_RTN_SLOT_W-1:0];
  wire sel_in_window = {1'b0, sel_off} < used;
  wire sel_pending = {1'b0, sel_off} < pend;
  wire sel_filled = u_port.u_rd.filled_reg[sel_slot];
  wire walk = u_port.u_rd.rw_active_reg && !u_port.u_rd.rw_decerr_reg;
  wire walk_wrap = walk && u_port.u_rd.rw_wrap_reg;
  wire [2:0] walk_off = u_port.u_rd.rw_off_reg;
  wire [2:0] walk_lmask = u_port.u_rd.rw_lmask_reg;
  wire [`SL_RTN_SLOT_W-1:0] base_off = sel_slot - u_port.u_rd.rw_base_reg;

  // Position of the WRAP walker in its container
  wire [11:0] cont_mask = {3'd0, u_port.u_rd.rw_cmask_reg};
  wire [11:0] size_mask = ~(12'hfff << u_port.u_rd.rw_size_reg);
  wire [11:0] cur = u_port.u_rd.rw_addr_reg & cont_mask;
  wire [11:0] total = (cont_mask + 1'b1) >> u_port.u_rd.rw_size_reg;
  wire [11:0] remaining = {4'd0, u_port.u_rd.rw_left_reg} + 1'b1;
  wire [11:0] done = total - remaining;
  wire [11:0] start = (cur - (done << u_port.u_rd.rw_size_reg)) & cont_mask;
  wire back = (cur < start) && (cur[8:6] == start[8:6]);
  wire [2:0] cur_off = (cur[8:6] - start[8:6]) & walk_lmask;
  wire wrap_ok = !(walk && u_port.u_rd.rw_wrap_reg && u_port.u_rd.rw_fixed_reg) &&
      (!walk_wrap ||
      ((((cont_mask + 1'b1) & cont_mask) == 12'd0) && ((cont_mask & size_mask) == size_mask) &&
       (u_port.u_rd.rw_size_reg <= 3'd5) && ((u_port.u_rd.rw_addr_reg & size_mask) == 12'd0) &&
       (walk_lmask == cont_mask[8:6]) && (remaining <= total) && (total >= 12'd2) &&
       (total <= 12'd16) && (walk_off == cur_off)));

  // Queued WRAP bursts are whole containers of 2 to 16 beats
  reg records_ok;
  reg [3:0] rec;
  reg [11:0] rec_mask;
  reg [11:0] rec_size_mask;
  integer r;

  always @(*) begin
    records_ok = 1'b1;
    for (r = 0; r < 16; r = r + 1) begin
      rec = u_port.u_rd.d_rd_ptr_reg + r[3:0];
      rec_mask = {3'd0, u_port.u_rd.d_cmask_reg[rec]};
      rec_size_mask = ~(12'hfff << u_port.u_rd.d_size_reg[rec]);
      if ((r < u_port.u_rd.d_count_reg) && u_port.u_rd.d_wrap_reg[rec] &&
          !u_port.u_rd.d_decerr_reg[rec]) begin
        if (u_port.u_rd.d_fixed_reg[rec]) records_ok = 1'b0;
        if ((u_port.u_rd.d_len_reg[rec] != 8'd1) && (u_port.u_rd.d_len_reg[rec] != 8'd3) &&
            (u_port.u_rd.d_len_reg[rec] != 8'd7) && (u_port.u_rd.d_len_reg[rec] != 8'd15))
          records_ok = 1'b0;
        if (((rec_mask + 1'b1) & rec_mask) != 12'd0) records_ok = 1'b0;
        if ((rec_mask & rec_size_mask) != rec_size_mask) records_ok = 1'b0;
        if (u_port.u_rd.d_size_reg[rec] > 3'd5) records_ok = 1'b0;
        if ((u_port.u_rd.d_addr_reg[rec] & rec_size_mask) != 12'd0) records_ok = 1'b0;
        if (u_port.u_rd.d_lmask_reg[rec] != rec_mask[8:6]) records_ok = 1'b0;
        if (({4'd0, u_port.u_rd.d_len_reg[rec]} + 1'b1) !=
            ((rec_mask + 1'b1) >> u_port.u_rd.d_size_reg[rec]))
          records_ok = 1'b0;
      end
    end
  end

  // Bursts in the two check stages keep to the AR rules
  wire [7:0] s0_len = u_port.u_rd.u_burst.s0_len_reg;
  wire [2:0] s0_size = u_port.u_rd.u_burst.s0_size_reg;
  wire [7:0] s1_len = u_port.u_rd.u_burst.s1_len_reg;
  wire [2:0] s1_size = u_port.u_rd.u_burst.s1_size_reg;
  wire stages_ok =
      (!u_port.u_rd.u_burst.s0_valid_reg ||
       ((u_port.u_rd.u_burst.s0_burst_reg != 2'd3) && (s0_size <= 3'd5) &&
        ((u_port.u_rd.u_burst.s0_burst_reg != `SL_BURST_WRAP) ||
         (((s0_len == 8'd1) || (s0_len == 8'd3) || (s0_len == 8'd7) || (s0_len == 8'd15)) &&
          ((u_port.u_rd.u_burst.s0_addr_reg & ~({`SL_AXI_ADDR_W{1'b1}} << s0_size)) == 0))))) &&
      (!u_port.u_rd.u_burst.s1_valid_reg ||
       ((s1_size <= 3'd5) && !(u_port.u_rd.u_burst.s1_wrap_reg && u_port.u_rd.u_burst.s1_fixed_reg) &&
        (!u_port.u_rd.u_burst.s1_wrap_reg ||
        (((s1_len == 8'd1) || (s1_len == 8'd3) || (s1_len == 8'd7) || (s1_len == 8'd15)) &&
         ((u_port.u_rd.u_burst.s1_addr_reg & ~({`SL_AXI_ADDR_W{1'b1}} << s1_size)) == 0)))));

  // Only allocated slots wait for or hold a line, pending frees hold read
  // lines, and so do the lines a WRAP walker has left behind
  reg slots_ok;
  reg [`SL_RTN_SLOT_W-1:0] slot_off;
  reg [`SL_RTN_SLOT_W-1:0] slot_base_off;
  integer x;

  always @(*) begin
    slots_ok = 1'b1;
    for (x = 0; x < `SL_RTN_DEPTH; x = x + 1) begin
      slot_off = x[`SL_RTN_SLOT_W-1:0] - u_port.u_rd.free_ptr_reg[`SL_RTN_SLOT_W-1:0];
      slot_base_off = x[`SL_RTN_SLOT_W-1:0] - u_port.u_rd.rw_base_reg;
      if ((u_port.u_rd.filled_reg[x] || awaiting_reg[x]) && !({1'b0, slot_off} < used))
        slots_ok = 1'b0;
      if (u_port.u_rd.filled_reg[x] && awaiting_reg[x]) slots_ok = 1'b0;
      if (({1'b0, slot_off} < pend) && !u_port.u_rd.filled_reg[x]) slots_ok = 1'b0;
      if (walk_wrap && (slot_base_off <= {1'b0, walk_lmask}) &&
          ((slot_base_off < {1'b0, walk_off}) || (back && (slot_base_off != 0))) &&
          !u_port.u_rd.filled_reg[x])
        slots_ok = 1'b0;
    end
  end

  // The chosen slot in the request queue
  wire [1:0] q_count = u_port.q_count_reg;
  wire q_head = u_port.q_rd_ptr_reg;
  wire q_in0 = (q_count != 2'd0) && !u_port.q_write_reg[q_head] &&
      (u_port.q_slot_reg[q_head] == sel_slot);
  wire q_in1 = (q_count == 2'd2) && !u_port.q_write_reg[!q_head] &&
      (u_port.q_slot_reg[!q_head] == sel_slot);
  wire sel_queued = q_in0 || q_in1;

  // Read requests in the queue hold allocated slots
  wire [`SL_RTN_SLOT_W-1:0] q_off0 = u_port.q_slot_reg[q_head] - u_port.u_rd.free_ptr_reg[`SL_RTN_SLOT_W-1:0];
  wire [`SL_RTN_SLOT_W-1:0] q_off1 = u_port.q_slot_reg[!q_head] - u_port.u_rd.free_ptr_reg[`SL_RTN_SLOT_W-1:0];
  wire [`SL_RTN_SLOT_W-1:0] q_slot0 = u_port.q_slot_reg[q_head];
  wire [`SL_RTN_SLOT_W-1:0] q_slot1 = u_port.q_slot_reg[!q_head];
  // The youngest read in the queue holds the last slot taken, the one ahead
  // of it the slot before
  wire [`SL_RTN_SLOT_W-1:0] last_slot = u_port.u_rd.alloc_ptr_reg[`SL_RTN_SLOT_W-1:0] - 1'b1;
  wire head_read = (q_count != 2'd0) && !u_port.q_write_reg[q_head];
  wire tail_read = (q_count == 2'd2) && !u_port.q_write_reg[!q_head];
  wire queue_ok = (!head_read || (({1'b0, q_off0} < used) && !u_port.u_rd.filled_reg[q_slot0] &&
                                  !awaiting_reg[q_slot0] &&
                                  (q_slot0 == (tail_read ? last_slot - 1'b1 : last_slot)))) &&
      (!tail_read || (({1'b0, q_off1} < used) && !u_port.u_rd.filled_reg[q_slot1] &&
                      !awaiting_reg[q_slot1] && (q_slot1 == last_slot)));

  wire ptr_ok = (pend <= used) && (q_count <= 2'd2) && (u_port.u_rd.d_count_reg <= 5'd16) &&
      (u_port.u_rd.d_wr_ptr_reg == u_port.u_rd.d_rd_ptr_reg + u_port.u_rd.d_count_reg[3:0]) &&
      ((q_head ^ q_count[0]) == u_port.q_wr_ptr_reg) && records_ok && stages_ok && slots_ok && queue_ok &&
      (u_port.u_rd.rw_filled_reg == u_port.u_rd.filled_reg[u_port.u_rd.rw_slot_reg]) &&
      (walk || (drained[`SL_RTN_SLOT_W-1:0] == u_port.u_rd.drain_ptr_reg)) &&
      (!walk || u_port.u_rd.rw_wrap_reg ||
       (drained[`SL_RTN_SLOT_W-1:0] == u_port.u_rd.rw_slot_reg)) &&
      (!walk_wrap || ((drained[`SL_RTN_SLOT_W-1:0] == u_port.u_rd.rw_base_reg) &&
                      (u_port.u_rd.rw_slot_reg == u_port.u_rd.rw_base_reg + {1'b0, walk_off})));
  wire state_ok = ((sel_state_reg == FREE) && !sel_filled && !awaiting_reg[sel_slot] &&
                   (sel_in_window == sel_queued)) ||
      ((sel_state_reg == AWAIT) && sel_in_window && !sel_filled && awaiting_reg[sel_slot] &&
       !sel_queued) ||
      ((sel_state_reg == LANDED) && sel_in_window && sel_filled && !awaiting_reg[sel_slot] &&
       !sel_queued);
  wire drained_ok = !sel_pending || sel_filled;
  wire visited_ok = !walk_wrap || (base_off > {1'b0, walk_lmask}) ||
      !((base_off < {1'b0, walk_off}) || (back && (base_off != 0))) || sel_filled;

  always @(*) begin
    if (rst_n)
      a_slots :
      assert (alloc_free && read_landed && free_landed && used_bound && ptr_ok &&
                                 state_ok && drained_ok && visited_ok && wrap_ok);
  end

endmodule
