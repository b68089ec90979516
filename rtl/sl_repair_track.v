// Error tracking and automatic policy of the repair unit
//
// Decode events are counted per row in a 16-entry table (a CAM on the row's
// location, the lowest free entry or else the lowest count taken on a miss),
// per bank in candidate-row counts, and per device in a map of the banks it
// failed in. An event takes two cycles: the compare and the victim choice, then
// the update, with the entry written in the second stage forwarded to the first.

`include "sl_defs.vh"

module sl_repair_track (
    input wire clk,
    input wire rst_n,

    // Decode events from reliability
    input wire                     s_event_valid,
    input wire [`SL_ECC_RES_W-1:0] s_event_type,
    input wire                     s_event_sc,
    input wire                     s_event_final,
    // The column of the fold address does not matter to a row
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `SL_FOLD_W-1:0] s_event_fold,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`SL_REP_DEV_W-1:0] s_event_dev,

    // Configuration
    input wire                      cfg_ppr_en,
    input wire                      cfg_spare_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`SL_APB_DATA_W-1:0] cfg_thresh,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`SL_APB_DATA_W-1:0] ppr_res,

    // Automatic requests towards the FIFO
    input  wire                     fifo_room,
    output reg                      auto_valid,
    output reg                      auto_kind,
    output reg  [`SL_REP_LOC_W-1:0] auto_loc,
    output reg                      auto_drop,

    // Clears after a finished repair
    input wire                          clear_row,
    input wire [     `SL_REP_LOC_W-1:0] clear_loc,
    input wire                          clear_bank,
    input wire [`SL_REP_BANK_IDX_W-1:0] clear_bank_idx,

    // Candidates and read-out
    output reg                          ev_row,
    output reg                          ev_bank,
    output reg                          ev_dev,
    output reg  [   `SL_APB_DATA_W-1:0] cand_row,
    output reg  [   `SL_APB_DATA_W-1:0] cand_bank,
    output wire [   `SL_APB_DATA_W-1:0] dev_fail,
    input  wire [`SL_REP_TAB_IDX_W-1:0] tab_idx,
    output reg  [   `SL_APB_DATA_W-1:0] tab_data
);

  localparam N = `SL_REP_ROWS;
  localparam IW = `SL_REP_ROW_IDX_W;
  localparam LW = `SL_REP_LOC_W;
  localparam CW = `SL_REP_ROW_CNT_W;
  localparam DW = `SL_REP_DEV_W;
  localparam NB = `SL_REP_BANKS;
  localparam BCW = `SL_REP_BANK_CNT_W;
  localparam NDEV = `SL_DEV_PER_SC;
  // Banks of one subchannel {rank, bg, ba}, and the count of banks a device failed in
  localparam SB = `SL_NUM_BANKS;
  localparam DCW = `SL_BANK_W + 1;

  // Row table
  reg [N-1:0] valid_reg;
  reg [LW-1:0] loc_reg[0:N-1];
  reg [CW-1:0] count_reg[0:N-1];
  reg [DW-1:0] dev_reg[0:N-1];
  reg [N-1:0] dev_valid_reg;
  reg [N-1:0] ue_reg;
  reg [N-1:0] cand_reg;

  // Bank counts and flags
  reg [BCW-1:0] bank_cnt_reg[0:NB-1];
  reg [NB-1:0] bank_cand_reg;

  // Device maps per {sc, device}, slot 16 sc + device so that every index is in range
  localparam NSLOT = 32;
  reg [SB-1:0] dev_map_reg[0:NSLOT-1];
  reg [DCW-1:0] dev_cnt_reg[0:NSLOT-1];
  reg [NSLOT-1:0] dev_failed_reg;

  // Thresholds, 0 counts as 1
  wire [CW-1:0] ppr_thresh = (cfg_thresh[`SL_REP_THRESH_PPR] == {CW{1'b0}}) ? {{(CW - 1) {1'b0}}, 1'b1} :
      cfg_thresh[`SL_REP_THRESH_PPR];
  wire [BCW-1:0] bank_thresh = (cfg_thresh[`SL_REP_THRESH_BANK] == {BCW{1'b0}}) ?
      {{(BCW - 1) {1'b0}}, 1'b1} : cfg_thresh[`SL_REP_THRESH_BANK];
  wire [3:0] dev_limit_field = cfg_thresh[`SL_REP_THRESH_DEV];
  wire [DCW-1:0] dev_limit = (dev_limit_field == 4'd0) ? {{(DCW - 1) {1'b0}}, 1'b1} :
      {{(DCW - 4) {1'b0}}, dev_limit_field};

  // Stage 0: events that count
  wire ev_ce = (s_event_type == `SL_ECC_CE);
  wire ev_bad = ((s_event_type == `SL_ECC_UE) || (s_event_type == `SL_ECC_MISADDR)) && s_event_final;

  reg s1_valid_reg;
  reg s1_ce_reg;
  reg [LW-1:0] s1_loc_reg;
  reg [DW-1:0] s1_dev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_ce_reg    <= 1'b0;
      s1_loc_reg   <= {LW{1'b0}};
      s1_dev_reg   <= {DW{1'b0}};
    end else begin
      s1_valid_reg <= s_event_valid && (ev_ce || ev_bad);
      s1_ce_reg    <= ev_ce;
      s1_loc_reg   <= {s_event_sc, s_event_fold[`SL_FOLD_W-1:`SL_COL_W]};
      s1_dev_reg   <= s_event_dev;
    end
  end

  // Stage 2 registers, declared here for the forward into stage 1. Stage 1
  // also works out the entry's new fields and the bank's count, both for the
  // entry as found and for a fresh one, so that stage 2 only selects.
  reg s2_valid_reg;
  reg s2_ok_reg;
  reg s2_ce_reg;
  reg [IW-1:0] s2_idx_reg;
  reg [LW-1:0] s2_loc_reg;
  reg [DW-1:0] s2_dev_reg;
  reg [CW-1:0] s2_count_reg;
  reg s2_ue_reg;
  reg s2_cand_reg;
  reg s2_dev_valid_reg;
  reg [DW-1:0] s2_entry_dev_reg;
  reg [BCW-1:0] s2_bank_cnt_reg;
  reg s2_bank_cand_reg;

  // Stage 2 values written this cycle, defined below
  wire [CW-1:0] new_count;
  wire new_ue;
  wire new_cand;
  wire new_dev_valid;
  wire [DW-1:0] new_dev;
  wire commit;
  wire bank_cand_now;
  wire [BCW-1:0] bank_cnt_inc;

  // Stage 1: compare and victim, with the entry of stage 2 at its new location and count
  reg [CW-1:0] count_now[0:N-1];
  reg [N-1:0] hit_vec;
  reg [N-1:0] free_vec;
  reg [N-1:0] min_vec;
  integer e;
  integer f;

  always @* begin
    for (e = 0; e < N; e = e + 1) begin
      count_now[e] = (s2_valid_reg && (s2_idx_reg == e[IW-1:0])) ? new_count : count_reg[e];
    end
    for (e = 0; e < N; e = e + 1) begin
      hit_vec[e]  = valid_reg[e] && (loc_reg[e] == s1_loc_reg);
      free_vec[e] = !valid_reg[e];
      min_vec[e]  = 1'b1;
      for (f = 0; f < N; f = f + 1) begin
        if ((f != e) && ((count_now[f] < count_now[e]) || ((count_now[f] == count_now[e]) && (f < e))))
          min_vec[e] = 1'b0;
      end
    end
    if (s2_valid_reg) begin
      hit_vec[s2_idx_reg]  = (s2_loc_reg == s1_loc_reg);
      free_vec[s2_idx_reg] = 1'b0;
    end
  end

  // Only the indexes and the one-hot hit are used, and some entry is always the lowest count
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N-1:0] free_hot;
  wire [N-1:0] min_hot;
  wire min_any;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [N-1:0] hit_hot;
  wire [IW-1:0] hit_idx;
  wire hit_any;
  wire [IW-1:0] free_idx;
  wire free_any;
  wire [IW-1:0] min_idx;

  sl_lowest_one #(
      .WIDTH  (N),
      .INDEX_W(IW),
      .ONE_HOT(1)
  ) u_hit (
      .vec   (hit_vec),
      .onehot(hit_hot),
      .index (hit_idx),
      .valid (hit_any)
  );

  sl_lowest_one #(
      .WIDTH  (N),
      .INDEX_W(IW)
  ) u_free (
      .vec   (free_vec),
      .onehot(free_hot),
      .index (free_idx),
      .valid (free_any)
  );

  sl_lowest_one #(
      .WIDTH  (N),
      .INDEX_W(IW)
  ) u_min (
      .vec   (min_vec),
      .onehot(min_hot),
      .index (min_idx),
      .valid (min_any)
  );

  // Fields of the entry hit, forwarded from stage 2 when it is the entry written now
  reg [CW-1:0] hit_count;
  reg hit_ue;
  reg hit_cand;
  reg hit_dev_valid;
  reg [DW-1:0] hit_dev;
  wire hit_fwd = s2_valid_reg && hit_hot[s2_idx_reg];

  always @* begin
    hit_count     = {CW{1'b0}};
    hit_ue        = 1'b0;
    hit_cand      = 1'b0;
    hit_dev_valid = 1'b0;
    hit_dev       = {DW{1'b0}};
    for (e = 0; e < N; e = e + 1) begin
      if (hit_hot[e]) begin
        hit_count     = hit_count | count_reg[e];
        hit_ue        = hit_ue | ue_reg[e];
        hit_cand      = hit_cand | cand_reg[e];
        hit_dev_valid = hit_dev_valid | dev_valid_reg[e];
        hit_dev       = hit_dev | dev_reg[e];
      end
    end
    if (hit_fwd) begin
      hit_count     = new_count;
      hit_ue        = new_ue;
      hit_cand      = new_cand;
      hit_dev_valid = new_dev_valid;
      hit_dev       = new_dev;
    end
  end

  // Count of the event's bank, with the update and the clear of this cycle
  wire [`SL_REP_BANK_IDX_W-1:0] s1_bank_idx = s1_loc_reg[LW-1:`SL_ROW_W];
  wire same_bank = s2_valid_reg && (s2_loc_reg[LW-1:`SL_ROW_W] == s1_bank_idx);
  wire s1_bank_clear = clear_bank && (clear_bank_idx == s1_bank_idx);
  wire [BCW-1:0] s1_bank_cnt = s1_bank_clear ? {BCW{1'b0}} :
      ((same_bank && commit) ? bank_cnt_inc : bank_cnt_reg[s1_bank_idx]);
  wire s1_bank_cand = !s1_bank_clear &&
      (bank_cand_reg[s1_bank_idx] || (same_bank && commit && bank_cand_now));

  // Whether the entry hit is still valid in stage 2, worked out here so that
  // stage 2 needs no lookup of its valid bit. A clear of this cycle removes
  // it, and the entry written now also goes when its old line is cleared.
  wire s1_gone = (clear_row && (s1_loc_reg == clear_loc)) || s1_bank_clear;
  wire [LW-1:0] s2_old_loc = loc_reg[s2_idx_reg];
  wire s2_old_gone = (clear_row && (s2_old_loc == clear_loc)) ||
      (clear_bank && (s2_old_loc[LW-1:`SL_ROW_W] == clear_bank_idx));
  wire s1_ok = hit_any && !s1_gone && !(hit_fwd && s2_old_gone);

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg     <= 1'b0;
      s2_ok_reg        <= 1'b0;
      s2_ce_reg        <= 1'b0;
      s2_idx_reg       <= {IW{1'b0}};
      s2_loc_reg       <= {LW{1'b0}};
      s2_dev_reg       <= {DW{1'b0}};
      s2_count_reg     <= {CW{1'b0}};
      s2_ue_reg        <= 1'b0;
      s2_cand_reg      <= 1'b0;
      s2_dev_valid_reg <= 1'b0;
      s2_entry_dev_reg <= {DW{1'b0}};
      s2_bank_cnt_reg  <= {BCW{1'b0}};
      s2_bank_cand_reg <= 1'b0;
    end else begin
      s2_valid_reg     <= s1_valid_reg;
      s2_ok_reg        <= s1_ok;
      s2_ce_reg        <= s1_ce_reg;
      s2_idx_reg       <= hit_any ? hit_idx : (free_any ? free_idx : min_idx);
      s2_loc_reg       <= s1_loc_reg;
      s2_dev_reg       <= s1_dev_reg;
      s2_count_reg     <= hit_count;
      s2_ue_reg        <= hit_ue;
      s2_cand_reg      <= hit_cand;
      s2_dev_valid_reg <= hit_dev_valid;
      s2_entry_dev_reg <= hit_dev;
      s2_bank_cnt_reg  <= s1_bank_cnt;
      s2_bank_cand_reg <= s1_bank_cand;
    end
  end

  // Stage 2: update of the entry. One cleared since stage 1 starts afresh.
  wire old_ok = s2_ok_reg;
  wire [CW-1:0] old_count = old_ok ? s2_count_reg : {CW{1'b0}};
  wire old_ue = old_ok && s2_ue_reg;
  wire old_cand = old_ok && s2_cand_reg;
  wire old_dev_valid = old_ok && s2_dev_valid_reg;
  wire [DW-1:0] old_dev = old_ok ? s2_entry_dev_reg : {DW{1'b0}};

  assign new_count = (s2_ce_reg && (old_count != {CW{1'b1}})) ? old_count + 1'b1 : old_count;
  assign new_ue = old_ue || !s2_ce_reg;
  assign new_dev_valid = old_dev_valid || s2_ce_reg;
  assign new_dev = s2_ce_reg ? s2_dev_reg : old_dev;

  // Policy
  wire sc = s2_loc_reg[`SL_REP_LOC_SC];
  wire [`SL_REP_BANK_IDX_W-1:0] bank_idx = s2_loc_reg[LW-1:`SL_ROW_W];
  wire [`SL_BANK_W-1:0] sc_bank = s2_loc_reg[LW-2:`SL_ROW_W];
  wire [4:0] res_bit = {sc, s2_loc_reg[`SL_REP_LOC_RANK], s2_loc_reg[`SL_REP_LOC_BG]};
  wire resource = ppr_res[res_bit];
  wire dev_in_range = (new_dev < NDEV);
  wire [4:0] dev_slot = {sc, new_dev};
  wire dev_failed = new_dev_valid && dev_in_range && dev_failed_reg[dev_slot];

  wire cand_now = s2_valid_reg && !old_cand && ((new_count >= ppr_thresh) || new_ue);
  assign bank_cnt_inc = (s2_bank_cnt_reg == {BCW{1'b1}}) ? s2_bank_cnt_reg : s2_bank_cnt_reg + 1'b1;
  assign bank_cand_now = cand_now && !s2_bank_cand_reg && ((bank_cnt_inc >= bank_thresh) || !resource);
  wire want_spare = bank_cand_now && cfg_spare_en && !dev_failed;
  wire want_ppr = !want_spare && cand_now && cfg_ppr_en && resource && !dev_failed;
  wire want_push = want_spare || want_ppr;
  wire dropped = want_push && !fifo_room;
  assign commit   = cand_now && !dropped;
  assign new_cand = old_cand || commit;

  // Device map update of a CE
  wire dev_ce = s2_valid_reg && s2_ce_reg && (s2_dev_reg < NDEV);
  wire [4:0] ce_slot = {sc, s2_dev_reg};
  wire ce_new_bank = !dev_map_reg[ce_slot][sc_bank];
  wire [DCW-1:0] ce_cnt = dev_cnt_reg[ce_slot] + {{(DCW - 1) {1'b0}}, ce_new_bank};

  // Row table write
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= {N{1'b0}};
      dev_valid_reg <= {N{1'b0}};
      ue_reg        <= {N{1'b0}};
      cand_reg      <= {N{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        loc_reg[i]   <= {LW{1'b0}};
        count_reg[i] <= {CW{1'b0}};
        dev_reg[i]   <= {DW{1'b0}};
      end
    end else begin
      if (s2_valid_reg) begin
        valid_reg[s2_idx_reg]     <= 1'b1;
        loc_reg[s2_idx_reg]       <= s2_loc_reg;
        count_reg[s2_idx_reg]     <= new_count;
        dev_reg[s2_idx_reg]       <= new_dev;
        dev_valid_reg[s2_idx_reg] <= new_dev_valid;
        ue_reg[s2_idx_reg]        <= new_ue;
        cand_reg[s2_idx_reg]      <= new_cand;
      end
      for (i = 0; i < N; i = i + 1) begin
        if ((clear_row && (loc_reg[i] == clear_loc)) ||
            (clear_bank && (loc_reg[i][LW-1:`SL_ROW_W] == clear_bank_idx)))
          valid_reg[i] <= 1'b0;
      end
      if (s2_valid_reg && ((clear_row && (s2_loc_reg == clear_loc)) ||
                           (clear_bank && (bank_idx == clear_bank_idx))))
        valid_reg[s2_idx_reg] <= 1'b0;
    end
  end

  // Bank counts
  integer b;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_cand_reg <= {NB{1'b0}};
      for (b = 0; b < NB; b = b + 1) bank_cnt_reg[b] <= {BCW{1'b0}};
    end else begin
      if (commit) begin
        bank_cnt_reg[bank_idx] <= bank_cnt_inc;
        if (bank_cand_now) bank_cand_reg[bank_idx] <= 1'b1;
      end
      if (clear_bank) begin
        bank_cnt_reg[clear_bank_idx]  <= {BCW{1'b0}};
        bank_cand_reg[clear_bank_idx] <= 1'b0;
      end
    end
  end

  // Device maps
  integer d;

  always @(posedge clk) begin
    if (!rst_n) begin
      dev_failed_reg <= {NSLOT{1'b0}};
      ev_dev         <= 1'b0;
      for (d = 0; d < NSLOT; d = d + 1) begin
        dev_map_reg[d] <= {SB{1'b0}};
        dev_cnt_reg[d] <= {DCW{1'b0}};
      end
    end else begin
      ev_dev <= 1'b0;
      if (dev_ce) begin
        dev_map_reg[ce_slot][sc_bank] <= 1'b1;
        dev_cnt_reg[ce_slot]          <= ce_cnt;
        if ((ce_cnt > dev_limit) && !dev_failed_reg[ce_slot]) begin
          dev_failed_reg[ce_slot] <= 1'b1;
          ev_dev                  <= 1'b1;
        end
      end
    end
  end

  assign dev_fail = {6'd0, dev_failed_reg[16+NDEV-1:16], 6'd0, dev_failed_reg[NDEV-1:0]};

  // Requests, pushed in this cycle, and candidate records
  always @* begin
    auto_valid = want_push && fifo_room;
    auto_kind  = want_spare ? `SL_REP_KIND_SPARE : `SL_REP_KIND_PPR;
    auto_loc   = want_spare ? {s2_loc_reg[LW-1:`SL_ROW_W], {`SL_ROW_W{1'b0}}} : s2_loc_reg;
    auto_drop  = dropped;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_row    <= 1'b0;
      ev_bank   <= 1'b0;
      cand_row  <= {`SL_APB_DATA_W{1'b0}};
      cand_bank <= {`SL_APB_DATA_W{1'b0}};
    end else begin
      ev_row  <= cand_now;
      ev_bank <= bank_cand_now;
      if (cand_now) begin
        cand_row <= {1'b1, {(`SL_APB_DATA_W - 1 - LW) {1'b0}}, s2_loc_reg};
      end
      if (bank_cand_now) begin
        cand_bank <= {
          1'b1,
          {(`SL_APB_DATA_W - 2 - LW) {1'b0}},
          `SL_REP_KIND_SPARE,
          s2_loc_reg[LW-1:`SL_ROW_W],
          {`SL_ROW_W{1'b0}}
        };
      end
    end
  end

  // Table read-out, one cycle after the index
  wire [IW-1:0] read_entry = tab_idx[IW:1];
  wire [3:0] read_word = tab_idx[3:0];
  reg [`SL_APB_DATA_W-1:0] bank_word;
  integer k;

  always @* begin
    bank_word = {`SL_APB_DATA_W{1'b0}};
    for (k = 0; k < 8; k = k + 1) begin
      bank_word[k*BCW+:BCW] = bank_cnt_reg[{read_word, k[2:0]}];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tab_data <= {`SL_APB_DATA_W{1'b0}};
    end else if (tab_idx[5]) begin
      if (tab_idx[0])
        tab_data <= {
          17'd0,
          cand_reg[read_entry],
          ue_reg[read_entry],
          dev_valid_reg[read_entry],
          dev_reg[read_entry],
          count_reg[read_entry]
        };
      else
        tab_data <= {
          valid_reg[read_entry], {(`SL_APB_DATA_W - 1 - LW) {1'b0}}, loc_reg[read_entry]
        };
    end else if (tab_idx[4]) begin
      tab_data <= bank_word;
    end else begin
      tab_data <= {`SL_APB_DATA_W{1'b0}};
    end
  end

endmodule
