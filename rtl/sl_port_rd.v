// Read side of one port: AR check stage, line splitter, return buffer and R
//
// An accepted AR is registered as it arrives, its highest byte is added up in
// the next cycle, and it is checked against the firewall in the cycle after,
// then queued as a burst record in AR order. The splitter releases the lines of
// legal bursts, each after it took the next slot of the 64-line return buffer,
// and holds the next legal burst beside the current one. The R walker replays
// the records in order, reading each beat from its slot once the line is there,
// or giving DECERR beats for an illegal burst, and frees slots behind it.

`include "sl_defs.vh"

module sl_port_rd #(
    parameter ID_W = `SL_AXI_ID_W,
    parameter BURSTS = `SL_RTN_DEPTH,
    parameter BURST_IDX_W = `SL_RTN_SLOT_W
) (
    input wire clk,
    input wire rst_n,

    // AXI4 read address
    input  wire [           ID_W-1:0] s_axi_arid,
    input  wire [ `SL_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [  `SL_AXI_LEN_W-1:0] s_axi_arlen,
    input  wire [ `SL_AXI_SIZE_W-1:0] s_axi_arsize,
    input  wire [`SL_AXI_BURST_W-1:0] s_axi_arburst,
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,
    // AXI4 read data
    output wire [           ID_W-1:0] s_axi_rid,
    output wire [ `SL_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [ `SL_AXI_RESP_W-1:0] s_axi_rresp,
    output wire                       s_axi_rlast,
    output wire                       s_axi_rvalid,
    input  wire                       s_axi_rready,

    // No AR is taken in a firewall commit cycle
    input wire ar_block,

    // Firewall and range check
    output wire [`SL_FW_PAGE_W-1:0] chk_lo_page,
    output wire [ `SL_AXI_ADDR_W:0] chk_hi_addr,
    input  wire                     chk_legal,

    // Line requests
    output wire                       rd_want,
    input  wire                       rd_grant,
    output wire [`SL_LINE_ADDR_W-1:0] rd_line,
    output wire [ `SL_RTN_SLOT_W-1:0] rd_slot,

    // Returned lines
    input wire                      s_rtn_valid,
    input wire [`SL_RTN_SLOT_W-1:0] s_rtn_slot,
    input wire [    `SL_LINE_W-1:0] s_rtn_data,
    input wire [`SL_AXI_RESP_W-1:0] s_rtn_resp,

    // Events for the counters
    input  wire [     `SL_CNT_W-1:0] now,
    output wire                      ev_decerr,
    output wire                      ev_beat,
    output wire [`SL_AXI_SIZE_W-1:0] ev_beat_size,
    output wire                      ev_lat,
    output wire [     `SL_CNT_W-1:0] ev_lat_cycles
);

  localparam OFS_W = 12;
  localparam CMASK_W = 9;
  localparam LM_W = 3;
  localparam SPAN_W = 14;
  localparam LINES_W = 8;
  localparam OUT_DEPTH = 4;
  localparam OUT_IDX_W = 2;
  localparam OUT_CNT_W = 3;
  localparam PTR_W = `SL_RTN_SLOT_W + 1;
  localparam HALF_BIT = 5;

  // -------------------------------------------------------------------------
  // Acceptance and check stages
  // -------------------------------------------------------------------------
  wire                       ar_take;
  wire                       ar_advance;
  wire                       s1_valid;
  wire                       s1_fresh;
  wire                       s1_legal;
  wire                       s1_legal_held;
  wire [           ID_W-1:0] s1_id;
  wire [ `SL_AXI_ADDR_W-1:0] s1_addr;
  wire [  `SL_AXI_LEN_W-1:0] s1_len;
  wire [ `SL_AXI_SIZE_W-1:0] s1_size;
  wire                       s1_wrap;
  wire                       s1_fixed;
  // Only the line bits of the highest byte are read here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   `SL_AXI_ADDR_W:0] s1_hi;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [      `SL_CNT_W-1:0] s0_stamp_reg;
  reg  [      `SL_CNT_W-1:0] s1_stamp_reg;

  // Only the container bits of a WRAP burst are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         SPAN_W-1:0] s1_span_m1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        LINES_W-1:0] s1_lines_m1;
  wire [           LM_W-1:0] s1_lmask;
  wire [        LINES_W-1:0] s1_line_diff;
  wire                       s1_move;
  wire                       desc_room;

  // Splitter
  reg                        sp_active_reg;
  reg  [`SL_LINE_ADDR_W-1:0] sp_line_reg;
  reg  [        LINES_W-1:0] sp_left_reg;
  reg                        sp_wrap_reg;
  reg                        sp_fixed_reg;
  reg  [           LM_W-1:0] sp_lmask_reg;
  reg                        nx_valid_reg;
  reg  [`SL_LINE_ADDR_W-1:0] nx_line_reg;
  reg  [        LINES_W-1:0] nx_left_reg;
  reg                        nx_wrap_reg;
  reg                        nx_fixed_reg;
  reg  [           LM_W-1:0] nx_lmask_reg;
  wire                       sp_last;
  wire                       sp_done;
  wire                       sp_take;
  wire                       sp_from_s1;
  wire                       sp_from_nx;
  wire [`SL_LINE_ADDR_W-1:0] sp_line_inc;
  wire [`SL_LINE_ADDR_W-1:0] sp_line_step;

  // Slots
  reg  [          PTR_W-1:0] alloc_ptr_reg;
  reg  [          PTR_W-1:0] free_ptr_reg;
  reg  [          PTR_W-1:0] pend_free_reg;
  reg  [  `SL_RTN_DEPTH-1:0] filled_reg;
  reg  [ `SL_AXI_RESP_W-1:0] slot_resp_reg  [0:`SL_RTN_DEPTH-1];
  wire [          PTR_W-1:0] used;
  wire                       slot_free;
  wire                       free_now;

  // Burst records in AR order
  reg  [           ID_W-1:0] d_id_reg       [       0:BURSTS-1];
  reg  [          OFS_W-1:0] d_addr_reg     [       0:BURSTS-1];
  reg  [  `SL_AXI_LEN_W-1:0] d_len_reg      [       0:BURSTS-1];
  reg  [ `SL_AXI_SIZE_W-1:0] d_size_reg     [       0:BURSTS-1];
  reg  [         BURSTS-1:0] d_wrap_reg;
  reg  [         BURSTS-1:0] d_fixed_reg;
  reg  [         BURSTS-1:0] d_decerr_reg;
  reg  [           LM_W-1:0] d_lmask_reg    [       0:BURSTS-1];
  reg  [        CMASK_W-1:0] d_cmask_reg    [       0:BURSTS-1];
  reg  [      `SL_CNT_W-1:0] d_stamp_reg    [       0:BURSTS-1];
  reg  [    BURST_IDX_W-1:0] d_wr_ptr_reg;
  reg  [    BURST_IDX_W-1:0] d_rd_ptr_reg;
  reg  [      BURST_IDX_W:0] d_count_reg;
  wire                       d_pop;

  // R walker
  reg                        rw_active_reg;
  reg  [           ID_W-1:0] rw_id_reg;
  reg  [          OFS_W-1:0] rw_addr_reg;
  reg  [  `SL_AXI_LEN_W-1:0] rw_left_reg;
  reg  [ `SL_AXI_SIZE_W-1:0] rw_size_reg;
  reg                        rw_wrap_reg;
  reg                        rw_fixed_reg;
  reg                        rw_decerr_reg;
  reg  [           LM_W-1:0] rw_lmask_reg;
  reg  [        CMASK_W-1:0] rw_cmask_reg;
  reg  [      `SL_CNT_W-1:0] rw_stamp_reg;
  reg                        rw_first_reg;
  reg  [ `SL_RTN_SLOT_W-1:0] rw_slot_reg;
  reg                        rw_filled_reg;
  reg  [ `SL_RTN_SLOT_W-1:0] rw_base_reg;
  reg  [           LM_W-1:0] rw_off_reg;
  reg  [ `SL_RTN_SLOT_W-1:0] drain_ptr_reg;

  wire                       rw_issue;
  wire                       rw_last;
  wire [          OFS_W-1:0] rw_size_mask;
  wire [          OFS_W-1:0] rw_incr;
  wire [          OFS_W-1:0] rw_addr_next;
  wire                       rw_change;
  wire [           LM_W-1:0] rw_off_next;
  wire                       rw_slot_move;
  wire [ `SL_RTN_SLOT_W-1:0] rw_slot_step;
  wire [ `SL_RTN_SLOT_W-1:0] rw_slot_wrap;
  wire [ `SL_RTN_SLOT_W-1:0] rw_slot_next;
  wire                       rw_filled_pick;
  wire [ `SL_RTN_SLOT_W-1:0] drain_next;
  wire [          PTR_W-1:0] free_add;
  wire                       out_room;

  // Read pipeline and R queue
  reg                        p1_valid_reg;
  reg                        p1_ram_reg;
  reg                        p1_half_reg;
  reg  [           ID_W-1:0] p1_id_reg;
  reg  [ `SL_AXI_RESP_W-1:0] p1_resp_reg;
  reg                        p1_last_reg;
  reg                        p1_first_reg;
  reg                        p1_decerr_reg;
  reg  [ `SL_AXI_SIZE_W-1:0] p1_size_reg;
  reg  [      `SL_CNT_W-1:0] p1_stamp_reg;

  reg  [ `SL_AXI_DATA_W-1:0] o_data_reg     [    0:OUT_DEPTH-1];
  reg  [           ID_W-1:0] o_id_reg       [    0:OUT_DEPTH-1];
  reg  [ `SL_AXI_RESP_W-1:0] o_resp_reg     [    0:OUT_DEPTH-1];
  reg  [      OUT_DEPTH-1:0] o_last_reg;
  reg  [      OUT_DEPTH-1:0] o_first_reg;
  reg  [      OUT_DEPTH-1:0] o_decerr_reg;
  reg  [ `SL_AXI_SIZE_W-1:0] o_size_reg     [    0:OUT_DEPTH-1];
  reg  [      `SL_CNT_W-1:0] o_stamp_reg    [    0:OUT_DEPTH-1];
  reg  [      OUT_IDX_W-1:0] o_wr_ptr_reg;
  reg  [      OUT_IDX_W-1:0] o_rd_ptr_reg;
  reg  [      OUT_CNT_W-1:0] o_count_reg;
  wire                       o_pop;
  wire [ `SL_AXI_DATA_W-1:0] ram_q0;
  wire [ `SL_AXI_DATA_W-1:0] ram_q1;
  wire                       ram_rd0;
  wire                       ram_rd1;

  // Latency sample
  reg                        lat_seen_reg;
  reg                        lat_valid_reg;
  reg  [      `SL_CNT_W-1:0] lat_cycles_reg;
  reg  [      `SL_CNT_W-1:0] lat_stamp_reg;
  reg  [      `SL_CNT_W-1:0] lat_now_reg;
  reg                        lat_pend_reg;
  wire                       lat_sample;

  reg                        decerr_ev_reg;

  // -------------------------------------------------------------------------
  // AR acceptance and check stages
  // -------------------------------------------------------------------------
  sl_port_burst #(
      .ID_W(ID_W)
  ) u_burst (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_axi_id    (s_axi_arid),
      .s_axi_addr  (s_axi_araddr),
      .s_axi_len   (s_axi_arlen),
      .s_axi_size  (s_axi_arsize),
      .s_axi_burst (s_axi_arburst),
      .s_axi_valid (s_axi_arvalid),
      .s_axi_ready (s_axi_arready),
      .block       (ar_block),
      .chk_lo_page (chk_lo_page),
      .chk_hi_addr (chk_hi_addr),
      .chk_legal   (chk_legal),
      .take        (ar_take),
      .advance     (ar_advance),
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

  // Arrival time of the burst, for the latency sample
  always @(posedge clk) begin
    if (ar_take) begin
      s0_stamp_reg <= now;
    end
    if (ar_advance) begin
      s1_stamp_reg <= s0_stamp_reg;
    end
  end

  // Lines of the burst
  assign s1_span_m1 = ({{(SPAN_W - `SL_AXI_LEN_W) {1'b0}}, s1_len} << s1_size) |
      ~({SPAN_W{1'b1}} << s1_size);
  assign s1_lmask = s1_span_m1[`SL_LINE_OFS_W+:LM_W];
  // At most 129 lines, so the low line bits give the count
  assign s1_line_diff = s1_hi[`SL_LINE_OFS_W+:LINES_W] - s1_addr[`SL_LINE_OFS_W+:LINES_W];
  assign s1_lines_m1 = s1_fixed ? s1_len :
      s1_wrap ? {{(LINES_W - LM_W) {1'b0}}, s1_lmask} : s1_line_diff;

  // A burst that may be legal moves into an idle splitter or into the next
  // slot beside a busy one, and takes its verdict as the valid flag there. A
  // burst known to be illegal can pass a busy splitter. The move looks at
  // registers only, so the line grant of this cycle never reaches the burst
  // stage or the records.
  assign desc_room = (d_count_reg != BURSTS[BURST_IDX_W:0]);
  assign s1_move = s1_valid && desc_room &&
      ((!s1_fresh && !s1_legal_held) || !sp_active_reg || !nx_valid_reg);
  assign sp_take = s1_move && (s1_fresh || s1_legal_held);

  // -------------------------------------------------------------------------
  // Line splitter
  // -------------------------------------------------------------------------
  assign used = alloc_ptr_reg - free_ptr_reg;
  assign slot_free = !used[PTR_W-1];
  assign rd_want = sp_active_reg && slot_free;
  assign rd_line = sp_line_reg;
  assign rd_slot = alloc_ptr_reg[`SL_RTN_SLOT_W-1:0];
  assign sp_last = (sp_left_reg == {LINES_W{1'b0}});
  assign sp_done = rd_grant && sp_last;

  // WRAP wraps the low line bits inside the container, FIXED stays on one line
  assign sp_line_inc = sp_line_reg + 1'b1;
  assign sp_line_step = sp_fixed_reg ? sp_line_reg :
      sp_wrap_reg ? {sp_line_reg[`SL_LINE_ADDR_W-1:LM_W],
                     (sp_line_reg[LM_W-1:0] & ~sp_lmask_reg) | (sp_line_inc[LM_W-1:0] & sp_lmask_reg)} :
      sp_line_inc;

  // The source of the next splitter state is chosen from registers alone, and
  // the line grant only enables the load. After its last line the splitter
  // takes the waiting burst, or the one moving out of the check stage now,
  // which is then also written into the next slot and dropped there.
  assign sp_from_s1 = !sp_active_reg || (sp_last && !nx_valid_reg);
  assign sp_from_nx = sp_last && nx_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sp_active_reg <= 1'b0;
      nx_valid_reg  <= 1'b0;
    end else begin
      if (!sp_active_reg) begin
        sp_active_reg <= sp_take && s1_legal;
      end else if (sp_done) begin
        sp_active_reg <= nx_valid_reg || (sp_take && s1_legal);
      end
      nx_valid_reg <= (nx_valid_reg || (sp_active_reg && sp_take && s1_legal)) && !sp_done;
    end
  end

  always @(posedge clk) begin
    if ((!sp_active_reg && sp_take) || rd_grant) begin
      if (sp_from_s1) begin
        sp_line_reg  <= s1_addr[`SL_AXI_ADDR_W-1:`SL_LINE_OFS_W];
        sp_left_reg  <= s1_lines_m1;
        sp_wrap_reg  <= s1_wrap;
        sp_fixed_reg <= s1_fixed;
        sp_lmask_reg <= s1_lmask;
      end else if (sp_from_nx) begin
        sp_line_reg  <= nx_line_reg;
        sp_left_reg  <= nx_left_reg;
        sp_wrap_reg  <= nx_wrap_reg;
        sp_fixed_reg <= nx_fixed_reg;
        sp_lmask_reg <= nx_lmask_reg;
      end else begin
        sp_line_reg <= sp_line_step;
        sp_left_reg <= sp_left_reg - 1'b1;
      end
    end
    if (sp_active_reg && sp_take) begin
      nx_line_reg  <= s1_addr[`SL_AXI_ADDR_W-1:`SL_LINE_OFS_W];
      nx_left_reg  <= s1_lines_m1;
      nx_wrap_reg  <= s1_wrap;
      nx_fixed_reg <= s1_fixed;
      nx_lmask_reg <= s1_lmask;
    end
  end

  // -------------------------------------------------------------------------
  // Slot allocation, fill and free
  // -------------------------------------------------------------------------
  // Frees are queued and retired one a cycle, because a WRAP burst gives all
  // its slots back at its last beat
  assign free_now = (pend_free_reg != {PTR_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg <= {PTR_W{1'b0}};
      free_ptr_reg  <= {PTR_W{1'b0}};
      pend_free_reg <= {PTR_W{1'b0}};
      filled_reg    <= {`SL_RTN_DEPTH{1'b0}};
    end else begin
      if (rd_grant) begin
        alloc_ptr_reg <= alloc_ptr_reg + 1'b1;
      end
      if (free_now) begin
        free_ptr_reg <= free_ptr_reg + 1'b1;
        filled_reg[free_ptr_reg[`SL_RTN_SLOT_W-1:0]] <= 1'b0;
      end
      if (s_rtn_valid) begin
        filled_reg[s_rtn_slot] <= 1'b1;
      end
      pend_free_reg <= pend_free_reg + free_add - {{(PTR_W - 1) {1'b0}}, free_now};
    end
  end

  always @(posedge clk) begin
    if (s_rtn_valid) begin
      slot_resp_reg[s_rtn_slot] <= s_rtn_resp;
    end
  end

  sl_ram_1r1w #(
      .DEPTH (`SL_RTN_DEPTH),
      .ADDR_W(`SL_RTN_SLOT_W),
      .DATA_W(`SL_HALF_W),
      .BYTE_W(8)
  ) u_ram0 (
      .clk    (clk),
      .wr_en  (s_rtn_valid),
      .wr_addr(s_rtn_slot),
      .wr_data(s_rtn_data[0+:`SL_HALF_W]),
      .wr_be  ({`SL_HALF_MASK_W{1'b1}}),
      .rd_en  (ram_rd0),
      .rd_addr(rw_slot_reg),
      .rd_data(ram_q0)
  );

  sl_ram_1r1w #(
      .DEPTH (`SL_RTN_DEPTH),
      .ADDR_W(`SL_RTN_SLOT_W),
      .DATA_W(`SL_HALF_W),
      .BYTE_W(8)
  ) u_ram1 (
      .clk    (clk),
      .wr_en  (s_rtn_valid),
      .wr_addr(s_rtn_slot),
      .wr_data(s_rtn_data[`SL_HALF_W+:`SL_HALF_W]),
      .wr_be  ({`SL_HALF_MASK_W{1'b1}}),
      .rd_en  (ram_rd1),
      .rd_addr(rw_slot_reg),
      .rd_data(ram_q1)
  );

  // -------------------------------------------------------------------------
  // Burst records
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      d_wr_ptr_reg <= {BURST_IDX_W{1'b0}};
      d_rd_ptr_reg <= {BURST_IDX_W{1'b0}};
      d_count_reg  <= {(BURST_IDX_W + 1) {1'b0}};
    end else begin
      if (s1_move) begin
        d_wr_ptr_reg <= d_wr_ptr_reg + 1'b1;
      end
      if (d_pop) begin
        d_rd_ptr_reg <= d_rd_ptr_reg + 1'b1;
      end
      d_count_reg <= d_count_reg + {{BURST_IDX_W{1'b0}}, s1_move} - {{BURST_IDX_W{1'b0}}, d_pop};
    end
  end

  always @(posedge clk) begin
    if (s1_move) begin
      d_id_reg[d_wr_ptr_reg]     <= s1_id;
      d_addr_reg[d_wr_ptr_reg]   <= s1_addr[OFS_W-1:0] & ~(~({OFS_W{1'b1}} << s1_size));
      d_len_reg[d_wr_ptr_reg]    <= s1_len;
      d_size_reg[d_wr_ptr_reg]   <= s1_size;
      d_wrap_reg[d_wr_ptr_reg]   <= s1_wrap;
      d_fixed_reg[d_wr_ptr_reg]  <= s1_fixed;
      d_decerr_reg[d_wr_ptr_reg] <= !s1_legal;
      d_lmask_reg[d_wr_ptr_reg]  <= s1_lmask;
      d_cmask_reg[d_wr_ptr_reg]  <= s1_span_m1[CMASK_W-1:0];
      d_stamp_reg[d_wr_ptr_reg]  <= s1_stamp_reg;
    end
  end

  // -------------------------------------------------------------------------
  // R walker
  // -------------------------------------------------------------------------
  assign out_room = ({1'b0, o_count_reg} + {{OUT_CNT_W{1'b0}}, p1_valid_reg}) <
      OUT_DEPTH[OUT_CNT_W:0];
  assign rw_issue = rw_active_reg && out_room && (rw_decerr_reg || rw_filled_reg);
  assign rw_last = (rw_left_reg == {`SL_AXI_LEN_W{1'b0}});
  assign d_pop = (d_count_reg != {(BURST_IDX_W + 1) {1'b0}}) && (!rw_active_reg || (rw_issue && rw_last));

  assign rw_size_mask = ~({OFS_W{1'b1}} << rw_size_reg);
  assign rw_incr = rw_addr_reg + (rw_size_mask + 1'b1);
  assign rw_addr_next = rw_fixed_reg ? rw_addr_reg :
      rw_wrap_reg ? ((rw_addr_reg & ~{{(OFS_W - CMASK_W) {1'b0}}, rw_cmask_reg}) |
                     (rw_incr & {{(OFS_W - CMASK_W) {1'b0}}, rw_cmask_reg})) :
      rw_incr;
  assign rw_change = rw_fixed_reg || (rw_addr_next[`SL_LINE_OFS_W] != rw_addr_reg[`SL_LINE_OFS_W]);
  assign rw_off_next = (rw_off_reg + 1'b1) & rw_lmask_reg;

  // First slot of the next burst
  assign drain_next = !rw_active_reg || rw_decerr_reg ? drain_ptr_reg :
      rw_wrap_reg ? rw_base_reg + {{(`SL_RTN_SLOT_W - LM_W) {1'b0}}, rw_lmask_reg} + 1'b1 :
      rw_slot_reg + 1'b1;

  assign free_add = (!rw_issue || rw_decerr_reg) ? {PTR_W{1'b0}} :
      rw_last ? (rw_wrap_reg ? {{(PTR_W - LM_W) {1'b0}}, rw_lmask_reg} + 1'b1 : {{(PTR_W - 1) {1'b0}}, 1'b1}) :
      (rw_change && !rw_wrap_reg) ? {{(PTR_W - 1) {1'b0}}, 1'b1} : {PTR_W{1'b0}};

  // Next slot and its fill flag
  // The fill flag of the next slot is looked up a cycle early, because a
  // lookup by the current slot would sit in front of every walker enable.
  // A line landing or a slot freed in the same cycle is merged in afterwards.
  assign rw_slot_move = rw_issue && rw_change && !rw_decerr_reg;
  assign rw_slot_step = rw_slot_reg + 1'b1;
  assign rw_slot_wrap = rw_base_reg + {{(`SL_RTN_SLOT_W - LM_W) {1'b0}}, rw_off_next};
  assign rw_slot_next = d_pop ? drain_next :
      !rw_slot_move ? rw_slot_reg :
      rw_wrap_reg ? rw_slot_wrap : rw_slot_step;
  assign rw_filled_pick = d_pop ? filled_reg[drain_next] :
      !rw_slot_move ? rw_filled_reg :
      rw_wrap_reg ? filled_reg[rw_slot_wrap] : filled_reg[rw_slot_step];

  always @(posedge clk) begin
    if (!rst_n) begin
      rw_filled_reg <= 1'b0;
    end else begin
      rw_filled_reg <= (s_rtn_valid && (s_rtn_slot == rw_slot_next)) ||
          (rw_filled_pick && !(free_now && (free_ptr_reg[`SL_RTN_SLOT_W-1:0] == rw_slot_next)));
    end
    rw_slot_reg <= rw_slot_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rw_active_reg <= 1'b0;
      drain_ptr_reg <= {`SL_RTN_SLOT_W{1'b0}};
    end else begin
      if (d_pop) begin
        rw_active_reg <= 1'b1;
      end else if (rw_issue && rw_last) begin
        rw_active_reg <= 1'b0;
      end
      if (rw_issue && rw_last) begin
        drain_ptr_reg <= drain_next;
      end
    end
  end

  always @(posedge clk) begin
    if (d_pop) begin
      rw_id_reg     <= d_id_reg[d_rd_ptr_reg];
      rw_addr_reg   <= d_addr_reg[d_rd_ptr_reg];
      rw_left_reg   <= d_len_reg[d_rd_ptr_reg];
      rw_size_reg   <= d_size_reg[d_rd_ptr_reg];
      rw_wrap_reg   <= d_wrap_reg[d_rd_ptr_reg];
      rw_fixed_reg  <= d_fixed_reg[d_rd_ptr_reg];
      rw_decerr_reg <= d_decerr_reg[d_rd_ptr_reg];
      rw_lmask_reg  <= d_lmask_reg[d_rd_ptr_reg];
      rw_cmask_reg  <= d_cmask_reg[d_rd_ptr_reg];
      rw_stamp_reg  <= d_stamp_reg[d_rd_ptr_reg];
      rw_first_reg  <= 1'b1;
      rw_base_reg   <= drain_next;
      rw_off_reg    <= {LM_W{1'b0}};
    end else if (rw_issue) begin
      rw_addr_reg  <= rw_addr_next;
      rw_left_reg  <= rw_left_reg - 1'b1;
      rw_first_reg <= 1'b0;
      if (rw_change && !rw_decerr_reg && rw_wrap_reg) begin
        rw_off_reg <= rw_off_next;
      end
    end
  end

  assign ram_rd0 = rw_issue && !rw_decerr_reg && !rw_addr_reg[HALF_BIT];
  assign ram_rd1 = rw_issue && !rw_decerr_reg && rw_addr_reg[HALF_BIT];

  // -------------------------------------------------------------------------
  // Beat pipeline and R queue
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= rw_issue;
    end
  end

  always @(posedge clk) begin
    if (rw_issue) begin
      p1_ram_reg    <= !rw_decerr_reg;
      p1_half_reg   <= rw_addr_reg[HALF_BIT];
      p1_id_reg     <= rw_id_reg;
      p1_resp_reg   <= rw_decerr_reg ? `SL_RESP_DECERR : slot_resp_reg[rw_slot_reg];
      p1_last_reg   <= rw_last;
      p1_first_reg  <= rw_first_reg;
      p1_decerr_reg <= rw_decerr_reg;
      p1_size_reg   <= rw_size_reg;
      p1_stamp_reg  <= rw_stamp_reg;
    end
  end

  assign o_pop = s_axi_rvalid && s_axi_rready;

  always @(posedge clk) begin
    if (!rst_n) begin
      o_wr_ptr_reg <= {OUT_IDX_W{1'b0}};
      o_rd_ptr_reg <= {OUT_IDX_W{1'b0}};
      o_count_reg  <= {OUT_CNT_W{1'b0}};
    end else begin
      if (p1_valid_reg) begin
        o_wr_ptr_reg <= o_wr_ptr_reg + 1'b1;
      end
      if (o_pop) begin
        o_rd_ptr_reg <= o_rd_ptr_reg + 1'b1;
      end
      o_count_reg <= o_count_reg + {{(OUT_CNT_W - 1) {1'b0}}, p1_valid_reg} -
          {{(OUT_CNT_W - 1) {1'b0}}, o_pop};
    end
  end

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      o_data_reg[o_wr_ptr_reg]   <= !p1_ram_reg ? {`SL_AXI_DATA_W{1'b0}} : p1_half_reg ? ram_q1 : ram_q0;
      o_id_reg[o_wr_ptr_reg] <= p1_id_reg;
      o_resp_reg[o_wr_ptr_reg] <= p1_resp_reg;
      o_last_reg[o_wr_ptr_reg] <= p1_last_reg;
      o_first_reg[o_wr_ptr_reg] <= p1_first_reg;
      o_decerr_reg[o_wr_ptr_reg] <= p1_decerr_reg;
      o_size_reg[o_wr_ptr_reg] <= p1_size_reg;
      o_stamp_reg[o_wr_ptr_reg] <= p1_stamp_reg;
    end
  end

  assign s_axi_rvalid = rst_n && (o_count_reg != {OUT_CNT_W{1'b0}});
  assign s_axi_rid    = o_id_reg[o_rd_ptr_reg];
  assign s_axi_rdata  = o_data_reg[o_rd_ptr_reg];
  assign s_axi_rresp  = o_resp_reg[o_rd_ptr_reg];
  assign s_axi_rlast  = o_last_reg[o_rd_ptr_reg];

  // -------------------------------------------------------------------------
  // Events
  // -------------------------------------------------------------------------
  // Latency ends in the first cycle the first beat of a burst is offered
  assign lat_sample = s_axi_rvalid && o_first_reg[o_rd_ptr_reg] && !lat_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lat_seen_reg  <= 1'b0;
      lat_pend_reg  <= 1'b0;
      lat_valid_reg <= 1'b0;
      decerr_ev_reg <= 1'b0;
    end else begin
      if (o_pop) begin
        lat_seen_reg <= 1'b0;
      end else if (lat_sample) begin
        lat_seen_reg <= 1'b1;
      end
      lat_pend_reg  <= lat_sample;
      lat_valid_reg <= lat_pend_reg;
      decerr_ev_reg <= s1_move && !s1_legal;
    end
  end

  // The head stamp is taken first and subtracted in the next cycle, to keep the
  // output-queue read and the 32-bit subtract out of one cycle
  always @(posedge clk) begin
    if (lat_sample) begin
      lat_stamp_reg <= o_stamp_reg[o_rd_ptr_reg];
      lat_now_reg   <= now;
    end
    if (lat_pend_reg) begin
      lat_cycles_reg <= lat_now_reg - lat_stamp_reg;
    end
  end

  assign ev_decerr     = decerr_ev_reg;
  assign ev_beat       = o_pop && !o_decerr_reg[o_rd_ptr_reg];
  assign ev_beat_size  = o_size_reg[o_rd_ptr_reg];
  assign ev_lat        = lat_valid_reg;
  assign ev_lat_cycles = lat_cycles_reg;

endmodule
