// Copy engine of the repair unit
//
// A copy walks its source lines column by column and then row by row, and
// offers one read at a time to the arbiter, paced by REP_PACE. Up to four
// granted lines are in flight in a window; each entry keeps the line's logical
// location for the lock and its physical destination for the scheduler, and
// leaves the window when the scheduler has placed its copy write.

`include "sl_defs.vh"

module sl_repair_copy (
    input wire clk,
    input wire rst_n,

    // Start of a copy: the whole bank (spare) or one row
    input  wire                      start,
    input  wire                      start_spare,
    input  wire                      start_back,
    input  wire                      start_sc,
    input  wire [    `SL_BANK_W-1:0] start_bank,
    input  wire [     `SL_ROW_W-1:0] start_row,
    input  wire [     `SL_ROW_W-1:0] start_last_row,
    input  wire [    `SL_BANK_W-1:0] start_dst_bank,
    input  wire [     `SL_ROW_W-1:0] start_dst_row,
    input  wire [`SL_APB_DATA_W-1:0] cfg_map_cfg,
    input  wire [`SL_REP_PACE_W-1:0] cfg_pace,
    output reg                       done,

    // Read offered to the arbiter
    output reg                      m_copy_valid,
    input  wire                     m_copy_ready,
    output reg                      m_copy_sc,
    output reg  [   `SL_BANK_W-1:0] m_copy_bank,
    output reg  [    `SL_ROW_W-1:0] m_copy_row,
    output reg  [    `SL_COL_W-1:0] m_copy_col,
    output reg  [`SL_REP_WIN_W-1:0] m_copy_slot,

    // Copy writes placed by the schedulers
    input wire [              `SL_NUM_SC-1:0] s_copy_done,
    input wire [`SL_NUM_SC*`SL_REP_WIN_W-1:0] s_copy_done_slot,

    // Window
    output reg  [           `SL_REP_WIN-1:0] lock_valid,
    output wire [           `SL_REP_WIN-1:0] lock_sc,
    output wire [`SL_REP_WIN*`SL_BANK_W-1:0] lock_bank,
    output wire [ `SL_REP_WIN*`SL_ROW_W-1:0] lock_row,
    output wire [ `SL_REP_WIN*`SL_COL_W-1:0] lock_col,
    output wire [`SL_REP_WIN*`SL_BANK_W-1:0] dst_bank,
    output wire [ `SL_REP_WIN*`SL_ROW_W-1:0] dst_row,
    output wire [ `SL_REP_WIN*`SL_COL_W-1:0] dst_col,
    output wire [             `SL_ROW_W-1:0] next_row,
    output wire [             `SL_COL_W-1:0] next_col
);

  localparam WIN = `SL_REP_WIN;
  localparam WW = `SL_REP_WIN_W;
  localparam BW = `SL_BANK_W;
  localparam RW = `SL_ROW_W;
  localparam CW = `SL_COL_W;
  localparam PW = `SL_REP_PACE_W;

  // Copy parameters
  reg                       active_reg;
  reg                       spare_reg;
  reg                       back_reg;
  reg                       sc_reg;
  reg  [            BW-1:0] bank_reg;
  reg  [            RW-1:0] last_row_reg;
  reg  [            BW-1:0] dst_bank_reg;
  reg  [            RW-1:0] dst_row_reg;

  // Next line to offer, and whether every line has been granted
  reg  [            RW-1:0] row_reg;
  reg  [            CW-1:0] col_reg;
  reg                       issued_all_reg;
  reg  [            PW-1:0] pace_reg;

  // Window entries
  reg  [            BW-1:0] win_bank_reg                        [0:WIN-1];
  reg  [            RW-1:0] win_row_reg                         [0:WIN-1];
  reg  [            CW-1:0] win_col_reg                         [0:WIN-1];
  reg  [            BW-1:0] win_dst_bank_reg                    [0:WIN-1];
  reg  [            RW-1:0] win_dst_row_reg                     [0:WIN-1];

  wire                      grant = m_copy_valid & m_copy_ready;

  // Lender of the current row of a spared bank
  wire [`SL_REP_BANK_W-1:0] spare_idx;
  wire [            RW-1:0] spare_row;
  // Membership and base are checked before a copy starts
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      spare_on;
  wire                      spare_in_reserve;
  wire [            RW-1:0] spare_base;
  wire [           WIN-1:0] free_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  sl_repair_spare u_spare (
      .row        (row_reg),
      .cfg_map_cfg(cfg_map_cfg),
      .reserve_on (spare_on),
      .spare_idx  (spare_idx),
      .spare_row  (spare_row),
      .in_reserve (spare_in_reserve),
      .base       (spare_base)
  );

  wire [`SL_REP_BANK_W-1:0] spared = bank_reg[`SL_REP_BANK_W-1:0];
  wire [`SL_REP_BANK_W-1:0] lender = spare_idx + {{(`SL_REP_BANK_W - 1) {1'b0}}, (spare_idx >= spared)};

  // Source and destination of the line at the pointer
  wire [BW-1:0] line_src_bank = back_reg ? dst_bank_reg : bank_reg;
  wire [RW-1:0] line_src_row = back_reg ? dst_row_reg : (spare_reg ? row_reg : last_row_reg);
  wire [BW-1:0] line_dst_bank = spare_reg ? {bank_reg[BW-1:`SL_REP_BANK_W], lender} :
      (back_reg ? bank_reg : dst_bank_reg);
  wire [RW-1:0] line_dst_row = spare_reg ? spare_row : (back_reg ? last_row_reg : dst_row_reg);
  wire [RW-1:0] line_row = spare_reg ? row_reg : last_row_reg;

  // Lowest free entry
  wire [WW-1:0] free_idx;
  wire free_any;

  sl_lowest_one #(
      .WIDTH  (WIN),
      .INDEX_W(WW)
  ) u_free (
      .vec   (~lock_valid),
      .onehot(free_onehot),
      .index (free_idx),
      .valid (free_any)
  );

  // Entries released by the schedulers
  reg [WIN-1:0] release_vec;
  integer s;

  always @* begin
    release_vec = {WIN{1'b0}};
    for (s = 0; s < `SL_NUM_SC; s = s + 1) begin
      if (s_copy_done[s])
        release_vec = release_vec | ({{(WIN - 1) {1'b0}}, 1'b1} << s_copy_done_slot[s*WW+:WW]);
    end
  end

  wire last_line = (col_reg == {CW{1'b1}}) && (!spare_reg || (row_reg == last_row_reg));
  wire [PW-1:0] pace_load = (cfg_pace == {PW{1'b0}}) ? {PW{1'b0}} : cfg_pace - 1'b1;

  // Walk
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      spare_reg      <= 1'b0;
      back_reg       <= 1'b0;
      sc_reg         <= 1'b0;
      bank_reg       <= {BW{1'b0}};
      last_row_reg   <= {RW{1'b0}};
      dst_bank_reg   <= {BW{1'b0}};
      dst_row_reg    <= {RW{1'b0}};
      row_reg        <= {RW{1'b0}};
      col_reg        <= {CW{1'b0}};
      issued_all_reg <= 1'b0;
      pace_reg       <= {PW{1'b0}};
      done           <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        active_reg     <= 1'b1;
        spare_reg      <= start_spare;
        back_reg       <= start_back;
        sc_reg         <= start_sc;
        bank_reg       <= start_bank;
        last_row_reg   <= start_last_row;
        dst_bank_reg   <= start_dst_bank;
        dst_row_reg    <= start_dst_row;
        row_reg        <= start_spare ? {RW{1'b0}} : start_row;
        col_reg        <= {CW{1'b0}};
        issued_all_reg <= 1'b0;
        pace_reg       <= {PW{1'b0}};
      end else if (active_reg) begin
        if (pace_reg != {PW{1'b0}}) pace_reg <= pace_reg - 1'b1;
        if (grant) begin
          pace_reg <= pace_load;
          col_reg  <= col_reg + 1'b1;
          if (col_reg == {CW{1'b1}}) row_reg <= row_reg + 1'b1;
          if (last_line) issued_all_reg <= 1'b1;
        end
        if (issued_all_reg && (lock_valid == {WIN{1'b0}})) begin
          active_reg <= 1'b0;
          done       <= 1'b1;
        end
      end
    end
  end

  // The pointer ends one line past the last one, in the row after it
  assign next_row = row_reg;
  assign next_col = col_reg;

  // Offer, steady until granted
  always @(posedge clk) begin
    if (!rst_n) begin
      m_copy_valid <= 1'b0;
      m_copy_sc    <= 1'b0;
      m_copy_bank  <= {BW{1'b0}};
      m_copy_row   <= {RW{1'b0}};
      m_copy_col   <= {CW{1'b0}};
      m_copy_slot  <= {WW{1'b0}};
    end else if (grant || start || !active_reg) begin
      m_copy_valid <= 1'b0;
    end else if (!m_copy_valid) begin
      m_copy_valid <= !issued_all_reg && free_any && (pace_reg == {PW{1'b0}});
      m_copy_sc    <= sc_reg;
      m_copy_bank  <= line_src_bank;
      m_copy_row   <= line_src_row;
      m_copy_col   <= col_reg;
      m_copy_slot  <= free_idx;
    end
  end

  // Window
  integer w;

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_valid <= {WIN{1'b0}};
    end else begin
      lock_valid <= lock_valid & ~release_vec;
      if (grant) lock_valid[m_copy_slot] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (w = 0; w < WIN; w = w + 1) begin
        win_bank_reg[w]     <= {BW{1'b0}};
        win_row_reg[w]      <= {RW{1'b0}};
        win_col_reg[w]      <= {CW{1'b0}};
        win_dst_bank_reg[w] <= {BW{1'b0}};
        win_dst_row_reg[w]  <= {RW{1'b0}};
      end
    end else if (grant) begin
      win_bank_reg[m_copy_slot]     <= back_reg ? bank_reg : line_src_bank;
      win_row_reg[m_copy_slot]      <= line_row;
      win_col_reg[m_copy_slot]      <= col_reg;
      win_dst_bank_reg[m_copy_slot] <= line_dst_bank;
      win_dst_row_reg[m_copy_slot]  <= line_dst_row;
    end
  end

  genvar g;
  generate
    for (g = 0; g < WIN; g = g + 1) begin : g_win
      assign lock_sc[g]          = sc_reg;
      assign lock_bank[g*BW+:BW] = win_bank_reg[g];
      assign lock_row[g*RW+:RW]  = win_row_reg[g];
      assign lock_col[g*CW+:CW]  = win_col_reg[g];
      assign dst_bank[g*BW+:BW]  = win_dst_bank_reg[g];
      assign dst_row[g*RW+:RW]   = win_dst_row_reg[g];
      assign dst_col[g*CW+:CW]   = win_col_reg[g];
    end
  endgenerate

endmodule
