// Behavioural DDR5 subchannel behind one DFI-style port

`timescale 1ns / 1ps

`include "sl_defs.vh"

module sl_tb_ddr5_model #(
    parameter int SC = 0
) (
    input  logic                         clk,
    input  logic                         cmd0_valid,
    input  logic [    `SL_DFI_CMD_W-1:0] cmd0_cmd,
    input  logic [     `SL_DFI_CS_W-1:0] cmd0_cs,
    input  logic [         `SL_BG_W-1:0] cmd0_bg,
    input  logic [         `SL_BA_W-1:0] cmd0_ba,
    input  logic [   `SL_DFI_ADDR_W-1:0] cmd0_addr,
    input  logic                         cmd0_ab,
    input  logic [`SL_DFI_PAYLOAD_W-1:0] cmd0_payload,
    input  logic                         cmd1_valid,
    input  logic [    `SL_DFI_CMD_W-1:0] cmd1_cmd,
    input  logic [     `SL_DFI_CS_W-1:0] cmd1_cs,
    input  logic [         `SL_BG_W-1:0] cmd1_bg,
    input  logic [         `SL_BA_W-1:0] cmd1_ba,
    input  logic [   `SL_DFI_ADDR_W-1:0] cmd1_addr,
    input  logic                         cmd1_ab,
    input  logic [`SL_DFI_PAYLOAD_W-1:0] cmd1_payload,
    input  logic [   `SL_DFI_DATA_W-1:0] wrdata,
    input  logic                         wrdata_en,
    output logic [   `SL_DFI_DATA_W-1:0] rddata,
    output logic                         rddata_valid
);

  import sl_tb_ecc_pkg::*;

  localparam int NEVER = -1000000;
  localparam int NUM_BANKS = 64;

  // Timing set in controller cycles
  int t_rcd = 6, t_rp = 6, t_ras = 13, t_rc = 19;
  int t_rrd_s = 2, t_rrd_l = 2, t_ccd_s = 2, t_ccd_l = 2;
  int t_ccd_l_wr = 8, t_wtr_s = 10, t_wtr_l = 12, t_rtp = 3;
  int t_wr = 19, t_faw = 10, t_rtw = 8, t_rtr = 3;
  int wl = 6, t_rfcsb = 52, t_rfmsb = 52, t_rfc1 = 118, t_xs = 122, t_refi = 1560;
  int read_latency = 8;
  int row_bits = 16;

  // Refresh and row-hammer settings, kept up to date by register_write
  bit ctrl_enable = 0;
  bit ref_enable = 1;
  bit sb_mode = 1;
  int debit_cap = 4;
  int window_len = 2000;
  bit rh_enable = 1;
  int raa_imt = 32;
  int raa_mmt = 96;
  int mg_thresh = 1024;
  int refw_mult = 8192;
  bit [31:0] tim_written[7];

  // Refresh interval rule, per rank and bank address
  bit refresh_check_on = 1;
  // Stricter rule set by the tests of a PPR's hold: no refresh is postponed past DEBIT_CAP, so at
  // most DEBIT_CAP refreshes are missing at any time. The hold has no exception.
  bit refresh_cap_check[2] = '{0, 0};
  int refresh_missing_most[2] = '{0, 0};
  int refresh_missing_last[2] = '{0, 0};
  bit [1:0] ranks_used = 2'b11;
  longint refresh_time[2];
  int refresh_done[2][4];
  int refresh_worst_margin = 1 << 30;
  longint refresh_resume[2];
  longint frame_edges[$];
  int frame_lengths[$];

  // Row-hammer tracking
  bit hammer_check_on = 1;
  bit rfm_refreshes_victims = 0;
  int hammer_extra = 0;

  // ACTs to a row whose victim refresh is pending. The testbench matches each one against the
  // urgent streaming reads it has outstanding. The most ACTs seen on one such row of a bank widen
  // its neighbour bound by twice their number.
  typedef struct {
    longint t;
    int bank;
    int row;
  } aggressor_act_t;
  aggressor_act_t aggressor_acts[$];
  int aggressor_act_run[NUM_BANKS];
  int aggressor_act_most[NUM_BANKS];

  // Hand-over of victim refreshes
  // An aggressor row takes at most AGGRESSOR_ACTS_MAX ACTs per pending victim refresh. After the
  // first ACT under the hold (the pass), each one needs the victim refresh of another bank handed
  // over. The DFI shows a hand-over only through the victim rows that follow it, so an ACT with
  // no other bank's victim row in progress is judged at the next victim row of the subchannel.
  localparam int AGGRESSOR_ACTS_MAX = 127;
  localparam int HOLD_DELAY = 4;
  int aggressor_held_run[NUM_BANKS];
  longint aggressor_since[NUM_BANKS];
  bit victim_row_done[NUM_BANKS];
  int victim_last_bank = -1;
  longint victim_last_done = NEVER;
  aggressor_act_t handover_unjudged[$];
  int handover_after_pair = 0;
  int handover_in_pair = 0;
  int handover_at_next_row = 0;
  int stream_cap = 15;
  int hammer_threshold = 0;
  int hammer_max = 0;
  string hammer_max_where = "";
  longint hammer_time = 0;
  bit ctrl_enable_late = 0;
  int bank_acts_since_reset[NUM_BANKS];

  // Frequent-row tables as specified, fed with the ACTs seen on the DFI. Exact only until the
  // first table clear can have happened, because its phase is not visible.
  int mg_row[NUM_BANKS][16];
  int mg_count[NUM_BANKS][16];
  int mg_pending_row[NUM_BANKS];
  int mg_triggers[NUM_BANKS];
  int mg_done[NUM_BANKS];

  // Rolling activation counts as specified
  int raa_count[NUM_BANKS];

  // Maintenance seen on the DFI
  int act_count[NUM_BANKS];
  int rfm_count[NUM_BANKS];
  int victim_refreshes[NUM_BANKS];
  int victim_acts = 0;
  int ref_ab_count = 0;
  int ref_sb_count = 0;
  int rfm_sb_count = 0;
  int rfm_ab_count = 0;
  int sre_count = 0;
  int srx_count = 0;
  int columns_since_act[NUM_BANKS];
  int empty_act_row[NUM_BANKS];
  typedef struct {
    longint t;
    int cmd;
    int rank;
    bit ab;
    int ba;
    // Highest activation count of the banks of a REFsb or RFMsb before it
    int count;
  } maint_t;
  maint_t maint_log[$];
  bit maint_print = 0;
  int tracker_print_bank = -1;

  // Fault injection
  int kill_device = -1;
  bit kill_all_ones = 0;
  bit [17:0] misroute_mask = 0;
  image_t corrupt_xor[bit [30:0]];

  // Faults of whole rows, by {bank, row}: an XOR image applied to every RD of the row. They
  // belong to the physical row, so a repair of the row removes them and a redirect leaves them
  // behind.
  image_t row_fault[bit [23:0]];

  // Post-package repair. The table is the one software wrote; a sequence starts with an MRW or
  // MPC while the controller is enabled, since no other run-time command uses them.
  typedef struct {
    int cmd;
    int payload;
    longint wait_cycles;
  } ppr_step_t;
  ppr_step_t ppr_table[8];
  int ppr_steps = 0;
  bit ppr_check_on = 1;
  int ppr_rank = -1;
  int ppr_next = 0;
  longint ppr_ready = 0;
  longint ppr_start = 0;
  longint ppr_quiet_until = 0;
  int ppr_bank = -1;
  int ppr_row = -1;
  longint ppr_worst_late = 0;
  typedef struct {
    longint start;
    longint finish;
    int rank;
    int bank;
    int row;
  } ppr_record_t;
  ppr_record_t ppr_log[$];

  // Rows the testbench expects to be repaired, in order; every sequence must match one unless
  // ppr_unexpected_ok is set
  typedef struct {
    int rank;
    int bank;
    int row;
  } ppr_target_t;
  ppr_target_t ppr_expected[$];
  bit ppr_unexpected_ok = 0;

  // Automatic sequences run inside a frame window, like a REFab: set by the tests that expect
  // only automatic repairs
  bit ppr_window_check = 0;
  int ppr_window_worst = 1 << 30;
  int ppr_aborted = 0;
  int ppr_acts[NUM_BANKS];
  bit ppr_act_open[NUM_BANKS];

  // Statistics
  int errors = 0;
  int checks = 0;
  int command_count[16];
  int cycle = 0;
  int busy_cycles = 0;
  int rd_busy_cycles = 0;
  int wr_busy_cycles = 0;
  int poisoned_writes = 0;
  bit quiet = 0;

  // Failures counted but not printed, for the testbench's checks of the model itself
  bit silent = 0;
  string silent_message = "";
  int reset_grace = 0;
  int field_grace = 0;

  // Command log, enabled for the init sequence check
  bit log_on = 0;

  // Set by a test whose init table holds codes that are no DRAM row command (RD, WR, 11 to 15).
  // Such a step on slot 0 is logged and has no effect on the device.
  bit init_any_code = 0;
  typedef struct {
    int t;
    int cmd;
    int cs;
    int payload;
    bit ab;
    int addr;
  } log_t;
  log_t command_log  [$];

  // Command trace with bank and line, for the directed tests
  bit   trace_on = 0;
  typedef struct {
    int t;
    int cmd;
    int cs;
    int bank;
    int addr;
    bit [30:0] fold;
  } trace_t;
  trace_t trace[$];

  // Corruption applied to the next RD of a line only
  image_t corrupt_once[bit [30:0]];

  // Storage of raw line images keyed by fold address
  image_t storage[bit [30:0]];
  bit stored_poison[bit [30:0]];

  // Bank state, index {rank, bg, ba}
  bit bank_open[NUM_BANKS];
  int bank_row[NUM_BANKS];
  int bank_act[NUM_BANKS];
  int bank_pre[NUM_BANKS];
  int bank_rd[NUM_BANKS];
  int bank_wr[NUM_BANKS];
  int bank_block[NUM_BANKS];

  // Rank state
  int rank_block[2];
  bit rank_sr[2];
  int act_bg[2][8];
  int rd_bg[2][8];
  int wr_bg[2][8];
  int faw_window[2][$];
  int last_col[2];
  int last_rd_any;
  int last_col_any;
  int refresh_pointer[NUM_BANKS];

  // Row activations seen by each victim row since its last refresh
  int victim_count[int][int];

  // Pending data transfers
  typedef struct {
    int due;
    image_t image;
  } read_t;
  read_t read_queue[$];

  typedef struct {
    int due;
    bit [30:0] fold;
    int bank;
  } write_t;
  write_t write_queue[$];
  bit [319:0] write_first_half;

  function automatic void fail(string message);
    errors++;
    if (silent) silent_message = message;
    else if (!quiet || errors <= 20) $error("[ddr%0d] cycle %0d: %s", SC, cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic void reset_state();
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_open[b] = 0;
      bank_row[b] = 0;
      bank_act[b] = NEVER;
      bank_pre[b] = NEVER;
      bank_rd[b] = NEVER;
      bank_wr[b] = NEVER;
      bank_block[b] = NEVER;
      refresh_pointer[b] = 0;
      act_count[b] = 0;
      rfm_count[b] = 0;
      victim_refreshes[b] = 0;
      columns_since_act[b] = 0;
      empty_act_row[b] = -10;
      bank_acts_since_reset[b] = 0;
      ppr_acts[b] = 0;
      ppr_act_open[b] = 0;
    end
    for (int r = 0; r < 2; r++) begin
      rank_block[r] = NEVER;
      rank_sr[r] = 0;
      last_col[r] = NEVER;
      faw_window[r].delete();
      for (int g = 0; g < 8; g++) begin
        act_bg[r][g] = NEVER;
        rd_bg[r][g]  = NEVER;
        wr_bg[r][g]  = NEVER;
      end
      restart_refresh_rule(r);
    end
    last_rd_any  = NEVER;
    last_col_any = NEVER;
  endfunction

  initial begin
    reset_state();
    tracker_clear();
    ppr_table_clear();
    maint_print = $test$plusargs("MAINT_PRINT");
    if ($value$plusargs(
            "TRACKER_BANK=%d", tracker_print_bank
        ) && tracker_print_bank / NUM_BANKS != SC)
      tracker_print_bank = -1;
    rddata = '0;
    rddata_valid = 0;
    foreach (command_count[i]) command_count[i] = 0;
  end

  // Configuration from the timing registers as programmed
  function automatic void set_timing(bit [31:0] tim0, bit [31:0] tim1, bit [31:0] tim2,
                                     bit [31:0] tim3, bit [31:0] tim4, bit [31:0] tim5,
                                     bit [31:0] tim6);
    t_rcd = tim0[7:0];
    t_rp = tim0[15:8];
    t_ras = tim0[23:16];
    t_rc = tim0[31:24];
    t_rrd_s = tim1[7:0];
    t_rrd_l = tim1[15:8];
    t_ccd_s = tim1[23:16];
    t_ccd_l = tim1[31:24];
    t_ccd_l_wr = tim2[7:0];
    t_wtr_s = tim2[15:8];
    t_wtr_l = tim2[23:16];
    t_rtp = tim2[31:24];
    t_wr = tim3[7:0];
    t_faw = tim3[15:8];
    t_rtw = tim3[23:16];
    t_rtr = tim3[31:24];
    wl = tim4[7:0];
    t_rfcsb = tim4[23:16];
    t_rfmsb = tim4[31:24];
    t_rfc1 = tim5[15:0];
    t_xs = tim5[31:16];
    t_refi = tim6[15:0];
    tim_written = '{tim0, tim1, tim2, tim3, tim4, tim5, tim6};
  endfunction

  function automatic void restart_refresh_rule(int rank);
    refresh_time[rank]   = 0;
    refresh_resume[rank] = 0;
    for (int a = 0; a < 4; a++) refresh_done[rank][a] = 0;
  endfunction

  // Every successful APB write of the testbench, so that the checks follow the programmed values
  function automatic void register_write(bit [15:0] addr, bit [31:0] data);
    if (addr >= `SL_CSR_TIM0 && addr <= `SL_CSR_TIM6) begin
      tim_written[(addr-`SL_CSR_TIM0)/4] = data;
      set_timing(tim_written[0], tim_written[1], tim_written[2], tim_written[3], tim_written[4],
                 tim_written[5], tim_written[6]);
    end
    case (addr)
      `SL_CSR_CTRL: ctrl_enable = data[`SL_CTRL_ENABLE];
      `SL_CSR_REF_CFG: begin
        ref_enable = data[`SL_REF_CFG_EN];
        sb_mode = data[`SL_REF_CFG_SB_MODE];
        debit_cap = (data[`SL_REF_CFG_DEBIT_CAP] == 0) ? 1 : data[`SL_REF_CFG_DEBIT_CAP];
      end
      `SL_CSR_REF_WINDOW: window_len = data[`SL_REF_WINDOW_LEN];
      `SL_CSR_SCHED_CFG1: stream_cap = data[`SL_SCHED_STREAM_CAP];
      `SL_CSR_RH_CFG0: begin
        rh_enable = data[`SL_RH_CFG0_EN];
        raa_imt   = data[`SL_RH_CFG0_RAA_IMT];
        raa_mmt   = data[`SL_RH_CFG0_RAA_MMT];
      end
      `SL_CSR_RH_CFG1: begin
        mg_thresh = data[`SL_RH_CFG1_MG_THRESH];
        refw_mult = data[`SL_RH_CFG1_REFW_MULT];
      end
      `SL_CSR_MAP_CFG: begin
        row_bits   = data[4:0];
        ranks_used = data[8] ? 2'b11 : 2'b01;
      end
      `SL_CSR_PPR_CFG: ppr_table_steps(data[`SL_PPR_CFG_STEPS]);
      default: ;
    endcase

    // PPR steps: a command step is an MRW, ACT or PRE followed by WAIT cycles, so the next
    // command comes WAIT + 1 or more cycles later; any other command is a wait of WAIT + 1
    if (addr >= `SL_CSR_PPR_STEP0 && addr < `SL_CSR_PPR_STEP0 + 8 * `SL_PPR_STEP_STRIDE) begin
      int index = (addr - `SL_CSR_PPR_STEP0) / `SL_PPR_STEP_STRIDE;
      if (addr[2]) ppr_table[index].wait_cycles = longint'(data[`SL_PPR_STEP_WAIT]) + 1;
      else begin
        int cmd = data[`SL_PPR_STEP_CMD];
        ppr_table[index].cmd = (cmd inside {`SL_CMD_MRW, `SL_CMD_ACT, `SL_CMD_PRE}) ? cmd :
            `SL_CMD_NOP;
        ppr_table[index].payload = data[`SL_PPR_STEP_PAYLOAD];
      end
    end
  endfunction

  // The controller was reset: its write data will never come, its registers and its refresh
  // debit start again, and its tracker forgets every row
  function automatic void controller_reset();
    write_queue.delete();
    reset_grace = 3;
    field_grace = 5;
    ctrl_enable = 0;
    ref_enable = 1;
    sb_mode = 1;
    debit_cap = 4;
    window_len = 2000;
    stream_cap = 15;
    aggressor_acts.delete();
    foreach (aggressor_act_most[b]) aggressor_act_most[b] = 0;
    rh_enable = 1;
    raa_imt = 32;
    raa_mmt = 96;
    mg_thresh = 1024;
    refw_mult = 8192;
    hammer_time = 0;
    ctrl_enable_late = 0;
    frame_edges.delete();
    frame_lengths.delete();
    for (int r = 0; r < 2; r++) restart_refresh_rule(r);
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_acts_since_reset[b] = 0;
      act_count[b] = 0;
      rfm_count[b] = 0;
      victim_refreshes[b] = 0;
      empty_act_row[b] = -10;
    end
    victim_count.delete();
    tracker_clear();
    if (ppr_rank >= 0 || ppr_quiet_until > cycle) ppr_aborted++;
    ppr_rank = -1;
    ppr_quiet_until = 0;
    ppr_table_clear();
  endfunction

  // Refreshes each bank address of a rank must have had by now under the interval rule
  function automatic int refresh_required(int rank);
    return int'(refresh_time[rank] / (t_refi == 0 ? 1 : t_refi)) - debit_cap - 1;
  endfunction

  // Refreshes the worst bank address of a rank is missing, floor(T / REFI) less those it had. It
  // follows the rank's debit while no frame window pulls refresh in.
  function automatic int refresh_missing(int rank);
    return refresh_shortfall(rank) + debit_cap + 1;
  endfunction

  // Refreshes of the worst bank address of a rank still owed beyond the rule's allowance
  function automatic int refresh_shortfall(int rank);
    int required = refresh_required(rank);
    int worst = -1 << 30;
    for (int a = 0; a < 4; a++)
    if (required - refresh_done[rank][a] > worst) worst = required - refresh_done[rank][a];
    return worst;
  endfunction

  function automatic int maint_count(int from, int cmd, int ab = -1, int rank = -1);
    int n = 0;
    for (int i = from; i < maint_log.size(); i++)
    if (maint_log[i].cmd == cmd && (ab < 0 || maint_log[i].ab == ab) &&
        (rank < 0 || maint_log[i].rank == rank))
      n++;
    return n;
  endfunction

  // Called in the cycle that drives frame_sync high, so the first clock edge sampling it high is
  // the next one. A new LEN takes effect at the next edge.
  function automatic void frame_edge();
    frame_edges.push_back(cycle + 1);
    frame_lengths.push_back(window_len);
    if (frame_edges.size() > 8) begin
      void'(frame_edges.pop_front());
      void'(frame_lengths.pop_front());
    end
  endfunction

  // With the edge sampled in cycle k the window covers DFI cycles k + 3 to k + LEN + 2, and a REFab
  // in cycle d must end by then (d + RFC1 <= k + LEN + 3). A later edge restarts the window.
  function automatic bit refab_fits(int t);
    for (int i = frame_edges.size() - 1; i >= 0; i--)
    if (frame_edges[i] + 3 <= t) return t + t_rfc1 <= frame_edges[i] + frame_lengths[i] + 3;
    return 0;
  endfunction

  // Cycles from the end of a sequence occupying DFI cycles [t, finish) to the end of the window
  // that holds its start, or -1 - overrun when it ends too late or no window holds it
  function automatic longint window_room(longint t, longint finish);
    for (int i = frame_edges.size() - 1; i >= 0; i--)
    if (frame_edges[i] + 3 <= t) return frame_edges[i] + frame_lengths[i] + 3 - finish;
    return -(longint'(1) << 40);
  endfunction

  function automatic string frame_text();
    string text = "";
    foreach (frame_edges[i]) text = {text, $sformatf(" %0d+%0d", frame_edges[i], frame_lengths[i])};
    return text;
  endfunction

  // The tables are emptied in every cycle that completes REFW_MULT x REFI cycles with ENABLE set,
  // counted from reset. The testbench sees ENABLE a cycle or two late, so an ACT right at a clear
  // can land on the wrong side.
  function automatic bit tracker_exact();
    return rh_enable;
  endfunction

  function automatic void tracker_clear();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < 16; i++) begin
        mg_row[b][i]   = -1;
        mg_count[b][i] = 0;
      end
      mg_pending_row[b] = -1;
      mg_triggers[b] = 0;
      mg_done[b] = 0;
      aggressor_act_run[b] = 0;
      aggressor_held_run[b] = 0;
      aggressor_since[b] = NEVER;
      victim_row_done[b] = 0;
      raa_count[b] = 0;
    end
    victim_last_bank = -1;
    victim_last_done = NEVER;
    handover_left_unjudged("the controller was reset");
  endfunction

  function automatic void tracker_trigger(int b, int i);
    if (b == tracker_print_bank % NUM_BANKS)
      $display(
          "[ddr%0d] cycle %0d: %s aggressor row 0x%0h from entry %0d",
          SC,
          cycle,
          bank_name(
              b
          ),
          mg_row[b][i],
          i
      );
    mg_pending_row[b] = mg_row[b][i];
    mg_count[b][i] = 0;
    mg_triggers[b]++;
    aggressor_since[b] = cycle;
  endfunction

  // A later ACT to the aggressor row of bank b, after its pass
  // Row-hammer control ends a hand-over at the last victim PRE and, as with the hold, an ACT in
  // the next HOLD_DELAY - 1 cycles may still have been passed under it. A bank whose first victim
  // row is done has its pair handed over until the second one is, because pairs run one at a time.
  function automatic void handover_act(int b, int row);
    string text = $sformatf(
        "ACT %0d to aggressor row 0x%0h of %s after its pass",
        aggressor_held_run[b],
        row,
        bank_name(
            b
        )
    );
    if (victim_last_bank >= 0 && victim_last_bank != b && cycle - victim_last_done < HOLD_DELAY) begin
      handover_after_pair++;
      return;
    end
    for (int y = 0; y < NUM_BANKS; y++)
    if (victim_row_done[y]) begin
      check(y != b, $sformatf("%s while its own victim pair is handed over", text));
      handover_in_pair++;
      return;
    end
    handover_unjudged.push_back('{cycle, b, row});
  endfunction

  // The bank of the next victim row is the one handed over when the waiting ACTs issued, or the
  // next one handed over if none was. The DFI cannot tell those two apart, so such an ACT passes
  // when that bank's victim refresh was already pending.
  function automatic void handover_victim_row(int b);
    handover_at_next_row += handover_unjudged.size();
    foreach (handover_unjudged[i])
    check(b != handover_unjudged[i].bank && aggressor_since[b] < handover_unjudged[i].t, $sformatf(
          "ACT in cycle %0d to aggressor row 0x%0h of %s after its pass, but the next victim row is of %s, pending since cycle %0d",
          handover_unjudged[i].t,
          handover_unjudged[i].row,
          bank_name(
              handover_unjudged[i].bank
          ),
          bank_name(
              b
          ),
          aggressor_since[b]
          ));
    handover_unjudged.delete();
    victim_row_done[b] = 1;
  endfunction

  // An ACT that no victim row followed cannot be judged, so it fails
  function automatic void handover_left_unjudged(string reason);
    foreach (handover_unjudged[i])
    fail($sformatf(
         "ACT in cycle %0d to aggressor row 0x%0h of %s after its pass not judged: %s before the next victim row",
         handover_unjudged[i].t,
         handover_unjudged[i].row,
         bank_name(
             handover_unjudged[i].bank
         ),
         reason
         ));
    handover_unjudged.delete();
  endfunction

  function automatic void end_checks();
    int most = 0;
    foreach (aggressor_act_most[b]) if (aggressor_act_most[b] > most) most = aggressor_act_most[b];
    $display(
        "[ddr%0d] aggressor ACTs after a pass: %0d after another pair, %0d inside another pair, %0d judged at the next victim row, most on one row %0d",
        SC, handover_after_pair, handover_in_pair, handover_at_next_row, most);
    handover_left_unjudged("the test ended");
  endfunction

  function automatic void tracker_act(int b, int row);
    int entry = -1;
    if (!rh_enable) return;
    // Victim ACTs are not held, so they may pass RAA_MMT
    if (raa_mmt > 0 && raa_imt > 0 && !(mg_pending_row[b] >= 0 && (row == mg_pending_row[b] - 1 ||
                                                                  row == mg_pending_row[b] + 1)))
      check(raa_count[b] < raa_mmt, $sformatf(
            "ACT to %s with its activation count at RAA_MMT %0d", bank_name(b), raa_mmt));
    if (raa_count[b] < 1023) raa_count[b]++;
    if (row == mg_pending_row[b]) begin
      aggressor_act_run[b]++;
      if (aggressor_act_run[b] > aggressor_act_most[b])
        aggressor_act_most[b] = aggressor_act_run[b];
      check(aggressor_act_run[b] <= AGGRESSOR_ACTS_MAX, $sformatf(
            "ACT %0d to aggressor row 0x%0h of %s while one victim refresh is pending (limit %0d)",
            aggressor_act_run[b],
            row,
            bank_name(
                b
            ),
            AGGRESSOR_ACTS_MAX
            ));

      // With RC below HOLD_DELAY one ACT can issue before the hold, for any request
      if (cycle - aggressor_since[b] >= HOLD_DELAY) begin
        aggressor_acts.push_back('{cycle, b, row});
        aggressor_held_run[b]++;
        if (aggressor_held_run[b] > 1) handover_act(b, row);
      end
    end
    // An entry with count 0 is empty whatever row it held
    for (int i = 0; i < 16 && entry < 0; i++)
    if (mg_count[b][i] != 0 && mg_row[b][i] == row) entry = i;
    for (int i = 0; i < 16 && entry < 0; i++)
    if (mg_count[b][i] == 0) begin
      entry = i;
      mg_row[b][i] = row;
    end
    if (entry < 0) begin
      if (b == tracker_print_bank % NUM_BANKS)
        $display(
            "[ddr%0d] cycle %0d: %s ACT row 0x%0h, every count falls", SC, cycle, bank_name(b), row
        );
      for (int i = 0; i < 16; i++) mg_count[b][i]--;
      return;
    end
    if (mg_count[b][entry] < 65535) mg_count[b][entry]++;
    if (b == tracker_print_bank % NUM_BANKS)
      $display(
          "[ddr%0d] cycle %0d: %s ACT row 0x%0h entry %0d count %0d",
          SC,
          cycle,
          bank_name(
              b
          ),
          row,
          entry,
          mg_count[b][entry]
      );
    tracker_next(b);
  endfunction

  // With no victim refresh pending, the lowest entry at or above M triggers
  function automatic void tracker_next(int b);
    if (mg_pending_row[b] >= 0 || mg_thresh == 0) return;
    for (int i = 0; i < 16; i++)
    if (mg_count[b][i] >= mg_thresh) begin
      tracker_trigger(b, i);
      break;
    end
  endfunction

  function automatic void tracker_victims_done(int b, int aggressor);
    if (!rh_enable) return;
    if (b == tracker_print_bank % NUM_BANKS)
      $display(
          "[ddr%0d] cycle %0d: %s victim refresh of row 0x%0h done",
          SC,
          cycle,
          bank_name(
              b
          ),
          aggressor
      );
    mg_done[b]++;
    aggressor_act_run[b] = 0;
    aggressor_held_run[b] = 0;
    victim_row_done[b] = 0;
    victim_last_bank = b;
    victim_last_done = cycle;
    if (tracker_exact())
      check(aggressor == mg_pending_row[b], $sformatf(
            "victim refresh around row 0x%0h of %s, the tracker expects row 0x%0h",
            aggressor,
            bank_name(
                b
            ),
            mg_pending_row[b]
            ));
    mg_pending_row[b] = -1;
    tracker_next(b);
  endfunction

  // Neighbour activations a row may see under the tracker guarantee, 2N/17 + 2(M + E), with E
  // the most ACTs seen on one aggressor row of the bank while its victim refresh was pending
  // (at most AGGRESSOR_ACTS_MAX), plus M - 1 per aggressor for every table clear that can have
  // passed
  function automatic int hammer_limit(int bank);
    longint refw = longint'(refw_mult) * t_refi;
    longint clears = (refw > 0) ? hammer_time / refw : 0;
    return 2 * mg_thresh + (2 * bank_acts_since_reset[bank] + 16) / 17 +
        2 * (mg_thresh - 1) * int'(clears) + 2 * aggressor_act_most[bank] + hammer_extra;
  endfunction

  function automatic void corrupt_line(bit [30:0] fold, int device, bit [63:0] pattern);
    image_t x = corrupt_xor.exists(fold) ? corrupt_xor[fold] : '0;
    for (int b = 0; b < 16; b++) x[40*b+4*device+:4] ^= pattern[4*b+:4];
    corrupt_xor[fold] = x;
  endfunction

  function automatic void corrupt_next_read(bit [30:0] fold, int device, bit [63:0] pattern);
    image_t x = corrupt_once.exists(fold) ? corrupt_once[fold] : '0;
    for (int b = 0; b < 16; b++) x[40*b+4*device+:4] ^= pattern[4*b+:4];
    corrupt_once[fold] = x;
  endfunction

  function automatic void clear_faults();
    corrupt_xor.delete();
    corrupt_once.delete();
    kill_device   = -1;
    misroute_mask = 0;
    row_fault.delete();
  endfunction

  // Every RD of a row sees one device XORed with a pattern
  function automatic void fault_row(int bank, int row, int device, bit [63:0] pattern);
    bit [23:0] key = {bank[5:0], row[17:0]};
    image_t x = row_fault.exists(key) ? row_fault[key] : '0;
    for (int b = 0; b < 16; b++) x[40*b+4*device+:4] ^= pattern[4*b+:4];
    row_fault[key] = x;
  endfunction

  // Many rows of one bank failing on one device, rows first, first + step, ...
  function automatic void fault_bank_rows(int bank, int device, bit [63:0] pattern, int first,
                                          int count, int step = 1);
    for (int i = 0; i < count; i++) fault_row(bank, first + i * step, device, pattern);
  endfunction

  function automatic bit row_has_fault(int bank, int row);
    return row_fault.exists({bank[5:0], row[17:0]});
  endfunction

  function automatic image_t line_image(bit [30:0] fold);
    if (storage.exists(fold)) return storage[fold];
    // Lines never written read as zero data with a valid code for their address
    return encode_line('0, fold, 0);
  endfunction

  function automatic bit [30:0] make_fold(int bank, int row, int col);
    bit [5:0] b = bank[5:0];
    return fold_address(b[5], b[4:2], b[1:0], row[17:0], col[6:0]);
  endfunction

  // Row-hammer bookkeeping
  function automatic void note_victim(int bank, int row);
    int count;
    if (row < 0 || row >= (1 << row_bits)) return;
    count = 1;
    if (victim_count.exists(bank) && victim_count[bank].exists(row))
      count = victim_count[bank][row] + 1;
    victim_count[bank][row] = count;
    if (count > hammer_max) begin
      hammer_max = count;
      hammer_max_where = $sformatf("bank %0d row 0x%0h", bank, row);
      hammer_threshold = hammer_limit(bank);
    end
    // With MG_THRESH 0 no row becomes an aggressor, so there is no neighbour bound
    if (hammer_check_on && rh_enable && mg_thresh > 0 && count == hammer_limit(bank) + 1)
      fail($sformatf(
           "row 0x%0h of %s saw %0d neighbour activations since its refresh, limit %0d",
           row,
           bank_name(
               bank
           ),
           count,
           hammer_limit(
               bank
           )
           ));
  endfunction

  function automatic void refresh_rows(int bank);
    int per_ref = (1 << row_bits) / 8192;
    if (per_ref < 1) per_ref = 1;
    if (victim_count.exists(bank))
      for (int i = 0; i < per_ref; i++)
      if (victim_count[bank].exists(refresh_pointer[bank] + i))
        victim_count[bank].delete(refresh_pointer[bank] + i);
    refresh_pointer[bank] = (refresh_pointer[bank] + per_ref) % (1 << row_bits);
  endfunction

  function automatic void mitigate_bank(int bank);
    for (int n = 0; n < 2; n++) begin
      int worst_row = -1;
      int worst = 0;
      int counts[int];
      if (!victim_count.exists(bank)) return;
      counts = victim_count[bank];
      foreach (counts[row])
      if (counts[row] > worst) begin
        worst = counts[row];
        worst_row = row;
      end
      if (worst_row >= 0) victim_count[bank].delete(worst_row);
    end
  endfunction

  function automatic string bank_name(int bank);
    return $sformatf("r%0d bg%0d ba%0d", bank[5], bank[4:2], bank[1:0]);
  endfunction

  function automatic void check_rank_free(int rank, int t, string what);
    check(!rank_sr[rank], $sformatf("%s to rank %0d in self-refresh", what, rank));
    check(t >= rank_block[rank], $sformatf(
          "%s to rank %0d %0d cycles before tRFC1/tXS ends", what, rank, rank_block[rank] - t));
  endfunction

  function automatic void check_banks_idle(int rank, int ba_select, int t, string what);
    for (int g = 0; g < 8; g++)
    for (int a = 0; a < 4; a++) begin
      int b = rank * 32 + g * 4 + a;
      if (ba_select >= 0 && a != ba_select) continue;
      check(!bank_open[b], $sformatf("%s with %s open", what, bank_name(b)));
      check(t - bank_pre[b] >= t_rp, $sformatf(
            "%s %0d cycles after PRE of %s (tRP %0d)", what, t - bank_pre[b], bank_name(b), t_rp));
      check(t >= bank_block[b], $sformatf("%s to %s still in refresh", what, bank_name(b)));
    end
  endfunction

  function automatic void do_act(int rank, int bg, int ba, int row, int t);
    int b = rank * 32 + bg * 4 + ba;
    check_rank_free(rank, t, "ACT");
    check(t >= bank_block[b], $sformatf("ACT to %s during same-bank refresh", bank_name(b)));
    check(!bank_open[b], $sformatf("ACT to open bank %s", bank_name(b)));
    check(t - bank_act[b] >= t_rc, $sformatf(
          "ACT-ACT %s %0d < tRC %0d", bank_name(b), t - bank_act[b], t_rc));
    check(t - bank_pre[b] >= t_rp, $sformatf(
          "PRE-ACT %s %0d < tRP %0d", bank_name(b), t - bank_pre[b], t_rp));
    for (int g = 0; g < 8; g++) begin
      int gap = t - act_bg[rank][g];
      if (g == bg)
        check(gap >= t_rrd_l, $sformatf(
              "ACT-ACT rank %0d bg %0d %0d < tRRD_L %0d", rank, bg, gap, t_rrd_l));
      else
        check(gap >= t_rrd_s, $sformatf(
              "ACT-ACT rank %0d bg %0d/%0d %0d < tRRD_S %0d", rank, g, bg, gap, t_rrd_s));
    end
    if (faw_window[rank].size() == 4)
      check(t - faw_window[rank][0] >= t_faw, $sformatf(
            "fifth ACT on rank %0d %0d cycles after the fourth-last (tFAW %0d)",
            rank,
            t - faw_window[rank][0],
            t_faw
            ));
    check(row < (1 << row_bits), $sformatf("ACT row 0x%0h beyond the row bits", row));
    faw_window[rank].push_back(t);
    if (faw_window[rank].size() > 4) void'(faw_window[rank].pop_front());
    bank_open[b] = 1;
    bank_row[b] = row;
    bank_act[b] = t;
    act_bg[rank][bg] = t;
    act_count[b]++;
    bank_acts_since_reset[b]++;
    columns_since_act[b] = 0;
    tracker_act(b, row);

    // An activation refreshes its own row and disturbs both neighbours
    if (victim_count.exists(b) && victim_count[b].exists(row)) victim_count[b].delete(row);
    note_victim(b, row - 1);
    note_victim(b, row + 1);
  endfunction

  function automatic void do_pre_bank(int b, int t);
    if (bank_open[b]) begin
      check(t - bank_act[b] >= t_ras, $sformatf(
            "ACT-PRE %s %0d < tRAS %0d", bank_name(b), t - bank_act[b], t_ras));
      check(t - bank_rd[b] >= t_rtp, $sformatf(
            "RD-PRE %s %0d < tRTP %0d", bank_name(b), t - bank_rd[b], t_rtp));
      check(t - bank_wr[b] >= t_wr, $sformatf(
            "WR-PRE %s %0d < tWR %0d", bank_name(b), t - bank_wr[b], t_wr));
      bank_open[b] = 0;
      bank_pre[b]  = t;

      // The sequence's ACT opens its row with no column command but is no victim refresh
      if (columns_since_act[b] == 0 && !ppr_act_open[b]) empty_act(b, bank_row[b]);
      ppr_act_open[b] = 0;
    end
  endfunction

  // A row opened and closed with no column command. While the tables are exact, only the
  // victims of the pending aggressor make a victim refresh, because traffic also leaves empty
  // ACTs (a forced refresh closing a row just opened). After a possible clear, rows v and v + 2
  // in turn count as one.
  function automatic void empty_act(int b, int row);
    int aggressor = mg_pending_row[b];
    int last_row = (1 << row_bits) - 1;
    bit complete = 0;
    victim_acts++;
    if (tracker_exact()) begin
      if (aggressor < 0) return;
      if (row == aggressor - 1) begin
        handover_victim_row(b);
        if (aggressor == last_row) complete = 1;
        else empty_act_row[b] = row;
      end else if (row == aggressor + 1 &&
                   (aggressor == 0 || empty_act_row[b] == aggressor - 1)) begin
        handover_victim_row(b);
        complete = 1;
      end
    end else if (empty_act_row[b] == row - 2) begin
      aggressor = row - 1;
      complete  = 1;
    end else empty_act_row[b] = row;
    if (complete) begin
      victim_refreshes[b]++;
      empty_act_row[b] = -10;
      tracker_victims_done(b, aggressor);
    end
  endfunction

  function automatic void column_checks(int rank, int bg, bit is_write, int t, string what);
    int b_gap;
    check(t - last_col_any >= 2, $sformatf(
          "%s %0d cycles after the previous column command", what, t - last_col_any));
    b_gap = t - last_col[1-rank];
    check(b_gap >= t_rtr, $sformatf(
          "%s to rank %0d %0d cycles after the other rank (tRTR %0d)", what, rank, b_gap, t_rtr));
    for (int g = 0; g < 8; g++) begin
      int rd_gap = t - rd_bg[rank][g];
      int wr_gap = t - wr_bg[rank][g];
      if (!is_write) begin
        check(
            rd_gap >= (g == bg ? t_ccd_l : t_ccd_s), $sformatf(
            "RD-RD rank %0d bg %0d->%0d %0d < %0d", rank, g, bg, rd_gap, g == bg ? t_ccd_l : t_ccd_s
            ));
        check(
            wr_gap >= (g == bg ? t_wtr_l : t_wtr_s), $sformatf(
            "WR-RD rank %0d bg %0d->%0d %0d < %0d", rank, g, bg, wr_gap, g == bg ? t_wtr_l : t_wtr_s
            ));
      end else begin
        check(wr_gap >= (g == bg ? t_ccd_l_wr : t_ccd_s), $sformatf(
              "WR-WR rank %0d bg %0d->%0d %0d < %0d",
              rank,
              g,
              bg,
              wr_gap,
              g == bg ? t_ccd_l_wr : t_ccd_s
              ));
      end
    end
    if (is_write)
      check(t - last_rd_any >= t_rtw, $sformatf("RD-WR %0d < tRTW %0d", t - last_rd_any, t_rtw));
  endfunction

  function automatic void do_read(int rank, int bg, int ba, int col, int t);
    int b = rank * 32 + bg * 4 + ba;
    read_t entry;
    bit [30:0] fold;
    bit [30:0] source;
    check_rank_free(rank, t, "RD");
    check(bank_open[b], $sformatf("RD to closed bank %s", bank_name(b)));
    check(t - bank_act[b] >= t_rcd, $sformatf(
          "ACT-RD %s %0d < tRCD %0d", bank_name(b), t - bank_act[b], t_rcd));
    column_checks(rank, bg, 0, t, "RD");
    bank_rd[b] = t;
    columns_since_act[b]++;
    rd_bg[rank][bg] = t;
    last_col[rank] = t;
    last_col_any = t;
    last_rd_any = t;

    fold = make_fold(b, bank_row[b], col);
    source = make_fold(b, bank_row[b] ^ misroute_mask, col);
    entry.due = t + read_latency;
    entry.image = line_image(source);
    if (corrupt_xor.exists(fold)) entry.image ^= corrupt_xor[fold];
    if (row_fault.exists({b[5:0], bank_row[b][17:0]}))
      entry.image ^= row_fault[{b[5:0], bank_row[b][17:0]}];
    if (corrupt_once.exists(fold)) begin
      entry.image ^= corrupt_once[fold];
      corrupt_once.delete(fold);
    end
    if (kill_device >= 0)
      for (int beat = 0; beat < 16; beat++)
      entry.image[40*beat+4*kill_device+:4] = kill_all_ones ? 4'hF : 4'($urandom);
    read_queue.push_back(entry);
  endfunction

  function automatic void do_write(int rank, int bg, int ba, int col, int t);
    int b = rank * 32 + bg * 4 + ba;
    write_t entry;
    check_rank_free(rank, t, "WR");
    check(bank_open[b], $sformatf("WR to closed bank %s", bank_name(b)));
    check(t - bank_act[b] >= t_rcd, $sformatf(
          "ACT-WR %s %0d < tRCD %0d", bank_name(b), t - bank_act[b], t_rcd));
    column_checks(rank, bg, 1, t, "WR");
    bank_wr[b] = t;
    columns_since_act[b]++;
    wr_bg[rank][bg] = t;
    last_col[rank] = t;
    last_col_any = t;
    entry.due = t + wl;
    entry.fold = make_fold(b, bank_row[b], col);
    entry.bank = b;
    write_queue.push_back(entry);
  endfunction

  function automatic void do_refresh(int rank, bit ab, int ba, bit is_rfm, int t);
    string what = is_rfm ? (ab ? "RFMab" : "RFMsb") : (ab ? "REFab" : "REFsb");
    int raa_due = 0;
    check_rank_free(rank, t, what);
    check_banks_idle(rank, ab ? -1 : ba, t, what);
    maint_log.push_back('{t, is_rfm ? `SL_CMD_RFM : `SL_CMD_REF, rank, ab, ba, 0});
    if (maint_print) $display("[ddr%0d] cycle %0d: %s rank %0d ba %0d", SC, t, what, rank, ba);
    if (ctrl_enable && is_rfm) check(!ab, "RFMab issued by the scheduler");
    if (ctrl_enable && !is_rfm && ab && sb_mode)
      check(refab_fits(t), $sformatf(
            "REFab to rank %0d outside a frame window or ending after it, edges and lengths%s",
            rank,
            frame_text()
            ));
    if (is_rfm && ab) rfm_ab_count++;
    else if (is_rfm) rfm_sb_count++;
    else if (ab) ref_ab_count++;
    else ref_sb_count++;
    if (ab) rank_block[rank] = t + t_rfc1;
    for (int g = 0; g < 8; g++)
    for (int a = 0; a < 4; a++) begin
      int b = rank * 32 + g * 4 + a;
      if (!ab && a != ba) continue;
      if (!ab) bank_block[b] = t + (is_rfm ? t_rfmsb : t_rfcsb);
      if (is_rfm) begin
        rfm_count[b]++;
        if (rfm_refreshes_victims) mitigate_bank(b);
      end else refresh_rows(b);
      if (!ab && ctrl_enable && rh_enable && raa_count[b] > raa_due) raa_due = raa_count[b];
      raa_count[b] = (raa_count[b] > raa_imt) ? raa_count[b] - raa_imt : 0;
    end
    if (!ab) maint_log[$].count = raa_due;
    if (maint_print && is_rfm)
      $display(
          "[ddr%0d] cycle %0d: highest activation count of the RFMsb's banks %0d", SC, t, raa_due
      );
    if (is_rfm && !ab && ctrl_enable && rh_enable && raa_imt > 0)
      check(raa_due >= raa_imt, $sformatf(
            "RFMsb to rank %0d bank address %0d with every activation count below RAA_IMT (%0d)",
            rank,
            ba,
            raa_due
            ));
    if (!is_rfm) for (int a = 0; a < 4; a++) if (ab || a == ba) refresh_done[rank][a]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Post-package repair sequence

  function automatic void ppr_expect(int rank, int bg, int ba, int row);
    ppr_expected.push_back('{rank, rank * 32 + bg * 4 + ba, row});
  endfunction

  function automatic void ppr_table_step(int index, int cmd, int payload, longint wait_cycles);
    if (index < 0 || index >= 8) return;
    ppr_table[index] = '{cmd, payload, wait_cycles};
  endfunction

  function automatic void ppr_table_steps(int steps);
    ppr_steps = (steps > 8) ? 8 : steps;
  endfunction

  function automatic void ppr_table_clear();
    foreach (ppr_table[i]) ppr_table[i] = '{`SL_CMD_NOP, 0, 1};
    ppr_steps = 0;
  endfunction

  function automatic longint ppr_table_length();
    longint total = 0;
    for (int i = 0; i < ppr_steps; i++) total += ppr_table[i].wait_cycles;
    return total;
  endfunction

  function automatic int ppr_command_step(int from);
    for (int i = from; i < ppr_steps; i++) if (ppr_table[i].cmd != `SL_CMD_NOP) return i;
    return ppr_steps;
  endfunction

  function automatic string command_name(int cmd);
    case (cmd)
      `SL_CMD_ACT: return "ACT";
      `SL_CMD_RD: return "RD";
      `SL_CMD_WR: return "WR";
      `SL_CMD_PRE: return "PRE";
      `SL_CMD_REF: return "REF";
      `SL_CMD_RFM: return "RFM";
      `SL_CMD_MRW: return "MRW";
      `SL_CMD_SRE: return "SRE";
      `SL_CMD_SRX: return "SRX";
      `SL_CMD_MPC: return "MPC";
      default: return $sformatf("command %0d", cmd);
    endcase
  endfunction

  // A repaired row is a fresh row: its faults are gone and its contents are undefined until the
  // controller writes it again
  function automatic void ppr_apply(int bank, int row);
    bit [23:0] key = {bank[5:0], row[17:0]};
    if (row_fault.exists(key)) row_fault.delete(key);
    for (int col = 0; col < 128; col++) begin
      bit [30:0] fold = make_fold(bank, row, col);
      image_t garbage;
      for (int w = 0; w < 20; w++) garbage[32*w+:32] = $urandom;
      if (corrupt_xor.exists(fold)) corrupt_xor.delete(fold);
      if (corrupt_once.exists(fold)) corrupt_once.delete(fold);
      if (stored_poison.exists(fold)) stored_poison.delete(fold);
      storage[fold] = garbage;
    end
  endfunction

  function automatic void ppr_finish(longint t);
    bit table_acts = 0;
    for (int i = 0; i < ppr_steps; i++) if (ppr_table[i].cmd == `SL_CMD_ACT) table_acts = 1;
    ppr_quiet_until = ppr_ready;
    ppr_log.push_back('{ppr_start, ppr_ready, ppr_rank, ppr_bank, ppr_row});
    if (maint_print)
      $display(
          "[ddr%0d] cycle %0d: PPR sequence of rank %0d done, %s row 0x%0h, quiet until %0d",
          SC,
          t,
          ppr_rank,
          ppr_bank < 0 ? "no bank" : bank_name(
              ppr_bank
          ),
          ppr_row,
          ppr_quiet_until
      );
    check(!table_acts || ppr_bank >= 0, $sformatf("PPR sequence of rank %0d with no ACT", ppr_rank
          ));
    if (ppr_expected.size() > 0) begin
      ppr_target_t e = ppr_expected.pop_front();
      check(e.rank == ppr_rank && e.bank == ppr_bank && e.row == ppr_row, $sformatf(
            "PPR sequence repaired %s row 0x%0h, expected %s row 0x%0h",
            ppr_bank < 0 ? "no bank" : bank_name(
                ppr_bank
            ),
            ppr_row,
            bank_name(
                e.bank
            ),
            e.row
            ));
    end else
      check(ppr_unexpected_ok, $sformatf(
            "PPR sequence of rank %0d, %s row 0x%0h, that the testbench did not expect",
            ppr_rank,
            ppr_bank < 0 ? "no bank" : bank_name(
                ppr_bank
            ),
            ppr_row
            ));
    if (ppr_window_check) begin
      longint room = window_room(ppr_start, ppr_quiet_until);
      if (room < ppr_window_worst) ppr_window_worst = room;
      check(room >= 0, $sformatf(
            "automatic PPR sequence of rank %0d in DFI cycles %0d to %0d outside a frame window, edges and lengths%s",
            ppr_rank,
            ppr_start,
            ppr_quiet_until,
            frame_text()
            ));
    end
    if (table_acts && ppr_bank >= 0) ppr_apply(ppr_bank, ppr_row);
    ppr_rank = -1;
  endfunction

  // One step of the sequence seen on slot 0, checked against the table: the command and its
  // payload, at least the table's waits since the step before, every ACT to one row, and the PRE
  // to that row's bank
  function automatic void ppr_step(int cmd, int rank, int bg, int ba, int addr, bit ab, int payload,
                                   int t);
    int i = ppr_next;
    int b = rank * 32 + bg * 4 + ba;
    check(cmd == ppr_table[i].cmd, $sformatf(
          "%s to rank %0d in its PPR sequence, step %0d of the table is %s",
          command_name(
              cmd
          ),
          rank,
          i,
          command_name(
              ppr_table[i].cmd
          )
          ));
    check(t >= ppr_ready, $sformatf(
          "PPR step %0d on rank %0d %0d cycles before the table's waits end", i, rank, ppr_ready - t
          ));
    if (t - ppr_ready > ppr_worst_late) ppr_worst_late = t - ppr_ready;
    if (cmd inside {`SL_CMD_MRW, `SL_CMD_MPC})
      check(payload == ppr_table[i].payload, $sformatf(
            "PPR step %0d payload 0x%0h, the table holds 0x%0h", i, payload, ppr_table[i].payload));
    if (cmd == `SL_CMD_ACT) begin
      if (ppr_bank < 0) begin
        ppr_bank = b;
        ppr_row  = addr;
      end else
        check(ppr_bank == b && ppr_row == addr, $sformatf(
              "PPR ACT to %s row 0x%0h after one to %s row 0x%0h",
              bank_name(
                  b
              ),
              addr,
              bank_name(
                  ppr_bank
              ),
              ppr_row
              ));
      ppr_acts[b]++;
    end
    if (cmd == `SL_CMD_PRE && !ab)
      check(b == ppr_bank, $sformatf(
            "PPR PRE to %s, the sequence opened %s",
            bank_name(
                b
            ),
            ppr_bank < 0 ? "no bank" : bank_name(
                ppr_bank
            )
            ));
    ppr_next  = ppr_command_step(i + 1);
    ppr_ready = t;
    for (int j = i; j < ppr_next; j++) ppr_ready += ppr_table[j].wait_cycles;
    if (ppr_next >= ppr_steps) ppr_finish(t);
  endfunction

  // Slot 0 commands and the rank's sequence. Returns 1 for a step of a sequence.
  function automatic bit ppr_row_command(int cmd, int cs, int rank, int bg, int ba, int addr,
                                         bit ab, int payload, int t);
    if (!ppr_check_on) return 0;
    if (ppr_rank == rank) begin
      check(cs != 3, $sformatf("PPR step %s to both ranks", command_name(cmd)));
      ppr_step(cmd, rank, bg, ba, addr, ab, payload, t);
      return 1;
    end
    if (ppr_rank < 0 && t < ppr_quiet_until && ppr_log.size() > 0 && ppr_log[$].rank == rank) begin
      fail($sformatf(
           "%s to rank %0d %0d cycles before the last wait of its PPR sequence ends",
           command_name(
               cmd
           ),
           rank,
           ppr_quiet_until - t
           ));
      return 0;
    end
    if (ctrl_enable && cmd inside {`SL_CMD_MRW, `SL_CMD_MPC}) begin
      check(
          ppr_rank < 0, $sformatf(
          "%s to rank %0d while rank %0d is in its PPR sequence", command_name(cmd), rank, ppr_rank
          ));
      check(cs != 3, $sformatf("%s to both ranks at run time", command_name(cmd)));
      check(ppr_steps > 0, $sformatf(
            "%s to rank %0d at run time with no PPR table", command_name(cmd), rank));
      if (ppr_steps == 0 || ppr_rank >= 0) return 0;
      check_banks_idle(rank, -1, t, "start of the PPR sequence");
      ppr_rank  = rank;
      ppr_start = t;
      ppr_bank  = -1;
      ppr_row   = -1;
      ppr_next  = ppr_command_step(0);
      ppr_ready = t;
      if (maint_print) $display("[ddr%0d] cycle %0d: PPR sequence of rank %0d starts", SC, t, rank);
      ppr_step(cmd, rank, bg, ba, addr, ab, payload, t);
      return 1;
    end
    return 0;
  endfunction

  function automatic void ppr_column_command(int cmd, int rank, int t);
    if (!ppr_check_on) return;
    check(ppr_rank != rank, $sformatf("%s to rank %0d in its PPR sequence", command_name(cmd), rank
          ));
    if (ppr_rank < 0 && ppr_log.size() > 0 && ppr_log[$].rank == rank)
      check(t >= ppr_quiet_until, $sformatf(
            "%s to rank %0d %0d cycles before the last wait of its PPR sequence ends",
            command_name(
                cmd
            ),
            rank,
            ppr_quiet_until - t
            ));
  endfunction

  function automatic void row_command(int cmd, int cs, int bg, int ba, int addr, bit ab,
                                      int payload, int t);
    command_count[cmd]++;
    if (log_on) command_log.push_back('{t, cmd, cs, payload, ab, addr});
    if (trace_on) trace.push_back('{t, cmd, cs, bg * 4 + ba, addr, '0});
    check(cs != 0, "slot 0 command with no chip select");
    if (init_any_code && (cmd inside {`SL_CMD_RD, `SL_CMD_WR} || cmd > `SL_CMD_MPC)) begin
      check(bg == 0 && ba == 0 && addr == 0 && !ab && payload == 0, $sformatf(
            "init step with command %0d: bg %0d ba %0d addr 0x%0h ab %0d payload 0x%0h",
            cmd,
            bg,
            ba,
            addr,
            ab,
            payload
            ));
      return;
    end
    check(!(cmd inside {`SL_CMD_RD, `SL_CMD_WR, `SL_CMD_NOP}), $sformatf(
          "command %0d on slot 0", cmd));
    check(cmd inside {`SL_CMD_MRW, `SL_CMD_MPC} || payload == 0, $sformatf(
          "payload 0x%0h on command %0d", payload, cmd));
    check(cmd == `SL_CMD_ACT || addr == 0, $sformatf("addr 0x%0h on command %0d", addr, cmd));
    check(cmd inside {`SL_CMD_PRE, `SL_CMD_REF, `SL_CMD_RFM} || !ab, $sformatf(
          "ab set on command %0d", cmd));
    if (cmd inside {`SL_CMD_REF, `SL_CMD_RFM} && !ab)
      check(bg == 0, $sformatf("same-bank refresh with bg %0d", bg));
    for (int rank = 0; rank < 2; rank++) begin
      if (!cs[rank]) continue;
      if (ppr_row_command(cmd, cs, rank, bg, ba, addr, ab, payload, t) && cmd == `SL_CMD_ACT)
        ppr_act_open[rank*32+bg*4+ba] = 1;
      case (cmd)
        `SL_CMD_ACT: do_act(rank, bg, ba, addr, t);
        `SL_CMD_PRE: begin
          check_rank_free(rank, t, "PRE");
          if (ab) for (int b = rank * 32; b < rank * 32 + 32; b++) do_pre_bank(b, t);
          else begin
            int b = rank * 32 + bg * 4 + ba;
            check(t >= bank_block[b], $sformatf("PRE to %s during same-bank refresh", bank_name(b)
                  ));
            do_pre_bank(b, t);
          end
        end
        `SL_CMD_REF: do_refresh(rank, ab, ba, 0, t);
        `SL_CMD_RFM: do_refresh(rank, ab, ba, 1, t);
        `SL_CMD_SRE: begin
          check_rank_free(rank, t, "SRE");
          check_banks_idle(rank, -1, t, "SRE");
          rank_sr[rank] = 1;
          sre_count++;
          maint_log.push_back('{t, cmd, rank, 0, 0, 0});
          if (maint_print) $display("[ddr%0d] cycle %0d: SRE rank %0d", SC, t, rank);
        end
        `SL_CMD_SRX: begin
          check(rank_sr[rank], $sformatf("SRX to rank %0d not in self-refresh", rank));
          rank_sr[rank] = 0;
          rank_block[rank] = t + t_xs;
          srx_count++;
          maint_log.push_back('{t, cmd, rank, 0, 0, 0});
          if (maint_print) $display("[ddr%0d] cycle %0d: SRX rank %0d", SC, t, rank);

          // The debit and T restart from zero tXS after the SRX
          restart_refresh_rule(rank);
          refresh_resume[rank] = t + (t_xs == 0 ? 1 : t_xs);
        end
        `SL_CMD_MRW, `SL_CMD_MPC: begin
          check_rank_free(rank, t, cmd == `SL_CMD_MRW ? "MRW" : "MPC");
          check_banks_idle(rank, -1, t, cmd == `SL_CMD_MRW ? "MRW" : "MPC");
        end
        default: fail($sformatf("unknown command %0d on slot 0", cmd));
      endcase
    end
  endfunction

  function automatic void column_command(int cmd, int cs, int bg, int ba, int addr, bit ab,
                                         int payload, int t);
    int rank;
    command_count[cmd]++;
    if (log_on) command_log.push_back('{t, cmd, cs, payload, ab, addr});
    check(cmd inside {`SL_CMD_RD, `SL_CMD_WR}, $sformatf("command %0d on slot 1", cmd));
    check(cs == 1 || cs == 2, $sformatf("column command with chip select %0d", cs));
    check(addr < 128 && !ab && payload == 0, $sformatf(
          "column command fields addr 0x%0h ab %0d payload 0x%0h", addr, ab, payload));
    rank = cs[1] ? 1 : 0;
    ppr_column_command(cmd, rank, t);
    if (trace_on) begin
      int b = rank * 32 + bg * 4 + ba;
      trace.push_back('{t, cmd, cs, bg * 4 + ba, addr, make_fold(b, bank_row[b], addr[6:0])});
    end
    if (cmd == `SL_CMD_RD) do_read(rank, bg, ba, addr[6:0], t);
    else if (cmd == `SL_CMD_WR) do_write(rank, bg, ba, addr[6:0], t);
  endfunction

  // Write data capture exactly WL cycles after the WR
  function automatic void write_data(int t);
    bit expected = 0;
    bit second = 0;
    if (write_queue.size() > 0) begin
      if (write_queue[0].due == t) expected = 1;
      else if (write_queue[0].due + 1 == t) begin
        expected = 1;
        second   = 1;
      end
    end
    if (expected) begin
      check(wrdata_en, $sformatf(
            "write data %s half missing for %0s",
            second ? "second" : "first",
            bank_name(
                write_queue[0].bank
            )
            ));
      if (!second) write_first_half = wrdata;
      else begin
        image_t image = {wrdata, write_first_half};
        int kind = classify_image(image, write_queue[0].fold);
        check(kind != 2, $sformatf(
              "stored line is not a codeword for fold 0x%0h", write_queue[0].fold));
        storage[write_queue[0].fold] = image;
        if (kind == 1) begin
          stored_poison[write_queue[0].fold] = 1;
          poisoned_writes++;
        end else if (stored_poison.exists(write_queue[0].fold))
          stored_poison.delete(write_queue[0].fold);
        void'(write_queue.pop_front());
      end
    end else if (wrdata_en) fail("write data with no WR due");
  endfunction

  // Main loop, samples the DFI at every edge
  always @(posedge clk) begin
    cycle <= cycle + 1;

    // The controller is in reset from time 0, but its outputs are unknown, or random in a
    // two-state simulator, until its first reset edge. The first four edges are not checked.
    // After a reset edge the fields keep their old values until the logic itself is reset two
    // edges later, so they are left out for five edges after the model's reset.
    if (field_grace > 0) field_grace--;
    if (cycle < 4) begin
    end else if (cmd0_valid !== 1'b1)
      check(
          cmd0_valid === 1'b0 && (field_grace > 0 ||
            {cmd0_cmd, cmd0_cs, cmd0_bg, cmd0_ba, cmd0_addr, cmd0_ab, cmd0_payload} === '0),
          "slot 0 unknown or fields not zero while idle");
    else row_command(cmd0_cmd, cmd0_cs, cmd0_bg, cmd0_ba, cmd0_addr, cmd0_ab, cmd0_payload, cycle);
    if (cycle < 4) begin
    end else if (cmd1_valid !== 1'b1)
      check(
          cmd1_valid === 1'b0 && (field_grace > 0 ||
            {cmd1_cmd, cmd1_cs, cmd1_bg, cmd1_ba, cmd1_addr, cmd1_ab, cmd1_payload} === '0),
          "slot 1 unknown or fields not zero while idle");
    else
      column_command(cmd1_cmd, cmd1_cs, cmd1_bg, cmd1_ba, cmd1_addr, cmd1_ab, cmd1_payload, cycle);

    // REF, RFM and SRE never share a cycle with a column command to their rank
    if (cycle >= 4 && cmd0_valid === 1'b1 && cmd1_valid === 1'b1 &&
        cmd0_cmd inside {`SL_CMD_REF, `SL_CMD_RFM, `SL_CMD_SRE})
      check((cmd0_cs & cmd1_cs) == 0, $sformatf(
            "command %0d beside a column command to rank mask %0d", cmd0_cmd, cmd1_cs));

    if (cycle >= 4) check(wrdata_en !== 1'bx, "wrdata_en unknown");
    if (reset_grace > 0) begin
      reset_grace--;
      write_queue.delete();
    end else if (cycle >= 4) write_data(cycle);
    if (wrdata_en) wr_busy_cycles++;
    if (rddata_valid) rd_busy_cycles++;
    if (wrdata_en || rddata_valid) busy_cycles++;

    // Read data, drive so that the controller samples it at due and due + 1
    if (read_queue.size() > 0 && read_queue[0].due == cycle + 1) begin
      rddata <= read_queue[0].image[319:0];
      rddata_valid <= 1;
    end else if (read_queue.size() > 0 && read_queue[0].due == cycle) begin
      rddata <= read_queue[0].image[639:320];
      rddata_valid <= 1;
      void'(read_queue.pop_front());
    end else begin
      rddata <= '0;
      rddata_valid <= 0;
    end

    // Refresh interval rule. After T cycles of running refresh every bank address of the rank
    // has had at least floor(T / REFI) - DEBIT_CAP - 1 refreshes.
    // CTRL.ENABLE reaches the tracker's clear counter one cycle after the testbench notes the write
    if (ctrl_enable_late) begin
      hammer_time++;
      if (refw_mult > 0 && t_refi > 0 && hammer_time % (longint'(refw_mult) * t_refi) == 0)
        for (int b = 0; b < NUM_BANKS; b++)
        for (int i = 0; i < 16; i++) begin
          mg_row[b][i]   = -1;
          mg_count[b][i] = 0;
        end
    end
    ctrl_enable_late = ctrl_enable;
    for (int r = 0; r < 2; r++) begin
      int required;
      int missing;
      if (!(refresh_check_on && ctrl_enable && ref_enable && ranks_used[r] && !rank_sr[r]) ||
          cycle < refresh_resume[r])
        continue;
      refresh_time[r]++;
      required = refresh_required(r);
      missing  = refresh_missing(r);
      if (missing > refresh_missing_most[r]) refresh_missing_most[r] = missing;
      if (refresh_cap_check[r] && missing > debit_cap && missing > refresh_missing_last[r])
        fail($sformatf(
             "rank %0d: %0d refreshes missing after %0d cycles of refresh, above DEBIT_CAP %0d",
             r,
             missing,
             refresh_time[r],
             debit_cap
             ));
      refresh_missing_last[r] = missing;
      for (int a = 0; a < 4; a++) begin
        if (refresh_done[r][a] - required < refresh_worst_margin)
          refresh_worst_margin = refresh_done[r][a] - required;
        if (refresh_done[r][a] < required) begin
          fail($sformatf(
               "rank %0d bank address %0d: %0d refreshes after %0d cycles of refresh, at least %0d required",
               r,
               a,
               refresh_done[r][a],
               refresh_time[r],
               required
               ));
          refresh_done[r][a] = required;
        end
      end
    end
  end

endmodule
