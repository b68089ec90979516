// Bound checks of the AXI port: handshakes, request rules and return slots

`include "sl_defs.vh"

module sl_port_chk #(
    parameter ID_W = `SL_AXI_ID_W
) (
    input wire                         clk,
    input wire                         rst_n,
    // AXI
    input wire [             ID_W-1:0] s_axi_awid,
    input wire [   `SL_AXI_ADDR_W-1:0] s_axi_awaddr,
    input wire [    `SL_AXI_LEN_W-1:0] s_axi_awlen,
    input wire [   `SL_AXI_SIZE_W-1:0] s_axi_awsize,
    input wire [  `SL_AXI_BURST_W-1:0] s_axi_awburst,
    input wire                         s_axi_awvalid,
    input wire                         s_axi_awready,
    input wire [   `SL_AXI_DATA_W-1:0] s_axi_wdata,
    input wire [   `SL_AXI_STRB_W-1:0] s_axi_wstrb,
    input wire                         s_axi_wlast,
    input wire                         s_axi_wvalid,
    input wire                         s_axi_wready,
    input wire [             ID_W-1:0] s_axi_bid,
    input wire [   `SL_AXI_RESP_W-1:0] s_axi_bresp,
    input wire                         s_axi_bvalid,
    input wire                         s_axi_bready,
    input wire [             ID_W-1:0] s_axi_arid,
    input wire [   `SL_AXI_ADDR_W-1:0] s_axi_araddr,
    input wire [    `SL_AXI_LEN_W-1:0] s_axi_arlen,
    input wire [   `SL_AXI_SIZE_W-1:0] s_axi_arsize,
    input wire [  `SL_AXI_BURST_W-1:0] s_axi_arburst,
    input wire                         s_axi_arvalid,
    input wire                         s_axi_arready,
    input wire [             ID_W-1:0] s_axi_rid,
    input wire [   `SL_AXI_DATA_W-1:0] s_axi_rdata,
    input wire [   `SL_AXI_RESP_W-1:0] s_axi_rresp,
    input wire                         s_axi_rlast,
    input wire                         s_axi_rvalid,
    input wire                         s_axi_rready,
    // Line requests and returns
    input wire                         m_req_valid,
    input wire                         m_req_ready,
    input wire                         m_req_write,
    input wire [  `SL_LINE_ADDR_W-1:0] m_req_addr,
    input wire [   `SL_RTN_SLOT_W-1:0] m_req_slot,
    input wire [       `SL_MASK_W-1:0] m_req_mask,
    input wire [       `SL_LINE_W-1:0] m_req_data,
    input wire                         s_rtn_valid,
    input wire [   `SL_RTN_SLOT_W-1:0] s_rtn_slot,
    input wire [   `SL_APB_DATA_W-1:0] cfg_map_cfg,
    input wire [ 8*`SL_APB_DATA_W-1:0] cfg_map_sel,
    input wire [`SL_FW_WINDOWS*32-1:0] cfg_fw_base,
    input wire [`SL_FW_WINDOWS*32-1:0] cfg_fw_limit,
    input wire                         fw_commit_ack,
    // Firewall check requests of the two stages of each side
    input wire                         rd_check_clash,
    input wire                         wr_check_clash,
    // Return buffer reads, frees and occupancy, from inside the read side
    input wire                         rbuf_read,
    input wire [   `SL_RTN_SLOT_W-1:0] rbuf_read_slot,
    input wire                         rbuf_free,
    input wire [     `SL_RTN_SLOT_W:0] rbuf_free_ptr,
    input wire [     `SL_RTN_SLOT_W:0] rbuf_used,
    input wire                         rd_line_ready,
    input wire                         rd_want,
    // Read burst records, from inside the read side
    input wire                         rec_room,
    input wire [     `SL_RTN_SLOT_W:0] rec_count,
    input wire [   `SL_RTN_SLOT_W-1:0] rec_head,
    input wire [    `SL_RTN_DEPTH-1:0] rec_decerr,
    // Write splitter state, from inside the write side
    input wire                         ws_active,
    input wire                         ws_last,
    input wire [    `SL_AXI_LEN_W-1:0] ws_left,
    input wire [  `SL_LINE_ADDR_W-1:0] ws_line,
    input wire [  `SL_LINE_ADDR_W-1:0] ws_line_next,
    input wire                         ws_fixed,
    input wire                         ws_wrap,
    input wire [                  2:0] ws_lmask
);

  // No ready or valid in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_axi_awready && !s_axi_wready && !s_axi_arready &&
      !s_axi_rvalid && !s_axi_bvalid && !m_req_valid);

  // Outputs held and stable until taken
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid &&
      $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && !m_req_ready |=> m_req_valid &&
      $stable(
      {m_req_write, m_req_addr, m_req_slot, m_req_mask, m_req_data}
  ));

  // The manager side keeps the same rules. A master may drop a transfer at the
  // edge that samples rst_n low, and the unit's reset is registered one edge
  // later, so a dropped or changed transfer fails only when no reset follows.
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && !s_axi_arready ##1 !(s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
  )) |=> !rst_n);
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready ##1 !(s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  )) |=> !rst_n);
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready ##1 !(s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  )) |=> !rst_n);

  // No AR or AW in the commit cycle
  a_commit_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      fw_commit_ack |-> !s_axi_arready && !s_axi_awready);

  // A burst taken in the previous cycle is checked in this one, so the windows
  // must not change under it
  a_commit_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) fw_commit_ack |-> !$past(
      s_axi_arvalid && s_axi_arready
  ) && !$past(
      s_axi_awvalid && s_axi_awready
  ));

  // One firewall check per cycle and side
  a_one_check :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_check_clash && !wr_check_clash);

  // Never a line outside the mapped range, never an empty write
  wire [6:0] range_lines = 7'd13 + {6'd0, cfg_map_cfg[`SL_MAP_CFG_RANK_EN]} +
      {2'd0, cfg_map_cfg[`SL_MAP_CFG_ROW_BITS]};
  a_req_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid |-> (range_lines >= `SL_LINE_ADDR_W) || ((m_req_addr >> range_lines) == 0));
  a_req_write_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && m_req_write |-> m_req_mask != '0);

  wire [`SL_RTN_SLOT_W-1:0] rbuf_free_slot = rbuf_free_ptr[`SL_RTN_SLOT_W-1:0];

  // Return slots: allocated by a read request, written once, read only once written
  bit  [ `SL_RTN_DEPTH-1:0] awaiting;
  bit  [ `SL_RTN_DEPTH-1:0] landed;

  always @(posedge clk) begin
    if (!rst_n) begin
      awaiting <= '0;
      landed   <= '0;
    end else begin
      if (s_rtn_valid) begin
        a_rtn_allocated :
        assert (awaiting[s_rtn_slot])
        else $error("line returned into slot %0d that waits for none", s_rtn_slot);
      end
      if (rbuf_read) begin
        a_read_filled :
        assert (landed[rbuf_read_slot])
        else $error("slot %0d drained before its line arrived", rbuf_read_slot);
      end
      if (m_req_valid && m_req_ready && !m_req_write) begin
        a_slot_reuse :
        assert (!awaiting[m_req_slot])
        else $error("slot %0d allocated twice", m_req_slot);
      end
      if (m_req_valid && m_req_ready && !m_req_write) begin
        a_slot_unused :
        assert (!landed[m_req_slot])
        else $error("slot %0d allocated while its line is still held", m_req_slot);
      end
      if (rbuf_free) begin
        a_free_landed :
        assert (landed[rbuf_free_slot])
        else $error("slot %0d freed before its line arrived", rbuf_free_slot);
      end
      for (int s = 0; s < `SL_RTN_DEPTH; s++) begin
        if (m_req_valid && m_req_ready && !m_req_write && m_req_slot == s) begin
          awaiting[s] <= 1'b1;
          landed[s]   <= 1'b0;
        end else if (s_rtn_valid && s_rtn_slot == s) begin
          awaiting[s] <= 1'b0;
          landed[s]   <= 1'b1;
        end else if (rbuf_free && rbuf_free_slot == s) begin
          landed[s] <= 1'b0;
        end
      end
    end
  end

  // The return buffer never holds more lines than it has, and a line ready in
  // the splitter is offered whenever the port's own buffer has room, whatever R
  // ready does
  a_rbuf_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rbuf_used <= `SL_RTN_DEPTH);
  a_rd_own_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_line_ready && (rbuf_used < `SL_RTN_DEPTH) |-> rd_want);

  // Burst records never overflow, and they stop AR only once the return
  // buffer is full but for the two bursts the splitter holds, or DECERR
  // bursts, which take no slot, hold the rest
  int rec_decerr_count;
  always_comb begin
    rec_decerr_count = 0;
    for (int i = 0; i < `SL_RTN_DEPTH; i++)
    if (i < rec_count && rec_decerr[(rec_head+i)%`SL_RTN_DEPTH]) rec_decerr_count++;
  end
  a_rec_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rec_count <= `SL_RTN_DEPTH);
  a_rec_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rec_room |-> rbuf_used + 2 + rec_decerr_count >= `SL_RTN_DEPTH);

  // The write splitter's registered last flag and next line match its count
  // and its current line in every active cycle
  wire [`SL_LINE_ADDR_W-1:0] ws_line_inc = ws_line + 1'b1;
  wire [`SL_LINE_ADDR_W-1:0] ws_line_step = ws_fixed ? ws_line :
      ws_wrap ? {ws_line[`SL_LINE_ADDR_W-1:3], (ws_line[2:0] & ~ws_lmask) | (ws_line_inc[2:0] & ws_lmask)} :
      ws_line_inc;
  a_ws_last :
  assert property (@(posedge clk) disable iff (!rst_n) ws_active |-> ws_last == (ws_left == '0));
  a_ws_line_next :
  assert property (@(posedge clk) disable iff (!rst_n) ws_active |-> ws_line_next == ws_line_step);

  // Reference firewall verdict: our own working windows, loaded at reset and
  // in every commit cycle, and MAP_CFG of the cycle after the handshake
  localparam HI_W = `SL_AXI_ADDR_W + 1;
  localparam [31:0] BASE0_RESET = `SL_FW_BASE0_RESET;
  localparam [31:0] LIMIT0_RESET = `SL_FW_LIMIT0_RESET;

  bit [`SL_FW_WINDOWS*32-1:0] model_base;
  bit [`SL_FW_WINDOWS*32-1:0] model_limit;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_base  <= {{(`SL_FW_WINDOWS - 1) * 32{1'b0}}, BASE0_RESET};
      model_limit <= {{(`SL_FW_WINDOWS - 1) * 32{1'b0}}, LIMIT0_RESET};
    end else if (fw_commit_ack) begin
      model_base  <= cfg_fw_base;
      model_limit <= cfg_fw_limit;
    end
  end

  function automatic bit [HI_W-1:0] burst_hi(
      input bit [`SL_AXI_ADDR_W-1:0] addr, input bit [`SL_AXI_LEN_W-1:0] len,
      input bit [`SL_AXI_SIZE_W-1:0] size, input bit [`SL_AXI_BURST_W-1:0] burst);
    bit [HI_W-1:0] beat_bytes = 1 << size;
    bit [HI_W-1:0] container = (HI_W'(len) + 1) << size;
    bit [HI_W-1:0] aligned = HI_W'(addr) & ~(beat_bytes - 1);
    if (burst == `SL_BURST_INCR) return aligned + container - 1;
    if (burst == `SL_BURST_WRAP) return (HI_W'(addr) & ~(container - 1)) + container - 1;
    return aligned + beat_bytes - 1;
  endfunction

  function automatic bit window_hit(input bit [`SL_AXI_ADDR_W-1:0] addr,
                                    input bit [`SL_AXI_LEN_W-1:0] len,
                                    input bit [`SL_AXI_SIZE_W-1:0] size,
                                    input bit [`SL_AXI_BURST_W-1:0] burst, input int enable_bit);
    bit [HI_W-1:0] container = (HI_W'(len) + 1) << size;
    bit [HI_W-1:0] lo = (burst == `SL_BURST_WRAP) ? (HI_W'(addr) & ~(container - 1)) : HI_W'(addr);
    bit [HI_W-1:0] hi = burst_hi(addr, len, size, burst);
    for (int w = 0; w < `SL_FW_WINDOWS; w++) begin
      bit [HI_W-13:0] base = HI_W'(model_base[w*32+:`SL_FW_PAGE_W]);
      bit [HI_W-13:0] limit = HI_W'(model_limit[w*32+:`SL_FW_PAGE_W]);
      if (model_base[w*32+enable_bit] && base <= lo[HI_W-1:12] && lo[HI_W-1:12] <= limit &&
          base <= hi[HI_W-1:12] && hi[HI_W-1:12] <= limit)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  wire [6:0] range_bits = 7'd19 + {6'd0, cfg_map_cfg[`SL_MAP_CFG_RANK_EN]} +
      {2'd0, cfg_map_cfg[`SL_MAP_CFG_ROW_BITS]};

  // A burst in the spare reserve: decode the row of its highest byte through the
  // row selects, and find the top RESERVE row bits all 1
  function automatic bit in_reserve(input bit [HI_W-1:0] hi);
    int row_bits;
    int top;
    int sel;
    bit [`SL_ROW_W-1:0] row;
    row_bits = int'(cfg_map_cfg[`SL_MAP_CFG_ROW_BITS]);
    top = int'(cfg_map_cfg[`SL_MAP_CFG_RESERVE]);
    if (top > 5) top = 5;
    if (top == 0 || row_bits < 5 || row_bits > `SL_ROW_W) return 1'b0;
    row = '0;
    for (int i = 0; i < row_bits; i++) begin
      sel = int'(cfg_map_sel[(`SL_MAP_SEL_ROW0+i)*8+:`SL_MAP_SEL_W]);
      row[i] = (sel < `SL_LINE_ADDR_W) ? hi[sel+`SL_LINE_OFS_W] : 1'b0;
    end
    for (int i = row_bits - top; i < row_bits; i++) if (!row[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Expected R bursts in AR order and B responses in AW order
  // Deeper than the bursts a port can hold, so that a full model is an error
  localparam EXP_DEPTH = 128;

  bit [ID_W-1:0] r_exp_id[EXP_DEPTH];
  bit [`SL_AXI_LEN_W-1:0] r_exp_len[EXP_DEPTH];
  bit r_exp_decerr[EXP_DEPTH];
  int r_exp_wr, r_exp_rd, r_beat;
  bit r_judge;
  int r_judge_idx;
  bit [HI_W-1:0] r_judge_hi;
  bit r_judge_window;

  bit [ID_W-1:0] b_exp_id[EXP_DEPTH];
  bit b_exp_decerr[EXP_DEPTH];
  int b_exp_wr, b_exp_rd;
  bit b_judge;
  int b_judge_idx;
  bit [HI_W-1:0] b_judge_hi;
  bit b_judge_window;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_exp_wr <= 0;
      r_exp_rd <= 0;
      r_beat   <= 0;
      r_judge  <= 1'b0;
      b_exp_wr <= 0;
      b_exp_rd <= 0;
      b_judge  <= 1'b0;
    end else begin
      // Verdicts, with MAP_CFG one cycle after the handshake
      r_judge <= 1'b0;
      b_judge <= 1'b0;
      if (r_judge) begin
        r_exp_decerr[r_judge_idx] <= !(r_judge_window && ((r_judge_hi >> range_bits) == 0) &&
            !in_reserve(r_judge_hi));
      end
      if (b_judge) begin
        b_exp_decerr[b_judge_idx] <= !(b_judge_window && ((b_judge_hi >> range_bits) == 0) &&
            !in_reserve(b_judge_hi));
      end

      if (s_axi_arvalid && s_axi_arready) begin
        r_exp_id[r_exp_wr%EXP_DEPTH] <= s_axi_arid;
        r_exp_len[r_exp_wr%EXP_DEPTH] <= s_axi_arlen;
        r_judge <= 1'b1;
        r_judge_idx <= r_exp_wr % EXP_DEPTH;
        r_judge_hi <= burst_hi(s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst);
        r_judge_window <= window_hit(
            s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, `SL_FW_BASE_RE
        );
        r_exp_wr <= r_exp_wr + 1;
      end
      if (s_axi_awvalid && s_axi_awready) begin
        b_exp_id[b_exp_wr%EXP_DEPTH] <= s_axi_awid;
        b_judge <= 1'b1;
        b_judge_idx <= b_exp_wr % EXP_DEPTH;
        b_judge_hi <= burst_hi(s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst);
        b_judge_window <= window_hit(
            s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, `SL_FW_BASE_WE
        );
        b_exp_wr <= b_exp_wr + 1;
      end

      a_r_exp_room :
      assert (r_exp_wr - r_exp_rd < EXP_DEPTH)
      else $error("more than %0d read bursts in flight", EXP_DEPTH);
      a_b_exp_room :
      assert (b_exp_wr - b_exp_rd < EXP_DEPTH)
      else $error("more than %0d write bursts in flight", EXP_DEPTH);

      if (s_axi_rvalid && s_axi_rready) begin
        a_r_expected :
        assert (r_exp_rd != r_exp_wr)
        else $error("R beat with no AR in flight");
        a_r_order :
        assert (s_axi_rid == r_exp_id[r_exp_rd%EXP_DEPTH] &&
                s_axi_rlast == (r_beat == r_exp_len[r_exp_rd%EXP_DEPTH]))
        else $error("R beat %0d out of AR order (rid %0h)", r_beat, s_axi_rid);
        a_r_decerr :
        assert ((s_axi_rresp == `SL_RESP_DECERR) == r_exp_decerr[r_exp_rd%EXP_DEPTH])
        else $error("R beat with rresp %0d against the firewall verdict", s_axi_rresp);
        if (s_axi_rlast) begin
          r_exp_rd <= r_exp_rd + 1;
          r_beat   <= 0;
        end else begin
          r_beat <= r_beat + 1;
        end
      end
      if (s_axi_bvalid && s_axi_bready) begin
        a_b_expected :
        assert (b_exp_rd != b_exp_wr)
        else $error("B with no AW in flight");
        a_b_order :
        assert (s_axi_bid == b_exp_id[b_exp_rd%EXP_DEPTH])
        else $error("B out of AW order (bid %0h)", s_axi_bid);
        a_b_decerr :
        assert ((s_axi_bresp == `SL_RESP_DECERR) == b_exp_decerr[b_exp_rd%EXP_DEPTH])
        else $error("B with bresp %0d against the firewall verdict", s_axi_bresp);
        b_exp_rd <= b_exp_rd + 1;
      end
    end
  end

endmodule
