// Victim refresh: aggressor holds and the request towards the scheduler
//
// Each bank holds at most one aggressor row, whose ACTs stay held until both
// of its victims are done. The lowest bank with an aggressor is served next,
// one victim row per request (row - 1, then row + 1), and a victim outside
// the rows in use is skipped. The finish is reported to the tracker and to
// the mitigation counters.

`include "sl_defs.vh"

module sl_rh_vr (
    input wire clk,
    input wire rst_n,

    // New aggressor from the tracker
    input wire                  trig_valid,
    input wire [`SL_BANK_W-1:0] trig_bank,
    input wire [ `SL_ROW_W-1:0] trig_row,

    // Highest row in use
    input wire [`SL_ROW_W-1:0] row_top,

    // Banks whose victim refresh an urgent streaming read waits for
    input wire [`SL_NUM_BANKS-1:0] prefer,

    // Victim refresh request, one victim row at a time
    output reg                   m_vr_valid,
    output reg  [`SL_BANK_W-1:0] m_vr_bank,
    output reg  [ `SL_ROW_W-1:0] m_vr_row,
    input  wire                  m_vr_done,

    // Bank of the request, one-hot
    output wire [`SL_NUM_BANKS-1:0] m_vr_hot,

    // Aggressor rows held
    output wire [          `SL_NUM_BANKS-1:0] agg_valid,
    output wire [`SL_NUM_BANKS*`SL_ROW_W-1:0] agg_row,

    // Finished victim refresh
    output wire                  fin_valid,
    output wire [`SL_BANK_W-1:0] fin_bank
);

  localparam NB = `SL_NUM_BANKS;
  localparam RW = `SL_ROW_W;
  localparam BW = `SL_BANK_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_LOAD = 2'd1;
  localparam [1:0] ST_LOW = 2'd2;
  localparam [1:0] ST_HIGH = 2'd3;

  reg  [      1:0] state_reg;
  reg  [   NB-1:0] agg_valid_reg;
  reg  [NB*RW-1:0] agg_row_reg;
  reg  [   NB-1:0] load_hot_reg;
  reg  [   RW-1:0] high_row_reg;
  reg              high_ok_reg;
  reg  [   NB-1:0] done_hot_reg;
  wire [   NB-1:0] held;

  // Lowest bank with an aggressor
  wire [   NB-1:0] pick_hot;
  wire [   BW-1:0] pick_bank;
  wire             pick_any;

  genvar n;
  genvar j;

  // Lowest waiting bank, among those an urgent streaming read waits for if any
  wire [NB-1:0] prefer_valid = held & prefer;
  wire [NB-1:0] pick_vec = |prefer_valid ? prefer_valid : held;

  sl_lowest_one #(
      .WIDTH  (NB),
      .INDEX_W(BW)
  ) u_pick (
      .vec   (pick_vec),
      .onehot(pick_hot),
      .index (pick_bank),
      .valid (pick_any)
  );

  // Row of the loaded aggressor. Only the one-hot bank is registered at the
  // pick, and the row is selected in the load cycle, to keep the priority pick
  // and the row select out of one cycle. The tracker never writes the row of a
  // held bank, so it is the row seen at the pick.
  //
  // The one-hot bank also goes to the scheduler, which selects and compares
  // by it instead of by m_vr_bank, whose fan-out was on the maintenance path.
  // It resets to bank 0 as m_vr_bank does, so it is that bank's decode in
  // every cycle.
  wire [RW-1:0] aggressor;

  generate
    for (j = 0; j < RW; j = j + 1) begin : g_load_bit
      wire [NB-1:0] row_bit;
      for (n = 0; n < NB; n = n + 1) begin : g_index
        assign row_bit[n] = agg_row_reg[n*RW+j];
      end
      assign aggressor[j] = |(load_hot_reg & row_bit);
    end
  endgenerate

  // Victim rows of the loaded aggressor
  wire low_ok = |aggressor;
  wire high_ok = aggressor < row_top;
  wire [RW-1:0] low_row = aggressor - 1'b1;
  wire [RW-1:0] high_row = aggressor + 1'b1;

  wire finish_load = (state_reg == ST_LOAD) & ~low_ok & ~high_ok;
  wire finish_done = m_vr_done & (((state_reg == ST_LOW) & ~high_ok_reg) | (state_reg == ST_HIGH));
  wire finish = finish_load | finish_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= ST_IDLE;
      load_hot_reg <= {{(NB - 1) {1'b0}}, 1'b1};
      high_row_reg <= {RW{1'b0}};
      high_ok_reg  <= 1'b0;
      m_vr_valid   <= 1'b0;
      m_vr_bank    <= {BW{1'b0}};
      m_vr_row     <= {RW{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (pick_any) begin
            state_reg    <= ST_LOAD;
            m_vr_bank    <= pick_bank;
            load_hot_reg <= pick_hot;
          end
        end
        ST_LOAD: begin
          high_row_reg <= high_row;
          high_ok_reg  <= high_ok;
          if (low_ok) begin
            state_reg  <= ST_LOW;
            m_vr_valid <= 1'b1;
            m_vr_row   <= low_row;
          end else if (high_ok) begin
            state_reg  <= ST_HIGH;
            m_vr_valid <= 1'b1;
            m_vr_row   <= high_row;
          end else begin
            state_reg <= ST_IDLE;
          end
        end
        ST_LOW: begin
          if (m_vr_done) begin
            if (high_ok_reg) begin
              state_reg <= ST_HIGH;
              m_vr_row  <= high_row_reg;
            end else begin
              state_reg  <= ST_IDLE;
              m_vr_valid <= 1'b0;
            end
          end
        end
        default: begin
          if (m_vr_done) begin
            state_reg  <= ST_IDLE;
            m_vr_valid <= 1'b0;
          end
        end
      endcase
    end
  end

  // Aggressor holds: set by the tracker, released when the bank's victim
  // refresh finishes. The tracker never triggers a bank that is still held.
  // The done of the last victim arrives late in the cycle, so only its one-hot
  // bank is registered and the hold is cleared from it a cycle later. The
  // flags leave masked by that register, so the scheduler and the pick see the
  // release in the same cycle as before.
  always @(posedge clk) begin
    if (!rst_n) begin
      done_hot_reg <= {NB{1'b0}};
    end else begin
      done_hot_reg <= load_hot_reg & {NB{finish_done}};
    end
  end

  assign held = agg_valid_reg & ~done_hot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      agg_valid_reg <= {NB{1'b0}};
      agg_row_reg   <= {NB * RW{1'b0}};
    end else begin
      agg_valid_reg <= held;
      if (finish_load) agg_valid_reg[m_vr_bank] <= 1'b0;
      if (trig_valid) begin
        agg_valid_reg[trig_bank]      <= 1'b1;
        agg_row_reg[trig_bank*RW+:RW] <= trig_row;
      end
    end
  end

  assign agg_valid = held;
  assign agg_row   = agg_row_reg;
  assign fin_valid = finish;
  assign fin_bank  = m_vr_bank;
  assign m_vr_hot  = load_hot_reg;

endmodule
