// Two-stage command pick
//
// Stage 1 chooses the queue of the row and of the column command by the drain
// state of the next cycle, and registers the first candidate in pick order
// (class, then age) for every group of entries. Stage 2 selects among the few
// group winners, then drops a pick whose bank or rank saw a command in the
// previous cycle (its stage 1 state was stale) and a row command aimed at the
// bank or rank of the column command issued with it.

`include "sl_defs.vh"

module sl_sched_pick (
    input wire clk,
    input wire rst_n,
    input wire ctrl_enable,
    input wire drain_next,
    input wire urgent_wait,

    // Read queue candidates
    input wire [             `SL_RQ_DEPTH-1:0] rq_col_cand,
    input wire [             `SL_RQ_DEPTH-1:0] rq_drain_keep,
    input wire [             `SL_RQ_DEPTH-1:0] rq_row_cand,
    input wire [`SL_RQ_DEPTH*`SL_RQ_DEPTH-1:0] rq_beaten_by,
    input wire [             `SL_RQ_DEPTH-1:0] rq_retried,
    input wire [  `SL_RQ_DEPTH*`SL_BANK_W-1:0] rq_bank,
    input wire [   `SL_RQ_DEPTH*`SL_ROW_W-1:0] rq_row,
    input wire [   `SL_RQ_DEPTH*`SL_COL_W-1:0] rq_col,
    input wire [             `SL_RQ_DEPTH-1:0] rq_open,
    input wire [             `SL_RQ_DEPTH-1:0] rq_exempt,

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
    input wire [          `SL_NUM_RANKS-1:0] block_rise,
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
    input  wire                     maint_urgent,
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
    output wire                     retry_issue,
    output wire [ `SL_RQ_IDX_W-1:0] issue_idx,

    // Row pick of this cycle, kept out of the next cycle's stage 1
    output wire                  row_live,
    output wire [`SL_BANK_W-1:0] row_live_bank,
    output wire                  row_live_act
);

  localparam RN = `SL_RQ_DEPTH;
  localparam WN = `SL_WQ_DEPTH;
  localparam RG = 8;
  localparam WG = 4;
  localparam SLOTS = RG + WG;
  localparam BW = `SL_BANK_W;
  localparam RW = `SL_ROW_W;
  localparam CW = `SL_COL_W;
  localparam IW = `SL_RQ_IDX_W;
  localparam COL_W = BW + RW + CW + IW + 1;
  localparam NB = `SL_NUM_BANKS;
  localparam KEY_W = RW + IW;
  localparam CARRY_W = BW + 2;
  localparam ROW_W = BW + KEY_W + 2;
  localparam SIZE = RN / RG;

  integer k;

  // Stage 1, queue choice. The read classes are ordered by rq_beaten_by, so
  // only the queue choice needs an OR over the candidates.
  wire any_col_read = |rq_col_cand;
  wire any_col_wr = |wq_col_wr;
  wire any_col_rmw = |wq_col_rmw;
  wire any_row_read = |rq_row_cand;
  wire any_row_w = |wq_row;

  // Outside a drain the write queue takes a slot only when no read wants it,
  // and not at all while an urgent streaming read waits. Its merge reads and
  // row commands to other banks would otherwise fill the cycles in which the
  // pick pipeline keeps the urgent read out, and push its ACT and RD back.
  // An enable only matters when its own pick has a winner, and so a
  // candidate, so it leaves out the OR over its own candidates. The read
  // enables then wait for no candidate at all.
  wire rq_col_enable = ~(drain_next & (any_col_wr | any_col_rmw));
  wire wq_col_enable = drain_next | (~any_col_read & ~urgent_wait);
  wire col_write_next = drain_next & any_col_wr;
  wire rq_row_enable = ~(drain_next & any_row_w);
  wire wq_row_enable = drain_next | (~any_row_read & ~urgent_wait);

  // The queue choice and the choice between WR and merge read depend on the OR
  // of every write candidate, so they act on the picks at their register
  // instead of on the candidates. In a drain only the reads that hold a write
  // and the retries stay in the read pick.
  wire [RN-1:0] rq_col_pick = rq_col_cand & (rq_drain_keep | {RN{~drain_next}});

  // Stage 1, entry fields
  reg [RN*COL_W-1:0] rq_col_field;
  reg [WN*COL_W-1:0] wq_col_field;
  reg [RN*KEY_W-1:0] rq_row_key;
  reg [RN*CARRY_W-1:0] rq_row_carry;
  reg [WN*ROW_W-1:0] wq_row_field;

  always @* begin
    for (k = 0; k < RN; k = k + 1) begin
      rq_col_field[k*COL_W+:COL_W] = {
        rq_bank[k*BW+:BW], rq_row[k*RW+:RW], rq_col[k*CW+:CW], k[IW-1:0], rq_retried[k]
      };
      rq_row_key[k*KEY_W+:KEY_W] = {rq_row[k*RW+:RW], k[IW-1:0]};
      rq_row_carry[k*CARRY_W+:CARRY_W] = {rq_bank[k*BW+:BW], rq_exempt[k], rq_open[k]};
    end
    for (k = 0; k < WN; k = k + 1) begin
      wq_col_field[k*COL_W+:COL_W] = {
        wq_bank[k*BW+:BW], wq_rowaddr[k*RW+:RW], wq_col[k*CW+:CW], k[IW-1:0], 1'b0
      };
      wq_row_field[k*ROW_W+:ROW_W] = {
        wq_bank[k*BW+:BW], wq_rowaddr[k*RW+:RW], k[IW-1:0], 1'b0, wq_open[k]
      };
    end
  end

  // Stage 1, one age pick per queue and slot
  wire [        RG-1:0] rq_col_win;
  wire [        WG-1:0] wq_col_win;
  wire [        RG-1:0] rq_row_win;
  wire [        WG-1:0] wq_row_win;
  wire [  RG*COL_W-1:0] rq_col_group;
  wire [  WG*COL_W-1:0] wq_col_group;
  wire [  RG*ROW_W-1:0] rq_row_group;
  wire [  WG*ROW_W-1:0] wq_row_group;
  wire [RG*CARRY_W-1:0] rq_row_carry_group;
  wire [        RN-1:0] rq_row_member;
  wire [        RN-1:0] rq_col_member;
  wire [        WN-1:0] wq_col_member;
  wire [        WN-1:0] wq_row_member;
  wire                  unused_member = &{1'b0, rq_col_member, wq_col_member, wq_row_member};

  sl_sched_age_pick #(
      .N     (RN),
      .GROUPS(RG),
      .W     (COL_W)
  ) u_rq_col (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (rq_col_enable),
      .cand      (rq_col_pick),
      .cand_alt  ({RN{1'b0}}),
      .use_alt   (1'b0),
      .older     (rq_beaten_by),
      .field     (rq_col_field),
      .win_group (rq_col_win),
      .win_field (rq_col_group),
      .win_member(rq_col_member)
  );

  sl_sched_age_pick #(
      .N     (WN),
      .GROUPS(WG),
      .W     (COL_W),
      .ALT   (1)
  ) u_wq_col (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (wq_col_enable),
      .cand      (wq_col_rmw),
      .cand_alt  (wq_col_wr),
      .use_alt   (col_write_next),
      .older     (wq_older),
      .field     (wq_col_field),
      .win_group (wq_col_win),
      .win_field (wq_col_group),
      .win_member(wq_col_member)
  );

  sl_sched_age_pick #(
      .N     (RN),
      .GROUPS(RG),
      .W     (CARRY_W)
  ) u_rq_row (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (rq_row_enable),
      .cand      (rq_row_cand),
      .cand_alt  ({RN{1'b0}}),
      .use_alt   (1'b0),
      .older     (rq_beaten_by),
      .field     (rq_row_carry),
      .win_group (rq_row_win),
      .win_field (rq_row_carry_group),
      .win_member(rq_row_member)
  );

  sl_sched_age_pick #(
      .N     (WN),
      .GROUPS(WG),
      .W     (ROW_W)
  ) u_wq_row (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (wq_row_enable),
      .cand      (wq_row),
      .cand_alt  ({WN{1'b0}}),
      .use_alt   (1'b0),
      .older     (wq_older),
      .field     (wq_row_field),
      .win_group (wq_row_win),
      .win_field (wq_row_group),
      .win_member(wq_row_member)
  );

  reg col_write_reg;

  always @(posedge clk) begin
    if (!rst_n) col_write_reg <= 1'b0;
    else col_write_reg <= col_write_next;
  end

  // Maintenance offer, registered like the queue picks
  reg moffer_valid_reg;
  reg [`SL_DFI_CMD_W-1:0] moffer_cmd_reg;
  reg [BW-1:0] moffer_bank_reg;
  reg [`SL_ROW_W-1:0] moffer_row_reg;
  reg moffer_ab_reg;
  reg moffer_wide_reg;
  reg moffer_urgent_reg;
  wire moffer_bank_cmd = (moffer_cmd_reg == `SL_CMD_ACT) | (moffer_cmd_reg == `SL_CMD_PRE);

  // A REF, RFM or SRE, forced or not, needs a cycle with no column command to
  // its rank in it or before it. A column stream to the other banks of the
  // rank, one every tCCD_S, would otherwise never leave one, so its columns
  // wait for the one or two cycles the offer takes. The rank compare runs per
  // slot beside the select.
  wire col_rank_hold = moffer_valid_reg & ~moffer_bank_cmd;

  // Previous-cycle commands
  reg prev_row_valid_reg;
  reg [BW-1:0] prev_row_bank_reg;
  reg prev_row_wide_reg;
  reg prev_row_act_reg;
  reg prev_col_valid_reg;
  reg [BW-1:0] prev_col_bank_reg;

  // Stage 2, per slot checks in parallel with the field select
  wire [SLOTS-1:0] col_slot_win = {wq_col_win, rq_col_win};
  wire [SLOTS-1:0] row_slot_win = {wq_row_win, rq_row_win};
  wire [SLOTS*COL_W-1:0] col_slot_field = {wq_col_group, rq_col_group};
  wire [SLOTS*ROW_W-1:0] row_slot_field = {wq_row_group, rq_row_group};
  wire [SLOTS-1:0] col_slot_ok;
  wire [SLOTS-1:0] col_slot_maint;
  wire [SLOTS-1:0] row_slot_ok;
  wire [SLOTS-1:0] row_slot_agg;
  wire [SLOTS-1:0] row_slot_pre_ok;
  wire [SLOTS-1:0] row_slot_act_ok;
  wire [SLOTS-1:0] row_slot_urgent;
  wire [COL_W-1:0] col_sel;
  wire [ROW_W-1:0] row_sel;
  wire [RW*NB-1:0] agg_row_plane;

  genvar s;
  genvar b;
  genvar n;

  // Stage 2, fields of the read row winners. A row candidate is a valid entry,
  // and the read queue writes the row of an entry only at its insert, which
  // takes an entry that is not valid. So the registered local winner selects
  // the same row here as it would have in stage 1, where the late row
  // candidates would have to drive the wide field select. The bank stays in
  // stage 1 for the bank selects of stage 2, and so do the exempt and open
  // flags, which change every cycle.
  generate
    for (s = 0; s < RG; s = s + 1) begin : g_rq_row_group
      wire [SIZE-1:0] member = rq_row_member[s*SIZE+:SIZE];

      for (b = 0; b < KEY_W; b = b + 1) begin : g_key_bit
        wire [SIZE-1:0] column;
        for (n = 0; n < SIZE; n = n + 1) begin : g_member
          assign column[n] = rq_row_key[(s*SIZE+n)*KEY_W+b];
        end
        assign rq_row_group[s*ROW_W+2+b] = |(member & column);
      end

      assign rq_row_group[s*ROW_W+KEY_W+2+:BW] = rq_row_carry_group[s*CARRY_W+2+:BW];
      assign rq_row_group[s*ROW_W+:2] = rq_row_carry_group[s*CARRY_W+:2];
    end
  endgenerate

  // Aggressor rows by bit, for the one-hot bank selects
  generate
    for (n = 0; n < NB; n = n + 1) begin : g_agg_bank
      for (b = 0; b < RW; b = b + 1) begin : g_agg_row_bit
        assign agg_row_plane[b*NB+n] = rh_agg_row[n*RW+b];
      end
    end
  endgenerate

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      wire [BW-1:0] col_slot_bank = col_slot_field[s*COL_W+COL_W-1-:BW];
      wire [BW-1:0] row_slot_bank = row_slot_field[s*ROW_W+ROW_W-1-:BW];
      wire [RW-1:0] row_slot_row = row_slot_field[s*ROW_W+IW+2+:RW];
      // The one-hot bank is decoded here from the registered bank rather than
      // carried in the group fields, because stage 1 has no time for the
      // wider field select and stage 2 has.
      wire [NB-1:0] row_slot_hot = {{(NB - 1) {1'b0}}, 1'b1} << row_slot_bank;
      wire [RW-1:0] row_slot_agg_row;
      wire row_slot_exempt = row_slot_field[s*ROW_W+1];
      wire row_slot_act = ~row_slot_field[s*ROW_W];
      wire prev_row_same = prev_row_bank_reg == row_slot_bank;
      wire prev_row_rank = prev_row_bank_reg[`SL_BANK_RANK] == row_slot_bank[`SL_BANK_RANK];

      assign col_slot_ok[s] = ~block_rise[col_slot_bank[`SL_BANK_RANK]] &
          ~(col_rank_hold & (moffer_bank_reg[`SL_BANK_RANK] == col_slot_bank[`SL_BANK_RANK])) &
          ~(prev_row_valid_reg & ((prev_row_bank_reg == col_slot_bank) |
            (prev_row_wide_reg &
             (prev_row_bank_reg[`SL_BANK_RANK] == col_slot_bank[`SL_BANK_RANK]))));

      // Bank selects
      for (b = 0; b < RW; b = b + 1) begin : g_agg_bit
        assign row_slot_agg_row[b] = |(row_slot_hot & agg_row_plane[b*NB+:NB]);
      end

      assign row_slot_ok[s] = ~(row_slot_act & |(row_slot_hot & rh_act_hold)) &
          ~block_rise[row_slot_bank[`SL_BANK_RANK]] &
          ~(prev_row_valid_reg & (prev_row_same |
            ((prev_row_wide_reg | (prev_row_act_reg & row_slot_act)) & prev_row_rank))) &
          ~(prev_col_valid_reg & (prev_col_bank_reg == row_slot_bank));

      // Maintenance against this column pick
      assign col_slot_maint[s] = moffer_bank_cmd ? (moffer_bank_reg == col_slot_bank) :
          (moffer_bank_reg[`SL_BANK_RANK] == col_slot_bank[`SL_BANK_RANK]);

      // Aggressor row, and the urgent ACT that goes ahead of a maintenance PRE
      assign row_slot_agg[s] = |(row_slot_hot & rh_agg_valid) & (row_slot_agg_row == row_slot_row) &
          ~row_slot_exempt;
      assign row_slot_pre_ok[s] = row_slot_ok[s] & ~row_slot_act;
      assign row_slot_act_ok[s] = row_slot_ok[s] & row_slot_act & ~row_slot_agg[s];
      assign row_slot_urgent[s] = row_slot_exempt & row_slot_act &
          (moffer_bank_reg != row_slot_bank);
    end

    for (b = 0; b < COL_W; b = b + 1) begin : g_col_bit
      wire [SLOTS-1:0] column;
      for (s = 0; s < SLOTS; s = s + 1) begin : g_slot_bit
        assign column[s] = col_slot_field[s*COL_W+b];
      end
      assign col_sel[b] = |(col_slot_win & column);
    end

    for (b = 0; b < ROW_W; b = b + 1) begin : g_row_bit
      wire [SLOTS-1:0] column;
      for (s = 0; s < SLOTS; s = s + 1) begin : g_slot_bit
        assign column[s] = row_slot_field[s*ROW_W+b];
      end
      assign row_sel[b] = |(row_slot_win & column);
    end
  endgenerate

  // Winner fields
  wire [BW-1:0] col_bank_sel = col_sel[COL_W-1-:BW];
  wire [RW-1:0] col_row_sel = col_sel[CW+IW+1+:RW];
  wire [CW-1:0] col_col_sel = col_sel[IW+1+:CW];
  wire [IW-1:0] col_idx = col_sel[1+:IW];
  wire          col_retry_sel = col_sel[0];
  wire [BW-1:0] row_bank_sel = row_sel[ROW_W-1-:BW];
  wire [RW-1:0] row_row_sel = row_sel[IW+2+:RW];
  wire [IW-1:0] row_idx = row_sel[2+:IW];
  wire          row_open_sel = row_sel[0];
  // The exempt bit is read per slot
  wire          unused_exempt = row_sel[1];
  wire          col_from_wq = |wq_col_win;
  wire          row_from_wq = |wq_row_win;
  wire          col_write = col_write_reg;
  wire          row_pick = |row_slot_win;

  wire          col_base;
  wire          col_go;
  wire          col_maint_hit;
  wire          row_queue_act;
  wire          row_col_hit;
  wire          agg_match;
  wire          queue_pre_ok;
  wire          queue_act_ok;
  wire          maint_ok;
  wire          maint_prev_ok;
  wire          row_pre_go;
  wire          row_act_go;
  wire          row_go;
  wire          maint_go;
  wire          maint_pre_other;
  wire          urgent_act;
  wire          urgent_go;
  wire          row_wide;
  wire [BW-1:0] row_bank_out;

  // Column command. The win vector is one-hot, so a compare with the issued
  // column command is the OR of the per slot compares.
  assign col_base = ctrl_enable & (~col_write | wr_room) & ~prev_col_valid_reg;
  assign col_go = col_base & |(col_slot_win & col_slot_ok);
  assign col_maint_hit = col_base & |(col_slot_win & col_slot_ok & col_slot_maint);

  // Row command from the queues
  assign row_queue_act = ~row_open_sel;
  assign row_col_hit = col_go & (col_bank_sel == row_bank_sel);
  assign agg_match = |(row_slot_win & row_slot_agg);
  assign queue_pre_ok = |(row_slot_win & row_slot_pre_ok) & ~row_col_hit;
  assign queue_act_ok = |(row_slot_win & row_slot_act_ok) & ~row_col_hit;

  // Maintenance offers are registered like the queue picks and have the row slot

  always @(posedge clk) begin
    if (!rst_n) begin
      moffer_valid_reg <= 1'b0;
      moffer_cmd_reg   <= `SL_CMD_NOP;
      moffer_bank_reg  <= {`SL_BANK_W{1'b0}};
      moffer_row_reg   <= {`SL_ROW_W{1'b0}};
      moffer_ab_reg    <= 1'b0;
      moffer_wide_reg  <= 1'b0;
      moffer_urgent_reg <= 1'b0;
    end else begin
      moffer_valid_reg <= maint_valid & ~maint_go;
      moffer_cmd_reg   <= maint_cmd;
      moffer_bank_reg  <= maint_bank;
      moffer_row_reg   <= maint_row;
      moffer_ab_reg    <= maint_ab;
      moffer_wide_reg  <= maint_rank_wide;
      moffer_urgent_reg <= maint_urgent;
    end
  end

  assign maint_prev_ok = moffer_bank_cmd ?
                         (~(prev_col_valid_reg & (prev_col_bank_reg == moffer_bank_reg)) &
                          ~(prev_row_valid_reg & ((prev_row_bank_reg == moffer_bank_reg) |
                            ((prev_row_wide_reg | (prev_row_act_reg & (moffer_cmd_reg == `SL_CMD_ACT))) &
                             (prev_row_bank_reg[`SL_BANK_RANK] == moffer_bank_reg[`SL_BANK_RANK]))))) :
                         (~(prev_col_valid_reg & (prev_col_bank_reg[`SL_BANK_RANK] == moffer_bank_reg[`SL_BANK_RANK])) &
                          ~(prev_row_valid_reg & (prev_row_bank_reg[`SL_BANK_RANK] == moffer_bank_reg[`SL_BANK_RANK])));
  assign maint_ok = maint_prev_ok & ~col_maint_hit;

  // The ACT of an urgent streaming read goes ahead of a maintenance PRE to
  // another bank. A forced operation closing eight banks would otherwise
  // take the row slot for eight cycles just as the read's ACT is legal. It
  // does not while an urgent read waits in the operation's own banks, because
  // each such ACT would push that read's REF or victim row back a cycle.
  // Such a pick is exempt from the aggressor compare, so the choice between
  // the offer and the queue only waits for the per slot checks and the
  // column compare, never for the aggressor row.
  assign maint_pre_other = moffer_valid_reg & (moffer_cmd_reg == `SL_CMD_PRE) & ~moffer_urgent_reg;
  assign urgent_act = maint_pre_other & |(row_slot_win & row_slot_urgent);
  assign urgent_go = maint_pre_other & |(row_slot_win & row_slot_ok & row_slot_urgent) &
                     ~row_col_hit;
  assign maint_go = ctrl_enable & moffer_valid_reg & maint_ok & ~urgent_go;
  // A PRE never waits for the aggressor compare
  assign row_pre_go = ctrl_enable & ~moffer_valid_reg & queue_pre_ok;
  assign row_act_go = ctrl_enable & (moffer_valid_reg ? urgent_go : queue_act_ok);
  assign row_go = row_pre_go | row_act_go;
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

  // Outputs. The bank and row of the row command are not cleared in a cycle
  // without one, because the issue decision settles last and the bank timers
  // decode the bank. Every reader qualifies them with row_valid and row_cmd.
  assign row_valid = maint_go | row_go;
  assign row_cmd   = maint_go ? moffer_cmd_reg : (row_pre_go ? `SL_CMD_PRE : (row_act_go ? `SL_CMD_ACT : `SL_CMD_NOP));
  assign row_bank = row_bank_out;
  assign row_row = maint_go ? moffer_row_reg : row_row_sel;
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
  assign retry_issue = col_go & col_retry_sel;
  assign issue_idx = col_idx;

  // Stage 1 does not yet see the row command of this cycle in the queue state,
  // so it would register the same pick again and stage 2 would drop it. The
  // queues keep out of stage 1 what this row pick makes illegal next cycle (its
  // bank, and for an ACT every ACT to its rank), from registered state alone. A
  // pick that is dropped anyway only costs those entries one cycle.
  assign row_live = row_pick & (~moffer_valid_reg | urgent_act);
  assign row_live_bank = row_bank_sel;
  assign row_live_act = row_queue_act;

endmodule
