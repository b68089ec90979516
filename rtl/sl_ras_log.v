// Error log, a FIFO of eight decode-event records
//
// The head record is shown to the register file and all zero while the log is
// empty. A pop and a push in one cycle are both taken, the pop first, so a push
// into a full log is kept when software pops in the same cycle. Only a push that
// still finds no room is dropped and reported, and it sets the overflow flag.

`include "sl_defs.vh"

module sl_ras_log (
    input wire clk,
    input wire rst_n,

    // Record to append
    input  wire                      s_push_valid,
    input  wire [ `SL_ECC_RES_W-1:0] s_push_type,
    input  wire [    `SL_PORT_W-1:0] s_push_port,
    input  wire                      s_push_sc,
    input  wire                      s_push_retry,
    input  wire [    `SL_FOLD_W-1:0] s_push_fold,
    input  wire [`SL_ERR_SYND_W-1:0] s_push_synd,
    output wire                      m_push_drop,

    // Register file side
    input  wire                        pop,
    input  wire                        ovf_clr,
    output wire [`SL_ERRLOG_CNT_W-1:0] log_count,
    output wire                        log_ovf,
    output wire [  `SL_APB_DATA_W-1:0] log_info,
    output wire [  `SL_APB_DATA_W-1:0] log_addr,
    output wire [  `SL_APB_DATA_W-1:0] log_synd
);

  localparam DEPTH = `SL_ERRLOG_DEPTH;
  localparam PTR_W = 3;
  localparam CNT_W = `SL_ERRLOG_CNT_W;
  localparam INFO_W = `SL_ECC_RES_W + `SL_PORT_W + 2;
  localparam [CNT_W-1:0] FULL = DEPTH[CNT_W-1:0];

  // Record storage
  reg  [        INFO_W-1:0] info_reg                                                    [0:DEPTH-1];
  reg  [    `SL_FOLD_W-1:0] fold_reg                                                    [0:DEPTH-1];
  reg  [`SL_ERR_SYND_W-1:0] synd_reg                                                    [0:DEPTH-1];
  reg  [         PTR_W-1:0] wr_ptr_reg;
  reg  [         PTR_W-1:0] rd_ptr_reg;
  reg  [         CNT_W-1:0] count_reg;
  reg                       ovf_reg;

  wire                      empty = (count_reg == {CNT_W{1'b0}});
  wire                      pop_take = pop & ~empty;
  wire                      push_take = s_push_valid & ((count_reg != FULL) | pop_take);
  wire                      push_drop = s_push_valid & ~push_take;

  always @(posedge clk) begin
    if (push_take) begin
      info_reg[wr_ptr_reg] <= {s_push_retry, s_push_sc, s_push_port, s_push_type};
      fold_reg[wr_ptr_reg] <= s_push_fold;
      synd_reg[wr_ptr_reg] <= s_push_synd;
    end
  end

  // Pointers and count
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (push_take) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (pop_take) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      if (push_take && !pop_take) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop_take && !push_take) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Overflow flag, a drop wins over a clear in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      ovf_reg <= 1'b0;
    end else begin
      ovf_reg <= (ovf_reg & ~ovf_clr) | push_drop;
    end
  end

  // Head record
  wire [        INFO_W-1:0] head_info = empty ? {INFO_W{1'b0}} : info_reg[rd_ptr_reg];
  wire [    `SL_FOLD_W-1:0] head_fold = empty ? {`SL_FOLD_W{1'b0}} : fold_reg[rd_ptr_reg];
  wire [`SL_ERR_SYND_W-1:0] head_synd = empty ? {`SL_ERR_SYND_W{1'b0}} : synd_reg[rd_ptr_reg];

  reg  [`SL_APB_DATA_W-1:0] info_word;

  always @(*) begin
    info_word = {`SL_APB_DATA_W{1'b0}};
    info_word[`SL_ERRLOG_INFO_TYPE] = head_info[`SL_ECC_RES_W-1:0];
    info_word[`SL_ERRLOG_INFO_PORT] = head_info[`SL_ECC_RES_W+:`SL_PORT_W];
    info_word[`SL_ERRLOG_INFO_SC] = head_info[INFO_W-2];
    info_word[`SL_ERRLOG_INFO_RETRY] = head_info[INFO_W-1];
  end

  assign m_push_drop = push_drop;
  assign log_count   = count_reg;
  assign log_ovf     = ovf_reg;
  assign log_info    = info_word;
  assign log_addr    = {{(`SL_APB_DATA_W - `SL_FOLD_W) {1'b0}}, head_fold};
  assign log_synd    = head_synd;

endmodule
