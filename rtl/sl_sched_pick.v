// Two-stage command pick
//
// Stage 1 registers the oldest candidate of every category, pre-selected per
// group of entries. Stage 2 chooses one row and one column command by class
// and drain state, then drops a pick whose bank or rank saw a command in the
// previous cycle (its stage 1 state was stale) and a row command aimed at the
// bank or rank of the column command issued with it.

`include "sl_defs.vh"

module sl_sched_pick (
    input wire clk,
    input wire rst_n,
    input wire ctrl_enable,
    input wire drain,

    // Read queue candidates
    input wire [             `SL_RQ_DEPTH-1:0] rq_col_urgent,
    input wire [             `SL_RQ_DEPTH-1:0] rq_col_stream,
    input wire [             `SL_RQ_DEPTH-1:0] rq_col_be,
    input wire [             `SL_RQ_DEPTH-1:0] rq_col_holder,
    input wire [             `SL_RQ_DEPTH-1:0] rq_row_urgent,
    input wire [             `SL_RQ_DEPTH-1:0] rq_row_stream,
    input wire [             `SL_RQ_DEPTH-1:0] rq_row_be,
    input wire [`SL_RQ_DEPTH*`SL_RQ_DEPTH-1:0] rq_older,
    input wire [  `SL_RQ_DEPTH*`SL_BANK_W-1:0] rq_bank,
    input wire [   `SL_RQ_DEPTH*`SL_ROW_W-1:0] rq_row,
    input wire [   `SL_RQ_DEPTH*`SL_COL_W-1:0] rq_col,
    input wire [             `SL_RQ_DEPTH-1:0] rq_open,

    // Write queue candidates
    input wire [             `SL_WQ_DEPTH-1:0] wq_col_wr,
    input wire [             `SL_WQ_DEPTH-1:0] wq_col_rmw,
    input wire [             `SL_WQ_DEPTH-1:0] wq_row,
    input wire [`SL_WQ_DEPTH*`SL_WQ_DEPTH-1:0] wq_older,
    input wire [  `SL_WQ_DEPTH*`SL_BANK_W-1:0] wq_bank,
    input wire [   `SL_WQ_DEPTH*`SL_ROW_W-1:0] wq_rowaddr,
    input wire [   `SL_WQ_DEPTH*`SL_COL_W-1:0] wq_col,
    input wire [             `SL_WQ_DEPTH-1:0] wq_open,

    // Blocks in this cycle
    input wire [          `SL_NUM_BANKS-1:0] bank_block,
    input wire [          `SL_NUM_BANKS-1:0] rh_act_hold,
    input wire [          `SL_NUM_BANKS-1:0] rh_agg_valid,
    input wire [`SL_NUM_BANKS*`SL_ROW_W-1:0] rh_agg_row,
    input wire                               wr_room,

    // Maintenance
    input  wire                     maint_valid,
    input  wire [`SL_DFI_CMD_W-1:0] maint_cmd,
    input  wire [   `SL_BANK_W-1:0] maint_bank,
    input  wire [    `SL_ROW_W-1:0] maint_row,
    input  wire                     maint_ab,
    input  wire                     maint_rank_wide,
    output wire                     maint_taken,

    // Issued row command
    output wire                     row_valid,
    output wire [`SL_DFI_CMD_W-1:0] row_cmd,
    output wire [   `SL_BANK_W-1:0] row_bank,
    output wire [    `SL_ROW_W-1:0] row_row,
    output wire                     row_ab,
    output wire                     agg_rq,
    output wire                     agg_wq,
    output wire [ `SL_RQ_IDX_W-1:0] agg_idx,

    // Issued column command
    output wire                     col_valid,
    output wire [`SL_DFI_CMD_W-1:0] col_cmd,
    output wire [   `SL_BANK_W-1:0] col_bank,
    output wire [    `SL_ROW_W-1:0] col_row,
    output wire [    `SL_COL_W-1:0] col_col,
    output wire [    `SL_TAG_W-1:0] col_tag,
    output wire                     rd_issue,
    output wire                     wr_issue,
    output wire                     rmw_issue,
    output wire [ `SL_RQ_IDX_W-1:0] issue_idx
);

  localparam RN = `SL_RQ_DEPTH;
  localparam WN = `SL_WQ_DEPTH;

  wire [RN-1:0] win_col_urgent;
  wire [RN-1:0] win_col_stream;
  wire [RN-1:0] win_col_be;
  wire [RN-1:0] win_col_holder;
  wire [RN-1:0] win_row_urgent;
  wire [RN-1:0] win_row_stream;
  wire [RN-1:0] win_row_be;
  wire [WN-1:0] win_col_wr;
  wire [WN-1:0] win_col_rmw;
  wire [WN-1:0] win_row_w;
  wire          any_col_urgent;
  wire          any_col_stream;
  wire          any_col_be;
  wire          any_col_holder;
  wire          any_row_urgent;
  wire          any_row_stream;
  wire          any_row_be;
  wire          any_col_wr;
  wire          any_col_rmw;
  wire          any_row_w;

  // Stage 1, one age pick per category
  sl_sched_age_pick #(
      .N(RN),
      .GROUPS(8)
  ) u_col_urgent (
      .clk  (clk),
      .rst_n(rst_n),
      .cand (rq_col_urgent),
      .older(rq_older),
      .win  (win_col_urgent),
      .any  (any_col_urgent)
  );

  sl_sched_age_pick #(
      .N(RN),
      .GROUPS(8)
  ) u_col_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .cand (rq_col_stream),
      .older(rq_older),
      .win  (win_col_stream),
      .any  (any_col_stream)
  );

  sl_sched_age_pick #(
      .N(RN),
      .GROUPS(8)
  ) u_col_be (
      .clk  (clk),
      .rst_n(rst_n),
      .cand (rq_col_be),
      .older(rq_older),
      .win  (win_col_be),
      .any  (any_col_be)
  );

  sl_sched_age_pick #(
      .N(RN),
      .GROUPS(8)
  ) u_col_holder (
      .clk  (clk),
      .rst_n(rst_n),
      .cand (rq_col_holder),
      .older(rq_older),
      .win  (win_col_holder),
      .any  (any_col_holder)
  );

  sl_sched_age_pick #(
      .N(RN),
      .GROUPS(8)
  ) u_row_urgent (
      .clk  (clk),
      .rst_n(rst_n),
      .cand (rq_row_urgent),
      .older(rq_older),
      .win  (win_row_urgent),
      .any  (any_row_urgent)
  );

  sl_sched_age_pick #(
      .N(RN),
      .GROUPS(8)
  ) u_row_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .cand (rq_row_stream),
      .older(rq_older),
      .win  (win_row_stream),
      .any  (any_row_stream)
  );

  sl_sched_age_pick #(
      .N(RN),
      .GROUPS(8)
  ) u_row_be (
      .clk  (clk),
      .rst_n(rst_n),
      .cand (rq_row_be),
      .older(rq_older),
      .win  (win_row_be),
      .any  (any_row_be)
  );

  sl_sched_age_pick #(
      .N(WN),
      .GROUPS(4)
  ) u_col_wr (
      .clk  (clk),
      .rst_n(rst_n),
      .cand (wq_col_wr),
      .older(wq_older),
      .win  (win_col_wr),
      .any  (any_col_wr)
  );

  sl_sched_age_pick #(
      .N(WN),
      .GROUPS(4)
  ) u_col_rmw (
      .clk  (clk),
      .rst_n(rst_n),
      .cand (wq_col_rmw),
      .older(wq_older),
      .win  (win_col_rmw),
      .any  (any_col_rmw)
  );

  sl_sched_age_pick #(
      .N(WN),
      .GROUPS(4)
  ) u_row_w (
      .clk  (clk),
      .rst_n(rst_n),
      .cand (wq_row),
      .older(wq_older),
      .win  (win_row_w),
      .any  (any_row_w)
  );

  // Stage 2, category choice
  reg [RN-1:0] col_rq_hot;
  reg [WN-1:0] col_wq_hot;
  reg          col_from_wq;
  reg          col_write;
  reg          col_pick;
  reg [RN-1:0] row_rq_hot;
  reg [WN-1:0] row_wq_hot;
  reg          row_from_wq;
  reg          row_pick;

  always @* begin
    col_rq_hot  = {RN{1'b0}};
    col_wq_hot  = {WN{1'b0}};
    col_from_wq = 1'b0;
    col_write   = 1'b0;
    col_pick    = 1'b1;
    if (drain) begin
      if (any_col_wr) begin
        col_wq_hot  = win_col_wr;
        col_from_wq = 1'b1;
        col_write   = 1'b1;
      end else if (any_col_rmw) begin
        col_wq_hot  = win_col_rmw;
        col_from_wq = 1'b1;
      end else if (any_col_holder) begin
        col_rq_hot = win_col_holder;
      end else begin
        col_pick = 1'b0;
      end
    end else begin
      if (any_col_urgent) begin
        col_rq_hot = win_col_urgent;
      end else if (any_col_stream) begin
        col_rq_hot = win_col_stream;
      end else if (any_col_be) begin
        col_rq_hot = win_col_be;
      end else if (any_col_rmw) begin
        col_wq_hot  = win_col_rmw;
        col_from_wq = 1'b1;
      end else begin
        col_pick = 1'b0;
      end
    end
  end

  always @* begin
    row_rq_hot  = {RN{1'b0}};
    row_wq_hot  = {WN{1'b0}};
    row_from_wq = 1'b0;
    row_pick    = 1'b1;
    if (drain && any_row_w) begin
      row_wq_hot  = win_row_w;
      row_from_wq = 1'b1;
    end else if (any_row_urgent) begin
      row_rq_hot = win_row_urgent;
    end else if (any_row_stream) begin
      row_rq_hot = win_row_stream;
    end else if (any_row_be) begin
      row_rq_hot = win_row_be;
    end else if (any_row_w) begin
      row_wq_hot  = win_row_w;
      row_from_wq = 1'b1;
    end else begin
      row_pick = 1'b0;
    end
  end

  // Winner fields
  reg     [`SL_RQ_IDX_W-1:0] col_idx;
  reg     [  `SL_BANK_W-1:0] col_bank_sel;
  reg     [   `SL_ROW_W-1:0] col_row_sel;
  reg     [   `SL_COL_W-1:0] col_col_sel;
  reg     [`SL_RQ_IDX_W-1:0] row_idx;
  reg     [  `SL_BANK_W-1:0] row_bank_sel;
  reg     [   `SL_ROW_W-1:0] row_row_sel;
  reg                        row_open_sel;

  integer                    k;

  always @* begin
    col_idx      = {`SL_RQ_IDX_W{1'b0}};
    col_bank_sel = {`SL_BANK_W{1'b0}};
    col_row_sel  = {`SL_ROW_W{1'b0}};
    col_col_sel  = {`SL_COL_W{1'b0}};
    row_idx      = {`SL_RQ_IDX_W{1'b0}};
    row_bank_sel = {`SL_BANK_W{1'b0}};
    row_row_sel  = {`SL_ROW_W{1'b0}};
    row_open_sel = 1'b0;
    for (k = 0; k < RN; k = k + 1) begin
      if (col_rq_hot[k]) begin
        col_idx      = col_idx | k[`SL_RQ_IDX_W-1:0];
        col_bank_sel = col_bank_sel | rq_bank[k*`SL_BANK_W+:`SL_BANK_W];
        col_row_sel  = col_row_sel | rq_row[k*`SL_ROW_W+:`SL_ROW_W];
        col_col_sel  = col_col_sel | rq_col[k*`SL_COL_W+:`SL_COL_W];
      end
      if (row_rq_hot[k]) begin
        row_idx      = row_idx | k[`SL_RQ_IDX_W-1:0];
        row_bank_sel = row_bank_sel | rq_bank[k*`SL_BANK_W+:`SL_BANK_W];
        row_row_sel  = row_row_sel | rq_row[k*`SL_ROW_W+:`SL_ROW_W];
        row_open_sel = row_open_sel | rq_open[k];
      end
    end
    for (k = 0; k < WN; k = k + 1) begin
      if (col_wq_hot[k]) begin
        col_idx      = col_idx | k[`SL_RQ_IDX_W-1:0];
        col_bank_sel = col_bank_sel | wq_bank[k*`SL_BANK_W+:`SL_BANK_W];
        col_row_sel  = col_row_sel | wq_rowaddr[k*`SL_ROW_W+:`SL_ROW_W];
        col_col_sel  = col_col_sel | wq_col[k*`SL_COL_W+:`SL_COL_W];
      end
      if (row_wq_hot[k]) begin
        row_idx      = row_idx | k[`SL_RQ_IDX_W-1:0];
        row_bank_sel = row_bank_sel | wq_bank[k*`SL_BANK_W+:`SL_BANK_W];
        row_row_sel  = row_row_sel | wq_rowaddr[k*`SL_ROW_W+:`SL_ROW_W];
        row_open_sel = row_open_sel | wq_open[k];
      end
    end
  end

  // Previous-cycle commands
  reg                   prev_row_valid_reg;
  reg  [`SL_BANK_W-1:0] prev_row_bank_reg;
  reg                   prev_row_wide_reg;
  reg                   prev_row_act_reg;
  reg                   prev_col_valid_reg;
  reg  [`SL_BANK_W-1:0] prev_col_bank_reg;

  wire                  col_ok;
  wire                  col_go;
  wire                  row_queue_act;
  wire                  agg_match;
  wire                  queue_row_ok;
  wire                  maint_ok;
  wire                  row_go;
  wire                  maint_go;
  wire                  col_rank_hit;
  wire                  row_wide;
  wire [`SL_BANK_W-1:0] row_bank_out;

  // Column command
  assign col_ok = (~col_write | wr_room) & ~bank_block[col_bank_sel] & ~prev_col_valid_reg &
                  ~(prev_row_valid_reg & ((prev_row_bank_reg == col_bank_sel) |
                    (prev_row_wide_reg & (prev_row_bank_reg[`SL_BANK_RANK] == col_bank_sel[`SL_BANK_RANK]))));
  assign col_go = ctrl_enable & col_pick & col_ok;

  // Row command from the queues
  assign row_queue_act = ~row_open_sel;
  assign agg_match     = rh_agg_valid[row_bank_sel] &
                         (rh_agg_row[row_bank_sel*`SL_ROW_W+:`SL_ROW_W] == row_row_sel);
  assign queue_row_ok  = (~row_queue_act | (~rh_act_hold[row_bank_sel] & ~agg_match)) &
                         ~bank_block[row_bank_sel] &
                         ~(prev_row_valid_reg & ((prev_row_bank_reg == row_bank_sel) |
                           ((prev_row_wide_reg | (prev_row_act_reg & row_queue_act)) &
                            (prev_row_bank_reg[`SL_BANK_RANK] == row_bank_sel[`SL_BANK_RANK])))) &
                         ~(prev_col_valid_reg & (prev_col_bank_reg == row_bank_sel)) &
                         ~(col_go & (col_bank_sel == row_bank_sel));

  // Maintenance offers are registered like the queue picks and have the row slot
  reg moffer_valid_reg;
  reg [`SL_DFI_CMD_W-1:0] moffer_cmd_reg;
  reg [`SL_BANK_W-1:0] moffer_bank_reg;
  reg [`SL_ROW_W-1:0] moffer_row_reg;
  reg moffer_ab_reg;
  reg moffer_wide_reg;
  wire moffer_bank_cmd = (moffer_cmd_reg == `SL_CMD_ACT) | (moffer_cmd_reg == `SL_CMD_PRE);

  always @(posedge clk) begin
    if (!rst_n) begin
      moffer_valid_reg <= 1'b0;
      moffer_cmd_reg   <= `SL_CMD_NOP;
      moffer_bank_reg  <= {`SL_BANK_W{1'b0}};
      moffer_row_reg   <= {`SL_ROW_W{1'b0}};
      moffer_ab_reg    <= 1'b0;
      moffer_wide_reg  <= 1'b0;
    end else begin
      moffer_valid_reg <= maint_valid & ~maint_go;
      moffer_cmd_reg   <= maint_cmd;
      moffer_bank_reg  <= maint_bank;
      moffer_row_reg   <= maint_row;
      moffer_ab_reg    <= maint_ab;
      moffer_wide_reg  <= maint_rank_wide;
    end
  end

  assign col_rank_hit = col_go & (col_bank_sel[`SL_BANK_RANK] == moffer_bank_reg[`SL_BANK_RANK]);
  assign maint_ok     = moffer_bank_cmd ?
                        (~(col_go & (col_bank_sel == moffer_bank_reg)) &
                         ~(prev_col_valid_reg & (prev_col_bank_reg == moffer_bank_reg)) &
                         ~(prev_row_valid_reg & ((prev_row_bank_reg == moffer_bank_reg) |
                           ((prev_row_wide_reg | (prev_row_act_reg & (moffer_cmd_reg == `SL_CMD_ACT))) &
                            (prev_row_bank_reg[`SL_BANK_RANK] == moffer_bank_reg[`SL_BANK_RANK]))))) :
                        (~col_rank_hit &
                         ~(prev_col_valid_reg & (prev_col_bank_reg[`SL_BANK_RANK] == moffer_bank_reg[`SL_BANK_RANK])) &
                         ~(prev_row_valid_reg & (prev_row_bank_reg[`SL_BANK_RANK] == moffer_bank_reg[`SL_BANK_RANK])));
  assign maint_go = ctrl_enable & moffer_valid_reg & maint_ok;
  assign row_go = ctrl_enable & ~moffer_valid_reg & row_pick & queue_row_ok;
  assign maint_taken = maint_go;

  assign row_wide = maint_go & moffer_wide_reg;
  assign row_bank_out = maint_go ? moffer_bank_reg : row_bank_sel;

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_row_valid_reg <= 1'b0;
      prev_row_bank_reg  <= {`SL_BANK_W{1'b0}};
      prev_row_wide_reg  <= 1'b0;
      prev_row_act_reg   <= 1'b0;
      prev_col_valid_reg <= 1'b0;
      prev_col_bank_reg  <= {`SL_BANK_W{1'b0}};
    end else begin
      prev_row_valid_reg <= row_valid;
      prev_row_bank_reg  <= row_bank_out;
      prev_row_wide_reg  <= row_wide | (maint_go & ~moffer_bank_cmd);
      prev_row_act_reg   <= row_valid & (row_cmd == `SL_CMD_ACT);
      prev_col_valid_reg <= col_go;
      prev_col_bank_reg  <= col_bank_sel;
    end
  end

  // Outputs
  assign row_valid = maint_go | row_go;
  assign row_cmd   = maint_go ? moffer_cmd_reg : (row_go ? (row_queue_act ? `SL_CMD_ACT : `SL_CMD_PRE) : `SL_CMD_NOP);
  assign row_bank = row_valid ? row_bank_out : {`SL_BANK_W{1'b0}};
  assign row_row   = maint_go ? moffer_row_reg : ((row_go & row_queue_act) ? row_row_sel : {`SL_ROW_W{1'b0}});
  assign row_ab = maint_go & moffer_ab_reg;
  assign agg_rq    = ctrl_enable & ~moffer_valid_reg & row_pick & row_queue_act & agg_match & ~row_from_wq;
  assign agg_wq    = ctrl_enable & ~moffer_valid_reg & row_pick & row_queue_act & agg_match & row_from_wq;
  assign agg_idx = row_idx;

  assign col_valid = col_go;
  assign col_cmd = col_go ? (col_write ? `SL_CMD_WR : `SL_CMD_RD) : `SL_CMD_NOP;
  assign col_bank = col_go ? col_bank_sel : {`SL_BANK_W{1'b0}};
  assign col_row = col_go ? col_row_sel : {`SL_ROW_W{1'b0}};
  assign col_col = col_go ? col_col_sel : {`SL_COL_W{1'b0}};
  assign col_tag = col_go ? {col_from_wq, col_idx} : {`SL_TAG_W{1'b0}};
  assign rd_issue = col_go & ~col_from_wq;
  assign wr_issue = col_go & col_write;
  assign rmw_issue = col_go & col_from_wq & ~col_write;
  assign issue_idx = col_idx;

endmodule
