// Functional coverage of an AXI port

`include "sl_defs.vh"

module sl_port_cov (
    input logic                       clk,
    input logic                       rst_n,
    input logic [  `SL_AXI_LEN_W-1:0] s_axi_awlen,
    input logic [ `SL_AXI_SIZE_W-1:0] s_axi_awsize,
    input logic [`SL_AXI_BURST_W-1:0] s_axi_awburst,
    input logic                       s_axi_awvalid,
    input logic                       s_axi_awready,
    input logic [ `SL_AXI_RESP_W-1:0] s_axi_bresp,
    input logic                       s_axi_bvalid,
    input logic                       s_axi_bready,
    input logic [  `SL_AXI_LEN_W-1:0] s_axi_arlen,
    input logic [ `SL_AXI_SIZE_W-1:0] s_axi_arsize,
    input logic [`SL_AXI_BURST_W-1:0] s_axi_arburst,
    input logic                       s_axi_arvalid,
    input logic                       s_axi_arready,
    input logic [ `SL_AXI_RESP_W-1:0] s_axi_rresp,
    input logic                       s_axi_rlast,
    input logic                       s_axi_rvalid,
    input logic                       s_axi_rready,
    input logic                       m_req_valid,
    input logic                       m_req_ready,
    input logic                       fw_commit_ack,
    input logic                       s_rtn_valid,
    input logic [ `SL_RTN_SLOT_W-1:0] s_rtn_slot,
    input logic [  `SL_RTN_DEPTH-1:0] filled,
    input logic [ `SL_RTN_SLOT_W-1:0] free_slot
);

  int port = -1;
  initial begin
    string path;
    path = $sformatf("%m");
    for (int i = 0; i + 6 < path.len(); i++) begin
      if (path.substr(i, i + 5) == "u_port" && path[i+6] inside {["0" : "5"]})
        port = path[i+6] - "0";
    end
  end

  typedef enum int {
    AR_INCR,
    AR_WRAP,
    AR_FIXED,
    AR_LEN_1,
    AR_LEN_2_TO_15,
    AR_LEN_16_OR_MORE,
    AR_NARROW,
    AR_DECERR,
    AW_INCR,
    AW_WRAP,
    AW_FIXED,
    AW_LEN_1,
    AW_LEN_2_TO_15,
    AW_LEN_16_OR_MORE,
    AW_NARROW,
    AW_DECERR,
    FW_COMMIT_BACKPRESSURED,
    LINE_AHEAD_OF_1,
    LINE_AHEAD_OF_2_TO_3,
    LINE_AHEAD_OF_4_OR_MORE
  } port_event_e;

  covergroup cg_port with function sample (port_event_e event_kind, int port_index);
    cp_event: coverpoint event_kind {
      bins ar_incr = {AR_INCR};
      bins ar_wrap = {AR_WRAP};
      bins ar_fixed = {AR_FIXED};
      bins ar_len_1 = {AR_LEN_1};
      bins ar_len_2_to_15 = {AR_LEN_2_TO_15};
      bins ar_len_16_or_more = {AR_LEN_16_OR_MORE};
      bins ar_narrow = {AR_NARROW};
      bins ar_decerr = {AR_DECERR};
      bins aw_incr = {AW_INCR};
      bins aw_wrap = {AW_WRAP};
      bins aw_fixed = {AW_FIXED};
      bins aw_len_1 = {AW_LEN_1};
      bins aw_len_2_to_15 = {AW_LEN_2_TO_15};
      bins aw_len_16_or_more = {AW_LEN_16_OR_MORE};
      bins aw_narrow = {AW_NARROW};
      bins aw_decerr = {AW_DECERR};
      bins fw_commit_backpressured = {FW_COMMIT_BACKPRESSURED};
      bins line_ahead_of_1 = {LINE_AHEAD_OF_1};
      bins line_ahead_of_2_to_3 = {LINE_AHEAD_OF_2_TO_3};
      bins line_ahead_of_4_or_more = {LINE_AHEAD_OF_4_OR_MORE};
    }
    cp_port: coverpoint port_index {bins port[] = {[0 : 5]};}
    x_event_port: cross cp_event, cp_port;
  endgroup

  cg_port port_cg = new;

  function automatic port_event_e burst_event(logic [`SL_AXI_BURST_W-1:0] burst, bit write);
    port_event_e kind;
    kind = burst == `SL_BURST_WRAP ? AR_WRAP : (burst == `SL_BURST_FIXED ? AR_FIXED : AR_INCR);
    return write ? port_event_e'(kind + AW_INCR) : kind;
  endfunction

  function automatic port_event_e length_event(logic [`SL_AXI_LEN_W-1:0] len, bit write);
    port_event_e kind;
    kind = len == 0 ? AR_LEN_1 : (len < 15 ? AR_LEN_2_TO_15 : AR_LEN_16_OR_MORE);
    return write ? port_event_e'(kind + AW_INCR) : kind;
  endfunction

  // Older lines of the return buffer still missing when a line arrives
  int older_missing;
  always_comb begin
    older_missing = 0;
    for (int k = 0; k < `SL_RTN_DEPTH; k++) begin
      logic [`SL_RTN_SLOT_W-1:0] slot;
      slot = free_slot + k[`SL_RTN_SLOT_W-1:0];
      if (slot == s_rtn_slot) break;
      if (!filled[slot]) older_missing++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_axi_arvalid && s_axi_arready) begin
        port_cg.sample(burst_event(s_axi_arburst, 0), port);
        port_cg.sample(length_event(s_axi_arlen, 0), port);
        if (s_axi_arsize < 5) port_cg.sample(AR_NARROW, port);
      end
      if (s_axi_awvalid && s_axi_awready) begin
        port_cg.sample(burst_event(s_axi_awburst, 1), port);
        port_cg.sample(length_event(s_axi_awlen, 1), port);
        if (s_axi_awsize < 5) port_cg.sample(AW_NARROW, port);
      end
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast && s_axi_rresp == `SL_RESP_DECERR) begin
        port_cg.sample(AR_DECERR, port);
      end
      if (s_axi_bvalid && s_axi_bready && s_axi_bresp == `SL_RESP_DECERR) begin
        port_cg.sample(AW_DECERR, port);
      end
      if (fw_commit_ack && m_req_valid && !m_req_ready)
        port_cg.sample(FW_COMMIT_BACKPRESSURED, port);
      if (s_rtn_valid && older_missing == 1) port_cg.sample(LINE_AHEAD_OF_1, port);
      if (s_rtn_valid && older_missing >= 2 && older_missing <= 3) begin
        port_cg.sample(LINE_AHEAD_OF_2_TO_3, port);
      end
      if (s_rtn_valid && older_missing >= 4) port_cg.sample(LINE_AHEAD_OF_4_OR_MORE, port);
    end
  end

endmodule

bind sl_port sl_port_cov u_port_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axi_awlen  (s_axi_awlen),
    .s_axi_awsize (s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_arlen  (s_axi_arlen),
    .s_axi_arsize (s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rlast  (s_axi_rlast),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .m_req_valid  (m_req_valid),
    .m_req_ready  (m_req_ready),
    .fw_commit_ack(fw_commit_ack),
    .s_rtn_valid  (s_rtn_valid),
    .s_rtn_slot   (s_rtn_slot),
    .filled       (u_rd.filled_reg),
    .free_slot    (u_rd.free_ptr_reg[`SL_RTN_SLOT_W-1:0])
);
