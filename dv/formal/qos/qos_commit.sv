// Formal wrapper of sl_qos: committed QoS set, streaming slots and the round-robin grant bound

`include "sl_defs.vh"

module sl_qos_fv (
    input wire                                    clk,
    input wire                                    rst_in,
    input wire                                    ctrl_enable,
    input wire [               `SL_NUM_PORTS-1:0] s_req_valid,
    input wire [               `SL_NUM_PORTS-1:0] s_req_write,
    input wire [               `SL_NUM_PORTS-1:0] s_req_sc,
    input wire [    `SL_NUM_PORTS*`SL_BANK_W-1:0] s_req_bank,
    input wire [     `SL_NUM_PORTS*`SL_ROW_W-1:0] s_req_row,
    input wire [     `SL_NUM_PORTS*`SL_COL_W-1:0] s_req_col,
    input wire [`SL_NUM_PORTS*`SL_RTN_SLOT_W-1:0] s_req_slot,
    input wire [    `SL_NUM_PORTS*`SL_MASK_W-1:0] s_req_mask,
    input wire [    `SL_NUM_PORTS*`SL_LINE_W-1:0] s_req_data,
    input wire                                    s_scrub_valid,
    input wire                                    s_scrub_sc,
    input wire [                  `SL_BANK_W-1:0] s_scrub_bank,
    input wire [                   `SL_ROW_W-1:0] s_scrub_row,
    input wire [                   `SL_COL_W-1:0] s_scrub_col,
    input wire [`SL_NUM_PORTS*`SL_REP_BANK_W-1:0] s_req_spare_idx,
    input wire [     `SL_NUM_PORTS*`SL_ROW_W-1:0] s_req_spare_row,
    input wire [              `SL_REP_BANK_W-1:0] s_scrub_spare_idx,
    input wire [                   `SL_ROW_W-1:0] s_scrub_spare_row,
    input wire                                    s_copy_valid,
    input wire                                    s_copy_sc,
    input wire [                  `SL_BANK_W-1:0] s_copy_bank,
    input wire [                   `SL_ROW_W-1:0] s_copy_row,
    input wire [                   `SL_COL_W-1:0] s_copy_col,
    input wire [               `SL_REP_WIN_W-1:0] s_copy_slot,
    input wire [               `SL_REP_RANKS-1:0] s_spare_valid,
    input wire [`SL_REP_RANKS*`SL_REP_BANK_W-1:0] s_spare_bank,
    input wire                                    s_spare_busy,
    input wire [              `SL_REP_RANK_W-1:0] s_spare_sel,
    input wire [                   `SL_ROW_W-1:0] s_copy_next_row,
    input wire [                   `SL_COL_W-1:0] s_copy_next_col,
    input wire                                    s_redir_valid,
    input wire                                    s_redir_sc,
    input wire [                  `SL_BANK_W-1:0] s_redir_bank,
    input wire [                   `SL_ROW_W-1:0] s_redir_row,
    input wire [             `SL_REP_PHASE_W-1:0] s_redir_phase,
    input wire [                  `SL_BANK_W-1:0] s_redir_dst_bank,
    input wire [                   `SL_ROW_W-1:0] s_redir_dst_row,
    input wire [                 `SL_REP_WIN-1:0] s_lock_valid,
    input wire [                 `SL_REP_WIN-1:0] s_lock_sc,
    input wire [      `SL_REP_WIN*`SL_BANK_W-1:0] s_lock_bank,
    input wire [       `SL_REP_WIN*`SL_ROW_W-1:0] s_lock_row,
    input wire [       `SL_REP_WIN*`SL_COL_W-1:0] s_lock_col,
    input wire [                2*`SL_NUM_SC-1:0] s_rq_free_valid,
    input wire [     2*`SL_NUM_SC*`SL_PORT_W-1:0] s_rq_free_port,
    input wire [                  `SL_NUM_SC-1:0] s_wq_free_valid,
    input wire [       `SL_NUM_SC*`SL_PORT_W-1:0] s_wq_free_port,
    input wire [                  `SL_NUM_SC-1:0] s_wq_alloc_valid,
    input wire [       `SL_NUM_SC*`SL_PORT_W-1:0] s_wq_alloc_port,
    input wire [                  `SL_NUM_SC-1:0] mit_charge,
    input wire                                    qos_commit_req,
    input wire [              `SL_APB_DATA_W-1:0] cfg_qos_cfg,
    input wire [              `SL_APB_DATA_W-1:0] cfg_qos_class,
    input wire [            8*`SL_APB_DATA_W-1:0] cfg_qos_slot,
    input wire [`SL_NUM_PORTS*`SL_APB_DATA_W-1:0] cfg_qos_port,
    input wire [`SL_NUM_PORTS*`SL_APB_DATA_W-1:0] cfg_qos_bucket
);

  localparam NP = `SL_NUM_PORTS;
  localparam SW = `SL_SLOT_OWNER_W;
  localparam IW = `SL_SLOT_IDX_W;
  localparam WW = `SL_WEIGHT_W;

  // Reset in the first cycle, then whenever the environment asks
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  wire                                 rst_n = started_reg & rst_in;

  wire [            `SL_NUM_PORTS-1:0] s_req_ready;
  wire                                 s_scrub_ready;
  wire                                 s_copy_ready;
  wire [               `SL_NUM_SC-1:0] m_ins_valid;
  wire [               `SL_NUM_SC-1:0] m_ins_write;
  wire [    `SL_NUM_SC*`SL_PORT_W-1:0] m_ins_port;
  wire [               `SL_NUM_SC-1:0] m_ins_stream;
  wire [    `SL_NUM_SC*`SL_BANK_W-1:0] m_ins_bank;
  wire [     `SL_NUM_SC*`SL_ROW_W-1:0] m_ins_row;
  wire [     `SL_NUM_SC*`SL_COL_W-1:0] m_ins_col;
  wire [`SL_NUM_SC*`SL_RTN_SLOT_W-1:0] m_ins_slot;
  wire [               `SL_MASK_W-1:0] m_ins_mask;
  wire [               `SL_LINE_W-1:0] m_ins_data;
  wire [            `SL_NUM_PORTS-1:0] wr_admit;
  wire                                 qos_commit_ack;

  sl_qos dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_enable      (ctrl_enable),
      .s_req_valid      (s_req_valid),
      .s_req_ready      (s_req_ready),
      .s_req_write      (s_req_write),
      .s_req_sc         (s_req_sc),
      .s_req_bank       (s_req_bank),
      .s_req_row        (s_req_row),
      .s_req_col        (s_req_col),
      .s_req_slot       (s_req_slot),
      .s_req_mask       (s_req_mask),
      .s_req_data       (s_req_data),
      .s_scrub_valid    (s_scrub_valid),
      .s_scrub_ready    (s_scrub_ready),
      .s_scrub_sc       (s_scrub_sc),
      .s_scrub_bank     (s_scrub_bank),
      .s_scrub_row      (s_scrub_row),
      .s_scrub_col      (s_scrub_col),
      .s_req_spare_idx  (s_req_spare_idx),
      .s_req_spare_row  (s_req_spare_row),
      .s_scrub_spare_idx(s_scrub_spare_idx),
      .s_scrub_spare_row(s_scrub_spare_row),
      .s_copy_valid     (s_copy_valid),
      .s_copy_ready     (s_copy_ready),
      .s_copy_sc        (s_copy_sc),
      .s_copy_bank      (s_copy_bank),
      .s_copy_row       (s_copy_row),
      .s_copy_col       (s_copy_col),
      .s_copy_slot      (s_copy_slot),
      .s_spare_valid    (s_spare_valid),
      .s_spare_bank     (s_spare_bank),
      .s_spare_busy     (s_spare_busy),
      .s_spare_sel      (s_spare_sel),
      .s_copy_next_row  (s_copy_next_row),
      .s_copy_next_col  (s_copy_next_col),
      .s_redir_valid    (s_redir_valid),
      .s_redir_sc       (s_redir_sc),
      .s_redir_bank     (s_redir_bank),
      .s_redir_row      (s_redir_row),
      .s_redir_phase    (s_redir_phase),
      .s_redir_dst_bank (s_redir_dst_bank),
      .s_redir_dst_row  (s_redir_dst_row),
      .s_lock_valid     (s_lock_valid),
      .s_lock_sc        (s_lock_sc),
      .s_lock_bank      (s_lock_bank),
      .s_lock_row       (s_lock_row),
      .s_lock_col       (s_lock_col),
      .m_ins_valid      (m_ins_valid),
      .m_ins_write      (m_ins_write),
      .m_ins_port       (m_ins_port),
      .m_ins_stream     (m_ins_stream),
      .m_ins_bank       (m_ins_bank),
      .m_ins_row        (m_ins_row),
      .m_ins_col        (m_ins_col),
      .m_ins_slot       (m_ins_slot),
      .m_ins_mask       (m_ins_mask),
      .m_ins_data       (m_ins_data),
      .wr_admit         (wr_admit),
      .s_rq_free_valid  (s_rq_free_valid),
      .s_rq_free_port   (s_rq_free_port),
      .s_wq_free_valid  (s_wq_free_valid),
      .s_wq_free_port   (s_wq_free_port),
      .s_wq_alloc_valid (s_wq_alloc_valid),
      .s_wq_alloc_port  (s_wq_alloc_port),
      .mit_charge       (mit_charge),
      .cfg_qos_cfg      (cfg_qos_cfg),
      .cfg_qos_class    (cfg_qos_class),
      .cfg_qos_slot     (cfg_qos_slot),
      .cfg_qos_port     (cfg_qos_port),
      .cfg_qos_bucket   (cfg_qos_bucket),
      .qos_commit_req   (qos_commit_req),
      .qos_commit_ack   (qos_commit_ack)
  );

  // Shadow of the committed set: reset values, then the register words of
  // each acknowledged commit
  localparam [31:0] CFG_RESET = `SL_QOS_CFG_RESET;
  localparam [31:0] CLASS_RESET = `SL_QOS_CLASS_RESET;
  localparam [31:0] SLOT_RESET = `SL_QOS_SLOT_RESET;
  localparam [31:0] PORT_RESET = `SL_QOS_PORT_RESET;

  reg [   `SL_APB_DATA_W-1:0] qos_cfg_reg;
  reg [   `SL_APB_DATA_W-1:0] qos_class_reg;
  reg [ 8*`SL_APB_DATA_W-1:0] qos_slot_reg;
  reg [NP*`SL_APB_DATA_W-1:0] qos_port_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      qos_cfg_reg   <= CFG_RESET;
      qos_class_reg <= CLASS_RESET;
      qos_slot_reg  <= {8{SLOT_RESET}};
      qos_port_reg  <= {NP{PORT_RESET}};
    end else if (qos_commit_ack) begin
      qos_cfg_reg   <= cfg_qos_cfg;
      qos_class_reg <= cfg_qos_class;
      qos_slot_reg  <= cfg_qos_slot;
      qos_port_reg  <= cfg_qos_port;
    end
  end

  reg [NP*WW-1:0] shadow_weight;
  reg [   IW-1:0] shadow_last;

  always @(*) begin : p_shadow
    integer port;
    for (port = 0; port < NP; port = port + 1) begin
      shadow_weight[port*WW+:WW] = qos_port_reg[port*`SL_APB_DATA_W+:WW];
    end
    shadow_last = (qos_cfg_reg[`SL_QOS_CFG_FRAME_LEN] == 7'd0 ||
                   qos_cfg_reg[`SL_QOS_CFG_FRAME_LEN] > 7'd64) ? 6'd63 :
        qos_cfg_reg[IW-1:0] - 6'd1;
  end

  // The slot table, shares, classes and frame length in force are those of
  // the last commit, so they change only with an acknowledge
  a_tables :
  assert property (@(posedge clk) !started_reg || (dut.slot_reg == qos_slot_reg &&
      dut.weight_reg == shadow_weight && dut.class_reg == qos_class_reg[NP-1:0] &&
      dut.scrub_weight_reg == qos_cfg_reg[`SL_QOS_CFG_SCRUB_WEIGHT] &&
      dut.copy_weight_reg == ((qos_cfg_reg[`SL_QOS_CFG_COPY_WEIGHT] == 8'd0) ? 8'd1 :
          qos_cfg_reg[`SL_QOS_CFG_COPY_WEIGHT]) &&
      dut.frame_last_reg == shadow_last));

  // A commit is acknowledged only when requested, at the last slot of the frame
  a_ack_at_wrap :
  assert property (@(posedge clk) !started_reg || !qos_commit_ack ||
      (qos_commit_req && dut.ptr_reg == dut.frame_last_reg));

  // The queue flags switch their settings in the same cycle, because the
  // flop copy of the last-slot flag follows the pointer
  a_last_flag :
  assert property (@(posedge clk) !started_reg ||
      dut.ptr_last_reg == (dut.ptr_reg == dut.frame_last_reg));
  a_flags_commit :
  assert property (@(posedge clk) !started_reg || dut.commit_occ == dut.commit_now);

  // Owner of the current slot from the table in force
  wire [SW-1:0] code = qos_slot_reg[dut.ptr_reg*SW+:SW];
  wire [NP-1:0] stream_owner = code[SW-1] ? {NP{1'b0}} :
      (((8'd1 << code[2:0]) >> 1) & qos_class_reg[NP-1:0]);
  wire mit_owner = (code == `SL_SLOT_MIT);

  // A streaming slot whose owner is eligible goes to that owner, and to
  // nobody else: best effort gets it only when the owner is not eligible
  a_stream_slot :
  assert property (@(posedge clk) !started_reg || !(|(stream_owner & dut.eligible[NP-1:0])) ||
      (s_req_ready == stream_owner && !s_scrub_ready && !s_copy_ready));
  a_owner_decoded :
  assert property (@(posedge clk) !started_reg ||
      ({dut.mit_owner_reg, dut.stream_owner_reg} == {mit_owner, stream_owner}));

  // Round robin. A requester with credit left that is eligible in NR
  // successive cycles in which the round robin decides is granted in one of
  // them. The count of decisions it has lost plus its distance from the last
  // pick never passes NR - 1, since every other pick lands between the two.
  localparam NR = `SL_NUM_REQ;
  localparam [3:0] LOST_MAX = NR - 1;

  wire [NR-1:0] granted = {s_copy_ready, s_scrub_ready, s_req_ready};
  wire [NR-1:0] candidate = dut.eligible & dut.u_wrr.has_credit_reg;
  wire [NR-1:0] below = ~dut.u_wrr.above_reg;
  wire decision = dut.wrr_take;

  `include "qos_lost.svh"

  // The last pick is kept as the mask of the requesters above it
  a_rr_pointer :
  assert property (@(posedge clk) !started_reg ||
      (below[0] && ((below & (below + 1'b1)) == {NR{1'b0}})));

  genvar g;
  generate
    for (g = 0; g < NR; g = g + 1) begin : g_bound
      a_granted_within :
      assert property (@(posedge clk) !started_reg || ({1'b0, lost_reg[4*g+:4]} + {1'b0, distance[4*g+:4]} <= {1'b0, LOST_MAX}));
    end
  endgenerate

  // A held round ends after at most HOLD_MAX decisions in a row, and a
  // requester with credit that is eligible is never held
  localparam [10:0] HOLD_MAX = 11'd1023;
  reg [10:0] held_reg;

  always @(posedge clk) begin
    if (!rst_n || qos_commit_ack) held_reg <= 11'd0;
    else if (dut.wrr_take) held_reg <= dut.u_wrr.waiting ? held_reg + 11'd1 : 11'd0;
  end

  a_hold_count :
  assert property (@(posedge clk) !started_reg ||
      (held_reg == {1'b0, dut.u_wrr.hold_count_reg} && held_reg <= HOLD_MAX));
  a_hold_no_candidate :
  assert property (@(posedge clk) !started_reg || !dut.u_wrr.waiting || !(|candidate));

endmodule
