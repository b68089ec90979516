// Patrol scrubber, requester 6 of the arbiter
//
// A line counter walks the mapped space with the subchannel in its lowest bit,
// then column, bank, bank group, rank (when in use) and row, and offers one read
// at a time. The next offer waits SCRUB_INTERVAL cycles from the grant. After the
// last line is granted the walk waits until every scrub read handed out has
// completed, reports the end of the pass and starts again at the first line.
// The walk never enters the spare reserve: its last row is the one below the
// reserve base.

`include "sl_defs.vh"

module sl_ras_scrub (
    input wire clk,
    input wire rst_n,

    // Configuration
    input wire                            cfg_scrub_en,
    input wire [`SL_SCRUB_INTERVAL_W-1:0] cfg_interval,
    input wire [                     4:0] cfg_row_bits,
    input wire                            cfg_rank_en,
    input wire                            cfg_reserve_on,
    input wire [           `SL_ROW_W-1:0] cfg_reserve_base,

    // Scrub reads finished in each scheduler
    input wire [`SL_NUM_SC-1:0] s_done,

    // Read offered to the arbiter
    output wire                  m_scrub_valid,
    input  wire                  m_scrub_ready,
    output wire                  m_scrub_sc,
    output wire [`SL_BANK_W-1:0] m_scrub_bank,
    output wire [ `SL_ROW_W-1:0] m_scrub_row,
    output wire [ `SL_COL_W-1:0] m_scrub_col,

    // One pulse at the end of each pass
    output wire m_pass
);

  localparam IW = `SL_SCRUB_INTERVAL_W;
  localparam RW = `SL_ROW_W;
  // Subchannel, column, bank and bank group: the fields every map has
  localparam LOW_W = 1 + `SL_COL_W + `SL_BA_W + `SL_BG_W;
  // Scrub reads in flight are bounded by the two read queues
  localparam OUT_W = `SL_RQ_CNT_W + 2;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WALK = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;

  // Configuration, registered off the register file
  reg [IW-1:0] interval_m1_reg;
  reg [RW-1:0] row_mask_reg;
  reg [RW-1:0] row_limit_reg;
  reg          rank_en_reg;
  reg          en_reg;
  reg          en_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      interval_m1_reg <= {IW{1'b0}};
      row_mask_reg    <= {RW{1'b0}};
      row_limit_reg   <= {RW{1'b0}};
      rank_en_reg     <= 1'b0;
      en_reg          <= 1'b0;
      en_last_reg     <= 1'b0;
    end else begin
      interval_m1_reg <= (cfg_interval == {IW{1'b0}}) ? {IW{1'b0}} : cfg_interval - 1'b1;
      row_mask_reg    <= ~({RW{1'b1}} << cfg_row_bits);
      row_limit_reg   <= cfg_reserve_on ? cfg_reserve_base - 1'b1 : ~({RW{1'b1}} << cfg_row_bits);
      rank_en_reg     <= cfg_rank_en;
      en_reg          <= cfg_scrub_en;
      en_last_reg     <= en_reg;
    end
  end

  // Setting SCRUB_EN restarts the walk at the first line
  wire             start = en_reg & ~en_last_reg;

  // Walk state
  reg  [      1:0] state_reg;
  reg              valid_reg;
  reg  [   IW-1:0] wait_reg;
  reg  [LOW_W-1:0] low_reg;
  reg              rank_reg;
  reg  [   RW-1:0] row_reg;
  reg  [OUT_W-1:0] out_reg;
  reg              pass_reg;

  wire             grant = valid_reg & m_scrub_ready;
  wire             low_last = &low_reg;
  wire             rank_last = rank_reg | ~rank_en_reg;
  wire             row_last = (row_reg >= row_limit_reg);
  // A map written while the controller is disabled can leave the walk beyond its
  // new last row. The walk then starts again at the first line, so that no line of
  // the reserve is offered.
  wire             beyond = (row_reg > row_limit_reg);
  wire             line_last = low_last & rank_last & row_last;
  wire             wait_ending = (wait_reg[IW-1:1] == {(IW - 1) {1'b0}});
  wire             drained = (out_reg == {OUT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      valid_reg <= 1'b0;
      wait_reg  <= {IW{1'b0}};
      low_reg   <= {LOW_W{1'b0}};
      rank_reg  <= 1'b0;
      row_reg   <= {RW{1'b0}};
      pass_reg  <= 1'b0;
    end else begin
      pass_reg <= 1'b0;
      if (wait_reg != {IW{1'b0}}) wait_reg <= wait_reg - 1'b1;

      if (!en_reg) begin
        state_reg <= ST_IDLE;
        valid_reg <= 1'b0;
        wait_reg  <= {IW{1'b0}};
      end else if (start || (beyond && state_reg == ST_WALK)) begin
        state_reg <= ST_WALK;
        valid_reg <= start;
        wait_reg  <= {IW{1'b0}};
        low_reg   <= {LOW_W{1'b0}};
        rank_reg  <= 1'b0;
        row_reg   <= {RW{1'b0}};
      end else begin
        case (state_reg)
          ST_WALK: begin
            if (grant) begin
              wait_reg  <= interval_m1_reg;
              valid_reg <= (interval_m1_reg == {IW{1'b0}}) & ~line_last;
              if (line_last) state_reg <= ST_DRAIN;
              low_reg <= low_reg + 1'b1;
              if (low_last) begin
                rank_reg <= rank_en_reg & ~rank_reg;
                if (rank_last) row_reg <= row_last ? {RW{1'b0}} : (row_reg + 1'b1) & row_mask_reg;
              end
            end else if (!valid_reg && wait_ending) begin
              valid_reg <= 1'b1;
            end
          end
          ST_DRAIN: begin
            if (drained) begin
              state_reg <= ST_WALK;
              valid_reg <= wait_ending;
              pass_reg  <= 1'b1;
            end
          end
          default: begin
            state_reg <= ST_IDLE;
            valid_reg <= 1'b0;
          end
        endcase
      end
    end
  end

  // Scrub reads granted and not yet completed
  always @(posedge clk) begin
    if (!rst_n) begin
      out_reg <= {OUT_W{1'b0}};
    end else begin
      out_reg <= out_reg + {{(OUT_W - 1) {1'b0}}, grant} - {{(OUT_W - 1) {1'b0}}, s_done[0]} -
          {{(OUT_W - 1) {1'b0}}, s_done[1]};
    end
  end

  assign m_scrub_valid = valid_reg;
  assign m_scrub_sc = low_reg[0];
  assign m_scrub_col = low_reg[1+:`SL_COL_W];
  assign m_scrub_bank = {
    rank_reg & rank_en_reg, low_reg[LOW_W-1-:`SL_BG_W], low_reg[1+`SL_COL_W+:`SL_BA_W]
  };
  assign m_scrub_row = row_reg & row_mask_reg;
  assign m_pass = pass_reg;

endmodule
