// Top-level testbench of the controller

`timescale 1ns / 1ps

`include "sl_defs.vh"

`define SL_TB_AXI_WIRES(n) \
  logic [7:0] s_axi``n``_awid; \
  logic [`SL_AXI_ADDR_W-1:0] s_axi``n``_awaddr; \
  logic [`SL_AXI_LEN_W-1:0] s_axi``n``_awlen; \
  logic [`SL_AXI_SIZE_W-1:0] s_axi``n``_awsize; \
  logic [`SL_AXI_BURST_W-1:0] s_axi``n``_awburst; \
  logic s_axi``n``_awlock; \
  logic [3:0] s_axi``n``_awcache; \
  logic [2:0] s_axi``n``_awprot; \
  logic [3:0] s_axi``n``_awqos; \
  logic s_axi``n``_awvalid; \
  logic s_axi``n``_awready; \
  logic [`SL_AXI_DATA_W-1:0] s_axi``n``_wdata; \
  logic [`SL_AXI_STRB_W-1:0] s_axi``n``_wstrb; \
  logic s_axi``n``_wlast; \
  logic s_axi``n``_wvalid; \
  logic s_axi``n``_wready; \
  logic [7:0] s_axi``n``_bid; \
  logic [`SL_AXI_RESP_W-1:0] s_axi``n``_bresp; \
  logic s_axi``n``_bvalid; \
  logic s_axi``n``_bready; \
  logic [7:0] s_axi``n``_arid; \
  logic [`SL_AXI_ADDR_W-1:0] s_axi``n``_araddr; \
  logic [`SL_AXI_LEN_W-1:0] s_axi``n``_arlen; \
  logic [`SL_AXI_SIZE_W-1:0] s_axi``n``_arsize; \
  logic [`SL_AXI_BURST_W-1:0] s_axi``n``_arburst; \
  logic s_axi``n``_arlock; \
  logic [3:0] s_axi``n``_arcache; \
  logic [2:0] s_axi``n``_arprot; \
  logic [3:0] s_axi``n``_arqos; \
  logic s_axi``n``_arvalid; \
  logic s_axi``n``_arready; \
  logic [7:0] s_axi``n``_rid; \
  logic [`SL_AXI_DATA_W-1:0] s_axi``n``_rdata; \
  logic [`SL_AXI_RESP_W-1:0] s_axi``n``_rresp; \
  logic s_axi``n``_rlast; \
  logic s_axi``n``_rvalid; \
  logic s_axi``n``_rready;

`define SL_TB_AXI_MASTER(n) \
  sl_tb_axi_master #( \
      .PORT(n) \
  ) u_axi``n ( \
      .clk(clk), \
      .rst_n(bfm_rst_n), \
      .awid(s_axi``n``_awid), \
      .awaddr(s_axi``n``_awaddr), \
      .awlen(s_axi``n``_awlen), \
      .awsize(s_axi``n``_awsize), \
      .awburst(s_axi``n``_awburst), \
      .awlock(s_axi``n``_awlock), \
      .awcache(s_axi``n``_awcache), \
      .awprot(s_axi``n``_awprot), \
      .awqos(s_axi``n``_awqos), \
      .awvalid(s_axi``n``_awvalid), \
      .awready(s_axi``n``_awready), \
      .wdata(s_axi``n``_wdata), \
      .wstrb(s_axi``n``_wstrb), \
      .wlast(s_axi``n``_wlast), \
      .wvalid(s_axi``n``_wvalid), \
      .wready(s_axi``n``_wready), \
      .bid(s_axi``n``_bid), \
      .bresp(s_axi``n``_bresp), \
      .bvalid(s_axi``n``_bvalid), \
      .bready(s_axi``n``_bready), \
      .arid(s_axi``n``_arid), \
      .araddr(s_axi``n``_araddr), \
      .arlen(s_axi``n``_arlen), \
      .arsize(s_axi``n``_arsize), \
      .arburst(s_axi``n``_arburst), \
      .arlock(s_axi``n``_arlock), \
      .arcache(s_axi``n``_arcache), \
      .arprot(s_axi``n``_arprot), \
      .arqos(s_axi``n``_arqos), \
      .arvalid(s_axi``n``_arvalid), \
      .arready(s_axi``n``_arready), \
      .rid(s_axi``n``_rid), \
      .rdata(s_axi``n``_rdata), \
      .rresp(s_axi``n``_rresp), \
      .rlast(s_axi``n``_rlast), \
      .rvalid(s_axi``n``_rvalid), \
      .rready(s_axi``n``_rready) \
  );

`define SL_TB_DFI_WIRES(n) \
  logic m_dfi``n``_cmd0_valid; \
  logic [`SL_DFI_CMD_W-1:0] m_dfi``n``_cmd0_cmd; \
  logic [`SL_DFI_CS_W-1:0] m_dfi``n``_cmd0_cs; \
  logic [`SL_BG_W-1:0] m_dfi``n``_cmd0_bg; \
  logic [`SL_BA_W-1:0] m_dfi``n``_cmd0_ba; \
  logic [`SL_DFI_ADDR_W-1:0] m_dfi``n``_cmd0_addr; \
  logic m_dfi``n``_cmd0_ab; \
  logic [`SL_DFI_PAYLOAD_W-1:0] m_dfi``n``_cmd0_payload; \
  logic m_dfi``n``_cmd1_valid; \
  logic [`SL_DFI_CMD_W-1:0] m_dfi``n``_cmd1_cmd; \
  logic [`SL_DFI_CS_W-1:0] m_dfi``n``_cmd1_cs; \
  logic [`SL_BG_W-1:0] m_dfi``n``_cmd1_bg; \
  logic [`SL_BA_W-1:0] m_dfi``n``_cmd1_ba; \
  logic [`SL_DFI_ADDR_W-1:0] m_dfi``n``_cmd1_addr; \
  logic m_dfi``n``_cmd1_ab; \
  logic [`SL_DFI_PAYLOAD_W-1:0] m_dfi``n``_cmd1_payload; \
  logic [`SL_DFI_DATA_W-1:0] m_dfi``n``_wrdata; \
  logic m_dfi``n``_wrdata_en; \
  logic [`SL_DFI_DATA_W-1:0] m_dfi``n``_rddata; \
  logic m_dfi``n``_rddata_valid;

`define SL_TB_DDR5(n) \
  sl_tb_ddr5_model #( \
      .SC(n) \
  ) u_ddr``n ( \
      .clk(clk), \
      .cmd0_valid(m_dfi``n``_cmd0_valid), \
      .cmd0_cmd(m_dfi``n``_cmd0_cmd), \
      .cmd0_cs(m_dfi``n``_cmd0_cs), \
      .cmd0_bg(m_dfi``n``_cmd0_bg), \
      .cmd0_ba(m_dfi``n``_cmd0_ba), \
      .cmd0_addr(m_dfi``n``_cmd0_addr), \
      .cmd0_ab(m_dfi``n``_cmd0_ab), \
      .cmd0_payload(m_dfi``n``_cmd0_payload), \
      .cmd1_valid(m_dfi``n``_cmd1_valid), \
      .cmd1_cmd(m_dfi``n``_cmd1_cmd), \
      .cmd1_cs(m_dfi``n``_cmd1_cs), \
      .cmd1_bg(m_dfi``n``_cmd1_bg), \
      .cmd1_ba(m_dfi``n``_cmd1_ba), \
      .cmd1_addr(m_dfi``n``_cmd1_addr), \
      .cmd1_ab(m_dfi``n``_cmd1_ab), \
      .cmd1_payload(m_dfi``n``_cmd1_payload), \
      .wrdata(m_dfi``n``_wrdata), \
      .wrdata_en(m_dfi``n``_wrdata_en), \
      .rddata(m_dfi``n``_rddata), \
      .rddata_valid(m_dfi``n``_rddata_valid) \
  );

module tb_top;

  import sl_tb_pkg::*;
  import sl_tb_ecc_pkg::*;

  // Clock, reset and side inputs
  logic   clk = 0;
  logic   rst_n = 0;
  logic   bfm_rst_n = 0;
  logic   phy_ready = 0;
  logic   frame_sync = 0;
  logic   irq;
  longint cycle = 0;

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  `SL_TB_AXI_WIRES(0)
  `SL_TB_AXI_WIRES(1)
  `SL_TB_AXI_WIRES(2)
  `SL_TB_AXI_WIRES(3)
  `SL_TB_AXI_WIRES(4)
  `SL_TB_AXI_WIRES(5)
  `SL_TB_DFI_WIRES(0)
  `SL_TB_DFI_WIRES(1)

  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [`SL_APB_ADDR_W-1:0] s_apb_paddr;
  logic [`SL_APB_DATA_W-1:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic [`SL_APB_DATA_W-1:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;

  // The controller takes its reset from a copy made at the falling edge. It samples the same
  // value at every rising edge, and the bound checkers, whose disable iff sees the current value
  // of rst_n, no longer race a reset released by the tests at a rising edge.
  logic dut_rst_n = 0;
  always @(negedge clk) dut_rst_n <= rst_n;

  sl_ddrc dut (
      .*,
      .rst_n(dut_rst_n)
  );

  `SL_TB_AXI_MASTER(0)
  `SL_TB_AXI_MASTER(1)
  `SL_TB_AXI_MASTER(2)
  `SL_TB_AXI_MASTER(3)
  `SL_TB_AXI_MASTER(4)
  `SL_TB_AXI_MASTER(5)
  `SL_TB_DDR5(0)
  `SL_TB_DDR5(1)

  sl_tb_apb_master u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(s_apb_psel),
      .penable(s_apb_penable),
      .pwrite(s_apb_pwrite),
      .paddr(s_apb_paddr),
      .pwdata(s_apb_pwdata),
      .pstrb(s_apb_pstrb),
      .pprot(s_apb_pprot),
      .prdata(s_apb_prdata),
      .pready(s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

  // Functional coverage at the ports
  sl_tb_dfi_cov #(
      .SC(0)
  ) u_dfi0_cov (
      .clk       (clk),
      .cmd0_valid(m_dfi0_cmd0_valid),
      .cmd0_cmd  (m_dfi0_cmd0_cmd),
      .cmd0_cs   (m_dfi0_cmd0_cs),
      .cmd0_ab   (m_dfi0_cmd0_ab),
      .cmd1_valid(m_dfi0_cmd1_valid),
      .cmd1_cmd  (m_dfi0_cmd1_cmd),
      .cmd1_cs   (m_dfi0_cmd1_cs)
  );

  sl_tb_dfi_cov #(
      .SC(1)
  ) u_dfi1_cov (
      .clk       (clk),
      .cmd0_valid(m_dfi1_cmd0_valid),
      .cmd0_cmd  (m_dfi1_cmd0_cmd),
      .cmd0_cs   (m_dfi1_cmd0_cs),
      .cmd0_ab   (m_dfi1_cmd0_ab),
      .cmd1_valid(m_dfi1_cmd1_valid),
      .cmd1_cmd  (m_dfi1_cmd1_cmd),
      .cmd1_cs   (m_dfi1_cmd1_cs)
  );

  sl_tb_axi_cov u_axi_cov (
      .clk(clk),
      .rst_n(dut_rst_n),
      .rvalid({
        s_axi5_rvalid, s_axi4_rvalid, s_axi3_rvalid, s_axi2_rvalid, s_axi1_rvalid, s_axi0_rvalid
      }),
      .rready({
        s_axi5_rready, s_axi4_rready, s_axi3_rready, s_axi2_rready, s_axi1_rready, s_axi0_rready
      })
  );

  // Testbench checks and totals. The counts live in a class because Verilator copies a module
  // function into every call site, and a class method is compiled once; with thousands of
  // checks the copies alone made the C++ too large to compile in reasonable time.
  class sl_tb_tally;
    static int errors = 0;
    static int checks = 0;
    static longint cycle = 0;

    static function void fail(string message);
      errors++;
      if (errors <= 40) $error("[tb] cycle %0d: %s", cycle, message);
    endfunction

    static function void check(bit condition, string message);
      checks++;
      if (!condition) fail(message);
    endfunction
  endclass

  always @(cycle) sl_tb_tally::cycle = cycle;

  longint watchdog_limit = 400000;
  string  test_name;

  function automatic void fail(string message);
    sl_tb_tally::fail(message);
  endfunction

  function automatic void check(bit condition, string message);
    sl_tb_tally::check(condition, message);
  endfunction

  // Checks of a test's own case, counted apart from those of the models, so that a test can
  // fail when it did not build the case it was written for
  int case_checks = 0;

  function automatic void case_check(bit condition, string message);
    case_checks++;
    check(condition, message);
  endfunction

  function automatic void case_report(int needed, string what = "");
    $display("[tb] case checks=%0d", case_checks);
    check(case_checks >= needed, $sformatf(
          "%0d case checks, %0d expected%s", case_checks, needed, what));
  endfunction

  // Ready and valid outputs stay low from the edge after the first one that samples rst_n low
  // until the logic has left reset, at the first edge that samples it high. At the first low
  // edge they are still those of the cycle before, so that edge is not checked.
  bit rst_n_sampled = 1;
  bit reset_seen = 0;
  int edges_high = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen = 1;
      edges_high = 0;
    end else if (reset_seen && edges_high < 3) edges_high++;
    if (!rst_n && !rst_n_sampled || rst_n && reset_seen && edges_high <= 1) begin
      check(
          1'b0 === (s_axi0_awready || s_axi0_wready || s_axi0_arready || s_axi0_bvalid ||
              s_axi0_rvalid || s_axi1_awready || s_axi1_wready || s_axi1_arready ||
              s_axi1_bvalid || s_axi1_rvalid || s_axi2_awready || s_axi2_wready ||
              s_axi2_arready || s_axi2_bvalid || s_axi2_rvalid || s_axi3_awready ||
              s_axi3_wready || s_axi3_arready || s_axi3_bvalid || s_axi3_rvalid ||
              s_axi4_awready || s_axi4_wready || s_axi4_arready || s_axi4_bvalid ||
              s_axi4_rvalid || s_axi5_awready || s_axi5_wready || s_axi5_arready ||
              s_axi5_bvalid || s_axi5_rvalid || s_apb_pready || irq),
          "AXI or APB ready/valid or irq high during reset");
      check(
          1'b0 === (m_dfi0_cmd0_valid || m_dfi0_cmd1_valid || m_dfi0_wrdata_en ||
              m_dfi1_cmd0_valid || m_dfi1_cmd1_valid || m_dfi1_wrdata_en),
          "DFI valid high during reset");
    end
    rst_n_sampled = rst_n;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle >= watchdog_limit) begin
      fail($sformatf("watchdog: test %s still running after %0d cycles", test_name, cycle));
      report_axi_state();
      finish_test();
    end
  end

  function automatic void report_axi_state();
    string state[6] = '{
        u_axi0.queue_state(),
        u_axi1.queue_state(),
        u_axi2.queue_state(),
        u_axi3.queue_state(),
        u_axi4.queue_state(),
        u_axi5.queue_state()
    };
    foreach (state[port]) $display("[tb] port %0d: %s", port, state[port]);
  endfunction

  function automatic void finish_test();
    int total_errors;
    int total_checks;
    $display("[tb] ddr0: %0d ACT %0d RD %0d WR %0d PRE %0d REF %0d RFM, hammer max %0d (%s) of %0d",
             u_ddr0.command_count[`SL_CMD_ACT], u_ddr0.command_count[`SL_CMD_RD],
             u_ddr0.command_count[`SL_CMD_WR], u_ddr0.command_count[`SL_CMD_PRE],
             u_ddr0.command_count[`SL_CMD_REF], u_ddr0.command_count[`SL_CMD_RFM],
             u_ddr0.hammer_max, u_ddr0.hammer_max_where, u_ddr0.hammer_threshold);
    $display("[tb] ddr1: %0d ACT %0d RD %0d WR %0d PRE %0d REF %0d RFM, hammer max %0d (%s) of %0d",
             u_ddr1.command_count[`SL_CMD_ACT], u_ddr1.command_count[`SL_CMD_RD],
             u_ddr1.command_count[`SL_CMD_WR], u_ddr1.command_count[`SL_CMD_PRE],
             u_ddr1.command_count[`SL_CMD_REF], u_ddr1.command_count[`SL_CMD_RFM],
             u_ddr1.hammer_max, u_ddr1.hammer_max_where, u_ddr1.hammer_threshold);
    if (u_apb.timed_out) fail("APB transfer never completed");
    u_ddr0.end_checks();
    u_ddr1.end_checks();
    total_errors = sl_tb_tally::errors + model.errors + u_ddr0.errors + u_ddr1.errors;
    total_checks = sl_tb_tally::checks + model.checks + u_ddr0.checks + u_ddr1.checks;
    $display("[tb] checks: tb %0d model %0d ddr0 %0d ddr1 %0d", sl_tb_tally::checks, model.checks,
             u_ddr0.checks, u_ddr1.checks);
    if (total_errors == 0 && total_checks > 0) $display("TEST PASSED checks=%0d", total_checks);
    else begin
      $display("TEST FAILED errors=%0d checks=%0d", total_errors, total_checks);
      $error("test %s failed", test_name);
    end
    $finish;
  endfunction

  `include "sl_tb_common.svh"
  `include "sl_tb_tests.svh"
  `include "sl_tb_tests_load.svh"
  `include "sl_tb_tests_refresh.svh"
  `include "sl_tb_tests_row_hammer.svh"
  `include "sl_tb_tests_reliability.svh"
  `include "sl_tb_tests_soak.svh"
  `include "sl_tb_tests_cover.svh"
  `include "sl_tb_tests_repair.svh"
  `include "sl_tb_tests_repair_rules.svh"
  `include "sl_tb_tests_repair_corners.svh"
  `include "sl_tb_tests_latency.svh"
  `include "sl_tb_tests_cover_bins.svh"
  `include "sl_tb_tests_legal.svh"
  `include "sl_tb_tests_urgent_order.svh"
  `include "sl_tb_tests_rank_share.svh"
  `include "sl_tb_tests_starve.svh"
  `include "sl_tb_tests_wr_stream.svh"
  `include "sl_tb_tests_pair_order.svh"
  `include "sl_tb_tests_wr_shapes.svh"

  initial begin
    model = new();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "boot";
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
    $display("[tb] test %s", test_name);
    if (test_name.substr(0, 5) == "cover_") begin
      bit found;
      run_cover_test(test_name, found);
      if (!found) fail($sformatf("unknown test %s", test_name));
    end else run_test(test_name);
    finish_test();
  end

endmodule
