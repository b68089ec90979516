// Scheduler cross-queue order
//
// Age order and bank equality between every read entry and every write entry,
// two flops per pair, written only when one of the two entries is written. A
// write entry written in the cycle of a read insert counts as the older of the
// two, because it finishes a scrub or copy read that came before. From the
// matrix and the per-entry state of the other queue we register one hold flop
// per entry, worked out a cycle ahead like the queues' own holds, so that the
// candidate paths see a single flop.

`include "sl_defs.vh"

module sl_sched_xq (
    input wire clk,
    input wire rst_n,

    // Read inserts
    input wire [`SL_RQ_DEPTH-1:0] rq_ins,
    input wire [  `SL_BANK_W-1:0] ins_bank,
    input wire [`SL_RQ_DEPTH-1:0] rq_ins_same,

    // Write entry writes: host or scrub write-back, and copy write
    input wire [          `SL_WQ_DEPTH-1:0] wq_host_write,
    input wire [          `SL_WQ_DEPTH-1:0] wq_cp_take,
    input wire                              ins_write,
    input wire [            `SL_BANK_W-1:0] wb_bank,
    input wire [`SL_REP_WIN*`SL_BANK_W-1:0] cp_dst_bank,
    input wire [         `SL_REP_WIN_W-1:0] cp_slot,

    // Entry banks
    input wire [`SL_RQ_DEPTH*`SL_BANK_W-1:0] rq_bank_flat,
    input wire [`SL_WQ_DEPTH*`SL_BANK_W-1:0] wq_bank_flat,

    // Per-entry state
    input wire [`SL_WQ_DEPTH-1:0] wq_drain_hit,
    input wire [`SL_WQ_DEPTH-1:0] wq_aged_pending,
    input wire [`SL_RQ_DEPTH-1:0] rq_pre_holder,
    input wire [`SL_RQ_DEPTH-1:0] rq_row_need,

    // Holds
    output reg [`SL_RQ_DEPTH-1:0] rq_wr_keep_reg,
    output reg [`SL_RQ_DEPTH-1:0] rq_wr_aged_reg,
    output reg [`SL_WQ_DEPTH-1:0] wq_rd_keep_reg,
    output reg [`SL_WQ_DEPTH-1:0] wq_rd_wait_reg
);

  localparam RN = `SL_RQ_DEPTH;
  localparam WN = `SL_WQ_DEPTH;

  // Bit i*WN+j: write j is older than read i and in the same bank, or read i
  // is older than write j and in the same bank
  reg [RN*WN-1:0] wr_older_reg;
  reg [RN*WN-1:0] rd_older_reg;

  genvar i;
  genvar j;
  genvar w;

  // Banks of this cycle's entry writes against the other queue's banks. Each
  // copy destination is compared, and the late slot only selects.
  wire [   WN-1:0] wq_written = wq_host_write | wq_cp_take;
  wire [   WN-1:0] ins_wq_eq;
  wire [   RN-1:0] wb_rq_eq;
  wire [   RN-1:0] host_rq_eq;
  wire [   RN-1:0] cp_rq_eq;
  wire [RN*`SL_REP_WIN-1:0] cp_rq_eq_slot;
  wire [`SL_REP_WIN-1:0] ins_cp_eq_slot;
  wire [`SL_REP_WIN-1:0] cp_keep_slot;
  wire [`SL_REP_WIN-1:0] cp_wait_slot;

  generate
    for (j = 0; j < WN; j = j + 1) begin : g_ins_eq
      assign ins_wq_eq[j] = ins_bank == wq_bank_flat[j*`SL_BANK_W+:`SL_BANK_W];
    end

    for (i = 0; i < RN; i = i + 1) begin : g_wr_eq
      wire [`SL_BANK_W-1:0] bank = rq_bank_flat[i*`SL_BANK_W+:`SL_BANK_W];

      assign wb_rq_eq[i]   = wb_bank == bank;
      assign host_rq_eq[i] = ins_write ? rq_ins_same[i] : wb_rq_eq[i];
      for (w = 0; w < `SL_REP_WIN; w = w + 1) begin : g_slot
        assign cp_rq_eq_slot[w*RN+i] = cp_dst_bank[w*`SL_BANK_W+:`SL_BANK_W] == bank;
      end
      assign cp_rq_eq[i] = cp_rq_eq_slot[cp_slot*RN+i];
    end

    for (w = 0; w < `SL_REP_WIN; w = w + 1) begin : g_cp_slot
      wire [RN-1:0] eq = cp_rq_eq_slot[w*RN+:RN];

      assign ins_cp_eq_slot[w] = ins_bank == cp_dst_bank[w*`SL_BANK_W+:`SL_BANK_W];
      assign cp_keep_slot[w]   = |(eq & rq_pre_holder);
      assign cp_wait_slot[w]   = |(eq & rq_row_need);
    end
  endgenerate

  // A read insert meets a write entry written in the same cycle only through
  // a scrub write-back or a copy write, never through a host write
  wire ins_wb_eq = ins_bank == wb_bank;
  wire ins_cp_eq = ins_cp_eq_slot[cp_slot];
  wire [WN-1:0] ins_row = (wq_host_write & {WN{ins_wb_eq}}) | (wq_cp_take & {WN{ins_cp_eq}}) |
                          (~wq_written & ins_wq_eq);

  // Pair flops
  generate
    for (i = 0; i < RN; i = i + 1) begin : g_row
      for (j = 0; j < WN; j = j + 1) begin : g_pair
        localparam P = i * WN + j;

        always @(posedge clk) begin
          if (!rst_n) begin
            wr_older_reg[P] <= 1'b0;
            rd_older_reg[P] <= 1'b0;
          end else if (rq_ins[i]) begin
            wr_older_reg[P] <= ins_row[j];
            rd_older_reg[P] <= 1'b0;
          end else if (wq_written[j]) begin
            wr_older_reg[P] <= 1'b0;
            rd_older_reg[P] <= wq_cp_take[j] ? cp_rq_eq[i] : host_rq_eq[i];
          end
        end
      end
    end
  endgenerate

  // Holds of a read: older drain hits on its bank, and older writes past
  // WR_CAP on its bank, which a drain may serve first. Every write is older
  // than an inserted read.
  wire ins_wr_keep = |(wq_drain_hit & ins_wq_eq);
  wire ins_wr_aged = |(wq_aged_pending & ins_wq_eq);
  wire [RN-1:0] rq_wr_keep_next;
  wire [RN-1:0] rq_wr_aged_next;

  generate
    for (i = 0; i < RN; i = i + 1) begin : g_rq_hold
      wire [WN-1:0] older = wr_older_reg[i*WN+:WN];

      assign rq_wr_keep_next[i] = rq_ins[i] ? ins_wr_keep : |(wq_drain_hit & older);
      assign rq_wr_aged_next[i] = rq_ins[i] ? ins_wr_aged : |(wq_aged_pending & older);
    end
  endgenerate

  // Holds of a write: older aged reads that hit the open row keep its PRE
  // off, and older aged reads that need the PRE hold its column commands.
  // Every read is older than a written write but the one inserted with it,
  // which is not valid yet.
  wire host_keep = |(rq_pre_holder & host_rq_eq);
  wire host_wait = |(rq_row_need & host_rq_eq);
  wire cp_keep = cp_keep_slot[cp_slot];
  wire cp_wait = cp_wait_slot[cp_slot];
  wire [WN-1:0] wq_rd_keep_next;
  wire [WN-1:0] wq_rd_wait_next;

  generate
    for (j = 0; j < WN; j = j + 1) begin : g_wq_hold
      wire [RN-1:0] column;

      for (i = 0; i < RN; i = i + 1) begin : g_bit
        assign column[i] = rd_older_reg[i*WN+j];
      end

      assign wq_rd_keep_next[j] = wq_host_write[j] ? host_keep :
                                  (wq_cp_take[j] ? cp_keep : |(rq_pre_holder & column));
      assign wq_rd_wait_next[j] = wq_host_write[j] ? host_wait :
                                  (wq_cp_take[j] ? cp_wait : |(rq_row_need & column));
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_wr_keep_reg <= {RN{1'b0}};
      rq_wr_aged_reg <= {RN{1'b0}};
      wq_rd_keep_reg <= {WN{1'b0}};
      wq_rd_wait_reg <= {WN{1'b0}};
    end else begin
      rq_wr_keep_reg <= rq_wr_keep_next;
      rq_wr_aged_reg <= rq_wr_aged_next;
      wq_rd_keep_reg <= wq_rd_keep_next;
      wq_rd_wait_reg <= wq_rd_wait_next;
    end
  end

endmodule
