// Frequent-row tracker: a 16-entry Misra-Gries table per bank in one RAM word
//
// Each ACT reads its bank's word (stage E), picks the source and compares
// every entry against the row (stage A), updates all sixteen entries at once
// and decides a trigger (stage B), and writes the word back (stage C). The
// finish of a victim refresh runs through the same stages, so a second
// aggressor of the bank that waited with its count kept triggers in order
// with the ACTs around it. A clear marks every bank stale in one cycle.

`include "sl_defs.vh"

module sl_rh_mg (
    input wire clk,
    input wire rst_n,
    input wire ctrl_enable,

    // Issued ACT, registered on entry
    input wire                  act_valid,
    input wire [`SL_BANK_W-1:0] act_bank,
    input wire [ `SL_ROW_W-1:0] act_row,

    // Finished victim refresh
    input wire                  fin_valid,
    input wire [`SL_BANK_W-1:0] fin_bank,

    // Settings
    input wire                    cfg_en,
    input wire [`SL_MG_CNT_W-1:0] cfg_thresh,
    input wire [            15:0] cfg_refw_mult,
    input wire [            15:0] cfg_refi,

    // New aggressor
    output wire                  trig_valid,
    output wire [`SL_BANK_W-1:0] trig_bank,
    output wire [ `SL_ROW_W-1:0] trig_row
);

  localparam NB = `SL_NUM_BANKS;
  localparam NE = `SL_MG_ENTRIES;
  localparam RW = `SL_ROW_W;
  localparam KW = `SL_MG_CNT_W;
  localparam BW = `SL_BANK_W;
  localparam EW = RW + KW;
  localparam WORD_W = NE * EW;
  localparam EPOCH_W = 2;
  localparam [KW-1:0] COUNT_MAX = {KW{1'b1}};

  // Entry i is bits i*EW +: EW, count in the low KW bits and row above it

  // Clear interval
  reg  [       15:0] refi_count_reg;
  reg  [       15:0] window_count_reg;
  reg  [EPOCH_W-1:0] epoch_reg;
  reg  [     NB-1:0] stale_reg;
  wire               tick;
  wire               refi_wrap;
  wire               clear;

  assign tick = ctrl_enable & (|cfg_refi) & (|cfg_refw_mult);
  assign refi_wrap = tick & (({1'b0, refi_count_reg} + 17'd1) >= {1'b0, cfg_refi});
  assign clear = refi_wrap & (({1'b0, window_count_reg} + 17'd1) >= {1'b0, cfg_refw_mult});

  always @(posedge clk) begin
    if (!rst_n) begin
      refi_count_reg   <= 16'd0;
      window_count_reg <= 16'd0;
    end else if (tick) begin
      refi_count_reg <= refi_wrap ? 16'd0 : refi_count_reg + 16'd1;
      if (refi_wrap) window_count_reg <= clear ? 16'd0 : window_count_reg + 16'd1;
    end
  end

  // Thresholds, registered
  reg          thresh_on_reg;
  reg          thresh_one_reg;
  reg [KW-1:0] thresh_reg;
  reg [KW-1:0] thresh_less_reg;
  reg [  KW:0] thresh_more_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      thresh_on_reg   <= 1'b0;
      thresh_one_reg  <= 1'b0;
      thresh_reg      <= {KW{1'b0}};
      thresh_less_reg <= {KW{1'b0}};
      thresh_more_reg <= {(KW + 1) {1'b0}};
    end else begin
      thresh_on_reg   <= |cfg_thresh;
      thresh_one_reg  <= cfg_thresh == {{(KW - 1) {1'b0}}, 1'b1};
      thresh_reg      <= cfg_thresh;
      thresh_less_reg <= cfg_thresh - 1'b1;
      thresh_more_reg <= {1'b0, cfg_thresh} + 1'b1;
    end
  end

  // Pipeline registers
  reg                fin_pend_reg;
  reg  [     BW-1:0] fin_bank_reg;
  reg                fin_en_reg;

  reg                a_valid_reg;
  reg                a_fin_reg;
  reg                a_en_reg;
  reg  [     BW-1:0] a_bank_reg;
  reg  [     RW-1:0] a_row_reg;
  reg  [EPOCH_W-1:0] a_epoch_reg;
  reg                a_from_c_reg;
  reg                a_from_d_reg;
  reg                a_source_ok_reg;
  reg                a_behind_fin_reg;

  reg                b_valid_reg;
  reg                b_fin_reg;
  reg                b_en_reg;
  reg  [     BW-1:0] b_bank_reg;
  reg  [     RW-1:0] b_row_reg;
  reg  [EPOCH_W-1:0] b_epoch_reg;
  reg  [ WORD_W-1:0] b_word_reg;
  reg  [     NE-1:0] b_hit_reg;
  reg  [     NE-1:0] b_free_first_reg;
  reg                b_hit_any_reg;
  reg                b_zero_any_reg;
  reg                b_busy_reg;
  reg  [     NE-1:0] b_ge_now_reg;
  reg  [     NE-1:0] b_ge_inc_reg;
  reg  [     NE-1:0] b_ge_dec_reg;

  reg                c_valid_reg;
  reg  [     BW-1:0] c_bank_reg;
  reg  [EPOCH_W-1:0] c_epoch_reg;
  reg  [ WORD_W-1:0] c_word_reg;

  reg  [ WORD_W-1:0] d_word_reg;

  reg  [     NB-1:0] busy_reg;

  // Stage E: an ACT, or else a waiting finish. A finish right behind an ACT
  // to its own bank waits one cycle, because stage A has no path from the
  // word being updated in stage B.
  wire               fin_go;
  wire               e_valid;
  wire               e_fin;
  wire [     BW-1:0] e_bank;
  wire [ WORD_W-1:0] ram_rd_data;

  assign fin_go  = fin_pend_reg & ~act_valid & ~(a_valid_reg & (a_bank_reg == fin_bank_reg));
  assign e_valid = act_valid | fin_go;
  assign e_fin   = ~act_valid;
  assign e_bank  = act_valid ? act_bank : fin_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fin_pend_reg <= 1'b0;
      fin_bank_reg <= {BW{1'b0}};
      fin_en_reg   <= 1'b0;
    end else if (fin_valid) begin
      fin_pend_reg <= 1'b1;
      fin_bank_reg <= fin_bank;
      fin_en_reg   <= cfg_en;
    end else if (fin_go) begin
      fin_pend_reg <= 1'b0;
    end
  end

  // Source of the word: the op one or two stages ahead when it wrote this
  // bank, since its write is not yet visible in the RAM read, else the RAM.
  // A word from before the latest clear reads as an empty table.
  wire from_c_next = b_valid_reg & (b_bank_reg == e_bank);
  wire from_d_next = c_valid_reg & (c_bank_reg == e_bank);
  wire source_ok_next = from_c_next ? (b_epoch_reg == epoch_reg) :
                        from_d_next ? (c_epoch_reg == epoch_reg) : ~stale_reg[e_bank];
  wire behind_fin_next = a_valid_reg & a_fin_reg & (a_bank_reg == e_bank);

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg      <= 1'b0;
      a_fin_reg        <= 1'b0;
      a_en_reg         <= 1'b0;
      a_bank_reg       <= {BW{1'b0}};
      a_row_reg        <= {RW{1'b0}};
      a_epoch_reg      <= {EPOCH_W{1'b0}};
      a_from_c_reg     <= 1'b0;
      a_from_d_reg     <= 1'b0;
      a_source_ok_reg  <= 1'b0;
      a_behind_fin_reg <= 1'b0;
    end else begin
      a_valid_reg      <= e_valid;
      a_fin_reg        <= e_fin;
      a_en_reg         <= act_valid | fin_en_reg;
      a_bank_reg       <= e_bank;
      a_row_reg        <= act_row;
      a_epoch_reg      <= epoch_reg;
      a_from_c_reg     <= from_c_next;
      a_from_d_reg     <= from_d_next;
      a_source_ok_reg  <= source_ok_next;
      a_behind_fin_reg <= behind_fin_next;
    end
  end

  sl_ram_1r1w #(
      .DEPTH (NB),
      .ADDR_W(BW),
      .DATA_W(WORD_W),
      .BYTE_W(WORD_W)
  ) u_table (
      .clk    (clk),
      .wr_en  (c_valid_reg),
      .wr_addr(c_bank_reg),
      .wr_data(c_word_reg),
      .wr_be  (1'b1),
      .rd_en  (e_valid),
      .rd_addr(e_bank),
      .rd_data(ram_rd_data)
  );

  // A finish in stage B triggers the lowest entry at or above the threshold,
  // which needs only its own registered compares. An ACT right behind it on
  // the same bank read the word before that write, so that entry is taken as
  // free in stage A.
  reg [NE-1:0] fin_trig;
  reg fin_seen;
  integer f;

  always @* begin
    fin_seen = 1'b0;
    for (f = 0; f < NE; f = f + 1) begin
      fin_trig[f] = b_en_reg & thresh_on_reg & b_ge_now_reg[f] & ~fin_seen;
      fin_seen    = fin_seen | b_ge_now_reg[f];
    end
  end

  // Stage A: entry compares
  wire [WORD_W-1:0] a_word_raw = a_from_c_reg ? c_word_reg : a_from_d_reg ? d_word_reg : ram_rd_data;
  wire [WORD_W-1:0] a_word_src = a_source_ok_reg ? a_word_raw : {WORD_W{1'b0}};
  wire [NE-1:0] a_fixed = a_behind_fin_reg ? fin_trig : {NE{1'b0}};
  reg [WORD_W-1:0] a_word;
  reg [NE-1:0] a_hit;
  reg [NE-1:0] a_zero;
  reg [NE-1:0] a_ge_now;
  reg [NE-1:0] a_ge_inc;
  reg [NE-1:0] a_ge_dec;
  reg [NE-1:0] a_free_first;
  reg [KW-1:0] a_count;
  reg a_seen_zero;
  integer i;

  always @* begin
    a_word      = a_word_src;
    a_seen_zero = 1'b0;
    for (i = 0; i < NE; i = i + 1) begin
      a_count          = a_fixed[i] ? {KW{1'b0}} : a_word_src[i*EW+:KW];
      a_word[i*EW+:KW] = a_count;
      a_zero[i]        = (a_count == {KW{1'b0}});
      a_hit[i]         = ~a_zero[i] & (a_word_src[i*EW+KW+:RW] == a_row_reg);
      a_ge_now[i]      = (a_count >= thresh_reg);
      a_ge_inc[i]      = (a_count >= thresh_less_reg);
      a_ge_dec[i]      = ({1'b0, a_count} >= thresh_more_reg);
      a_free_first[i]  = a_zero[i] & ~a_seen_zero;
      a_seen_zero      = a_seen_zero | a_zero[i];
    end
  end

  // Pending victim refresh of the bank as stage B will see it, after the
  // update of a finish on the same bank now in stage B
  wire a_busy = (b_valid_reg & b_fin_reg & (b_bank_reg == a_bank_reg)) ? |fin_trig :
                busy_reg[a_bank_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg      <= 1'b0;
      b_fin_reg        <= 1'b0;
      b_en_reg         <= 1'b0;
      b_bank_reg       <= {BW{1'b0}};
      b_row_reg        <= {RW{1'b0}};
      b_epoch_reg      <= {EPOCH_W{1'b0}};
      b_word_reg       <= {WORD_W{1'b0}};
      b_hit_reg        <= {NE{1'b0}};
      b_free_first_reg <= {NE{1'b0}};
      b_hit_any_reg    <= 1'b0;
      b_zero_any_reg   <= 1'b0;
      b_busy_reg       <= 1'b0;
      b_ge_now_reg     <= {NE{1'b0}};
      b_ge_inc_reg     <= {NE{1'b0}};
      b_ge_dec_reg     <= {NE{1'b0}};
    end else begin
      b_valid_reg      <= a_valid_reg;
      b_fin_reg        <= a_fin_reg;
      b_en_reg         <= a_en_reg;
      b_bank_reg       <= a_bank_reg;
      b_row_reg        <= a_row_reg;
      b_epoch_reg      <= a_epoch_reg;
      b_word_reg       <= a_word;
      b_hit_reg        <= a_hit;
      b_free_first_reg <= a_free_first;
      b_hit_any_reg    <= |a_hit;
      b_zero_any_reg   <= |a_zero;
      b_busy_reg       <= a_busy;
      b_ge_now_reg     <= a_ge_now;
      b_ge_inc_reg     <= a_ge_inc;
      b_ge_dec_reg     <= a_ge_dec;
    end
  end

  // Stage B: update every entry at once and pick the trigger
  reg [NE-1:0] b_ge;
  reg [NE-1:0] b_trig;
  reg [WORD_W-1:0] b_word_next;
  reg [RW-1:0] b_trig_row;
  reg [KW-1:0] b_count;
  reg [RW-1:0] b_row;
  reg b_seen_ge;
  wire b_act = b_valid_reg & ~b_fin_reg;
  wire b_can_trig = b_valid_reg & b_en_reg & thresh_on_reg & (b_fin_reg | ~b_busy_reg);
  integer k;

  always @* begin
    b_seen_ge   = 1'b0;
    b_ge        = {NE{1'b0}};
    b_trig      = {NE{1'b0}};
    b_word_next = b_word_reg;
    b_trig_row  = {RW{1'b0}};
    for (k = 0; k < NE; k = k + 1) begin
      b_count = b_word_reg[k*EW+:KW];
      b_row   = b_word_reg[k*EW+KW+:RW];
      b_ge[k] = b_ge_now_reg[k];
      if (b_act) begin
        if (b_hit_reg[k]) begin
          if (b_count != COUNT_MAX) b_count = b_count + 1'b1;
          b_ge[k] = b_ge_inc_reg[k];
        end else if (!b_hit_any_reg && b_free_first_reg[k]) begin
          b_count = {{(KW - 1) {1'b0}}, 1'b1};
          b_row   = b_row_reg;
          b_ge[k] = thresh_one_reg;
        end else if (!b_hit_any_reg && !b_zero_any_reg) begin
          b_count = b_count - 1'b1;
          b_ge[k] = b_ge_dec_reg[k];
        end
      end

      // Lowest entry at or above the threshold triggers
      b_trig[k] = b_can_trig & b_ge[k] & ~b_seen_ge;
      b_seen_ge = b_seen_ge | b_ge[k];
      if (b_trig[k]) begin
        b_count    = {KW{1'b0}};
        b_trig_row = b_row;
      end
      b_word_next[k*EW+:EW] = {b_row, b_count};
    end
  end

  assign trig_valid = |b_trig;
  assign trig_bank  = b_bank_reg;
  assign trig_row   = b_trig_row;

  // Tracker's own view of a pending victim refresh, in command order
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {NB{1'b0}};
    end else if (b_valid_reg) begin
      if (trig_valid) busy_reg[b_bank_reg] <= 1'b1;
      else if (b_fin_reg) busy_reg[b_bank_reg] <= 1'b0;
    end
  end

  // Stage C: write back; stage D keeps the word written for one more cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
      c_bank_reg  <= {BW{1'b0}};
      c_epoch_reg <= {EPOCH_W{1'b0}};
      c_word_reg  <= {WORD_W{1'b0}};
      d_word_reg  <= {WORD_W{1'b0}};
    end else begin
      c_valid_reg <= b_valid_reg;
      c_bank_reg  <= b_bank_reg;
      c_epoch_reg <= b_epoch_reg;
      c_word_reg  <= b_word_next;
      d_word_reg  <= c_word_reg;
    end
  end

  // Stale flags: the RAM holds no reset, so every bank starts stale. A word
  // written by an op from before the latest clear leaves its bank stale.
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= {EPOCH_W{1'b0}};
      stale_reg <= {NB{1'b1}};
    end else if (clear) begin
      epoch_reg <= epoch_reg + 1'b1;
      stale_reg <= {NB{1'b1}};
    end else if (c_valid_reg && (c_epoch_reg == epoch_reg)) begin
      stale_reg[c_bank_reg] <= 1'b0;
    end
  end

endmodule
