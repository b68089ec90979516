// Bound assertions of the subchannel scheduler
module sl_sched_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 ctrl_enable,
    input logic                                 m_row_valid,
    input logic [            `SL_DFI_CMD_W-1:0] m_row_cmd,
    input logic [               `SL_RANK_W-1:0] m_row_rank,
    input logic [                 `SL_BG_W-1:0] m_row_bg,
    input logic [                 `SL_BA_W-1:0] m_row_ba,
    input logic                                 m_row_ab,
    input logic                                 m_col_valid,
    input logic [            `SL_DFI_CMD_W-1:0] m_col_cmd,
    input logic [               `SL_RANK_W-1:0] m_col_rank,
    input logic [                 `SL_BG_W-1:0] m_col_bg,
    input logic [                 `SL_BA_W-1:0] m_col_ba,
    input logic [            `SL_NUM_BANKS-1:0] bank_act_ok,
    input logic [            `SL_NUM_BANKS-1:0] bank_rd_ok,
    input logic [            `SL_NUM_BANKS-1:0] bank_wr_ok,
    input logic [            `SL_NUM_BANKS-1:0] bank_pre_ok,
    input logic [               `SL_NUM_SB-1:0] group_ref_ok,
    input logic [            `SL_NUM_RANKS-1:0] rank_ref_ok,
    input logic [             `SL_RQ_CNT_W-1:0] rq_count,
    input logic [             `SL_WQ_CNT_W-1:0] wq_count,
    input logic [             `SL_RQ_DEPTH-1:0] rq_valid,
    input logic [             `SL_RQ_DEPTH-1:0] rq_free_vec,
    input logic [             `SL_WQ_DEPTH-1:0] wq_valid,
    input logic                                 rtn_overflow,
    input logic                                 m_rtn_valid,
    input logic                                 m_rtn_ready,
    input logic                                 dec_rq,
    input logic                                 rq_dec_expected,
    input logic                                 dec_rmw,
    input logic                                 wq_rmw_expected,
    input logic [             `SL_RQ_DEPTH-1:0] rq_retried,
    input logic [             `SL_WQ_DEPTH-1:0] wq_rmw_busy,
    input logic [             `SL_WQ_DEPTH-1:0] wq_open_hit,
    input logic                                 moffer_valid,
    input logic [               `SL_BANK_W-1:0] moffer_bank,
    input logic                                 moffer_wide,
    input logic [                         11:0] row_slot_win,
    input logic [                         11:0] col_slot_win,
    // Request tracking: inserts, returns, issues and write entries
    input logic                                 s_ins_valid,
    input logic                                 s_ins_write,
    input logic [               `SL_PORT_W-1:0] s_ins_port,
    input logic [           `SL_RTN_SLOT_W-1:0] s_ins_slot,
    input logic [               `SL_BANK_W-1:0] s_ins_bank,
    input logic [                `SL_ROW_W-1:0] s_ins_row,
    input logic [                `SL_COL_W-1:0] s_ins_col,
    input logic [               `SL_PORT_W-1:0] m_rtn_port,
    input logic [           `SL_RTN_SLOT_W-1:0] m_rtn_slot,
    input logic [                `SL_TAG_W-1:0] m_col_tag,
    input logic                                 idle,
    input logic [             `SL_RQ_IDX_W-1:0] rq_ins_idx,
    input logic                                 wq_ins_fwd,
    input logic [             `SL_WQ_IDX_W-1:0] wq_ins_src,
    input logic [             `SL_WQ_DEPTH-1:0] wq_pending,
    input logic [  `SL_WQ_DEPTH*`SL_BANK_W-1:0] wq_bank,
    input logic [   `SL_WQ_DEPTH*`SL_ROW_W-1:0] wq_row,
    input logic [   `SL_WQ_DEPTH*`SL_COL_W-1:0] wq_col,
    input logic [`SL_WQ_DEPTH*`SL_WQ_DEPTH-1:0] wq_older,
    input logic [               `SL_MASK_W-1:0] s_ins_mask,
    input logic                                 wq_ins_placed,
    input logic [             `SL_WQ_IDX_W-1:0] wq_ins_widx,
    input logic [  `SL_WQ_DEPTH*`SL_MASK_W-1:0] wq_mask,
    input logic                                 maint_vr_pre,
    // Urgent streaming reads
    input logic [           `SL_APB_DATA_W-1:0] cfg_sched1,
    input logic [           `SL_APB_DATA_W-1:0] cfg_tim0,
    input logic [           `SL_APB_DATA_W-1:0] cfg_tim1,
    input logic [           `SL_APB_DATA_W-1:0] cfg_tim3,
    input logic [           `SL_APB_DATA_W-1:0] cfg_tim4,
    input logic                                 rq_ins_take,
    input logic                                 s_ins_stream,
    input logic                                 retry_wait,
    input logic [            `SL_NUM_BANKS-1:0] refresh_wait,
    input logic                                 maint_wide_busy,
    input logic [               `SL_RANK_W-1:0] maint_rank,
    input logic [            `SL_NUM_RANKS-1:0] self_refresh,
    input logic                                 row_from_queue,
    input logic                                 row_from_wq,
    input logic [             `SL_RQ_IDX_W-1:0] row_idx,
    input logic [            `SL_NUM_RANKS-1:0] ppr_closed,
    input logic [            `SL_NUM_RANKS-1:0] ppr_blocked,
    // Refresh of a rank held for a repair sequence
    input logic [                          2:0] ppr_state,
    input logic [               `SL_RANK_W-1:0] ppr_rank,
    input logic [            `SL_NUM_RANKS-1:0] m_ref_hold,
    input logic                                 s_ref_valid,
    input logic [            `SL_DFI_CMD_W-1:0] s_ref_cmd,
    input logic [               `SL_RANK_W-1:0] s_ref_rank,
    input logic                                 s_ref_force,
    input logic                                 s_rfm_valid,
    input logic                                 s_vr_valid,
    input logic                                 ref_offer,
    input logic                                 rfm_offer,
    input logic                                 vr_offer,
    input logic                                 vr_offer_rank,
    // Holds between read entries
    input logic [                `SL_ROW_W-1:0] m_row_row,
    input logic [            `SL_NUM_BANKS-1:0] bank_rd_near,
    input logic [            `SL_NUM_BANKS-1:0] queue_block,
    input logic [             `SL_RQ_DEPTH-1:0] rq_agg_held,
    input logic [             `SL_RQ_DEPTH-1:0] rq_rd_hold
);

  wire [`SL_BANK_W-1:0] row_bank = {m_row_rank, m_row_bg, m_row_ba};
  wire [`SL_BANK_W-1:0] col_bank = {m_col_rank, m_col_bg, m_col_ba};
  wire row_bank_cmd = (m_row_cmd == `SL_CMD_ACT) || (m_row_cmd == `SL_CMD_PRE);

  // Refresh of a held rank. It runs as usual through the drain, a forced REF
  // of the rank is served before the closing, and from the closing to the end
  // of the sequence the rank gets no REF and the refresh unit is told so.
  localparam logic [2:0] PS_DRAIN = 3'd2;
  localparam logic [2:0] PS_CLOSE = 3'd3;
  localparam logic [2:0] PS_QUIET = 3'd4;

  wire ppr_gated = (ppr_state == PS_CLOSE) || (ppr_state == PS_QUIET);
  wire held_forced_ref = s_ref_valid && s_ref_force && (s_ref_cmd == `SL_CMD_REF) &&
      (s_ref_rank == ppr_rank);
  logic ppr_draining_q;
  logic held_forced_ref_q;
  logic [`SL_NUM_RANKS-1:0] ppr_closed_q;
  logic [`SL_NUM_RANKS-1:0] ppr_blocked_q;
  always_ff @(posedge clk) begin
    ppr_draining_q    <= (ppr_state == PS_DRAIN);
    held_forced_ref_q <= held_forced_ref;
    ppr_closed_q      <= ppr_closed;
    ppr_blocked_q     <= ppr_blocked;
  end

  a_ppr_ref_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ref_hold == (ppr_gated ? (`SL_NUM_RANKS'(1) << ppr_rank) : '0))
  else $error("refresh hold %b in repair state %0d of rank %0d", m_ref_hold, ppr_state, ppr_rank);
  a_ppr_drain_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ppr_gated |-> (ref_offer == s_ref_valid) && (rfm_offer == s_rfm_valid) &&
      (vr_offer_rank == vr_offer))
  else $error("maintenance of rank %0d withheld before its banks are closed", ppr_rank);
  a_ppr_close_unforced :
  assert property (@(posedge clk) disable iff (!rst_n)
      ppr_draining_q && (ppr_state == PS_CLOSE) |-> !held_forced_ref_q)
  else $error("closing of rank %0d began with its forced REF still waiting", ppr_rank);
  a_ppr_closed_no_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_row_valid && (m_row_cmd == `SL_CMD_REF) |-> !(ppr_closed[m_row_rank] && ppr_closed_q[m_row_rank]))
  else $error("REF to rank %0d after its banks were closed for a repair", m_row_rank);
  // Once the requests queued at the quiesce have left, the queues give the
  // held rank no ACT or column command until the hold ends
  a_ppr_drained_no_act :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_row_valid && row_from_queue && (m_row_cmd == `SL_CMD_ACT) |->
      !(ppr_blocked[m_row_rank] && ppr_blocked_q[m_row_rank]))
  else $error("queue ACT to rank %0d after its queued requests left for a repair", m_row_rank);
  a_ppr_drained_no_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_col_valid |-> !(ppr_blocked[m_col_rank] && ppr_blocked_q[m_col_rank]))
  else $error("column command to rank %0d after its queued requests left for a repair", m_col_rank);

  // The longest closing seen, for the bound in the specification
  int unsigned close_cycles = 0;
  int unsigned close_worst = 0;
  always_ff @(posedge clk) begin
    if (ppr_state == PS_CLOSE) begin
      close_cycles <= close_cycles + 1;
      if (close_cycles + 1 > close_worst) close_worst <= close_cycles + 1;
    end else begin
      close_cycles <= 0;
    end
  end
  final if (close_worst > 0) $display("sl_sched: longest repair closing %0d cycles", close_worst);

  // occupancy
  a_rq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rq_count <= `SL_RQ_DEPTH);
  a_wq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count <= `SL_WQ_DEPTH);
  a_rq_count :
  assert property (@(posedge clk) disable iff (!rst_n) rq_count == $countones(rq_valid));
  a_wq_count :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count == $countones(wq_valid));
  a_no_free_of_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_free_vec & ~rq_valid) == '0);

  // An open victim row is closed even while a retry waits. The PRE needs
  // tRAS and a free row slot, far below the bound.
  localparam int VR_PRE_MAX = 256;
  int unsigned vr_pre_cycles;

  always @(posedge clk) begin
    if (!rst_n || !maint_vr_pre) vr_pre_cycles <= 0;
    else if (ctrl_enable) vr_pre_cycles <= vr_pre_cycles + 1;
  end

  a_vr_pre_bound :
  assert property (@(posedge clk) disable iff (!rst_n) vr_pre_cycles < VR_PRE_MAX);

  // command slots
  a_row_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_row_valid |-> m_row_cmd inside {`SL_CMD_ACT, `SL_CMD_PRE, `SL_CMD_REF, `SL_CMD_RFM,
                                        `SL_CMD_SRE, `SL_CMD_SRX, `SL_CMD_MRW});
  a_col_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_col_valid |-> m_col_cmd inside {`SL_CMD_RD, `SL_CMD_WR});
  a_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctrl_enable |-> !m_row_valid && !m_col_valid);
  a_same_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_row_valid && m_col_valid && row_bank_cmd |-> row_bank != col_bank);
  a_same_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_row_valid && m_col_valid && !row_bank_cmd |-> m_row_rank != m_col_rank);
  a_col_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) m_col_valid |=> !m_col_valid);
  a_prev_row_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_row_valid && row_bank_cmd ##1 m_row_valid && (m_row_cmd == `SL_CMD_ACT || m_row_cmd == `SL_CMD_PRE)
      |-> {m_row_rank, m_row_bg, m_row_ba} != $past(
      row_bank
  ));
  a_prev_col_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_col_valid ##1 m_row_valid && (m_row_cmd == `SL_CMD_ACT || m_row_cmd == `SL_CMD_PRE)
      |-> {m_row_rank, m_row_bg, m_row_ba} != $past(
      col_bank
  ));
  a_prev_row_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_row_valid && row_bank_cmd ##1 m_col_valid |-> {m_col_rank, m_col_bg, m_col_ba} != $past(
      row_bank
  ));

  // legality: a command in cycle t was announced legal by the vectors of cycle t - 1
  logic [`SL_NUM_BANKS-1:0] act_ok_q, rd_ok_q, wr_ok_q, pre_ok_q;
  logic [   `SL_NUM_SB-1:0] group_ok_q;
  logic [`SL_NUM_RANKS-1:0] rank_ok_q;
  logic                     started_q;

  always_ff @(posedge clk) begin
    act_ok_q   <= bank_act_ok;
    rd_ok_q    <= bank_rd_ok;
    wr_ok_q    <= bank_wr_ok;
    pre_ok_q   <= bank_pre_ok;
    group_ok_q <= group_ref_ok;
    rank_ok_q  <= rank_ref_ok;
    started_q  <= rst_n;
  end

  a_act_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && m_row_valid && m_row_cmd == `SL_CMD_ACT |-> act_ok_q[row_bank]);
  a_pre_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && m_row_valid && m_row_cmd == `SL_CMD_PRE |-> pre_ok_q[row_bank]);
  a_rd_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && m_col_valid && m_col_cmd == `SL_CMD_RD |-> rd_ok_q[col_bank]);
  a_wr_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && m_col_valid && m_col_cmd == `SL_CMD_WR |-> wr_ok_q[col_bank]);
  a_ref_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && m_row_valid && (m_row_cmd == `SL_CMD_REF || m_row_cmd == `SL_CMD_RFM) |->
      (m_row_ab ? rank_ok_q[m_row_rank] : group_ok_q[{m_row_rank, m_row_ba}]));

  // return path and decodes
  a_skid :
  assert property (@(posedge clk) disable iff (!rst_n) !rtn_overflow);
  a_rtn_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_rtn_valid && !m_rtn_ready |=> m_rtn_valid);
  a_dec_rq :
  assert property (@(posedge clk) disable iff (!rst_n) dec_rq |-> rq_dec_expected);
  a_dec_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) dec_rmw |-> wq_rmw_expected);

  // The write queue picks the source of a forward or coalesce by an OR of this vector
  a_open_hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wq_open_hit));

  // Stage 2 takes every row and column check as the OR over the group winners
  a_row_win_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(row_slot_win));
  a_col_win_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(col_slot_win));

  // Entry flags and the maintenance offer are cleared by reset
  a_reset_state :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> rq_retried == '0 && wq_rmw_busy == '0 && !moffer_valid && moffer_bank == '0 &&
      !moffer_wide);

  // Requests are neither lost nor duplicated: a host read returns exactly once
  // for its port and slot, and nothing is left in flight when the scheduler
  // reports idle. Every WR belongs to a pending write entry.
  localparam HOST_PORTS = `SL_NUM_PORTS;
  localparam RN = `SL_RQ_DEPTH;
  localparam WN = `SL_WQ_DEPTH;

  bit [`SL_RTN_DEPTH-1:0] rd_in_flight[HOST_PORTS];
  int rd_in_flight_count;

  wire ins_host_read = s_ins_valid && !s_ins_write && (s_ins_port < HOST_PORTS);
  wire rtn_take = m_rtn_valid && m_rtn_ready;
  wire col_wr = m_col_valid && (m_col_cmd == `SL_CMD_WR);
  wire col_rd = m_col_valid && (m_col_cmd == `SL_CMD_RD) && !m_col_tag[`SL_TAG_RMW];
  wire [`SL_WQ_IDX_W-1:0] col_widx = m_col_tag[`SL_WQ_IDX_W-1:0];
  wire [`SL_RQ_IDX_W-1:0] col_ridx = m_col_tag[`SL_RQ_IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < HOST_PORTS; p++) rd_in_flight[p] <= '0;
      rd_in_flight_count <= 0;
    end else begin
      if (rtn_take) begin
        a_rtn_once :
        assert (m_rtn_port < HOST_PORTS && rd_in_flight[m_rtn_port][m_rtn_slot])
        else $error("return for port %0d slot %0d with no read in flight", m_rtn_port, m_rtn_slot);
      end
      if (col_wr) begin
        a_wr_pending :
        assert (wq_valid[col_widx] && wq_pending[col_widx])
        else $error("WR for write entry %0d that holds no pending write", col_widx);
      end
      a_idle_empty :
      assert (!idle || rd_in_flight_count == 0)
      else $error("idle with %0d host reads not returned", rd_in_flight_count);
      if (ins_host_read) rd_in_flight[s_ins_port][s_ins_slot] <= 1'b1;
      if (rtn_take && m_rtn_port < HOST_PORTS) rd_in_flight[m_rtn_port][m_rtn_slot] <= 1'b0;
      rd_in_flight_count <= rd_in_flight_count + int'(ins_host_read) - int'(rtn_take);
    end
  end

  // A host write is placed in a write entry, new or coalesced, and stays in
  // that entry, pending on its line with its bytes in the mask, until the
  // entry's WR. One that coalesces in the cycle of its entry's WR goes out
  // with it, because the WR data is read from the buffer later. The scheduler
  // is never idle while a write waits.
  wire [`SL_FOLD_W-1:0] ins_line = {s_ins_bank, s_ins_row, s_ins_col};
  wire ins_host_write = s_ins_valid && s_ins_write && (s_ins_port < HOST_PORTS);
  bit [WN-1:0] write_owed;
  bit [`SL_FOLD_W-1:0] owed_line[WN];
  bit [`SL_MASK_W-1:0] owed_mask[WN];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_owed <= '0;
    end else begin
      if (ins_host_write) begin
        a_write_placed :
        assert (wq_ins_placed)
        else $error("host write of port %0d not placed in the write queue", s_ins_port);
      end
      a_write_kept :
      assert (!idle || write_owed == '0)
      else $error("idle with host writes %b not issued", write_owed);
      for (int w = 0; w < WN; w++) begin
        if (write_owed[w]) begin
          a_write_entry :
          assert (wq_valid[w] && wq_pending[w] &&
                  {wq_bank[w*`SL_BANK_W+:`SL_BANK_W], wq_row[w*`SL_ROW_W+:`SL_ROW_W],
                   wq_col[w*`SL_COL_W+:`SL_COL_W]} == owed_line[w] &&
                  (wq_mask[w*`SL_MASK_W+:`SL_MASK_W] & owed_mask[w]) == owed_mask[w])
          else $error("host write lost from write entry %0d", w);
        end
      end
      if (col_wr) write_owed[col_widx] <= 1'b0;
      if (ins_host_write && wq_ins_placed && !(col_wr && col_widx == wq_ins_widx)) begin
        write_owed[wq_ins_widx] <= 1'b1;
        owed_line[wq_ins_widx] <= ins_line;
        owed_mask[wq_ins_widx]  <= (write_owed[wq_ins_widx] ? owed_mask[wq_ins_widx] : '0) | s_ins_mask;
      end
    end
  end

  // Same-line order: a read that meets pending writes to its line is forwarded
  // from the youngest of them, and a read that goes to the DRAM issues its RD
  // only after every write pending on its line at its insert has issued its WR
  bit [WN-1:0] line_pending;
  bit [WN-1:0] rd_waits_on  [RN];

  always_comb begin
    for (int w = 0; w < WN; w++) begin
      line_pending[w] = wq_valid[w] && wq_pending[w] &&
          ({wq_bank[w*`SL_BANK_W+:`SL_BANK_W], wq_row[w*`SL_ROW_W+:`SL_ROW_W],
            wq_col[w*`SL_COL_W+:`SL_COL_W]} == ins_line);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < RN; r++) rd_waits_on[r] <= '0;
    end else begin
      if (s_ins_valid && !s_ins_write && line_pending != '0) begin
        a_fwd_pending :
        assert (wq_ins_fwd && line_pending[wq_ins_src] &&
                ((wq_older[wq_ins_src*WN+:WN] | ~line_pending) & ~(WN'(1) << wq_ins_src)) ==
                ~(WN'(1) << wq_ins_src))
        else $error("read with a pending write to its line not forwarded from the youngest");
      end
      if (col_rd) begin
        a_rd_after_wr :
        assert (rd_waits_on[col_ridx] == '0)
        else $error("RD of read entry %0d ahead of a WR to its line", col_ridx);
      end
      for (int r = 0; r < RN; r++) begin
        if (col_wr) rd_waits_on[r][col_widx] <= 1'b0;
      end
      if (s_ins_valid && !s_ins_write) rd_waits_on[rq_ins_idx] <= wq_ins_fwd ? '0 : line_pending;
    end
  end


  // Urgent streaming reads. A streaming read is urgent from the cycle after
  // its age first reaches STREAM_CAP until its RD. From the third cycle of
  // urgency its bank sees no command of a write and none of a read that is
  // neither urgent nor a retry. The oldest urgent read issues its RD within urgent_max
  // counted cycles, the worst case of the latency table from the first cycle
  // of urgency. Cycles in which the controller is disabled, a retry waits, or
  // rank-wide maintenance (REFab, self-refresh and their tRFC1 or tXS) covers
  // the read's rank are not counted, because the table leaves them out.
  localparam int BANKS_PER_RANK = `SL_NUM_BANKS / `SL_NUM_RANKS;
  localparam int URGENT_TERMS = 9;

  // Terms of the latency table from the urgency to the RD
  function automatic int urgent_term(input int k, input logic [31:0] tim0, input logic [31:0] tim1,
                                     input logic [31:0] tim3, input logic [31:0] tim4);
    int rfcsb = int'(tim4[`SL_TIM4_RFCSB]);
    int rfmsb = int'(tim4[`SL_TIM4_RFMSB]);
    case (k)
      0: return 1;  // WR or merge read picked before the urgency
      1: return int'(tim3[`SL_TIM3_WR]) + int'(tim0[`SL_TIM0_RP]);  // write recovery, precharge
      2: return int'(tim0[`SL_TIM0_RC]);  // victim row
      3: return 2 * 7 + 2;  // forced REFsb closing its set
      4: return (rfcsb > rfmsb) ? rfcsb : rfmsb;  // forced REFsb or RFMsb
      5: return 2;  // hand-over
      6: return int'(tim3[`SL_TIM3_FAW]) - 3 * int'(tim1[`SL_TIM1_RRD_S]);  // ACT window
      7: return int'(tim0[`SL_TIM0_RCD]);  // ACT to RD
      default: return 3 * int'(tim3[`SL_TIM3_RTR]) - 1 + 2;  // column slot
    endcase
  endfunction

  // The table is worked out at the reset values, and a larger value adds its
  // increase to the sum. A smaller value keeps the reset term, because the
  // table's reasoning does not cover it.
  int urgent_max;
  always_comb begin
    urgent_max = 0;
    for (int k = 0; k < URGENT_TERMS; k++) begin
      int programmed;
      int at_reset;
      programmed = urgent_term(k, cfg_tim0, cfg_tim1, cfg_tim3, cfg_tim4);
      at_reset   = urgent_term(k, `SL_TIM0_RESET, `SL_TIM1_RESET, `SL_TIM3_RESET, `SL_TIM4_RESET);
      urgent_max += (programmed > at_reset) ? programmed : at_reset;
    end
  end

  // Each cycle's age is compared with that cycle's STREAM_CAP and the flag is
  // kept, because a cap written below the age makes the read urgent only in
  // the second cycle after the write, and raising the cap leaves it urgent.
  // The age counts from the cycle before the insert, so STREAM_CAP 0 acts as 1.
  wire [11:0] stream_cap_field = cfg_sched1[`SL_SCHED_STREAM_CAP];
  wire [11:0] stream_cap = (stream_cap_field == 12'd0) ? 12'd1 : stream_cap_field;
  longint now;
  longint ur_insert[RN];
  longint ur_since[RN];
  bit [RN-1:0] ur_aged;
  bit [RN-1:0] ur_stream;
  bit [RN-1:0] ur_waiting;
  int unsigned ur_count[RN];
  int wide_settle[`SL_NUM_RANKS];
  bit [`SL_NUM_RANKS-1:0] wide_wait;
  bit [RN-1:0] ur_urgent;
  bit [RN-1:0] ur_ruled;
  bit [RN-1:0] ur_oldest;
  bit [`SL_NUM_BANKS-1:0] ur_bank;
  bit [`SL_NUM_RANKS-1:0] wide_hold;
  bit [RN*`SL_BANK_W-1:0] ur_bank_reg;

  wire row_wide_cmd = m_row_valid && ((m_row_cmd == `SL_CMD_REF && m_row_ab) ||
                                      m_row_cmd == `SL_CMD_SRE || m_row_cmd == `SL_CMD_SRX);

  always_comb begin
    ur_bank = '0;
    for (int r = 0; r < `SL_NUM_RANKS; r++) begin
      wide_hold[r] = wide_wait[r] || self_refresh[r] || (maint_wide_busy && maint_rank == r) ||
                     ppr_closed[r];
    end
    for (int i = 0; i < RN; i++) begin
      ur_urgent[i] = ur_waiting[i] && ur_stream[i] && !rq_retried[i] && ur_aged[i];
      ur_ruled[i]  = ur_urgent[i] && (now >= ur_since[i] + 2);
      if (ur_ruled[i]) ur_bank[rq_bank_of(i)] = 1'b1;
    end
    for (int i = 0; i < RN; i++) begin
      ur_oldest[i] = ur_urgent[i];
      for (int j = 0; j < RN; j++) begin
        if (j != i && ((ur_urgent[j] && ur_insert[j] < ur_insert[i]) ||
                       (ur_waiting[j] && rq_retried[j])))
          ur_oldest[i] = 1'b0;
      end
    end
  end

  function automatic int rq_bank_of(int i);
    return int'(ur_bank_reg[i*`SL_BANK_W+:`SL_BANK_W]);
  endfunction


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= 0;
      ur_waiting <= '0;
      ur_aged <= '0;
      wide_wait <= '0;
      for (int i = 0; i < RN; i++) ur_count[i] <= 0;
      for (int r = 0; r < `SL_NUM_RANKS; r++) wide_settle[r] <= 0;
    end else begin
      now <= now + 1;
      for (int r = 0; r < `SL_NUM_RANKS; r++) begin
        if (row_wide_cmd && m_row_rank == r) begin
          wide_wait[r]   <= 1'b1;
          wide_settle[r] <= 3;
        end else if (wide_settle[r] > 0) begin
          wide_settle[r] <= wide_settle[r] - 1;
        end else if (refresh_wait[r*BANKS_PER_RANK+:BANKS_PER_RANK] == '0) begin
          wide_wait[r] <= 1'b0;
        end
      end
      for (int i = 0; i < RN; i++) begin
        if (ur_oldest[i] && ctrl_enable && !retry_wait && !wide_hold[rq_bank_of(i)/BANKS_PER_RANK])
          ur_count[i] <= ur_count[i] + 1;
        a_urgent_bound :
        assert (ur_count[i] <= urgent_max)
        else
          $error(
              "urgent streaming read in entry %0d waited %0d counted cycles, bound %0d",
              i,
              ur_count[i],
              urgent_max
          );
      end
      for (int i = 0; i < RN; i++) begin
        if (ur_waiting[i] && !ur_aged[i] && (now - ur_insert[i] >= stream_cap)) begin
          ur_aged[i]  <= 1'b1;
          ur_since[i] <= now + 1;
        end
      end
      if (col_rd) ur_waiting[col_ridx] <= 1'b0;
      if (s_ins_valid && !s_ins_write && rq_ins_take) begin
        ur_insert[rq_ins_idx] <= now;
        ur_stream[rq_ins_idx] <= s_ins_stream;
        ur_waiting[rq_ins_idx] <= !wq_ins_fwd;
        ur_aged[rq_ins_idx] <= 1'b0;
        ur_count[rq_ins_idx] <= 0;
        ur_bank_reg[rq_ins_idx*`SL_BANK_W+:`SL_BANK_W] <= s_ins_bank;
      end

      // Commands on the bank of an urgent read
      if (m_col_valid && ur_bank[col_bank]) begin
        a_urgent_col :
        assert (m_col_cmd == `SL_CMD_RD && !m_col_tag[`SL_TAG_RMW] &&
                (ur_urgent[col_ridx] || rq_retried[col_ridx]))
        else $error("column command to bank %0d of a waiting urgent read", col_bank);
      end
      if (row_from_queue && ur_bank[row_bank]) begin
        a_urgent_row :
        assert (!row_from_wq && (ur_urgent[row_idx] || rq_retried[row_idx]))
        else
          $error("row command of another request to bank %0d of a waiting urgent read", row_bank);
      end
    end
  end

  // Holds between read entries. An urgent read U that waits for its RD holds
  // other reads from the cycle after its state is seen, so the checks take
  // U's state two cycles before the command they judge:
  //  - no PRE to U's bank for a read younger than U while U hits the open row;
  //  - no RD to U's bank for a read younger than U while U waits for its PRE
  //    or ACT and its aggressor row does not hold it;
  //  - no RD to the other rank for a read younger than U while U hits the
  //    open row outside maintenance, is not held by an older read on its
  //    bank, and an RD of the other rank would push back its own.
  // Retries are held by retries alone, so the RDs and PREs of retries are
  // left out. U's urgency counts from its first cycle, so the RD and rank
  // checks take the class that U has one cycle later.
  bit [`SL_NUM_BANKS-1:0] open_bank;
  bit [`SL_ROW_W-1:0] open_row[`SL_NUM_BANKS];
  bit [`SL_ROW_W-1:0] ur_row[RN];
  bit [RN-1:0] pre_holder, rd_blocker, rank_blocker;
  bit [RN-1:0] pre_holder_q, rd_blocker_q, rank_blocker_q;
  bit [RN-1:0] pre_holder_q2, rd_blocker_q2, rank_blocker_q2;

  always_comb begin
    for (int i = 0; i < RN; i++) begin
      int b = rq_bank_of(i);
      bit hit = open_bank[b] && open_row[b] == ur_row[i];
      bit aged_next = ur_aged[i] || (now - ur_insert[i] >= stream_cap);
      bit urgent_next = ur_waiting[i] && ur_stream[i] && !rq_retried[i] && aged_next;
      pre_holder[i]   = ur_urgent[i] && hit;
      rd_blocker[i]   = urgent_next && !hit && !rq_agg_held[i];
      rank_blocker[i] = urgent_next && hit && bank_rd_near[b] && !queue_block[b] && !rq_rd_hold[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_bank       <= '0;
      pre_holder_q    <= '0;
      rd_blocker_q    <= '0;
      rank_blocker_q  <= '0;
      pre_holder_q2   <= '0;
      rd_blocker_q2   <= '0;
      rank_blocker_q2 <= '0;
    end else begin
      pre_holder_q    <= pre_holder;
      rd_blocker_q    <= rd_blocker;
      rank_blocker_q  <= rank_blocker;
      pre_holder_q2   <= pre_holder_q;
      rd_blocker_q2   <= rd_blocker_q;
      rank_blocker_q2 <= rank_blocker_q;
      if (m_row_valid && m_row_cmd == `SL_CMD_ACT) begin
        open_bank[row_bank] <= 1'b1;
        open_row[row_bank]  <= m_row_row;
      end else if (m_row_valid && m_row_cmd == `SL_CMD_PRE) begin
        for (int b = 0; b < `SL_NUM_BANKS; b++) begin
          if (m_row_ab ? (b / BANKS_PER_RANK == m_row_rank) : (b == row_bank)) open_bank[b] <= 1'b0;
        end
      end
      if (s_ins_valid && !s_ins_write && rq_ins_take) ur_row[rq_ins_idx] <= s_ins_row;

      if (row_from_queue && !row_from_wq && m_row_cmd == `SL_CMD_PRE && !rq_retried[row_idx]) begin
        for (int u = 0; u < RN; u++) begin
          a_pre_hold :
          assert (!(pre_holder_q2[u] && rq_bank_of(
              u
          ) == row_bank && ur_insert[u] < ur_insert[row_idx]))
          else
            $error(
                "PRE to bank %0d for read entry %0d while the older urgent read %0d hits",
                row_bank,
                row_idx,
                u
            );
        end
      end
      if (col_rd && !rq_retried[col_ridx]) begin
        for (int u = 0; u < RN; u++) begin
          if (u != col_ridx && ur_insert[u] < ur_insert[col_ridx]) begin
            a_rd_hold :
            assert (!(rd_blocker_q2[u] && rq_bank_of(u) == col_bank))
            else
              $error(
                  "RD to bank %0d for read entry %0d while the older urgent read %0d waits for its row",
                  col_bank,
                  col_ridx,
                  u
              );
            a_rank_hold :
            assert (!(rank_blocker_q2[u] && rq_bank_of(u) / BANKS_PER_RANK != m_col_rank))
            else
              $error(
                  "RD to rank %0d for read entry %0d while the older urgent read %0d waits for the rank switch",
                  m_col_rank,
                  col_ridx,
                  u
              );
          end
        end
      end
    end
  end

endmodule
