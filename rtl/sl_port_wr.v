// Write side of one port: AW check stage, W queue, line splitter and B
//
// W beats queue up independently of AW. The splitter walks the beats of one
// checked burst, merges them into a line accumulator and emits a line when the
// next beat leaves it. A WRAP burst that starts inside a line and comes back to
// it parks the first part of that line and emits it merged, last. B waits until
// every emitted line has been admitted and goes out in AW order.

`include "sl_defs.vh"

module sl_port_wr #(
    parameter ID_W = `SL_AXI_ID_W
) (
    input wire clk,
    input wire rst_n,

    // AXI4 write address
    input  wire [           ID_W-1:0] s_axi_awid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi_awlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi_awsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi_awburst,
    input  wire                       s_axi_awvalid,
    output wire                       s_axi_awready,
    // AXI4 write data
    input  wire [ `SL_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [ `SL_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                       s_axi_wvalid,
    output wire                       s_axi_wready,
    // AXI4 write response
    output wire [           ID_W-1:0] s_axi_bid,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi_bresp,
    output wire                       s_axi_bvalid,
    input  wire                       s_axi_bready,

    // No AW is taken in a firewall commit cycle
    input wire aw_block,

    // Firewall and range check
    output wire [`SL_FW_PAGE_W-1:0] chk_lo_page,
    output wire [ `SL_AXI_ADDR_W:0] chk_hi_addr,
    input  wire                     chk_legal,

    // Line requests; a granted line with an empty mask is dropped
    output wire                       wr_want,
    input  wire                       wr_grant,
    output wire                       wr_nonzero,
    output wire [`SL_LINE_ADDR_W-1:0] wr_line,
    output wire [     `SL_MASK_W-1:0] wr_mask,
    output wire [     `SL_LINE_W-1:0] wr_data,
    input  wire                       wr_admit,

    // Events for the counters
    output wire                      ev_decerr,
    output wire                      ev_beat,
    output wire [`SL_AXI_SIZE_W-1:0] ev_beat_size
);

  localparam OFS_W = 12;
  localparam CMASK_W = 9;
  localparam LM_W = 3;
  localparam SPAN_W = 14;
  localparam W_DEPTH = 4;
  localparam W_IDX_W = 2;
  localparam W_CNT_W = 3;
  localparam B_DEPTH = 8;
  localparam B_IDX_W = 3;
  localparam B_CNT_W = 4;
  localparam SEQ_W = 16;
  localparam HALF_BIT = 5;
  localparam LANE_W = 5;
  localparam [`SL_AXI_SIZE_W-1:0] LINE_SIZE = `SL_LINE_OFS_W;

  // Acceptance and check stages
  wire                          aw_take;
  wire                          aw_advance;
  wire                          s1_valid;
  wire                          s1_fresh;
  wire                          s1_legal;
  wire                          s1_legal_held;
  wire    [           ID_W-1:0] s1_id;
  wire    [ `SL_AXI_ADDR_W-1:0] s1_addr;
  wire    [  `SL_AXI_LEN_W-1:0] s1_len;
  wire    [ `SL_AXI_SIZE_W-1:0] s1_size;
  wire                          s1_wrap;
  wire                          s1_fixed;
  wire    [   `SL_AXI_ADDR_W:0] s1_hi;
  wire                          s1_move;
  // Only the container bits of a WRAP burst are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [         SPAN_W-1:0] s1_span_m1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [          OFS_W-1:0] s1_ofs;

  // W queue
  reg     [ `SL_AXI_DATA_W-1:0] wq_data_reg      [0:W_DEPTH-1];
  reg     [ `SL_AXI_STRB_W-1:0] wq_strb_reg      [0:W_DEPTH-1];
  reg     [        W_IDX_W-1:0] wq_wr_ptr_reg;
  reg     [        W_IDX_W-1:0] wq_rd_ptr_reg;
  reg     [        W_CNT_W-1:0] wq_count_reg;
  wire                          wq_push;
  wire                          wq_nonempty;
  wire    [ `SL_AXI_DATA_W-1:0] beat_data;
  wire    [ `SL_AXI_STRB_W-1:0] beat_strb;

  // Splitter
  reg                           ws_active_reg;
  reg     [           ID_W-1:0] ws_id_reg;
  reg     [`SL_LINE_ADDR_W-1:0] ws_line_reg;
  reg     [          OFS_W-1:0] ws_addr_reg;
  reg     [  `SL_AXI_LEN_W-1:0] ws_left_reg;
  reg     [ `SL_AXI_SIZE_W-1:0] ws_size_reg;
  reg                           ws_wrap_reg;
  reg                           ws_fixed_reg;
  reg                           ws_decerr_reg;
  reg     [        CMASK_W-1:0] ws_cmask_reg;
  reg     [           LM_W-1:0] ws_lmask_reg;
  reg                           ws_cross_reg;
  reg     [ `SL_LINE_OFS_W-1:0] ws_low_reg;
  reg                           ws_revisit_reg;
  reg                           ws_head_reg;
  reg                           ws_last_reg;
  reg     [`SL_LINE_ADDR_W-1:0] ws_line_next_reg;

  reg     [     `SL_LINE_W-1:0] acc_data_reg;
  reg     [     `SL_MASK_W-1:0] acc_mask_reg;
  reg     [     `SL_LINE_W-1:0] hold_data_reg;
  reg     [     `SL_MASK_W-1:0] hold_mask_reg;

  wire    [          OFS_W-1:0] ws_size_mask;
  wire    [          OFS_W-1:0] ws_incr;
  wire    [          OFS_W-1:0] ws_addr_next;
  wire                          ws_change;
  wire                          ws_last;
  wire                          ws_end_line;
  wire                          ws_to_hold;
  wire                          ws_emit;
  wire                          ws_ready;
  wire                          ws_step;
  wire                          ws_load;
  wire                          ws_from_s1;
  wire                          ws_clear;
  wire    [`SL_LINE_ADDR_W-1:0] s1_line;
  wire    [`SL_LINE_ADDR_W-1:0] s1_line_inc;
  wire    [`SL_LINE_ADDR_W-1:0] s1_line_next;
  wire    [`SL_LINE_ADDR_W-1:0] ws_line_inc;
  wire    [`SL_LINE_ADDR_W-1:0] ws_line_after;
  wire    [ `SL_AXI_STRB_W-1:0] lane_mask;
  wire    [ `SL_AXI_STRB_W-1:0] lane_strb;
  reg     [     `SL_MASK_W-1:0] merge_mask;
  reg     [     `SL_LINE_W-1:0] merge_data;
  wire    [     `SL_MASK_W-1:0] emit_mask;
  wire    [     `SL_LINE_W-1:0] emit_data;

  // B queue
  reg     [           ID_W-1:0] bq_id_reg        [0:B_DEPTH-1];
  reg     [ `SL_AXI_RESP_W-1:0] bq_resp_reg      [0:B_DEPTH-1];
  reg     [          SEQ_W-1:0] bq_seq_reg       [0:B_DEPTH-1];
  reg     [        B_IDX_W-1:0] bq_wr_ptr_reg;
  reg     [        B_IDX_W-1:0] bq_rd_ptr_reg;
  reg     [        B_CNT_W-1:0] bq_count_reg;
  wire                          bq_room;
  wire                          bq_push;
  wire                          bq_pop;
  wire    [          SEQ_W-1:0] bq_wait;
  reg     [          SEQ_W-1:0] sent_seq_reg;
  reg     [          SEQ_W-1:0] adm_seq_reg;
  wire    [          SEQ_W-1:0] sent_seq_next;
  reg                           b_valid_reg;
  reg     [           ID_W-1:0] b_id_reg;
  reg     [ `SL_AXI_RESP_W-1:0] b_resp_reg;

  reg                           decerr_ev_reg;

  integer                       i;

  // -------------------------------------------------------------------------
  // AW acceptance and check stages
  // -------------------------------------------------------------------------
  sl_port_burst #(
      .ID_W(ID_W)
  ) u_burst (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_axi_id    (s_axi_awid),
      .s_axi_addr  (s_axi_awaddr),
      .s_axi_len   (s_axi_awlen),
      .s_axi_size  (s_axi_awsize),
      .s_axi_burst (s_axi_awburst),
      .s_axi_valid (s_axi_awvalid),
      .s_axi_ready (s_axi_awready),
      .block       (aw_block),
      .chk_lo_page (chk_lo_page),
      .chk_hi_addr (chk_hi_addr),
      .chk_legal   (chk_legal),
      .take        (aw_take),
      .advance     (aw_advance),
      .m_valid     (s1_valid),
      .m_move      (s1_move),
      .m_fresh     (s1_fresh),
      .m_legal     (s1_legal),
      .m_legal_held(s1_legal_held),
      .m_id        (s1_id),
      .m_addr      (s1_addr),
      .m_len       (s1_len),
      .m_size      (s1_size),
      .m_wrap      (s1_wrap),
      .m_fixed     (s1_fixed),
      .m_hi        (s1_hi)
  );

  // Stage signals that only the read side needs
  wire unused_stage = &{1'b0, aw_take, aw_advance, s1_fresh, s1_legal_held, s1_hi};

  assign s1_span_m1 = ({{(SPAN_W - `SL_AXI_LEN_W) {1'b0}}, s1_len} << s1_size) |
      ~({SPAN_W{1'b1}} << s1_size);
  assign s1_ofs = s1_addr[OFS_W-1:0] & ({OFS_W{1'b1}} << s1_size);
  assign s1_move = s1_valid && (!ws_active_reg || (ws_step && ws_last));

  // -------------------------------------------------------------------------
  // W queue
  // -------------------------------------------------------------------------
  // The count never exceeds the depth, so its top bit marks a full queue
  assign s_axi_wready = rst_n && !wq_count_reg[W_CNT_W-1];
  assign wq_push = s_axi_wvalid && s_axi_wready;
  assign wq_nonempty = (wq_count_reg != {W_CNT_W{1'b0}});
  assign beat_data = wq_data_reg[wq_rd_ptr_reg];
  assign beat_strb = wq_strb_reg[wq_rd_ptr_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      wq_wr_ptr_reg <= {W_IDX_W{1'b0}};
      wq_rd_ptr_reg <= {W_IDX_W{1'b0}};
      wq_count_reg  <= {W_CNT_W{1'b0}};
    end else begin
      if (wq_push) begin
        wq_wr_ptr_reg <= wq_wr_ptr_reg + 1'b1;
      end
      if (ws_step) begin
        wq_rd_ptr_reg <= wq_rd_ptr_reg + 1'b1;
      end
      wq_count_reg <= wq_count_reg + {{(W_CNT_W - 1) {1'b0}}, wq_push} -
          {{(W_CNT_W - 1) {1'b0}}, ws_step};
    end
  end

  always @(posedge clk) begin
    if (wq_push) begin
      wq_data_reg[wq_wr_ptr_reg] <= s_axi_wdata;
      wq_strb_reg[wq_wr_ptr_reg] <= s_axi_wstrb;
    end
  end

  // -------------------------------------------------------------------------
  // Splitter
  // -------------------------------------------------------------------------
  assign ws_size_mask = ~({OFS_W{1'b1}} << ws_size_reg);
  assign ws_incr = ws_addr_reg + (ws_size_mask + 1'b1);
  assign ws_addr_next = ws_fixed_reg ? ws_addr_reg :
      ws_wrap_reg ? ((ws_addr_reg & ~{{(OFS_W - CMASK_W) {1'b0}}, ws_cmask_reg}) |
                     (ws_incr & {{(OFS_W - CMASK_W) {1'b0}}, ws_cmask_reg})) :
      ws_incr;
  // The address stays aligned to the size, so a step leaves the line exactly
  // when the offset bits above the size are all ones. The size-derived masks
  // are registered with the burst to keep the adder out of the step path.
  assign ws_change = ws_fixed_reg ||
      (ws_cross_reg && (&(ws_addr_reg[`SL_LINE_OFS_W-1:0] | ws_low_reg)));
  assign ws_last = ws_last_reg;
  assign ws_end_line = ws_last || ws_change;
  assign ws_to_hold = ws_revisit_reg && ws_head_reg && ws_change && !ws_last;
  assign ws_emit = !ws_decerr_reg && ws_end_line && !ws_to_hold;

  // Next line, kept one step ahead of the current one
  assign s1_line = s1_addr[`SL_AXI_ADDR_W-1:`SL_LINE_OFS_W];
  assign s1_line_inc = s1_line + 1'b1;
  assign s1_line_next = s1_fixed ? s1_line :
      s1_wrap ? {s1_line[`SL_LINE_ADDR_W-1:LM_W],
                 (s1_line[LM_W-1:0] & ~s1_span_m1[`SL_LINE_OFS_W+:LM_W]) |
                 (s1_line_inc[LM_W-1:0] & s1_span_m1[`SL_LINE_OFS_W+:LM_W])} :
      s1_line_inc;
  assign ws_line_inc = ws_line_next_reg + 1'b1;
  assign ws_line_after = ws_fixed_reg ? ws_line_next_reg :
      ws_wrap_reg ? {ws_line_next_reg[`SL_LINE_ADDR_W-1:LM_W],
                     (ws_line_next_reg[LM_W-1:0] & ~ws_lmask_reg) |
                     (ws_line_inc[LM_W-1:0] & ws_lmask_reg)} :
      ws_line_inc;

  // A beat moves when its data is queued, its B has room and its line a grant
  assign ws_ready = ws_active_reg && wq_nonempty && (!ws_last || bq_room);
  assign ws_step = ws_ready && (!ws_emit || wr_grant);
  assign wr_want = ws_ready && ws_emit;

  // Byte lanes of the beat, aligned down to its size
  assign lane_mask = ~({`SL_AXI_STRB_W{1'b1}} << (ws_size_mask[LANE_W:0] + 1'b1)) <<
      ws_addr_reg[LANE_W-1:0];
  assign lane_strb = beat_strb & lane_mask;

  always @(*) begin
    merge_mask = acc_mask_reg;
    merge_data = acc_data_reg;
    for (i = 0; i < `SL_AXI_STRB_W; i = i + 1) begin
      if (lane_strb[i]) begin
        merge_mask[{ws_addr_reg[HALF_BIT], i[LANE_W-1:0]}] = 1'b1;
        merge_data[{ws_addr_reg[HALF_BIT], i[LANE_W-1:0], 3'b000}+:8] = beat_data[i*8+:8];
      end
    end
  end

  assign emit_mask = merge_mask | (ws_last ? hold_mask_reg : {`SL_MASK_W{1'b0}});
  assign emit_data = merge_data | (ws_last ? hold_data_reg : {`SL_LINE_W{1'b0}});

  assign wr_nonzero = |emit_mask;
  assign wr_line = ws_line_reg;
  assign wr_mask = emit_mask;
  assign wr_data = emit_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      ws_active_reg <= 1'b0;
    end else if (s1_move) begin
      ws_active_reg <= 1'b1;
    end else if (ws_step && ws_last) begin
      ws_active_reg <= 1'b0;
    end
  end

  // The source of the splitter state is chosen from registers, and the grant
  // only enables the load. A last beat with no burst waiting loads the idle
  // check stage, which is harmless because the splitter goes idle with it.
  assign ws_from_s1 = !ws_active_reg || ws_last_reg;
  assign ws_load = (!ws_active_reg && s1_valid) || ws_step;

  always @(posedge clk) begin
    if (ws_load && ws_from_s1) begin
      ws_id_reg <= s1_id;
      ws_line_reg <= s1_line;
      ws_line_next_reg <= s1_line_next;
      ws_last_reg <= (s1_len == {`SL_AXI_LEN_W{1'b0}});
      ws_addr_reg <= s1_ofs;
      ws_left_reg <= s1_len;
      ws_size_reg <= s1_size;
      ws_wrap_reg <= s1_wrap;
      ws_fixed_reg <= s1_fixed;
      ws_decerr_reg <= !s1_legal;
      ws_cmask_reg <= s1_span_m1[CMASK_W-1:0];
      ws_lmask_reg <= s1_span_m1[`SL_LINE_OFS_W+:LM_W];
      ws_cross_reg <= (s1_size <= LINE_SIZE) && (!s1_wrap || s1_span_m1[`SL_LINE_OFS_W]);
      ws_low_reg <= ~({`SL_LINE_OFS_W{1'b1}} << s1_size);
      ws_revisit_reg <= s1_wrap && (s1_span_m1[`SL_LINE_OFS_W+:LM_W] != {LM_W{1'b0}}) &&
          (s1_ofs[`SL_LINE_OFS_W-1:0] != {`SL_LINE_OFS_W{1'b0}});
      ws_head_reg <= 1'b1;
    end else if (ws_load) begin
      ws_addr_reg <= ws_addr_next;
      ws_left_reg <= ws_left_reg - 1'b1;
      ws_last_reg <= (ws_left_reg == {{(`SL_AXI_LEN_W - 1) {1'b0}}, 1'b1});
      if (ws_change) begin
        ws_line_reg <= ws_line_next_reg;
        ws_line_next_reg <= ws_line_after;
        ws_head_reg <= 1'b0;
      end
    end
  end

  // Accumulator and parked head of a revisited line; cleared while idle and at
  // the last beat, so bytes without a strobe are zero and parts merge by OR
  assign ws_clear = !ws_active_reg || (ws_step && ws_last_reg);

  always @(posedge clk) begin
    if (!rst_n || ws_clear) begin
      acc_mask_reg  <= {`SL_MASK_W{1'b0}};
      acc_data_reg  <= {`SL_LINE_W{1'b0}};
      hold_mask_reg <= {`SL_MASK_W{1'b0}};
      hold_data_reg <= {`SL_LINE_W{1'b0}};
    end else if (ws_step && !ws_decerr_reg) begin
      if (ws_to_hold) begin
        hold_mask_reg <= merge_mask;
        hold_data_reg <= merge_data;
      end
      if (ws_end_line) begin
        acc_mask_reg <= {`SL_MASK_W{1'b0}};
        acc_data_reg <= {`SL_LINE_W{1'b0}};
      end else begin
        acc_mask_reg <= merge_mask;
        acc_data_reg <= merge_data;
      end
    end
  end

  // -------------------------------------------------------------------------
  // B queue, released once the lines of the burst are admitted
  // -------------------------------------------------------------------------
  assign sent_seq_next = sent_seq_reg + {{(SEQ_W - 1) {1'b0}}, wr_grant && wr_nonzero};
  assign bq_room = (bq_count_reg != B_DEPTH[B_CNT_W-1:0]);
  assign bq_push = ws_step && ws_last;
  assign bq_wait = bq_seq_reg[bq_rd_ptr_reg] - adm_seq_reg;
  assign bq_pop = (bq_count_reg != {B_CNT_W{1'b0}}) &&
      ((bq_wait == {SEQ_W{1'b0}}) || bq_wait[SEQ_W-1]) && (!b_valid_reg || s_axi_bready);

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_seq_reg  <= {SEQ_W{1'b0}};
      adm_seq_reg   <= {SEQ_W{1'b0}};
      bq_wr_ptr_reg <= {B_IDX_W{1'b0}};
      bq_rd_ptr_reg <= {B_IDX_W{1'b0}};
      bq_count_reg  <= {B_CNT_W{1'b0}};
      b_valid_reg   <= 1'b0;
      decerr_ev_reg <= 1'b0;
    end else begin
      sent_seq_reg <= sent_seq_next;
      if (wr_admit) begin
        adm_seq_reg <= adm_seq_reg + 1'b1;
      end
      if (bq_push) begin
        bq_wr_ptr_reg <= bq_wr_ptr_reg + 1'b1;
      end
      if (bq_pop) begin
        bq_rd_ptr_reg <= bq_rd_ptr_reg + 1'b1;
        b_valid_reg   <= 1'b1;
      end else if (s_axi_bready) begin
        b_valid_reg <= 1'b0;
      end
      bq_count_reg <= bq_count_reg + {{(B_CNT_W - 1) {1'b0}}, bq_push} -
          {{(B_CNT_W - 1) {1'b0}}, bq_pop};
      decerr_ev_reg <= s1_move && !s1_legal;
    end
  end

  always @(posedge clk) begin
    if (bq_push) begin
      bq_id_reg[bq_wr_ptr_reg]   <= ws_id_reg;
      bq_resp_reg[bq_wr_ptr_reg] <= ws_decerr_reg ? `SL_RESP_DECERR : `SL_RESP_OKAY;
      bq_seq_reg[bq_wr_ptr_reg]  <= sent_seq_next;
    end
    if (bq_pop) begin
      b_id_reg   <= bq_id_reg[bq_rd_ptr_reg];
      b_resp_reg <= bq_resp_reg[bq_rd_ptr_reg];
    end
  end

  assign s_axi_bvalid = rst_n && b_valid_reg;
  assign s_axi_bid    = b_id_reg;
  assign s_axi_bresp  = b_resp_reg;

  assign ev_decerr    = decerr_ev_reg;
  assign ev_beat      = ws_step && !ws_decerr_reg;
  assign ev_beat_size = ws_size_reg;

endmodule
