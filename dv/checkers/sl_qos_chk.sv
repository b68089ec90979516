// Bound checker for the channel arbiter

`include "sl_defs.vh"

module sl_qos_chk (
    input wire clk,
    input wire rst_n,
    input wire ctrl_enable,

    input wire [`SL_NUM_REQ-1:0] grant,
    input wire [`SL_NUM_PORTS-1:0] tokens_ok,
    input wire ptr_last,

    input wire [`SL_NUM_PORTS-1:0] s_req_valid,
    input wire [`SL_NUM_PORTS-1:0] s_req_ready,
    input wire [`SL_NUM_PORTS-1:0] s_req_write,
    input wire [`SL_NUM_PORTS-1:0] s_req_sc,
    input wire [`SL_NUM_PORTS*`SL_BANK_W-1:0] s_req_bank,
    input wire [`SL_NUM_PORTS*`SL_ROW_W-1:0] s_req_row,
    input wire [`SL_NUM_PORTS*`SL_COL_W-1:0] s_req_col,
    input wire [`SL_NUM_PORTS*`SL_RTN_SLOT_W-1:0] s_req_slot,
    input wire [`SL_NUM_PORTS*`SL_MASK_W-1:0] s_req_mask,
    input wire [`SL_NUM_PORTS*`SL_LINE_W-1:0] s_req_data,
    input wire s_scrub_valid,
    input wire s_scrub_ready,
    input wire s_scrub_sc,
    input wire [`SL_BANK_W-1:0] s_scrub_bank,
    input wire [`SL_ROW_W-1:0] s_scrub_row,
    input wire [`SL_COL_W-1:0] s_scrub_col,
    input wire s_copy_valid,
    input wire s_copy_ready,
    input wire s_copy_sc,
    input wire [`SL_BANK_W-1:0] s_copy_bank,
    input wire [`SL_ROW_W-1:0] s_copy_row,
    input wire [`SL_COL_W-1:0] s_copy_col,
    input wire [`SL_REP_WIN_W-1:0] s_copy_slot,

    input wire [`SL_NUM_SC-1:0] m_ins_valid,
    input wire [`SL_NUM_SC-1:0] m_ins_write,
    input wire [`SL_NUM_SC*`SL_PORT_W-1:0] m_ins_port,
    input wire [`SL_NUM_SC*`SL_BANK_W-1:0] m_ins_bank,
    input wire [`SL_NUM_SC*`SL_ROW_W-1:0] m_ins_row,
    input wire [`SL_NUM_SC*`SL_COL_W-1:0] m_ins_col,
    input wire [`SL_NUM_SC*`SL_RTN_SLOT_W-1:0] m_ins_slot,
    input wire [`SL_NUM_PORTS-1:0] wr_admit,

    input wire [`SL_NUM_SC*`SL_NUM_REQ*`SL_RQ_CNT_W-1:0] rq_occupancy,
    input wire [`SL_NUM_SC*`SL_NUM_REQ*`SL_WQ_CNT_W-1:0] wq_occupancy,
    input wire [`SL_NUM_SC*`SL_RQ_CNT_W-1:0] rq_total,
    input wire [`SL_NUM_SC*`SL_WQ_CNT_W-1:0] wq_total,
    input wire [`SL_NUM_PORTS*`SL_RQ_CNT_W-1:0] rq_limit,
    input wire [`SL_NUM_PORTS*`SL_WQ_CNT_W-1:0] wq_limit,
    input wire [`SL_NUM_PORTS*(`SL_RQ_CNT_W+1)-1:0] rd_held,
    input wire [`SL_NUM_PORTS*(`SL_WQ_CNT_W+1)-1:0] wr_held,

    input wire qos_commit_req,
    input wire qos_commit_ack,
    input wire ptr_last_copy,
    input wire [`SL_NUM_PORTS-1:0] stream_owner,
    input wire [`SL_NUM_REQ-1:0] eligible,
    input wire [`SL_SLOTS*`SL_SLOT_OWNER_W+`SL_NUM_PORTS*`SL_WEIGHT_W+`SL_NUM_PORTS+`SL_SLOT_IDX_W+2*`SL_WEIGHT_W-1:0] qos_set,

    // Registered copies of the grant terms, and what they copy
    input wire [`SL_NUM_PORTS*(`SL_BURST_TOK_W+8)-1:0] bucket_level,
    input wire [`SL_NUM_REQ*(`SL_WEIGHT_W+2)-1:0] credit,
    input wire [`SL_NUM_REQ*`SL_WEIGHT_W-1:0] weight,
    input wire [`SL_NUM_REQ-1:0] has_credit,
    input wire [`SL_NUM_REQ-1:0] has_weight,

    // Round robin state
    input wire wrr_take,
    input wire wrr_waiting,
    input wire wrr_hold,
    input wire [`SL_NUM_REQ-1:0] wrr_pick,
    input wire [`SL_NUM_REQ-1:0] wrr_above,
    input wire [`SL_NUM_REQ-1:0] wrr_urgent,
    input wire [9:0] wrr_hold_count
);

  localparam NP = `SL_NUM_PORTS;
  localparam NR = `SL_NUM_REQ;
  localparam RCW = `SL_RQ_CNT_W;
  localparam WCW = `SL_WQ_CNT_W;
  localparam HRW = RCW + 1;
  localparam HWW = WCW + 1;

  // Grant and insert
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_insert_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_ins_valid));

  a_no_grant_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !ctrl_enable |-> grant == '0);

  a_insert_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) |grant |=> |m_ins_valid);

  a_no_insert_without_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(|grant) |=> m_ins_valid == '0);

  a_grant_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant & ~{s_copy_valid, s_scrub_valid, s_req_valid}) == '0);

  a_ready_is_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      {s_copy_ready, s_scrub_ready, s_req_ready} == grant);

  // A copy read keeps its line until granted, and goes in unchanged as a read of
  // requester 7 with its window entry in the slot field
  a_copy_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_copy_valid && !s_copy_ready |=> s_copy_valid && $stable(
      {s_copy_sc, s_copy_bank, s_copy_row, s_copy_col, s_copy_slot}
  ));

  a_copy_insert :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_copy_ready |=> m_ins_valid == (2'b01 << $past(
      s_copy_sc
  )) && !m_ins_write[$past(
      s_copy_sc
  )] && m_ins_port[$past(
      s_copy_sc
  )*`SL_PORT_W+:`SL_PORT_W] == `SL_REQ_COPY && m_ins_bank[$past(
      s_copy_sc
  )*`SL_BANK_W+:`SL_BANK_W] == $past(
      s_copy_bank
  ) && m_ins_row[$past(
      s_copy_sc
  )*`SL_ROW_W+:`SL_ROW_W] == $past(
      s_copy_row
  ) && m_ins_col[$past(
      s_copy_sc
  )*`SL_COL_W+:`SL_COL_W] == $past(
      s_copy_col
  ) && m_ins_slot[$past(
      s_copy_sc
  )*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W] == `SL_RTN_SLOT_W'($past(
      s_copy_slot
  )));

  // The copy read's grant takes a read entry and reserves a write entry of requester 7
  a_copy_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_copy_ready |-> wq_total[s_copy_sc*WCW+:WCW] < `SL_WQ_DEPTH &&
      rq_total[s_copy_sc*RCW+:RCW] < `SL_RQ_DEPTH);

  a_grant_has_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) (grant[NP-1:0] & ~tokens_ok) == '0);

  a_wr_admit :
  assert property (@(posedge clk) disable iff (!rst_n) wr_admit == (grant[NP-1:0] & s_req_write));

  a_commit_at_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      qos_commit_ack |-> qos_commit_req && ptr_last);

  // The flop copy of the last-slot flag that times the queue settings
  a_ptr_last_copy :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_last_copy == ptr_last);

  // The slot table, weights, classes, frame length and scrub weight in force
  // change only with an acknowledged commit
  a_set_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !qos_commit_ack |=> $stable(qos_set));

  // A streaming slot whose owner is eligible goes to that owner
  a_stream_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(stream_owner & eligible[NP-1:0]) |-> grant == {1'b0, stream_owner & eligible[NP-1:0]});

  // A waiting scrub read keeps its line. It may be withdrawn, because clearing
  // RAS_CFG.SCRUB_EN drops an offer that was not yet granted.
  a_scrub_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_scrub_valid && !s_scrub_ready |=> !s_scrub_valid || $stable(
      {s_scrub_sc, s_scrub_bank, s_scrub_row, s_scrub_col}
  ));

  // Round robin. A requester with credit that is eligible in NR successive
  // decisions is granted in one of them: the decisions it has lost in a row
  // plus its distance from the last pick never pass NR - 1, because every
  // other pick lands between the two. The last pick is kept as the mask of
  // the requesters above it.
  localparam [3:0] LOST_MAX = NR - 1;
  localparam [10:0] HOLD_MAX = 11'd1023;

  wire [NR-1:0] below = ~wrr_above;
  wire [NR-1:0] candidate = eligible & has_credit;
  logic [3:0] below_count;
  logic [4*NR-1:0] distance;
  logic [4*NR-1:0] lost;
  logic [10:0] held;

  always_comb begin
    below_count = '0;
    for (int n = 0; n < NR; n++) below_count = below_count + 4'(below[n]);
    for (int n = 0; n < NR; n++) begin
      distance[4*n+:4] = (4'(n) >= below_count) ? 4'(n) - below_count : 4'(n) + 4'(NR) - below_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost <= '0;
      held <= '0;
    end else begin
      for (int n = 0; n < NR; n++) begin
        if (wrr_take) lost[4*n+:4] <= (candidate[n] && !grant[n]) ? lost[4*n+:4] + 4'd1 : 4'd0;
      end
      if (qos_commit_ack) held <= '0;
      else if (wrr_take) held <= wrr_waiting ? held + 11'd1 : 11'd0;
    end
  end

  a_rr_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) below[0] && ((below & (below + 1'b1)) == '0));
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      wrr_pick
  ) && ((wrr_pick & ~eligible) == '0));

  // A held round ends after at most HOLD_MAX decisions in a row, and is never
  // held while a requester with credit or a streaming port is eligible
  a_hold_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      held == {1'b0, wrr_hold_count} && held <= HOLD_MAX);
  a_hold_no_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) wrr_waiting |-> candidate == '0);
  a_hold_not_urgent :
  assert property (@(posedge clk) disable iff (!rst_n) wrr_waiting |-> (eligible & wrr_urgent) == '0);
  a_hold_no_pick :
  assert property (@(posedge clk) disable iff (!rst_n) wrr_hold |-> wrr_pick == '0);

  genvar p;
  genvar sc;
  genvar r;
  generate
    for (r = 0; r < NR; r = r + 1) begin : g_rr
      a_granted_within :
      assert property (@(posedge clk) disable iff (!rst_n)
          {1'b0, lost[4*r+:4]} + {1'b0, distance[4*r+:4]} <= {1'b0, LOST_MAX})
      else $error("sl_qos: requester %0d lost %0d decisions with credit", r, lost[4*r+:4]);
    end

    for (r = 0; r < NR; r = r + 1) begin : g_flags
      a_has_credit :
      assert property (@(posedge clk) disable iff (!rst_n)
          has_credit[r] == |credit[r*(`SL_WEIGHT_W+2)+:`SL_WEIGHT_W+2]);

      // A reload carries at most two weights of unused credit
      a_credit_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          credit[r*(`SL_WEIGHT_W+2)+:`SL_WEIGHT_W+2] <=
          {1'b0, weight[r*`SL_WEIGHT_W+:`SL_WEIGHT_W], 1'b0} +
          {2'b00, weight[r*`SL_WEIGHT_W+:`SL_WEIGHT_W]});

      a_has_weight :
      assert property (@(posedge clk) disable iff (!rst_n)
          has_weight[r] == |weight[r*`SL_WEIGHT_W+:`SL_WEIGHT_W]);
    end

    for (p = 0; p < NP; p = p + 1) begin : g_port
      a_tokens_copy :
      assert property (@(posedge clk) disable iff (!rst_n)
          tokens_ok[p] == |bucket_level[p*(`SL_BURST_TOK_W+8)+8+:`SL_BURST_TOK_W]);

      // Requests hold until accepted. The mapped fields follow a map written
      // while the controller is disabled.
      a_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_req_valid[p] && !s_req_ready[p] |=> s_req_valid[p] && $stable(
          {s_req_write[p], s_req_slot[p*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W],
           s_req_mask[p*`SL_MASK_W+:`SL_MASK_W], s_req_data[p*`SL_LINE_W+:`SL_LINE_W]}
      ) && (!$past(
          ctrl_enable
      ) || $stable(
          {s_req_sc[p], s_req_bank[p*`SL_BANK_W+:`SL_BANK_W],
           s_req_row[p*`SL_ROW_W+:`SL_ROW_W], s_req_col[p*`SL_COL_W+:`SL_COL_W]}
      )));

      // A grant never takes a port over its limit, counted over both subchannels
      a_rq_limit :
      assert property (@(posedge clk) disable iff (!rst_n)
          grant[p] && !s_req_write[p] |->
          {1'b0, rq_occupancy[p*RCW+:RCW]} + {1'b0, rq_occupancy[(NR+p)*RCW+:RCW]} <
          {1'b0, rq_limit[p*RCW+:RCW]});

      a_wq_limit :
      assert property (@(posedge clk) disable iff (!rst_n)
          grant[p] && s_req_write[p] |->
          {1'b0, wq_occupancy[p*WCW+:WCW]} + {1'b0, wq_occupancy[(NR+p)*WCW+:WCW]} <
          {1'b0, wq_limit[p*WCW+:WCW]});

      // The limit counters follow the queue counters
      a_rd_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_held[p*HRW+:HRW] ==
          {1'b0, rq_occupancy[p*RCW+:RCW]} + {1'b0, rq_occupancy[(NR+p)*RCW+:RCW]});

      a_wr_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_held[p*HWW+:HWW] ==
          {1'b0, wq_occupancy[p*WCW+:WCW]} + {1'b0, wq_occupancy[(NR+p)*WCW+:WCW]});
    end

    // Occupancy never above the queue size, which also catches a count below zero
    for (sc = 0; sc < `SL_NUM_SC; sc = sc + 1) begin : g_queue
      a_rq_total :
      assert property (@(posedge clk) disable iff (!rst_n) rq_total[sc*RCW+:RCW] <= `SL_RQ_DEPTH);

      a_wq_total :
      assert property (@(posedge clk) disable iff (!rst_n) wq_total[sc*WCW+:WCW] <= `SL_WQ_DEPTH);

      for (r = 0; r < NR; r = r + 1) begin : g_req
        a_rq_occupancy :
        assert property (@(posedge clk) disable iff (!rst_n)
            rq_occupancy[(sc*NR+r)*RCW+:RCW] <= `SL_RQ_DEPTH);

        a_wq_occupancy :
        assert property (@(posedge clk) disable iff (!rst_n)
            wq_occupancy[(sc*NR+r)*WCW+:WCW] <= `SL_WQ_DEPTH);
      end
    end
  endgenerate

endmodule
