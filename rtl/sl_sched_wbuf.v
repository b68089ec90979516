// Write-data buffer of the scheduler
//
// Host write data sits in one RAM pair under its byte mask, and the line read
// for a read-modify-write (or a scrub write-back) sits in a second pair that
// only the decode side writes. Both pairs are read together and merged under
// the mask, for a WR exactly WL - 1 cycles after it issued and for forwards in
// the cycles that WRs leave free.

`include "sl_defs.vh"

module sl_sched_wbuf (
    input wire               clk,
    input wire               rst_n,
    input wire [`SL_T_W-1:0] cfg_wl,

    // Host write data
    input wire                    ins_wr,
    input wire [`SL_WQ_IDX_W-1:0] ins_idx,
    input wire [  `SL_LINE_W-1:0] ins_data,
    input wire [  `SL_MASK_W-1:0] ins_mask,

    // Old line from a decode or a scrub write-back
    input wire                    old_wr,
    input wire [`SL_WQ_IDX_W-1:0] old_idx,
    input wire [  `SL_LINE_W-1:0] old_data,

    // WR issue
    input  wire                    wr_issue,
    input  wire [`SL_WQ_IDX_W-1:0] wr_issue_idx,
    output wire                    wr_room,
    output wire                    wr_read,
    output wire [`SL_WQ_IDX_W-1:0] wr_read_idx,

    // Entry lookups in the write queue, at wr_read_idx and at fwd_idx
    input wire [`SL_MASK_W-1:0] read_mask,
    input wire                  read_poison,
    input wire [`SL_FOLD_W-1:0] look_fold,
    input wire [`SL_MASK_W-1:0] look_mask,
    input wire                  look_poison,

    // Forward
    input  wire                    fwd_start,
    input  wire [`SL_WQ_IDX_W-1:0] fwd_idx,
    output wire                    fwd_free,
    output reg                     fwd_valid_reg,
    output wire [  `SL_LINE_W-1:0] fwd_data,
    output wire [  `SL_MASK_W-1:0] fwd_mask,
    output wire                    fwd_poison,

    // Write data towards the encoder
    output wire                  m_wdata_valid,
    output wire                  m_wdata_half,
    output wire [`SL_HALF_W-1:0] m_wdata,
    output wire [`SL_FOLD_W-1:0] m_wdata_fold,
    output wire                  m_wdata_poison,
    output wire                  empty
);

  localparam DEPTH = 8;
  localparam PTR_W = 3;

  // WR timing queue
  reg  [     `SL_T_W-1:0] cycle_reg;
  reg  [`SL_WQ_IDX_W-1:0] fifo_idx_reg  [0:DEPTH-1];
  reg  [     `SL_T_W-1:0] fifo_due_reg  [0:DEPTH-1];
  reg  [       PTR_W-1:0] head_reg;
  reg  [       PTR_W-1:0] tail_reg;
  reg  [         PTR_W:0] fill_reg;

  // Read pipeline
  reg                     wd0_valid_reg;
  reg                     wd1_valid_reg;
  reg  [  `SL_MASK_W-1:0] rd_mask_reg;
  reg                     rd_poison_reg;
  reg  [  `SL_HALF_W-1:0] wd1_data_reg;
  reg  [  `SL_FOLD_W-1:0] wd_fold_reg;
  wire [`SL_WQ_IDX_W-1:0] look_idx;
  reg                     wd_poison_reg;

  wire                    pop;
  wire                    ram_rd;
  wire [  `SL_HALF_W-1:0] new0;
  wire [  `SL_HALF_W-1:0] new1;
  wire [  `SL_HALF_W-1:0] old0;
  wire [  `SL_HALF_W-1:0] old1;
  wire [  `SL_LINE_W-1:0] merged;
  wire [  `SL_LINE_W-1:0] bit_mask;

  genvar b;

  assign pop         = (fill_reg != 0) & (fifo_due_reg[head_reg] == cycle_reg);
  assign wr_room     = (fill_reg < DEPTH);
  assign wr_read     = pop;
  assign wr_read_idx = fifo_idx_reg[head_reg];
  assign fwd_free    = ~pop;
  assign look_idx    = pop ? fifo_idx_reg[head_reg] : fwd_idx;
  assign ram_rd      = pop | fwd_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg <= {`SL_T_W{1'b0}};
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      fill_reg  <= {(PTR_W + 1) {1'b0}};
    end else begin
      cycle_reg <= cycle_reg + 1'b1;
      if (wr_issue) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      fill_reg <= fill_reg + {{PTR_W{1'b0}}, wr_issue} - {{PTR_W{1'b0}}, pop};
    end
  end

  // Data read two cycles ahead of the first half so the RAM and merge each get a cycle
  always @(posedge clk) begin
    if (wr_issue) begin
      fifo_idx_reg[tail_reg] <= wr_issue_idx;
      fifo_due_reg[tail_reg] <= cycle_reg + cfg_wl - 8'd2;
    end
  end

  // RAM pairs
  sl_ram_1r1w #(
      .DEPTH (`SL_WQ_DEPTH),
      .ADDR_W(`SL_WQ_IDX_W),
      .DATA_W(`SL_HALF_W),
      .BYTE_W(8)
  ) u_new0 (
      .clk    (clk),
      .wr_en  (ins_wr),
      .wr_addr(ins_idx),
      .wr_data(ins_data[`SL_HALF_W-1:0]),
      .wr_be  (ins_mask[`SL_HALF_MASK_W-1:0]),
      .rd_en  (ram_rd),
      .rd_addr(look_idx),
      .rd_data(new0)
  );

  sl_ram_1r1w #(
      .DEPTH (`SL_WQ_DEPTH),
      .ADDR_W(`SL_WQ_IDX_W),
      .DATA_W(`SL_HALF_W),
      .BYTE_W(8)
  ) u_new1 (
      .clk    (clk),
      .wr_en  (ins_wr),
      .wr_addr(ins_idx),
      .wr_data(ins_data[`SL_LINE_W-1:`SL_HALF_W]),
      .wr_be  (ins_mask[`SL_MASK_W-1:`SL_HALF_MASK_W]),
      .rd_en  (ram_rd),
      .rd_addr(look_idx),
      .rd_data(new1)
  );

  sl_ram_1r1w #(
      .DEPTH (`SL_WQ_DEPTH),
      .ADDR_W(`SL_WQ_IDX_W),
      .DATA_W(`SL_HALF_W),
      .BYTE_W(8)
  ) u_old0 (
      .clk    (clk),
      .wr_en  (old_wr),
      .wr_addr(old_idx),
      .wr_data(old_data[`SL_HALF_W-1:0]),
      .wr_be  ({`SL_HALF_MASK_W{1'b1}}),
      .rd_en  (ram_rd),
      .rd_addr(look_idx),
      .rd_data(old0)
  );

  sl_ram_1r1w #(
      .DEPTH (`SL_WQ_DEPTH),
      .ADDR_W(`SL_WQ_IDX_W),
      .DATA_W(`SL_HALF_W),
      .BYTE_W(8)
  ) u_old1 (
      .clk    (clk),
      .wr_en  (old_wr),
      .wr_addr(old_idx),
      .wr_data(old_data[`SL_LINE_W-1:`SL_HALF_W]),
      .wr_be  ({`SL_HALF_MASK_W{1'b1}}),
      .rd_en  (ram_rd),
      .rd_addr(look_idx),
      .rd_data(old1)
  );

  // Merge under the mask
  generate
    for (b = 0; b < `SL_MASK_W; b = b + 1) begin : g_mask
      assign bit_mask[b*8+:8] = {8{rd_mask_reg[b]}};
    end
  endgenerate

  assign merged = ({new1, new0} & bit_mask) | ({old1, old0} & ~bit_mask);

  always @(posedge clk) begin
    if (!rst_n) begin
      wd0_valid_reg <= 1'b0;
      wd1_valid_reg <= 1'b0;
      fwd_valid_reg <= 1'b0;
    end else begin
      wd0_valid_reg <= pop;
      wd1_valid_reg <= wd0_valid_reg;
      fwd_valid_reg <= fwd_start;
    end
  end

  always @(posedge clk) begin
    if (ram_rd) begin
      rd_mask_reg   <= pop ? read_mask : look_mask;
      rd_poison_reg <= pop ? read_poison : look_poison;
    end
    if (pop) begin
      wd_fold_reg   <= look_fold;
      wd_poison_reg <= read_poison;
    end
    if (wd0_valid_reg) begin
      wd1_data_reg <= merged[`SL_LINE_W-1:`SL_HALF_W];
    end
  end

  assign fwd_data       = merged;
  assign fwd_mask       = rd_mask_reg;
  assign fwd_poison     = rd_poison_reg;

  assign m_wdata_valid  = wd0_valid_reg | wd1_valid_reg;
  assign m_wdata_half   = wd1_valid_reg;
  assign m_wdata        = wd1_valid_reg ? wd1_data_reg : merged[`SL_HALF_W-1:0];
  assign m_wdata_fold   = wd_fold_reg;
  assign m_wdata_poison = wd_poison_reg;
  assign empty          = (fill_reg == 0) & ~wd0_valid_reg & ~wd1_valid_reg & ~fwd_valid_reg;

endmodule
