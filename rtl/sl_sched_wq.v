// Scheduler write queue
//
// Thirty-two write entries in flops with their byte masks, poison bits and age
// matrix. The line compare at insertion decides forwarding and coalescing and
// records the ordering hazards of the new entry: the older write it must
// follow and the queued reads it must wait for. A copy write of the repair
// engine takes an entry picked a cycle ahead beside the arbiter's insert, with
// a line compare of its own, because its entry was reserved when its read was
// granted. An entry is released once its WR data has been read out and no
// matched read is left to forward from it.

`include "sl_defs.vh"

module sl_sched_wq (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`SL_AGE_W-1:0] now,
    input wire [`SL_AGE_W-1:0] wr_cap,
    input wire                 drain,

    // Insert from the arbiter
    input  wire                    ins_valid,
    input  wire                    ins_write,
    input  wire [  `SL_PORT_W-1:0] ins_port,
    input  wire [  `SL_BANK_W-1:0] ins_bank,
    input  wire [   `SL_ROW_W-1:0] ins_row,
    input  wire [   `SL_COL_W-1:0] ins_col,
    input  wire [  `SL_MASK_W-1:0] ins_mask,
    input  wire                    ins_open,
    input  wire                    ins_hit,
    input  wire [`SL_RQ_DEPTH-1:0] ins_hold,
    output wire                    ins_fwd,
    output wire [`SL_WQ_IDX_W-1:0] ins_src,
    output wire                    ins_coalesce,
    output wire                    ins_alloc,
    output wire [`SL_WQ_IDX_W-1:0] ins_widx,

    // Scrub write-back
    input  wire [  `SL_FOLD_W-1:0] wb_line,
    output wire                    wb_conflict,
    input  wire                    wb_alloc,
    input  wire                    wb_open,
    input  wire                    wb_hit,
    output wire [`SL_WQ_IDX_W-1:0] free_idx,
    output wire [`SL_WQ_CNT_W-1:0] count,
    output wire                    empty,

    // Copy write, a full line of the copy engine
    input  wire                              cp_armed,
    input  wire                              cp_valid,
    input  wire [`SL_REP_WIN*`SL_BANK_W-1:0] cp_dst_bank,
    input  wire [ `SL_REP_WIN*`SL_ROW_W-1:0] cp_dst_row,
    input  wire [ `SL_REP_WIN*`SL_COL_W-1:0] cp_dst_col,
    input  wire [         `SL_REP_WIN_W-1:0] cp_slot,
    input  wire                              cp_poison,
    input  wire [            `SL_MASK_W-1:0] cp_mask,
    input  wire [          `SL_RQ_DEPTH-1:0] cp_hold,
    input  wire                              cp_open,
    input  wire                              cp_hit,
    output wire [          `SL_WQ_IDX_W-1:0] cp_idx,
    output wire                              cp_room,

    // Issued commands
    input wire                    wr_issue,
    input wire [`SL_WQ_IDX_W-1:0] wr_issue_idx,
    input wire                    rmw_issue,
    input wire [`SL_WQ_IDX_W-1:0] rmw_issue_idx,
    input wire                    last_act,
    input wire                    last_pre,
    input wire [  `SL_BANK_W-1:0] last_bank,
    input wire [   `SL_ROW_W-1:0] last_row,

    // Read-modify-write decode and read completions
    input  wire                    rmw_dec,
    input  wire [`SL_WQ_IDX_W-1:0] rmw_dec_idx,
    input  wire                    rmw_dec_bad,
    output wire [  `SL_PORT_W-1:0] rmw_dec_port,
    output wire                    rmw_dec_expected,
    input  wire [`SL_RQ_DEPTH-1:0] rq_done,

    // Forward bookkeeping
    input  wire                    fwd_dec,
    input  wire [`SL_WQ_IDX_W-1:0] fwd_dec_idx,
    input  wire                    data_read,
    input  wire [`SL_WQ_IDX_W-1:0] data_read_idx,
    input  wire [`SL_WQ_IDX_W-1:0] look_idx,
    output wire [  `SL_MASK_W-1:0] look_mask,
    output wire                    look_poison,
    output wire [  `SL_FOLD_W-1:0] look_fold,
    output wire [  `SL_MASK_W-1:0] read_mask,
    output wire                    read_poison,

    // Aggressor hold feedback
    input wire                     agg_set,
    input wire [ `SL_WQ_IDX_W-1:0] agg_set_idx,
    input wire [`SL_NUM_BANKS-1:0] rh_agg_valid,

    // Row pick in stage 2 this cycle
    input wire                  row_live,
    input wire [`SL_BANK_W-1:0] row_live_bank,
    input wire                  row_live_act,

    // Releases towards the arbiter
    output reg                  free_valid_reg,
    output reg [`SL_PORT_W-1:0] free_port_reg,

    // Bank state
    input wire [`SL_NUM_BANKS-1:0] bank_act_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_rd_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_wr_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_pre_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_block,
    input wire [`SL_NUM_BANKS-1:0] bank_refresh,
    input wire [`SL_NUM_BANKS-1:0] bank_urgent,
    input wire                     hold,
    input wire [`SL_NUM_BANKS-1:0] bank_hit,

    // Holds by older reads
    input wire [`SL_WQ_DEPTH-1:0] rd_keep,
    input wire [`SL_WQ_DEPTH-1:0] rd_wait,

    // Candidates
    output wire [             `SL_WQ_DEPTH-1:0] col_wr,
    output wire [             `SL_WQ_DEPTH-1:0] col_rmw,
    output wire [             `SL_WQ_DEPTH-1:0] row_w,
    output wire [`SL_WQ_DEPTH*`SL_WQ_DEPTH-1:0] older,
    output wire [  `SL_WQ_DEPTH*`SL_BANK_W-1:0] bank_flat,
    output wire [   `SL_WQ_DEPTH*`SL_ROW_W-1:0] row_flat,
    output wire [   `SL_WQ_DEPTH*`SL_COL_W-1:0] col_flat,
    output wire [             `SL_WQ_DEPTH-1:0] open_vec,
    output wire [             `SL_WQ_DEPTH-1:0] merged_vec,
    output wire [             `SL_WQ_DEPTH-1:0] unmerged_vec,
    output wire [             `SL_WQ_DEPTH-1:0] aged_vec,
    output reg  [            `SL_NUM_BANKS-1:0] hit_bank_reg,
    output reg  [             `SL_WQ_CNT_W-1:0] issuable_reg,
    output reg                                  work_reg,
    output reg                                  aged_write_reg,

    // Entry writes and drain hits towards the read queue's holds
    output wire [`SL_WQ_DEPTH-1:0] host_write,
    output wire [`SL_WQ_DEPTH-1:0] cp_take,
    output wire [`SL_WQ_DEPTH-1:0] drain_hit,
    output wire [`SL_WQ_DEPTH-1:0] aged_pending
);

  localparam N = `SL_WQ_DEPTH;
  localparam RN = `SL_RQ_DEPTH;
  localparam PAIRS = N * (N - 1) / 2;

  // Entry state
  reg     [             N-1:0] valid_reg;
  reg     [             N-1:0] pending_reg;
  reg     [             N-1:0] merged_reg;
  reg     [             N-1:0] rmw_busy_reg;
  reg     [             N-1:0] pred_valid_reg;
  reg     [N*`SL_WQ_IDX_W-1:0] pred_reg;
  reg     [          N*RN-1:0] hold_reg;
  reg     [             N-1:0] tail_reg;
  reg     [             N-1:0] poison_reg;
  reg     [  N*`SL_MASK_W-1:0] mask_reg;
  reg     [  N*`SL_MASK_W-1:0] copy_mask_reg;
  reg     [  N*`SL_PORT_W-1:0] port_reg;
  reg     [  N*`SL_BANK_W-1:0] bank_reg;
  reg     [   N*`SL_ROW_W-1:0] row_reg;
  reg     [   N*`SL_COL_W-1:0] col_reg;
  reg     [   N*`SL_AGE_W-1:0] arrival_reg;
  reg     [             N-1:0] aged_reg;
  reg     [N*`SL_RQ_CNT_W-1:0] fwd_count_reg;
  reg     [             N-1:0] data_done_reg;
  reg     [             N-1:0] release_reg;
  reg     [             N-1:0] hit_reg;
  reg     [             N-1:0] open_reg;
  reg     [             N-1:0] agg_block_reg;
  reg     [           N*N-1:0] older_reg;
  reg     [         PAIRS-1:0] same_bank_reg;
  reg     [             N-1:0] pre_keep_reg;
  reg     [             N-1:0] pre_wait_reg;
  reg     [  `SL_WQ_CNT_W-1:0] count_reg;

  wire    [             N-1:0] line_hit;
  wire    [             N-1:0] tail_hit;
  wire    [             N-1:0] open_hit;
  wire    [             N-1:0] wb_tail_hit;
  wire    [             N-1:0] issuable;
  wire    [             N-1:0] rmw_ready;
  wire    [             N-1:0] live;
  wire    [             N-1:0] needs_row;
  wire    [             N-1:0] row_taken;
  wire    [             N-1:0] coal_vec;
  wire    [             N-1:0] fill_with;
  wire    [             N-1:0] report_vec;
  wire    [             N-1:0] clear_tail;
  wire    [             N-1:0] bank_hit_src;
  wire    [             N-1:0] open_now;
  wire    [             N-1:0] hit_now;
  wire    [           N*N-1:0] same_bank;
  wire    [             N-1:0] pre_need;
  wire    [    `SL_FOLD_W-1:0] ins_line;
  wire                         ins_w;
  wire                         alloc_any;
  wire                         alloc_full;
  wire                         coal_fill;
  wire                         report;
  wire    [    `SL_BANK_W-1:0] cp_bank = cp_dst_bank[cp_slot*`SL_BANK_W+:`SL_BANK_W];
  wire    [     `SL_ROW_W-1:0] cp_row = cp_dst_row[cp_slot*`SL_ROW_W+:`SL_ROW_W];
  wire    [     `SL_COL_W-1:0] cp_col = cp_dst_col[cp_slot*`SL_COL_W+:`SL_COL_W];

  wire    [             N-1:0] free_hot;
  wire    [             N-1:0] report_hot;
  wire    [  `SL_WQ_IDX_W-1:0] free_idx_comb;
  wire    [  `SL_WQ_IDX_W-1:0] src_comb;
  wire    [  `SL_WQ_IDX_W-1:0] report_idx_comb;
  wire    [             N-1:0] fwd_zero;
  reg     [  `SL_WQ_CNT_W-1:0] issuable_comb;
  reg     [ `SL_NUM_BANKS-1:0] hit_bank_comb;

  integer                      k;
  genvar i;
  genvar j;
  genvar w;

  // Line compare and selections
  assign ins_line = {ins_bank, ins_row, ins_col};
  assign ins_w    = ins_valid & ins_write;

  // Lowest released entry, the open-hit source and the copy write's entry
  wire                    free_any;
  wire [           N-1:0] cp_line_hit;
  wire [         2*N-1:0] cp_first;
  wire [         2*N-1:0] cp_spare;
  reg  [           N-1:0] cp_hot_reg;
  wire [           N-1:0] cp_hot;
  wire                    cp_keep;
  wire [           N-1:0] cp_new;
  wire [`SL_WQ_IDX_W-1:0] cp_src;
  wire [           N-1:0] cp_idx_hot;
  wire                    cp_idx_any;
  wire                    cp_open_any;
  wire                    release_any;
  wire [           N-1:0] open_hot;
  wire                    open_any;
  wire [           N-1:0] free_hot_given;
  wire                    free_hot_any;

  // Entry of the arbiter's insert
  //
  // Both picks are made a cycle ahead from the next cycle's free entries, one
  // for a cycle in which a copy write is due and one for any other cycle, so
  // the due flag only selects between two registers. Each pick is the lowest
  // entry that is free in its cycle, and the due pick passes over the entry
  // kept for the next copy write.
  reg  [           N-1:0] host_idle_reg;
  reg  [           N-1:0] host_armed_reg;
  wire [         4*N-1:0] host_idle_next;
  wire [         4*N-1:0] host_armed_next;
  wire [         4*N-1:0] cp_hot_next;

  assign free_hot = cp_armed ? host_armed_reg : host_idle_reg;
  assign free_any = |free_hot;

  sl_lowest_one #(
      .WIDTH  (N),
      .INDEX_W(`SL_WQ_IDX_W),
      .ONE_HOT(1)
  ) u_free (
      .vec   (free_hot),
      .onehot(free_hot_given),
      .index (free_idx_comb),
      .valid (free_hot_any)
  );

  sl_lowest_one #(
      .WIDTH  (N),
      .INDEX_W(`SL_WQ_IDX_W)
  ) u_report (
      .vec   (release_reg),
      .onehot(report_hot),
      .index (report_idx_comb),
      .valid (release_any)
  );

  sl_lowest_one #(
      .WIDTH  (N),
      .INDEX_W(`SL_WQ_IDX_W),
      .ONE_HOT(1)
  ) u_src (
      .vec   (open_hit),
      .onehot(open_hot),
      .index (src_comb),
      .valid (open_any)
  );

  // Entry of the next copy write
  //
  // The entry is picked a cycle ahead and registered, which keeps the priority
  // search off the field selects. It is the highest free entry and stays put
  // until a copy write takes it, since the arbiter's insert never gets it
  // while a copy write is due. Then the highest free entry beside it follows.
  // Neither pick takes the entry that the insert of the same cycle allocates.
  sl_lowest_one #(
      .WIDTH  (N),
      .INDEX_W(`SL_WQ_IDX_W),
      .ONE_HOT(1)
  ) u_cp_idx (
      .vec   (cp_hot_reg),
      .onehot(cp_idx_hot),
      .index (cp_idx),
      .valid (cp_idx_any)
  );

  assign cp_hot  = cp_hot_reg & ~valid_reg;
  assign cp_keep = cp_armed & |cp_hot;

  // Next picks for each outcome of this cycle's host allocation and copy
  // write, which come late and only select the result
  genvar r;
  genvar v;
  generate
    for (v = 0; v < 2; v = v + 1) begin : g_cp_pick
      wire [N-1:0] taken = (v != 0) ? free_hot : {N{1'b0}};
      wire [N-1:0] first_rev;
      wire [N-1:0] spare_rev;
      wire [N-1:0] first_rev_hot;
      wire [N-1:0] spare_rev_hot;
      wire [`SL_WQ_IDX_W-1:0] first_idx;
      wire [`SL_WQ_IDX_W-1:0] spare_idx;
      wire first_any;
      wire spare_any;

      for (r = 0; r < N; r = r + 1) begin : g_reverse
        assign first_rev[r] = ~valid_reg[N-1-r] & ~taken[N-1-r];
        assign spare_rev[r] = ~valid_reg[N-1-r] & ~taken[N-1-r] & ~cp_hot_reg[N-1-r];
        assign cp_first[v*N+r] = first_rev_hot[N-1-r];
        assign cp_spare[v*N+r] = spare_rev_hot[N-1-r];
      end

      sl_lowest_one #(
          .WIDTH  (N),
          .INDEX_W(`SL_WQ_IDX_W)
      ) u_first (
          .vec   (first_rev),
          .onehot(first_rev_hot),
          .index (first_idx),
          .valid (first_any)
      );

      sl_lowest_one #(
          .WIDTH  (N),
          .INDEX_W(`SL_WQ_IDX_W)
      ) u_spare (
          .vec   (spare_rev),
          .onehot(spare_rev_hot),
          .index (spare_idx),
          .valid (spare_any)
      );

      wire unused_pick = &{1'b0, first_idx, spare_idx, first_any, spare_any};
    end

    for (v = 0; v < 4; v = v + 1) begin : g_host_pick
      localparam ALLOC = v / 2;
      localparam COPY = v % 2;
      wire [N-1:0] taken = ((ALLOC != 0) ? free_hot : {N{1'b0}}) |
                           ((COPY != 0) ? cp_hot : {N{1'b0}});
      wire released = release_any & (~ins_w | (ALLOC != 0));
      wire [N-1:0] free_next = (~valid_reg & ~taken) | (released ? report_hot : {N{1'b0}});
      wire [N-1:0] cp_pick = (COPY != 0) ? cp_spare[ALLOC*N+:N] :
                             (cp_keep ? cp_hot_reg : cp_first[ALLOC*N+:N]);
      wire [`SL_WQ_IDX_W-1:0] idle_idx;
      wire [`SL_WQ_IDX_W-1:0] armed_idx;
      wire idle_any;
      wire armed_any;

      assign cp_hot_next[v*N+:N] = cp_pick;

      sl_lowest_one #(
          .WIDTH  (N),
          .INDEX_W(`SL_WQ_IDX_W)
      ) u_idle (
          .vec   (free_next),
          .onehot(host_idle_next[v*N+:N]),
          .index (idle_idx),
          .valid (idle_any)
      );

      sl_lowest_one #(
          .WIDTH  (N),
          .INDEX_W(`SL_WQ_IDX_W)
      ) u_armed (
          .vec   (free_next & ~cp_pick),
          .onehot(host_armed_next[v*N+:N]),
          .index (armed_idx),
          .valid (armed_any)
      );

      wire unused_pick = &{1'b0, idle_idx, armed_idx, idle_any, armed_any};
    end
  endgenerate

  wire [1:0] outcome = {alloc_any, cp_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      cp_hot_reg     <= {N{1'b0}};
      host_idle_reg  <= {{(N - 1) {1'b0}}, 1'b1};
      host_armed_reg <= {{(N - 1) {1'b0}}, 1'b1};
    end else begin
      cp_hot_reg     <= cp_hot_next[outcome*N+:N];
      host_idle_reg  <= host_idle_next[outcome*N+:N];
      host_armed_reg <= host_armed_next[outcome*N+:N];
    end
  end

  // Open write ahead of the copy write, found for every window entry's
  // destination, so that the late slot only selects
  wire [`SL_REP_WIN*N-1:0] cp_open_slot;
  wire [`SL_REP_WIN*`SL_WQ_IDX_W-1:0] cp_src_slot;
  wire [`SL_REP_WIN-1:0] cp_open_slot_any;

  generate
    for (w = 0; w < `SL_REP_WIN; w = w + 1) begin : g_cp_src
      wire [N-1:0] open_hot_unused;

      sl_lowest_one #(
          .WIDTH  (N),
          .INDEX_W(`SL_WQ_IDX_W),
          .ONE_HOT(1)
      ) u_cp_src (
          .vec   (cp_open_slot[w*N+:N]),
          .onehot(open_hot_unused),
          .index (cp_src_slot[w*`SL_WQ_IDX_W+:`SL_WQ_IDX_W]),
          .valid (cp_open_slot_any[w])
      );

      wire unused_src = &{1'b0, open_hot_unused};
    end
  endgenerate

  assign cp_src      = cp_src_slot[cp_slot*`SL_WQ_IDX_W+:`SL_WQ_IDX_W];
  assign cp_open_any = cp_open_slot_any[cp_slot];

  assign cp_room     = |cp_hot;
  assign cp_new      = cp_valid ? cp_hot : {N{1'b0}};
  assign cp_take     = cp_armed ? cp_hot : {N{1'b0}};

  wire unused_open_hot = &{1'b0, open_hot, cp_idx_hot, cp_idx_any, free_hot_given, free_hot_any};

  // Banks of this cycle's entry writes against every entry's bank. As for
  // the line compare, each window entry is compared and the late slot only
  // selects.
  assign host_write = free_hot & ~cp_take;
  wire [`SL_BANK_W-1:0] host_bank = ins_w ? ins_bank : wb_line[`SL_FOLD_W-1-:`SL_BANK_W];
  wire [N-1:0] host_bank_eq;
  wire [N-1:0] cp_bank_eq;
  wire [`SL_REP_WIN*N-1:0] cp_bank_eq_slot;
  wire [`SL_REP_WIN-1:0] host_cp_eq_slot;
  wire [`SL_REP_WIN-1:0] cp_wait_slot;
  wire host_cp_eq = host_cp_eq_slot[cp_slot];

  // Older aged writes that need the PRE of the bank of a written entry
  wire host_wait = |(host_bank_eq & pre_need);
  wire cp_wait = cp_wait_slot[cp_slot];

  generate
    for (w = 0; w < `SL_REP_WIN; w = w + 1) begin : g_host_cp
      assign host_cp_eq_slot[w] = host_bank == cp_dst_bank[w*`SL_BANK_W+:`SL_BANK_W];
      assign cp_wait_slot[w] = |(cp_bank_eq_slot[w*N+:N] & pre_need);
    end
  endgenerate

  always @* begin
    issuable_comb = {`SL_WQ_CNT_W{1'b0}};
    hit_bank_comb = {`SL_NUM_BANKS{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      issuable_comb = issuable_comb + {{(`SL_WQ_CNT_W - 1) {1'b0}}, issuable[k]};
      if (bank_hit_src[k]) hit_bank_comb[bank_reg[k*`SL_BANK_W+:`SL_BANK_W]] = 1'b1;
    end
  end

  assign ins_fwd = ins_valid & ~ins_write & open_any;
  assign ins_src = src_comb;
  assign ins_coalesce = ins_w & |(open_hit & fwd_zero);
  assign ins_alloc = ins_w & ~ins_coalesce & free_any;
  assign ins_widx = ins_coalesce ? src_comb : free_idx_comb;
  // A line has at most one open tail entry, so open_hit is one-hot or zero
  assign coal_fill = |(open_hit & fill_with);
  assign wb_conflict = |(valid_reg & pending_reg & tail_reg & wb_tail_hit);
  assign free_idx = free_idx_comb;
  assign count = count_reg;
  assign empty = ~|valid_reg;

  assign alloc_any = ins_alloc | wb_alloc;
  assign alloc_full = ins_w ? (&ins_mask) : 1'b1;
  assign coal_vec = ins_coalesce ? open_hit : {N{1'b0}};
  assign clear_tail = (ins_alloc ? tail_hit : (wb_alloc ? (tail_reg & wb_tail_hit) : {N{1'b0}})) |
                      (cp_valid ? (cp_line_hit & tail_reg) : {N{1'b0}});
  assign report = ~ins_coalesce & release_any;
  assign report_vec = report ? report_hot : {N{1'b0}};

  // Lookups
  assign look_mask = mask_reg[look_idx*`SL_MASK_W+:`SL_MASK_W];
  assign look_poison = poison_reg[look_idx];
  assign read_mask = mask_reg[data_read_idx*`SL_MASK_W+:`SL_MASK_W];
  assign read_poison = poison_reg[data_read_idx];
  assign look_fold = {
    bank_reg[data_read_idx*`SL_BANK_W+:`SL_BANK_W],
    row_reg[data_read_idx*`SL_ROW_W+:`SL_ROW_W],
    col_reg[data_read_idx*`SL_COL_W+:`SL_COL_W]
  };
  assign rmw_dec_port = port_reg[rmw_dec_idx*`SL_PORT_W+:`SL_PORT_W];
  assign rmw_dec_expected = valid_reg[rmw_dec_idx] & rmw_busy_reg[rmw_dec_idx];

  // Bank legality with the maintenance block, the banks of urgent reads and
  // the queued-hit flags folded in
  wire [`SL_NUM_BANKS-1:0] bank_off = bank_block | bank_urgent;
  wire [`SL_NUM_BANKS-1:0] bank_wr_free = bank_wr_ok & ~bank_off;
  wire [`SL_NUM_BANKS-1:0] bank_rd_free = bank_rd_ok & ~bank_off;
  wire [`SL_NUM_BANKS-1:0] bank_act_free = bank_act_ok & ~bank_off;
  wire [`SL_NUM_BANKS-1:0] bank_pre_aged = bank_pre_ok & ~bank_off;
  wire [`SL_NUM_BANKS-1:0] bank_pre_free = bank_pre_ok & ~bank_off & ~bank_hit;

  // A write can go on unless its bank is blocked, in its refresh time or held
  // by an urgent read, it needs a PRE that queued hits forbid, or an older
  // aged request holds its PRE or its column command. Timing waits do not
  // count, so a drain waiting on them keeps going. A drain whose writes all
  // wait behind aged reads ends, because those reads issue their RDs only
  // after the drain.
  wire [`SL_NUM_BANKS-1:0] bank_stuck = bank_off | bank_refresh;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_entry
      wire [  `SL_BANK_W-1:0] bank = bank_reg[i*`SL_BANK_W+:`SL_BANK_W];
      wire [   `SL_ROW_W-1:0] row = row_reg[i*`SL_ROW_W+:`SL_ROW_W];
      wire [   `SL_COL_W-1:0] col = col_reg[i*`SL_COL_W+:`SL_COL_W];
      wire [  `SL_MASK_W-1:0] mask = mask_reg[i*`SL_MASK_W+:`SL_MASK_W];
      wire [  `SL_MASK_W-1:0] copy_mask = copy_mask_reg[i*`SL_MASK_W+:`SL_MASK_W];
      wire [   `SL_AGE_W-1:0] waited = now - arrival_reg[i*`SL_AGE_W+:`SL_AGE_W];
      wire [`SL_RQ_CNT_W-1:0] fwd_count = fwd_count_reg[i*`SL_RQ_CNT_W+:`SL_RQ_CNT_W];
      wire                    fwd_up = ins_fwd & open_hit[i];
      wire                    fwd_down = fwd_dec & (fwd_dec_idx == i);
      wire                    dec_here = rmw_dec & (rmw_dec_idx == i);
      wire                    dec_poison = dec_here & rmw_dec_bad & ~&mask;

      wire                    last_here = last_bank == bank;
      wire                    last_act_here = last_act & last_here;

      // Bank state with the previous cycle's row command applied
      assign open_now[i] = (last_act & last_here) | (open_reg[i] & ~(last_pre & last_here));
      assign hit_now[i]  = (last_act & last_here) ? (last_row == row) :
                           (hit_reg[i] & ~(last_pre & last_here));

      assign line_hit[i] = valid_reg[i] & ~release_reg[i] & ({bank, row, col} == ins_line);
      assign tail_hit[i] = line_hit[i] & tail_reg[i];
      assign open_hit[i] = tail_hit[i] & pending_reg[i];
      assign fwd_zero[i] = fwd_count == {`SL_RQ_CNT_W{1'b0}};
      assign fill_with[i] = &(mask | copy_mask | ins_mask);
      assign wb_tail_hit[i] = valid_reg[i] & ~release_reg[i] & ({bank, row, col} == wb_line);
      // Every window entry's destination is compared, and the slot, which
      // comes late from the decode tag, only selects
      wire [`SL_REP_WIN-1:0] dst_hit;
      wire [`SL_REP_WIN-1:0] dst_bank_hit;
      for (w = 0; w < `SL_REP_WIN; w = w + 1) begin : g_dst
        assign dst_bank_hit[w] = bank == cp_dst_bank[w*`SL_BANK_W+:`SL_BANK_W];
        assign cp_bank_eq_slot[w*N+i] = dst_bank_hit[w];
        assign dst_hit[w] = dst_bank_hit[w] & ({row, col} == {
          cp_dst_row[w*`SL_ROW_W+:`SL_ROW_W], cp_dst_col[w*`SL_COL_W+:`SL_COL_W]
        });
      end
      assign cp_bank_eq[i]   = dst_bank_hit[cp_slot];
      assign host_bank_eq[i] = bank == host_bank;
      assign cp_line_hit[i]  = valid_reg[i] & ~release_reg[i] & dst_hit[cp_slot];
      for (w = 0; w < `SL_REP_WIN; w = w + 1) begin : g_open
        assign cp_open_slot[w*N+i] = valid_reg[i] & ~release_reg[i] & dst_hit[w] & tail_reg[i] &
                                     pending_reg[i];
      end

      assign issuable[i]  = valid_reg[i] & pending_reg[i] & merged_reg[i] & ~rmw_busy_reg[i] &
                            ~pred_valid_reg[i] & ~|hold_reg[i*RN+:RN];
      assign rmw_ready[i] = valid_reg[i] & pending_reg[i] & ~merged_reg[i] & ~rmw_busy_reg[i] &
                            ~pred_valid_reg[i];
      // The hold joins after the bank select, beside it rather than ahead of it
      assign needs_row[i] = ((issuable[i] & (drain | aged_reg[i])) | rmw_ready[i]) & ~hold;
      assign col_wr[i] = issuable[i] & hit_now[i] & bank_wr_free[bank] & ~hold & ~pre_wait_reg[i] &
                         ~rd_wait[i];
      assign col_rmw[i] = rmw_ready[i] & hit_now[i] & bank_rd_free[bank] & ~hold &
                          ~pre_wait_reg[i] & ~rd_wait[i];
      assign row_taken[i] = row_live & ((row_live_bank == bank) |
                            (row_live_act & ~open_now[i] &
                             (row_live_bank[`SL_BANK_RANK] == bank[`SL_BANK_RANK])));
      // No PRE goes to the bank of the previous cycle's ACT, whose new row
      // hits the bank summaries do not show yet
      assign row_w[i]     = needs_row[i] & ~row_taken[i] & (open_now[i] ?
                            (~hit_now[i] & ~last_act_here &
                             (aged_reg[i] ? (bank_pre_aged[bank] & ~pre_keep_reg[i] & ~rd_keep[i]) :
                              bank_pre_free[bank])) :
                            (bank_act_free[bank] & ~agg_block_reg[i] & ~rd_wait[i]));
      assign bank_hit_src[i] = hit_now[i] & (rmw_ready[i] | (drain & issuable[i]));
      assign drain_hit[i] = drain & ~hold & bank_hit_src[i] & ~bank_off[bank];

      // An aged write that needs the PRE of its bank and can go on
      assign pre_need[i] = aged_reg[i] & needs_row[i] & open_now[i] & ~hit_now[i] &
                           ~agg_block_reg[i] & ~bank_stuck[bank];

      // PRE order on the bank. The PRE of an aged write waits only for the
      // older drain writes, merge reads and aged reads that hit the open row.
      // Younger writes issue no WR and no merge RD to the bank while an older
      // aged write or read needs its PRE, since each of them would push the
      // PRE back by tWR or tRTP. The holds by reads come from the cross-queue
      // order, and they keep a younger write's ACT off as well while the read
      // needs the ACT. A written entry takes its row of the matrices only at
      // the clock edge, so its hold comes from the bank compare at the write.
      wire [N-1:0] older_same = older_reg[i*N+:N] & same_bank[i*N+:N];
      wire written = free_hot[i] | cp_take[i];

      always @(posedge clk) begin
        if (!rst_n) begin
          pre_keep_reg[i] <= 1'b0;
          pre_wait_reg[i] <= 1'b0;
        end else begin
          pre_keep_reg[i] <= drain & |(older_same & bank_hit_src);
          pre_wait_reg[i] <= (~written & |(older_same & pre_need)) |
                             (host_write[i] & host_wait) | (cp_take[i] & cp_wait);
        end
      end

      assign live[i] = (issuable[i] | rmw_ready[i]) & ~bank_stuck[bank] & ~pre_wait_reg[i] &
                       ~rd_wait[i] &
                       (hit_now[i] | ~open_now[i] | (aged_reg[i] & ~rd_keep[i]) | ~bank_hit[bank]);

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[i]                                <= 1'b0;
          pending_reg[i]                              <= 1'b0;
          merged_reg[i]                               <= 1'b0;
          rmw_busy_reg[i]                             <= 1'b0;
          pred_valid_reg[i]                           <= 1'b0;
          hold_reg[i*RN+:RN]                          <= {RN{1'b0}};
          tail_reg[i]                                 <= 1'b0;
          poison_reg[i]                               <= 1'b0;
          aged_reg[i]                                 <= 1'b0;
          fwd_count_reg[i*`SL_RQ_CNT_W+:`SL_RQ_CNT_W] <= {`SL_RQ_CNT_W{1'b0}};
          data_done_reg[i]                            <= 1'b0;
          release_reg[i]                              <= 1'b0;
          hit_reg[i]                                  <= 1'b0;
          open_reg[i]                                 <= 1'b0;
          agg_block_reg[i]                            <= 1'b0;
          older_reg[i*N+:N]                           <= {N{1'b0}};
        end else if (cp_take[i]) begin
          // While a copy write is due, its free entry takes its fields in
          // every cycle and only its valid bit waits for the copy write,
          // which keeps the decode's late lookups off the field selects. That
          // entry is reserved, so no insert of the arbiter needs it. A copy
          // write is a full line whose data sits in the old-line RAM under an
          // empty mask, like a scrub write-back. Its copy mask keeps the bytes
          // of that line that hold good data, the byte mask of the entry it
          // was forwarded from, so host writes that coalesce into it complete
          // the line as they would that entry. It is younger than every other
          // entry but the arbiter's insert of the same cycle.
          valid_reg[i] <= cp_valid;
          pending_reg[i] <= 1'b1;
          merged_reg[i] <= 1'b1;
          rmw_busy_reg[i] <= 1'b0;
          pred_valid_reg[i] <= cp_open_any & ~(wr_issue & (wr_issue_idx == cp_src));
          pred_reg[i*`SL_WQ_IDX_W+:`SL_WQ_IDX_W] <= cp_src;
          hold_reg[i*RN+:RN] <= cp_hold;
          tail_reg[i] <= 1'b1;
          poison_reg[i] <= cp_poison;
          mask_reg[i*`SL_MASK_W+:`SL_MASK_W] <= {`SL_MASK_W{1'b0}};
          copy_mask_reg[i*`SL_MASK_W+:`SL_MASK_W] <= cp_mask;
          port_reg[i*`SL_PORT_W+:`SL_PORT_W] <= `SL_REQ_COPY;
          bank_reg[i*`SL_BANK_W+:`SL_BANK_W] <= cp_bank;
          row_reg[i*`SL_ROW_W+:`SL_ROW_W] <= cp_row;
          col_reg[i*`SL_COL_W+:`SL_COL_W] <= cp_col;
          arrival_reg[i*`SL_AGE_W+:`SL_AGE_W] <= now;
          aged_reg[i] <= 1'b0;
          fwd_count_reg[i*`SL_RQ_CNT_W+:`SL_RQ_CNT_W] <= {`SL_RQ_CNT_W{1'b0}};
          data_done_reg[i] <= 1'b0;
          release_reg[i] <= 1'b0;
          hit_reg[i] <= cp_hit;
          open_reg[i] <= cp_open;
          agg_block_reg[i] <= 1'b0;
          older_reg[i*N+:N] <= ~cp_hot & ~(alloc_any ? free_hot : {N{1'b0}});
        end else if (free_hot[i]) begin
          // The lowest free entry takes the fields of the write at the insert
          // port (or of the scrub write-back) in every cycle, whether or not it
          // is allocated, because only its valid bit waits for the line
          // compare. Nothing reads the fields of an entry that is not valid.
          valid_reg[i] <= alloc_any;
          pending_reg[i] <= 1'b1;
          merged_reg[i] <= alloc_full;
          rmw_busy_reg[i] <= 1'b0;
          // The source's WR in this very cycle already releases the new write
          pred_valid_reg[i] <= ins_w & open_any & ~(wr_issue & (wr_issue_idx == src_comb));
          pred_reg[i*`SL_WQ_IDX_W+:`SL_WQ_IDX_W] <= src_comb;
          hold_reg[i*RN+:RN] <= ins_w ? ins_hold : {RN{1'b0}};
          tail_reg[i] <= 1'b1;
          poison_reg[i] <= 1'b0;
          mask_reg[i*`SL_MASK_W+:`SL_MASK_W] <= ins_w ? ins_mask : {`SL_MASK_W{1'b0}};
          copy_mask_reg[i*`SL_MASK_W+:`SL_MASK_W] <= {`SL_MASK_W{1'b0}};
          port_reg[i*`SL_PORT_W+:`SL_PORT_W] <= ins_w ? ins_port : `SL_REQ_SCRUB;
          bank_reg[i*`SL_BANK_W+:`SL_BANK_W] <= ins_w ? ins_bank : wb_line[`SL_FOLD_W-1-:`SL_BANK_W];
          row_reg[i*`SL_ROW_W+:`SL_ROW_W] <= ins_w ? ins_row : wb_line[`SL_FOLD_ROW];
          col_reg[i*`SL_COL_W+:`SL_COL_W] <= ins_w ? ins_col : wb_line[`SL_FOLD_COL];
          arrival_reg[i*`SL_AGE_W+:`SL_AGE_W] <= now;
          aged_reg[i] <= 1'b0;
          fwd_count_reg[i*`SL_RQ_CNT_W+:`SL_RQ_CNT_W] <= {`SL_RQ_CNT_W{1'b0}};
          data_done_reg[i] <= 1'b0;
          release_reg[i] <= 1'b0;
          hit_reg[i] <= ins_w ? ins_hit : wb_hit;
          open_reg[i] <= ins_w ? ins_open : wb_open;
          agg_block_reg[i] <= 1'b0;
          older_reg[i*N+:N] <= ~({{(N - 1) {1'b0}}, 1'b1} << i);
        end else begin
          if (report_vec[i]) begin
            valid_reg[i]   <= 1'b0;
            release_reg[i] <= 1'b0;
          end else if (valid_reg[i] & ~pending_reg[i] & data_done_reg[i] &
                       (fwd_count == {`SL_RQ_CNT_W{1'b0}})) begin
            release_reg[i] <= 1'b1;
          end

          if (wr_issue & (wr_issue_idx == i)) pending_reg[i] <= 1'b0;
          if (wr_issue & (pred_reg[i*`SL_WQ_IDX_W+:`SL_WQ_IDX_W] == wr_issue_idx)) begin
            pred_valid_reg[i] <= 1'b0;
          end
          if (rmw_issue & (rmw_issue_idx == i)) rmw_busy_reg[i] <= 1'b1;
          if (data_read & (data_read_idx == i)) data_done_reg[i] <= 1'b1;
          if (clear_tail[i]) tail_reg[i] <= 1'b0;
          hold_reg[i*RN+:RN] <= hold_reg[i*RN+:RN] & ~rq_done;

          // Merge: a coalesced write that completes the mask overrides the merge result
          if (dec_here) begin
            rmw_busy_reg[i] <= 1'b0;
            merged_reg[i]   <= 1'b1;
          end
          if (coal_vec[i]) begin
            mask_reg[i*`SL_MASK_W+:`SL_MASK_W] <= mask | ins_mask;
            if (coal_fill) merged_reg[i] <= 1'b1;
          end
          if (coal_vec[i] & coal_fill) begin
            poison_reg[i] <= 1'b0;
          end else if (dec_poison) begin
            poison_reg[i] <= 1'b1;
          end

          fwd_count_reg[i*`SL_RQ_CNT_W+:`SL_RQ_CNT_W] <= fwd_count +
              {{(`SL_RQ_CNT_W - 1) {1'b0}}, fwd_up} - {{(`SL_RQ_CNT_W - 1) {1'b0}}, fwd_down};

          if (valid_reg[i] & (waited >= wr_cap)) aged_reg[i] <= 1'b1;

          open_reg[i] <= open_now[i];
          hit_reg[i]  <= hit_now[i];

          if (agg_set & (agg_set_idx == i)) begin
            agg_block_reg[i] <= 1'b1;
          end else if (!rh_agg_valid[bank]) begin
            agg_block_reg[i] <= 1'b0;
          end

          older_reg[i*N+:N] <= older_reg[i*N+:N] & ~free_hot & ~cp_new;
        end
      end
    end
  endgenerate

  // Same-bank pairs are kept up to date at every entry write. A pair whose
  // two entries are written together compares the two new banks.
  generate
    for (i = 0; i < N; i = i + 1) begin : g_pair_row
      assign same_bank[i*N+i] = 1'b0;
      for (j = 0; j < i; j = j + 1) begin : g_pair
        localparam P = i * (i - 1) / 2 + j;

        always @(posedge clk) begin
          if ((host_write[i] & cp_take[j]) | (cp_take[i] & host_write[j])) begin
            same_bank_reg[P] <= host_cp_eq;
          end else if (host_write[i]) begin
            same_bank_reg[P] <= host_bank_eq[j];
          end else if (cp_take[i]) begin
            same_bank_reg[P] <= cp_bank_eq[j];
          end else if (host_write[j]) begin
            same_bank_reg[P] <= host_bank_eq[i];
          end else if (cp_take[j]) begin
            same_bank_reg[P] <= cp_bank_eq[i];
          end
        end

        assign same_bank[i*N+j] = same_bank_reg[P];
        assign same_bank[j*N+i] = same_bank_reg[P];
      end
    end
  endgenerate

  assign older        = older_reg;
  assign bank_flat    = bank_reg;
  assign row_flat     = row_reg;
  assign col_flat     = col_reg;
  assign open_vec     = open_now;
  assign merged_vec   = merged_reg & valid_reg;
  assign unmerged_vec = ~merged_reg & valid_reg;
  assign aged_vec     = aged_reg;
  assign aged_pending = valid_reg & pending_reg & aged_reg;

  // Summaries and releases
  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= 1'b0;
      free_port_reg  <= {`SL_PORT_W{1'b0}};
      hit_bank_reg   <= {`SL_NUM_BANKS{1'b0}};
      issuable_reg   <= {`SL_WQ_CNT_W{1'b0}};
      work_reg       <= 1'b0;
      aged_write_reg <= 1'b0;
      count_reg      <= {`SL_WQ_CNT_W{1'b0}};
    end else begin
      free_valid_reg <= ins_coalesce | report;
      free_port_reg <= ins_coalesce ? ins_port : port_reg[report_idx_comb*`SL_PORT_W+:`SL_PORT_W];
      hit_bank_reg <= hit_bank_comb;
      issuable_reg <= issuable_comb;
      work_reg <= |live;
      aged_write_reg <= |aged_pending;
      count_reg      <= count_reg + {{(`SL_WQ_CNT_W - 1) {1'b0}}, alloc_any}
                      + {{(`SL_WQ_CNT_W - 1) {1'b0}}, cp_valid}
                      - {{(`SL_WQ_CNT_W - 1) {1'b0}}, report};
    end
  end

endmodule
