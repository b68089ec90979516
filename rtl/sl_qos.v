// Channel arbiter: slot frame, weighted round robin, token buckets and queue reservations
//
// One grant per cycle goes into one read or write queue of one subchannel, and the
// granted line is inserted through a register in the next cycle. The current slot of a
// repeating frame goes to its streaming owner if that port is eligible, to a pending
// mitigation charge in a mitigation slot, and otherwise to the weighted round robin over
// all eligible requesters. A port's read and write limits count its entries in the queues
// of both subchannels, while guarantees and the read cap hold per queue. A new QoS set is
// taken over from the register file at a frame wrap, and while one is pending the frame
// advances every cycle so that the wrap comes. The repair unit's copy engine is the
// eighth requester, and the redirect and lock state it keeps in registers is applied to
// the host and scrub lines here, at the grant.

`include "sl_defs.vh"

module sl_qos (
    input wire clk,
    input wire rst_n,
    input wire ctrl_enable,

    // Mapped requests from the six ports
    input  wire [               `SL_NUM_PORTS-1:0] s_req_valid,
    output wire [               `SL_NUM_PORTS-1:0] s_req_ready,
    input  wire [               `SL_NUM_PORTS-1:0] s_req_write,
    input  wire [               `SL_NUM_PORTS-1:0] s_req_sc,
    input  wire [    `SL_NUM_PORTS*`SL_BANK_W-1:0] s_req_bank,
    input  wire [     `SL_NUM_PORTS*`SL_ROW_W-1:0] s_req_row,
    input  wire [     `SL_NUM_PORTS*`SL_COL_W-1:0] s_req_col,
    input  wire [`SL_NUM_PORTS*`SL_RTN_SLOT_W-1:0] s_req_slot,
    input  wire [    `SL_NUM_PORTS*`SL_MASK_W-1:0] s_req_mask,
    input  wire [    `SL_NUM_PORTS*`SL_LINE_W-1:0] s_req_data,

    // Patrol scrub reads
    input  wire                  s_scrub_valid,
    output wire                  s_scrub_ready,
    input  wire                  s_scrub_sc,
    input  wire [`SL_BANK_W-1:0] s_scrub_bank,
    input  wire [ `SL_ROW_W-1:0] s_scrub_row,
    input  wire [ `SL_COL_W-1:0] s_scrub_col,

    // Lender index and reserve row of each line, registered with it
    input wire [`SL_NUM_PORTS*`SL_REP_BANK_W-1:0] s_req_spare_idx,
    input wire [     `SL_NUM_PORTS*`SL_ROW_W-1:0] s_req_spare_row,
    input wire [              `SL_REP_BANK_W-1:0] s_scrub_spare_idx,
    input wire [                   `SL_ROW_W-1:0] s_scrub_spare_row,

    // Copy reads of the repair unit, at their physical source
    input  wire                     s_copy_valid,
    output wire                     s_copy_ready,
    input  wire                     s_copy_sc,
    input  wire [   `SL_BANK_W-1:0] s_copy_bank,
    input  wire [    `SL_ROW_W-1:0] s_copy_row,
    input  wire [    `SL_COL_W-1:0] s_copy_col,
    input  wire [`SL_REP_WIN_W-1:0] s_copy_slot,

    // Redirect and lock state of the repair unit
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

    // Queue insert, registered, one subchannel per cycle. The request fields
    // come in one copy per subchannel, the line data once.
    output wire [               `SL_NUM_SC-1:0] m_ins_valid,
    output wire [               `SL_NUM_SC-1:0] m_ins_write,
    output wire [    `SL_NUM_SC*`SL_PORT_W-1:0] m_ins_port,
    output wire [               `SL_NUM_SC-1:0] m_ins_stream,
    output wire [    `SL_NUM_SC*`SL_BANK_W-1:0] m_ins_bank,
    output wire [     `SL_NUM_SC*`SL_ROW_W-1:0] m_ins_row,
    output wire [     `SL_NUM_SC*`SL_COL_W-1:0] m_ins_col,
    output wire [`SL_NUM_SC*`SL_RTN_SLOT_W-1:0] m_ins_slot,
    output wire [               `SL_MASK_W-1:0] m_ins_mask,
    output wire [               `SL_LINE_W-1:0] m_ins_data,

    // Write admission per port
    output wire [`SL_NUM_PORTS-1:0] wr_admit,

    // Queue entry releases, {subchannel 1, subchannel 0}
    input wire [           2*`SL_NUM_SC-1:0] s_rq_free_valid,
    input wire [2*`SL_NUM_SC*`SL_PORT_W-1:0] s_rq_free_port,
    input wire [             `SL_NUM_SC-1:0] s_wq_free_valid,
    input wire [  `SL_NUM_SC*`SL_PORT_W-1:0] s_wq_free_port,
    input wire [             `SL_NUM_SC-1:0] s_wq_alloc_valid,
    input wire [  `SL_NUM_SC*`SL_PORT_W-1:0] s_wq_alloc_port,

    // Mitigation charges from row-hammer control
    input wire [`SL_NUM_SC-1:0] mit_charge,

    // Configuration with commit at frame wrap
    input  wire [              `SL_APB_DATA_W-1:0] cfg_qos_cfg,
    input  wire [              `SL_APB_DATA_W-1:0] cfg_qos_class,
    input  wire [            8*`SL_APB_DATA_W-1:0] cfg_qos_slot,
    input  wire [`SL_NUM_PORTS*`SL_APB_DATA_W-1:0] cfg_qos_port,
    input  wire [`SL_NUM_PORTS*`SL_APB_DATA_W-1:0] cfg_qos_bucket,
    input  wire                                    qos_commit_req,
    output wire                                    qos_commit_ack
);

  localparam NP = `SL_NUM_PORTS;
  localparam NR = `SL_NUM_REQ;
  localparam NSC = `SL_NUM_SC;
  localparam WW = `SL_WEIGHT_W;
  localparam GW = `SL_GUAR_W;
  localparam RCW = `SL_RQ_CNT_W;
  localparam WCW = `SL_WQ_CNT_W;
  localparam RW = `SL_RATE_W;
  localparam BW = `SL_BURST_TOK_W;
  localparam SW = `SL_SLOT_OWNER_W;
  localparam IW = `SL_SLOT_IDX_W;
  localparam PW = `SL_PORT_W;
  localparam DW = `SL_APB_DATA_W;
  localparam HRW = RCW + 1;
  localparam HWW = WCW + 1;
  localparam SCRUB = `SL_REQ_SCRUB;
  localparam COPY = `SL_REQ_COPY;
  // Requesters whose lines are located, redirected and locked here: ports and scrubber
  localparam NL = NP + 1;
  localparam BKW = `SL_BANK_W;
  localparam RWW = `SL_ROW_W;
  localparam CLW = `SL_COL_W;
  localparam SBW = `SL_REP_BANK_W;
  localparam NWIN = `SL_REP_WIN;

  localparam [31:0] CFG_RESET = `SL_QOS_CFG_RESET;
  localparam [31:0] CLASS_RESET = `SL_QOS_CLASS_RESET;
  localparam [31:0] SLOT_RESET = `SL_QOS_SLOT_RESET;
  localparam [31:0] PORT_RESET = `SL_QOS_PORT_RESET;
  localparam [31:0] BUCKET_RESET = `SL_QOS_BUCKET_RESET;
  localparam [6:0] RESET_LEN = CFG_RESET[`SL_QOS_CFG_FRAME_LEN];
  localparam [IW-1:0] RESET_LAST = (RESET_LEN == 7'd0 || RESET_LEN > 7'd64) ? 6'd63 : RESET_LEN[IW-1:0] - 6'd1;
  localparam [7:0] MIT_MAX = 8'hFF;
  localparam [WW-1:0] RESET_COPY_WEIGHT = (CFG_RESET[`SL_QOS_CFG_COPY_WEIGHT] == 8'd0) ? 8'd1 :
      CFG_RESET[`SL_QOS_CFG_COPY_WEIGHT];

  integer                          p;
  integer                          k;

  // Committed QoS set
  reg     [                IW-1:0] frame_last_reg;
  reg     [                   6:0] be_cap_reg;
  reg     [                WW-1:0] scrub_weight_reg;
  reg     [                WW-1:0] copy_weight_reg;
  reg     [                NP-1:0] class_reg;
  reg     [      `SL_SLOTS*SW-1:0] slot_reg;
  reg     [             NP*WW-1:0] weight_reg;
  reg     [            NP*RCW-1:0] rq_limit_reg;
  reg     [            NP*WCW-1:0] wq_limit_reg;
  reg     [             NP*GW-1:0] rq_guar_reg;
  reg     [             NP*GW-1:0] wq_guar_reg;
  reg     [             NP*RW-1:0] rate_reg;
  reg     [             NP*BW-1:0] burst_reg;

  // Register-file fields
  reg     [                IW-1:0] cfg_frame_last;
  reg     [             NP*WW-1:0] cfg_weight;
  reg     [            NP*RCW-1:0] cfg_rq_limit;
  reg     [            NP*WCW-1:0] cfg_wq_limit;
  reg     [             NP*GW-1:0] cfg_rq_guar;
  reg     [             NP*GW-1:0] cfg_wq_guar;
  reg     [             NP*RW-1:0] cfg_rate;
  reg     [             NP*BW-1:0] cfg_burst;
  // Only the QoS fields of each register word are read
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [                DW-1:0] word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [                   6:0] cfg_len;
  wire    [                NP-1:0] cfg_class;
  wire    [                   6:0] cfg_be_cap;
  wire    [                WW-1:0] cfg_scrub_weight;
  wire    [                WW-1:0] cfg_copy_weight;

  // Slot frame
  reg     [                IW-1:0] ptr_reg;
  reg     [                NP-1:0] stream_owner_reg;
  reg                              mit_owner_reg;
  reg     [                   7:0] mit_count_reg;
  reg                              ptr_last_reg;
  wire                             ptr_last;
  wire    [                IW-1:0] ptr_inc;
  wire    [                SW-1:0] code_next_slot;
  wire                             commit_now;
  wire                             commit_occ;
  wire                             advance;
  wire                             charge;
  wire    [                   9:0] mit_sum;

  // Settings in force next cycle
  wire    [                NP-1:0] class_next;
  wire    [                   6:0] be_cap_next;
  wire    [            NP*RCW-1:0] rq_limit_next;
  wire    [            NP*WCW-1:0] wq_limit_next;
  wire    [             NP*GW-1:0] rq_guar_next;
  wire    [             NP*GW-1:0] wq_guar_next;
  wire    [                NR-1:0] capped;
  wire    [                NR-1:0] capped_next;

  // Requests of all eight requesters
  wire    [                NR-1:0] req_valid;
  wire    [                NR-1:0] req_write;
  wire    [                NR-1:0] req_sc;
  wire    [                NR-1:0] req_reserve;
  wire    [                NP-1:0] tokens_ok;
  wire    [         NP*(BW+8)-1:0] bucket_level;

  // Queue state
  wire    [            NSC*NR-1:0] room_rq;
  wire    [            NSC*NR-1:0] room_wq;
  wire    [        NSC*NR*RCW-1:0] rq_occupancy;
  wire    [        NSC*NR*WCW-1:0] wq_occupancy;
  wire    [           NSC*RCW-1:0] rq_total;
  wire    [           NSC*WCW-1:0] wq_total;
  reg     [            NSC*NR-1:0] grant_rq;
  reg     [            NSC*NR-1:0] grant_wq;

  // Port entries over both subchannels, for the limits
  reg     [               HRW-1:0] rd_held_reg      [0:NP-1];
  reg     [               HWW-1:0] wr_held_reg      [0:NP-1];
  reg     [                NP-1:0] rd_under_reg;
  reg     [                NP-1:0] wr_under_reg;
  reg     [               HRW-1:0] rd_held_after    [0:NP-1];
  reg     [               HWW-1:0] wr_held_after    [0:NP-1];
  reg     [                   2:0] rd_freed;
  reg     [                   1:0] wr_freed;
  reg     [                   1:0] wr_alloc;
  reg     [                NP-1:0] rd_keep;
  reg     [                NP-1:0] rd_take;
  reg     [                NP-1:0] wr_keep;
  reg     [                NP-1:0] wr_take;
  wire    [                NP-1:0] grant_rd;
  wire    [                NP-1:0] grant_wr;
  wire    [            NP*HRW-1:0] rd_held;
  wire    [            NP*HWW-1:0] wr_held;

  // Decision
  wire                             active;
  reg     [                NR-1:0] eligible;
  reg     [                NL-1:0] locked;
  reg     [                NR-1:0] blocked;
  wire    [                NR-1:0] owner_hit;
  wire                             wrr_take;
  wire                             wrr_hold;
  wire    [                NR-1:0] wrr_pick;
  wire    [                NR-1:0] grant;
  wire    [         NR*(WW+2)-1:0] credit;

  // Insert register
  reg     [               NSC-1:0] ins_valid_reg;
  reg     [               NSC-1:0] ins_write_reg;
  reg     [            NSC*PW-1:0] ins_port_reg;
  reg     [               NSC-1:0] ins_stream_reg;
  reg     [    NSC*`SL_BANK_W-1:0] ins_bank_reg;
  reg     [     NSC*`SL_ROW_W-1:0] ins_row_reg;
  reg     [     NSC*`SL_COL_W-1:0] ins_col_reg;
  reg     [NSC*`SL_RTN_SLOT_W-1:0] ins_slot_reg;
  reg     [        `SL_MASK_W-1:0] ins_mask_reg;
  reg     [        `SL_LINE_W-1:0] ins_data_reg;
  reg     [               NSC-1:0] ins_valid_next;
  reg     [                PW-1:0] ins_port_next;
  reg     [        `SL_BANK_W-1:0] ins_bank_next;
  reg     [         `SL_ROW_W-1:0] ins_row_next;
  reg     [         `SL_COL_W-1:0] ins_col_next;
  reg     [    `SL_RTN_SLOT_W-1:0] ins_slot_next;
  reg     [        `SL_MASK_W-1:0] ins_mask_next;
  reg     [        `SL_LINE_W-1:0] ins_data_next;

  // Owner of a slot code: {mitigation, streaming port one-hot}; a code naming a
  // best-effort port, or any code above 7, is a free slot
  function [NP:0] owner_decode;
    input [SW-1:0] code;
    input [NP-1:0] stream_class;
    // Code 0 is a free slot, so its bit is not read
    /* verilator lint_off UNUSEDSIGNAL */
    reg [7:0] onehot;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      onehot = code[SW-1] ? 8'd0 : (8'd1 << code[2:0]);
      owner_decode = {onehot[7], onehot[NP:1] & stream_class};
    end
  endfunction

  // Register-file fields
  assign cfg_len = cfg_qos_cfg[`SL_QOS_CFG_FRAME_LEN];
  assign cfg_be_cap = cfg_qos_cfg[`SL_QOS_CFG_BE_RD_CAP];
  assign cfg_scrub_weight = cfg_qos_cfg[`SL_QOS_CFG_SCRUB_WEIGHT];
  // A copy weight of 0 counts as 1, so a copy is never starved by weighted ports
  assign cfg_copy_weight = (cfg_qos_cfg[`SL_QOS_CFG_COPY_WEIGHT] == {WW{1'b0}}) ? {{(WW - 1) {1'b0}}, 1'b1} :
      cfg_qos_cfg[`SL_QOS_CFG_COPY_WEIGHT];
  assign cfg_class = cfg_qos_class[NP-1:0];

  always @* begin
    cfg_frame_last = (cfg_len == 7'd0 || cfg_len > 7'd64) ? 6'd63 : cfg_len[IW-1:0] - 6'd1;
    for (p = 0; p < NP; p = p + 1) begin
      word = cfg_qos_port[p*DW+:DW];
      cfg_weight[p*WW+:WW] = word[`SL_QOS_PORT_WEIGHT];
      cfg_rq_limit[p*RCW+:RCW] = word[`SL_QOS_PORT_RQ_LIMIT];
      cfg_wq_limit[p*WCW+:WCW] = word[`SL_QOS_PORT_WQ_LIMIT];
      cfg_rq_guar[p*GW+:GW] = word[`SL_QOS_PORT_RQ_GUAR];
      cfg_wq_guar[p*GW+:GW] = word[`SL_QOS_PORT_WQ_GUAR];
      word = cfg_qos_bucket[p*DW+:DW];
      cfg_rate[p*RW+:RW] = word[`SL_QOS_BUCKET_RATE];
      cfg_burst[p*BW+:BW] = word[`SL_QOS_BUCKET_BURST];
    end
  end

  // Commit at the frame wrap
  assign ptr_last   = ptr_reg == frame_last_reg;
  assign commit_now = qos_commit_req & ptr_last;

  // The settings that feed the queue flags switch on a commit of their own, taken
  // from a flop copy of ptr_last. It carries a smaller fan-out than commit_now, so
  // the late commit request reaches the flag sums sooner.
  assign commit_occ = qos_commit_req & ptr_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_last_reg <= RESET_LAST;
      be_cap_reg <= CFG_RESET[`SL_QOS_CFG_BE_RD_CAP];
      scrub_weight_reg <= CFG_RESET[`SL_QOS_CFG_SCRUB_WEIGHT];
      copy_weight_reg <= RESET_COPY_WEIGHT;
      class_reg <= CLASS_RESET[NP-1:0];
      slot_reg <= {(`SL_SLOTS * SW / DW) {SLOT_RESET}};
      weight_reg <= {NP{PORT_RESET[`SL_QOS_PORT_WEIGHT]}};
      rq_limit_reg <= {NP{PORT_RESET[`SL_QOS_PORT_RQ_LIMIT]}};
      wq_limit_reg <= {NP{PORT_RESET[`SL_QOS_PORT_WQ_LIMIT]}};
      rq_guar_reg <= {NP{PORT_RESET[`SL_QOS_PORT_RQ_GUAR]}};
      wq_guar_reg <= {NP{PORT_RESET[`SL_QOS_PORT_WQ_GUAR]}};
      rate_reg <= {NP{BUCKET_RESET[`SL_QOS_BUCKET_RATE]}};
      burst_reg <= {NP{BUCKET_RESET[`SL_QOS_BUCKET_BURST]}};
    end else if (commit_now) begin
      frame_last_reg <= cfg_frame_last;
      be_cap_reg <= cfg_be_cap;
      scrub_weight_reg <= cfg_scrub_weight;
      copy_weight_reg <= cfg_copy_weight;
      class_reg <= cfg_class;
      slot_reg <= cfg_qos_slot;
      weight_reg <= cfg_weight;
      rq_limit_reg <= cfg_rq_limit;
      wq_limit_reg <= cfg_wq_limit;
      rq_guar_reg <= cfg_rq_guar;
      wq_guar_reg <= cfg_wq_guar;
      rate_reg <= cfg_rate;
      burst_reg <= cfg_burst;
    end
  end

  assign qos_commit_ack = commit_now;

  assign class_next = commit_occ ? cfg_class : class_reg;
  assign be_cap_next = commit_occ ? cfg_be_cap : be_cap_reg;
  assign rq_limit_next = commit_now ? cfg_rq_limit : rq_limit_reg;
  assign wq_limit_next = commit_now ? cfg_wq_limit : wq_limit_reg;
  assign rq_guar_next = commit_occ ? cfg_rq_guar : rq_guar_reg;
  assign wq_guar_next = commit_occ ? cfg_wq_guar : wq_guar_reg;

  // Best-effort ports, the scrubber and the copy engine are held to the read cap
  assign capped = {2'b11, ~class_reg};
  assign capped_next = {2'b11, ~class_next};

  // Requests. A copy read also takes a write entry, reserved for its copy write.
  assign req_valid = {s_copy_valid, s_scrub_valid, s_req_valid};
  assign req_write = {2'b00, s_req_write};
  assign req_sc = {s_copy_sc, s_scrub_sc, s_req_sc};
  assign req_reserve = {1'b1, {(NR - 1) {1'b0}}};

  // Token buckets
  genvar g;
  generate
    for (g = 0; g < NP; g = g + 1) begin : g_bucket
      sl_qos_bucket #(
          .RESET_BURST(BUCKET_RESET[`SL_QOS_BUCKET_BURST])
      ) u_bucket (
          .clk      (clk),
          .rst_n    (rst_n),
          .rate     (rate_reg[g*RW+:RW]),
          .burst    (burst_reg[g*BW+:BW]),
          .grant    (grant[g]),
          .tokens_ok(tokens_ok[g]),
          .level    (bucket_level[g*(BW+8)+:BW+8])
      );
    end
  endgenerate

  // Queue occupancy, one block per queue
  always @* begin
    for (p = 0; p < NR; p = p + 1) begin
      grant_rq[p] = grant[p] & ~req_write[p] & ~req_sc[p];
      grant_rq[NR+p] = grant[p] & ~req_write[p] & req_sc[p];
      grant_wq[p] = grant[p] & (req_write[p] | req_reserve[p]) & ~req_sc[p];
      grant_wq[NR+p] = grant[p] & (req_write[p] | req_reserve[p]) & req_sc[p];
    end
  end

  generate
    for (g = 0; g < NSC; g = g + 1) begin : g_queue
      sl_qos_occ #(
          .DEPTH     (`SL_RQ_DEPTH),
          .CNT_W     (RCW),
          .NUM_FREE  (2),
          .RESET_GUAR(PORT_RESET[`SL_QOS_PORT_RQ_GUAR]),
          .RESET_CAP (CFG_RESET[`SL_QOS_CFG_BE_RD_CAP])
      ) u_rq (
          .clk          (clk),
          .rst_n        (rst_n),
          .s_free_valid (s_rq_free_valid[2*g+:2]),
          .s_free_port  (s_rq_free_port[2*g*PW+:2*PW]),
          .s_alloc_valid(1'b0),
          .s_alloc_port ({PW{1'b0}}),
          .grant        (grant_rq[g*NR+:NR]),
          .guar_next    (rq_guar_next),
          .capped_next  (capped_next),
          .cap_next     (be_cap_next),
          .capped       (capped),
          .room_ok      (room_rq[g*NR+:NR]),
          .occupancy    (rq_occupancy[g*NR*RCW+:NR*RCW]),
          .total        (rq_total[g*RCW+:RCW])
      );

      sl_qos_occ #(
          .DEPTH     (`SL_WQ_DEPTH),
          .CNT_W     (WCW),
          .NUM_FREE  (1),
          .RESET_GUAR(PORT_RESET[`SL_QOS_PORT_WQ_GUAR]),
          .RESET_CAP (7'd0)
      ) u_wq (
          .clk          (clk),
          .rst_n        (rst_n),
          .s_free_valid (s_wq_free_valid[g]),
          .s_free_port  (s_wq_free_port[g*PW+:PW]),
          .s_alloc_valid(s_wq_alloc_valid[g]),
          .s_alloc_port (s_wq_alloc_port[g*PW+:PW]),
          .grant        (grant_wq[g*NR+:NR]),
          .guar_next    (wq_guar_next),
          .capped_next  ({NR{1'b0}}),
          .cap_next     (7'd0),
          .capped       ({NR{1'b0}}),
          .room_ok      (room_wq[g*NR+:NR]),
          .occupancy    (wq_occupancy[g*NR*WCW+:NR*WCW]),
          .total        (wq_total[g*WCW+:WCW])
      );
    end
  endgenerate

  // Port limits over both subchannels. The under-limit flags are registered like the
  // queue flags, with their next values prepared for both outcomes of the grant.
  assign grant_rd = grant[NP-1:0] & ~s_req_write;
  assign grant_wr = grant[NP-1:0] & s_req_write;

  always @* begin
    for (p = 0; p < NP; p = p + 1) begin
      rd_freed = 3'd0;
      for (k = 0; k < 2 * NSC; k = k + 1) begin
        if (s_rq_free_valid[k] && s_rq_free_port[k*PW+:PW] == p[PW-1:0]) begin
          rd_freed = rd_freed + 1'b1;
        end
      end
      wr_freed = 2'd0;
      wr_alloc = 2'd0;
      for (k = 0; k < NSC; k = k + 1) begin
        if (s_wq_free_valid[k] && s_wq_free_port[k*PW+:PW] == p[PW-1:0]) begin
          wr_freed = wr_freed + 1'b1;
        end
        if (s_wq_alloc_valid[k] && s_wq_alloc_port[k*PW+:PW] == p[PW-1:0]) begin
          wr_alloc = wr_alloc + 1'b1;
        end
      end
      rd_held_after[p] = rd_held_reg[p] - {{(HRW - 3) {1'b0}}, rd_freed};
      wr_held_after[p] = wr_held_reg[p] + {{(HWW - 2) {1'b0}}, wr_alloc} -
          {{(HWW - 2) {1'b0}}, wr_freed};
      rd_keep[p] = rd_held_after[p] < {1'b0, rq_limit_next[p*RCW+:RCW]};
      rd_take[p] = {1'b0, rd_held_after[p]} + 1'b1 < {2'b00, rq_limit_next[p*RCW+:RCW]};
      wr_keep[p] = wr_held_after[p] < {1'b0, wq_limit_next[p*WCW+:WCW]};
      wr_take[p] = {1'b0, wr_held_after[p]} + 1'b1 < {2'b00, wq_limit_next[p*WCW+:WCW]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (p = 0; p < NP; p = p + 1) begin
        rd_held_reg[p] <= {HRW{1'b0}};
        wr_held_reg[p] <= {HWW{1'b0}};
      end
      rd_under_reg <= {NP{PORT_RESET[`SL_QOS_PORT_RQ_LIMIT] != 7'd0}};
      wr_under_reg <= {NP{PORT_RESET[`SL_QOS_PORT_WQ_LIMIT] != 6'd0}};
    end else begin
      for (p = 0; p < NP; p = p + 1) begin
        rd_held_reg[p] <= grant_rd[p] ? rd_held_after[p] + 1'b1 : rd_held_after[p];
        wr_held_reg[p] <= grant_wr[p] ? wr_held_after[p] + 1'b1 : wr_held_after[p];
      end
      rd_under_reg <= (grant_rd & rd_take) | (~grant_rd & rd_keep);
      wr_under_reg <= (grant_wr & wr_take) | (~grant_wr & wr_keep);
    end
  end

  generate
    for (g = 0; g < NP; g = g + 1) begin : g_held
      assign rd_held[g*HRW+:HRW] = rd_held_reg[g];
      assign wr_held[g*HWW+:HWW] = wr_held_reg[g];
    end
  endgenerate

  // Eligibility. A locked line waits for its copy, and a copy read needs room for
  // its write as well.
  assign active = ctrl_enable & rst_n;

  always @* begin
    for (p = 0; p < NR; p = p + 1) begin
      eligible[p] = active & req_valid[p] & (req_write[p] ?
          room_wq[req_sc[p]*NR+p] : room_rq[req_sc[p]*NR+p]);
    end
    for (p = 0; p < NP; p = p + 1) begin
      eligible[p] = eligible[p] & tokens_ok[p] & (req_write[p] ? wr_under_reg[p] : rd_under_reg[p]);
    end
    for (p = 0; p < NL; p = p + 1) begin
      eligible[p] = eligible[p] & ~locked[p];
    end
    eligible[COPY] = eligible[COPY] & room_wq[req_sc[COPY]*NR+COPY];
  end

  // A port at its own read or write limit keeps a round of the round robin open until
  // its entries come back, whether or not it has a request up at that moment. A port
  // that its bucket stops does not, nor one that only waits for room in a queue, which
  // may be stalled for long. A port that was eligible in one of the last GAP_CYCLES
  // cycles also keeps the round open, because a port whose bursts are single lines
  // drops its request for a few cycles now and then and would lose its credit at the
  // reloads that fall into those gaps.
  localparam GAP_CYCLES = 8;
  reg [NP-1:0] seen_reg[0:GAP_CYCLES-1];
  reg [NP-1:0] seen_recent;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < GAP_CYCLES; k = k + 1) seen_reg[k] <= {NP{1'b0}};
    end else begin
      seen_reg[0] <= eligible[NP-1:0];
      for (k = 1; k < GAP_CYCLES; k = k + 1) seen_reg[k] <= seen_reg[k-1];
    end
  end

  always @* begin
    seen_recent = {NP{1'b0}};
    for (k = 0; k < GAP_CYCLES; k = k + 1) seen_recent = seen_recent | seen_reg[k];
    blocked = {NR{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      blocked[p] = active & tokens_ok[p] & ((~rd_under_reg[p] & |rd_held_reg[p]) |
          (~wr_under_reg[p] & |wr_held_reg[p]) | seen_recent[p]);
    end
  end

  // Slot owner first, then a mitigation charge, then the round robin
  assign owner_hit = {2'b00, stream_owner_reg} & eligible;
  assign charge = active & mit_owner_reg & |mit_count_reg & ~|owner_hit;
  assign wrr_take = ~|owner_hit & ~charge;
  assign grant = |owner_hit ? owner_hit : (charge ? {NR{1'b0}} : wrr_pick);

  sl_qos_wrr #(
      .RESET_PORT_WEIGHT (PORT_RESET[`SL_QOS_PORT_WEIGHT]),
      .RESET_SCRUB_WEIGHT(CFG_RESET[`SL_QOS_CFG_SCRUB_WEIGHT]),
      .RESET_COPY_WEIGHT (RESET_COPY_WEIGHT)
  ) u_wrr (
      .clk        (clk),
      .rst_n      (rst_n),
      .weight     ({copy_weight_reg, scrub_weight_reg, weight_reg}),
      .weight_next({cfg_copy_weight, cfg_scrub_weight, cfg_weight}),
      .commit     (commit_now),
      .eligible   (eligible),
      .blocked    (blocked),
      .urgent     ({2'b00, class_reg}),
      .take       (wrr_take),
      .pick       (wrr_pick),
      .hold       (wrr_hold),
      .credit     (credit)
  );

  // Frame pointer. While a commit is pending the pointer moves every cycle, even with no
  // eligible requester, so that the frame wraps and the commit lands. A slot in which the
  // round robin holds its round goes by unused, so that the streaming slots keep their
  // pace. The owner of the next slot is looked up from the registered pointer and kept
  // decoded in a register.
  assign advance = |grant | charge | qos_commit_req | wrr_hold;
  assign ptr_inc = ptr_last ? {IW{1'b0}} : ptr_reg + 1'b1;
  assign code_next_slot = slot_reg[ptr_inc*SW+:SW];
  assign mit_sum = {2'b00, mit_count_reg} + {9'd0, mit_charge[0]} + {9'd0, mit_charge[1]} -
      {9'd0, charge};

  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_reg <= {IW{1'b0}};
      ptr_last_reg <= RESET_LAST == {IW{1'b0}};
      {mit_owner_reg, stream_owner_reg} <= owner_decode(SLOT_RESET[SW-1:0], CLASS_RESET[NP-1:0]);
      mit_count_reg <= 8'd0;
    end else begin
      if (commit_now) begin
        ptr_reg <= {IW{1'b0}};
        ptr_last_reg <= cfg_frame_last == {IW{1'b0}};
        {mit_owner_reg, stream_owner_reg} <= owner_decode(cfg_qos_slot[SW-1:0], cfg_class);
      end else if (advance) begin
        ptr_reg <= ptr_inc;
        ptr_last_reg <= ptr_inc == frame_last_reg;
        {mit_owner_reg, stream_owner_reg} <= owner_decode(code_next_slot, class_reg);
      end
      mit_count_reg <= (mit_sum > {2'b00, MIT_MAX}) ? MIT_MAX : mit_sum[7:0];
    end
  end

  // Handshakes
  assign s_req_ready = grant[NP-1:0];
  assign s_scrub_ready = grant[SCRUB];
  assign s_copy_ready = grant[COPY];
  assign wr_admit = grant[NP-1:0] & s_req_write;

  // Located requesters: the six ports, then the scrubber
  wire    [            NL-1:0] loc_sc = {s_scrub_sc, s_req_sc};
  wire    [        NL*BKW-1:0] loc_bank = {s_scrub_bank, s_req_bank};
  wire    [        NL*RWW-1:0] loc_row = {s_scrub_row, s_req_row};
  wire    [        NL*CLW-1:0] loc_col = {s_scrub_col, s_req_col};
  wire    [        NL*SBW-1:0] loc_spare_idx = {s_scrub_spare_idx, s_req_spare_idx};
  wire    [        NL*RWW-1:0] loc_spare_row = {s_scrub_spare_row, s_req_spare_row};

  // Lock and redirect of each located line, from the map's registers and the repair
  // unit's registers only, so that the late grant just selects the result
  reg     [        NL*BKW-1:0] phys_bank;
  reg     [        NL*RWW-1:0] phys_row;
  reg     [           BKW-1:0] line_bank;
  reg     [           RWW-1:0] line_row;
  reg     [           CLW-1:0] line_col;
  reg     [           SBW-1:0] line_idx;
  reg     [           SBW-1:0] spared;
  reg     [           SBW-1:0] lender;
  reg     [`SL_REP_RANK_W-1:0] rank_sel;
  reg                          below;
  reg                          copied;
  reg                          spare_hit;
  reg                          row_phase_ok;
  reg                          row_hit;
  integer                      e;

  always @* begin
    for (p = 0; p < NL; p = p + 1) begin
      line_bank = loc_bank[p*BKW+:BKW];
      line_row  = loc_row[p*RWW+:RWW];
      line_col  = loc_col[p*CLW+:CLW];
      line_idx  = loc_spare_idx[p*SBW+:SBW];

      // Window lines
      locked[p] = 1'b0;
      for (e = 0; e < NWIN; e = e + 1) begin
        if (s_lock_valid[e] && s_lock_sc[e] == loc_sc[p] && s_lock_bank[e*BKW+:BKW] == line_bank &&
            s_lock_row[e*RWW+:RWW] == line_row && s_lock_col[e*CLW+:CLW] == line_col) begin
          locked[p] = 1'b1;
        end
      end

      // Spared bank of the line's {sc, rank}: lines below the copy pointer have moved.
      // The pointer ends in the row after the last line, so the compare takes the
      // row as well, also for the row of a PPR.
      below = {line_row, line_col} < {s_copy_next_row, s_copy_next_col};
      rank_sel = {loc_sc[p], line_bank[BKW-1]};
      spared = s_spare_bank[rank_sel*SBW+:SBW];
      copied = !(s_spare_busy && s_spare_sel == rank_sel) || below;
      spare_hit = s_spare_valid[rank_sel] && line_bank[SBW-1:0] == spared && copied;
      lender = line_idx + {{(SBW - 1) {1'b0}}, line_idx >= spared};

      // Row of a PPR: served from its staging row as far as the copy has gone
      case (s_redir_phase)
        `SL_REP_PHASE_IN:   row_phase_ok = below;
        `SL_REP_PHASE_HELD: row_phase_ok = 1'b1;
        `SL_REP_PHASE_OUT:  row_phase_ok = !below;
        default:            row_phase_ok = 1'b0;
      endcase
      row_hit = s_redir_valid && s_redir_sc == loc_sc[p] && s_redir_bank == line_bank &&
          s_redir_row == line_row && row_phase_ok;

      if (row_hit) begin
        phys_bank[p*BKW+:BKW] = s_redir_dst_bank;
        phys_row[p*RWW+:RWW]  = s_redir_dst_row;
      end else if (spare_hit) begin
        phys_bank[p*BKW+:BKW] = {line_bank[BKW-1], lender};
        phys_row[p*RWW+:RWW]  = loc_spare_row[p*RWW+:RWW];
      end else begin
        phys_bank[p*BKW+:BKW] = line_bank;
        phys_row[p*RWW+:RWW]  = line_row;
      end
    end
  end

  // Insert payload of the granted requester. A copy read goes to its physical
  // source and carries its window entry in the slot field.
  always @* begin
    ins_valid_next = {NSC{1'b0}};
    ins_port_next = {PW{1'b0}};
    ins_bank_next = grant[COPY] ? s_copy_bank : {BKW{1'b0}};
    ins_row_next = grant[COPY] ? s_copy_row : {RWW{1'b0}};
    ins_col_next = grant[COPY] ? s_copy_col : {CLW{1'b0}};
    ins_slot_next  = grant[COPY] ? {{(`SL_RTN_SLOT_W - `SL_REP_WIN_W) {1'b0}}, s_copy_slot} :
        {`SL_RTN_SLOT_W{1'b0}};
    ins_mask_next = {`SL_MASK_W{1'b0}};
    ins_data_next = {`SL_LINE_W{1'b0}};
    for (p = 0; p < NR; p = p + 1) begin
      if (grant[p]) begin
        ins_valid_next[req_sc[p]] = 1'b1;
        ins_port_next = ins_port_next | p[PW-1:0];
      end
    end
    for (p = 0; p < NL; p = p + 1) begin
      if (grant[p]) begin
        ins_bank_next = ins_bank_next | phys_bank[p*BKW+:BKW];
        ins_row_next  = ins_row_next | phys_row[p*RWW+:RWW];
        ins_col_next  = ins_col_next | loc_col[p*CLW+:CLW];
      end
    end
    for (p = 0; p < NP; p = p + 1) begin
      if (grant[p]) begin
        ins_slot_next = ins_slot_next | s_req_slot[p*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W];
        ins_mask_next = ins_mask_next | s_req_mask[p*`SL_MASK_W+:`SL_MASK_W];
        ins_data_next = ins_data_next | s_req_data[p*`SL_LINE_W+:`SL_LINE_W];
      end
    end
  end

  // The fields are copied per subchannel to halve the fan-out into each scheduler's
  // queue compares. A copy loads only with a grant into its own subchannel, so that
  // synthesis does not merge the two.
  always @(posedge clk) begin
    if (!rst_n) begin
      ins_valid_reg <= {NSC{1'b0}};
      ins_write_reg <= {NSC{1'b0}};
      ins_port_reg <= {(NSC * PW) {1'b0}};
      ins_stream_reg <= {NSC{1'b0}};
      ins_bank_reg <= {(NSC * `SL_BANK_W) {1'b0}};
      ins_row_reg <= {(NSC * `SL_ROW_W) {1'b0}};
      ins_col_reg <= {(NSC * `SL_COL_W) {1'b0}};
      ins_slot_reg <= {(NSC * `SL_RTN_SLOT_W) {1'b0}};
    end else begin
      ins_valid_reg <= ins_valid_next;
      for (k = 0; k < NSC; k = k + 1) begin
        if (ins_valid_next[k]) begin
          ins_write_reg[k] <= |(grant & req_write);
          ins_port_reg[k*PW+:PW] <= ins_port_next;
          ins_stream_reg[k] <= |(grant[NP-1:0] & class_reg);
          ins_bank_reg[k*`SL_BANK_W+:`SL_BANK_W] <= ins_bank_next;
          ins_row_reg[k*`SL_ROW_W+:`SL_ROW_W] <= ins_row_next;
          ins_col_reg[k*`SL_COL_W+:`SL_COL_W] <= ins_col_next;
          ins_slot_reg[k*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W] <= ins_slot_next;
        end
      end
    end
  end

  // Line data is not reset: it is only read with m_ins_valid
  always @(posedge clk) begin
    if (|grant) begin
      ins_mask_reg <= ins_mask_next;
      ins_data_reg <= ins_data_next;
    end
  end

  assign m_ins_valid = ins_valid_reg & {NSC{rst_n}};
  assign m_ins_write = ins_write_reg;
  assign m_ins_port = ins_port_reg;
  assign m_ins_stream = ins_stream_reg;
  assign m_ins_bank = ins_bank_reg;
  assign m_ins_row = ins_row_reg;
  assign m_ins_col = ins_col_reg;
  assign m_ins_slot = ins_slot_reg;
  assign m_ins_mask = ins_mask_reg;
  assign m_ins_data = ins_data_reg;

  // Unused register bits, and state read only by the bound checker
  wire unused_cfg = &{1'b0, cfg_qos_cfg[15], cfg_qos_cfg[7], cfg_qos_class[DW-1:NP], credit,
      bucket_level, rq_occupancy, wq_occupancy, rq_total, wq_total, rd_held, wr_held};

endmodule
