// Same-line order in the scheduler: a read that arrives while a write to its
// line is queued is forwarded from that write or a younger one, or its RD
// issues after the write's WR

`include "sl_defs.vh"

module sched_order (
    `include "sched_ports.svh"
);

  `include "sched_env.svh"
  `include "sched_inv.svh"

  // Symbolic line, one write to it and one later read of it
  wire [             2:0] sel_line = held_b[2:0];

  wire                    ins_on_line = ({ins_bank[0], ins_row[0], ins_col[0]} == sel_line);
  wire                    wr_cmd = m_col_valid && (m_col_cmd == `SL_CMD_WR);
  wire                    rd_host = rd_cmd && !m_col_tag[`SL_TAG_RMW];

  reg                     w_valid_reg;
  reg                     w_done_reg;
  reg  [`SL_WQ_IDX_W-1:0] w_idx_reg;
  reg  [          WN-1:0] after_w_reg;
  reg                     r_valid_reg;
  reg                     r_free_reg;
  reg  [`SL_RQ_IDX_W-1:0] r_idx_reg;
  reg                     r_fwd_reg;
  reg  [`SL_WQ_IDX_W-1:0] r_src_reg;

  wire                    w_live = w_valid_reg && !w_done_reg;
  wire                    r_live = r_valid_reg && !r_free_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg <= 1'b0;
      w_done_reg  <= 1'b0;
      after_w_reg <= {WN{1'b0}};
      r_valid_reg <= 1'b0;
      r_free_reg  <= 1'b0;
    end else begin
      if (!w_valid_reg) begin
        if (ins_wr && ins_on_line && pick_a) begin
          w_valid_reg <= 1'b1;
          w_done_reg  <= wr_cmd && (m_col_tag[`SL_WQ_IDX_W-1:0] == u_sched.wq_ins_widx);
          w_idx_reg   <= u_sched.wq_ins_widx;
          after_w_reg <= {{(WN - 1) {1'b0}}, 1'b1} << u_sched.wq_ins_widx;
        end
      end else begin
        if (wr_cmd && m_col_tag[`SL_WQ_IDX_W-1:0] == w_idx_reg) w_done_reg <= 1'b1;
        after_w_reg <= after_w_reg | (u_sched.u_wq.free_hot & {WN{u_sched.u_wq.alloc_any}});
      end

      if (!r_valid_reg) begin
        if (ins_read && ins_on_line && pick_b && w_live) begin
          r_valid_reg <= 1'b1;
          r_idx_reg   <= u_sched.rq_free_idx;
          r_fwd_reg   <= u_sched.wq_ins_fwd;
          r_src_reg   <= u_sched.wq_ins_src;
        end
      end else if (u_sched.u_rq.free_vec[r_idx_reg]) begin
        r_free_reg <= 1'b1;
      end
    end
  end

  wire [`SL_BANK_W-1:0] src_bank = u_sched.u_wq.bank_reg[r_src_reg*`SL_BANK_W+:`SL_BANK_W];
  wire [ `SL_ROW_W-1:0] src_row = u_sched.u_wq.row_reg[r_src_reg*`SL_ROW_W+:`SL_ROW_W];
  wire [ `SL_COL_W-1:0] src_col = u_sched.u_wq.col_reg[r_src_reg*`SL_COL_W+:`SL_COL_W];

  // The followed write and read against their queue entries
  always @(*) begin
    if (rst_n) begin
      if (w_valid_reg) a_w_after : assert (after_w_reg[w_idx_reg]);
      if (w_done_reg || r_valid_reg) a_w_first : assert (w_valid_reg);
      if (r_free_reg) a_r_first : assert (r_valid_reg);
      if (w_live) begin
        a_w_entry : assert (wq_live[w_idx_reg] && wq_pending[w_idx_reg]);
        a_w_line : assert (wq_line[w_idx_reg] == sel_line);
      end
      if (r_live) begin
        a_r_entry : assert (rq_valid[r_idx_reg] && rq_line[r_idx_reg] == sel_line);
        a_r_fwd_done : assert (r_fwd_reg || w_done_reg);
        if (r_fwd_reg) begin
          a_r_fwd_state :
          assert ((rq_state[r_idx_reg] == RQ_FWD || rq_state[r_idx_reg] == RQ_FWD_GO) &&
                  rq_src[r_idx_reg] == r_src_reg);
        end
      end
    end
  end

  generate
    for (gi = 0; gi < WN; gi = gi + 1) begin : g_after
      always @(*) begin
        if (rst_n && w_live && wq_live[gi] && gi != w_idx_reg && wq_line[gi] == sel_line &&
            wq_age[gi*WN+w_idx_reg])
          a_after_w : assert (after_w_reg[gi]);
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n && r_live) begin
      // Not forwarded: the RD waits for the WR
      if (!r_fwd_reg && rd_host && m_col_tag[`SL_RQ_IDX_W-1:0] == r_idx_reg)
        a_rd_after_wr : assert (w_done_reg);
      // Forwarded: from the write or a younger entry of the same line
      if (r_fwd_reg) begin
        a_fwd_newer : assert (after_w_reg[r_src_reg]);
        a_fwd_line : assert ({src_bank[0], src_row[0], src_col[0]} == sel_line);
        a_fwd_no_rd : assert (!(rd_host && m_col_tag[`SL_RQ_IDX_W-1:0] == r_idx_reg));
      end
    end
  end

endmodule
