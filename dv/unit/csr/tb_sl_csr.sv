// Unit testbench of sl_csr: register table from the register map, APB tasks

`timescale 1ns / 1ps
`include "sl_defs.vh"

module tb_sl_csr;

  localparam WATCHDOG_CYCLES = 400000;
  localparam MAX_REGS = 512;
  localparam PORTS = `SL_NUM_PORTS;

  localparam K_RW = 0;
  localparam K_LOCK_ENABLE = 1;
  localparam K_LOCK_INIT = 2;
  localparam K_RO = 3;
  localparam K_LOCK_REPAIR = 4;
  localparam PPR_WORDS = 2 * `SL_PPR_STEPS;
  localparam REP_TAB_WORDS = 48;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  `include "sl_unit_report.svh"

  // APB
  reg                                 psel = 1'b0;
  reg                                 penable = 1'b0;
  reg                                 pwrite = 1'b0;
  reg  [          `SL_APB_ADDR_W-1:0] paddr = '0;
  reg  [          `SL_APB_DATA_W-1:0] pwdata = '0;
  reg  [                         3:0] pstrb = '0;
  reg  [                         2:0] pprot = '0;
  wire [          `SL_APB_DATA_W-1:0] prdata;
  wire                                pready;
  wire                                pslverr;

  // Unit side
  wire                                ctrl_enable;
  wire                                ctrl_sr_req;
  wire                                init_start;
  wire [        7*`SL_APB_DATA_W-1:0] cfg_tim;
  wire [          `SL_APB_DATA_W-1:0] cfg_map_cfg;
  wire [        8*`SL_APB_DATA_W-1:0] cfg_map_sel;
  wire [        5*`SL_APB_DATA_W-1:0] cfg_hash;
  wire [ PORTS*`SL_FW_WINDOWS*32-1:0] cfg_fw_base;
  wire [ PORTS*`SL_FW_WINDOWS*32-1:0] cfg_fw_limit;
  wire [                   PORTS-1:0] fw_commit_req;
  reg  [                   PORTS-1:0] fw_commit_ack = '0;
  wire [          `SL_APB_DATA_W-1:0] cfg_qos_cfg;
  wire [          `SL_APB_DATA_W-1:0] cfg_qos_class;
  wire [        8*`SL_APB_DATA_W-1:0] cfg_qos_slot;
  wire [    PORTS*`SL_APB_DATA_W-1:0] cfg_qos_port;
  wire [    PORTS*`SL_APB_DATA_W-1:0] cfg_qos_bucket;
  wire                                qos_commit_req;
  reg                                 qos_commit_ack = 1'b0;
  wire [        3*`SL_APB_DATA_W-1:0] cfg_sched;
  wire [          `SL_APB_DATA_W-1:0] cfg_ref_cfg;
  wire [          `SL_APB_DATA_W-1:0] cfg_ref_window;
  wire [        2*`SL_APB_DATA_W-1:0] cfg_rh;
  wire [          `SL_APB_DATA_W-1:0] cfg_ras;
  wire [          `SL_APB_DATA_W-1:0] cfg_scrub_interval;
  wire [          `SL_APB_DATA_W-1:0] cfg_init_cfg;
  reg  [          `SL_INIT_IDX_W-1:0] init_step_idx = '0;
  wire [          `SL_APB_DATA_W-1:0] init_step_word0;
  wire [          `SL_APB_DATA_W-1:0] init_step_word1;
  reg                                 phy_ready = 1'b0;
  reg                                 init_busy = 1'b0;
  reg                                 init_done = 1'b0;
  reg  [              `SL_NUM_SC-1:0] sr_active = '0;
  reg  [              `SL_NUM_SC-1:0] sched_idle = '0;
  reg                                 ev_ce = 1'b0;
  reg                                 ev_ue = 1'b0;
  reg                                 ev_misaddr = 1'b0;
  reg                                 ev_log_ovf = 1'b0;
  reg  [              `SL_NUM_SC-1:0] ev_rd_unexp = '0;
  reg                                 ev_scrub_pass = 1'b0;
  reg                                 ev_swb_drop = 1'b0;
  reg  [                   PORTS-1:0] ev_decerr = '0;
  wire                                irq;
  reg  [        `SL_ERRLOG_CNT_W-1:0] log_count = '0;
  reg                                 log_ovf = 1'b0;
  reg  [          `SL_APB_DATA_W-1:0] log_info = '0;
  reg  [          `SL_APB_DATA_W-1:0] log_addr = '0;
  reg  [          `SL_APB_DATA_W-1:0] log_synd = '0;
  wire                                log_pop;
  wire                                log_ovf_clr;
  reg  [         PORTS*`SL_CNT_W-1:0] port_rd_bytes = '0;
  reg  [         PORTS*`SL_CNT_W-1:0] port_wr_bytes = '0;
  reg  [         PORTS*`SL_LAT_W-1:0] port_worst_lat = '0;
  reg  [         PORTS*`SL_CNT_W-1:0] port_decerr = '0;
  wire [                   PORTS-1:0] port_lat_clr;
  wire [              `SL_BANK_W-1:0] bank_cnt_idx;
  reg  [    `SL_NUM_SC*`SL_CNT_W-1:0] bank_act_cnt = '0;
  reg  [    `SL_NUM_SC*`SL_CNT_W-1:0] bank_mit_cnt = '0;
  wire [          `SL_APB_DATA_W-1:0] cfg_rep_cfg;
  wire [          `SL_APB_DATA_W-1:0] cfg_rep_thresh;
  wire [          `SL_APB_DATA_W-1:0] cfg_rep_pace;
  wire [          `SL_APB_DATA_W-1:0] cfg_ppr_cfg;
  wire [PPR_WORDS*`SL_APB_DATA_W-1:0] cfg_ppr_step;
  wire                                rep_req_valid;
  wire                                rep_spare_wr;
  wire                                rep_ppr_res_wr;
  wire [          `SL_APB_DATA_W-1:0] rep_wr_data;
  wire [                         3:0] rep_wr_strb;
  reg  [          `SL_APB_DATA_W-1:0] rep_status = '0;
  reg  [          `SL_APB_DATA_W-1:0] rep_current = '0;
  reg  [          `SL_APB_DATA_W-1:0] rep_result = '0;
  reg  [          `SL_APB_DATA_W-1:0] rep_cand_row = '0;
  reg  [          `SL_APB_DATA_W-1:0] rep_cand_bank = '0;
  reg  [          `SL_APB_DATA_W-1:0] rep_dev_fail = '0;
  reg  [          `SL_APB_DATA_W-1:0] rep_spare = '0;
  reg  [          `SL_APB_DATA_W-1:0] rep_ppr_res = '0;
  reg  [          `SL_APB_DATA_W-1:0] rep_ppr_len = '0;
  reg  [          `SL_APB_DATA_W-1:0] rep_drops = '0;
  wire [       `SL_REP_TAB_IDX_W-1:0] rep_tab_idx;
  reg  [          `SL_APB_DATA_W-1:0] rep_tab_data = '0;
  reg                                 ev_rep_row = 1'b0;
  reg                                 ev_rep_bank = 1'b0;
  reg                                 ev_rep_dev = 1'b0;
  reg                                 ev_rep_done = 1'b0;
  reg                                 ev_rep_refused = 1'b0;
  reg                                 ev_rep_drop = 1'b0;
  reg                                 ev_poison = 1'b0;

  sl_csr dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (psel),
      .s_apb_penable     (penable),
      .s_apb_pwrite      (pwrite),
      .s_apb_paddr       (paddr),
      .s_apb_pwdata      (pwdata),
      .s_apb_pstrb       (pstrb),
      .s_apb_pprot       (pprot),
      .s_apb_prdata      (prdata),
      .s_apb_pready      (pready),
      .s_apb_pslverr     (pslverr),
      .ctrl_enable       (ctrl_enable),
      .ctrl_sr_req       (ctrl_sr_req),
      .init_start        (init_start),
      .cfg_tim           (cfg_tim),
      .cfg_map_cfg       (cfg_map_cfg),
      .cfg_map_sel       (cfg_map_sel),
      .cfg_hash          (cfg_hash),
      .cfg_fw_base       (cfg_fw_base),
      .cfg_fw_limit      (cfg_fw_limit),
      .fw_commit_req     (fw_commit_req),
      .fw_commit_ack     (fw_commit_ack),
      .cfg_qos_cfg       (cfg_qos_cfg),
      .cfg_qos_class     (cfg_qos_class),
      .cfg_qos_slot      (cfg_qos_slot),
      .cfg_qos_port      (cfg_qos_port),
      .cfg_qos_bucket    (cfg_qos_bucket),
      .qos_commit_req    (qos_commit_req),
      .qos_commit_ack    (qos_commit_ack),
      .cfg_sched         (cfg_sched),
      .cfg_ref_cfg       (cfg_ref_cfg),
      .cfg_ref_window    (cfg_ref_window),
      .cfg_rh            (cfg_rh),
      .cfg_ras           (cfg_ras),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_init_cfg      (cfg_init_cfg),
      .init_step_idx     (init_step_idx),
      .init_step_word0   (init_step_word0),
      .init_step_word1   (init_step_word1),
      .cfg_rep_cfg       (cfg_rep_cfg),
      .cfg_rep_thresh    (cfg_rep_thresh),
      .cfg_rep_pace      (cfg_rep_pace),
      .cfg_ppr_cfg       (cfg_ppr_cfg),
      .cfg_ppr_step      (cfg_ppr_step),
      .rep_req_valid     (rep_req_valid),
      .rep_spare_wr      (rep_spare_wr),
      .rep_ppr_res_wr    (rep_ppr_res_wr),
      .rep_wr_data       (rep_wr_data),
      .rep_wr_strb       (rep_wr_strb),
      .rep_status        (rep_status),
      .rep_current       (rep_current),
      .rep_result        (rep_result),
      .rep_cand_row      (rep_cand_row),
      .rep_cand_bank     (rep_cand_bank),
      .rep_dev_fail      (rep_dev_fail),
      .rep_spare         (rep_spare),
      .rep_ppr_res       (rep_ppr_res),
      .rep_ppr_len       (rep_ppr_len),
      .rep_drops         (rep_drops),
      .rep_tab_idx       (rep_tab_idx),
      .rep_tab_data      (rep_tab_data),
      .phy_ready         (phy_ready),
      .init_busy         (init_busy),
      .init_done         (init_done),
      .sr_active         (sr_active),
      .sched_idle        (sched_idle),
      .ev_ce             (ev_ce),
      .ev_ue             (ev_ue),
      .ev_misaddr        (ev_misaddr),
      .ev_log_ovf        (ev_log_ovf),
      .ev_rd_unexp       (ev_rd_unexp),
      .ev_scrub_pass     (ev_scrub_pass),
      .ev_swb_drop       (ev_swb_drop),
      .ev_decerr         (ev_decerr),
      .ev_rep_row        (ev_rep_row),
      .ev_rep_bank       (ev_rep_bank),
      .ev_rep_dev        (ev_rep_dev),
      .ev_rep_done       (ev_rep_done),
      .ev_rep_refused    (ev_rep_refused),
      .ev_rep_drop       (ev_rep_drop),
      .ev_poison         (ev_poison),
      .irq               (irq),
      .log_count         (log_count),
      .log_ovf           (log_ovf),
      .log_info          (log_info),
      .log_addr          (log_addr),
      .log_synd          (log_synd),
      .log_pop           (log_pop),
      .log_ovf_clr       (log_ovf_clr),
      .port_rd_bytes     (port_rd_bytes),
      .port_wr_bytes     (port_wr_bytes),
      .port_worst_lat    (port_worst_lat),
      .port_decerr       (port_decerr),
      .port_lat_clr      (port_lat_clr),
      .bank_cnt_idx      (bank_cnt_idx),
      .bank_act_cnt      (bank_act_cnt),
      .bank_mit_cnt      (bank_mit_cnt)
  );

  // Bank counter model: registered read by index, a value that names its source
  function automatic [31:0] bank_value(input bit mit, input bit sc, input [5:0] bank);
    return {4'hB, 3'd0, mit, 7'd0, sc, 10'd0, bank};
  endfunction

  always @(posedge clk) begin
    bank_act_cnt <= {bank_value(1'b0, 1'b1, bank_cnt_idx), bank_value(1'b0, 1'b0, bank_cnt_idx)};
    bank_mit_cnt <= {bank_value(1'b1, 1'b1, bank_cnt_idx), bank_value(1'b1, 1'b0, bank_cnt_idx)};
  end

  // Repair table model: bank counts and row table words by index, registered
  function automatic [31:0] rep_tab_value(input [5:0] index);
    return {8'hC3, 10'd0, 2'b01, 6'd0, index};
  endfunction

  always @(posedge clk) rep_tab_data <= rep_tab_value(rep_tab_idx);

  // Pulse counters
  integer init_start_pulses = 0;
  integer log_pop_pulses = 0;
  integer ovf_clr_pulses = 0;
  integer lat_clr_pulses[PORTS];
  integer rep_req_pulses = 0;
  integer rep_spare_pulses = 0;
  integer rep_ppr_res_pulses = 0;
  reg [31:0] rep_pulse_data = '0;
  reg [3:0] rep_pulse_strb = '0;

  initial for (int p = 0; p < PORTS; p++) lat_clr_pulses[p] = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (init_start) init_start_pulses++;
      if (log_pop) log_pop_pulses++;
      if (log_ovf_clr) ovf_clr_pulses++;
      for (int p = 0; p < PORTS; p++) if (port_lat_clr[p]) lat_clr_pulses[p]++;
      if (rep_req_valid) rep_req_pulses++;
      if (rep_spare_wr) rep_spare_pulses++;
      if (rep_ppr_res_wr) rep_ppr_res_pulses++;
      if (rep_req_valid || rep_spare_wr || rep_ppr_res_wr) begin
        rep_pulse_data = rep_wr_data;
        rep_pulse_strb = rep_wr_strb;
      end
    end
  end

  // APB transfer, starting and ending at a falling edge
  task automatic apb(input bit write, input [15:0] addr, input [31:0] data, input [3:0] strb,
                     output [31:0] rdata, output bit err);
    integer waits;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : $urandom;
    pstrb   = write ? strb : 4'd0;
    pprot   = $urandom;
    #0.1;
    check(!pready, "pready in the setup cycle");
    @(negedge clk);
    penable = 1'b1;
    #0.1;
    waits = 0;
    while (!pready && waits < 4) begin
      @(negedge clk);
      #0.1;
      waits++;
    end
    check(waits == (write ? 0 : 1), $sformatf(
          "%s of %04h took %0d wait states", write ? "write" : "read", addr, waits));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input [15:0] addr, input [31:0] data, input [3:0] strb,
                           input bit expect_err);
    reg [31:0] unused;
    bit err;
    apb(1'b1, addr, data, strb, unused, err);
    check(err == expect_err, $sformatf(
          "write %04h: pslverr %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic read_check(input [15:0] addr, input [31:0] expected, input bit expect_err);
    reg [31:0] value;
    bit err;
    apb(1'b0, addr, 32'd0, 4'd0, value, err);
    check(err == expect_err, $sformatf("read %04h: pslverr %0d, expected %0d", addr, err, expect_err
          ));
    check(value == expected, $sformatf("read %04h: %08h, expected %08h", addr, value, expected));
  endtask

  task automatic read_value(input [15:0] addr, output [31:0] value);
    bit err;
    apb(1'b0, addr, 32'd0, 4'd0, value, err);
    check(!err, $sformatf("read %04h: unexpected pslverr", addr));
  endtask

  // Register table from the register map
  integer        num_regs = 0;
  reg     [15:0] tab_addr     [MAX_REGS];
  reg     [31:0] tab_reset    [MAX_REGS];
  reg     [31:0] tab_mask     [MAX_REGS];
  integer        tab_kind     [MAX_REGS];
  reg     [31:0] model        [MAX_REGS];

  task automatic add_reg(input [15:0] addr, input [31:0] reset_value, input [31:0] mask,
                         input integer kind);
    tab_addr[num_regs]  = addr;
    tab_reset[num_regs] = reset_value;
    tab_mask[num_regs]  = mask;
    tab_kind[num_regs]  = kind;
    model[num_regs]     = reset_value;
    num_regs++;
  endtask

  function automatic integer find_reg(input [15:0] addr);
    for (int i = 0; i < num_regs; i++) if (tab_addr[i] == addr) return i;
    return -1;
  endfunction

  task automatic build_table();
    reg [31:0] m;
    m = 0;
    m[`SL_TIM0_RCD] = '1;
    m[`SL_TIM0_RP] = '1;
    m[`SL_TIM0_RAS] = '1;
    m[`SL_TIM0_RC] = '1;
    add_reg(`SL_CSR_TIM0, `SL_TIM0_RESET, m, K_LOCK_ENABLE);
    m = 0;
    m[`SL_TIM1_RRD_S] = '1;
    m[`SL_TIM1_RRD_L] = '1;
    m[`SL_TIM1_CCD_S] = '1;
    m[`SL_TIM1_CCD_L] = '1;
    add_reg(`SL_CSR_TIM1, `SL_TIM1_RESET, m, K_LOCK_ENABLE);
    m = 0;
    m[`SL_TIM2_CCD_L_WR] = '1;
    m[`SL_TIM2_WTR_S] = '1;
    m[`SL_TIM2_WTR_L] = '1;
    m[`SL_TIM2_RTP] = '1;
    add_reg(`SL_CSR_TIM2, `SL_TIM2_RESET, m, K_LOCK_ENABLE);
    m = 0;
    m[`SL_TIM3_WR] = '1;
    m[`SL_TIM3_FAW] = '1;
    m[`SL_TIM3_RTW] = '1;
    m[`SL_TIM3_RTR] = '1;
    add_reg(`SL_CSR_TIM3, `SL_TIM3_RESET, m, K_LOCK_ENABLE);
    m = 0;
    m[`SL_TIM4_WL] = '1;
    m[`SL_TIM4_RFCSB] = '1;
    m[`SL_TIM4_RFMSB] = '1;
    add_reg(`SL_CSR_TIM4, `SL_TIM4_RESET, m, K_LOCK_ENABLE);
    m = 0;
    m[`SL_TIM5_RFC1] = '1;
    m[`SL_TIM5_XS] = '1;
    add_reg(`SL_CSR_TIM5, `SL_TIM5_RESET, m, K_LOCK_ENABLE);
    m = 0;
    m[`SL_TIM6_REFI] = '1;
    add_reg(`SL_CSR_TIM6, `SL_TIM6_RESET, m, K_LOCK_ENABLE);

    m = 0;
    m[`SL_MAP_CFG_ROW_BITS] = '1;
    m[`SL_MAP_CFG_RANK_EN] = 1'b1;
    m[`SL_MAP_CFG_RESERVE] = '1;
    add_reg(`SL_CSR_MAP_CFG, `SL_MAP_CFG_RESET, m, K_LOCK_ENABLE);
    m = 0;
    for (int s = 0; s < 4; s++) m[8*s+:`SL_MAP_SEL_W] = '1;
    add_reg(`SL_CSR_MAP_SEL0, `SL_MAP_SEL0_RESET, m, K_LOCK_ENABLE);
    add_reg(`SL_CSR_MAP_SEL1, `SL_MAP_SEL1_RESET, m, K_LOCK_ENABLE);
    add_reg(`SL_CSR_MAP_SEL2, `SL_MAP_SEL2_RESET, m, K_LOCK_ENABLE);
    add_reg(`SL_CSR_MAP_SEL3, `SL_MAP_SEL3_RESET, m, K_LOCK_ENABLE);
    add_reg(`SL_CSR_MAP_SEL4, `SL_MAP_SEL4_RESET, m, K_LOCK_ENABLE);
    add_reg(`SL_CSR_MAP_SEL5, `SL_MAP_SEL5_RESET, m, K_LOCK_ENABLE);
    add_reg(`SL_CSR_MAP_SEL6, `SL_MAP_SEL6_RESET, m, K_LOCK_ENABLE);
    add_reg(`SL_CSR_MAP_SEL7, `SL_MAP_SEL7_RESET, m, K_LOCK_ENABLE);
    m = 0;
    m[`SL_HASH_W-1:0] = '1;
    add_reg(`SL_CSR_HASH_BG0, 0, m, K_LOCK_ENABLE);
    add_reg(`SL_CSR_HASH_BG1, 0, m, K_LOCK_ENABLE);
    add_reg(`SL_CSR_HASH_BG2, 0, m, K_LOCK_ENABLE);
    add_reg(`SL_CSR_HASH_BA0, 0, m, K_LOCK_ENABLE);
    add_reg(`SL_CSR_HASH_BA1, 0, m, K_LOCK_ENABLE);

    for (int p = 0; p < PORTS; p++) begin
      for (int w = 0; w < `SL_FW_WINDOWS; w++) begin
        reg [15:0] base;
        base = `SL_CSR_FW_BASE + p * `SL_FW_PORT_STRIDE + w * `SL_FW_WIN_STRIDE;
        m = 0;
        m[`SL_FW_BASE_PAGE] = '1;
        m[`SL_FW_BASE_WE] = 1'b1;
        m[`SL_FW_BASE_RE] = 1'b1;
        add_reg(base, w == 0 ? `SL_FW_BASE0_RESET : 0, m, K_RW);
        m = 0;
        m[`SL_FW_LIMIT_PAGE] = '1;
        add_reg(base + 4, w == 0 ? `SL_FW_LIMIT0_RESET : 0, m, K_RW);
      end
    end

    m = 0;
    m[`SL_QOS_CFG_FRAME_LEN] = '1;
    m[`SL_QOS_CFG_BE_RD_CAP] = '1;
    m[`SL_QOS_CFG_SCRUB_WEIGHT] = '1;
    m[`SL_QOS_CFG_COPY_WEIGHT] = '1;
    add_reg(`SL_CSR_QOS_CFG, `SL_QOS_CFG_RESET, m, K_RW);
    add_reg(`SL_CSR_QOS_CLASS, `SL_QOS_CLASS_RESET, (1 << PORTS) - 1, K_RW);
    for (int s = 0; s < `SL_SLOTS / 8; s++)
      add_reg(`SL_CSR_QOS_SLOT0 + 4 * s, `SL_QOS_SLOT_RESET, 32'hFFFF_FFFF, K_RW);
    m = 0;
    m[`SL_QOS_PORT_WEIGHT] = '1;
    m[`SL_QOS_PORT_RQ_LIMIT] = '1;
    m[`SL_QOS_PORT_WQ_LIMIT] = '1;
    m[`SL_QOS_PORT_RQ_GUAR] = '1;
    m[`SL_QOS_PORT_WQ_GUAR] = '1;
    for (int p = 0; p < PORTS; p++) add_reg(`SL_CSR_QOS_PORT0 + 4 * p, `SL_QOS_PORT_RESET, m, K_RW);
    m = 0;
    m[`SL_QOS_BUCKET_RATE] = '1;
    m[`SL_QOS_BUCKET_BURST] = '1;
    for (int p = 0; p < PORTS; p++)
      add_reg(`SL_CSR_QOS_BUCKET0 + 4 * p, `SL_QOS_BUCKET_RESET, m, K_RW);

    m = 0;
    m[`SL_SCHED_WR_HIGH] = '1;
    m[`SL_SCHED_WR_LOW] = '1;
    m[`SL_SCHED_WR_MIN_BURST] = '1;
    add_reg(`SL_CSR_SCHED_CFG0, `SL_SCHED_CFG0_RESET, m, K_RW);
    m = 0;
    m[`SL_SCHED_STREAM_CAP] = '1;
    m[`SL_SCHED_BE_CAP] = '1;
    add_reg(`SL_CSR_SCHED_CFG1, `SL_SCHED_CFG1_RESET, m, K_RW);
    m = 0;
    m[`SL_SCHED_WR_CAP] = '1;
    add_reg(`SL_CSR_SCHED_CFG2, `SL_SCHED_CFG2_RESET, m, K_RW);

    m = 0;
    m[`SL_REF_CFG_EN] = 1'b1;
    m[`SL_REF_CFG_SB_MODE] = 1'b1;
    m[`SL_REF_CFG_DEBIT_CAP] = '1;
    m[`SL_REF_CFG_PULLIN] = '1;
    add_reg(`SL_CSR_REF_CFG, `SL_REF_CFG_RESET, m, K_RW);
    m = 0;
    m[`SL_REF_WINDOW_LEN] = '1;
    add_reg(`SL_CSR_REF_WINDOW, `SL_REF_WINDOW_RESET, m, K_RW);
    m = 0;
    m[`SL_RH_CFG0_EN] = 1'b1;
    m[`SL_RH_CFG0_RAA_IMT] = '1;
    m[`SL_RH_CFG0_RAA_MMT] = '1;
    add_reg(`SL_CSR_RH_CFG0, `SL_RH_CFG0_RESET, m, K_RW);
    m = 0;
    m[`SL_RH_CFG1_MG_THRESH] = '1;
    m[`SL_RH_CFG1_REFW_MULT] = '1;
    add_reg(`SL_CSR_RH_CFG1, `SL_RH_CFG1_RESET, m, K_RW);

    m = 0;
    m[`SL_RAS_CFG_RETRY_EN] = 1'b1;
    m[`SL_RAS_CFG_SCRUB_EN] = 1'b1;
    m[`SL_RAS_CFG_SCRUB_WB_EN] = 1'b1;
    add_reg(`SL_CSR_RAS_CFG, `SL_RAS_CFG_RESET, m, K_RW);
    m = 0;
    m[`SL_SCRUB_INTERVAL_W-1:0] = '1;
    add_reg(`SL_CSR_SCRUB_INTERVAL, `SL_SCRUB_INTERVAL_RESET, m, K_RW);
    add_reg(`SL_CSR_IRQ_MASK, 0, (1 << `SL_IRQ_W) - 1, K_RW);

    m = 0;
    m[`SL_INIT_CFG_STEPS] = '1;
    add_reg(`SL_CSR_INIT_CFG, 0, m, K_LOCK_INIT);
    for (int s = 0; s < `SL_INIT_STEPS; s++) begin
      m = 0;
      m[`SL_INIT_CMD] = '1;
      m[`SL_INIT_RANK_MASK] = '1;
      m[`SL_INIT_AB] = 1'b1;
      m[`SL_INIT_PAYLOAD] = '1;
      add_reg(`SL_CSR_INIT_STEP0 + s * `SL_INIT_STEP_STRIDE, 0, m, K_LOCK_INIT);
      m = 0;
      m[`SL_INIT_WAIT] = '1;
      add_reg(`SL_CSR_INIT_STEP0 + s * `SL_INIT_STEP_STRIDE + 4, 0, m, K_LOCK_INIT);
    end

    m = 0;
    m[`SL_REP_CFG_PPR_EN] = 1'b1;
    m[`SL_REP_CFG_SPARE_EN] = 1'b1;
    add_reg(`SL_CSR_REP_CFG, `SL_REP_CFG_RESET, m, K_RW);
    m = 0;
    m[`SL_REP_THRESH_PPR] = '1;
    m[`SL_REP_THRESH_BANK] = '1;
    m[`SL_REP_THRESH_DEV] = '1;
    add_reg(`SL_CSR_REP_THRESH, `SL_REP_THRESH_RESET, m, K_RW);
    m = 0;
    m[`SL_REP_PACE_PACE] = '1;
    add_reg(`SL_CSR_REP_PACE, `SL_REP_PACE_RESET, m, K_RW);
    m = 0;
    m[`SL_PPR_CFG_STEPS] = '1;
    add_reg(`SL_CSR_PPR_CFG, 0, m, K_LOCK_REPAIR);
    for (int s = 0; s < `SL_PPR_STEPS; s++) begin
      m = 0;
      m[`SL_PPR_STEP_CMD] = '1;
      m[`SL_PPR_STEP_PAYLOAD] = '1;
      add_reg(`SL_CSR_PPR_STEP0 + s * `SL_PPR_STEP_STRIDE, 0, m, K_LOCK_REPAIR);
      m = 0;
      m[`SL_PPR_STEP_WAIT] = '1;
      add_reg(`SL_CSR_PPR_STEP0 + s * `SL_PPR_STEP_STRIDE + 4, 0, m, K_LOCK_REPAIR);
    end

    // Read-only registers, their values come from expected_ro
    add_reg(`SL_CSR_STATUS, 0, 0, K_RO);
    add_reg(`SL_CSR_ID, `SL_ID_VALUE, 0, K_RO);
    add_reg(`SL_CSR_SCRUB_WB_DROPS, 0, 0, K_RO);
    add_reg(`SL_CSR_ERR_CNT_CE, 0, 0, K_RO);
    add_reg(`SL_CSR_ERR_CNT_UE, 0, 0, K_RO);
    add_reg(`SL_CSR_ERR_CNT_MISADDR, 0, 0, K_RO);
    add_reg(`SL_CSR_RD_UNEXP_CNT, 0, 0, K_RO);
    add_reg(`SL_CSR_ERRLOG_INFO, 0, 0, K_RO);
    add_reg(`SL_CSR_ERRLOG_ADDR, 0, 0, K_RO);
    add_reg(`SL_CSR_ERRLOG_SYND, 0, 0, K_RO);
    add_reg(`SL_CSR_ERR_CNT_POISON, 0, 0, K_RO);
    add_reg(`SL_CSR_REP_STATUS, 0, 0, K_RO);
    add_reg(`SL_CSR_REP_CURRENT, 0, 0, K_RO);
    add_reg(`SL_CSR_REP_RESULT, 0, 0, K_RO);
    add_reg(`SL_CSR_REP_CAND_ROW, 0, 0, K_RO);
    add_reg(`SL_CSR_REP_CAND_BANK, 0, 0, K_RO);
    add_reg(`SL_CSR_REP_DEV_FAIL, 0, 0, K_RO);
    add_reg(`SL_CSR_PPR_LEN, 0, 0, K_RO);
    add_reg(`SL_CSR_REP_DROPS, 0, 0, K_RO);
    for (int w = 0; w < REP_TAB_WORDS; w++) add_reg(`SL_CSR_REP_BANK_CNT0 + 4 * w, 0, 0, K_RO);
    for (int p = 0; p < PORTS; p++) begin
      add_reg(`SL_CSR_PORT_CNT0 + p * `SL_PORT_CNT_STRIDE + `SL_PORT_CNT_RD_BYTES, 0, 0, K_RO);
      add_reg(`SL_CSR_PORT_CNT0 + p * `SL_PORT_CNT_STRIDE + `SL_PORT_CNT_WR_BYTES, 0, 0, K_RO);
      add_reg(`SL_CSR_PORT_CNT0 + p * `SL_PORT_CNT_STRIDE + `SL_PORT_CNT_DECERR, 0, 0, K_RO);
    end
  endtask

  // Expected value of a read-only register from the inputs the testbench drives
  integer cnt_ce = 0, cnt_ue = 0, cnt_misaddr = 0, cnt_rd_unexp = 0, cnt_swb = 0, cnt_poison = 0;

  function automatic [31:0] expected_ro(input [15:0] addr);
    reg [31:0] v;
    v = 0;
    case (addr)
      `SL_CSR_STATUS: begin
        v[`SL_STATUS_INIT_DONE] = init_done;
        v[`SL_STATUS_INIT_BUSY] = init_busy;
        v[`SL_STATUS_PHY_READY] = phy_ready;
        v[`SL_STATUS_SR_ACTIVE0] = sr_active[0];
        v[`SL_STATUS_SR_ACTIVE1] = sr_active[1];
        v[`SL_STATUS_IDLE] = &sched_idle;
        v[`SL_STATUS_QOS_PENDING] = qos_commit_req;
        v[`SL_STATUS_FW_PENDING] = fw_commit_req;
      end
      `SL_CSR_ID: v = `SL_ID_VALUE;
      `SL_CSR_SCRUB_WB_DROPS: v = cnt_swb;
      `SL_CSR_ERR_CNT_CE: v = cnt_ce;
      `SL_CSR_ERR_CNT_UE: v = cnt_ue;
      `SL_CSR_ERR_CNT_MISADDR: v = cnt_misaddr;
      `SL_CSR_RD_UNEXP_CNT: v = cnt_rd_unexp;
      `SL_CSR_ERRLOG_INFO: v = log_info;
      `SL_CSR_ERRLOG_ADDR: v = log_addr;
      `SL_CSR_ERRLOG_SYND: v = log_synd;
      `SL_CSR_ERR_CNT_POISON: v = cnt_poison;
      `SL_CSR_REP_STATUS: v = rep_status;
      `SL_CSR_REP_CURRENT: v = rep_current;
      `SL_CSR_REP_RESULT: v = rep_result;
      `SL_CSR_REP_CAND_ROW: v = rep_cand_row;
      `SL_CSR_REP_CAND_BANK: v = rep_cand_bank;
      `SL_CSR_REP_DEV_FAIL: v = rep_dev_fail;
      `SL_CSR_PPR_LEN: v = rep_ppr_len;
      `SL_CSR_REP_DROPS: v = rep_drops;
      default: begin
        if (addr >= `SL_CSR_REP_BANK_CNT0 && addr < `SL_CSR_REP_BANK_CNT0 + 4 * REP_TAB_WORDS)
          v = rep_tab_value(addr[7:2]);
        if (addr >= `SL_CSR_PORT_CNT0 && addr < `SL_CSR_PORT_CNT0 + PORTS * `SL_PORT_CNT_STRIDE)
        begin
          integer p;
          p = (addr - `SL_CSR_PORT_CNT0) / `SL_PORT_CNT_STRIDE;
          case ((addr - `SL_CSR_PORT_CNT0) % `SL_PORT_CNT_STRIDE)
            `SL_PORT_CNT_RD_BYTES: v = port_rd_bytes[p*32+:32];
            `SL_PORT_CNT_WR_BYTES: v = port_wr_bytes[p*32+:32];
            `SL_PORT_CNT_WORST_LAT: v = {16'd0, port_worst_lat[p*16+:16]};
            default: v = port_decerr[p*32+:32];
          endcase
        end
      end
    endcase
    return v;
  endfunction

  // Configuration outputs against the model
  function automatic [31:0] cfg_out(input [15:0] addr, output bit known);
    known = 1'b1;
    if (addr >= `SL_CSR_TIM0 && addr <= `SL_CSR_TIM6) return cfg_tim[(addr-`SL_CSR_TIM0)*8+:32];
    if (addr == `SL_CSR_MAP_CFG) return cfg_map_cfg;
    if (addr >= `SL_CSR_MAP_SEL0 && addr <= `SL_CSR_MAP_SEL7)
      return cfg_map_sel[(addr-`SL_CSR_MAP_SEL0)*8+:32];
    if (addr >= `SL_CSR_HASH_BG0 && addr <= `SL_CSR_HASH_BA1)
      return cfg_hash[(addr-`SL_CSR_HASH_BG0)*8+:32];
    if (addr >= `SL_CSR_FW_BASE && addr < `SL_CSR_FW_BASE + PORTS * `SL_FW_PORT_STRIDE) begin
      integer index;
      index = (addr - `SL_CSR_FW_BASE) / `SL_FW_WIN_STRIDE;
      return addr[2] ? cfg_fw_limit[index*32+:32] : cfg_fw_base[index*32+:32];
    end
    if (addr == `SL_CSR_QOS_CFG) return cfg_qos_cfg;
    if (addr == `SL_CSR_QOS_CLASS) return cfg_qos_class;
    if (addr >= `SL_CSR_QOS_SLOT0 && addr < `SL_CSR_QOS_SLOT0 + 32)
      return cfg_qos_slot[(addr-`SL_CSR_QOS_SLOT0)*8+:32];
    if (addr >= `SL_CSR_QOS_PORT0 && addr < `SL_CSR_QOS_PORT0 + 4 * PORTS)
      return cfg_qos_port[(addr-`SL_CSR_QOS_PORT0)*8+:32];
    if (addr >= `SL_CSR_QOS_BUCKET0 && addr < `SL_CSR_QOS_BUCKET0 + 4 * PORTS)
      return cfg_qos_bucket[(addr-`SL_CSR_QOS_BUCKET0)*8+:32];
    if (addr >= `SL_CSR_SCHED_CFG0 && addr <= `SL_CSR_SCHED_CFG2)
      return cfg_sched[(addr-`SL_CSR_SCHED_CFG0)*8+:32];
    if (addr == `SL_CSR_REF_CFG) return cfg_ref_cfg;
    if (addr == `SL_CSR_REF_WINDOW) return cfg_ref_window;
    if (addr == `SL_CSR_RH_CFG0) return cfg_rh[31:0];
    if (addr == `SL_CSR_RH_CFG1) return cfg_rh[63:32];
    if (addr == `SL_CSR_RAS_CFG) return cfg_ras;
    if (addr == `SL_CSR_SCRUB_INTERVAL) return cfg_scrub_interval;
    if (addr == `SL_CSR_INIT_CFG) return cfg_init_cfg;
    if (addr == `SL_CSR_REP_CFG) return cfg_rep_cfg;
    if (addr == `SL_CSR_REP_THRESH) return cfg_rep_thresh;
    if (addr == `SL_CSR_REP_PACE) return cfg_rep_pace;
    if (addr == `SL_CSR_PPR_CFG) return cfg_ppr_cfg;
    if (addr >= `SL_CSR_PPR_STEP0 && addr < `SL_CSR_PPR_STEP0 + 4 * PPR_WORDS)
      return cfg_ppr_step[(addr-`SL_CSR_PPR_STEP0)*8+:32];
    known = 1'b0;
    return 0;
  endfunction

  task automatic check_all(input string when);
    for (int i = 0; i < num_regs; i++) begin
      reg [31:0] want;
      bit known;
      reg [31:0] out;
      want = tab_kind[i] == K_RO ? expected_ro(tab_addr[i]) : model[i];
      read_check(tab_addr[i], want, 1'b0);
      out = cfg_out(tab_addr[i], known);
      if (known)
        check(out == model[i], $sformatf(
              "%s: output of %04h is %08h, expected %08h", when, tab_addr[i], out, model[i]));
    end
  endtask

  function automatic [31:0] strobe_mask(input [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Random writes to every writable register, with or without the locks
  task automatic write_all(input bit enabled, input bit busy, input bit repair_busy = 1'b0);
    for (int i = 0; i < num_regs; i++) begin
      reg [31:0] data;
      reg [3:0] strb;
      bit refused;
      data = $urandom;
      strb = ($urandom % 3 == 0) ? 4'hF : 4'($urandom);
      refused = tab_kind[i] == K_RO || (tab_kind[i] == K_LOCK_ENABLE && enabled) ||
                (tab_kind[i] == K_LOCK_INIT && (enabled || busy)) ||
                (tab_kind[i] == K_LOCK_REPAIR && repair_busy);
      write_reg(tab_addr[i], data, strb, refused);
      if (!refused)
        model[i] = ((model[i] & ~strobe_mask(strb)) | (data & strobe_mask(strb))) & tab_mask[i];
    end
  endtask

  task automatic set_enable(input bit value);
    write_reg(`SL_CSR_CTRL, {31'd0, value} << `SL_CTRL_ENABLE, 4'hF, 1'b0);
    check(ctrl_enable == value, "ENABLE output");
  endtask

  // Event pulses, counted by the testbench as well
  task automatic pulse_events(input integer cycles);
    repeat (cycles) begin
      ev_ce = $urandom % 2;
      ev_ue = $urandom % 3 == 0;
      ev_misaddr = $urandom % 4 == 0;
      ev_swb_drop = $urandom % 2;
      ev_poison = $urandom % 3 == 0;
      ev_rd_unexp = $urandom;
      cnt_ce += ev_ce;
      cnt_ue += ev_ue;
      cnt_misaddr += ev_misaddr;
      cnt_swb += ev_swb_drop;
      cnt_poison += ev_poison;
      cnt_rd_unexp += ev_rd_unexp[0] + ev_rd_unexp[1];
      @(negedge clk);
    end
    {ev_ce, ev_ue, ev_misaddr, ev_swb_drop, ev_poison, ev_rd_unexp} = '0;
  endtask

  // Directed sections
  task automatic test_unmapped();
    reg [15:0] holes[$] = '{
        16'h001C,
        16'h0020,
        16'h003C,
        16'h005C,
        16'h007C,
        16'h00B8,
        16'h00FC,
        16'h0108,
        16'h010C,
        16'h012E,
        16'h0148,
        16'h014C,
        16'h0168,
        16'h018C,
        16'h01C8,
        16'h0208,
        16'h024C,
        16'h0278,
        16'h027C,
        16'h02BC,
        16'h02FC,
        16'h0304,
        16'h06C0,
        16'h0860,
        16'h0FFC,
        16'h1400,
        16'hFFFC,
        16'h0041,
        16'h0602
    };
    foreach (holes[i]) begin
      read_check(holes[i], 32'd0, 1'b1);
      write_reg(holes[i], $urandom, 4'hF, 1'b1);
    end
  endtask

  task automatic test_ctrl();
    reg [31:0] start;
    start = 1 << `SL_CTRL_INIT_START;

    // INIT_START refusals
    phy_ready = 1'b0;
    write_reg(`SL_CSR_CTRL, start, 4'hF, 1'b1);
    phy_ready = 1'b1;
    write_reg(`SL_CSR_CTRL, start | (1 << `SL_CTRL_ENABLE), 4'hF, 1'b1);
    check(!ctrl_enable, "refused write changed ENABLE");
    init_busy = 1'b1;
    write_reg(`SL_CSR_CTRL, start, 4'hF, 1'b1);
    write_reg(`SL_CSR_CTRL, 1 << `SL_CTRL_ENABLE, 4'hF, 1'b1);
    check(!ctrl_enable, "ENABLE set while the sequencer is busy");
    init_busy = 1'b0;
    set_enable(1'b1);
    write_reg(`SL_CSR_CTRL, start | (1 << `SL_CTRL_ENABLE), 4'hF, 1'b1);
    write_reg(`SL_CSR_CTRL, start, 4'hF, 1'b1);
    check(ctrl_enable, "refused start cleared ENABLE");
    check(init_start_pulses == 0, "init_start from a refused write");
    set_enable(1'b0);

    // Strobe off: no start, no error
    write_reg(`SL_CSR_CTRL, start | (1 << `SL_CTRL_ENABLE), 4'hE, 1'b0);
    check(init_start_pulses == 0 && !ctrl_enable, "write with byte 0 strobe off had an effect");

    // Accepted start: one pulse, reads back 0, INIT_* refused while the pulse is pending
    write_reg(`SL_CSR_CTRL, start | (1 << `SL_CTRL_SR_REQ), 4'hF, 1'b0);
    @(negedge clk);
    check(init_start_pulses == 1, "init_start not a single pulse");
    check(ctrl_sr_req, "SR_REQ output");
    read_check(`SL_CSR_CTRL, 1 << `SL_CTRL_SR_REQ, 1'b0);
    write_reg(`SL_CSR_CTRL, 0, 4'hF, 1'b0);
    check(!ctrl_sr_req, "SR_REQ not cleared");
    repeat (5) @(negedge clk);
    check(init_start_pulses == 1, "init_start repeated");
  endtask

  task automatic test_irq();
    reg [`SL_IRQ_W-1:0] mask;
    reg [31:0] all;
    all = (1 << `SL_IRQ_W) - 1;
    read_check(`SL_CSR_IRQ_STATUS, 0, 1'b0);
    for (int b = 0; b < `SL_IRQ_W; b++) begin
      mask = `SL_IRQ_W'(1 << b);
      write_reg(`SL_CSR_IRQ_MASK, mask, 4'hF, 1'b0);
      case (b)
        `SL_IRQ_CE: ev_ce = 1'b1;
        `SL_IRQ_UE: ev_ue = 1'b1;
        `SL_IRQ_MISADDR: ev_misaddr = 1'b1;
        `SL_IRQ_LOG_OVF: ev_log_ovf = 1'b1;
        `SL_IRQ_INIT_DONE: init_done = 1'b1;
        `SL_IRQ_RD_UNEXP: ev_rd_unexp = 2'b10;
        `SL_IRQ_SCRUB_PASS: ev_scrub_pass = 1'b1;
        `SL_IRQ_DECERR: ev_decerr = 6'b001000;
        `SL_IRQ_REP_ROW: ev_rep_row = 1'b1;
        `SL_IRQ_REP_BANK: ev_rep_bank = 1'b1;
        `SL_IRQ_REP_DEV: ev_rep_dev = 1'b1;
        `SL_IRQ_REP_DONE: ev_rep_done = 1'b1;
        `SL_IRQ_REP_REFUSED: ev_rep_refused = 1'b1;
        `SL_IRQ_REP_DROP: ev_rep_drop = 1'b1;
        default: ev_poison = 1'b1;
      endcase
      cnt_ce += ev_ce;
      cnt_poison += ev_poison;
      cnt_ue += ev_ue;
      cnt_misaddr += ev_misaddr;
      cnt_rd_unexp += ev_rd_unexp[1];
      @(negedge clk);
      {ev_ce, ev_ue, ev_misaddr, ev_log_ovf, ev_rd_unexp, ev_scrub_pass, ev_decerr} = '0;
      {ev_rep_row, ev_rep_bank, ev_rep_dev, ev_rep_done, ev_rep_refused, ev_rep_drop} = '0;
      ev_poison = 1'b0;
      check(!irq, "irq not registered");
      @(negedge clk);
      check(irq, $sformatf("irq for bit %0d", b));
      // Masked source: status set, no irq
      write_reg(`SL_CSR_IRQ_MASK, all & ~mask, 4'hF, 1'b0);
      @(negedge clk);
      check(!irq, $sformatf("masked bit %0d raised irq", b));
      read_check(`SL_CSR_IRQ_STATUS, mask, 1'b0);
      // Write one to clear, with the strobe of that byte off first
      write_reg(`SL_CSR_IRQ_STATUS, mask, b < 8 ? 4'hE : 4'hD, 1'b0);
      read_check(`SL_CSR_IRQ_STATUS, mask, 1'b0);
      write_reg(`SL_CSR_IRQ_STATUS, ~mask, 4'hF, 1'b0);
      read_check(`SL_CSR_IRQ_STATUS, mask, 1'b0);
      write_reg(`SL_CSR_IRQ_STATUS, mask, b < 8 ? 4'h1 : 4'h2, 1'b0);
      read_check(`SL_CSR_IRQ_STATUS, 0, 1'b0);
    end
    // INIT_DONE is an edge, not a level
    read_check(`SL_CSR_IRQ_STATUS, 0, 1'b0);
    init_done = 1'b0;

    // An event in the cycle of the clear wins
    write_reg(`SL_CSR_IRQ_MASK, all, 4'hF, 1'b0);
    ev_ce = 1'b1;
    cnt_ce += 1;
    @(negedge clk);
    ev_ce = 1'b0;
    fork
      write_reg(`SL_CSR_IRQ_STATUS, all, 4'hF, 1'b0);
      begin
        @(negedge clk);
        ev_ce = 1'b1;
        cnt_ce += 1;
        @(negedge clk);
        ev_ce = 1'b0;
      end
    join
    read_check(`SL_CSR_IRQ_STATUS, 1 << `SL_IRQ_CE, 1'b0);
    check(irq, "irq lost with an event during the clear");
    write_reg(`SL_CSR_IRQ_STATUS, all, 4'hF, 1'b0);
    write_reg(`SL_CSR_IRQ_MASK, 0, 4'hF, 1'b0);
    @(negedge clk);
    @(negedge clk);
    check(!irq, "irq after clear");
    model[find_reg(`SL_CSR_IRQ_MASK)] = 0;
  endtask

  task automatic test_commits();
    reg [5:0] ports;
    ports = 6'b100101;
    write_reg(`SL_CSR_FW_COMMIT, {26'd0, ports}, 4'hF, 1'b0);
    check(fw_commit_req == ports, "FW commit pending");
    read_check(`SL_CSR_FW_COMMIT, {26'd0, ports}, 1'b0);
    read_check(`SL_CSR_STATUS, expected_ro(`SL_CSR_STATUS), 1'b0);
    check(expected_ro(`SL_CSR_STATUS) >> 8 == ports, "STATUS.FW_PENDING");
    fw_commit_ack = 6'b000100;
    @(negedge clk);
    fw_commit_ack = 0;
    check(fw_commit_req == 6'b100001, "FW ack did not clear its port");
    // A commit written while its ack arrives stays pending
    fork
      write_reg(`SL_CSR_FW_COMMIT, 32'h1, 4'hF, 1'b0);
      begin
        @(negedge clk);
        fw_commit_ack = 6'b000001;
        @(negedge clk);
        fw_commit_ack = 0;
      end
    join
    check(fw_commit_req == 6'b100001, "FW commit lost against its ack");
    fw_commit_ack = 6'b100001;
    @(negedge clk);
    fw_commit_ack = 0;
    check(fw_commit_req == 0, "FW pending not cleared");
    write_reg(`SL_CSR_FW_COMMIT, 32'h3F, 4'h0, 1'b0);
    check(fw_commit_req == 0, "FW commit with strobes off");

    write_reg(`SL_CSR_QOS_COMMIT, 32'h1, 4'hF, 1'b0);
    check(qos_commit_req, "QoS commit pending");
    read_check(`SL_CSR_STATUS, expected_ro(`SL_CSR_STATUS), 1'b0);
    read_check(`SL_CSR_QOS_COMMIT, 1, 1'b0);
    repeat (3) @(negedge clk);
    check(qos_commit_req, "QoS pending cleared without ack");
    qos_commit_ack = 1'b1;
    @(negedge clk);
    qos_commit_ack = 1'b0;
    check(!qos_commit_req, "QoS ack did not clear");
    read_check(`SL_CSR_QOS_COMMIT, 0, 1'b0);
  endtask

  task automatic test_init_port();
    for (int s = 0; s < `SL_INIT_STEPS; s++) begin
      init_step_idx = s;
      #0.1;
      check(init_step_word0 == model[find_reg(`SL_CSR_INIT_STEP0+s*`SL_INIT_STEP_STRIDE)],
            $sformatf("step %0d word 0", s));
      check(init_step_word1 == model[find_reg(`SL_CSR_INIT_STEP0+s*`SL_INIT_STEP_STRIDE+4)],
            $sformatf("step %0d word 1", s));
    end
  endtask

  task automatic test_log();
    log_count = 4'd5;
    log_ovf   = 1'b1;
    log_info  = $urandom;
    log_addr  = $urandom;
    log_synd  = $urandom;
    read_check(`SL_CSR_ERRLOG_STATUS, (1 << `SL_ERRLOG_STATUS_OVF) | 5, 1'b0);
    read_check(`SL_CSR_ERRLOG_INFO, log_info, 1'b0);
    read_check(`SL_CSR_ERRLOG_ADDR, log_addr, 1'b0);
    read_check(`SL_CSR_ERRLOG_SYND, log_synd, 1'b0);
    write_reg(`SL_CSR_ERRLOG_POP, 32'h0, 4'hF, 1'b0);
    @(negedge clk);
    check(log_pop_pulses == 0, "pop without bit 0");
    write_reg(`SL_CSR_ERRLOG_POP, 32'h1, 4'hF, 1'b0);
    @(negedge clk);
    check(log_pop_pulses == 1, "pop pulse");
    read_check(`SL_CSR_ERRLOG_POP, 0, 1'b0);
    write_reg(`SL_CSR_ERRLOG_STATUS, 32'h0000_000F, 4'hF, 1'b0);
    @(negedge clk);
    check(ovf_clr_pulses == 0, "overflow clear without its bit");
    write_reg(`SL_CSR_ERRLOG_STATUS, 1 << `SL_ERRLOG_STATUS_OVF, 4'hF, 1'b0);
    @(negedge clk);
    check(ovf_clr_pulses == 1, "overflow clear pulse");
    log_info = 0;
    log_addr = 0;
    log_synd = 0;
  endtask

  task automatic test_port_counters();
    for (int p = 0; p < PORTS; p++) begin
      port_rd_bytes[p*32+:32]  = $urandom;
      port_wr_bytes[p*32+:32]  = $urandom;
      port_worst_lat[p*16+:16] = $urandom;
      port_decerr[p*32+:32]    = $urandom;
    end
    for (int p = 0; p < PORTS; p++) begin
      reg [15:0] base;
      base = `SL_CSR_PORT_CNT0 + p * `SL_PORT_CNT_STRIDE;
      read_check(base + `SL_PORT_CNT_WORST_LAT, {16'd0, port_worst_lat[p*16+:16]}, 1'b0);
      write_reg(base + `SL_PORT_CNT_WORST_LAT, $urandom, 4'hF, 1'b0);
      @(negedge clk);
      check(lat_clr_pulses[p] == 1, $sformatf("port %0d latency clear pulse", p));
      for (int q = 0; q < PORTS; q++)
      if (q != p) check(lat_clr_pulses[q] == (q < p), "latency clear on the wrong port");
    end
  endtask

  task automatic test_bank_counters();
    for (int mit = 0; mit < 2; mit++) begin
      for (int index = 0; index < `SL_NUM_SC * `SL_NUM_BANKS; index++) begin
        reg [15:0] addr;
        addr = (mit ? `SL_CSR_BANK_MIT0 : `SL_CSR_BANK_ACT0) + 4 * index;
        read_check(addr, bank_value(mit[0], index[6], index[5:0]), 1'b0);
        if (index % 37 == 0) write_reg(addr, $urandom, 4'hF, 1'b1);
      end
    end
  endtask

  task automatic test_status();
    for (int n = 0; n < 8; n++) begin
      {sr_active, sched_idle, phy_ready, init_busy, init_done} = $urandom;
      read_check(`SL_CSR_STATUS, expected_ro(`SL_CSR_STATUS), 1'b0);
    end
    {sr_active, sched_idle, init_busy, init_done} = '0;
    phy_ready = 1'b1;
  endtask

  // Writes that sl_repair carries out: one registered pulse with the data under the strobes
  function automatic integer rep_pulses(input integer kind);
    case (kind)
      0: return rep_req_pulses;
      1: return rep_spare_pulses;
      default: return rep_ppr_res_pulses;
    endcase
  endfunction

  task automatic rep_write(input [15:0] addr, input [31:0] data, input [3:0] strb,
                           input bit expect_err);
    integer kind, own, total;
    kind  = addr == `SL_CSR_REP_REQ ? 0 : addr == `SL_CSR_REP_SPARE ? 1 : 2;
    own   = rep_pulses(kind);
    total = rep_req_pulses + rep_spare_pulses + rep_ppr_res_pulses;
    write_reg(addr, data, strb, expect_err);
    @(negedge clk);
    check(rep_pulses(kind) == own + (expect_err ? 0 : 1), $sformatf(
          "write %04h gave %0d pulses", addr, rep_pulses(kind) - own));
    check(rep_req_pulses + rep_spare_pulses + rep_ppr_res_pulses == total + (expect_err ? 0 : 1),
          $sformatf("write %04h pulsed another repair write", addr));
    if (!expect_err) begin
      check(rep_pulse_data == (data & strobe_mask(strb)), $sformatf(
            "write %04h passed data %08h", addr, rep_pulse_data));
      check(rep_pulse_strb == strb, $sformatf("write %04h passed strobes %h", addr, rep_pulse_strb
            ));
    end
  endtask

  task automatic test_repair_writes();
    reg [31:0] data;
    for (int n = 0; n < 6; n++) begin
      data = $urandom;
      rep_write(`SL_CSR_REP_REQ, data, 4'($urandom), 1'b0);
      read_check(`SL_CSR_REP_REQ, 0, 1'b0);
      rep_spare   = $urandom;
      rep_ppr_res = $urandom;
      rep_write(`SL_CSR_REP_SPARE, $urandom, n == 0 ? 4'hF : 4'($urandom), 1'b0);
      read_check(`SL_CSR_REP_SPARE, rep_spare, 1'b0);
      rep_write(`SL_CSR_PPR_RES, $urandom, 4'($urandom), 1'b0);
      read_check(`SL_CSR_PPR_RES, rep_ppr_res, 1'b0);
    end

    // The direct redirect write and the reserve are refused while enabled
    set_enable(1'b1);
    rep_write(`SL_CSR_REP_SPARE, 32'h8383_8383, 4'hF, 1'b1);
    write_reg(`SL_CSR_MAP_CFG, 32'h0000_5110, 4'hF, 1'b1);
    read_check(`SL_CSR_MAP_CFG, model[find_reg(`SL_CSR_MAP_CFG)], 1'b0);
    rep_write(`SL_CSR_REP_REQ, 32'h0200_0123, 4'hF, 1'b0);
    rep_write(`SL_CSR_PPR_RES, 32'h0000_00FF, 4'h1, 1'b0);
    set_enable(1'b0);
    rep_write(`SL_CSR_REP_SPARE, 32'h0000_0083, 4'h1, 1'b0);
    write_reg(`SL_CSR_MAP_CFG, 32'h0000_5110, 4'hF, 1'b0);
    model[find_reg(`SL_CSR_MAP_CFG)] = 32'h0000_5110;
    read_check(`SL_CSR_MAP_CFG, 32'h0000_5110, 1'b0);
    check(cfg_map_cfg[`SL_MAP_CFG_RESERVE] == 3'd5, "MAP_CFG.RESERVE output");

    // The step table and PPR_CFG are refused while a repair runs
    rep_status[`SL_REP_STATUS_BUSY] = 1'b1;
    write_reg(`SL_CSR_PPR_CFG, 32'h8, 4'hF, 1'b1);
    write_reg(`SL_CSR_PPR_STEP0 + 4, 32'h1234_5678, 4'hF, 1'b1);
    read_check(`SL_CSR_PPR_STEP0 + 4, model[find_reg(`SL_CSR_PPR_STEP0+4)], 1'b0);
    write_reg(`SL_CSR_REP_CFG, 32'h3, 4'hF, 1'b0);
    model[find_reg(`SL_CSR_REP_CFG)] = 32'h3;
    rep_status[`SL_REP_STATUS_BUSY]  = 1'b0;
    write_reg(`SL_CSR_PPR_STEP0 + 4, 32'h1234_5678, 4'hF, 1'b0);
    model[find_reg(`SL_CSR_PPR_STEP0+4)] = 32'h1234_5678;
    check(cfg_ppr_step[63:32] == 32'h1234_5678, "step 0 wait output");

    // Table reads follow the index from the setup cycle
    for (int w = 0; w < REP_TAB_WORDS; w++)
      read_check(`SL_CSR_REP_BANK_CNT0 + 4 * w, rep_tab_value(6'(16 + w)), 1'b0);
    write_reg(`SL_CSR_REP_ROW0, $urandom, 4'hF, 1'b1);
    write_reg(`SL_CSR_REP_BANK_CNT0, $urandom, 4'hF, 1'b1);
  endtask

  task automatic randomize_repair_inputs();
    {rep_current, rep_result, rep_cand_row, rep_cand_bank} = {
      $urandom, $urandom, $urandom, $urandom
    };
    {rep_dev_fail, rep_ppr_len, rep_drops} = {$urandom, $urandom, $urandom};
    rep_status = $urandom & ~(32'd1 << `SL_REP_STATUS_BUSY);
  endtask

  // Reset in the middle of the run returns every register to its reset value
  task automatic test_reset();
    rst_n = 1'b0;
    #0.1;
    check(!pready, "pready during reset");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < num_regs; i++) model[i] = tab_reset[i];
    cnt_ce = 0;
    cnt_ue = 0;
    cnt_misaddr = 0;
    cnt_rd_unexp = 0;
    cnt_swb = 0;
    cnt_poison = 0;
    check(!ctrl_enable && !init_start && !irq && fw_commit_req == 0 && !qos_commit_req,
          "control outputs after reset");
  endtask

  initial begin
    build_table();
    $display("register table: %0d registers", num_regs);
    repeat (4) @(negedge clk);
    check(!pready && !irq && !ctrl_enable, "outputs in reset");
    rst_n = 1'b1;
    phy_ready = 1'b1;

    // Reset values, first access right after reset
    check_all("reset");

    // Read/write with strobes, disabled and idle
    repeat (2) write_all(1'b0, 1'b0);
    check_all("disabled");
    test_init_port();

    // Locks while enabled and while the sequencer is busy
    set_enable(1'b1);
    write_all(1'b1, 1'b0);
    check_all("enabled");
    set_enable(1'b0);
    init_busy = 1'b1;
    write_all(1'b0, 1'b1);
    check_all("busy");
    init_busy = 1'b0;
    rep_status[`SL_REP_STATUS_BUSY] = 1'b1;
    write_all(1'b0, 1'b0, 1'b1);
    check_all("repair busy");
    rep_status[`SL_REP_STATUS_BUSY] = 1'b0;
    randomize_repair_inputs();
    check_all("repair inputs");
    test_repair_writes();

    test_unmapped();
    test_ctrl();
    test_irq();
    test_commits();
    test_log();
    test_status();
    pulse_events(200 + $urandom % 200);
    test_port_counters();
    check_all("events");
    test_bank_counters();

    test_reset();
    {rep_status, rep_current, rep_result, rep_cand_row, rep_cand_bank} = '0;
    {rep_dev_fail, rep_ppr_len, rep_drops} = '0;
    check_all("after reset");
    write_all(1'b0, 1'b0);
    check_all("after reset written");
    finish_test();
  end

  initial watchdog(WATCHDOG_CYCLES);

endmodule
