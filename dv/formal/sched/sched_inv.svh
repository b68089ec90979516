// Invariants of the scheduler under the proof environment, asserted beside each property

  localparam [1:0] RQ_FWD = 2'd0;
  localparam [1:0] RQ_FWD_GO = 2'd1;
  localparam [1:0] RQ_WAIT = 2'd2;
  localparam [1:0] RQ_ISSUED = 2'd3;
  localparam IW = `SL_RQ_IDX_W;
  localparam COL_F = `SL_BANK_W + `SL_ROW_W + `SL_COL_W + IW + 1;

  function automatic integer ones;
    input [31:0] vec;
    integer n;
    begin
      ones = 0;
      for (n = 0; n < 32; n = n + 1) ones = ones + vec[n];
    end
  endfunction

  // Entry state
  wire [RN-1:0] rq_valid = u_sched.u_rq.valid_reg;
  wire [WN-1:0] wq_valid = u_sched.u_wq.valid_reg;
  wire [WN-1:0] wq_pending = u_sched.u_wq.pending_reg;
  wire [WN-1:0] wq_release = u_sched.u_wq.release_reg;
  wire [WN-1:0] wq_tail = u_sched.u_wq.tail_reg;
  wire [WN-1:0] wq_live = wq_valid & ~wq_release;
  wire [WN-1:0] wq_busy = wq_valid & u_sched.u_wq.rmw_busy_reg;

  wire [2:0] rq_line[0:RN-1];
  wire [1:0] rq_state[0:RN-1];
  wire [`SL_WQ_IDX_W-1:0] rq_src[0:RN-1];
  wire [2:0] wq_line[0:WN-1];
  wire [`SL_WQ_IDX_W-1:0] wq_pred[0:WN-1];
  wire [RN-1:0] rq_issued;
  wire [RN*RN-1:0] rq_age;
  wire [RN-1:0] rq_retry_wait;

  genvar gi;
  genvar gj;
  genvar gk;
  generate
    for (gi = 0; gi < RN; gi = gi + 1) begin : g_rq_view
      assign rq_line[gi] = {
        u_sched.u_rq.bank_reg[gi*`SL_BANK_W],
        u_sched.u_rq.row_reg[gi*`SL_ROW_W],
        u_sched.u_rq.col_reg[gi*`SL_COL_W]
      };
      assign rq_state[gi] = u_sched.u_rq.state_reg[gi*2+:2];
      assign rq_src[gi] = u_sched.u_rq.src_reg[gi*`SL_WQ_IDX_W+:`SL_WQ_IDX_W];
      assign rq_issued[gi] = rq_valid[gi] && rq_state[gi] == RQ_ISSUED;
      assign rq_retry_wait[gi] = rq_valid[gi] && rq_state[gi] == RQ_WAIT &&
          u_sched.u_rq.retried_reg[gi];
    end
    // Age order of the read queue: bit j of row i is set when j is older than i
    for (gi = 0; gi < RN; gi = gi + 1) begin : g_rq_age_row
      for (gj = 0; gj < RN; gj = gj + 1) begin : g_rq_age
        if (gi == gj) begin : g_self
          assign rq_age[gi*RN+gj] = 1'b0;
        end else if (gi < gj) begin : g_low
          assign rq_age[gi*RN+gj] = u_sched.u_rq.pair_older_reg[gi*(2*RN-gi-1)/2+gj-gi-1];
        end else begin : g_high
          assign rq_age[gi*RN+gj] = !u_sched.u_rq.pair_older_reg[gj*(2*RN-gj-1)/2+gi-gj-1];
        end
      end
    end
    for (gi = 0; gi < WN; gi = gi + 1) begin : g_wq_view
      assign wq_line[gi] = {
        u_sched.u_wq.bank_reg[gi*`SL_BANK_W],
        u_sched.u_wq.row_reg[gi*`SL_ROW_W],
        u_sched.u_wq.col_reg[gi*`SL_COL_W]
      };
      assign wq_pred[gi] = u_sched.u_wq.pred_reg[gi*`SL_WQ_IDX_W+:`SL_WQ_IDX_W];
    end
  endgenerate

  // Age order of the write queue: bit j of row i is set when j is older than i
  wire [WN*WN-1:0] wq_age = u_sched.u_wq.older_reg;

  // Previous column command of the bus
  reg last_col_valid_reg;
  reg [`SL_TAG_W-1:0] last_col_tag_reg;
  reg dec_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_col_valid_reg <= 1'b0;
      last_col_tag_reg   <= {`SL_TAG_W{1'b0}};
      dec_prev_reg       <= 1'b0;
    end else begin
      last_col_valid_reg <= m_col_valid;
      last_col_tag_reg   <= m_col_tag;
      dec_prev_reg       <= s_dec_valid;
    end
  end

  // The decoder gets the lines of RDs that the column pick spaces out, at a
  // fixed latency, so two decodes never come in consecutive cycles
  always @(*) begin
    if (dec_prev_reg) assume (!dec_go);
  end

  // Registered picks
  wire [RN-1:0] rq_col_win = u_sched.u_pick.u_rq_col.win_group_reg;
  wire [WN-1:0] wq_col_win = u_sched.u_pick.u_wq_col.win_group_reg;
  wire [RN*COL_F-1:0] rq_col_field = u_sched.u_pick.u_rq_col.win_field_reg;
  wire [WN*COL_F-1:0] wq_col_field = u_sched.u_pick.u_wq_col.win_field_reg;
  wire col_write = u_sched.u_pick.col_write_reg;

  // Write timing queue
  localparam WB_DEPTH = 8;
  wire [7:0] wl = u_sched.cfg_wl;
  wire [3:0] wb_fill = u_sched.u_wbuf.fill_reg;
  wire [2:0] wb_head = u_sched.u_wbuf.head_reg;
  wire [7:0] wb_cycle = u_sched.u_wbuf.cycle_reg;
  wire [WN-1:0] wq_in_wbuf = wq_valid & ~wq_pending & ~u_sched.u_wq.data_done_reg;

  // Return stage
  wire [1:0] rtn_count = u_sched.u_rtn.count_reg;

  always @(*) begin
    if (rst_n) begin
      // Counts and credits
      a_rq_count : assert (u_sched.u_rq.count_reg == ones(rq_valid));
      a_wq_count : assert (u_sched.u_wq.count_reg == ones(wq_valid));
      a_rq_credit : assert (rq_used_reg == ones(rq_valid) + ones(u_sched.rq_free_valid_reg));
      a_wq_credit :
      assert (wq_used_reg + u_sched.wq_alloc_reg == ones(wq_valid) + u_sched.wq_free_valid);
      a_retry_count : assert (u_sched.retry_count_reg == ones(rq_retry_wait));
      a_retry_wait : assert (u_sched.retry_wait_reg == (u_sched.retry_count_reg != 0));

      // Scrub write-back lines stay on the lines of the environment
      if (u_sched.wb_valid_reg) begin
        a_wb_line :
        assert (u_sched.wb_line_reg == (u_sched.wb_line_reg & ((1 << (`SL_ROW_W + `SL_COL_W)) | (1 << `SL_COL_W) | 1)));
      end

      // Decode queue: one RD or merge read per issued entry
      a_dq_count : assert (dq_count_reg == ones(rq_issued) + ones(wq_busy));
      a_dq_ptr : assert (dq_wr_reg == dq_rd_reg + dq_count_reg[DQ_IDX_W-1:0]);

      // Forward launch
      a_fwd_valid : assert (u_sched.u_wbuf.fwd_valid_reg == u_sched.fwd_go_reg);
      a_fwd_pick : assert (ones(u_sched.u_rq.fwd_pick_reg) <= 1);
      if (u_sched.fwd_go_reg) begin
        a_fwd_go_entry :
        assert (rq_valid[u_sched.fwd_go_idx_reg] &&
                rq_state[u_sched.fwd_go_idx_reg] == RQ_FWD_GO);
        a_fwd_go_rtn : assert (rtn_count == 2'd0);
      end

      // Return stage
      a_rtn_count : assert (rtn_count != 2'd3);
      a_rtn_overflow : assert (!u_sched.rtn_overflow);
      if (rtn_count == 2'd2) a_rtn_full : assert (dec_prev_reg || rtn_held_reg);
      if (rtn_held_reg) a_rtn_held : assert (rtn_count != 2'd0);

      // Write timing queue
      a_wb_fill : assert (wb_fill == ones(wq_in_wbuf));
      a_wb_room : assert (wb_fill <= WB_DEPTH);
      a_wb_tail : assert (u_sched.u_wbuf.tail_reg == wb_head + wb_fill[2:0]);

      // Registered column picks
      a_col_one : assert (ones({wq_col_win, rq_col_win}) <= 1);
      if (col_write) a_col_write_wq : assert (rq_col_win == 0);
      a_last_col : assert (u_sched.u_pick.prev_col_valid_reg == last_col_valid_reg);

      // Maintenance stays idle
      a_maint_idle : assert (u_sched.u_maint.state_reg == 3'd0);
      a_maint_block : assert (u_sched.u_maint.block_reg == 0);
      a_maint_area : assert (u_sched.u_maint.area_reg == 0);
      a_maint_sr : assert (u_sched.u_maint.self_refresh_reg == 0);
      a_maint_rise : assert (u_sched.u_maint.block_rise_reg == 0);
      a_maint_offer : assert (!u_sched.u_pick.moffer_valid_reg);
      a_maint_last : assert (!u_sched.last_maint_reg);
      a_refresh_wait : assert (u_sched.refresh_wait_reg == 0);
    end
  end

  // Decode queue slots
  generate
    for (gi = 0; gi < DQ_DEPTH; gi = gi + 1) begin : g_dq
      wire [DQ_IDX_W-1:0] slot = dq_rd_reg + gi;
      wire [`SL_TAG_W+2:0] item = dq_reg[slot];
      wire [`SL_TAG_W-1:0] tag = item[`SL_TAG_W+2:3];
      wire live = gi < dq_count_reg;
      wire [IW-1:0] rq_idx = tag[IW-1:0];
      wire [`SL_WQ_IDX_W-1:0] wq_idx = tag[`SL_WQ_IDX_W-1:0];

      always @(*) begin
        if (rst_n && live) begin
          if (!tag[`SL_TAG_RMW]) begin
            a_dq_rd : assert (rq_issued[rq_idx] && item[2:0] == rq_line[rq_idx]);
          end else begin
            a_dq_rmw :
            assert (tag[`SL_TAG_RMW-1:`SL_WQ_IDX_W] == 0 && wq_busy[wq_idx] &&
                    item[2:0] == wq_line[wq_idx]);
          end
        end
      end

      for (gj = gi + 1; gj < DQ_DEPTH; gj = gj + 1) begin : g_pair
        wire [DQ_IDX_W-1:0] other_slot = dq_rd_reg + gj;
        wire [`SL_TAG_W+2:0] other = dq_reg[other_slot];
        always @(*) begin
          if (rst_n && gj < dq_count_reg) begin
            a_dq_unique : assert (other[`SL_TAG_W+2:3] != tag);
          end
        end
      end
    end
  endgenerate

  // Write timing queue slots: pending data reads of distinct entries that have
  // issued their WR, due in order within WL - 2 cycles
  generate
    for (gi = 0; gi < WB_DEPTH; gi = gi + 1) begin : g_wb
      wire [2:0] slot = wb_head + gi;
      wire [`SL_WQ_IDX_W-1:0] idx = u_sched.u_wbuf.fifo_idx_reg[slot];
      wire [7:0] ahead = u_sched.u_wbuf.fifo_due_reg[slot] - wb_cycle;
      wire live = gi < wb_fill;

      always @(*) begin
        if (rst_n && live) begin
          a_wb_entry : assert (wq_in_wbuf[idx]);
          a_wb_due : assert (ahead <= wl - 8'd2);
        end
      end

      for (gj = gi + 1; gj < WB_DEPTH; gj = gj + 1) begin : g_pair
        wire [2:0] other_slot = wb_head + gj;
        wire [7:0] other_ahead = u_sched.u_wbuf.fifo_due_reg[other_slot] - wb_cycle;
        always @(*) begin
          if (rst_n && gj < wb_fill) begin
            a_wb_unique : assert (u_sched.u_wbuf.fifo_idx_reg[other_slot] != idx);
            a_wb_order : assert (other_ahead > ahead);
          end
        end
      end
    end
  endgenerate

  // Read entries
  generate
    for (gi = 0; gi < RN; gi = gi + 1) begin : g_rq
      localparam [IW-1:0] IDX = gi;
      wire [COL_F-1:0] field = rq_col_field[gi*COL_F+:COL_F];
      wire just_issued = last_col_valid_reg && last_col_tag_reg == gi;

      always @(*) begin
        if (rst_n) begin
          if (rq_valid[gi]) begin
            a_rq_addr :
            assert ({u_sched.u_rq.bank_reg[gi*`SL_BANK_W+1+:`SL_BANK_W-1],
                     u_sched.u_rq.row_reg[gi*`SL_ROW_W+1+:`SL_ROW_W-1],
                     u_sched.u_rq.col_reg[gi*`SL_COL_W+1+:`SL_COL_W-1]} == 0);
            a_scrub : assert (u_sched.u_rq.scrub_reg[gi] == (u_sched.u_rq.port_reg[gi*`SL_PORT_W+:`SL_PORT_W] == `SL_REQ_SCRUB));
          end

          // A forwarded read waits on an unreleased write of its line
          if (rq_valid[gi] && rq_state[gi] == RQ_FWD) begin
            a_fwd_src :
            assert (wq_live[rq_src[gi]] && wq_line[rq_src[gi]] == rq_line[gi]);
          end
          if (rq_valid[gi] && rq_state[gi] == RQ_FWD_GO) begin
            a_fwd_go_one : assert (u_sched.fwd_go_reg && u_sched.fwd_go_idx_reg == gi);
          end
          if (u_sched.u_rq.fwd_pick_reg[gi] && rq_valid[gi] && rq_state[gi] == RQ_FWD) begin
            a_fwd_pick_src : assert (u_sched.u_rq.fwd_src_reg == rq_src[gi]);
            a_fwd_pick_scrub : assert (u_sched.u_rq.fwd_scrub_reg == u_sched.u_rq.scrub_reg[gi]);
          end

          // The registered column pick of a read
          if (rq_col_win[gi]) begin
            a_rq_win_fields :
            assert (field == {
              u_sched.u_rq.bank_reg[gi*`SL_BANK_W+:`SL_BANK_W],
              u_sched.u_rq.row_reg[gi*`SL_ROW_W+:`SL_ROW_W],
              u_sched.u_rq.col_reg[gi*`SL_COL_W+:`SL_COL_W],
              IDX,
              u_sched.u_rq.retried_reg[gi]
            });
            a_rq_win_entry :
            assert (rq_valid[gi] && (rq_state[gi] == RQ_WAIT || (just_issued && rq_state[gi] == RQ_ISSUED)));
          end
        end
      end

      // Age order among valid reads is transitive
      for (gj = 0; gj < RN; gj = gj + 1) begin : g_order
        for (gk = 0; gk < RN; gk = gk + 1) begin : g_third
          if (gi != gj && gj != gk && gi != gk) begin : g_triple
            always @(*) begin
              if (rst_n && rq_valid[gi] && rq_valid[gj] && rq_valid[gk] &&
                  rq_age[gi*RN+gj] && rq_age[gj*RN+gk])
                a_rq_order : assert (rq_age[gi*RN+gk]);
            end
          end
        end
      end
    end
  endgenerate

  // Write entries
  generate
    for (gi = 0; gi < WN; gi = gi + 1) begin : g_wq
      localparam [IW-1:0] IDX = gi;
      localparam [`SL_TAG_W-1:0] TAG = (1 << `SL_TAG_RMW) | gi;
      wire [COL_F-1:0] field = wq_col_field[gi*COL_F+:COL_F];
      wire just_issued = last_col_valid_reg && last_col_tag_reg == TAG;
      wire [RN-1:0] fwd_users;

      // Forwarded reads waiting on the entry
      for (gj = 0; gj < RN; gj = gj + 1) begin : g_user
        assign fwd_users[gj] = rq_valid[gj] && rq_state[gj] == RQ_FWD && rq_src[gj] == gi;
      end

      wire issuable = wq_valid[gi] && wq_pending[gi] && u_sched.u_wq.merged_reg[gi] &&
          !u_sched.u_wq.rmw_busy_reg[gi] && !u_sched.u_wq.pred_valid_reg[gi] &&
          u_sched.u_wq.hold_reg[gi*RN+:RN] == 0;
      wire rmw_ready = wq_valid[gi] && wq_pending[gi] && !u_sched.u_wq.rmw_busy_reg[gi] &&
          !u_sched.u_wq.pred_valid_reg[gi];
      reg older_pending;
      reg younger_tail;
      reg pred_youngest;
      integer n;

      always @(*) begin
        older_pending = 1'b0;
        younger_tail  = 1'b0;
        pred_youngest = 1'b1;
        for (n = 0; n < WN; n = n + 1) begin
          if (n != gi && wq_live[n] && wq_line[n] == wq_line[gi]) begin
            if (wq_age[gi*WN+n] && wq_pending[n]) older_pending = 1'b1;
            if (wq_tail[n] && wq_pending[n]) younger_tail = 1'b1;
            if (wq_age[gi*WN+n] && n != wq_pred[gi] && !wq_age[wq_pred[gi]*WN+n])
              pred_youngest = 1'b0;
          end
        end
      end

      always @(*) begin
        if (rst_n) begin
          if (u_sched.u_wq.rmw_busy_reg[gi]) a_busy_valid : assert (wq_valid[gi] && wq_pending[gi]);
          if (wq_release[gi]) begin
            a_release :
            assert (wq_valid[gi] && !wq_pending[gi] && u_sched.u_wq.data_done_reg[gi] &&
                    u_sched.u_wq.fwd_count_reg[gi*`SL_RQ_CNT_W+:`SL_RQ_CNT_W] == 0);
          end
          if (wq_valid[gi] && wq_pending[gi]) a_data_later : assert (!u_sched.u_wq.data_done_reg[gi]);
          if (wq_valid[gi]) begin
            a_wq_addr :
            assert ({u_sched.u_wq.bank_reg[gi*`SL_BANK_W+1+:`SL_BANK_W-1],
                     u_sched.u_wq.row_reg[gi*`SL_ROW_W+1+:`SL_ROW_W-1],
                     u_sched.u_wq.col_reg[gi*`SL_COL_W+1+:`SL_COL_W-1]} == 0);
            a_older_self : assert (!wq_age[(gi)*WN+(gi)]);
            a_fwd_count :
            assert (u_sched.u_wq.fwd_count_reg[gi*`SL_RQ_CNT_W+:`SL_RQ_CNT_W] == ones(fwd_users));
          end

          // Same-line writes issue in arrival order, each after its predecessor
          if (wq_live[gi] && wq_pending[gi] && older_pending) begin
            a_pred_set : assert (u_sched.u_wq.pred_valid_reg[gi]);
          end
          if (wq_valid[gi] && u_sched.u_wq.pred_valid_reg[gi]) begin
            a_pred_entry :
            assert (wq_live[wq_pred[gi]] && wq_pending[wq_pred[gi]] && wq_pred[gi] != gi &&
                    wq_age[gi*WN+wq_pred[gi]] && wq_line[wq_pred[gi]] == wq_line[gi]);
            a_pred_youngest : assert (pred_youngest);
          end
          // A pending write that is not the tail of its line has a pending tail
          if (wq_live[gi] && wq_pending[gi] && !wq_tail[gi]) begin
            a_open_tail : assert (younger_tail);
          end

          // The registered column pick of a write
          if (wq_col_win[gi]) begin
            a_wq_win_fields :
            assert (field == {
              u_sched.u_wq.bank_reg[gi*`SL_BANK_W+:`SL_BANK_W],
              u_sched.u_wq.row_reg[gi*`SL_ROW_W+:`SL_ROW_W],
              u_sched.u_wq.col_reg[gi*`SL_COL_W+:`SL_COL_W],
              IDX,
              1'b0
            });
            if (!just_issued) begin
              if (col_write) a_wq_win_wr : assert (issuable);
              else a_wq_win_rmw : assert (rmw_ready);
            end else begin
              a_wq_win_valid : assert (wq_valid[gi]);
            end
          end
        end
      end

      for (gj = 0; gj < WN; gj = gj + 1) begin : g_other
        if (gi != gj) begin : g_pair
          always @(*) begin
            if (rst_n && wq_valid[gi] && wq_valid[gj]) begin
              a_wq_age : assert (wq_age[(gi)*WN+(gj)] != wq_age[(gj)*WN+(gi)]);
              // One tail per line
              if (wq_live[gi] && wq_live[gj] && wq_line[gi] == wq_line[gj]) begin
                a_one_tail : assert (!(wq_tail[gi] && wq_tail[gj]));
                if (wq_age[(gi)*WN+(gj)]) begin
                  a_tail_young : assert (!wq_tail[gj]);
                  a_pending_order : assert (!wq_pending[gj] || wq_pending[gi]);
                end
              end
            end
          end
          for (gk = 0; gk < WN; gk = gk + 1) begin : g_third
            if (gk != gi && gk != gj) begin : g_triple
              always @(*) begin
                if (rst_n && wq_valid[gi] && wq_valid[gj] && wq_valid[gk] && wq_age[(gi)*WN+(gj)] &&
                    wq_age[(gj)*WN+(gk)])
                  a_wq_order : assert (wq_age[(gi)*WN+(gk)]);
              end
            end
          end
        end
      end
    end
  endgenerate

