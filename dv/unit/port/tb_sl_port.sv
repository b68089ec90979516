// Unit testbench of the AXI port against an AXI reference model and a memory
`timescale 1ns / 1ps

`include "sl_defs.vh"

module tb_sl_port;

  localparam ID_W = `SL_AXI_ID_W;
  localparam WATCHDOG = 400000;
  localparam ROW_BITS = 5;
  localparam RANK_EN = 1;
  localparam RANGE_BITS = 19 + RANK_EN + ROW_BITS;
  localparam longint HOT_BASE = 64'h0012_0000;
  localparam HOT_SIZE = 16384;

  // -------------------------------------------------------------------------
  // DUT
  // -------------------------------------------------------------------------
  reg                          clk;
  reg                          rst_n;
  reg  [             ID_W-1:0] awid;
  reg  [   `SL_AXI_ADDR_W-1:0] awaddr;
  reg  [    `SL_AXI_LEN_W-1:0] awlen;
  reg  [   `SL_AXI_SIZE_W-1:0] awsize;
  reg  [  `SL_AXI_BURST_W-1:0] awburst;
  reg                          awvalid;
  wire                         awready;
  reg  [   `SL_AXI_DATA_W-1:0] wdata;
  reg  [   `SL_AXI_STRB_W-1:0] wstrb;
  reg                          wlast;
  reg                          wvalid;
  wire                         wready;
  wire [             ID_W-1:0] bid;
  wire [   `SL_AXI_RESP_W-1:0] bresp;
  wire                         bvalid;
  reg                          bready;
  reg  [             ID_W-1:0] arid;
  reg  [   `SL_AXI_ADDR_W-1:0] araddr;
  reg  [    `SL_AXI_LEN_W-1:0] arlen;
  reg  [   `SL_AXI_SIZE_W-1:0] arsize;
  reg  [  `SL_AXI_BURST_W-1:0] arburst;
  reg                          arvalid;
  wire                         arready;
  wire [             ID_W-1:0] rid;
  wire [   `SL_AXI_DATA_W-1:0] rdata;
  wire [   `SL_AXI_RESP_W-1:0] rresp;
  wire                         rlast;
  wire                         rvalid;
  reg                          rready;

  wire                         m_req_valid;
  reg                          m_req_ready;
  wire                         m_req_write;
  wire [  `SL_LINE_ADDR_W-1:0] m_req_addr;
  wire [   `SL_RTN_SLOT_W-1:0] m_req_slot;
  wire [       `SL_MASK_W-1:0] m_req_mask;
  wire [       `SL_LINE_W-1:0] m_req_data;
  reg                          wr_admit;
  reg                          s_rtn_valid;
  reg  [   `SL_RTN_SLOT_W-1:0] s_rtn_slot;
  reg  [       `SL_LINE_W-1:0] s_rtn_data;
  reg  [   `SL_AXI_RESP_W-1:0] s_rtn_resp;

  reg  [   `SL_APB_DATA_W-1:0] cfg_map_cfg;
  reg  [ 8*`SL_APB_DATA_W-1:0] cfg_map_sel;
  reg  [`SL_FW_WINDOWS*32-1:0] cfg_fw_base;
  reg  [`SL_FW_WINDOWS*32-1:0] cfg_fw_limit;
  reg                          fw_commit_req;
  wire                         fw_commit_ack;
  wire [        `SL_CNT_W-1:0] cnt_rd_bytes;
  wire [        `SL_CNT_W-1:0] cnt_wr_bytes;
  wire [        `SL_LAT_W-1:0] cnt_worst_lat;
  wire [        `SL_CNT_W-1:0] cnt_decerr;
  reg                          cnt_lat_clr;
  wire                         ev_decerr;

  sl_port #(
      .ID_W(ID_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock (1'b0),
      .s_axi_awcache(4'd0),
      .s_axi_awprot (3'd0),
      .s_axi_awqos  (4'd0),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock (1'b1),
      .s_axi_arcache(4'hF),
      .s_axi_arprot (3'd2),
      .s_axi_arqos  (4'd5),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .m_req_valid  (m_req_valid),
      .m_req_ready  (m_req_ready),
      .m_req_write  (m_req_write),
      .m_req_addr   (m_req_addr),
      .m_req_slot   (m_req_slot),
      .m_req_mask   (m_req_mask),
      .m_req_data   (m_req_data),
      .wr_admit     (wr_admit),
      .s_rtn_valid  (s_rtn_valid),
      .s_rtn_slot   (s_rtn_slot),
      .s_rtn_data   (s_rtn_data),
      .s_rtn_resp   (s_rtn_resp),
      .cfg_map_cfg  (cfg_map_cfg),
      .cfg_map_sel  (cfg_map_sel),
      .cfg_fw_base  (cfg_fw_base),
      .cfg_fw_limit (cfg_fw_limit),
      .fw_commit_req(fw_commit_req),
      .fw_commit_ack(fw_commit_ack),
      .cnt_rd_bytes (cnt_rd_bytes),
      .cnt_wr_bytes (cnt_wr_bytes),
      .cnt_worst_lat(cnt_worst_lat),
      .cnt_decerr   (cnt_decerr),
      .cnt_lat_clr  (cnt_lat_clr),
      .ev_decerr    (ev_decerr)
  );

  // -------------------------------------------------------------------------
  // Bookkeeping
  // -------------------------------------------------------------------------
  longint unsigned cyc;

  `include "sl_unit_report.svh"

  always #5 clk = !clk;

  // -------------------------------------------------------------------------
  // AXI reference model
  // -------------------------------------------------------------------------
  typedef struct {
    bit [27:0] base;
    bit [27:0] limit;
    bit        re;
    bit        we;
  } win_t;

  win_t working[4];
  win_t shadow [4];

  class Burst;
    bit                         write;
    bit              [ID_W-1:0] id;
    longint unsigned            addr;
    int unsigned                len;
    int unsigned                size;
    bit              [     1:0] kind;
    bit              [   255:0] data     [];
    bit              [    31:0] strb     [];
    bit                         legal;
    longint unsigned            stamp;
    bit                         lat_done;
    int unsigned                beat;
    longint unsigned            lines    [$ ];

    // Address of the size container of beat k
    function longint unsigned beat_addr(int unsigned k);
      longint unsigned aligned, bytes, base;
      aligned = addr & ~((64'd1 << size) - 1);
      case (kind)
        `SL_BURST_FIXED: return aligned;
        `SL_BURST_WRAP: begin
          bytes = (len + 1) << size;
          base  = aligned & ~(bytes - 1);
          return base + ((aligned - base + (k << size)) % bytes);
        end
        default: return aligned + (k << size);
      endcase
    endfunction

    function longint unsigned lowest();
      longint unsigned lo;
      lo = addr;
      for (int k = 0; k < len + 1; k++) if (beat_addr(k) < lo) lo = beat_addr(k);
      return lo;
    endfunction

    function longint unsigned highest();
      longint unsigned hi;
      hi = 0;
      for (int k = 0; k < len + 1; k++)
      if (beat_addr(k) + (64'd1 << size) - 1 > hi) hi = beat_addr(k) + (64'd1 << size) - 1;
      return hi;
    endfunction

    // Lines touched, in request order
    function void make_lines();
      lines.delete();
      for (int k = 0; k < len + 1; k++) begin
        longint unsigned l;
        bit seen;
        l = beat_addr(k) >> 6;
        seen = 0;
        if (kind != `SL_BURST_FIXED) foreach (lines[i]) if (lines[i] == l) seen = 1;
        if (!seen) lines.push_back(l);
      end
    endfunction
  endclass

  // Spare reserve (+reserve=J): with the reset selects row bit i is byte address
  // bit 20 + i, and the reserve is the top 2^(ROW_BITS - J) rows
  int reserve;
  longint unsigned m_reserve_bursts;

  function automatic bit in_reserve(longint unsigned addr);
    int top;
    if (reserve == 0) return 0;
    top = (reserve > 5) ? 5 : reserve;
    return ((addr >> 20) & ((1 << ROW_BITS) - 1)) >= (1 << ROW_BITS) - (1 << (ROW_BITS - top));
  endfunction

  function automatic bit check_legal(Burst b);
    longint unsigned lo, hi;
    lo = b.lowest();
    hi = b.highest();
    if (hi >= (64'd1 << RANGE_BITS)) return 0;
    if (in_reserve(hi)) begin
      m_reserve_bursts++;
      return 0;
    end
    for (int w = 0; w < 4; w++) begin
      if ((b.write ? working[w].we : working[w].re) && working[w].base <= (lo >> 12) &&
          (hi >> 12) <= working[w].limit)
        return 1;
    end
    return 0;
  endfunction

  // Memory contents: both the DRAM model and the reference start from a pattern
  bit [511:0] dram_mem[longint unsigned];
  bit [511:0] ref_mem [longint unsigned];

  function automatic bit [7:0] init_byte(longint unsigned a);
    longint unsigned h;
    h = a * 64'h9E37_79B9_7F4A_7C15;
    return h[47:40] ^ a[7:0];
  endfunction

  function automatic bit [511:0] init_line(longint unsigned line);
    bit [511:0] d;
    for (int i = 0; i < 64; i++) d[i*8+:8] = init_byte((line << 6) + i);
    return d;
  endfunction

  function automatic bit [7:0] ref_byte(longint unsigned a);
    longint unsigned line;
    line = a >> 6;
    if (ref_mem.exists(line)) return ref_mem[line][(a%64)*8+:8];
    return init_byte(a);
  endfunction

  // A line the memory answers with SLVERR, as for a poisoned line
  bit slverr_on;
  function automatic bit poisoned(longint unsigned line);
    return slverr_on && (((line * 64'h2545_F491_4F6C_DD1D) >> 20) % 13 == 0);
  endfunction

  // Expected write lines of one burst
  typedef struct {
    int unsigned     seq;
    bit              any_order;
    longint unsigned line;
    bit [63:0]       mask;
    bit [511:0]      data;
  } wline_t;

  function automatic void expected_writes(Burst b, int unsigned seq, ref wline_t q[$],
                                          output int unsigned count);
    wline_t cur[$];
    count = 0;
    for (int k = 0; k < b.len + 1; k++) begin
      longint unsigned ba, line;
      int idx;
      ba   = b.beat_addr(k);
      line = ba >> 6;
      idx  = -1;
      if (b.kind != `SL_BURST_FIXED) foreach (cur[i]) if (cur[i].line == line) idx = i;
      if (idx < 0) begin
        wline_t n;
        n.seq = seq;
        n.any_order = (b.kind == `SL_BURST_WRAP);
        n.line = line;
        n.mask = '0;
        n.data = '0;
        cur.push_back(n);
        idx = cur.size() - 1;
      end
      for (int j = 0; j < (1 << b.size); j++) begin
        int lane;
        int ofs;
        lane = (ba % 32) + j;
        ofs  = ((ba & ~64'd31) % 64) + lane;
        if (b.strb[k][lane]) begin
          cur[idx].mask[ofs] = 1'b1;
          cur[idx].data[ofs*8+:8] = b.data[k][lane*8+:8];
        end
      end
    end
    foreach (cur[i]) begin
      if (cur[i].mask != 0) begin
        q.push_back(cur[i]);
        count++;
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // Traffic state
  // -------------------------------------------------------------------------
  Burst ar_q[$];
  Burst aw_q[$];
  Burst w_q[$];
  Burst exp_r[$];
  Burst exp_b[$];
  wline_t exp_wl[$];
  longint unsigned exp_rl[$];
  int unsigned exp_slot;
  int unsigned w_beat;
  int unsigned wr_seq;
  longint unsigned b_lines_needed[$];
  longint unsigned b_beats_needed[$];
  longint unsigned lines_admitted;
  longint unsigned beats_sent;
  longint unsigned beats_total;
  longint unsigned lines_total;
  int unsigned rd_lines_out[longint unsigned];
  int unsigned wr_lines_out[longint unsigned];
  int unsigned reads_open;
  int unsigned writes_open;

  // Model counters
  longint unsigned m_rd_bytes;
  longint unsigned m_wr_bytes;
  longint unsigned m_decerr;
  longint unsigned m_worst_lat;
  longint unsigned last_lat, last_lat_cyc;
  longint unsigned rd_req_count;
  longint unsigned b_count;

  // Traffic knobs
  int unsigned gen_pct;
  int unsigned valid_pct;
  int unsigned rready_pct;
  int unsigned bready_pct;
  int unsigned mready_pct;
  int unsigned read_pct;
  int unsigned max_open;
  int unsigned lat_max;
  bit gen_on;
  bit r_stall;
  bit far_addr;

  // Memory model state
  typedef struct {
    longint unsigned due;
    bit [5:0]        slot;
    bit [511:0]      data;
    bit [1:0]        resp;
  } rtn_t;
  rtn_t rtn_q[$];
  longint unsigned admit_q[$];
  longint unsigned last_admit_due;

  // -------------------------------------------------------------------------
  // Generator
  // -------------------------------------------------------------------------
  function automatic Burst new_burst(bit write);
    Burst b;
    int unsigned pick;
    b = new();
    b.write = write;
    b.id = ID_W'($urandom);
    pick = $urandom_range(99, 0);
    b.kind = (pick < 60) ? `SL_BURST_INCR : (pick < 85) ? `SL_BURST_WRAP : `SL_BURST_FIXED;
    b.size = $urandom_range(5, 0);
    case (b.kind)
      `SL_BURST_WRAP:  b.len = (2 << $urandom_range(3, 0)) - 1;
      `SL_BURST_FIXED: b.len = $urandom_range(15, 0);
      default: begin
        pick = $urandom_range(99, 0);
        b.len = (pick < 40) ?
            $urandom_range(3, 0) : (pick < 85) ? $urandom_range(31, 0) : $urandom_range(255, 0);
      end
    endcase
    if (far_addr || $urandom_range(1, 0)) begin
      b.addr = {$urandom, $urandom} % (64'd1 << RANGE_BITS);
      // A few bursts past the mapped range
      if ($urandom_range(29, 0) == 0) b.addr = b.addr | (64'd1 << $urandom_range(39, RANGE_BITS));
    end else begin
      b.addr = HOT_BASE + $urandom_range(HOT_SIZE - 1, 0);
    end
    if (b.kind == `SL_BURST_WRAP) b.addr = b.addr & ~((64'd1 << b.size) - 1);
    b.addr = b.addr & ((64'd1 << `SL_AXI_ADDR_W) - 1);
    fill_data(b);
    b.make_lines();
    return b;
  endfunction

  function automatic void fill_data(Burst b);
    int unsigned style;
    style  = $urandom_range(9, 0);
    b.data = new[b.len + 1];
    b.strb = new[b.len + 1];
    for (int k = 0; k < b.len + 1; k++) begin
      longint unsigned ba;
      bit [31:0] lanes;
      ba = b.beat_addr(k);
      for (int i = 0; i < 8; i++) b.data[k][i*32+:32] = $urandom;
      lanes = '0;
      for (int j = 0; j < (1 << b.size); j++) lanes[(ba%32)+j] = 1'b1;
      // The unaligned first beat has no strobes below its address
      if (k == 0 || b.kind == `SL_BURST_FIXED)
        for (int j = 0; j < 32; j++) if ((ba & ~64'd31) + j < b.addr) lanes[j] = 1'b0;
      b.strb[k] = (style == 0) ? 32'd0 : (style < 5) ? lanes : (lanes & $urandom);
    end
  endfunction

  function automatic bit conflicts(Burst b);
    foreach (b.lines[i]) begin
      if (b.write && rd_lines_out.exists(b.lines[i])) return 1;
      if (!b.write && wr_lines_out.exists(b.lines[i])) return 1;
    end
    return 0;
  endfunction

  function automatic void open_lines(Burst b);
    foreach (b.lines[i]) begin
      if (b.write) begin
        if (wr_lines_out.exists(b.lines[i])) wr_lines_out[b.lines[i]]++;
        else wr_lines_out[b.lines[i]] = 1;
      end else begin
        if (rd_lines_out.exists(b.lines[i])) rd_lines_out[b.lines[i]]++;
        else rd_lines_out[b.lines[i]] = 1;
      end
    end
  endfunction

  function automatic void close_lines(Burst b);
    foreach (b.lines[i]) begin
      if (b.write) begin
        if (--wr_lines_out[b.lines[i]] == 0) wr_lines_out.delete(b.lines[i]);
      end else begin
        if (--rd_lines_out[b.lines[i]] == 0) rd_lines_out.delete(b.lines[i]);
      end
    end
  endfunction

  task automatic issue(Burst b);
    open_lines(b);
    if (b.write) begin
      aw_q.push_back(b);
      w_q.push_back(b);
      writes_open++;
    end else begin
      ar_q.push_back(b);
      reads_open++;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && gen_on && $urandom_range(99, 0) < gen_pct) begin
      bit   write;
      Burst b;
      write = ($urandom_range(99, 0) >= read_pct);
      if ((write ? writes_open : reads_open) < max_open) begin
        b = new_burst(write);
        if (!conflicts(b)) issue(b);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Manager drivers; valid and payload held until the handshake
  // -------------------------------------------------------------------------
  bit ar_taken, aw_taken, w_taken;

  always @(negedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
    end else begin
      if (!arvalid || ar_taken) begin
        if (ar_taken) void'(ar_q.pop_front());
        arvalid <= 1'b0;
        if (ar_q.size() != 0 && $urandom_range(99, 0) < valid_pct) begin
          arvalid <= 1'b1;
          arid    <= ar_q[0].id;
          araddr  <= ar_q[0].addr[39:0];
          arlen   <= ar_q[0].len[7:0];
          arsize  <= ar_q[0].size[2:0];
          arburst <= ar_q[0].kind;
        end
      end
      if (!awvalid || aw_taken) begin
        if (aw_taken) void'(aw_q.pop_front());
        awvalid <= 1'b0;
        if (aw_q.size() != 0 && $urandom_range(99, 0) < valid_pct) begin
          awvalid <= 1'b1;
          awid    <= aw_q[0].id;
          awaddr  <= aw_q[0].addr[39:0];
          awlen   <= aw_q[0].len[7:0];
          awsize  <= aw_q[0].size[2:0];
          awburst <= aw_q[0].kind;
        end
      end
      if (!wvalid || w_taken) begin
        if (w_taken) begin
          w_beat++;
          if (w_beat > w_q[0].len) begin
            void'(w_q.pop_front());
            w_beat = 0;
          end
        end
        wvalid <= 1'b0;
        if (w_q.size() != 0 && $urandom_range(99, 0) < valid_pct) begin
          wvalid <= 1'b1;
          wdata  <= w_q[0].data[w_beat];
          wstrb  <= w_q[0].strb[w_beat];
          wlast  <= (w_beat == w_q[0].len);
        end
      end
      rready <= !r_stall && ($urandom_range(99, 0) < rready_pct);
      bready <= ($urandom_range(99, 0) < bready_pct);
    end
    ar_taken = 0;
    aw_taken = 0;
    w_taken  = 0;
  end

  // -------------------------------------------------------------------------
  // Memory behind the port: random grant delay, admits in order, returns out
  // of order with random latency
  // -------------------------------------------------------------------------
  always @(negedge clk) begin
    s_rtn_valid <= 1'b0;
    wr_admit    <= 1'b0;
    if (!rst_n) begin
      m_req_ready <= 1'b0;
    end else begin
      int due[$];
      m_req_ready <= ($urandom_range(99, 0) < mready_pct);
      due.delete();
      foreach (rtn_q[i]) if (rtn_q[i].due <= cyc) due.push_back(i);
      if (due.size() != 0) begin
        int pick;
        pick = due[$urandom_range(due.size()-1, 0)];
        s_rtn_valid <= 1'b1;
        s_rtn_slot  <= rtn_q[pick].slot;
        s_rtn_data  <= rtn_q[pick].data;
        s_rtn_resp  <= rtn_q[pick].resp;
        rtn_q.delete(pick);
      end
      if (admit_q.size() != 0 && admit_q[0] <= cyc) begin
        wr_admit <= 1'b1;
        void'(admit_q.pop_front());
      end
    end
  end

  // -------------------------------------------------------------------------
  // Monitor and checks
  // -------------------------------------------------------------------------
  task automatic on_request();
    bit [511:0] line_data;
    longint unsigned line;
    line = m_req_addr;
    if (line >= (64'd1 << (RANGE_BITS - 6))) fail($sformatf("line %h out of range", line));
    if (in_reserve(line << 6)) fail($sformatf("line %h in the spare reserve", line));
    if (!m_req_write) begin
      rtn_t r;
      checks++;
      rd_req_count++;
      if (exp_rl.size() == 0) begin
        fail($sformatf("unexpected read line %h", line));
      end else begin
        if (line != exp_rl[0]) fail($sformatf("read line %h, expected %h", line, exp_rl[0]));
        void'(exp_rl.pop_front());
      end
      if (m_req_slot != exp_slot[5:0])
        fail($sformatf("slot %0d, expected %0d", m_req_slot, exp_slot[5:0]));
      exp_slot++;
      line_data = dram_mem.exists(line) ? dram_mem[line] : init_line(line);
      r.due = cyc + $urandom_range(lat_max, 2);
      r.slot = m_req_slot;
      r.data = line_data;
      r.resp = poisoned(line) ? `SL_RESP_SLVERR : `SL_RESP_OKAY;
      rtn_q.push_back(r);
    end else begin
      int idx;
      checks++;
      idx = -1;
      if (exp_wl.size() != 0) begin
        if (exp_wl[0].any_order) begin
          foreach (exp_wl[i])
          if (idx < 0 && exp_wl[i].seq == exp_wl[0].seq && exp_wl[i].line == line) idx = i;
        end else if (exp_wl[0].line == line) begin
          idx = 0;
        end
      end
      if (idx < 0) begin
        fail($sformatf("unexpected write line %h", line));
      end else begin
        if (m_req_mask != exp_wl[idx].mask)
          fail($sformatf("write line %h mask %h, expected %h", line, m_req_mask, exp_wl[idx].mask));
        for (int i = 0; i < 64; i++)
        if (exp_wl[idx].mask[i] && m_req_data[i*8+:8] != exp_wl[idx].data[i*8+:8])
          fail($sformatf("write line %h byte %0d wrong", line, i));
        exp_wl.delete(idx);
      end
      line_data = dram_mem.exists(line) ? dram_mem[line] : init_line(line);
      for (int i = 0; i < 64; i++) if (m_req_mask[i]) line_data[i*8+:8] = m_req_data[i*8+:8];
      dram_mem[line] = line_data;
      last_admit_due = (last_admit_due > cyc ? last_admit_due : cyc) + $urandom_range(6, 1);
      admit_q.push_back(last_admit_due);
    end
  endtask

  task automatic on_ar();
    Burst b;
    b = ar_q[0];
    b.legal = check_legal(b);
    b.stamp = cyc;
    b.beat = 0;
    b.lat_done = 0;
    if (!b.legal) m_decerr++;
    else foreach (b.lines[i]) exp_rl.push_back(b.lines[i]);
    exp_r.push_back(b);
    ar_taken = 1;
  endtask

  task automatic on_aw();
    Burst b;
    int unsigned n;
    b = aw_q[0];
    b.legal = check_legal(b);
    n = 0;
    if (b.legal) expected_writes(b, wr_seq, exp_wl, n);
    else m_decerr++;
    wr_seq++;
    lines_total += n;
    beats_total += b.len + 1;
    b_lines_needed.push_back(lines_total);
    b_beats_needed.push_back(beats_total);
    if (b.legal) for (int k = 0; k < b.len + 1; k++) m_wr_bytes += (1 << b.size);
    exp_b.push_back(b);
    aw_taken = 1;
  endtask

  task automatic on_r();
    Burst b;
    longint unsigned ba;
    bit [1:0] exp_resp;
    checks++;
    if (exp_r.size() == 0) begin
      fail("R beat without a read");
      return;
    end
    b  = exp_r[0];
    ba = b.beat_addr(b.beat);
    if (rid != b.id) fail($sformatf("rid %h, expected %h", rid, b.id));
    if (rlast != (b.beat == b.len))
      fail($sformatf("rlast %b at beat %0d of %0d", rlast, b.beat, b.len));
    if (!b.legal) begin
      exp_resp = `SL_RESP_DECERR;
      if (rdata != '0) fail("DECERR beat with data");
    end else begin
      exp_resp = poisoned(ba >> 6) ? `SL_RESP_SLVERR : `SL_RESP_OKAY;
      for (int j = 0; j < (1 << b.size); j++) begin
        int lane;
        lane = (ba % 32) + j;
        if (rdata[lane*8+:8] != ref_byte((ba & ~64'd31) + lane))
          fail($sformatf(
               "rdata lane %0d beat %0d of read %h: %h, expected %h",
               lane,
               b.beat,
               b.addr,
               rdata[lane*8+:8],
               ref_byte(
                   (ba & ~64'd31) + lane
               )
               ));
      end
      m_rd_bytes += (1 << b.size);
    end
    if (rresp != exp_resp)
      fail($sformatf("rresp %0d, expected %0d, read %h", rresp, exp_resp, b.addr));
    b.beat++;
    if (b.beat > b.len) begin
      void'(exp_r.pop_front());
      close_lines(b);
      reads_open--;
    end
  endtask

  task automatic on_b();
    Burst b;
    checks++;
    if (exp_b.size() == 0) begin
      fail("B without a write");
      return;
    end
    b = exp_b.pop_front();
    if (bid != b.id) fail($sformatf("bid %h, expected %h", bid, b.id));
    if (bresp != (b.legal ? `SL_RESP_OKAY : `SL_RESP_DECERR))
      fail($sformatf("bresp %0d for write %h", bresp, b.addr));
    if (lines_admitted < b_lines_needed[0]) fail("B before every line was admitted");
    if (beats_sent < b_beats_needed[0]) fail("B before every W beat");
    void'(b_lines_needed.pop_front());
    void'(b_beats_needed.pop_front());
    // The write is now visible to later reads
    if (b.legal) begin
      for (int k = 0; k < b.len + 1; k++) begin
        longint unsigned ba;
        ba = b.beat_addr(k);
        for (int j = 0; j < (1 << b.size); j++) begin
          int lane;
          longint unsigned a;
          lane = (ba % 32) + j;
          a = (ba & ~64'd31) + lane;
          if (b.strb[k][lane]) begin
            if (!ref_mem.exists(a >> 6)) ref_mem[a>>6] = init_line(a >> 6);
            ref_mem[a>>6][(a%64)*8+:8] = b.data[k][lane*8+:8];
          end
        end
      end
    end
    close_lines(b);
    writes_open--;
    b_count++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid && arready) on_ar();
      if (awvalid && awready) on_aw();
      if (wvalid && wready) begin
        w_taken = 1;
        beats_sent++;
      end
      if (rvalid && exp_r.size() != 0 && exp_r[0].beat == 0 && !exp_r[0].lat_done) begin
        exp_r[0].lat_done = 1;
        if (cyc - exp_r[0].stamp > m_worst_lat) m_worst_lat = cyc - exp_r[0].stamp;
        last_lat = cyc - exp_r[0].stamp;
        last_lat_cyc = cyc;
      end
      if (rvalid && rready) on_r();
      if (bvalid && bready) on_b();
      if (m_req_valid && m_req_ready) on_request();
      if (wr_admit) lines_admitted++;
      if (fw_commit_ack) working = shadow;
    end
    cyc++;
  end

  // -------------------------------------------------------------------------
  // Firewall programming
  // -------------------------------------------------------------------------
  task automatic drive_shadow();
    for (int w = 0; w < 4; w++) begin
      cfg_fw_base[w*32+:32]  = {shadow[w].re, shadow[w].we, 2'b00, shadow[w].base};
      cfg_fw_limit[w*32+:32] = {4'h0, shadow[w].limit};
    end
  endtask

  task automatic commit();
    int unsigned wait_cycles;
    drive_shadow();
    @(negedge clk);
    fw_commit_req = 1'b1;
    wait_cycles   = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!fw_commit_ack && wait_cycles < 20);
    checks++;
    if (!fw_commit_ack) fail("commit not acknowledged");
    @(negedge clk);
    fw_commit_req = 1'b0;
  endtask

  function automatic void open_windows();
    shadow[0] = '{28'd0, 28'hFFF_FFFF, 1'b1, 1'b1};
    for (int w = 1; w < 4; w++) shadow[w] = '{28'd0, 28'd0, 1'b0, 1'b0};
  endfunction

  function automatic void random_windows();
    for (int w = 0; w < 4; w++) begin
      longint unsigned base;
      base = (w == 0) ? (HOT_BASE >> 12) + $urandom_range(2, 0) :
          $urandom_range((1 << (RANGE_BITS - 12)) - 1, 0);
      shadow[w].base = base[27:0];
      shadow[w].limit = base[27:0] + $urandom_range((w == 0) ? 3 : 600, 0);
      shadow[w].re = ($urandom_range(9, 0) != 0);
      shadow[w].we = ($urandom_range(9, 0) != 0);
    end
  endfunction

  // -------------------------------------------------------------------------
  // Phases
  // -------------------------------------------------------------------------
  task automatic wait_idle(input int unsigned limit);
    int unsigned n;
    n = 0;
    while ((reads_open != 0 || writes_open != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    checks++;
    if (reads_open != 0 || writes_open != 0)
      fail($sformatf("traffic did not drain: %0d reads, %0d writes open", reads_open, writes_open));
    repeat (8) @(posedge clk);
  endtask

  task automatic check_counters();
    checks++;
    if (cnt_rd_bytes != m_rd_bytes[31:0])
      fail($sformatf("RD_BYTES %0d, expected %0d", cnt_rd_bytes, m_rd_bytes[31:0]));
    if (cnt_wr_bytes != m_wr_bytes[31:0])
      fail($sformatf("WR_BYTES %0d, expected %0d", cnt_wr_bytes, m_wr_bytes[31:0]));
    if (cnt_decerr != m_decerr[31:0])
      fail($sformatf("DECERR %0d, expected %0d", cnt_decerr, m_decerr[31:0]));
    if (cnt_worst_lat != ((m_worst_lat > 65535) ? 16'hFFFF : m_worst_lat[15:0]))
      fail($sformatf("WORST_LAT %0d, expected %0d", cnt_worst_lat, m_worst_lat));
  endtask

  task automatic set_knobs(input int unsigned gen, input int unsigned valid, input int unsigned rr,
                           input int unsigned br, input int unsigned mr);
    gen_pct = gen;
    valid_pct = valid;
    rready_pct = rr;
    bready_pct = br;
    mready_pct = mr;
  endtask

  task automatic run_random(input int unsigned cycles);
    gen_on = 1;
    repeat (cycles) begin
      @(negedge clk);
      if ($urandom_range(299, 0) == 0)
        set_knobs($urandom_range(100, 10), $urandom_range(100, 30), $urandom_range(100, 20),
                  $urandom_range(100, 20), $urandom_range(100, 20));
    end
    gen_on = 0;
  endtask

  // One burst issued by hand
  task automatic directed(input bit write, input longint unsigned addr, input int unsigned len,
                          input int unsigned size, input bit [1:0] kind, input bit exp_legal);
    Burst b;
    b = new();
    b.write = write;
    b.id = ID_W'($urandom);
    b.addr = addr;
    b.len = len;
    b.size = size;
    b.kind = kind;
    fill_data(b);
    b.make_lines();
    while (conflicts(b)) @(negedge clk);
    checks++;
    // With a reserve, the top rows of the range are refused as well
    if (in_reserve(b.highest())) exp_legal = 0;
    if (check_legal(b) != exp_legal)
      fail($sformatf("directed burst %h len %0d: model says legal=%b", addr, len, !exp_legal));
    issue(b);
  endtask

  task automatic firewall_edges();
    // Window 0 covers pages 0x20..0x2F for both directions, window 1 page 0x40 read only
    shadow[0] = '{28'h20, 28'h2F, 1'b1, 1'b1};
    shadow[1] = '{28'h40, 28'h40, 1'b1, 1'b0};
    shadow[2] = '{28'h0, 28'h0, 1'b0, 1'b0};
    shadow[3] = '{28'h80, 28'h7F, 1'b1, 1'b1};
    commit();
    for (int wr = 0; wr < 2; wr++) begin
      // Ends exactly on the last byte of the window, then one byte past it
      directed(wr, 64'h2_FFC0, 1, 5, `SL_BURST_INCR, 1);
      directed(wr, 64'h2_FFC0, 2, 5, `SL_BURST_INCR, 0);
      directed(wr, 64'h2_FF00, 255, 0, `SL_BURST_INCR, 1);
      directed(wr, 64'h2_FF01, 255, 0, `SL_BURST_INCR, 0);
      // Starts one byte below the window
      directed(wr, 64'h1_FFFF, 0, 0, `SL_BURST_INCR, 0);
      directed(wr, 64'h2_0000, 0, 0, `SL_BURST_INCR, 1);
      // Read-only window and an empty window
      directed(wr, 64'h4_0100, 3, 4, `SL_BURST_WRAP, !wr);
      directed(wr, 64'h8_0000, 0, 3, `SL_BURST_INCR, 0);
      // Out of range inside an open window
      directed(wr, 64'h2_0040, 0, 5, `SL_BURST_FIXED, 1);
    end
    wait_idle(20000);
    open_windows();
    commit();
    for (int wr = 0; wr < 2; wr++) begin
      directed(wr, (64'd1 << RANGE_BITS) - 32, 0, 5, `SL_BURST_INCR, 1);
      directed(wr, (64'd1 << RANGE_BITS) - 32, 1, 5, `SL_BURST_INCR, 0);
      directed(wr, (64'd1 << RANGE_BITS) + 64, 0, 2, `SL_BURST_FIXED, 0);
      directed(wr, 64'hFF_FFFF_FFE0, 3, 5, `SL_BURST_INCR, 0);
    end
    wait_idle(20000);
  endtask

  // A FIXED burst covers only its own size container however long it is, so it
  // stays legal in the last page of a window and right below the range limit.
  // Given the extent of a WRAP container instead, a burst of size 32 and 128 or
  // more beats would reach into the next page.
  task automatic fixed_extent();
    // Window 0 ends on an even page, window 1 is one even page, read only
    shadow[0] = '{28'h30, 28'h32, 1'b1, 1'b1};
    shadow[1] = '{28'h44, 28'h44, 1'b1, 1'b0};
    shadow[2] = '{28'h0, 28'h0, 1'b0, 1'b0};
    shadow[3] = '{28'h0, 28'h0, 1'b0, 1'b0};
    commit();
    for (int wr = 0; wr < 2; wr++) begin
      directed(wr, 64'h3_2000, 255, 5, `SL_BURST_FIXED, 1);
      directed(wr, 64'h3_2FE0, 255, 5, `SL_BURST_FIXED, 1);
      directed(wr, 64'h3_2F13, 128, 5, `SL_BURST_FIXED, 1);
      directed(wr, 64'h3_2FF0, 255, 4, `SL_BURST_FIXED, 1);
      directed(wr, 64'h4_4FC0, 200, 5, `SL_BURST_FIXED, !wr);
      directed(wr, 64'h3_3000, 0, 0, `SL_BURST_FIXED, 0);
    end
    wait_idle(60000);
    open_windows();
    commit();
    for (int wr = 0; wr < 2; wr++) begin
      directed(wr, (64'd1 << RANGE_BITS) - 32, 255, 5, `SL_BURST_FIXED, 1);
      directed(wr, (64'd1 << RANGE_BITS) - 4096, 255, 5, `SL_BURST_FIXED, 1);
      directed(wr, (64'd1 << RANGE_BITS) - 64'h20B, 160, 5, `SL_BURST_FIXED, 1);
      directed(wr, (64'd1 << RANGE_BITS), 255, 5, `SL_BURST_FIXED, 0);
    end
    wait_idle(60000);
  endtask

  // Every burst shape once, aligned and unaligned
  task automatic shapes();
    int unsigned lens[4] = '{1, 3, 7, 15};
    for (int size = 0; size < 6; size++) begin
      for (int k = 0; k < 4; k++) begin
        for (int wr = 0; wr < 2; wr++) begin
          directed(wr, HOT_BASE + 64'h40 + (k << size) + (wr ? 64'h1000 : 0), lens[k], size,
                   `SL_BURST_WRAP, 1);
          directed(wr, HOT_BASE + 64'h2000 + 64'h3 + (wr ? 64'h1000 : 0), lens[k] * 16 + 15, size,
                   `SL_BURST_INCR, 1);
          directed(wr, HOT_BASE + 64'h3005 + (wr ? 64'h100 : 0), lens[k], size, `SL_BURST_FIXED, 1);
        end
        wait_idle(40000);
      end
    end
  endtask

  // R held off: the port stops releasing reads, writes carry on
  task automatic stalled_r();
    longint unsigned reqs_mid, b_before;
    set_knobs(60, 100, 100, 100, 100);
    max_open = 40;
    r_stall  = 1;
    gen_on   = 1;
    repeat (1500) @(negedge clk);
    reqs_mid = rd_req_count;
    b_before = b_count;
    repeat (1500) @(negedge clk);
    checks++;
    if (rd_req_count != reqs_mid)
      fail($sformatf("%0d read lines released while R was stalled", rd_req_count - reqs_mid));
    if (b_count == b_before) fail("writes stopped while R was stalled");
    if (exp_rl.size() == 0) fail("stall test never filled the return buffer");
    gen_on   = 0;
    max_open = 12;
    r_stall  = 0;
    wait_idle(60000);
  endtask

  // Single-line reads with R held off: the port must release a line into
  // every return-buffer slot (and a few more, whose beats wait in the R
  // queue), so the burst records cannot run out before the slots
  task automatic single_line_reads();
    int unsigned slots = `SL_RTN_DEPTH;
    longint unsigned reqs_before;
    set_knobs(0, 100, 100, 100, 100);
    r_stall = 1;
    reqs_before = rd_req_count;
    for (int i = 0; i < slots + 8; i++) directed(0, HOT_BASE + 64 * i, 0, 5, `SL_BURST_INCR, 1);
    repeat (2000) @(negedge clk);
    checks++;
    if (rd_req_count - reqs_before < slots)
      fail($sformatf(
           "%0d single-line reads released with R held off, expected at least %0d",
           rd_req_count - reqs_before,
           slots
           ));
    r_stall = 0;
    wait_idle(60000);
  endtask

  // A clear that acts in cycle r + 2 of a read, the cycle that takes its
  // latency, leaves exactly that read's latency
  task automatic clear_in_sample();
    longint unsigned seen;
    seen = last_lat_cyc;
    directed(0, HOT_BASE + 64'h240, 1, 5, `SL_BURST_INCR, 1);
    while (last_lat_cyc == seen) @(negedge clk);
    @(negedge clk);
    cnt_lat_clr = 1'b1;
    @(negedge clk);
    cnt_lat_clr = 1'b0;
    m_worst_lat = last_lat;
    wait_idle(20000);
    check_counters();
  endtask

  task automatic reset_mid_traffic();
    set_knobs(80, 90, 80, 80, 80);
    gen_on = 1;
    repeat ($urandom_range(800, 200)) @(negedge clk);
    gen_on = 0;
    rst_n  = 1'b0;
    repeat (3) begin
      @(negedge clk);
      checks++;
      if (arready || awready || wready || rvalid || bvalid || m_req_valid)
        fail("ready or valid during reset");
    end
    flush();
    #1;
    // First cycle after reset: a read and a write wait at the port
    directed(0, HOT_BASE + 64'h80, 1, 5, `SL_BURST_INCR, 1);
    directed(1, HOT_BASE + 64'h1C0, 0, 5, `SL_BURST_INCR, 1);
    arvalid = 1'b1;
    arid    = ar_q[0].id;
    araddr  = ar_q[0].addr[39:0];
    arlen   = ar_q[0].len[7:0];
    arsize  = ar_q[0].size[2:0];
    arburst = ar_q[0].kind;
    awvalid = 1'b1;
    awid    = aw_q[0].id;
    awaddr  = aw_q[0].addr[39:0];
    awlen   = aw_q[0].len[7:0];
    awsize  = aw_q[0].size[2:0];
    awburst = aw_q[0].kind;
    wvalid  = 1'b1;
    wdata   = w_q[0].data[0];
    wstrb   = w_q[0].strb[0];
    wlast   = 1'b1;
    rst_n   = 1'b1;
    @(posedge clk);
    #1;
    checks++;
    if (!(ar_taken && aw_taken && w_taken)) fail("access in the first cycle after reset not taken");
    wait_idle(20000);
  endtask

  // Everything the reset throws away; DRAM keeps what reached it
  task automatic flush();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    exp_r.delete();
    exp_b.delete();
    exp_wl.delete();
    exp_rl.delete();
    rtn_q.delete();
    admit_q.delete();
    b_lines_needed.delete();
    b_beats_needed.delete();
    rd_lines_out.delete();
    wr_lines_out.delete();
    ref_mem = dram_mem;
    reads_open = 0;
    writes_open = 0;
    exp_slot = 0;
    w_beat = 0;
    lines_admitted = 0;
    lines_total = 0;
    beats_sent = 0;
    beats_total = 0;
    m_rd_bytes = 0;
    m_wr_bytes = 0;
    m_decerr = 0;
    m_worst_lat = 0;
    last_admit_due = 0;
    ar_taken = 0;
    aw_taken = 0;
    w_taken = 0;
    fw_commit_req = 1'b0;
    open_windows();
    drive_shadow();
    working = shadow;
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    cyc = 0;
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    rready = 1'b0;
    bready = 1'b0;
    m_req_ready = 1'b0;
    wr_admit = 1'b0;
    s_rtn_valid = 1'b0;
    cnt_lat_clr = 1'b0;
    gen_on = 0;
    r_stall = 0;
    far_addr = 0;
    wr_seq = 0;
    rd_req_count = 0;
    b_count = 0;
    read_pct = 50;
    max_open = 12;
    lat_max = $test$plusargs("slow_mem") ? 200 : 40;
    slverr_on = $test$plusargs("slverr");
    if (!$value$plusargs("reserve=%d", reserve)) reserve = 0;
    m_reserve_bursts = 0;
    cfg_map_cfg = '0;
    cfg_map_cfg[`SL_MAP_CFG_ROW_BITS] = ROW_BITS;
    cfg_map_cfg[`SL_MAP_CFG_RANK_EN] = RANK_EN;
    cfg_map_cfg[`SL_MAP_CFG_RESERVE] = 3'(reserve);
    cfg_map_sel = {
      `SL_MAP_SEL7_RESET,
      `SL_MAP_SEL6_RESET,
      `SL_MAP_SEL5_RESET,
      `SL_MAP_SEL4_RESET,
      `SL_MAP_SEL3_RESET,
      `SL_MAP_SEL2_RESET,
      `SL_MAP_SEL1_RESET,
      `SL_MAP_SEL0_RESET
    };
    flush();
    set_knobs(50, 80, 80, 80, 80);
    repeat (3) begin
      @(negedge clk);
      checks++;
      if (arready || awready || wready || rvalid || bvalid || m_req_valid)
        fail("ready or valid during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;

    shapes();
    $display("shapes done at %0d, checks %0d", cyc, checks);
    run_random(6000);
    wait_idle(60000);
    check_counters();

    firewall_edges();
    fixed_extent();
    check_counters();
    $display("firewall done at %0d, checks %0d", cyc, checks);

    // Commits under saturation
    set_knobs(100, 100, 100, 100, 100);
    far_addr = 1;
    gen_on   = 1;
    for (int c = 0; c < 12; c++) begin
      repeat ($urandom_range(300, 50)) @(negedge clk);
      random_windows();
      commit();
    end
    gen_on   = 0;
    far_addr = 0;
    wait_idle(60000);
    open_windows();
    commit();
    check_counters();
    $display("commits done at %0d, checks %0d", cyc, checks);

    stalled_r();
    check_counters();
    single_line_reads();
    check_counters();

    // Worst latency clear
    @(negedge clk);
    cnt_lat_clr = 1'b1;
    @(negedge clk);
    cnt_lat_clr = 1'b0;
    m_worst_lat = 0;
    repeat (4) @(negedge clk);
    check_counters();
    run_random(3000);
    wait_idle(60000);
    check_counters();
    clear_in_sample();
    $display("stall done at %0d, checks %0d", cyc, checks);

    reset_mid_traffic();
    run_random(4000);
    wait_idle(60000);
    check_counters();
    if (reserve != 0 && m_reserve_bursts == 0) fail("no burst into the spare reserve");
    finish_test();
  end

  initial watchdog(WATCHDOG);

endmodule
