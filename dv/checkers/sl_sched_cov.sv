// Functional coverage of the subchannel scheduler

`include "sl_defs.vh"

module sl_sched_cov (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               s_ins_valid,
    input logic                               s_ins_write,
    input logic                               s_ins_stream,
    input logic [                        1:0] ins_state,
    input logic                               ins_forward,
    input logic [           `SL_RQ_CNT_W-1:0] rq_count,
    input logic [           `SL_WQ_CNT_W-1:0] wq_count,
    input logic                               drain,
    input logic                               drain_start,
    input logic                               drain_stop,
    input logic [           `SL_WQ_CNT_W-1:0] wq_issuable,
    input logic [           `SL_WQ_CNT_W-1:0] wr_high,
    input logic [           `SL_WQ_CNT_W-1:0] wr_low,
    input logic                               wq_work,
    input logic                               read_pending,
    input logic                               aged_read_pending,
    input logic                               aged_write,
    input logic [           `SL_RQ_DEPTH-1:0] rq_valid,
    input logic [           `SL_RQ_DEPTH-1:0] rq_aged,
    input logic [           `SL_RQ_DEPTH-1:0] rq_stream,
    input logic [           `SL_RQ_DEPTH-1:0] rq_hit,
    input logic [`SL_RQ_DEPTH*`SL_BANK_W-1:0] rq_bank,
    input logic                               rfm_valid,
    input logic [             `SL_RANK_W-1:0] rfm_rank,
    input logic [               `SL_BA_W-1:0] rfm_ba,
    input logic                               rfm_done,
    input logic                               dec_rq,
    input logic [          `SL_ECC_RES_W-1:0] dec_result,
    input logic [         `SL_ERR_SYND_W-1:0] dec_synd,
    input logic                               dec_scrub,
    input logic                               dec_retried,
    input logic [             `SL_PORT_W-1:0] dec_port,
    input logic                               wdata_valid,
    input logic                               wdata_poison
);

  // Subchannel of this instance, from its place in the hierarchy
  int sc = -1;
  initial begin
    string path;
    path = $sformatf("%m");
    for (int i = 0; i + 6 < path.len(); i++) begin
      if (path.substr(i, i + 4) == "g_sc[") sc = path[i+5] - "0";
    end
  end

  typedef enum int {
    RQ_FULL,
    WQ_FULL,
    DRAIN_HIGH_WATERMARK,
    DRAIN_END_LOW_WATERMARK,
    DRAIN_END_AGED_READ,
    AGED_STREAM_READ,
    AGED_BEST_EFFORT_READ,
    AGED_WRITE,
    READ_ROW_HIT,
    READ_ROW_MISS,
    READ_ROW_CONFLICT,
    WRITE_ROW_HIT,
    WRITE_ROW_MISS,
    WRITE_ROW_CONFLICT,
    FORWARD_WHILE_DRAINING,
    RFM_ON_STREAM_HITS,
    STREAM_UE_FIRST_READ,
    STREAM_UE_RETRY,
    POISON_WRITE
  } sched_event_e;

  covergroup cg_sched with function sample (sched_event_e event_kind, int subchannel);
    cp_event: coverpoint event_kind {
      bins rq_full = {RQ_FULL};
      bins wq_full = {WQ_FULL};
      bins drain_high_watermark = {DRAIN_HIGH_WATERMARK};
      bins drain_end_low_watermark = {DRAIN_END_LOW_WATERMARK};
      bins drain_end_aged_read = {DRAIN_END_AGED_READ};
      bins aged_stream_read = {AGED_STREAM_READ};
      bins aged_best_effort_read = {AGED_BEST_EFFORT_READ};
      bins aged_write = {AGED_WRITE};
      bins read_row_hit = {READ_ROW_HIT};
      bins read_row_miss = {READ_ROW_MISS};
      bins read_row_conflict = {READ_ROW_CONFLICT};
      bins write_row_hit = {WRITE_ROW_HIT};
      bins write_row_miss = {WRITE_ROW_MISS};
      bins write_row_conflict = {WRITE_ROW_CONFLICT};
      bins forward_while_draining = {FORWARD_WHILE_DRAINING};
      bins rfm_on_stream_hits = {RFM_ON_STREAM_HITS};
      bins stream_ue_first_read = {STREAM_UE_FIRST_READ};
      bins stream_ue_retry = {STREAM_UE_RETRY};
      bins poison_write = {POISON_WRITE};
    }
    cp_sc: coverpoint subchannel {bins sc0 = {0}; bins sc1 = {1};}
    x_event_sc: cross cp_event, cp_sc;
  endgroup

  // Outcome of a read decode, corrected ones by device
  typedef enum int {
    CLEAN,
    CE_DEVICE0,
    CE_DEVICE1,
    CE_DEVICE2,
    CE_DEVICE3,
    CE_DEVICE4,
    CE_DEVICE5,
    CE_DEVICE6,
    CE_DEVICE7,
    CE_DEVICE8,
    CE_DEVICE9,
    MISADDRESSED,
    UNCORRECTABLE
  } ecc_outcome_e;

  typedef enum int {
    HOST_READ,
    RETRY,
    SCRUB
  } ecc_source_e;

  covergroup cg_ecc with function sample (ecc_outcome_e outcome, ecc_source_e source);
    cp_outcome: coverpoint outcome {
      bins clean = {CLEAN};
      bins ce_device0 = {CE_DEVICE0};
      bins ce_device1 = {CE_DEVICE1};
      bins ce_device2 = {CE_DEVICE2};
      bins ce_device3 = {CE_DEVICE3};
      bins ce_device4 = {CE_DEVICE4};
      bins ce_device5 = {CE_DEVICE5};
      bins ce_device6 = {CE_DEVICE6};
      bins ce_device7 = {CE_DEVICE7};
      bins ce_device8 = {CE_DEVICE8};
      bins ce_device9 = {CE_DEVICE9};
      bins misaddressed = {MISADDRESSED};
      bins uncorrectable = {UNCORRECTABLE};
    }
    cp_source: coverpoint source {
      bins host_read = {HOST_READ}; bins retry = {RETRY}; bins scrub = {SCRUB};
    }
    x_outcome_source: cross cp_outcome, cp_source;
  endgroup

  cg_sched sched_cg = new;
  cg_ecc   ecc_cg = new;

  // Symbol positions 2 to 9 hold data devices 0 to 7, positions 0 and 1 the check devices 8 and 9
  function automatic ecc_outcome_e outcome_of(logic [`SL_ECC_RES_W-1:0] result,
                                              logic [`SL_ERR_SYND_W-1:0] synd);
    int position = synd[27:24];
    if (result == `SL_ECC_OK) return CLEAN;
    if (result == `SL_ECC_UE) return UNCORRECTABLE;
    if (result == `SL_ECC_MISADDR) return MISADDRESSED;
    if (position >= 2 && position <= 9) return ecc_outcome_e'(CE_DEVICE0 + position - 2);
    if (position <= 1) return ecc_outcome_e'(CE_DEVICE8 + position);
    return UNCORRECTABLE;
  endfunction

  logic rq_full_seen = 0;
  logic wq_full_seen = 0;
  logic aged_stream_seen = 0;
  logic aged_be_seen = 0;
  logic aged_write_seen = 0;
  logic rfm_stream_seen = 0;

  wire [`SL_RQ_DEPTH-1:0] stream_hits = rq_valid & rq_stream & rq_hit;
  wire aged_stream = |(rq_valid & rq_aged & rq_stream);
  wire aged_be = |(rq_valid & rq_aged & ~rq_stream);
  logic rfm_on_stream;
  always_comb begin
    rfm_on_stream = 1'b0;
    for (int i = 0; i < `SL_RQ_DEPTH; i++) begin
      logic [`SL_BANK_W-1:0] bank;
      bank = rq_bank[i*`SL_BANK_W+:`SL_BANK_W];
      if (stream_hits[i] && bank[`SL_BANK_RANK] == rfm_rank && bank[`SL_BANK_BA] == rfm_ba) begin
        rfm_on_stream = rfm_valid;
      end
    end
  end

  // Rising edges of the levels, so that a long full spell counts once
  always @(posedge clk) begin
    if (!rst_n) begin
      rq_full_seen <= 1'b0;
      wq_full_seen <= 1'b0;
      aged_stream_seen <= 1'b0;
      aged_be_seen <= 1'b0;
      aged_write_seen <= 1'b0;
      rfm_stream_seen <= 1'b0;
    end else begin
      rq_full_seen <= rq_count == `SL_RQ_DEPTH;
      wq_full_seen <= wq_count == `SL_WQ_DEPTH;
      aged_stream_seen <= aged_stream;
      aged_be_seen <= aged_be;
      aged_write_seen <= aged_write;
      rfm_stream_seen <= rfm_on_stream;
      if (rq_count == `SL_RQ_DEPTH && !rq_full_seen) sched_cg.sample(RQ_FULL, sc);
      if (wq_count == `SL_WQ_DEPTH && !wq_full_seen) sched_cg.sample(WQ_FULL, sc);
      if (aged_stream && !aged_stream_seen) sched_cg.sample(AGED_STREAM_READ, sc);
      if (aged_be && !aged_be_seen) sched_cg.sample(AGED_BEST_EFFORT_READ, sc);
      if (aged_write && !aged_write_seen) sched_cg.sample(AGED_WRITE, sc);
      if (rfm_on_stream && !rfm_stream_seen) sched_cg.sample(RFM_ON_STREAM_HITS, sc);

      // Drains
      if (!drain && drain_start && read_pending && !aged_read_pending && !aged_write &&
          wq_issuable >= wr_high) begin
        sched_cg.sample(DRAIN_HIGH_WATERMARK, sc);
      end
      if (drain && drain_stop && wq_work && aged_read_pending) begin
        sched_cg.sample(DRAIN_END_AGED_READ, sc);
      end else if (drain && drain_stop && wq_work && wq_issuable <= wr_low) begin
        sched_cg.sample(DRAIN_END_LOW_WATERMARK, sc);
      end

      // Row state of a new entry
      if (s_ins_valid) begin
        case ({
          s_ins_write, ins_state
        })
          3'b011:  sched_cg.sample(READ_ROW_HIT, sc);
          3'b000:  sched_cg.sample(READ_ROW_MISS, sc);
          3'b010:  sched_cg.sample(READ_ROW_CONFLICT, sc);
          3'b111:  sched_cg.sample(WRITE_ROW_HIT, sc);
          3'b100:  sched_cg.sample(WRITE_ROW_MISS, sc);
          3'b110:  sched_cg.sample(WRITE_ROW_CONFLICT, sc);
          default: ;
        endcase
      end
      if (s_ins_valid && !s_ins_write && ins_forward && drain) begin
        sched_cg.sample(FORWARD_WHILE_DRAINING, sc);
      end

      // Decodes of the read queue
      if (dec_rq) begin
        ecc_cg.sample(outcome_of(dec_result, dec_synd),
                      dec_scrub ? SCRUB : (dec_retried ? RETRY : HOST_READ));
        if (!dec_scrub && dec_port < 4 &&
            (dec_result == `SL_ECC_UE || dec_result == `SL_ECC_MISADDR)) begin
          sched_cg.sample(dec_retried ? STREAM_UE_RETRY : STREAM_UE_FIRST_READ, sc);
        end
      end
      if (wdata_valid && wdata_poison) sched_cg.sample(POISON_WRITE, sc);
    end
  end

endmodule

bind sl_sched sl_sched_cov u_sched_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_ins_valid      (s_ins_valid),
    .s_ins_write      (s_ins_write),
    .s_ins_stream     (s_ins_stream),
    .ins_state        (ins_state),
    .ins_forward      (wq_ins_fwd),
    .rq_count         (rq_count),
    .wq_count         (wq_count),
    .drain            (drain_reg),
    .drain_start      (drain_start),
    .drain_stop       (drain_stop),
    .wq_issuable      (wq_issuable),
    .wr_high          (wr_high),
    .wr_low           (wr_low),
    .wq_work          (wq_work),
    .read_pending     (rq_read_pending),
    .aged_read_pending(rq_aged_pending),
    .aged_write       (wq_aged_write),
    .rq_valid         (u_rq.valid_reg),
    .rq_aged          (u_rq.aged_reg),
    .rq_stream        (u_rq.stream_reg),
    .rq_hit           (u_rq.hit_reg),
    .rq_bank          (u_rq.bank_reg),
    .rfm_valid        (s_rfm_valid),
    .rfm_rank         (s_rfm_rank),
    .rfm_ba           (s_rfm_ba),
    .rfm_done         (s_rfm_done),
    .dec_rq           (dec_rq),
    .dec_result       (s_dec_result),
    .dec_synd         (s_dec_synd),
    .dec_scrub        (rq_dec_scrub),
    .dec_retried      (rq_dec_retried),
    .dec_port         (rq_dec_port),
    .wdata_valid      (m_wdata_valid),
    .wdata_poison     (m_wdata_poison)
);
