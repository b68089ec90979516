// Bound checks of the AXI port: handshakes, request rules and return slots

`include "sl_defs.vh"

module sl_port_chk #(
    parameter ID_W = `SL_AXI_ID_W
) (
    input wire                       clk,
    input wire                       rst_n,
    // AXI
    input wire [           ID_W-1:0] s_axi_awid,
    input wire [ `SL_AXI_ADDR_W-1:0] s_axi_awaddr,
    input wire [  `SL_AXI_LEN_W-1:0] s_axi_awlen,
    input wire [ `SL_AXI_SIZE_W-1:0] s_axi_awsize,
    input wire [`SL_AXI_BURST_W-1:0] s_axi_awburst,
    input wire                       s_axi_awvalid,
    input wire                       s_axi_awready,
    input wire [ `SL_AXI_DATA_W-1:0] s_axi_wdata,
    input wire [ `SL_AXI_STRB_W-1:0] s_axi_wstrb,
    input wire                       s_axi_wlast,
    input wire                       s_axi_wvalid,
    input wire                       s_axi_wready,
    input wire [           ID_W-1:0] s_axi_bid,
    input wire [ `SL_AXI_RESP_W-1:0] s_axi_bresp,
    input wire                       s_axi_bvalid,
    input wire                       s_axi_bready,
    input wire [           ID_W-1:0] s_axi_arid,
    input wire [ `SL_AXI_ADDR_W-1:0] s_axi_araddr,
    input wire [  `SL_AXI_LEN_W-1:0] s_axi_arlen,
    input wire [ `SL_AXI_SIZE_W-1:0] s_axi_arsize,
    input wire [`SL_AXI_BURST_W-1:0] s_axi_arburst,
    input wire                       s_axi_arvalid,
    input wire                       s_axi_arready,
    input wire [           ID_W-1:0] s_axi_rid,
    input wire [ `SL_AXI_DATA_W-1:0] s_axi_rdata,
    input wire [ `SL_AXI_RESP_W-1:0] s_axi_rresp,
    input wire                       s_axi_rlast,
    input wire                       s_axi_rvalid,
    input wire                       s_axi_rready,
    // Line requests and returns
    input wire                       m_req_valid,
    input wire                       m_req_ready,
    input wire                       m_req_write,
    input wire [`SL_LINE_ADDR_W-1:0] m_req_addr,
    input wire [ `SL_RTN_SLOT_W-1:0] m_req_slot,
    input wire [     `SL_MASK_W-1:0] m_req_mask,
    input wire [     `SL_LINE_W-1:0] m_req_data,
    input wire                       s_rtn_valid,
    input wire [ `SL_RTN_SLOT_W-1:0] s_rtn_slot,
    input wire [ `SL_APB_DATA_W-1:0] cfg_map_cfg,
    input wire                       fw_commit_ack,
    // Firewall check requests of the two stages of each side
    input wire                       rd_check_clash,
    input wire                       wr_check_clash,
    // Return buffer reads, from inside the read side
    input wire                       rbuf_read,
    input wire [ `SL_RTN_SLOT_W-1:0] rbuf_read_slot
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

  // The manager side keeps the same rules
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid &&
      $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
  ));
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid &&
      $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid &&
      $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));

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

  // Return slots: allocated by a read request, written once, read only once written
  bit [`SL_RTN_DEPTH-1:0] awaiting;
  bit [`SL_RTN_DEPTH-1:0] landed;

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
      for (int s = 0; s < `SL_RTN_DEPTH; s++) begin
        if (m_req_valid && m_req_ready && !m_req_write && m_req_slot == s) begin
          awaiting[s] <= 1'b1;
          landed[s]   <= 1'b0;
        end else if (s_rtn_valid && s_rtn_slot == s) begin
          awaiting[s] <= 1'b0;
          landed[s]   <= 1'b1;
        end
      end
    end
  end

endmodule
