// APB4 register file
//
// Writes complete in their first access cycle and reads in their second, so a read
// has one cycle to fetch a bank counter by index and to register the read data.
// Configuration registers drive the units directly. Firewall windows and the QoS set
// are shadows that the ports and the arbiter copy on a commit, and the event counters
// and interrupt status are kept here from event pulses.

`include "sl_defs.vh"

module sl_csr (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`SL_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`SL_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    input  wire [               2:0] s_apb_pprot,
    output wire [`SL_APB_DATA_W-1:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,

    // Control
    output wire ctrl_enable,
    output wire ctrl_sr_req,
    output wire init_start,

    // Configuration images
    output wire [               7*`SL_APB_DATA_W-1:0] cfg_tim,
    output wire [                 `SL_APB_DATA_W-1:0] cfg_map_cfg,
    output wire [               8*`SL_APB_DATA_W-1:0] cfg_map_sel,
    output wire [               5*`SL_APB_DATA_W-1:0] cfg_hash,
    output wire [`SL_NUM_PORTS*`SL_FW_WINDOWS*32-1:0] cfg_fw_base,
    output wire [`SL_NUM_PORTS*`SL_FW_WINDOWS*32-1:0] cfg_fw_limit,
    output wire [                  `SL_NUM_PORTS-1:0] fw_commit_req,
    input  wire [                  `SL_NUM_PORTS-1:0] fw_commit_ack,
    output wire [                 `SL_APB_DATA_W-1:0] cfg_qos_cfg,
    output wire [                 `SL_APB_DATA_W-1:0] cfg_qos_class,
    output wire [               8*`SL_APB_DATA_W-1:0] cfg_qos_slot,
    output wire [   `SL_NUM_PORTS*`SL_APB_DATA_W-1:0] cfg_qos_port,
    output wire [   `SL_NUM_PORTS*`SL_APB_DATA_W-1:0] cfg_qos_bucket,
    output wire                                       qos_commit_req,
    input  wire                                       qos_commit_ack,
    output wire [               3*`SL_APB_DATA_W-1:0] cfg_sched,
    output wire [                 `SL_APB_DATA_W-1:0] cfg_ref_cfg,
    output wire [                 `SL_APB_DATA_W-1:0] cfg_ref_window,
    output wire [               2*`SL_APB_DATA_W-1:0] cfg_rh,
    output wire [                 `SL_APB_DATA_W-1:0] cfg_ras,
    output wire [                 `SL_APB_DATA_W-1:0] cfg_scrub_interval,

    // Initialization sequencer
    output wire [`SL_APB_DATA_W-1:0] cfg_init_cfg,
    input  wire [`SL_INIT_IDX_W-1:0] init_step_idx,
    output wire [`SL_APB_DATA_W-1:0] init_step_word0,
    output wire [`SL_APB_DATA_W-1:0] init_step_word1,

    // Repair and sparing
    output wire [                `SL_APB_DATA_W-1:0] cfg_rep_cfg,
    output wire [                `SL_APB_DATA_W-1:0] cfg_rep_thresh,
    output wire [                `SL_APB_DATA_W-1:0] cfg_rep_pace,
    output wire [                `SL_APB_DATA_W-1:0] cfg_ppr_cfg,
    output wire [2*`SL_PPR_STEPS*`SL_APB_DATA_W-1:0] cfg_ppr_step,
    output wire                                      rep_req_valid,
    output wire                                      rep_spare_wr,
    output wire                                      rep_ppr_res_wr,
    output wire [                `SL_APB_DATA_W-1:0] rep_wr_data,
    output wire [                               3:0] rep_wr_strb,
    input  wire [                `SL_APB_DATA_W-1:0] rep_status,
    input  wire [                `SL_APB_DATA_W-1:0] rep_current,
    input  wire [                `SL_APB_DATA_W-1:0] rep_result,
    input  wire [                `SL_APB_DATA_W-1:0] rep_cand_row,
    input  wire [                `SL_APB_DATA_W-1:0] rep_cand_bank,
    input  wire [                `SL_APB_DATA_W-1:0] rep_dev_fail,
    input  wire [                `SL_APB_DATA_W-1:0] rep_spare,
    input  wire [                `SL_APB_DATA_W-1:0] rep_ppr_res,
    input  wire [                `SL_APB_DATA_W-1:0] rep_ppr_len,
    input  wire [                `SL_APB_DATA_W-1:0] rep_drops,
    output wire [             `SL_REP_TAB_IDX_W-1:0] rep_tab_idx,
    input  wire [                `SL_APB_DATA_W-1:0] rep_tab_data,

    // Status
    input wire                  phy_ready,
    input wire                  init_busy,
    input wire                  init_done,
    input wire [`SL_NUM_SC-1:0] sr_active,
    input wire [`SL_NUM_SC-1:0] sched_idle,

    // Events
    input  wire                     ev_ce,
    input  wire                     ev_ue,
    input  wire                     ev_misaddr,
    input  wire                     ev_log_ovf,
    input  wire [   `SL_NUM_SC-1:0] ev_rd_unexp,
    input  wire                     ev_scrub_pass,
    input  wire                     ev_swb_drop,
    input  wire [`SL_NUM_PORTS-1:0] ev_decerr,
    input  wire                     ev_rep_row,
    input  wire                     ev_rep_bank,
    input  wire                     ev_rep_dev,
    input  wire                     ev_rep_done,
    input  wire                     ev_rep_refused,
    input  wire                     ev_rep_drop,
    input  wire                     ev_poison,
    output wire                     irq,

    // Error log head
    input  wire [`SL_ERRLOG_CNT_W-1:0] log_count,
    input  wire                        log_ovf,
    input  wire [  `SL_APB_DATA_W-1:0] log_info,
    input  wire [  `SL_APB_DATA_W-1:0] log_addr,
    input  wire [  `SL_APB_DATA_W-1:0] log_synd,
    output wire                        log_pop,
    output wire                        log_ovf_clr,

    // Port counters
    input  wire [`SL_NUM_PORTS*`SL_CNT_W-1:0] port_rd_bytes,
    input  wire [`SL_NUM_PORTS*`SL_CNT_W-1:0] port_wr_bytes,
    input  wire [`SL_NUM_PORTS*`SL_LAT_W-1:0] port_worst_lat,
    input  wire [`SL_NUM_PORTS*`SL_CNT_W-1:0] port_decerr,
    output wire [          `SL_NUM_PORTS-1:0] port_lat_clr,

    // Bank counters, data one cycle after the index
    output wire [          `SL_BANK_W-1:0] bank_cnt_idx,
    input  wire [`SL_NUM_SC*`SL_CNT_W-1:0] bank_act_cnt,
    input  wire [`SL_NUM_SC*`SL_CNT_W-1:0] bank_mit_cnt
);

  localparam DATA_W = `SL_APB_DATA_W;
  localparam WORD_W = `SL_APB_ADDR_W;
  localparam PORTS = `SL_NUM_PORTS;
  localparam FW_REGS = `SL_NUM_PORTS * `SL_FW_WINDOWS;
  localparam STEPS = `SL_INIT_STEPS;
  localparam NUM_TIM = 7;
  localparam NUM_MAP_SEL = 8;
  localparam NUM_HASH = 5;
  localparam NUM_SLOT_REGS = 8;
  localparam NUM_SCHED = 3;
  localparam NUM_RH = 2;
  localparam PPR_WORDS = 2 * `SL_PPR_STEPS;
  localparam REP_TAB_WORDS = (`SL_CSR_REP_ROW0 - `SL_CSR_REP_BANK_CNT0) / 4 +
      `SL_REP_ROWS * (`SL_REP_ROW_STRIDE / 4);

  // Word addresses
  localparam [WORD_W-1:0] W_CTRL = `SL_CSR_CTRL >> 2;
  localparam [WORD_W-1:0] W_STATUS = `SL_CSR_STATUS >> 2;
  localparam [WORD_W-1:0] W_ID = `SL_CSR_ID >> 2;
  localparam [WORD_W-1:0] W_IRQ_STATUS = `SL_CSR_IRQ_STATUS >> 2;
  localparam [WORD_W-1:0] W_IRQ_MASK = `SL_CSR_IRQ_MASK >> 2;
  localparam [WORD_W-1:0] W_FW_COMMIT = `SL_CSR_FW_COMMIT >> 2;
  localparam [WORD_W-1:0] W_QOS_COMMIT = `SL_CSR_QOS_COMMIT >> 2;
  localparam [WORD_W-1:0] W_TIM0 = `SL_CSR_TIM0 >> 2;
  localparam [WORD_W-1:0] W_MAP_CFG = `SL_CSR_MAP_CFG >> 2;
  localparam [WORD_W-1:0] W_MAP_SEL0 = `SL_CSR_MAP_SEL0 >> 2;
  localparam [WORD_W-1:0] W_HASH0 = `SL_CSR_HASH_BG0 >> 2;
  localparam [WORD_W-1:0] W_QOS_CFG = `SL_CSR_QOS_CFG >> 2;
  localparam [WORD_W-1:0] W_QOS_CLASS = `SL_CSR_QOS_CLASS >> 2;
  localparam [WORD_W-1:0] W_QOS_SLOT0 = `SL_CSR_QOS_SLOT0 >> 2;
  localparam [WORD_W-1:0] W_QOS_PORT0 = `SL_CSR_QOS_PORT0 >> 2;
  localparam [WORD_W-1:0] W_QOS_BUCKET0 = `SL_CSR_QOS_BUCKET0 >> 2;
  localparam [WORD_W-1:0] W_SCHED0 = `SL_CSR_SCHED_CFG0 >> 2;
  localparam [WORD_W-1:0] W_REF_CFG = `SL_CSR_REF_CFG >> 2;
  localparam [WORD_W-1:0] W_REF_WINDOW = `SL_CSR_REF_WINDOW >> 2;
  localparam [WORD_W-1:0] W_RH0 = `SL_CSR_RH_CFG0 >> 2;
  localparam [WORD_W-1:0] W_RAS_CFG = `SL_CSR_RAS_CFG >> 2;
  localparam [WORD_W-1:0] W_SCRUB_INTERVAL = `SL_CSR_SCRUB_INTERVAL >> 2;
  localparam [WORD_W-1:0] W_SCRUB_WB_DROPS = `SL_CSR_SCRUB_WB_DROPS >> 2;
  localparam [WORD_W-1:0] W_ERR_CNT_CE = `SL_CSR_ERR_CNT_CE >> 2;
  localparam [WORD_W-1:0] W_ERR_CNT_UE = `SL_CSR_ERR_CNT_UE >> 2;
  localparam [WORD_W-1:0] W_ERR_CNT_MISADDR = `SL_CSR_ERR_CNT_MISADDR >> 2;
  localparam [WORD_W-1:0] W_RD_UNEXP_CNT = `SL_CSR_RD_UNEXP_CNT >> 2;
  localparam [WORD_W-1:0] W_ERRLOG_STATUS = `SL_CSR_ERRLOG_STATUS >> 2;
  localparam [WORD_W-1:0] W_ERRLOG_INFO = `SL_CSR_ERRLOG_INFO >> 2;
  localparam [WORD_W-1:0] W_ERRLOG_ADDR = `SL_CSR_ERRLOG_ADDR >> 2;
  localparam [WORD_W-1:0] W_ERRLOG_SYND = `SL_CSR_ERRLOG_SYND >> 2;
  localparam [WORD_W-1:0] W_ERRLOG_POP = `SL_CSR_ERRLOG_POP >> 2;
  localparam [WORD_W-1:0] W_ERR_CNT_POISON = `SL_CSR_ERR_CNT_POISON >> 2;
  localparam [WORD_W-1:0] W_REP_CFG = `SL_CSR_REP_CFG >> 2;
  localparam [WORD_W-1:0] W_REP_THRESH = `SL_CSR_REP_THRESH >> 2;
  localparam [WORD_W-1:0] W_REP_PACE = `SL_CSR_REP_PACE >> 2;
  localparam [WORD_W-1:0] W_REP_REQ = `SL_CSR_REP_REQ >> 2;
  localparam [WORD_W-1:0] W_REP_STATUS = `SL_CSR_REP_STATUS >> 2;
  localparam [WORD_W-1:0] W_REP_CURRENT = `SL_CSR_REP_CURRENT >> 2;
  localparam [WORD_W-1:0] W_REP_RESULT = `SL_CSR_REP_RESULT >> 2;
  localparam [WORD_W-1:0] W_REP_CAND_ROW = `SL_CSR_REP_CAND_ROW >> 2;
  localparam [WORD_W-1:0] W_REP_CAND_BANK = `SL_CSR_REP_CAND_BANK >> 2;
  localparam [WORD_W-1:0] W_REP_DEV_FAIL = `SL_CSR_REP_DEV_FAIL >> 2;
  localparam [WORD_W-1:0] W_REP_SPARE = `SL_CSR_REP_SPARE >> 2;
  localparam [WORD_W-1:0] W_PPR_RES = `SL_CSR_PPR_RES >> 2;
  localparam [WORD_W-1:0] W_PPR_CFG = `SL_CSR_PPR_CFG >> 2;
  localparam [WORD_W-1:0] W_PPR_LEN = `SL_CSR_PPR_LEN >> 2;
  localparam [WORD_W-1:0] W_REP_DROPS = `SL_CSR_REP_DROPS >> 2;
  localparam [WORD_W-1:0] W_PPR_STEP0 = `SL_CSR_PPR_STEP0 >> 2;
  localparam [WORD_W-1:0] W_REP_TAB0 = `SL_CSR_REP_BANK_CNT0 >> 2;
  localparam [WORD_W-1:0] W_INIT_CFG = `SL_CSR_INIT_CFG >> 2;
  localparam [WORD_W-1:0] W_INIT_STEP0 = `SL_CSR_INIT_STEP0 >> 2;
  localparam [WORD_W-1:0] W_FW0 = `SL_CSR_FW_BASE >> 2;
  localparam [WORD_W-1:0] W_PORT_CNT0 = `SL_CSR_PORT_CNT0 >> 2;
  localparam [WORD_W-1:0] W_BANK_ACT0 = `SL_CSR_BANK_ACT0 >> 2;
  localparam [WORD_W-1:0] W_BANK_MIT0 = `SL_CSR_BANK_MIT0 >> 2;

  localparam FW_WORDS = PORTS * (`SL_FW_PORT_STRIDE >> 2);
  localparam STEP_WORDS = STEPS * (`SL_INIT_STEP_STRIDE >> 2);
  localparam PORT_CNT_WORDS = PORTS * (`SL_PORT_CNT_STRIDE >> 2);
  localparam BANK_WORDS = `SL_NUM_SC * `SL_NUM_BANKS;

  // Writable bits, every other bit reads 0
  localparam [DATA_W-1:0] IRQ_MASK_BITS = (1 << `SL_IRQ_W) - 1;
  localparam [DATA_W-1:0] TIM4_MASK = 32'hFFFF_00FF;
  localparam [DATA_W-1:0] TIM6_MASK = 32'h0000_FFFF;
  localparam [DATA_W-1:0] MAP_CFG_MASK = 32'h0000_711F;
  localparam [DATA_W-1:0] MAP_SEL_MASK = 32'h3F3F_3F3F;
  localparam [DATA_W-1:0] HASH_MASK = (1 << `SL_HASH_W) - 1;
  localparam [DATA_W-1:0] FW_BASE_MASK = 32'hCFFF_FFFF;
  localparam [DATA_W-1:0] FW_LIMIT_MASK = 32'h0FFF_FFFF;
  localparam [DATA_W-1:0] QOS_CFG_MASK = 32'hFFFF_7F7F;
  localparam [DATA_W-1:0] QOS_CLASS_MASK = (1 << PORTS) - 1;
  localparam [DATA_W-1:0] QOS_PORT_MASK = 32'h773F_7FFF;
  localparam [DATA_W-1:0] QOS_BUCKET_MASK = 32'h00FF_01FF;
  localparam [DATA_W-1:0] SCHED0_MASK = 32'h003F_3F3F;
  localparam [DATA_W-1:0] SCHED1_MASK = 32'h0FFF_0FFF;
  localparam [DATA_W-1:0] SCHED2_MASK = 32'h0000_0FFF;
  localparam [DATA_W-1:0] REF_CFG_MASK = 32'h0000_0FF3;
  localparam [DATA_W-1:0] REF_WINDOW_MASK = 32'h0000_FFFF;
  localparam [DATA_W-1:0] RH0_MASK = 32'h03FF_3FF1;
  localparam [DATA_W-1:0] RAS_CFG_MASK = 32'h0000_0007;
  localparam [DATA_W-1:0] SCRUB_INTERVAL_MASK = (1 << `SL_SCRUB_INTERVAL_W) - 1;
  localparam [DATA_W-1:0] INIT_CFG_MASK = 32'h0000_003F;
  localparam [DATA_W-1:0] STEP0_MASK = 32'hFFFF_013F;
  localparam [DATA_W-1:0] STEP1_MASK = 32'h0000_FFFF;
  localparam [DATA_W-1:0] REP_CFG_MASK = 32'h0000_0003;
  localparam [DATA_W-1:0] REP_THRESH_MASK = 32'h000F_0FFF;
  localparam [DATA_W-1:0] REP_PACE_MASK = 32'h0000_FFFF;
  localparam [DATA_W-1:0] PPR_CFG_MASK = 32'h0000_000F;
  localparam [DATA_W-1:0] PPR_CMD_MASK = 32'hFFFF_000F;
  localparam [DATA_W-1:0] PPR_WAIT_MASK = 32'hFFFF_FFFF;


  function [DATA_W-1:0] tim_reset;
    input integer index;
    case (index)
      0: tim_reset = `SL_TIM0_RESET;
      1: tim_reset = `SL_TIM1_RESET;
      2: tim_reset = `SL_TIM2_RESET;
      3: tim_reset = `SL_TIM3_RESET;
      4: tim_reset = `SL_TIM4_RESET;
      5: tim_reset = `SL_TIM5_RESET;
      default: tim_reset = `SL_TIM6_RESET;
    endcase
  endfunction

  function [DATA_W-1:0] tim_mask;
    input [2:0] index;
    case (index)
      4: tim_mask = TIM4_MASK;
      6: tim_mask = TIM6_MASK;
      default: tim_mask = {DATA_W{1'b1}};
    endcase
  endfunction

  function [DATA_W-1:0] map_sel_reset;
    input integer index;
    case (index)
      0: map_sel_reset = `SL_MAP_SEL0_RESET;
      1: map_sel_reset = `SL_MAP_SEL1_RESET;
      2: map_sel_reset = `SL_MAP_SEL2_RESET;
      3: map_sel_reset = `SL_MAP_SEL3_RESET;
      4: map_sel_reset = `SL_MAP_SEL4_RESET;
      5: map_sel_reset = `SL_MAP_SEL5_RESET;
      6: map_sel_reset = `SL_MAP_SEL6_RESET;
      default: map_sel_reset = `SL_MAP_SEL7_RESET;
    endcase
  endfunction

  function [DATA_W-1:0] sched_reset;
    input integer index;
    case (index)
      0: sched_reset = `SL_SCHED_CFG0_RESET;
      1: sched_reset = `SL_SCHED_CFG1_RESET;
      default: sched_reset = `SL_SCHED_CFG2_RESET;
    endcase
  endfunction

  function [DATA_W-1:0] sched_mask;
    input [1:0] index;
    case (index)
      0: sched_mask = SCHED0_MASK;
      1: sched_mask = SCHED1_MASK;
      default: sched_mask = SCHED2_MASK;
    endcase
  endfunction

  // APB handshake
  reg  read_wait_reg;
  wire access = s_apb_psel & s_apb_penable;
  wire write_access = access & s_apb_pwrite;
  wire read_first = access & ~s_apb_pwrite & ~read_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) read_wait_reg <= 1'b0;
    else read_wait_reg <= read_first;
  end

  // Ready is gated by reset because the write path answers combinationally
  assign s_apb_pready = rst_n & access & (s_apb_pwrite | read_wait_reg);

  // Address decode from the setup cycle. APB4 holds paddr from setup to the end
  // of the access, so the address is registered in setup and the decode and the
  // read mux get a whole cycle from a register.
  reg [`SL_APB_ADDR_W-1:0] addr_reg;

  always @(posedge clk) begin
    if (s_apb_psel && !s_apb_penable) addr_reg <= s_apb_paddr;
  end

  wire [WORD_W-1:0] word = {2'b00, addr_reg[`SL_APB_ADDR_W-1:2]};
  wire aligned = (addr_reg[1:0] == 2'b00);

  function below;
    input [WORD_W-1:0] offset;
    input integer count;
    below = $signed({16'd0, offset}) < count;
  endfunction

  function is_index;
    input [WORD_W-1:0] offset;
    input integer index;
    is_index = $signed({16'd0, offset}) == index;
  endfunction

  wire [WORD_W-1:0] tim_offset = word - W_TIM0;
  wire [WORD_W-1:0] map_sel_offset = word - W_MAP_SEL0;
  wire [WORD_W-1:0] hash_offset = word - W_HASH0;
  wire [WORD_W-1:0] slot_offset = word - W_QOS_SLOT0;
  wire [WORD_W-1:0] qos_port_offset = word - W_QOS_PORT0;
  wire [WORD_W-1:0] bucket_offset = word - W_QOS_BUCKET0;
  wire [WORD_W-1:0] sched_offset = word - W_SCHED0;
  wire [WORD_W-1:0] rh_offset = word - W_RH0;
  wire [WORD_W-1:0] fw_offset = word - W_FW0;
  wire [WORD_W-1:0] step_offset = word - W_INIT_STEP0;
  wire [WORD_W-1:0] port_cnt_offset = word - W_PORT_CNT0;
  wire [WORD_W-1:0] bank_offset = word - W_BANK_ACT0;
  wire [WORD_W-1:0] mit_offset = word - W_BANK_MIT0;
  wire [WORD_W-1:0] ppr_step_offset = word - W_PPR_STEP0;
  wire [WORD_W-1:0] rep_tab_offset = word - W_REP_TAB0;

  wire hit_tim = below(tim_offset, NUM_TIM);
  wire hit_map_sel = below(map_sel_offset, NUM_MAP_SEL);
  wire hit_hash = below(hash_offset, NUM_HASH);
  wire hit_slot = below(slot_offset, NUM_SLOT_REGS);
  wire hit_qos_port = below(qos_port_offset, PORTS);
  wire hit_bucket = below(bucket_offset, PORTS);
  wire hit_sched = below(sched_offset, NUM_SCHED);
  wire hit_rh = below(rh_offset, NUM_RH);
  wire hit_fw = below(fw_offset, FW_WORDS);
  wire hit_step = below(step_offset, STEP_WORDS);
  wire hit_port_cnt = below(port_cnt_offset, PORT_CNT_WORDS);
  wire hit_bank_act = below(bank_offset, BANK_WORDS);
  wire hit_bank_mit = below(mit_offset, BANK_WORDS);
  wire hit_ppr_step = below(ppr_step_offset, PPR_WORDS);
  wire hit_rep_tab = below(rep_tab_offset, REP_TAB_WORDS);

  // Firewall word {port, window, limit}, step word {step, word}, counter word {port, counter}
  wire fw_is_limit = fw_offset[0];
  wire [`SL_INIT_IDX_W-1:0] step_index = step_offset[5:1];
  wire step_is_wait = step_offset[0];
  wire [2:0] cnt_port = port_cnt_offset[4:2];
  wire [1:0] cnt_kind = port_cnt_offset[1:0];
  localparam [WORD_W-1:0] CNT_RD_BYTES_WORD = `SL_PORT_CNT_RD_BYTES >> 2;
  localparam [1:0] CNT_RD_BYTES = CNT_RD_BYTES_WORD[1:0];
  localparam [WORD_W-1:0] CNT_WR_BYTES_WORD = `SL_PORT_CNT_WR_BYTES >> 2;
  localparam [1:0] CNT_WR_BYTES = CNT_WR_BYTES_WORD[1:0];
  localparam [WORD_W-1:0] CNT_WORST_LAT_WORD = `SL_PORT_CNT_WORST_LAT >> 2;
  localparam [1:0] CNT_WORST_LAT = CNT_WORST_LAT_WORD[1:0];
  wire bank_sc = bank_offset[`SL_BANK_W];

  wire hit_single =
      word == W_CTRL || word == W_STATUS || word == W_ID || word == W_IRQ_STATUS ||
      word == W_IRQ_MASK || word == W_FW_COMMIT || word == W_QOS_COMMIT ||
      word == W_MAP_CFG || word == W_QOS_CFG || word == W_QOS_CLASS || word == W_REF_CFG ||
      word == W_REF_WINDOW || word == W_RAS_CFG || word == W_SCRUB_INTERVAL ||
      word == W_SCRUB_WB_DROPS || word == W_ERR_CNT_CE || word == W_ERR_CNT_UE ||
      word == W_ERR_CNT_MISADDR || word == W_RD_UNEXP_CNT || word == W_ERRLOG_STATUS ||
      word == W_ERRLOG_INFO || word == W_ERRLOG_ADDR || word == W_ERRLOG_SYND ||
      word == W_ERRLOG_POP || word == W_INIT_CFG || word == W_ERR_CNT_POISON ||
      word == W_REP_CFG || word == W_REP_THRESH || word == W_REP_PACE || word == W_REP_REQ ||
      word == W_REP_STATUS || word == W_REP_CURRENT || word == W_REP_RESULT ||
      word == W_REP_CAND_ROW || word == W_REP_CAND_BANK || word == W_REP_DEV_FAIL ||
      word == W_REP_SPARE || word == W_PPR_RES || word == W_PPR_CFG || word == W_PPR_LEN ||
      word == W_REP_DROPS;

  wire mapped = aligned & (hit_single | hit_tim | hit_map_sel | hit_hash | hit_slot |
                           hit_qos_port | hit_bucket | hit_sched | hit_rh | hit_fw | hit_step |
                           hit_port_cnt | hit_bank_act | hit_bank_mit | hit_ppr_step |
                           hit_rep_tab);

  wire read_only =
      word == W_STATUS || word == W_ID || word == W_SCRUB_WB_DROPS || word == W_ERR_CNT_CE ||
      word == W_ERR_CNT_UE || word == W_ERR_CNT_MISADDR || word == W_RD_UNEXP_CNT ||
      word == W_ERRLOG_INFO || word == W_ERRLOG_ADDR || word == W_ERRLOG_SYND ||
      (hit_port_cnt && cnt_kind != CNT_WORST_LAT) || hit_bank_act || hit_bank_mit ||
      word == W_ERR_CNT_POISON || word == W_REP_STATUS || word == W_REP_CURRENT ||
      word == W_REP_RESULT || word == W_REP_CAND_ROW || word == W_REP_CAND_BANK ||
      word == W_REP_DEV_FAIL || word == W_PPR_LEN || word == W_REP_DROPS || hit_rep_tab;

  wire lock_enable = hit_tim | word == W_MAP_CFG | hit_map_sel | hit_hash | word == W_REP_SPARE;
  wire lock_init = word == W_INIT_CFG | hit_step;
  wire lock_repair = word == W_PPR_CFG | hit_ppr_step;

  // Write data under the byte strobes
  wire [DATA_W-1:0] strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  wire [DATA_W-1:0] write_bits = s_apb_pwdata & strobe_mask;

  function [DATA_W-1:0] merge;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] mask;
    merge = ((old_value & ~strobe_mask) | write_bits) & mask;
  endfunction

  // Control register rules
  reg enable_reg;
  reg sr_req_reg;
  reg init_start_reg;
  wire new_enable = s_apb_pstrb[0] ? s_apb_pwdata[`SL_CTRL_ENABLE] : enable_reg;
  wire new_start = s_apb_pstrb[0] & s_apb_pwdata[`SL_CTRL_INIT_START];
  wire new_sr_req = s_apb_pstrb[0] ? s_apb_pwdata[`SL_CTRL_SR_REQ] : sr_req_reg;
  wire init_active = init_busy | init_start_reg;
  wire ctrl_refused = (new_start & (enable_reg | new_enable | ~phy_ready | init_active)) |
                      (new_enable & init_active);

  wire write_error = ~mapped | read_only | (lock_enable & enable_reg) |
                     (lock_init & (enable_reg | init_active)) |
                     (lock_repair & rep_status[`SL_REP_STATUS_BUSY]) |
                     (word == W_CTRL & ctrl_refused);
  wire write_fire = write_access & rst_n & ~write_error;

  function write_to;
    input [WORD_W-1:0] target;
    write_to = write_fire && word == target;
  endfunction

  // Plain configuration registers
  reg [DATA_W-1:0] tim_reg            [      0:NUM_TIM-1];
  reg [DATA_W-1:0] map_cfg_reg;
  reg [DATA_W-1:0] map_sel_reg        [  0:NUM_MAP_SEL-1];
  reg [DATA_W-1:0] hash_reg           [     0:NUM_HASH-1];
  reg [DATA_W-1:0] qos_cfg_reg;
  reg [DATA_W-1:0] qos_class_reg;
  reg [DATA_W-1:0] qos_slot_reg       [0:NUM_SLOT_REGS-1];
  reg [DATA_W-1:0] qos_port_reg       [        0:PORTS-1];
  reg [DATA_W-1:0] qos_bucket_reg     [        0:PORTS-1];
  reg [DATA_W-1:0] sched_reg          [    0:NUM_SCHED-1];
  reg [DATA_W-1:0] ref_cfg_reg;
  reg [DATA_W-1:0] ref_window_reg;
  reg [DATA_W-1:0] rh_reg             [       0:NUM_RH-1];
  reg [DATA_W-1:0] ras_cfg_reg;
  reg [DATA_W-1:0] scrub_interval_reg;
  reg [DATA_W-1:0] irq_mask_reg;
  reg [DATA_W-1:0] init_cfg_reg;
  reg [DATA_W-1:0] fw_base_reg        [      0:FW_REGS-1];
  reg [DATA_W-1:0] fw_limit_reg       [      0:FW_REGS-1];
  reg [DATA_W-1:0] step_word0_reg     [        0:STEPS-1];
  reg [DATA_W-1:0] step_word1_reg     [        0:STEPS-1];
  reg [DATA_W-1:0] rep_cfg_reg;
  reg [DATA_W-1:0] rep_thresh_reg;
  reg [DATA_W-1:0] rep_pace_reg;
  reg [DATA_W-1:0] ppr_cfg_reg;
  reg [DATA_W-1:0] ppr_step_reg       [    0:PPR_WORDS-1];

  always @(posedge clk) begin : p_config
    integer i;
    if (!rst_n) begin
      for (i = 0; i < NUM_TIM; i = i + 1) tim_reg[i] <= tim_reset(i);
      map_cfg_reg <= `SL_MAP_CFG_RESET;
      for (i = 0; i < NUM_MAP_SEL; i = i + 1) map_sel_reg[i] <= map_sel_reset(i);
      for (i = 0; i < NUM_HASH; i = i + 1) hash_reg[i] <= {DATA_W{1'b0}};
      qos_cfg_reg   <= `SL_QOS_CFG_RESET;
      qos_class_reg <= `SL_QOS_CLASS_RESET;
      for (i = 0; i < NUM_SLOT_REGS; i = i + 1) qos_slot_reg[i] <= `SL_QOS_SLOT_RESET;
      for (i = 0; i < PORTS; i = i + 1) begin
        qos_port_reg[i]   <= `SL_QOS_PORT_RESET;
        qos_bucket_reg[i] <= `SL_QOS_BUCKET_RESET;
      end
      for (i = 0; i < NUM_SCHED; i = i + 1) sched_reg[i] <= sched_reset(i);
      ref_cfg_reg        <= `SL_REF_CFG_RESET;
      ref_window_reg     <= `SL_REF_WINDOW_RESET;
      rh_reg[0]          <= `SL_RH_CFG0_RESET;
      rh_reg[1]          <= `SL_RH_CFG1_RESET;
      ras_cfg_reg        <= `SL_RAS_CFG_RESET;
      scrub_interval_reg <= `SL_SCRUB_INTERVAL_RESET;
      irq_mask_reg       <= {DATA_W{1'b0}};
      init_cfg_reg       <= {DATA_W{1'b0}};
      // Window 0 of every port opens the whole space for both directions
      for (i = 0; i < FW_REGS; i = i + 1) begin
        fw_base_reg[i]  <= (i % `SL_FW_WINDOWS == 0) ? `SL_FW_BASE0_RESET : {DATA_W{1'b0}};
        fw_limit_reg[i] <= (i % `SL_FW_WINDOWS == 0) ? `SL_FW_LIMIT0_RESET : {DATA_W{1'b0}};
      end
      for (i = 0; i < STEPS; i = i + 1) begin
        step_word0_reg[i] <= {DATA_W{1'b0}};
        step_word1_reg[i] <= {DATA_W{1'b0}};
      end
      rep_cfg_reg    <= `SL_REP_CFG_RESET;
      rep_thresh_reg <= `SL_REP_THRESH_RESET;
      rep_pace_reg   <= `SL_REP_PACE_RESET;
      ppr_cfg_reg    <= {DATA_W{1'b0}};
      for (i = 0; i < PPR_WORDS; i = i + 1) ppr_step_reg[i] <= {DATA_W{1'b0}};
    end else if (write_fire) begin
      for (i = 0; i < NUM_TIM; i = i + 1) begin
        if (hit_tim && is_index(tim_offset, i)) tim_reg[i] <= merge(tim_reg[i], tim_mask(i[2:0]));
      end
      if (word == W_MAP_CFG) map_cfg_reg <= merge(map_cfg_reg, MAP_CFG_MASK);
      if (hit_map_sel)
        map_sel_reg[map_sel_offset[2:0]] <= merge(map_sel_reg[map_sel_offset[2:0]], MAP_SEL_MASK);
      for (i = 0; i < NUM_HASH; i = i + 1) begin
        if (hit_hash && is_index(hash_offset, i)) hash_reg[i] <= merge(hash_reg[i], HASH_MASK);
      end
      if (word == W_QOS_CFG) qos_cfg_reg <= merge(qos_cfg_reg, QOS_CFG_MASK);
      if (word == W_QOS_CLASS) qos_class_reg <= merge(qos_class_reg, QOS_CLASS_MASK);
      if (hit_slot)
        qos_slot_reg[slot_offset[2:0]] <= merge(qos_slot_reg[slot_offset[2:0]], {DATA_W{1'b1}});
      for (i = 0; i < PORTS; i = i + 1) begin
        if (hit_qos_port && is_index(qos_port_offset, i))
          qos_port_reg[i] <= merge(qos_port_reg[i], QOS_PORT_MASK);
        if (hit_bucket && is_index(bucket_offset, i))
          qos_bucket_reg[i] <= merge(qos_bucket_reg[i], QOS_BUCKET_MASK);
      end
      for (i = 0; i < NUM_SCHED; i = i + 1) begin
        if (hit_sched && is_index(sched_offset, i))
          sched_reg[i] <= merge(sched_reg[i], sched_mask(i[1:0]));
      end
      if (word == W_REF_CFG) ref_cfg_reg <= merge(ref_cfg_reg, REF_CFG_MASK);
      if (word == W_REF_WINDOW) ref_window_reg <= merge(ref_window_reg, REF_WINDOW_MASK);
      if (hit_rh)
        rh_reg[rh_offset[0]] <= merge(
            rh_reg[rh_offset[0]], rh_offset[0] ? {DATA_W{1'b1}} : RH0_MASK
        );
      if (word == W_RAS_CFG) ras_cfg_reg <= merge(ras_cfg_reg, RAS_CFG_MASK);
      if (word == W_SCRUB_INTERVAL)
        scrub_interval_reg <= merge(scrub_interval_reg, SCRUB_INTERVAL_MASK);
      if (word == W_IRQ_MASK) irq_mask_reg <= merge(irq_mask_reg, IRQ_MASK_BITS);
      if (word == W_INIT_CFG) init_cfg_reg <= merge(init_cfg_reg, INIT_CFG_MASK);
      for (i = 0; i < FW_REGS; i = i + 1) begin
        if (hit_fw && is_index(fw_offset >> 1, i) && !fw_is_limit)
          fw_base_reg[i] <= merge(fw_base_reg[i], FW_BASE_MASK);
        if (hit_fw && is_index(fw_offset >> 1, i) && fw_is_limit)
          fw_limit_reg[i] <= merge(fw_limit_reg[i], FW_LIMIT_MASK);
      end
      if (hit_step && !step_is_wait)
        step_word0_reg[step_index] <= merge(step_word0_reg[step_index], STEP0_MASK);
      if (hit_step && step_is_wait)
        step_word1_reg[step_index] <= merge(step_word1_reg[step_index], STEP1_MASK);
      if (word == W_REP_CFG) rep_cfg_reg <= merge(rep_cfg_reg, REP_CFG_MASK);
      if (word == W_REP_THRESH) rep_thresh_reg <= merge(rep_thresh_reg, REP_THRESH_MASK);
      if (word == W_REP_PACE) rep_pace_reg <= merge(rep_pace_reg, REP_PACE_MASK);
      if (word == W_PPR_CFG) ppr_cfg_reg <= merge(ppr_cfg_reg, PPR_CFG_MASK);
      for (i = 0; i < PPR_WORDS; i = i + 1) begin
        if (hit_ppr_step && is_index(ppr_step_offset, i))
          ppr_step_reg[i] <= merge(ppr_step_reg[i], (i % 2 == 1) ? PPR_WAIT_MASK : PPR_CMD_MASK);
      end
    end
  end

  // Writes that sl_repair carries out, passed on with their strobes
  reg              rep_req_reg;
  reg              rep_spare_wr_reg;
  reg              rep_ppr_res_wr_reg;
  reg [DATA_W-1:0] rep_wr_data_reg;
  reg [       3:0] rep_wr_strb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rep_req_reg        <= 1'b0;
      rep_spare_wr_reg   <= 1'b0;
      rep_ppr_res_wr_reg <= 1'b0;
      rep_wr_data_reg    <= {DATA_W{1'b0}};
      rep_wr_strb_reg    <= 4'd0;
    end else begin
      rep_req_reg        <= write_to(W_REP_REQ);
      rep_spare_wr_reg   <= write_to(W_REP_SPARE);
      rep_ppr_res_wr_reg <= write_to(W_PPR_RES);
      if (write_to(W_REP_REQ) || write_to(W_REP_SPARE) || write_to(W_PPR_RES)) begin
        rep_wr_data_reg <= write_bits;
        rep_wr_strb_reg <= s_apb_pstrb;
      end
    end
  end

  // Control, commits and pulses
  reg [PORTS-1:0] fw_pending_reg;
  reg             qos_pending_reg;
  reg             log_pop_reg;
  reg             log_ovf_clr_reg;
  reg [PORTS-1:0] lat_clr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg      <= 1'b0;
      sr_req_reg      <= 1'b0;
      init_start_reg  <= 1'b0;
      fw_pending_reg  <= {PORTS{1'b0}};
      qos_pending_reg <= 1'b0;
      log_pop_reg     <= 1'b0;
      log_ovf_clr_reg <= 1'b0;
      lat_clr_reg     <= {PORTS{1'b0}};
    end else begin
      if (write_to(W_CTRL)) begin
        enable_reg <= new_enable;
        sr_req_reg <= new_sr_req;
      end
      init_start_reg <= write_to(W_CTRL) & new_start;

      // A commit written in the cycle of the ack stays pending
      fw_pending_reg <= (fw_pending_reg & ~fw_commit_ack) | (write_to(
          W_FW_COMMIT
      ) ? write_bits[PORTS-1:0] : {PORTS{1'b0}});
      qos_pending_reg <= (qos_pending_reg & ~qos_commit_ack) | (write_to(
          W_QOS_COMMIT
      ) & write_bits[0]);

      log_pop_reg <= write_to(W_ERRLOG_POP) & write_bits[0];
      log_ovf_clr_reg <= write_to(W_ERRLOG_STATUS) & write_bits[`SL_ERRLOG_STATUS_OVF];
      lat_clr_reg <= (write_fire && hit_port_cnt) ? ({{(PORTS - 1) {1'b0}}, 1'b1} << cnt_port) : {PORTS{1'b0}};
    end
  end

  // Interrupts, an event wins over a clear in the same cycle
  reg                  init_done_q;
  reg  [`SL_IRQ_W-1:0] irq_status_reg;
  reg                  irq_reg;
  wire [`SL_IRQ_W-1:0] irq_set;

  assign irq_set[`SL_IRQ_CE]          = ev_ce;
  assign irq_set[`SL_IRQ_UE]          = ev_ue;
  assign irq_set[`SL_IRQ_MISADDR]     = ev_misaddr;
  assign irq_set[`SL_IRQ_LOG_OVF]     = ev_log_ovf;
  assign irq_set[`SL_IRQ_INIT_DONE]   = init_done & ~init_done_q;
  assign irq_set[`SL_IRQ_RD_UNEXP]    = |ev_rd_unexp;
  assign irq_set[`SL_IRQ_SCRUB_PASS]  = ev_scrub_pass;
  assign irq_set[`SL_IRQ_DECERR]      = |ev_decerr;
  assign irq_set[`SL_IRQ_REP_ROW]     = ev_rep_row;
  assign irq_set[`SL_IRQ_REP_BANK]    = ev_rep_bank;
  assign irq_set[`SL_IRQ_REP_DEV]     = ev_rep_dev;
  assign irq_set[`SL_IRQ_REP_DONE]    = ev_rep_done;
  assign irq_set[`SL_IRQ_REP_REFUSED] = ev_rep_refused;
  assign irq_set[`SL_IRQ_REP_DROP]    = ev_rep_drop;
  assign irq_set[`SL_IRQ_POISON]      = ev_poison;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_q    <= 1'b0;
      irq_status_reg <= {`SL_IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      init_done_q <= init_done;
      irq_status_reg <= (irq_status_reg & ~(write_to(
          W_IRQ_STATUS
      ) ? write_bits[`SL_IRQ_W-1:0] : {`SL_IRQ_W{1'b0}})) | irq_set;
      irq_reg <= |(irq_status_reg & irq_mask_reg[`SL_IRQ_W-1:0]);
    end
  end

  // Event counters, wrapping
  reg [`SL_CNT_W-1:0] ce_cnt_reg;
  reg [`SL_CNT_W-1:0] ue_cnt_reg;
  reg [`SL_CNT_W-1:0] misaddr_cnt_reg;
  reg [`SL_CNT_W-1:0] rd_unexp_cnt_reg;
  reg [`SL_CNT_W-1:0] swb_drop_cnt_reg;
  reg [`SL_CNT_W-1:0] poison_cnt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ce_cnt_reg       <= {`SL_CNT_W{1'b0}};
      ue_cnt_reg       <= {`SL_CNT_W{1'b0}};
      misaddr_cnt_reg  <= {`SL_CNT_W{1'b0}};
      rd_unexp_cnt_reg <= {`SL_CNT_W{1'b0}};
      swb_drop_cnt_reg <= {`SL_CNT_W{1'b0}};
      poison_cnt_reg   <= {`SL_CNT_W{1'b0}};
    end else begin
      ce_cnt_reg <= ce_cnt_reg + {{(`SL_CNT_W - 1) {1'b0}}, ev_ce};
      ue_cnt_reg <= ue_cnt_reg + {{(`SL_CNT_W - 1) {1'b0}}, ev_ue};
      misaddr_cnt_reg <= misaddr_cnt_reg + {{(`SL_CNT_W - 1) {1'b0}}, ev_misaddr};
      rd_unexp_cnt_reg <= rd_unexp_cnt_reg + {{(`SL_CNT_W - 1) {1'b0}}, ev_rd_unexp[0]} +
                          {{(`SL_CNT_W - 1) {1'b0}}, ev_rd_unexp[1]};
      swb_drop_cnt_reg <= swb_drop_cnt_reg + {{(`SL_CNT_W - 1) {1'b0}}, ev_swb_drop};
      poison_cnt_reg <= poison_cnt_reg + {{(`SL_CNT_W - 1) {1'b0}}, ev_poison};
    end
  end

  // Read mux
  //
  // The selects are exclusive, so the mux ORs the selected words rather than
  // overriding in order, which keeps it a balanced tree instead of a chain.
  reg [DATA_W-1:0] read_value;

  always @(*) begin : p_read
    integer i;
    read_value = {DATA_W{1'b0}};
    if (word == W_CTRL) begin
      read_value[`SL_CTRL_ENABLE] = read_value[`SL_CTRL_ENABLE] | enable_reg;
      read_value[`SL_CTRL_SR_REQ] = read_value[`SL_CTRL_SR_REQ] | sr_req_reg;
    end
    if (word == W_STATUS) begin
      read_value[`SL_STATUS_INIT_DONE]   = read_value[`SL_STATUS_INIT_DONE] | init_done;
      read_value[`SL_STATUS_INIT_BUSY]   = read_value[`SL_STATUS_INIT_BUSY] | init_busy;
      read_value[`SL_STATUS_PHY_READY]   = read_value[`SL_STATUS_PHY_READY] | phy_ready;
      read_value[`SL_STATUS_SR_ACTIVE0]  = read_value[`SL_STATUS_SR_ACTIVE0] | sr_active[0];
      read_value[`SL_STATUS_SR_ACTIVE1]  = read_value[`SL_STATUS_SR_ACTIVE1] | sr_active[1];
      read_value[`SL_STATUS_IDLE]        = read_value[`SL_STATUS_IDLE] | &sched_idle;
      read_value[`SL_STATUS_QOS_PENDING] = read_value[`SL_STATUS_QOS_PENDING] | qos_pending_reg;
      read_value[`SL_STATUS_FW_PENDING]  = read_value[`SL_STATUS_FW_PENDING] | fw_pending_reg;
    end
    if (word == W_ID) read_value = read_value | `SL_ID_VALUE;
    if (word == W_IRQ_STATUS)
      read_value[`SL_IRQ_W-1:0] = read_value[`SL_IRQ_W-1:0] | irq_status_reg;
    if (word == W_IRQ_MASK) read_value = read_value | irq_mask_reg;
    if (word == W_FW_COMMIT) read_value[PORTS-1:0] = read_value[PORTS-1:0] | fw_pending_reg;
    if (word == W_QOS_COMMIT) read_value[0] = read_value[0] | qos_pending_reg;
    for (i = 0; i < NUM_TIM; i = i + 1) begin
      if (hit_tim && is_index(tim_offset, i)) read_value = read_value | tim_reg[i];
    end
    if (word == W_MAP_CFG) read_value = read_value | map_cfg_reg;
    if (hit_map_sel) read_value = read_value | map_sel_reg[map_sel_offset[2:0]];
    for (i = 0; i < NUM_HASH; i = i + 1) begin
      if (hit_hash && is_index(hash_offset, i)) read_value = read_value | hash_reg[i];
    end
    if (word == W_QOS_CFG) read_value = read_value | qos_cfg_reg;
    if (word == W_QOS_CLASS) read_value = read_value | qos_class_reg;
    if (hit_slot) read_value = read_value | qos_slot_reg[slot_offset[2:0]];
    for (i = 0; i < PORTS; i = i + 1) begin
      if (hit_qos_port && is_index(qos_port_offset, i)) read_value = read_value | qos_port_reg[i];
      if (hit_bucket && is_index(bucket_offset, i)) read_value = read_value | qos_bucket_reg[i];
    end
    for (i = 0; i < NUM_SCHED; i = i + 1) begin
      if (hit_sched && is_index(sched_offset, i)) read_value = read_value | sched_reg[i];
    end
    if (word == W_REF_CFG) read_value = read_value | ref_cfg_reg;
    if (word == W_REF_WINDOW) read_value = read_value | ref_window_reg;
    if (hit_rh) read_value = read_value | rh_reg[rh_offset[0]];
    if (word == W_RAS_CFG) read_value = read_value | ras_cfg_reg;
    if (word == W_SCRUB_INTERVAL) read_value = read_value | scrub_interval_reg;
    if (word == W_SCRUB_WB_DROPS) read_value = read_value | swb_drop_cnt_reg;
    if (word == W_ERR_CNT_CE) read_value = read_value | ce_cnt_reg;
    if (word == W_ERR_CNT_UE) read_value = read_value | ue_cnt_reg;
    if (word == W_ERR_CNT_MISADDR) read_value = read_value | misaddr_cnt_reg;
    if (word == W_RD_UNEXP_CNT) read_value = read_value | rd_unexp_cnt_reg;
    if (word == W_ERRLOG_STATUS) begin
      read_value[`SL_ERRLOG_STATUS_COUNT] = read_value[`SL_ERRLOG_STATUS_COUNT] | log_count;
      read_value[`SL_ERRLOG_STATUS_OVF]   = read_value[`SL_ERRLOG_STATUS_OVF] | log_ovf;
    end
    if (word == W_ERRLOG_INFO) read_value = read_value | log_info;
    if (word == W_ERRLOG_ADDR) read_value = read_value | log_addr;
    if (word == W_ERRLOG_SYND) read_value = read_value | log_synd;
    if (word == W_INIT_CFG) read_value = read_value | init_cfg_reg;
    for (i = 0; i < FW_REGS; i = i + 1) begin
      if (hit_fw && is_index(fw_offset >> 1, i))
        read_value = read_value | (fw_is_limit ? fw_limit_reg[i] : fw_base_reg[i]);
    end
    if (hit_step)
      read_value = read_value | (step_is_wait ? step_word1_reg[step_index] : step_word0_reg[step_index]);
    for (i = 0; i < PORTS; i = i + 1) begin
      if (hit_port_cnt && is_index(port_cnt_offset >> 2, i)) begin
        case (cnt_kind)
          CNT_RD_BYTES: read_value = read_value | port_rd_bytes[i*`SL_CNT_W+:`SL_CNT_W];
          CNT_WR_BYTES: read_value = read_value | port_wr_bytes[i*`SL_CNT_W+:`SL_CNT_W];
          CNT_WORST_LAT:
          read_value[`SL_LAT_W-1:0] = read_value[`SL_LAT_W-1:0] | port_worst_lat[i*`SL_LAT_W+:`SL_LAT_W];
          default: read_value = read_value | port_decerr[i*`SL_CNT_W+:`SL_CNT_W];
        endcase
      end
    end
    if (hit_bank_act) read_value = read_value | bank_act_cnt[bank_sc*`SL_CNT_W+:`SL_CNT_W];
    if (hit_bank_mit) read_value = read_value | bank_mit_cnt[bank_sc*`SL_CNT_W+:`SL_CNT_W];
    if (word == W_ERR_CNT_POISON) read_value = read_value | poison_cnt_reg;
    if (word == W_REP_CFG) read_value = read_value | rep_cfg_reg;
    if (word == W_REP_THRESH) read_value = read_value | rep_thresh_reg;
    if (word == W_REP_PACE) read_value = read_value | rep_pace_reg;
    if (word == W_REP_STATUS) read_value = read_value | rep_status;
    if (word == W_REP_CURRENT) read_value = read_value | rep_current;
    if (word == W_REP_RESULT) read_value = read_value | rep_result;
    if (word == W_REP_CAND_ROW) read_value = read_value | rep_cand_row;
    if (word == W_REP_CAND_BANK) read_value = read_value | rep_cand_bank;
    if (word == W_REP_DEV_FAIL) read_value = read_value | rep_dev_fail;
    if (word == W_REP_SPARE) read_value = read_value | rep_spare;
    if (word == W_PPR_RES) read_value = read_value | rep_ppr_res;
    if (word == W_PPR_CFG) read_value = read_value | ppr_cfg_reg;
    if (word == W_PPR_LEN) read_value = read_value | rep_ppr_len;
    if (word == W_REP_DROPS) read_value = read_value | rep_drops;
    for (i = 0; i < PPR_WORDS; i = i + 1) begin
      if (hit_ppr_step && is_index(ppr_step_offset, i)) read_value = read_value | ppr_step_reg[i];
    end
    if (hit_rep_tab) read_value = read_value | rep_tab_data;
    if (!mapped) read_value = {DATA_W{1'b0}};
  end

  // Read data is registered in the first access cycle
  reg [DATA_W-1:0] read_data_reg;
  reg              read_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_data_reg  <= {DATA_W{1'b0}};
      read_error_reg <= 1'b0;
    end else if (read_first) begin
      read_data_reg  <= read_value;
      read_error_reg <= ~mapped;
    end
  end

  assign s_apb_prdata = read_data_reg;
  assign s_apb_pslverr = s_apb_pready & (s_apb_pwrite ? write_error : read_error_reg);

  // The bank counters see the index from the setup cycle on, straight from
  // paddr, so their data is there in the first access cycle
  assign bank_cnt_idx = s_apb_paddr[2+:`SL_BANK_W] - W_BANK_ACT0[`SL_BANK_W-1:0];
  assign rep_tab_idx = s_apb_paddr[2+:`SL_REP_TAB_IDX_W];

  // Outputs
  assign ctrl_enable = enable_reg;
  assign ctrl_sr_req = sr_req_reg;
  assign init_start = init_start_reg;
  assign cfg_map_cfg = map_cfg_reg;
  assign cfg_qos_cfg = qos_cfg_reg;
  assign cfg_qos_class = qos_class_reg;
  assign fw_commit_req = fw_pending_reg;
  assign qos_commit_req = qos_pending_reg;
  assign cfg_ref_cfg = ref_cfg_reg;
  assign cfg_ref_window = ref_window_reg;
  assign cfg_ras = ras_cfg_reg;
  assign cfg_scrub_interval = scrub_interval_reg;
  assign cfg_init_cfg = init_cfg_reg;
  assign init_step_word0 = step_word0_reg[init_step_idx];
  assign init_step_word1 = step_word1_reg[init_step_idx];
  assign irq = irq_reg;
  assign log_pop = log_pop_reg;
  assign log_ovf_clr = log_ovf_clr_reg;
  assign port_lat_clr = lat_clr_reg;
  assign cfg_rep_cfg = rep_cfg_reg;
  assign cfg_rep_thresh = rep_thresh_reg;
  assign cfg_rep_pace = rep_pace_reg;
  assign cfg_ppr_cfg = ppr_cfg_reg;
  assign rep_req_valid = rep_req_reg;
  assign rep_spare_wr = rep_spare_wr_reg;
  assign rep_ppr_res_wr = rep_ppr_res_wr_reg;
  assign rep_wr_data = rep_wr_data_reg;
  assign rep_wr_strb = rep_wr_strb_reg;

  genvar g;
  generate
    for (g = 0; g < NUM_TIM; g = g + 1) begin : g_tim
      assign cfg_tim[g*DATA_W+:DATA_W] = tim_reg[g];
    end
    for (g = 0; g < NUM_MAP_SEL; g = g + 1) begin : g_map_sel
      assign cfg_map_sel[g*DATA_W+:DATA_W]  = map_sel_reg[g];
      assign cfg_qos_slot[g*DATA_W+:DATA_W] = qos_slot_reg[g];
    end
    for (g = 0; g < NUM_HASH; g = g + 1) begin : g_hash
      assign cfg_hash[g*DATA_W+:DATA_W] = hash_reg[g];
    end
    for (g = 0; g < PORTS; g = g + 1) begin : g_port
      assign cfg_qos_port[g*DATA_W+:DATA_W]   = qos_port_reg[g];
      assign cfg_qos_bucket[g*DATA_W+:DATA_W] = qos_bucket_reg[g];
    end
    for (g = 0; g < NUM_SCHED; g = g + 1) begin : g_sched
      assign cfg_sched[g*DATA_W+:DATA_W] = sched_reg[g];
    end
    for (g = 0; g < NUM_RH; g = g + 1) begin : g_rh
      assign cfg_rh[g*DATA_W+:DATA_W] = rh_reg[g];
    end
    for (g = 0; g < PPR_WORDS; g = g + 1) begin : g_ppr_step
      assign cfg_ppr_step[g*DATA_W+:DATA_W] = ppr_step_reg[g];
    end
    for (g = 0; g < FW_REGS; g = g + 1) begin : g_fw
      assign cfg_fw_base[g*DATA_W+:DATA_W]  = fw_base_reg[g];
      assign cfg_fw_limit[g*DATA_W+:DATA_W] = fw_limit_reg[g];
    end
  endgenerate

  // APB protection bits carry no meaning here
  wire unused_prot = |s_apb_pprot;

endmodule
