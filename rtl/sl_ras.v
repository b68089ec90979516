// Reliability unit: decode events, error log and patrol scrubber
//
// Each scheduler reports at most one decode event every two cycles, but the two
// subchannels can report in the same cycle while the register file counts one
// event per cycle. A four-entry queue takes both, subchannel 0 first, and hands
// one event per cycle to the event pulses and the error log, and hands the
// same event with its DRAM location to the repair unit. Dropped scrub
// write-backs are serialized the same way through a small counter.

`include "sl_defs.vh"

module sl_ras (
    input wire clk,
    input wire rst_n,

    // Decode events of both schedulers
    input wire [               `SL_NUM_SC-1:0] s_err_valid,
    input wire [ `SL_NUM_SC*`SL_ECC_RES_W-1:0] s_err_type,
    input wire [    `SL_NUM_SC*`SL_PORT_W-1:0] s_err_port,
    input wire [               `SL_NUM_SC-1:0] s_err_retry,
    input wire [               `SL_NUM_SC-1:0] s_err_final,
    input wire [    `SL_NUM_SC*`SL_FOLD_W-1:0] s_err_fold,
    input wire [`SL_NUM_SC*`SL_ERR_SYND_W-1:0] s_err_synd,
    input wire [               `SL_NUM_SC-1:0] s_scrub_done,
    input wire [               `SL_NUM_SC-1:0] s_swb_drop,

    // Scrub reads to the arbiter
    output wire                      m_scrub_valid,
    input  wire                      m_scrub_ready,
    output wire                      m_scrub_sc,
    output wire [    `SL_BANK_W-1:0] m_scrub_bank,
    output wire [     `SL_ROW_W-1:0] m_scrub_row,
    output wire [     `SL_COL_W-1:0] m_scrub_col,
    output wire [`SL_REP_BANK_W-1:0] m_scrub_spare_idx,
    output wire [     `SL_ROW_W-1:0] m_scrub_spare_row,

    // Events towards the repair unit, with the ev_* pulse
    output wire                     m_event_valid,
    output wire [`SL_ECC_RES_W-1:0] m_event_type,
    output wire [   `SL_PORT_W-1:0] m_event_port,
    output wire                     m_event_sc,
    output wire                     m_event_final,
    output wire [   `SL_FOLD_W-1:0] m_event_fold,
    output wire [`SL_REP_DEV_W-1:0] m_event_dev,

    // Register file
    output wire                        ev_ce,
    output wire                        ev_ue,
    output wire                        ev_misaddr,
    output wire                        ev_poison,
    output wire                        ev_log_ovf,
    output wire                        ev_scrub_pass,
    output wire                        ev_swb_drop,
    output wire [`SL_ERRLOG_CNT_W-1:0] log_count,
    output wire                        log_ovf,
    output wire [  `SL_APB_DATA_W-1:0] log_info,
    output wire [  `SL_APB_DATA_W-1:0] log_addr,
    output wire [  `SL_APB_DATA_W-1:0] log_synd,
    input  wire                        log_pop,
    input  wire                        log_ovf_clr,
    input  wire [  `SL_APB_DATA_W-1:0] cfg_ras,
    input  wire [  `SL_APB_DATA_W-1:0] cfg_scrub_interval,
    input  wire [  `SL_APB_DATA_W-1:0] cfg_map_cfg
);

  // Event record {synd, fold, final, retry, sc, port, type}
  localparam TYPE_LSB = 0;
  localparam PORT_LSB = TYPE_LSB + `SL_ECC_RES_W;
  localparam SC_BIT = PORT_LSB + `SL_PORT_W;
  localparam RETRY_BIT = SC_BIT + 1;
  localparam FINAL_BIT = RETRY_BIT + 1;
  localparam FOLD_LSB = FINAL_BIT + 1;
  // Located codeword position in the syndrome word. Positions 0 and 1 are the
  // check symbols on devices 8 and 9, and position p of 2 to 9 is data device
  // p - 2, so the repair unit gets the device and not the position.
  localparam POS_LSB = 24;
  localparam CHECK_SYMS = 2;
  localparam DATA_DEVS = 8;
  localparam SYND_LSB = FOLD_LSB + `SL_FOLD_W;
  localparam REC_W = SYND_LSB + `SL_ERR_SYND_W;

  localparam QPTR_W = 2;
  localparam QCNT_W = QPTR_W + 1;
  localparam DROP_W = 4;

  // Event queue
  reg  [ REC_W-1:0] queue_reg                                             [0:(1<<QPTR_W)-1];
  reg  [QPTR_W-1:0] q_wr_ptr_reg;
  reg  [QPTR_W-1:0] q_rd_ptr_reg;
  reg  [QCNT_W-1:0] q_count_reg;

  wire [ REC_W-1:0] record0;
  wire [ REC_W-1:0] record1;
  wire              push0 = s_err_valid[0];
  wire              push1 = s_err_valid[1];
  wire [QPTR_W-1:0] slot1 = q_wr_ptr_reg + {{(QPTR_W - 1) {1'b0}}, push0};
  wire              q_pop = (q_count_reg != {QCNT_W{1'b0}});
  wire [ REC_W-1:0] head = queue_reg[q_rd_ptr_reg];

  assign record0 = {
    s_err_synd[0+:`SL_ERR_SYND_W],
    s_err_fold[0+:`SL_FOLD_W],
    s_err_final[0],
    s_err_retry[0],
    1'b0,
    s_err_port[0+:`SL_PORT_W],
    s_err_type[0+:`SL_ECC_RES_W]
  };
  assign record1 = {
    s_err_synd[`SL_ERR_SYND_W+:`SL_ERR_SYND_W],
    s_err_fold[`SL_FOLD_W+:`SL_FOLD_W],
    s_err_final[1],
    s_err_retry[1],
    1'b1,
    s_err_port[`SL_PORT_W+:`SL_PORT_W],
    s_err_type[`SL_ECC_RES_W+:`SL_ECC_RES_W]
  };

  always @(posedge clk) begin
    if (push0) queue_reg[q_wr_ptr_reg] <= record0;
    if (push1) queue_reg[slot1] <= record1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      q_wr_ptr_reg <= {QPTR_W{1'b0}};
      q_rd_ptr_reg <= {QPTR_W{1'b0}};
      q_count_reg  <= {QCNT_W{1'b0}};
    end else begin
      q_wr_ptr_reg <= q_wr_ptr_reg + {{(QPTR_W - 1) {1'b0}}, push0} +
          {{(QPTR_W - 1) {1'b0}}, push1};
      if (q_pop) q_rd_ptr_reg <= q_rd_ptr_reg + 1'b1;
      q_count_reg <= q_count_reg + {{(QCNT_W - 1) {1'b0}}, push0} +
          {{(QCNT_W - 1) {1'b0}}, push1} - {{(QCNT_W - 1) {1'b0}}, q_pop};
    end
  end

  // Error log
  wire log_drop;

  sl_ras_log u_log (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_push_valid(q_pop),
      .s_push_type (head[TYPE_LSB+:`SL_ECC_RES_W]),
      .s_push_port (head[PORT_LSB+:`SL_PORT_W]),
      .s_push_sc   (head[SC_BIT]),
      .s_push_retry(head[RETRY_BIT]),
      .s_push_fold (head[FOLD_LSB+:`SL_FOLD_W]),
      .s_push_synd (head[SYND_LSB+:`SL_ERR_SYND_W]),
      .m_push_drop (log_drop),
      .pop         (log_pop),
      .ovf_clr     (log_ovf_clr),
      .log_count   (log_count),
      .log_ovf     (log_ovf),
      .log_info    (log_info),
      .log_addr    (log_addr),
      .log_synd    (log_synd)
  );

  // Event pulses, in the cycle the record enters the log
  reg                      ce_reg;
  reg                      ue_reg;
  reg                      misaddr_reg;
  reg                      poison_reg;
  reg                      log_ovf_reg;
  wire [`SL_ECC_RES_W-1:0] head_type = head[TYPE_LSB+:`SL_ECC_RES_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      ce_reg      <= 1'b0;
      ue_reg      <= 1'b0;
      misaddr_reg <= 1'b0;
      poison_reg  <= 1'b0;
      log_ovf_reg <= 1'b0;
    end else begin
      ce_reg      <= q_pop & (head_type == `SL_ECC_CE);
      ue_reg      <= q_pop & (head_type == `SL_ECC_UE);
      misaddr_reg <= q_pop & (head_type == `SL_ECC_MISADDR);
      poison_reg  <= q_pop & (head_type == `SL_ECC_POISON);
      log_ovf_reg <= log_drop;
    end
  end

  // The same event for the repair unit, with its location and device. A poisoned
  // line goes with its own type, which the repair unit never counts as a fault.
  reg                      event_valid_reg;
  reg  [`SL_ECC_RES_W-1:0] event_type_reg;
  reg  [   `SL_PORT_W-1:0] event_port_reg;
  reg                      event_sc_reg;
  reg                      event_final_reg;
  reg  [   `SL_FOLD_W-1:0] event_fold_reg;
  reg  [`SL_REP_DEV_W-1:0] event_dev_reg;

  wire [`SL_ECC_POS_W-1:0] head_pos = head[SYND_LSB+POS_LSB+:`SL_ECC_POS_W];
  wire [`SL_REP_DEV_W-1:0] head_dev;

  assign head_dev = (head_pos < CHECK_SYMS) ? head_pos + DATA_DEVS :
      (head_pos < CHECK_SYMS + DATA_DEVS) ? head_pos - CHECK_SYMS : head_pos;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_valid_reg <= 1'b0;
    end else begin
      event_valid_reg <= q_pop;
    end
  end

  always @(posedge clk) begin
    if (q_pop) begin
      event_type_reg  <= head_type;
      event_port_reg  <= head[PORT_LSB+:`SL_PORT_W];
      event_sc_reg    <= head[SC_BIT];
      event_final_reg <= head[FINAL_BIT];
      event_fold_reg  <= head[FOLD_LSB+:`SL_FOLD_W];
      event_dev_reg   <= head_dev;
    end
  end

  assign m_event_valid = event_valid_reg;
  assign m_event_type  = event_type_reg;
  assign m_event_port  = event_port_reg;
  assign m_event_sc    = event_sc_reg;
  assign m_event_final = event_final_reg;
  assign m_event_fold  = event_fold_reg;
  assign m_event_dev   = event_dev_reg;

  // Dropped scrub write-backs, one pulse each
  reg  [DROP_W-1:0] drop_count_reg;
  reg               swb_drop_reg;
  wire              drop_take = (drop_count_reg != {DROP_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_count_reg <= {DROP_W{1'b0}};
      swb_drop_reg   <= 1'b0;
    end else begin
      drop_count_reg <= drop_count_reg + {{(DROP_W - 1) {1'b0}}, s_swb_drop[0]} +
          {{(DROP_W - 1) {1'b0}}, s_swb_drop[1]} - {{(DROP_W - 1) {1'b0}}, drop_take};
      swb_drop_reg <= drop_take;
    end
  end

  // Spare fields of the scrubber's line, for the redirect at the grant
  wire                 scrub_reserve_on;
  wire                 scrub_in_reserve;
  wire [`SL_ROW_W-1:0] scrub_reserve_base;

  sl_repair_spare u_scrub_spare (
      .row        (m_scrub_row),
      .cfg_map_cfg(cfg_map_cfg),
      .reserve_on (scrub_reserve_on),
      .spare_idx  (m_scrub_spare_idx),
      .spare_row  (m_scrub_spare_row),
      .in_reserve (scrub_in_reserve),
      .base       (scrub_reserve_base)
  );

  // Patrol scrubber
  sl_ras_scrub u_scrub (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_scrub_en    (cfg_ras[`SL_RAS_CFG_SCRUB_EN]),
      .cfg_interval    (cfg_scrub_interval[`SL_SCRUB_INTERVAL_W-1:0]),
      .cfg_row_bits    (cfg_map_cfg[`SL_MAP_CFG_ROW_BITS]),
      .cfg_rank_en     (cfg_map_cfg[`SL_MAP_CFG_RANK_EN]),
      .cfg_reserve_on  (scrub_reserve_on),
      .cfg_reserve_base(scrub_reserve_base),
      .s_done          (s_scrub_done),
      .m_scrub_valid   (m_scrub_valid),
      .m_scrub_ready   (m_scrub_ready),
      .m_scrub_sc      (m_scrub_sc),
      .m_scrub_bank    (m_scrub_bank),
      .m_scrub_row     (m_scrub_row),
      .m_scrub_col     (m_scrub_col),
      .m_pass          (ev_scrub_pass)
  );

  assign ev_ce       = ce_reg;
  assign ev_ue       = ue_reg;
  assign ev_misaddr  = misaddr_reg;
  assign ev_poison   = poison_reg;
  assign ev_log_ovf  = log_ovf_reg;
  assign ev_swb_drop = swb_drop_reg;

  // Retry and write-back enables belong to the schedulers
  wire unused_cfg = &{
    1'b0,
    cfg_ras[`SL_APB_DATA_W-1:`SL_RAS_CFG_SCRUB_WB_EN],
    cfg_ras[`SL_RAS_CFG_RETRY_EN],
    cfg_scrub_interval[`SL_APB_DATA_W-1:`SL_SCRUB_INTERVAL_W],
    cfg_map_cfg[`SL_APB_DATA_W-1:15],
    cfg_map_cfg[11:`SL_MAP_CFG_RANK_EN+1],
    cfg_map_cfg[`SL_MAP_CFG_RANK_EN-1:5],
    scrub_in_reserve
  };

endmodule
