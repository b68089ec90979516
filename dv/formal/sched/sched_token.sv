// Requests through the scheduler: no read or write is lost or duplicated

`include "sl_defs.vh"

module sched_token (
    `include "sched_ports.svh"
);

  `include "sched_env.svh"
  `include "sched_inv.svh"

  // Reads: one symbolic host port and slot, at most one read of it in flight,
  // as the return buffer of the port guarantees
  wire [`SL_PORT_W-1:0] sel_port = held_a[`SL_PORT_W-1:0];
  wire [`SL_RTN_SLOT_W-1:0] sel_slot = held_a[8+:`SL_RTN_SLOT_W];
  reg [1:0] rd_out_reg;

  wire ins_sel_read = ins_read && (ins_port == sel_port) && (ins_slot == sel_slot);
  wire rtn_sel = m_rtn_valid && (m_rtn_port == sel_port) && (m_rtn_slot == sel_slot);

  always @(*) begin
    assume (sel_port < `SL_REQ_SCRUB);
    if (ins_sel_read) assume (rd_out_reg == 2'd0);
  end

  always @(posedge clk) begin
    if (!rst_n) rd_out_reg <= 2'd0;
    else rd_out_reg <= rd_out_reg + ins_sel_read - (rtn_sel && m_rtn_ready);
  end

  // Writes: one symbolic write to a symbolic line, followed to the WR of the
  // entry that holds it
  wire [2:0] sel_line = held_b[2:0];
  reg w_valid_reg;
  reg w_done_reg;
  reg [`SL_WQ_IDX_W-1:0] w_idx_reg;
  reg [`SL_MASK_W-1:0] w_mask_reg;


  wire ins_sel_write = ins_wr && ({ins_bank[0], ins_row[0], ins_col[0]} == sel_line);
  wire wr_cmd = m_col_valid && (m_col_cmd == `SL_CMD_WR);
  wire [`SL_WQ_IDX_W-1:0] wr_idx = m_col_tag[`SL_WQ_IDX_W-1:0];
  wire w_live = w_valid_reg && !w_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg <= 1'b0;
      w_done_reg  <= 1'b0;
    end else if (!w_valid_reg) begin
      // A write that coalesces in the cycle its entry issues the WR still goes
      // out with it, because the WR data is read from the buffer WL - 2 cycles
      // later
      if (ins_sel_write && pick_a) begin
        w_valid_reg <= 1'b1;
        w_done_reg  <= wr_cmd && (wr_idx == u_sched.wq_ins_widx);
        w_idx_reg   <= u_sched.wq_ins_widx;
        w_mask_reg  <= ins_mask;
      end
    end else if (wr_cmd && wr_idx == w_idx_reg) begin
      w_done_reg <= 1'b1;
    end
  end

  wire [`SL_BANK_W-1:0] w_bank = u_sched.u_wq.bank_reg[w_idx_reg*`SL_BANK_W+:`SL_BANK_W];
  wire [`SL_ROW_W-1:0] w_row = u_sched.u_wq.row_reg[w_idx_reg*`SL_ROW_W+:`SL_ROW_W];
  wire [`SL_COL_W-1:0] w_col = u_sched.u_wq.col_reg[w_idx_reg*`SL_COL_W+:`SL_COL_W];
  wire [`SL_MASK_W-1:0] w_mask = u_sched.u_wq.mask_reg[w_idx_reg*`SL_MASK_W+:`SL_MASK_W];

  // The followed read is in exactly one place: its read entry, the head or
  // the skid of the return stage
  wire [RN-1:0] rd_sel_entry;

  generate
    for (gi = 0; gi < RN; gi = gi + 1) begin : g_sel
      assign rd_sel_entry[gi] = rq_valid[gi] &&
          u_sched.u_rq.port_reg[gi*`SL_PORT_W+:`SL_PORT_W] == sel_port &&
          u_sched.u_rq.slot_reg[gi*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W] == sel_slot;
    end
  endgenerate

  localparam RTN_ITEM_W = `SL_PORT_W + `SL_RTN_SLOT_W + `SL_LINE_W + `SL_AXI_RESP_W;
  wire [RTN_ITEM_W-1:0] rtn_head = u_sched.u_rtn.head_reg;
  wire [RTN_ITEM_W-1:0] rtn_skid = u_sched.u_rtn.skid_reg;
  wire rtn_head_sel = rtn_count != 2'd0 &&
      rtn_head[RTN_ITEM_W-1-:`SL_PORT_W+`SL_RTN_SLOT_W] == {sel_port, sel_slot};
  wire rtn_skid_sel = rtn_count == 2'd2 &&
      rtn_skid[RTN_ITEM_W-1-:`SL_PORT_W+`SL_RTN_SLOT_W] == {sel_port, sel_slot};

  always @(*) begin
    if (rst_n) begin
      a_rd_where : assert (rd_out_reg == ones(rd_sel_entry) + rtn_head_sel + rtn_skid_sel);
      a_rd_one : assert (rd_out_reg <= 2'd1);
      if (w_done_reg) a_w_first : assert (w_valid_reg);
    end
  end

  always @(*) begin
    if (rst_n) begin
      // A return only for a read in flight, and every read returned before idle
      if (rtn_sel) a_rtn_expected : assert (rd_out_reg == 2'd1);
      if (idle) a_read_kept : assert (rd_out_reg == 2'd0);

      // The chosen write stays in a pending entry of its line until its WR
      if (w_live) begin
        a_w_entry :
        assert (u_sched.u_wq.valid_reg[w_idx_reg] && u_sched.u_wq.pending_reg[w_idx_reg]);
        a_w_line : assert ({w_bank[0], w_row[0], w_col[0]} == sel_line);
        a_w_mask : assert ((w_mask & w_mask_reg) == w_mask_reg);
        a_write_kept : assert (!idle);
      end

      // Every WR belongs to a pending entry
      if (wr_cmd)
        a_wr_pending : assert (u_sched.u_wq.valid_reg[wr_idx] && u_sched.u_wq.pending_reg[wr_idx]);
    end
  end

endmodule
