// Unit testbench of the channel arbiter against a cycle model of the QoS rules

`timescale 1ns / 1ps
`include "sl_defs.vh"

module tb_sl_qos;

  localparam int NP = `SL_NUM_PORTS;
  localparam int NR = `SL_NUM_REQ;
  localparam int SCRUB = `SL_REQ_SCRUB;
  localparam int COPY = `SL_REQ_COPY;
  localparam int NWIN = `SL_REP_WIN;
  localparam int NSC = `SL_NUM_SC;
  localparam int NQ = 4;
  localparam int WINDOW = 20000;
  localparam int HOLD_MAX = 1023;
  localparam int GAP_CYCLES = 8;
  localparam int MAX_ERRORS_SHOWN = 20;

  // Queue index: 0 and 1 are the read queues, 2 and 3 the write queues of subchannel 0 and 1
  localparam int DEPTH[NQ] = '{`SL_RQ_DEPTH, `SL_RQ_DEPTH, `SL_WQ_DEPTH, `SL_WQ_DEPTH};

  // Design under test
  logic                                    clk = 1'b0;
  logic                                    rst_n;
  logic                                    ctrl_enable;
  logic [               `SL_NUM_PORTS-1:0] s_req_valid;
  logic [               `SL_NUM_PORTS-1:0] s_req_ready;
  logic [               `SL_NUM_PORTS-1:0] s_req_write;
  logic [               `SL_NUM_PORTS-1:0] s_req_sc;
  logic [    `SL_NUM_PORTS*`SL_BANK_W-1:0] s_req_bank;
  logic [     `SL_NUM_PORTS*`SL_ROW_W-1:0] s_req_row;
  logic [     `SL_NUM_PORTS*`SL_COL_W-1:0] s_req_col;
  logic [`SL_NUM_PORTS*`SL_RTN_SLOT_W-1:0] s_req_slot;
  logic [    `SL_NUM_PORTS*`SL_MASK_W-1:0] s_req_mask;
  logic [    `SL_NUM_PORTS*`SL_LINE_W-1:0] s_req_data;
  logic                                    s_scrub_valid;
  logic                                    s_scrub_ready;
  logic                                    s_scrub_sc;
  logic [                  `SL_BANK_W-1:0] s_scrub_bank;
  logic [                   `SL_ROW_W-1:0] s_scrub_row;
  logic [                   `SL_COL_W-1:0] s_scrub_col;
  logic [`SL_NUM_PORTS*`SL_REP_BANK_W-1:0] s_req_spare_idx;
  logic [     `SL_NUM_PORTS*`SL_ROW_W-1:0] s_req_spare_row;
  logic [              `SL_REP_BANK_W-1:0] s_scrub_spare_idx;
  logic [                   `SL_ROW_W-1:0] s_scrub_spare_row;
  logic                                    s_copy_valid;
  logic                                    s_copy_ready;
  logic                                    s_copy_sc;
  logic [                  `SL_BANK_W-1:0] s_copy_bank;
  logic [                   `SL_ROW_W-1:0] s_copy_row;
  logic [                   `SL_COL_W-1:0] s_copy_col;
  logic [               `SL_REP_WIN_W-1:0] s_copy_slot;
  logic [               `SL_REP_RANKS-1:0] s_spare_valid;
  logic [`SL_REP_RANKS*`SL_REP_BANK_W-1:0] s_spare_bank;
  logic                                    s_spare_busy;
  logic [              `SL_REP_RANK_W-1:0] s_spare_sel;
  logic [                   `SL_ROW_W-1:0] s_copy_next_row;
  logic [                   `SL_COL_W-1:0] s_copy_next_col;
  logic                                    s_redir_valid;
  logic                                    s_redir_sc;
  logic [                  `SL_BANK_W-1:0] s_redir_bank;
  logic [                   `SL_ROW_W-1:0] s_redir_row;
  logic [             `SL_REP_PHASE_W-1:0] s_redir_phase;
  logic [                  `SL_BANK_W-1:0] s_redir_dst_bank;
  logic [                   `SL_ROW_W-1:0] s_redir_dst_row;
  logic [                 `SL_REP_WIN-1:0] s_lock_valid;
  logic [                 `SL_REP_WIN-1:0] s_lock_sc;
  logic [      `SL_REP_WIN*`SL_BANK_W-1:0] s_lock_bank;
  logic [       `SL_REP_WIN*`SL_ROW_W-1:0] s_lock_row;
  logic [       `SL_REP_WIN*`SL_COL_W-1:0] s_lock_col;
  logic [                  `SL_NUM_SC-1:0] m_ins_valid;
  logic [                  `SL_NUM_SC-1:0] m_ins_write;
  logic [       `SL_NUM_SC*`SL_PORT_W-1:0] m_ins_port;
  logic [                  `SL_NUM_SC-1:0] m_ins_stream;
  logic [       `SL_NUM_SC*`SL_BANK_W-1:0] m_ins_bank;
  logic [        `SL_NUM_SC*`SL_ROW_W-1:0] m_ins_row;
  logic [        `SL_NUM_SC*`SL_COL_W-1:0] m_ins_col;
  logic [   `SL_NUM_SC*`SL_RTN_SLOT_W-1:0] m_ins_slot;
  logic [                  `SL_MASK_W-1:0] m_ins_mask;
  logic [                  `SL_LINE_W-1:0] m_ins_data;
  logic [               `SL_NUM_PORTS-1:0] wr_admit;
  logic [                2*`SL_NUM_SC-1:0] s_rq_free_valid;
  logic [     2*`SL_NUM_SC*`SL_PORT_W-1:0] s_rq_free_port;
  logic [                  `SL_NUM_SC-1:0] s_wq_free_valid;
  logic [       `SL_NUM_SC*`SL_PORT_W-1:0] s_wq_free_port;
  logic [                  `SL_NUM_SC-1:0] s_wq_alloc_valid;
  logic [       `SL_NUM_SC*`SL_PORT_W-1:0] s_wq_alloc_port;
  logic [                  `SL_NUM_SC-1:0] mit_charge;
  logic [              `SL_APB_DATA_W-1:0] cfg_qos_cfg;
  logic [              `SL_APB_DATA_W-1:0] cfg_qos_class;
  logic [            8*`SL_APB_DATA_W-1:0] cfg_qos_slot;
  logic [`SL_NUM_PORTS*`SL_APB_DATA_W-1:0] cfg_qos_port;
  logic [`SL_NUM_PORTS*`SL_APB_DATA_W-1:0] cfg_qos_bucket;
  logic                                    qos_commit_req;
  logic                                    qos_commit_ack;

  sl_qos u_dut (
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

  always #5 clk = ~clk;

  // Bookkeeping
  string test_name;
  int unsigned seed;
  longint cycle;
  longint max_cycles;
  int errors;
  int checks;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  // QoS sets: index 0 is the register file (shadow), index 1 the model's committed set
  int set_len[2];
  int set_cap[2];
  int set_scrub_weight[2];
  int set_copy_weight[2];
  bit [NP-1:0] set_class[2];
  int set_slot[2][64];
  int set_weight[2][NP];
  int set_rq_limit[2][NP];
  int set_wq_limit[2][NP];
  int set_rq_guar[2][NP];
  int set_wq_guar[2][NP];
  int set_rate[2][NP];
  int set_burst[2][NP];

  task automatic set_reset_values(input int s);
    set_len[s] = 64;
    set_cap[s] = 48;
    set_scrub_weight[s] = 1;
    set_copy_weight[s] = 0;
    set_class[s] = 6'b001111;
    for (int i = 0; i < 64; i++) begin
      case (i % 8)
        0: set_slot[s][i] = 1;
        1: set_slot[s][i] = 2;
        2: set_slot[s][i] = 3;
        3: set_slot[s][i] = 4;
        5: set_slot[s][i] = 7;
        default: set_slot[s][i] = 0;
      endcase
    end
    for (int p = 0; p < NP; p++) begin
      set_weight[s][p] = 1;
      set_rq_limit[s][p] = 64;
      set_wq_limit[s][p] = 32;
      set_rq_guar[s][p] = 2;
      set_wq_guar[s][p] = 2;
      set_rate[s][p] = 256;
      set_burst[s][p] = 16;
    end
  endtask

  task automatic copy_set;
    set_len[1] = set_len[0];
    set_cap[1] = set_cap[0];
    set_scrub_weight[1] = set_scrub_weight[0];
    set_copy_weight[1] = set_copy_weight[0];
    set_class[1] = set_class[0];
    for (int i = 0; i < 64; i++) set_slot[1][i] = set_slot[0][i];
    for (int p = 0; p < NP; p++) begin
      set_weight[1][p] = set_weight[0][p];
      set_rq_limit[1][p] = set_rq_limit[0][p];
      set_wq_limit[1][p] = set_wq_limit[0][p];
      set_rq_guar[1][p] = set_rq_guar[0][p];
      set_wq_guar[1][p] = set_wq_guar[0][p];
      set_rate[1][p] = set_rate[0][p];
      set_burst[1][p] = set_burst[0][p];
    end
  endtask

  // Register words from the shadow set
  task automatic drive_cfg;
    cfg_qos_cfg = '0;
    cfg_qos_cfg[`SL_QOS_CFG_FRAME_LEN] = 7'(set_len[0]);
    cfg_qos_cfg[`SL_QOS_CFG_BE_RD_CAP] = 7'(set_cap[0]);
    cfg_qos_cfg[`SL_QOS_CFG_SCRUB_WEIGHT] = 8'(set_scrub_weight[0]);
    cfg_qos_cfg[`SL_QOS_CFG_COPY_WEIGHT] = 8'(set_copy_weight[0]);
    cfg_qos_class = {26'd0, set_class[0]};
    for (int i = 0; i < 64; i++) cfg_qos_slot[i*4+:4] = 4'(set_slot[0][i]);
    for (int p = 0; p < NP; p++) begin
      logic [31:0] word;
      word = '0;
      word[`SL_QOS_PORT_WEIGHT] = 8'(set_weight[0][p]);
      word[`SL_QOS_PORT_RQ_LIMIT] = 7'(set_rq_limit[0][p]);
      word[`SL_QOS_PORT_WQ_LIMIT] = 6'(set_wq_limit[0][p]);
      word[`SL_QOS_PORT_RQ_GUAR] = 3'(set_rq_guar[0][p]);
      word[`SL_QOS_PORT_WQ_GUAR] = 3'(set_wq_guar[0][p]);
      cfg_qos_port[p*32+:32] = word;
      word = '0;
      word[`SL_QOS_BUCKET_RATE] = 9'(set_rate[0][p]);
      word[`SL_QOS_BUCKET_BURST] = 8'(set_burst[0][p]);
      cfg_qos_bucket[p*32+:32] = word;
    end
  endtask

  // Model of the arbiter, written from the interface rules
  int m_ptr;
  int m_mit;
  int m_credit[NR];
  int m_hold;
  // Eligibility of each port in the last GAP_CYCLES cycles, newest first
  bit m_seen[GAP_CYCLES][NP];
  bit m_elig[NR];
  int m_last_pick;
  int m_level[NP];
  int m_occ[NR][NQ];

  function automatic int frame_last(input int s);
    return (set_len[s] == 0 || set_len[s] > 64) ? 63 : set_len[s] - 1;
  endfunction

  function automatic int bucket_cap(input int p);
    return (set_burst[1][p] == 0 ? 1 : set_burst[1][p]) * 256;
  endfunction

  function automatic int weight_of(input int s, input int r);
    // A copy weight of 0 counts as 1
    if (r == COPY) return (set_copy_weight[s] == 0) ? 1 : set_copy_weight[s];
    return (r == SCRUB) ? set_scrub_weight[s] : set_weight[s][r];
  endfunction

  function automatic int limit_of(input int p, input int q);
    return (q < 2) ? set_rq_limit[1][p] : set_wq_limit[1][p];
  endfunction

  function automatic int guar_of(input int p, input int q);
    return (q < 2) ? set_rq_guar[1][p] : set_wq_guar[1][p];
  endfunction

  function automatic bit capped_of(input int r);
    return (r >= NP) || !set_class[1][r];
  endfunction

  task automatic model_reset;
    set_reset_values(1);
    m_ptr = 0;
    m_mit = 0;
    for (int r = 0; r < NR; r++) m_credit[r] = weight_of(1, r);
    m_hold = 0;
    for (int i = 0; i < GAP_CYCLES; i++) for (int p = 0; p < NP; p++) m_seen[i][p] = 0;
    m_last_pick = NR - 1;
    for (int p = 0; p < NP; p++) m_level[p] = bucket_cap(p);
    for (int r = 0; r < NR; r++) for (int q = 0; q < NQ; q++) m_occ[r][q] = 0;
  endtask

  // Requests
  bit req_valid[NR];
  bit req_write[NR];
  int req_sc[NR];
  logic [`SL_BANK_W-1:0] req_bank[NR];
  logic [`SL_ROW_W-1:0] req_row[NR];
  logic [`SL_COL_W-1:0] req_col[NR];
  logic [`SL_RTN_SLOT_W-1:0] req_slot[NR];
  logic [`SL_MASK_W-1:0] req_mask[NR];
  logic [`SL_LINE_W-1:0] req_data[NR];
  logic [`SL_REP_BANK_W-1:0] req_spare_idx[NR];
  logic [`SL_ROW_W-1:0] req_spare_row[NR];

  // Repair state offered by the repair unit, and the small pool of lines that the
  // requests, the window and the redirects are drawn from so that they meet
  bit repair_mode;
  int repair_change_pct;
  bit lock_valid[NWIN];
  bit lock_sc[NWIN];
  logic [`SL_BANK_W-1:0] lock_bank[NWIN];
  logic [`SL_ROW_W-1:0] lock_row[NWIN];
  logic [`SL_COL_W-1:0] lock_col[NWIN];
  bit spare_valid[4];
  logic [`SL_REP_BANK_W-1:0] spare_bank[4];
  bit spare_busy;
  int spare_sel;
  logic [`SL_ROW_W-1:0] next_row;
  logic [`SL_COL_W-1:0] next_col;
  bit rrow_valid;
  bit rrow_sc;
  logic [`SL_BANK_W-1:0] rrow_bank;
  logic [`SL_ROW_W-1:0] rrow_row;
  int rrow_phase;
  logic [`SL_BANK_W-1:0] rrow_dst_bank;
  logic [`SL_ROW_W-1:0] rrow_dst_row;
  longint count_locked;
  longint count_spared;
  longint count_row;

  localparam logic [`SL_BANK_W-1:0] POOL_BANK[4] = '{6'd3, 6'd35, 6'd12, 6'd44};
  localparam logic [`SL_ROW_W-1:0] POOL_ROW[3] = '{18'h00010, 18'h00011, 18'h01234};

  function automatic logic [`SL_BANK_W-1:0] pool_bank();
    return POOL_BANK[$urandom_range(3, 0)];
  endfunction

  function automatic logic [`SL_ROW_W-1:0] pool_row();
    return POOL_ROW[$urandom_range(2, 0)];
  endfunction

  function automatic logic [`SL_COL_W-1:0] pool_col();
    return `SL_COL_W'($urandom_range(3, 0));
  endfunction

  // New repair state: window lines, spared banks with a copy pointer, and a PPR row
  task automatic random_repair_state();
    for (int e = 0; e < NWIN; e++) begin
      lock_valid[e] = $urandom_range(1, 0);
      lock_sc[e] = $urandom_range(1, 0);
      lock_bank[e] = pool_bank();
      lock_row[e] = pool_row();
      lock_col[e] = pool_col();
    end
    for (int k = 0; k < 4; k++) begin
      spare_valid[k] = $urandom_range(2, 0) == 0;
      spare_bank[k]  = POOL_BANK[$urandom_range(3, 0)][`SL_REP_BANK_W-1:0];
    end
    spare_busy = $urandom_range(1, 0);
    spare_sel = $urandom_range(3, 0);
    next_row = pool_row();
    next_col = pool_col();
    rrow_valid = $urandom_range(2, 0) == 0;
    rrow_sc = $urandom_range(1, 0);
    rrow_bank = pool_bank();
    rrow_row = pool_row();
    rrow_phase = $urandom_range(3, 0);
    rrow_dst_bank = `SL_BANK_W'($urandom);
    rrow_dst_row = `SL_ROW_W'($urandom);
  endtask

  task automatic clear_repair_state();
    for (int e = 0; e < NWIN; e++) lock_valid[e] = 0;
    for (int k = 0; k < 4; k++) spare_valid[k] = 0;
    spare_busy = 0;
    rrow_valid = 0;
  endtask

  task automatic drive_repair_state();
    for (int e = 0; e < NWIN; e++) begin
      s_lock_valid[e] = lock_valid[e];
      s_lock_sc[e] = lock_sc[e];
      s_lock_bank[e*`SL_BANK_W+:`SL_BANK_W] = lock_bank[e];
      s_lock_row[e*`SL_ROW_W+:`SL_ROW_W] = lock_row[e];
      s_lock_col[e*`SL_COL_W+:`SL_COL_W] = lock_col[e];
    end
    for (int k = 0; k < 4; k++) begin
      s_spare_valid[k] = spare_valid[k];
      s_spare_bank[k*`SL_REP_BANK_W+:`SL_REP_BANK_W] = spare_bank[k];
    end
    s_spare_busy = spare_busy;
    s_spare_sel = 2'(spare_sel);
    s_copy_next_row = next_row;
    s_copy_next_col = next_col;
    s_redir_valid = rrow_valid;
    s_redir_sc = rrow_sc;
    s_redir_bank = rrow_bank;
    s_redir_row = rrow_row;
    s_redir_phase = 2'(rrow_phase);
    s_redir_dst_bank = rrow_dst_bank;
    s_redir_dst_row = rrow_dst_row;
  endtask

  // A line of the window is locked for the ports and the scrubber
  function automatic bit model_locked(input int r);
    for (int e = 0; e < NWIN; e++) begin
      if (lock_valid[e] && lock_sc[e] == req_sc[r][0] && lock_bank[e] == req_bank[r] &&
          lock_row[e] == req_row[r] && lock_col[e] == req_col[r])
        return 1;
    end
    return 0;
  endfunction

  // Physical location of a granted line: the staging row of a PPR row as far as its copy
  // has gone, a lender's reserve for a spared bank below the copy pointer, or the line
  // itself. A copy read is never redirected.
  task automatic model_location(input int r, output logic [`SL_BANK_W-1:0] bank,
                                output logic [`SL_ROW_W-1:0] row);
    int k;
    int f;
    int lender;
    bit row_hit;
    bit phase_ok;
    bit below;
    bank = req_bank[r];
    row  = req_row[r];
    if (r == COPY) return;
    // The copy pointer ends one line past the last one, in the next row
    below = (req_row[r] < next_row) || (req_row[r] == next_row && req_col[r] < next_col);
    case (rrow_phase)
      1: phase_ok = below;
      2: phase_ok = 1;
      3: phase_ok = !below;
      default: phase_ok = 0;
    endcase
    row_hit = rrow_valid && rrow_sc == req_sc[r][0] && rrow_bank == req_bank[r] &&
        rrow_row == req_row[r] && phase_ok;
    if (row_hit) begin
      bank = rrow_dst_bank;
      row  = rrow_dst_row;
      count_row++;
      return;
    end
    k = 2 * req_sc[r] + req_bank[r][5];
    f = spare_bank[k];
    if (spare_valid[k] && req_bank[r][4:0] == f && (!(spare_busy && spare_sel == k) || below)) begin
      lender = req_spare_idx[r] + ((req_spare_idx[r] >= f) ? 1 : 0);
      bank = {req_bank[r][5], 5'(lender)};
      row = req_spare_row[r];
      count_spared++;
    end
  endtask

  function automatic int target_queue(input int r);
    return (req_write[r] ? 2 : 0) + req_sc[r];
  endfunction

  function automatic bit model_room(input int r, input int q);
    int used;
    int held;
    used = 0;
    held = 0;
    for (int i = 0; i < NR; i++) used += m_occ[i][q];
    for (int p = 0; p < NP; p++) begin
      if (p != r && guar_of(p, q) > m_occ[p][q]) held += guar_of(p, q) - m_occ[p][q];
    end
    if (DEPTH[q] - used > held) return 1;
    return r < NP && m_occ[r][q] < guar_of(r, q) && DEPTH[q] - used > 0;
  endfunction

  function automatic int capped_count(input int q);
    int count;
    count = 0;
    for (int r = 0; r < NR; r++) if (capped_of(r)) count += m_occ[r][q];
    return count;
  endfunction

  function automatic bit at_limit(input int p);
    int reads;
    int writes;
    reads  = m_occ[p][0] + m_occ[p][1];
    writes = m_occ[p][2] + m_occ[p][3];
    return (reads > 0 && reads >= set_rq_limit[1][p]) ||
        (writes > 0 && writes >= set_wq_limit[1][p]);
  endfunction

  function automatic bit model_eligible(input int r);
    int q;
    if (!ctrl_enable || !req_valid[r]) return 0;
    q = target_queue(r);
    if (r < NP) begin
      if (m_level[r] < 256) return 0;
      if (m_occ[r][q&2] + m_occ[r][q|1] >= limit_of(r, q)) return 0;
    end
    if (!model_room(r, q)) return 0;
    if (q < 2 && capped_of(r) && capped_count(q) >= set_cap[1]) return 0;
    if (r == COPY && !model_room(r, q + 2)) return 0;
    if (r < COPY && model_locked(r)) return 0;
    return 1;
  endfunction

  // Decision of one cycle: grant (-1 for none), charge, and whether the round robin
  // decided and reloaded
  int d_grant;
  bit d_charge;
  bit d_wrr;
  bit d_reload;
  bit d_take;
  bit d_wait;

  function automatic bit seen_recent(input int p);
    for (int i = 0; i < GAP_CYCLES; i++) if (m_seen[i][p]) return 1;
    return 0;
  endfunction

  task automatic model_decide;
    bit elig[NR];
    bit cand[NR];
    bit any_credit;
    bit any_weight;
    bit any_held;
    int owner;
    for (int r = 0; r < NR; r++) elig[r] = model_eligible(r);
    for (int r = 0; r < COPY; r++)
      if (ctrl_enable && req_valid[r] && model_locked(r)) count_locked++;
    for (int r = 0; r < NR; r++) m_elig[r] = elig[r];
    owner = set_slot[1][m_ptr];
    d_grant = -1;
    d_charge = 0;
    d_wrr = 0;
    d_reload = 0;
    d_take = 0;
    d_wait = 0;
    if (owner >= 1 && owner <= NP && set_class[1][owner-1] && elig[owner-1]) begin
      d_grant = owner - 1;
      return;
    end
    if (owner == 7 && m_mit > 0 && ctrl_enable) begin
      d_charge = 1;
      return;
    end
    d_take = 1;
    any_credit = 0;
    any_weight = 0;
    any_held = 0;
    for (int r = 0; r < NR; r++) begin
      if (elig[r] && m_credit[r] > 0) any_credit = 1;
      if (elig[r] && weight_of(1, r) > 0) any_weight = 1;
      // A port at its own read or write limit, or eligible in one of the last
      // GAP_CYCLES cycles, keeps the round open while it has tokens and credit
      if (r < NP && ctrl_enable && m_credit[r] > 0 && m_level[r] >= 256 && (at_limit(
              r
          ) || seen_recent(
              r
          )))
        any_held = 1;
    end
    // An eligible streaming port ends the hold
    for (int r = 0; r < NP; r++) if (elig[r] && set_class[1][r]) any_held = 0;
    if (!any_credit && any_held && m_hold < HOLD_MAX) begin
      d_wait = 1;
      return;
    end
    for (int r = 0; r < NR; r++) begin
      if (any_credit) cand[r] = elig[r] && m_credit[r] > 0;
      else if (any_weight) cand[r] = elig[r] && weight_of(1, r) > 0;
      else cand[r] = elig[r];
    end
    for (int i = 1; i <= NR; i++) begin
      int r;
      r = (m_last_pick + i) % NR;
      if (cand[r]) begin
        d_grant = r;
        d_wrr = 1;
        d_reload = !any_credit;
        break;
      end
    end
  endtask

  // Scheduler queues: entries with the cycle at which the scheduler frees them
  int q_port[NQ][$];
  longint q_due[NQ][$];
  bit q_stall[NQ];
  int delay_min;
  int delay_max;
  int alloc_pct;
  int mit_pct[NSC];

  // Frees, allocations and charges driven this cycle
  int free_port[NQ][2];
  int free_count[NQ];
  int alloc_port[NQ];

  // Traffic knobs
  int active_pct[NR];
  int write_pct[NR];
  int sc_mode[NR];

  // Commit handshake, as the register file does it
  bit commit_pending;
  longint commit_start;
  longint commit_done;
  int commits_done;

  // Insert expected in the next cycle
  bit exp_ins;
  int exp_sc;
  bit exp_write;
  int exp_port;
  bit exp_stream;
  logic [`SL_BANK_W-1:0] exp_bank;
  logic [`SL_ROW_W-1:0] exp_row;
  logic [`SL_COL_W-1:0] exp_col;
  logic [`SL_RTN_SLOT_W-1:0] exp_slot;
  logic [`SL_MASK_W-1:0] exp_mask;
  logic [`SL_LINE_W-1:0] exp_data;

  // Grant counts
  longint grants_total[NR];
  longint window_grants[NR];
  longint window_start;
  int windows_left;
  longint charges_total;

  function automatic int pick_sc(input int r);
    if (sc_mode[r] == 1) return 0;
    if (sc_mode[r] == 2) return 1;
    return $urandom_range(1, 0);
  endfunction

  task automatic new_request(input int r);
    req_valid[r] = 1;
    req_write[r] = (r < NP) && ($urandom_range(99, 0) < write_pct[r]);
    req_sc[r] = pick_sc(r);
    req_bank[r] = `SL_BANK_W'($urandom);
    req_row[r] = `SL_ROW_W'($urandom);
    req_col[r] = `SL_COL_W'($urandom);
    req_spare_idx[r] = '0;
    req_spare_row[r] = '0;
    if (repair_mode) begin
      if ($urandom_range(3, 0) != 0) begin
        req_bank[r] = pool_bank();
        req_row[r]  = pool_row();
        req_col[r]  = pool_col();
      end
      req_spare_idx[r] = `SL_REP_BANK_W'($urandom_range(30, 0));
      req_spare_row[r] = `SL_ROW_W'($urandom);
    end
    if (r == COPY) begin
      req_slot[r] = `SL_RTN_SLOT_W'($urandom_range(NWIN - 1, 0));
      req_mask[r] = '0;
      req_data[r] = '0;
    end else if (r < NP) begin
      req_slot[r] = `SL_RTN_SLOT_W'($urandom);
      req_mask[r] = {$urandom, $urandom};
      for (int i = 0; i < `SL_LINE_W / 32; i++) req_data[r][i*32+:32] = $urandom;
    end else begin
      req_slot[r] = '0;
      req_mask[r] = '0;
      req_data[r] = '0;
    end
  endtask

  task automatic drive_requests;
    for (int r = 0; r < NR; r++) begin
      if (r == COPY && !repair_mode) continue;
      if (!req_valid[r] && $urandom_range(99, 0) < active_pct[r]) new_request(r);
    end
    if (repair_mode && $urandom_range(99, 0) < repair_change_pct) random_repair_state();
    for (int p = 0; p < NP; p++) begin
      s_req_valid[p] = req_valid[p];
      s_req_write[p] = req_write[p];
      s_req_sc[p] = req_sc[p][0];
      s_req_bank[p*`SL_BANK_W+:`SL_BANK_W] = req_bank[p];
      s_req_row[p*`SL_ROW_W+:`SL_ROW_W] = req_row[p];
      s_req_col[p*`SL_COL_W+:`SL_COL_W] = req_col[p];
      s_req_slot[p*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W] = req_slot[p];
      s_req_mask[p*`SL_MASK_W+:`SL_MASK_W] = req_mask[p];
      s_req_data[p*`SL_LINE_W+:`SL_LINE_W] = req_data[p];
    end
    s_scrub_valid = req_valid[SCRUB];
    s_scrub_sc = req_sc[SCRUB][0];
    s_scrub_bank = req_bank[SCRUB];
    s_scrub_row = req_row[SCRUB];
    s_scrub_col = req_col[SCRUB];
    for (int p = 0; p < NP; p++) begin
      s_req_spare_idx[p*`SL_REP_BANK_W+:`SL_REP_BANK_W] = req_spare_idx[p];
      s_req_spare_row[p*`SL_ROW_W+:`SL_ROW_W] = req_spare_row[p];
    end
    s_scrub_spare_idx = req_spare_idx[SCRUB];
    s_scrub_spare_row = req_spare_row[SCRUB];
    s_copy_valid = req_valid[COPY];
    s_copy_sc = req_sc[COPY][0];
    s_copy_bank = req_bank[COPY];
    s_copy_row = req_row[COPY];
    s_copy_col = req_col[COPY];
    s_copy_slot = req_slot[COPY][`SL_REP_WIN_W-1:0];
    drive_repair_state();
  endtask

  // Insert of the previous cycle's grant into the scheduler queues
  // The request fields come in one copy per subchannel, read on the valid one
  task automatic take_insert;
    int q;
    bit ins_write, ins_stream;
    bit [`SL_PORT_W-1:0] ins_port;
    bit [`SL_BANK_W-1:0] ins_bank;
    bit [`SL_ROW_W-1:0] ins_row;
    bit [`SL_COL_W-1:0] ins_col;
    bit [`SL_RTN_SLOT_W-1:0] ins_slot;
    check(m_ins_valid == (exp_ins ? (2'b01 << exp_sc) : 2'b00), $sformatf(
          "m_ins_valid %b, expected %0d on subchannel %0d", m_ins_valid, exp_ins, exp_sc));
    if (!exp_ins || m_ins_valid == 2'b00) return;
    ins_write = m_ins_write[exp_sc];
    ins_port = m_ins_port[exp_sc*`SL_PORT_W+:`SL_PORT_W];
    ins_stream = m_ins_stream[exp_sc];
    ins_bank = m_ins_bank[exp_sc*`SL_BANK_W+:`SL_BANK_W];
    ins_row = m_ins_row[exp_sc*`SL_ROW_W+:`SL_ROW_W];
    ins_col = m_ins_col[exp_sc*`SL_COL_W+:`SL_COL_W];
    ins_slot = m_ins_slot[exp_sc*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W];
    check({ins_write, ins_port, ins_stream} == {exp_write, 3'(exp_port), exp_stream}, $sformatf(
          "insert write/port/stream %0d/%0d/%0d, expected %0d/%0d/%0d",
          ins_write,
          ins_port,
          ins_stream,
          exp_write,
          exp_port,
          exp_stream
          ));
    check({ins_bank, ins_row, ins_col, ins_slot} == {exp_bank, exp_row, exp_col, exp_slot},
          "insert address or return slot differs from the granted request");
    check(m_ins_mask == exp_mask && m_ins_data == exp_data,
          "insert mask or data differs from the granted request");
    q = (exp_write ? 2 : 0) + exp_sc;
    q_port[q].push_back(exp_port);
    q_due[q].push_back(cycle + $urandom_range(delay_max, delay_min));
    check(q_port[q].size() <= DEPTH[q], $sformatf("queue %0d holds %0d entries", q, q_port[q].size()
          ));
    if (exp_port == COPY) begin
      // The reserved entry of the copy write, released some time after the read
      q_port[q+2].push_back(COPY);
      q_due[q+2].push_back(cycle + $urandom_range(delay_max, delay_min) + delay_min);
      check(q_port[q+2].size() <= DEPTH[q+2], "copy reservation into a full write queue");
    end
  endtask

  task automatic drive_frees;
    for (int q = 0; q < NQ; q++) begin
      int limit;
      limit = (q < 2) ? 2 : 1;
      free_count[q] = 0;
      alloc_port[q] = -1;
      if (!q_stall[q]) begin
        int i;
        i = 0;
        while (i < q_port[q].size() && free_count[q] < limit) begin
          if (q_due[q][i] <= cycle) begin
            free_port[q][free_count[q]] = q_port[q][i];
            free_count[q]++;
            q_port[q].delete(i);
            q_due[q].delete(i);
          end else begin
            i++;
          end
        end
      end

      // Scrub write-back: only with two free entries, because a grant may be in flight
      if (q >= 2 && alloc_pct > 0 && $urandom_range(
              99, 0
          ) < alloc_pct && q_port[q].size() + 2 <= DEPTH[q]) begin
        alloc_port[q] = SCRUB;
        q_port[q].push_back(SCRUB);
        q_due[q].push_back(cycle + 1 + $urandom_range(delay_max, delay_min));
      end
    end
    s_rq_free_valid  = '0;
    s_rq_free_port   = '0;
    s_wq_free_valid  = '0;
    s_wq_free_port   = '0;
    s_wq_alloc_valid = '0;
    s_wq_alloc_port  = '0;
    for (int sc = 0; sc < NSC; sc++) begin
      for (int k = 0; k < free_count[sc]; k++) begin
        s_rq_free_valid[2*sc+k] = 1'b1;
        s_rq_free_port[(2*sc+k)*3+:3] = 3'(free_port[sc][k]);
      end
      if (free_count[2+sc] > 0) begin
        s_wq_free_valid[sc] = 1'b1;
        s_wq_free_port[sc*3+:3] = 3'(free_port[2+sc][0]);
      end
      if (alloc_port[2+sc] >= 0) begin
        s_wq_alloc_valid[sc] = 1'b1;
        s_wq_alloc_port[sc*3+:3] = 3'(alloc_port[2+sc]);
      end
    end
    for (int sc = 0; sc < NSC; sc++) mit_charge[sc] = $urandom_range(99, 0) < mit_pct[sc];
  endtask

  // Compare this cycle's grant, then step the model
  task automatic check_and_step;
    logic [NR-1:0] exp_vec;
    logic [NR-1:0] dut_vec;
    bit commit;
    int g;
    model_decide();
    g = d_grant;
    exp_vec = (g >= 0) ? (8'd1 << g) : 8'd0;
    dut_vec = {s_copy_ready, s_scrub_ready, s_req_ready};
    check(dut_vec === exp_vec, $sformatf(
          "grant %b, expected %b (slot %0d owner %0d, charge %0d)",
          dut_vec,
          exp_vec,
          m_ptr,
          set_slot[1][m_ptr],
          d_charge
          ));
    check(wr_admit === ((g >= 0 && g < NP && req_write[g]) ? (6'd1 << g) : 6'd0), $sformatf(
          "wr_admit %b", wr_admit));
    commit = commit_pending && m_ptr == frame_last(1);
    check(qos_commit_ack === commit, $sformatf(
          "commit ack %0d, expected %0d", qos_commit_ack, commit));

    // Insert expected next cycle
    exp_ins = g >= 0;
    if (g >= 0) begin
      exp_sc = req_sc[g];
      exp_write = req_write[g];
      exp_port = g;
      exp_stream = g < NP && set_class[1][g];
      model_location(g, exp_bank, exp_row);
      exp_col  = req_col[g];
      exp_slot = req_slot[g];
      exp_mask = req_mask[g];
      exp_data = req_data[g];
      grants_total[g]++;
      window_grants[g]++;
      req_valid[g] = 0;
    end
    if (d_charge) charges_total++;

    // Occupancy
    for (int q = 0; q < NQ; q++) begin
      for (int k = 0; k < free_count[q]; k++) m_occ[free_port[q][k]][q]--;
      if (alloc_port[q] >= 0) m_occ[alloc_port[q]][q]++;
    end
    if (g >= 0) m_occ[g][target_queue(g)]++;
    if (g == COPY) m_occ[g][target_queue(g)+2]++;

    // Buckets, with the rate and cap in force this cycle
    for (int p = 0; p < NP; p++) begin
      m_level[p] = m_level[p] + set_rate[1][p] - ((g == p) ? 256 : 0);
      if (m_level[p] > bucket_cap(p)) m_level[p] = bucket_cap(p);
    end

    // Round robin
    if (d_take) m_hold = d_wait ? m_hold + 1 : 0;
    if (d_wrr) begin
      // A reload carries what is left of each credit, at most two weights
      if (d_reload)
        for (int r = 0; r < NR; r++)
        m_credit[r] = weight_of(1, r) +
            ((m_credit[r] > 2 * weight_of(1, r)) ? 2 * weight_of(1, r) : m_credit[r]);
      if (m_credit[g] > 0) m_credit[g]--;
      m_last_pick = g;
    end

    for (int i = GAP_CYCLES - 1; i > 0; i--) m_seen[i] = m_seen[i-1];
    for (int p = 0; p < NP; p++) m_seen[0][p] = m_elig[p];

    // Charges
    m_mit = m_mit + mit_charge[0] + mit_charge[1] - d_charge;
    if (m_mit > 255) m_mit = 255;

    // Frame pointer and commit
    if (commit) begin
      copy_set();
      for (int r = 0; r < NR; r++) m_credit[r] = weight_of(1, r);
      m_hold = 0;
      m_ptr = 0;
      commit_pending = 0;
      commit_done = cycle;
      commits_done++;
    end else if (g >= 0 || d_charge || d_wait || commit_pending) begin
      m_ptr = (m_ptr == frame_last(1)) ? 0 : m_ptr + 1;
    end
  endtask

  task automatic start_commit;
    commit_pending = 1;
    commit_start   = cycle;
  endtask

  // Share of every requester from the committed set, all seven saturated: a streaming
  // port gets its own slots, and the remaining grants of a frame are split by weight
  task automatic expected_shares(input bit charges_saturated, output real share[NR]);
    int len;
    int owned[NR];
    int mit_slots;
    int grants;
    int spare;
    int weight_sum;
    int members;
    len = frame_last(1) + 1;
    mit_slots = 0;
    for (int r = 0; r < NR; r++) owned[r] = 0;
    for (int i = 0; i < len; i++) begin
      int code;
      code = set_slot[1][i];
      if (code >= 1 && code <= NP && set_class[1][code-1]) owned[code-1]++;
      else if (code == 7) mit_slots++;
    end
    grants = charges_saturated ? len - mit_slots : len;
    spare  = grants;
    for (int r = 0; r < NR; r++) spare -= owned[r];
    // An idle copy engine takes no share
    weight_sum = 0;
    members = 0;
    for (int r = 0; r < NR; r++) begin
      if (r != COPY || active_pct[COPY] > 0) begin
        weight_sum += weight_of(1, r);
        members++;
      end
    end
    for (int r = 0; r < NR; r++) begin
      real w;
      if (r == COPY && active_pct[COPY] == 0) begin
        share[r] = 0.0;
        continue;
      end
      w = (weight_sum == 0) ? 1.0 / members : real'(weight_of(1, r)) / weight_sum;
      share[r] = (owned[r] + spare * w) / grants;
    end
  endtask

  bit share_charges;

  task automatic close_window;
    real expected[NR];
    longint sum;
    expected_shares(share_charges, expected);
    sum = 0;
    for (int r = 0; r < NR; r++) sum += window_grants[r];
    check(sum > 0, "no grant in a share window");
    $display("share window ending at cycle %0d: %0d grants", cycle, sum);
    for (int r = 0; r < NR; r++) begin
      real got;
      bit  ok;
      got = (sum > 0) ? real'(window_grants[r]) / sum : 0.0;
      if (expected[r] == 0.0) ok = got <= 0.001;
      else ok = got >= 0.95 * expected[r] && got <= 1.05 * expected[r];
      $display("  requester %0d: share %0.4f, programmed %0.4f, ratio %0.4f", r, got, expected[r],
               (expected[r] == 0.0) ? 0.0 : got / expected[r]);
      check(ok, $sformatf("requester %0d share %0.4f outside 5%% of %0.4f", r, got, expected[r]));
    end
    for (int r = 0; r < NR; r++) window_grants[r] = 0;
    window_start = cycle;
    windows_left--;
  endtask

  // Random QoS set in the shadow registers
  task automatic random_set(input bit keep_flowing);
    int pick;
    pick = $urandom_range(9, 0);
    set_len[0] = (pick == 0) ? 0 : (pick == 1) ? $urandom_range(127, 65) : $urandom_range(64, 1);
    set_cap[0] = keep_flowing ? $urandom_range(64, 24) : $urandom_range(64, 0);
    set_scrub_weight[0] = $urandom_range(4, 0);
    if (repair_mode) set_copy_weight[0] = $urandom_range(4, 0);
    set_class[0] = 6'($urandom);
    for (int i = 0; i < 64; i++) begin
      pick = $urandom_range(19, 0);
      set_slot[0][i] = (pick < 8) ?
          0 : (pick < 17) ? $urandom_range(6, 1) : (pick < 19) ? 7 : $urandom_range(15, 8);
    end
    for (int p = 0; p < NP; p++) begin
      set_weight[0][p]  = $urandom_range(6, 0);
      set_rq_guar[0][p] = $urandom_range(7, 0);
      set_wq_guar[0][p] = $urandom_range(7, 0);
      set_burst[0][p]   = $urandom_range(20, 0);
      if (keep_flowing) begin
        set_rq_limit[0][p] = $urandom_range(64, 16);
        set_wq_limit[0][p] = $urandom_range(32, 8);
        set_rate[0][p] = 256;
      end else begin
        set_rq_limit[0][p] = $urandom_range(127, 0);
        set_wq_limit[0][p] = $urandom_range(63, 0);
        pick = $urandom_range(5, 0);
        set_rate[0][p] = (pick == 0) ?
            0 : (pick == 1) ? 256 : (pick == 2) ? $urandom_range(511, 257) : $urandom_range(255, 1);
      end
    end
  endtask

  task automatic set_traffic(input int pct, input int wr);
    for (int r = 0; r < NR; r++) begin
      active_pct[r] = (r == COPY) ? 0 : pct;
      write_pct[r] = (r < NP) ? wr : 0;
      sc_mode[r] = 0;
    end
  endtask

  // Share set: 16 slots, ports 0 to 2 streaming with 3, 2 and 1 slots, two mitigation
  // slots, and a slot naming best-effort port 3, which counts as free
  task automatic share_set;
    int slots  [16] = '{1, 0, 2, 1, 7, 3, 0, 1, 2, 0, 0, 7, 4, 0, 0, 0};
    int weights[NP] = '{1, 2, 1, 4, 2, 3};
    set_reset_values(0);
    set_len[0] = 16;
    set_class[0] = 6'b000111;
    set_scrub_weight[0] = 1;
    for (int i = 0; i < 64; i++) set_slot[0][i] = (i < 16) ? slots[i] : 0;
    for (int p = 0; p < NP; p++) set_weight[0][p] = weights[p];
  endtask

  // Limit-bound share set: six best-effort readers, every slot free, read limits in
  // proportion to the weights and summing to the read cap
  task automatic share_limit_set;
    int weights[NP] = '{8, 8, 4, 4, 4, 4};
    int limits [NP] = '{12, 12, 6, 6, 6, 6};
    set_reset_values(0);
    set_len[0] = 16;
    set_class[0] = 6'b000000;
    set_scrub_weight[0] = 0;
    for (int i = 0; i < 64; i++) set_slot[0][i] = 0;
    for (int p = 0; p < NP; p++) begin
      set_weight[0][p]   = weights[p];
      set_rq_limit[0][p] = limits[p];
    end
  endtask

  // Scenario state
  int phase;
  longint phase_cycle;
  longint mark;
  int count_a;
  int count_b;

  // Per-cycle scenario step, before the inputs are driven
  task automatic scenario;
    case (test_name)
      "share", "share_onesc", "share_limit", "share_mit", "empty_table", "zero_weights": begin
        if (phase == 0 && cycle == 20) begin
          if (test_name == "share_limit") share_limit_set();
          else share_set();
          if (test_name == "empty_table") begin
            set_len[0] = 0;
            for (int i = 0; i < 64; i++) set_slot[0][i] = 0;
          end
          if (test_name == "zero_weights") begin
            for (int p = 0; p < NP; p++) set_weight[0][p] = 0;
            set_scrub_weight[0] = 0;
          end
          drive_cfg();
          start_commit();
          phase = 1;
        end else if (phase == 1 && !commit_pending) begin
          check(commit_done - commit_start <= 64, "commit while disabled took over 64 cycles");
          set_traffic(100, 30);
          if (test_name == "share_onesc") begin
            sc_mode[4] = 1;
            sc_mode[1] = 2;
          end
          if (test_name == "share_limit") begin
            // Reads only, held for a fixed time so that every port sits at its limit. Port 0
            // uses subchannel 0 only and port 3 subchannel 1 only.
            set_traffic(100, 0);
            active_pct[SCRUB] = 0;
            sc_mode[0] = 1;
            sc_mode[3] = 2;
            delay_min = 160;
            delay_max = 160;
          end
          if (test_name == "share_mit") mit_pct[0] = 100;
          share_charges = test_name == "share_mit";
          ctrl_enable = 1;
          phase = 2;
          phase_cycle = cycle;
        end else if (phase == 2 && cycle == phase_cycle + 1000) begin
          for (int r = 0; r < NR; r++) window_grants[r] = 0;
          window_start = cycle;
          windows_left = 3;
          phase = 3;
        end else if (phase == 3 && cycle == window_start + WINDOW) begin
          close_window();
          if (windows_left == 0) phase = 99;
        end
      end

      "hold": begin
        // Port 0 at its read limit of 2 with its entries stuck in the stalled read queue of
        // subchannel 0, ports 1 to 5 reading from subchannel 1, all best effort so that no
        // slot bypasses the round robin. Every round is held open for
        // the longest wait and then ends, and the stall's release lets the rounds run again.
        if (phase == 0 && cycle == 20) begin
          ctrl_enable = 1;
          set_reset_values(0);
          set_class[0] = 6'b000000;
          set_rq_limit[0][0] = 2;
          drive_cfg();
          start_commit();
          phase = 1;
        end else if (phase == 1 && !commit_pending) begin
          set_traffic(100, 0);
          active_pct[SCRUB] = 0;
          sc_mode[0] = 1;
          for (int p = 1; p < NP; p++) sc_mode[p] = 2;
          q_stall[0] = 1;
          phase = 2;
          phase_cycle = cycle;
        end else if (phase == 2 && cycle == phase_cycle + 200) begin
          check(grants_total[0] == 2, $sformatf(
                "port 0 took %0d grants at a limit of 2", grants_total[0]));
          mark = grants_total[1] + grants_total[2] + grants_total[3] + grants_total[4] +
              grants_total[5];
          phase = 3;
          phase_cycle = cycle;
        end else if (phase == 3 && cycle == phase_cycle + 4 * (HOLD_MAX + 1)) begin
          count_a = grants_total[1] + grants_total[2] + grants_total[3] + grants_total[4] +
              grants_total[5] - mark;
          check(count_a > 0 && count_a <= 5 * 6, $sformatf(
                "ports 1 to 5 took %0d grants in four held rounds", count_a));
          q_stall[0] = 0;
          for (int i = 0; i < q_due[0].size(); i++) q_due[0][i] = cycle;
          mark = grants_total[1] + grants_total[2] + grants_total[3] + grants_total[4] +
              grants_total[5];
          phase = 4;
          phase_cycle = cycle;
        end else if (phase == 4 && cycle == phase_cycle + 1000) begin
          count_a = grants_total[1] + grants_total[2] + grants_total[3] + grants_total[4] +
              grants_total[5] - mark;
          check(count_a > 200, $sformatf(
                "ports 1 to 5 took only %0d grants in 1000 cycles after the release", count_a));
          phase = 99;
        end
      end

      "rate0": begin
        // Port 2 alone, its rate set to 0 and later restored by a commit
        if (phase == 0 && cycle == 20) begin
          ctrl_enable = 1;
          set_reset_values(0);
          set_rate[0][2] = 0;
          drive_cfg();
          start_commit();
          phase = 1;
        end else if (phase == 1 && !commit_pending) begin
          active_pct[2] = 100;
          write_pct[2] = 20;
          mark = grants_total[2];
          phase = 2;
          phase_cycle = cycle;
        end else if (phase == 2 && cycle == phase_cycle + 300) begin
          check(grants_total[2] - mark == 16, $sformatf(
                "port 2 took %0d grants from a full bucket of 16 at rate 0", grants_total[2] - mark
                ));
          mark = grants_total[2];
          phase = 3;
          phase_cycle = cycle;
        end else if (phase == 3 && cycle == phase_cycle + 200) begin
          check(grants_total[2] == mark, "port 2 was granted at rate 0 with an empty bucket");
          check(req_valid[2], "port 2 has no request pending");
          set_rate[0][2] = 256;
          drive_cfg();
          start_commit();
          phase = 4;
        end else if (phase == 4 && !commit_pending) begin
          check(commit_done - commit_start < 64, $sformatf(
                "commit with no traffic took %0d cycles", commit_done - commit_start));
          mark = grants_total[2];
          phase = 5;
          phase_cycle = cycle;
        end else if (phase == 5 && cycle == phase_cycle + 3) begin
          check(grants_total[2] > mark, "port 2 not granted after its rate was restored");
          mark = grants_total[2];
        end else if (phase == 5 && cycle == phase_cycle + 203) begin
          check(
              grants_total[2] - mark >= 190, $sformatf(
              "port 2 took only %0d grants in 200 cycles after the restore", grants_total[2] - mark
              ));
          phase = 99;
        end
      end

      "full_queue": begin
        // Read queue and write queue of subchannel 0 with their frees held back. Ports that
        // never use a queue get no guarantee in it, so that both queues can fill completely.
        if (phase == 0 && cycle == 20) begin
          ctrl_enable = 1;
          set_reset_values(0);
          for (int p = 0; p < NP; p++) begin
            if (p < 3) set_wq_guar[0][p] = 0;
            else set_rq_guar[0][p] = 0;
          end
          drive_cfg();
          start_commit();
        end else if (phase == 0 && cycle > 20 && !commit_pending) begin
          for (int r = 0; r < NP; r++) begin
            active_pct[r] = 100;
            write_pct[r] = (r < 3) ? 0 : 100;
            sc_mode[r] = 1;
          end
          q_stall[0] = 1;
          q_stall[2] = 1;
          phase = 1;
        end else if (phase == 1) begin
          if (q_port[0].size() == DEPTH[0] && q_port[2].size() == DEPTH[2]) begin
            phase = 2;
            phase_cycle = cycle;
            count_a = 0;
            mark = grants_total[0] + grants_total[1] + grants_total[2] + grants_total[3] +
                grants_total[4] + grants_total[5];
          end
          if (cycle >= 500) fail("queues of subchannel 0 never filled");
        end else if (phase == 2) begin
          if (cycle == phase_cycle + 300) begin
            check(
                grants_total[0] + grants_total[1] + grants_total[2] + grants_total[3] +
                  grants_total[4] + grants_total[5] == mark,
                "grant into a full queue");
            q_stall[0] = 0;
            q_stall[2] = 0;
            for (int q = 0; q < NQ; q++)
            for (int i = 0; i < q_due[q].size(); i++) q_due[q][i] = cycle;
            phase = 3;
            phase_cycle = cycle;
            count_a = 0;
            count_b = 0;
          end
        end else if (phase == 3) begin
          if (cycle == phase_cycle + 4) begin
            check(
                grants_total[0] + grants_total[1] + grants_total[2] > 0 &&
                  grants_total[3] + grants_total[4] + grants_total[5] > 0,
                "no grant");
            mark = grants_total[0] + grants_total[1] + grants_total[2];
            count_a = grants_total[3] + grants_total[4] + grants_total[5];
          end
          if (cycle == phase_cycle + 2000) begin
            check(
                grants_total[0] + grants_total[1] + grants_total[2] > mark + 500 &&
                  grants_total[3] + grants_total[4] + grants_total[5] > count_a + 500,
                "grants did not resume after the queues drained");
            phase = 99;
          end
        end
      end

      "commit_sat": begin
        // Saturated traffic with a new set every 2000 to 4000 cycles
        if (phase == 0 && cycle == 20) begin
          ctrl_enable = 1;
          set_traffic(100, 30);
          mit_pct[0] = 5;
          mit_pct[1] = 5;
          phase = 1;
          phase_cycle = cycle + $urandom_range(4000, 2000);
        end else if (phase == 1 && cycle >= phase_cycle && !commit_pending) begin
          random_set(1);
          drive_cfg();
          start_commit();
          phase = 2;
        end else if (phase == 2 && !commit_pending) begin
          check(commit_done - commit_start < 64, $sformatf(
                "commit under saturation took %0d cycles", commit_done - commit_start));
          phase = (cycle > max_cycles - 6000) ? 99 : 1;
          phase_cycle = cycle + $urandom_range(4000, 2000);
        end
      end

      default: begin
        // Random: new traffic, scheduler speed, stalls, enables and sets every phase
        if (cycle == 20 || cycle >= phase_cycle) begin
          phase_cycle = cycle + $urandom_range(3000, 500);
          ctrl_enable = $urandom_range(9, 0) != 0;
          for (int r = 0; r < NR; r++) begin
            if (r == COPY && !repair_mode) continue;
            active_pct[r] = ($urandom_range(3, 0) == 0) ? 0 : $urandom_range(100, 10);
            write_pct[r] = (r < NP) ? $urandom_range(100, 0) : 0;
            sc_mode[r] = $urandom_range(2, 0);
          end
          if (repair_mode) repair_change_pct = $urandom_range(20, 1);
          delay_min = $urandom_range(10, 1);
          delay_max = delay_min +
              (($urandom_range(2, 0) == 0) ? $urandom_range(400, 50) : $urandom_range(40, 0));
          alloc_pct = $urandom_range(3, 0);
          mit_pct[0] = $urandom_range(10, 0);
          mit_pct[1] = $urandom_range(10, 0);
          for (int q = 0; q < NQ; q++) q_stall[q] = $urandom_range(5, 0) == 0;
          if (cycle > max_cycles - 3000) phase = 99;
        end
        if (!commit_pending && $urandom_range(1999, 0) == 0) begin
          random_set($urandom_range(1, 0));
          drive_cfg();
          start_commit();
        end
        if (commit_pending && cycle - commit_start > 2) begin
          // Shadow registers may change while a commit is pending
          if ($urandom_range(99, 0) == 0) begin
            random_set(1);
            drive_cfg();
          end
        end
        if (commit_pending) check(cycle - commit_start <= 64, "commit pending over 64 cycles");
      end
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 40000;
    repair_mode = $test$plusargs("repair");
    repair_change_pct = 5;
    count_locked = 0;
    count_spared = 0;
    count_row = 0;
    clear_repair_state();
    if (test_name inside {"share", "share_onesc", "share_limit", "share_mit", "empty_table",
                          "zero_weights"})
      max_cycles = 64000;
    if (test_name == "rate0") max_cycles = 2000;
    if (test_name == "hold") max_cycles = 7000;
    if (test_name == "full_queue") max_cycles = 4000;
    $display("test %s, %0d cycles at most", test_name, max_cycles);

    errors = 0;
    checks = 0;
    cycle = 0;
    phase = 0;
    phase_cycle = 0;
    commit_pending = 0;
    commits_done = 0;
    charges_total = 0;
    exp_ins = 0;
    exp_sc = 0;
    delay_min = 4;
    delay_max = 40;
    alloc_pct = 0;
    mit_pct[0] = 0;
    mit_pct[1] = 0;
    share_charges = 0;
    windows_left = 0;
    window_start = 0;
    for (int q = 0; q < NQ; q++) begin
      q_stall[q] = 0;
      free_count[q] = 0;
      alloc_port[q] = -1;
    end
    for (int r = 0; r < NR; r++) begin
      req_valid[r] = 0;
      req_write[r] = 0;
      req_sc[r] = 0;
      req_bank[r] = '0;
      req_row[r] = '0;
      req_col[r] = '0;
      req_slot[r] = '0;
      req_mask[r] = '0;
      req_data[r] = '0;
      req_spare_idx[r] = '0;
      req_spare_row[r] = '0;
      active_pct[r] = 0;
      write_pct[r] = 0;
      sc_mode[r] = 0;
      grants_total[r] = 0;
      window_grants[r] = 0;
    end
    set_reset_values(0);
    drive_cfg();
    model_reset();
    rst_n = 0;
    ctrl_enable = 0;
    qos_commit_req = 0;
    drive_requests();
    drive_frees();

    // Reset, then the cycle loop
    repeat (5) @(negedge clk);
    rst_n = 1;
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle > max_cycles + 1000) begin
        fail("watchdog: test did not finish");
        break;
      end
      if (phase == 99 || (test_name == "random" && cycle > max_cycles)) break;
      scenario();
      take_insert();
      drive_requests();
      drive_frees();
      qos_commit_req = commit_pending;
      #4;
      check_and_step();
    end

    if (phase != 99 && test_name != "random") fail($sformatf("scenario ended in phase %0d", phase));
    $display(
        "grants per requester: %0d %0d %0d %0d %0d %0d scrub %0d copy %0d, charges %0d, commits %0d",
        grants_total[0], grants_total[1], grants_total[2], grants_total[3], grants_total[4],
        grants_total[5], grants_total[SCRUB], grants_total[COPY], charges_total, commits_done);
    if (repair_mode) begin
      $display("repair: %0d locked decisions, %0d spare and %0d row redirects", count_locked,
               count_spared, count_row);
      check(grants_total[COPY] > 0 && count_locked > 0 && count_spared > 0 && count_row > 0,
            "repair run without a copy grant, a lock, a spare redirect or a row redirect");
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
      $error("tb_sl_qos failed");
    end
    $finish;
  end

endmodule
