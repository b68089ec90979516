// Scheduler read queue
//
// Sixty-four read entries in flops with their age order and the pick order
// derived from it. Each entry tracks whether its bank is open and whether the
// open row is its own, from the ACT and PRE of the previous cycle rather than
// by a per-cycle row compare. A read that matched a queued write at insertion
// waits for that write's line and is then forwarded, every other read goes to
// the DRAM and is freed at its decode.

`include "sl_defs.vh"

module sl_sched_rq (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`SL_AGE_W-1:0] now,
    input wire [`SL_AGE_W-1:0] stream_cap,
    input wire [`SL_AGE_W-1:0] be_cap,

    // Insert
    input  wire                      ins_valid,
    input  wire [    `SL_PORT_W-1:0] ins_port,
    input  wire                      ins_stream,
    input  wire [    `SL_BANK_W-1:0] ins_bank,
    input  wire [     `SL_ROW_W-1:0] ins_row,
    input  wire [     `SL_COL_W-1:0] ins_col,
    input  wire [`SL_RTN_SLOT_W-1:0] ins_slot,
    input  wire                      ins_fwd,
    input  wire [  `SL_WQ_IDX_W-1:0] ins_src,
    input  wire                      ins_open,
    input  wire                      ins_hit,
    output wire [  `SL_RQ_IDX_W-1:0] free_idx,
    output wire                      full,
    output wire                      empty,
    output wire [  `SL_RQ_DEPTH-1:0] valid_vec,

    // Line compare for a write insert
    input  wire [  `SL_FOLD_W-1:0] cam_line,
    output wire [`SL_RQ_DEPTH-1:0] cam_hold,
    input  wire                    hold_set,

    // Issued commands, the row command of the previous cycle
    input wire                    rd_issue,
    input wire [`SL_RQ_IDX_W-1:0] rd_issue_idx,
    input wire                    last_act,
    input wire                    last_pre,
    input wire [  `SL_BANK_W-1:0] last_bank,
    input wire [   `SL_ROW_W-1:0] last_row,

    // Decode
    input  wire                      dec_valid,
    input  wire [  `SL_RQ_IDX_W-1:0] dec_idx,
    input  wire                      dec_bad,
    input  wire                      retry_en,
    input  wire                      retry_hold,
    output reg                       retry_paused_reg,
    output reg                       retry_rh_reg,
    output wire [    `SL_PORT_W-1:0] dec_port,
    output wire [`SL_RTN_SLOT_W-1:0] dec_slot,
    output wire                      dec_scrub,
    output wire                      dec_retried,
    output wire                      dec_final,
    output wire                      dec_expected,
    output wire [  `SL_RQ_DEPTH-1:0] done_vec,

    // Forward
    input  wire [  `SL_WQ_DEPTH-1:0] wq_merged,
    output wire                      fwd_ready,
    output wire [  `SL_RQ_IDX_W-1:0] fwd_idx,
    output wire [  `SL_WQ_IDX_W-1:0] fwd_src,
    output wire                      fwd_scrub,
    input  wire                      fwd_launch,
    input  wire                      fwd_done,
    input  wire [  `SL_RQ_IDX_W-1:0] fwd_done_idx,
    output wire [    `SL_PORT_W-1:0] fwd_done_port,
    output wire [`SL_RTN_SLOT_W-1:0] fwd_done_slot,
    output wire                      fwd_done_scrub,

    // Aggressor hold feedback
    input wire                     agg_set,
    input wire [ `SL_RQ_IDX_W-1:0] agg_set_idx,
    input wire [`SL_NUM_BANKS-1:0] rh_agg_valid,

    // Victim refresh handed over by row-hammer control
    input wire                     vr_valid,
    input wire [`SL_NUM_BANKS-1:0] vr_hot,

    // Row pick in stage 2 this cycle
    input wire                  row_live,
    input wire [`SL_BANK_W-1:0] row_live_bank,
    input wire                  row_live_act,

    // Bank state
    input wire [`SL_NUM_BANKS-1:0] bank_act_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_act_held,
    input wire [`SL_NUM_BANKS-1:0] bank_rd_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_pre_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_block,
    input wire [`SL_NUM_BANKS-1:0] bank_refresh,
    input wire [`SL_NUM_BANKS-1:0] bank_hit,
    input wire [`SL_NUM_BANKS-1:0] bank_agg_passed,
    input wire [`SL_NUM_BANKS-1:0] bank_agg_full,
    input wire [`SL_NUM_BANKS-1:0] bank_rd_near,

    // Holds by older writes
    input wire [`SL_RQ_DEPTH-1:0] wr_keep,
    input wire [`SL_RQ_DEPTH-1:0] wr_aged,

    // Candidates
    output wire [             `SL_RQ_DEPTH-1:0] col_cand,
    output wire [             `SL_RQ_DEPTH-1:0] drain_keep,
    output wire [             `SL_RQ_DEPTH-1:0] row_cand,
    output wire [`SL_RQ_DEPTH*`SL_RQ_DEPTH-1:0] beaten_by,
    output wire [             `SL_RQ_DEPTH-1:0] retried_vec,
    output wire [  `SL_RQ_DEPTH*`SL_BANK_W-1:0] bank_flat,
    output wire [   `SL_RQ_DEPTH*`SL_ROW_W-1:0] row_flat,
    output wire [   `SL_RQ_DEPTH*`SL_COL_W-1:0] col_flat,
    output wire [             `SL_RQ_DEPTH-1:0] open_vec,
    output wire [             `SL_RQ_DEPTH-1:0] exempt_vec,
    output reg  [            `SL_NUM_BANKS-1:0] hit_bank_reg,
    output reg  [            `SL_NUM_BANKS-1:0] stream_bank_reg,
    output reg                                  read_pending_reg,
    output reg                                  aged_pending_reg,
    output reg                                  urgent_pending_reg,
    output reg                                  be_aged_pending_reg,
    output reg  [            `SL_NUM_BANKS-1:0] urgent_bank_reg,
    output reg  [            `SL_NUM_BANKS-1:0] urgent_held_reg,
    output reg  [            `SL_NUM_BANKS-1:0] vr_clear_reg,
    input  wire                                 drain_end,
    output reg                                  after_drain_reg,
    output reg                                  be_after_drain_reg,
    output wire [             `SL_RQ_CNT_W-1:0] count,

    // Per-entry state towards the write queue's holds
    output wire [`SL_RQ_DEPTH-1:0] ins_vec,
    output wire [`SL_RQ_DEPTH-1:0] ins_same,
    output wire [`SL_RQ_DEPTH-1:0] pre_holder,
    output wire [`SL_RQ_DEPTH-1:0] row_need
);

  localparam N = `SL_RQ_DEPTH;

  localparam [1:0] ST_FWD = 2'd0;
  localparam [1:0] ST_FWD_GO = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_ISSUED = 2'd3;

  // Entry state
  reg     [               N-1:0] valid_reg;
  reg     [             2*N-1:0] state_reg;
  reg     [               N-1:0] retried_reg;
  reg     [               N-1:0] stream_reg;
  reg     [               N-1:0] scrub_reg;
  reg     [               N-1:0] holder_reg;
  reg     [               N-1:0] aged_reg;
  reg     [               N-1:0] hit_reg;
  reg     [               N-1:0] open_reg;
  reg     [               N-1:0] agg_block_reg;
  reg     [               N-1:0] src_merged_reg;
  reg     [    N*`SL_BANK_W-1:0] bank_reg;
  reg     [     N*`SL_ROW_W-1:0] row_reg;
  reg     [     N*`SL_COL_W-1:0] col_reg;
  reg     [    N*`SL_PORT_W-1:0] port_reg;
  reg     [N*`SL_RTN_SLOT_W-1:0] slot_reg;
  reg     [     N*`SL_AGE_W-1:0] arrival_reg;
  reg     [  N*`SL_WQ_IDX_W-1:0] src_reg;
  reg     [       N*(N-1)/2-1:0] pair_older_reg;
  reg     [       N*(N-1)/2-1:0] same_bank_reg;
  reg     [    `SL_RQ_CNT_W-1:0] count_reg;

  wire    [               N-1:0] needs_rd;
  wire    [               N-1:0] wait_vec;
  wire    [               N-1:0] act_held;
  wire    [               N-1:0] rd_cand;
  wire    [               N-1:0] row_taken;
  wire    [               N-1:0] urgent;
  wire    [               N-1:0] top;
  wire    [               N-1:0] aged_stream;
  wire    [               N-1:0] exempt;
  wire    [               N-1:0] fwd_rdy;
  wire    [               N-1:0] free_vec;
  wire    [               N-1:0] fwd_done_vec;
  wire                           ins_take;
  wire                           dec_retry;
  wire    [               N-1:0] retry_going;
  wire    [               N-1:0] open_now;
  wire    [               N-1:0] hit_now;

  wire    [               N-1:0] free_hot;
  wire    [               N-1:0] fwd_hot;
  reg     [               N-1:0] fwd_pick_reg;
  reg     [    `SL_WQ_IDX_W-1:0] fwd_src_reg;
  reg                            fwd_scrub_reg;
  wire    [    `SL_WQ_IDX_W-1:0] fwd_src_comb;
  wire    [    `SL_RQ_IDX_W-1:0] free_idx_comb;
  wire    [    `SL_RQ_IDX_W-1:0] fwd_idx_comb;
  reg     [   `SL_NUM_BANKS-1:0] hit_bank_comb;
  reg     [   `SL_NUM_BANKS-1:0] stream_bank_comb;
  reg     [   `SL_NUM_BANKS-1:0] urgent_bank_comb;
  reg     [   `SL_NUM_BANKS-1:0] urgent_held_comb;
  reg     [   `SL_NUM_BANKS-1:0] vr_marked_comb;

  integer                        k;
  genvar i;

  // Free entry and forward selection, lowest index first
  wire                    free_any;
  wire [`SL_RQ_IDX_W-1:0] fwd_first_idx;
  wire                    fwd_any;
  wire [           N-1:0] fwd_pick_hot;
  wire                    fwd_pick_any;

  sl_lowest_one #(
      .WIDTH  (N),
      .INDEX_W(`SL_RQ_IDX_W)
  ) u_free (
      .vec   (~valid_reg),
      .onehot(free_hot),
      .index (free_idx_comb),
      .valid (free_any)
  );

  sl_lowest_one #(
      .WIDTH  (N),
      .INDEX_W(`SL_RQ_IDX_W)
  ) u_fwd (
      .vec   (fwd_rdy),
      .onehot(fwd_hot),
      .index (fwd_first_idx),
      .valid (fwd_any)
  );

  sl_lowest_one #(
      .WIDTH  (N),
      .INDEX_W(`SL_RQ_IDX_W),
      .ONE_HOT(1)
  ) u_fwd_idx (
      .vec   (fwd_pick_reg),
      .onehot(fwd_pick_hot),
      .index (fwd_idx_comb),
      .valid (fwd_pick_any)
  );

  wire unused_lowest = &{1'b0, fwd_first_idx, fwd_any, fwd_pick_hot, fwd_pick_any};

  assign free_idx = free_idx_comb;
  assign full = ~free_any;
  assign empty = ~|valid_reg;
  assign valid_vec = valid_reg;
  assign count = count_reg;
  assign ins_take = ins_valid & ~full;
  assign ins_vec = ins_take ? free_hot : {N{1'b0}};
  // The forward is chosen a cycle ahead, so an entry launched in this cycle is
  // not chosen again and forwards leave at most every other cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_pick_reg  <= {N{1'b0}};
      fwd_src_reg   <= {`SL_WQ_IDX_W{1'b0}};
      fwd_scrub_reg <= 1'b0;
    end else begin
      fwd_pick_reg  <= fwd_launch ? {N{1'b0}} : fwd_hot;
      fwd_src_reg   <= fwd_src_comb;
      fwd_scrub_reg <= |(fwd_hot & scrub_reg);
    end
  end

  assign fwd_ready = |(fwd_pick_reg & fwd_rdy);
  assign fwd_idx   = fwd_idx_comb;
  assign fwd_src   = fwd_src_reg;
  assign fwd_scrub = fwd_scrub_reg;

  genvar b;
  generate
    for (b = 0; b < `SL_WQ_IDX_W; b = b + 1) begin : g_fwd_src
      wire [N-1:0] column;
      for (i = 0; i < N; i = i + 1) begin : g_entry_bit
        assign column[i] = src_reg[i*`SL_WQ_IDX_W+b];
      end
      assign fwd_src_comb[b] = |(fwd_hot & column);
    end
  endgenerate

  // Decode lookup
  assign dec_port = port_reg[dec_idx*`SL_PORT_W+:`SL_PORT_W];
  assign dec_slot = slot_reg[dec_idx*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W];
  assign dec_scrub = scrub_reg[dec_idx];
  assign dec_retried = retried_reg[dec_idx];
  assign dec_expected = valid_reg[dec_idx] & (state_reg[dec_idx*2+:2] == ST_ISSUED);
  assign dec_retry = dec_bad & retry_en & ~retried_reg[dec_idx] & ~scrub_reg[dec_idx];
  assign dec_final = ~dec_retry;
  assign done_vec = (dec_valid & ~dec_retry) ? ({{(N - 1) {1'b0}}, 1'b1} << dec_idx) : {N{1'b0}};

  assign fwd_done_vec = fwd_done ? ({{(N - 1) {1'b0}}, 1'b1} << fwd_done_idx) : {N{1'b0}};
  assign fwd_done_port = port_reg[fwd_done_idx*`SL_PORT_W+:`SL_PORT_W];
  assign fwd_done_slot = slot_reg[fwd_done_idx*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W];
  assign fwd_done_scrub = scrub_reg[fwd_done_idx];
  assign free_vec = done_vec | fwd_done_vec;

  // Bank legality with the maintenance block folded in, so that every entry
  // selects one bit per command by its bank
  wire [`SL_NUM_BANKS-1:0] bank_col_ok = bank_rd_ok & ~bank_block;
  wire [`SL_NUM_BANKS-1:0] bank_act_free = bank_act_ok & ~bank_block;
  wire [`SL_NUM_BANKS-1:0] bank_pre_any = bank_pre_ok & ~bank_block;
  wire [`SL_NUM_BANKS-1:0] bank_pre_free = bank_pre_ok & ~bank_block & ~bank_hit;
  wire [`SL_NUM_BANKS-1:0] bank_in_use = ~bank_block & ~bank_refresh;

  // The bank of a waiting urgent streaming read takes no command of a read
  // that is neither urgent nor a retry
  wire [`SL_NUM_BANKS-1:0] bank_low_ok = ~urgent_bank_reg;
  wire [`SL_NUM_BANKS-1:0] bank_near_free = bank_rd_near & ~bank_block;

  // Holds between entries, one flop each, worked out a cycle ahead
  reg [N-1:0] pre_hold_reg;
  reg [N-1:0] rd_hold_reg;
  reg [N-1:0] rank_hold_reg;
  reg [N-1:0] agg_room_reg;
  reg [N-1:0] agg_fresh_reg;
  wire [N-1:0] aged_next;
  wire [N-1:0] top_next;
  wire [N-1:0] agg_held;

  // Per-entry candidates and compares
  generate
    for (i = 0; i < N; i = i + 1) begin : g_entry
      wire [`SL_BANK_W-1:0] bank = bank_reg[i*`SL_BANK_W+:`SL_BANK_W];
      wire [ `SL_ROW_W-1:0] row = row_reg[i*`SL_ROW_W+:`SL_ROW_W];
      wire [ `SL_COL_W-1:0] col = col_reg[i*`SL_COL_W+:`SL_COL_W];
      wire [ `SL_AGE_W-1:0] waited = now - arrival_reg[i*`SL_AGE_W+:`SL_AGE_W];
      wire [ `SL_AGE_W-1:0] cap = stream_reg[i] ? stream_cap : be_cap;
      wire [           1:0] state = state_reg[i*2+:2];
      wire                  free_now = rd_issue & (rd_issue_idx == i);
      wire                  last_here = last_bank == bank;
      wire                  last_act_here = last_act & last_here;

      // Bank state with the previous cycle's row command applied
      assign open_now[i] = (last_act & last_here) | (open_reg[i] & ~(last_pre & last_here));
      assign hit_now[i]  = (last_act & last_here) ? (last_row == row) :
                           (hit_reg[i] & ~(last_pre & last_here));

      assign wait_vec[i] = valid_reg[i] & (state == ST_WAIT);
      assign act_held[i] = bank_act_held[bank];
      assign needs_rd[i] = wait_vec[i] & (retried_reg[i] | ~retry_hold);
      assign retry_going[i] = wait_vec[i] & retried_reg[i] & bank_in_use[bank];
      assign urgent[i] = aged_reg[i] | retried_reg[i];
      assign aged_stream[i] = aged_reg[i] & stream_reg[i];
      assign top[i] = aged_stream[i] | retried_reg[i];
      assign exempt[i] = aged_stream[i] & agg_room_reg[i] &
                         (agg_fresh_reg[i] | (vr_valid & ~vr_hot[bank]));
      assign agg_held[i] = agg_block_reg[i] & ~exempt[i];
      assign rd_cand[i] = needs_rd[i] & hit_now[i] & bank_col_ok[bank] & ~rd_hold_reg[i] &
                          ~rank_hold_reg[i] & (top[i] | bank_low_ok[bank]);
      assign row_taken[i] = row_live & ((row_live_bank == bank) |
                            (row_live_act & ~open_now[i] &
                             (row_live_bank[`SL_BANK_RANK] == bank[`SL_BANK_RANK])));
      // An urgent streaming read is not held by an aggressor row. No PRE goes
      // to the bank of the previous cycle's ACT, whose new row hits the bank
      // summaries do not show yet.
      assign row_cand[i] = needs_rd[i] & ~row_taken[i] & (top[i] | bank_low_ok[bank]) &
                           (open_now[i] ?
                           (~hit_now[i] & ~last_act_here &
                            (urgent[i] ? (bank_pre_any[bank] & ~pre_hold_reg[i] & ~wr_keep[i]) :
                                        bank_pre_free[bank])) :
                           (bank_act_free[bank] & (~agg_block_reg[i] | exempt[i])));
      assign fwd_rdy[i] = valid_reg[i] & (state == ST_FWD) & src_merged_reg[i];
      assign cam_hold[i] = valid_reg[i] & ((state == ST_WAIT) | (state == ST_ISSUED)) &
                           ({bank, row, col} == cam_line);
      assign ins_same[i] = ins_bank == bank;

      // Class of the next cycle, so that a read holds others from its first
      // cycle of urgency. An entry inserted in this cycle takes the insert's
      // holds below instead. A read that becomes a retry in this cycle is
      // seen as one a cycle later, which keeps the decode off these flops.
      assign aged_next[i] = aged_reg[i] | (valid_reg[i] & (waited >= cap));
      assign top_next[i] = (aged_next[i] & stream_reg[i]) | retried_reg[i];

      // The aggressor pass terms of the bank, a cycle late. They change only
      // through an ACT to the bank, which keeps it open for tRAS, or when the
      // aggressor clears, which also clears agg_block_reg.
      always @(posedge clk) begin
        if (!rst_n) begin
          agg_room_reg[i]  <= 1'b0;
          agg_fresh_reg[i] <= 1'b0;
        end else begin
          agg_room_reg[i]  <= ~bank_agg_full[bank];
          agg_fresh_reg[i] <= ~bank_agg_passed[bank];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[i]      <= 1'b0;
          state_reg[i*2+:2] <= ST_WAIT;
          retried_reg[i]    <= 1'b0;
          stream_reg[i]     <= 1'b0;
          scrub_reg[i]      <= 1'b0;
          holder_reg[i]     <= 1'b0;
          aged_reg[i]       <= 1'b0;
          hit_reg[i]        <= 1'b0;
          open_reg[i]       <= 1'b0;
          agg_block_reg[i]  <= 1'b0;
          src_merged_reg[i] <= 1'b0;
        end else if (ins_vec[i]) begin
          valid_reg[i]                               <= 1'b1;
          state_reg[i*2+:2]                          <= ins_fwd ? ST_FWD : ST_WAIT;
          retried_reg[i]                             <= 1'b0;
          stream_reg[i]                              <= ins_stream;
          scrub_reg[i]                               <= (ins_port == `SL_REQ_SCRUB);
          holder_reg[i]                              <= 1'b0;
          aged_reg[i]                                <= 1'b0;
          hit_reg[i]                                 <= ins_hit;
          open_reg[i]                                <= ins_open;
          agg_block_reg[i]                           <= 1'b0;
          src_merged_reg[i]                          <= 1'b0;
          bank_reg[i*`SL_BANK_W+:`SL_BANK_W]         <= ins_bank;
          row_reg[i*`SL_ROW_W+:`SL_ROW_W]            <= ins_row;
          col_reg[i*`SL_COL_W+:`SL_COL_W]            <= ins_col;
          port_reg[i*`SL_PORT_W+:`SL_PORT_W]         <= ins_port;
          slot_reg[i*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W] <= ins_slot;
          arrival_reg[i*`SL_AGE_W+:`SL_AGE_W]        <= now;
          src_reg[i*`SL_WQ_IDX_W+:`SL_WQ_IDX_W]      <= ins_src;
        end else begin
          if (free_vec[i]) begin
            valid_reg[i] <= 1'b0;
          end else if (dec_valid & (dec_idx == i)) begin
            state_reg[i*2+:2] <= ST_WAIT;
            retried_reg[i]    <= 1'b1;
          end else if (free_now) begin
            state_reg[i*2+:2] <= ST_ISSUED;
          end else if (fwd_launch & fwd_pick_reg[i]) begin
            state_reg[i*2+:2] <= ST_FWD_GO;
          end

          if (hold_set & cam_hold[i]) holder_reg[i] <= 1'b1;
          if (valid_reg[i] & (waited >= cap)) aged_reg[i] <= 1'b1;

          open_reg[i] <= open_now[i];
          hit_reg[i]  <= hit_now[i];

          if (agg_set & (agg_set_idx == i)) begin
            agg_block_reg[i] <= 1'b1;
          end else if (!rh_agg_valid[bank]) begin
            agg_block_reg[i] <= 1'b0;
          end

          // The source write stays merged until this read has been forwarded from it
          src_merged_reg[i] <= wq_merged[src_reg[i*`SL_WQ_IDX_W+:`SL_WQ_IDX_W]];
        end
      end
    end
  endgenerate

  // Age order and bank equality, one flop each per pair of entries. Bit (i, j)
  // with i < j of the age order is set when j is the older of the two. Both
  // are written only by an insert of i or j.
  genvar j;
  generate
    for (i = 0; i < N - 1; i = i + 1) begin : g_pair_row
      for (j = i + 1; j < N; j = j + 1) begin : g_pair
        localparam integer P = i * (2 * N - i - 1) / 2 + j - i - 1;

        always @(posedge clk) begin
          if (!rst_n) begin
            pair_older_reg[P] <= 1'b0;
            same_bank_reg[P]  <= 1'b0;
          end else if (ins_vec[i]) begin
            pair_older_reg[P] <= 1'b1;
            same_bank_reg[P]  <= ins_same[j];
          end else if (ins_vec[j]) begin
            pair_older_reg[P] <= 1'b0;
            same_bank_reg[P]  <= ins_same[i];
          end
        end
      end
    end
  endgenerate

  // Urgent streaming reads waiting for their RD, and those held by their
  // aggressor row
  wire [N-1:0] urgent_wait = wait_vec & aged_stream & ~retried_reg;
  wire [N-1:0] urgent_held = urgent_wait & agg_block_reg & ~hit_now & ~exempt;
  wire [N-1:0] urgent_unheld = urgent_wait & ~urgent_held;

  // Holds between entries. Entry j holds entry i only if j goes first: j is
  // older, or j is urgent or a retry and i is neither. A retry is held only
  // by retries, because every other read waits for the retries to issue.
  //  - PRE hold: an urgent read or retry, or a read past its age cap on a
  //    bank without urgent reads, that hits the open row keeps the PRE of an
  //    older-ranked read off. A read that its aggressor row holds has no use
  //    for the PRE, so every such hit keeps it off.
  //  - RD hold: an urgent read or retry that waits for its PRE keeps the RDs
  //    of the reads behind it off its bank, unless its aggressor row holds it.
  //  - Rank hold: an urgent read or retry that hits its open row outside
  //    maintenance keeps the RDs of the reads behind it off the other rank
  //    while such an RD would push back its own.
  // An inserted entry is the youngest and neither urgent nor a retry.
  wire [N-1:0] rd_blocker;
  wire [N-1:0] rank_blocker;
  wire [N-1:0] pre_hold_next;
  wire [N-1:0] rd_hold_next;
  wire [N-1:0] rank_hold_next;
  wire [N-1:0] held_younger_next;
  reg  [N-1:0] held_younger_reg;

  // Every other entry is older than an inserted one
  wire [N-1:0] ins_other_rank;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_ins_rank
      assign ins_other_rank[i] = ins_bank[`SL_BANK_RANK] != bank_reg[i*`SL_BANK_W+`SL_BANK_RANK];
    end
  endgenerate

  wire ins_pre_hold = |(ins_same & pre_holder);
  wire ins_rd_hold = |(ins_same & rd_blocker);
  wire ins_rank_hold = |(ins_other_rank & rank_blocker);

  generate
    for (i = 0; i < N; i = i + 1) begin : g_holder
      wire [`SL_BANK_W-1:0] bank = bank_reg[i*`SL_BANK_W+:`SL_BANK_W];

      assign pre_holder[i] = wait_vec[i] & hit_now[i] &
                             (top[i] | (aged_reg[i] & bank_low_ok[bank]));
      assign rd_blocker[i] = wait_vec[i] & top_next[i] & ~hit_now[i] & ~agg_held[i];
      assign rank_blocker[i] = wait_vec[i] & top_next[i] & hit_now[i] & bank_near_free[bank] &
                               ~rd_hold_reg[i];

      // A read past its age cap that needs the PRE or the ACT of its bank and
      // can go on. The write queue holds the WRs, merge reads and ACTs of
      // younger writes to the bank meanwhile. A younger write's ACT right
      // after the read's PRE would otherwise take the row back in a drain,
      // and the read would close it again before the write's held WR.
      assign row_need[i] = wait_vec[i] & ~retry_hold & aged_reg[i] & ~hit_now[i] & ~agg_held[i] &
                           (open_now[i] | ~act_held[i]) & bank_in_use[bank] & bank_low_ok[bank];
    end

    for (i = 0; i < N; i = i + 1) begin : g_hold
      wire [`SL_BANK_W-1:0] bank = bank_reg[i*`SL_BANK_W+:`SL_BANK_W];
      wire handed = vr_valid & vr_hot[bank];
      wire [N-1:0] older;
      wire [N-1:0] younger;
      wire [N-1:0] same;
      wire [N-1:0] other_rank;

      for (j = 0; j < N; j = j + 1) begin : g_pair_bit
        if (i == j) begin : g_self
          assign older[j] = 1'b0;
          assign younger[j] = 1'b0;
          assign same[j] = 1'b0;
          assign other_rank[j] = 1'b0;
        end else begin : g_other
          localparam integer LO = (i < j) ? i : j;
          localparam integer HI = (i < j) ? j : i;
          localparam integer P = LO * (2 * N - LO - 1) / 2 + HI - LO - 1;
          assign older[j] = (i < j) ? pair_older_reg[P] : ~pair_older_reg[P];
          assign younger[j] = ~older[j];
          assign same[j] = same_bank_reg[P];
          assign other_rank[j] = bank[`SL_BANK_RANK] != bank_reg[j*`SL_BANK_W+`SL_BANK_RANK];
        end
      end

      wire [N-1:0] allowed = retried_reg[i] ? retried_reg : {N{1'b1}};
      wire [N-1:0] ahead = older | {N{~top_next[i]}};
      wire pre_hold = |(same & allowed & pre_holder & (older |{N{agg_held[i]}}));
      wire rd_hold = |(same & allowed & ahead & rd_blocker);
      wire rank_hold = |(other_rank & allowed & ahead & rank_blocker);

      assign pre_hold_next[i] = ins_vec[i] ? ins_pre_hold : pre_hold;
      assign rd_hold_next[i] = ins_vec[i] ? ins_rd_hold : rd_hold;
      assign rank_hold_next[i] = ins_vec[i] ? ins_rank_hold : rank_hold;

      // A younger urgent read that its aggressor row holds, on this bank or
      // anywhere while the victim refresh of this bank is handed over
      assign held_younger_next[i] = ~ins_vec[i] & |(younger & urgent_held & (same |{N{handed}}));
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      pre_hold_reg     <= {N{1'b0}};
      rd_hold_reg      <= {N{1'b0}};
      rank_hold_reg    <= {N{1'b0}};
      held_younger_reg <= {N{1'b0}};
    end else begin
      pre_hold_reg     <= pre_hold_next;
      rd_hold_reg      <= rd_hold_next;
      rank_hold_reg    <= rank_hold_next;
      held_younger_reg <= held_younger_next;
    end
  end

  // Pick order. Entry j beats entry i when its class is higher, or when the
  // class is the same and j is older. The classes are, from the highest,
  // urgent streaming reads and retries, best-effort reads past their cap,
  // streaming and best effort, all from flops, so the age pick needs no
  // class select on its candidate path.
  wire [2*N-1:0] level;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_level
      assign level[2*i+:2] = top[i] ? 2'd3 : (aged_reg[i] ? 2'd2 : (stream_reg[i] ? 2'd1 : 2'd0));
    end
  endgenerate

  generate
    for (i = 0; i < N; i = i + 1) begin : g_order_row
      for (j = 0; j < N; j = j + 1) begin : g_order
        if (i == j) begin : g_self
          assign beaten_by[i*N+j] = 1'b0;
        end else begin : g_other
          localparam integer LO = (i < j) ? i : j;
          localparam integer HI = (i < j) ? j : i;
          localparam integer P = LO * (2 * N - LO - 1) / 2 + HI - LO - 1;
          wire j_older = (i < j) ? pair_older_reg[P] : ~pair_older_reg[P];
          wire j_higher = level[2*j+:2] > level[2*i+:2];
          wire same = level[2*j+:2] == level[2*i+:2];
          assign beaten_by[i*N+j] = j_higher | (same & j_older);
        end
      end
    end
  endgenerate

  // Candidates
  assign col_cand    = rd_cand;
  assign drain_keep  = holder_reg | retried_reg;
  assign retried_vec = retried_reg;
  assign bank_flat  = bank_reg;
  assign row_flat   = row_reg;
  assign col_flat   = col_reg;
  assign open_vec   = open_now;
  assign exempt_vec = exempt;

  // Victim refresh waits. When an urgent read on bank X is first held by its
  // aggressor after the pass, the urgent reads of X that are older than a
  // held read and not held themselves are marked, and the victim refresh of X
  // waits only for their RDs. Reads that turn urgent later do not extend the
  // wait, which would otherwise last as long as other streams keep urgent
  // reads on X, and younger reads do not either, because they follow the held
  // read in age order and would each take a row cycle of X. The victim
  // refresh that is handed over while a read is held anywhere is marked the
  // same way, because the held read's own pair can only follow it.
  wire [N-1:0] vr_mark_next;
  reg [N-1:0] vr_mark_reg;
  reg [`SL_NUM_BANKS-1:0] vr_snap_reg;

  wire [`SL_NUM_BANKS-1:0] vr_snap_set = ~vr_snap_reg & rh_agg_valid &
      (urgent_held_reg | (vr_hot & {`SL_NUM_BANKS{vr_valid & |urgent_held_reg}}));
  wire [`SL_NUM_BANKS-1:0] vr_snap_next = (vr_snap_reg | vr_snap_set) & rh_agg_valid;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_vr_mark
      wire [`SL_BANK_W-1:0] bank = bank_reg[i*`SL_BANK_W+:`SL_BANK_W];

      assign vr_mark_next[i] = urgent_unheld[i] & ((vr_mark_reg[i] & vr_snap_reg[bank]) |
                                                   (vr_snap_set[bank] & held_younger_reg[i]));

      always @(posedge clk) begin
        if (!rst_n) vr_mark_reg[i] <= 1'b0;
        else vr_mark_reg[i] <= vr_mark_next[i];
      end
    end
  endgenerate

  // Bank summaries
  always @* begin
    hit_bank_comb    = {`SL_NUM_BANKS{1'b0}};
    stream_bank_comb = {`SL_NUM_BANKS{1'b0}};
    urgent_bank_comb = {`SL_NUM_BANKS{1'b0}};
    urgent_held_comb = {`SL_NUM_BANKS{1'b0}};
    vr_marked_comb   = {`SL_NUM_BANKS{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      if (valid_reg[k] && (state_reg[k*2+:2] == ST_WAIT) && hit_now[k]) begin
        hit_bank_comb[bank_reg[k*`SL_BANK_W+:`SL_BANK_W]] = 1'b1;
      end
      if (valid_reg[k] && (state_reg[k*2+:2] == ST_WAIT) && stream_reg[k]) begin
        stream_bank_comb[bank_reg[k*`SL_BANK_W+:`SL_BANK_W]] = 1'b1;
      end
      if (urgent_wait[k]) begin
        urgent_bank_comb[bank_reg[k*`SL_BANK_W+:`SL_BANK_W]] = 1'b1;
      end
      if (urgent_held[k]) begin
        urgent_held_comb[bank_reg[k*`SL_BANK_W+:`SL_BANK_W]] = 1'b1;
      end
      if (vr_mark_next[k]) begin
        vr_marked_comb[bank_reg[k*`SL_BANK_W+:`SL_BANK_W]] = 1'b1;
      end
    end
  end

  // Reads served between two drains. The streaming reads that wait when a
  // drain ends are marked, and they leave the mark with their RD.
  reg [N-1:0] after_drain_vec_reg;
  wire [N-1:0] after_drain_next = drain_end ? (wait_vec & stream_reg) :
                                              (after_drain_vec_reg & wait_vec);

  always @(posedge clk) begin
    if (!rst_n) begin
      after_drain_vec_reg <= {N{1'b0}};
      after_drain_reg     <= 1'b0;
    end else begin
      after_drain_vec_reg <= after_drain_next;
      after_drain_reg     <= |after_drain_next;
    end
  end

  // Best-effort reads past BE_CAP that wait when a drain ends, marked apart
  // from the streaming reads above. A read behind an older write past
  // WR_CAP on its bank is not marked, because that write goes first.
  reg [N-1:0] be_after_vec_reg;
  wire [N-1:0] be_after_next = drain_end ? (wait_vec & aged_reg & ~stream_reg & ~wr_aged) :
                                           (be_after_vec_reg & wait_vec);

  always @(posedge clk) begin
    if (!rst_n) begin
      be_after_vec_reg   <= {N{1'b0}};
      be_after_drain_reg <= 1'b0;
    end else begin
      be_after_vec_reg   <= be_after_next;
      be_after_drain_reg <= |be_after_next;
    end
  end

  // Every waiting retry sits in a bank that maintenance blocks or that is
  // still in its refresh time
  always @(posedge clk) begin
    if (!rst_n) retry_paused_reg <= 1'b0;
    else retry_paused_reg <= |(wait_vec & retried_reg) & ~|retry_going;
  end

  // A waiting retry whose ACT waits for maintenance, for a victim refresh of
  // its aggressor row or for a REF or RFM that lowers its bank's RAA count
  always @(posedge clk) begin
    if (!rst_n) retry_rh_reg <= 1'b0;
    else retry_rh_reg <= |(wait_vec & retried_reg & (agg_block_reg | (act_held & ~open_now)));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_bank_reg        <= {`SL_NUM_BANKS{1'b0}};
      stream_bank_reg     <= {`SL_NUM_BANKS{1'b0}};
      urgent_bank_reg     <= {`SL_NUM_BANKS{1'b0}};
      urgent_held_reg     <= {`SL_NUM_BANKS{1'b0}};
      vr_snap_reg         <= {`SL_NUM_BANKS{1'b0}};
      vr_clear_reg        <= {`SL_NUM_BANKS{1'b0}};
      read_pending_reg    <= 1'b0;
      aged_pending_reg    <= 1'b0;
      urgent_pending_reg  <= 1'b0;
      be_aged_pending_reg <= 1'b0;
      count_reg           <= {`SL_RQ_CNT_W{1'b0}};
    end else begin
      hit_bank_reg <= hit_bank_comb;
      stream_bank_reg <= stream_bank_comb;
      urgent_bank_reg <= urgent_bank_comb;
      urgent_held_reg <= urgent_held_comb;
      vr_snap_reg <= vr_snap_next;
      vr_clear_reg <= vr_snap_next & ~vr_marked_comb;
      read_pending_reg <= |wait_vec;
      aged_pending_reg <= |(wait_vec & aged_reg);
      urgent_pending_reg <= |(wait_vec & aged_stream & ~retried_reg);
      be_aged_pending_reg <= |(wait_vec & aged_reg & ~stream_reg);
      count_reg        <= count_reg + {{(`SL_RQ_CNT_W - 1) {1'b0}}, ins_take}
                        - {{(`SL_RQ_CNT_W - 1) {1'b0}}, done_vec != 0}
                        - {{(`SL_RQ_CNT_W - 1) {1'b0}}, fwd_done_vec != 0};
    end
  end

endmodule
