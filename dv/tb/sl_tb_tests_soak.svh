// Soak test: every feature at once under constrained-random traffic

// The random traffic uses rows 0 to 63 of both ranks. The hammer readers use rows 200 to 202 and
// 300 to 302 of one bank per subchannel, which nothing writes, so that a line there can be given a
// double-device fault for its next read only: the retry then reads it clean and the model expects
// OKAY. After the reset every row moves up by 64, because the DRAM contents are undefined after a
// reset (posted writes still queued are lost) and the lines written before it are never read again. Each subchannel is in one fault mode at a time, changed only while the block is idle,
// because two faulty devices on one line can be miscorrected, and because a partial write poisons
// its line only when its merge read meets the misroute.
typedef enum int {
  SOAK_CLEAN    = 0,
  SOAK_KILL     = 1,
  SOAK_CORRUPT  = 2,
  SOAK_MISROUTE = 3
} soak_fault_e;

localparam int SoakRows = 64;
int soak_row_base = 0;

bit soak_pause = 0;
int soak_spells_active = 0;
bit soak_stop = 0;
int soak_last_id[6];
soak_fault_e soak_fault[2];
bit [31:0] soak_irq_mask = 0;
int soak_scrub_interval = 50;

// Events of the run, and reliability counts carried over resets
int soak_fw_commits = 0;
int soak_qos_commits = 0;
int soak_sr_entries = 0;
int soak_resets = 0;
int soak_fault_phases = 0;
int soak_misroute_phases = 0;
int soak_once_count = 0;
longint soak_events[4];
int soak_forced_before[2];

// A 4 KB page of the random traffic (one column of every bank of one row and rank)
function automatic bit [39:0] soak_page();
  bit [39:0] line = address_at(
      0,
      $urandom_range(
          1, 0
      ),
      0,
      0,
      soak_row_base + $urandom_range(
          SoakRows - 1, 0
      ),
      $urandom_range(
          127, 0)
  );
  return line & ~40'hFFF;
endfunction

// IDs in runs: most bursts keep the previous ID of the port
function automatic bit [7:0] soak_id(int port);
  if ($urandom_range(99, 0) >= 60) soak_last_id[port] = $urandom_range(3, 0);
  return 8'(soak_last_id[port]);
endfunction

task automatic soak_traffic(int port, int write_pct, int max_outstanding);
  while (!soak_stop) begin
    sl_tb_burst b;
    if (soak_pause || !bfm_rst_n || port_outstanding(
            port
        ) >= (soak_spells_active > 0 ? 2 : max_outstanding)) begin
      @(posedge clk);
      continue;
    end
    b = random_burst(port, soak_port_hold[port] || $urandom_range(99, 0) < write_pct, soak_page(),
                     40'h1000, 15);
    b.id = soak_id(port);
    submit(b);
    if ($urandom_range(3, 0) == 0) repeat ($urandom_range(8, 1)) @(posedge clk);
  end
endtask

// Single-line reads that alternate between two rows of one bank, so every read opens its row
function automatic bit [39:0] soak_hammer_line(int sc, int k, int col);
  if (sc == 0) return address_at(0, 0, 1, 2, soak_row_base + 200 + 2 * (k % 2), col);
  return address_at(1, 1, 6, 1, soak_row_base + 300 + 2 * (k % 2), col);
endfunction

function automatic int soak_hammer_bank(int sc);
  return sc ? 32 + 6 * 4 + 1 : 1 * 4 + 2;
endfunction

function automatic int soak_bank_acts(int sc);
  return sc ? u_ddr1.act_count[soak_hammer_bank(1)] : u_ddr0.act_count[soak_hammer_bank(0)];
endfunction

// Table clears the device model has counted, from the enabled cycles as the tracker counts them
function automatic longint soak_table_clears(int sc);
  longint refw = longint'(rh_cfg1[`SL_RH_CFG1_REFW_MULT]) * tim_value[6][`SL_TIM6_REFI];
  if (refw == 0) return 0;
  return (sc ? u_ddr1.hammer_time : u_ddr0.hammer_time) / refw;
endfunction

// A hammer line inside the port's firewall windows
function automatic bit soak_line_allowed(int port, bit [39:0] line);
  return model.window_allows(model.fw_current[port], 0, line, line + 40'h3F);
endfunction

// First and last column of both hammer rows, to wait for before a spell
function automatic bit soak_hammer_allowed(int port, int sc);
  for (int k = 0; k < 2; k++)
  if (!soak_line_allowed(
          port, soak_hammer_line(sc, k, 0)
      ) || !soak_line_allowed(
          port, soak_hammer_line(sc, k, 127)
      ))
    return 0;
  return 1;
endfunction

// ACTs on the DFI to each of the two hammer rows of a subchannel
int soak_row_acts[2][2];

function automatic void soak_count_act(int sc, logic valid, logic [`SL_DFI_CMD_W-1:0] cmd,
                                       logic [`SL_DFI_CS_W-1:0] cs, logic [`SL_BG_W-1:0] bg,
                                       logic [`SL_BA_W-1:0] ba, logic [`SL_DFI_ADDR_W-1:0] addr);
  int bank = soak_hammer_bank(sc);
  if (valid !== 1'b1 || cmd != `SL_CMD_ACT || !cs[bank[5]] || bg != bank[4:2] || ba != bank[1:0])
    return;
  for (int k = 0; k < 2; k++)
  if (addr == soak_row_base + (sc ? 300 : 200) + 2 * k) soak_row_acts[sc][k]++;
endfunction

// Started from a hammer thread rather than as a static process, because a static process would
// change the random draws of the test thread and so the settings of every seed
task automatic soak_act_monitor(int sc);
  forever begin
    @(posedge clk);
    if (sc == 0)
      soak_count_act(0, m_dfi0_cmd0_valid, m_dfi0_cmd0_cmd, m_dfi0_cmd0_cs, m_dfi0_cmd0_bg,
                     m_dfi0_cmd0_ba, m_dfi0_cmd0_addr);
    else
      soak_count_act(1, m_dfi1_cmd0_valid, m_dfi1_cmd0_cmd, m_dfi1_cmd0_cs, m_dfi1_cmd0_bg,
                     m_dfi1_cmd0_ba, m_dfi1_cmd0_addr);
  end
endtask

// Hammer spells. A 16-entry table undercounts a row by at most N/17, N being the ACTs to its bank
// since the last table clear, so a row with M + N/17 ACTs in that time has become an aggressor.
// A spell therefore reads both rows in turn until each has had M + ceil(N/17) + 2 ACTs within one
// clear interval (the 2 allow for a clear one cycle off the model's), and the bank at least
// RAA_MMT, so that the forced RFMsb and the hold are reached too. A clear or a reset in the
// middle starts the count again. During a spell the port's own random traffic writes only,
// because its reads would return ahead of the hammer's, and every random port keeps at most two
// bursts outstanding, because a full read queue would hold each hammer read for hundreds of
// cycles. A spell waits for a firewall that admits the hammer rows and stops when a commit shuts
// them out. The hammers read through ports 4 and 5, which stay best-effort in every QoS setting
// of the soak, so that no hammer read is a streaming read that could pass its aggressor's hold.
bit soak_port_hold[6];
int soak_spells[2];
int soak_spells_met[2];
int soak_spell_restarts[2];
int soak_spell_acts[2];

task automatic soak_hammer_spell(int port, int sc);
  int mg_thresh = rh_cfg1[`SL_RH_CFG1_MG_THRESH];
  int raa_mmt = rh_cfg0[`SL_RH_CFG0_RAA_MMT];
  longint refw = longint'(rh_cfg1[`SL_RH_CFG1_REFW_MULT]) * tim_value[6][`SL_TIM6_REFI];
  longint give_up = cycle + 3 * refw;
  longint clears = -1;
  int resets = -1;
  int bank_from = 0;
  int row_from[2];
  int need = 0;
  int acts = 0;
  string outcome = "cut short";
  sl_tb_burst mine[$];
  int k = 0;
  soak_port_hold[port] = 1;
  soak_spells_active++;
  soak_spells[sc]++;
  while (!soak_stop) begin
    while (mine.size() > 0 && (mine[0].done || mine[0].dropped)) void'(mine.pop_front());

    // Count again from a table clear or a reset
    if (!bfm_rst_n || clears != soak_table_clears(sc) || resets != soak_resets) begin
      if (clears >= 0) soak_spell_restarts[sc]++;
      clears = soak_table_clears(sc);
      resets = soak_resets;
      bank_from = soak_bank_acts(sc);
      foreach (row_from[r]) row_from[r] = soak_row_acts[sc][r];
    end
    acts = soak_bank_acts(sc) - bank_from;
    need = mg_thresh + (acts + 16) / 17 + 2;
    if (soak_row_acts[sc][0] - row_from[0] >= need && soak_row_acts[sc][1] - row_from[1] >= need &&
        acts >= raa_mmt) begin
      outcome = "done";
      break;
    end
    if (cycle >= give_up) break;
    if (soak_pause || !bfm_rst_n || mine.size() >= 4) begin
      @(posedge clk);
      continue;
    end
    begin
      sl_tb_burst b = new(
          port, 0, soak_hammer_line(sc, k, $urandom_range(127, 0)), 1, 5, 1, soak_id(port)
      );
      if (!soak_line_allowed(port, b.addr)) begin
        outcome = "stopped by the firewall";
        break;
      end
      submit(b);
      mine.push_back(b);
    end
    k++;
  end
  soak_port_hold[port] = 0;
  soak_spells_active--;
  if (outcome == "done") begin
    soak_spells_met[sc]++;
    soak_spell_acts[sc] += acts;
  end
  $display(
      "[tb] cycle %0d: subchannel %0d hammer spell %s, %0d reads, %0d and %0d row ACTs of %0d, %0d bank ACTs",
      cycle, sc, outcome, k, soak_row_acts[sc][0] - row_from[0],
      soak_row_acts[sc][1] - row_from[1], need, acts);
  while (mine.size() > 0 && !soak_stop) begin
    while (mine.size() > 0 && (mine[0].done || mine[0].dropped)) void'(mine.pop_front());
    @(posedge clk);
  end
endtask

task automatic soak_hammer(int port, int sc);
  fork
    soak_act_monitor(sc);
  join_none
  while (!soak_stop) begin
    repeat ($urandom_range(5000, 1000)) @(posedge clk);
    while (!soak_stop && (!bfm_rst_n || !soak_hammer_allowed(port, sc))) @(posedge clk);
    if (!soak_stop) soak_hammer_spell(port, sc);
  end
endtask

// ---------------------------------------------------------------------------
// Configuration

task automatic soak_choose_settings();
  int mg_thresh = $urandom_range(40, 16);
  int raa_imt = $urandom_range(32, 12);
  ref_cfg = `SL_REF_CFG_RESET;
  ref_cfg[`SL_REF_CFG_SB_MODE] = $urandom_range(4, 0) != 0;
  ref_cfg[`SL_REF_CFG_DEBIT_CAP] = $urandom_range(2, 1);
  ref_cfg[`SL_REF_CFG_PULLIN] = $urandom_range(4, 0);
  ref_window = $urandom_range(2500, 200);
  frame_period = $urandom_range(20000, 6000);
  rh_cfg0 = `SL_RH_CFG0_RESET;
  rh_cfg0[`SL_RH_CFG0_RAA_IMT] = raa_imt;
  rh_cfg0[`SL_RH_CFG0_RAA_MMT] = 3 * raa_imt;
  rh_cfg1 = 0;
  rh_cfg1[`SL_RH_CFG1_MG_THRESH] = mg_thresh;
  rh_cfg1[`SL_RH_CFG1_REFW_MULT] = $urandom_range(8, 4);
  ras_cfg = `SL_RAS_CFG_RESET;
  soak_scrub_interval = $urandom_range(200, 20);
  soak_irq_mask = $urandom;
  $display(
      "[tb] soak settings: SB_MODE %0d DEBIT_CAP %0d PULLIN %0d window %0d frame %0d, RAA_IMT %0d RAA_MMT %0d MG_THRESH %0d REFW_MULT %0d, scrub interval %0d",
      ref_cfg[`SL_REF_CFG_SB_MODE], ref_cfg[`SL_REF_CFG_DEBIT_CAP], ref_cfg[`SL_REF_CFG_PULLIN],
      ref_window, frame_period, raa_imt, 3 * raa_imt, mg_thresh, rh_cfg1[`SL_RH_CFG1_REFW_MULT],
      soak_scrub_interval);
endtask

// Settings that reset clears and boot does not write
task automatic soak_after_boot();
  model.scrub_wb_drops_known = 0;
  csr_write(`SL_CSR_IRQ_MASK, soak_irq_mask);
  scrub_start(soak_scrub_interval);
endtask

// ---------------------------------------------------------------------------
// Control events, one at a time because they share the APB port

// Window 0 opens the whole range in most commits, so that DECERR comes in spells
task automatic soak_fw_commit();
  int port = $urandom_range(5, 0);
  fw_set_t windows = random_windows(
      40'h0, address_at(0, 1, 0, 0, 2 * SoakRows - 1, 127) + 40'h1000
  );
  if ($urandom_range(99, 0) < 85) begin
    windows.base[0]  = {2'b11, 30'h0};
    windows.limit[0] = 32'h0FFF_FFFF;
  end
  commit_firewall_exact(port, windows);
  soak_fw_commits++;
endtask

// Random weights, limits and rates, or the reset QoS settings with the streaming slots
task automatic soak_qos_commit();
  if ($urandom_range(1, 0)) begin
    int weight[6];
    foreach (weight[p]) weight[p] = $urandom_range(8, 1);
    write_share_shadows(weight, $urandom_range(1, 0) ? 0 : $urandom_range(256, 64));
  end else begin
    csr_write(`SL_CSR_QOS_CFG, `SL_QOS_CFG_RESET);
    csr_write(`SL_CSR_QOS_CLASS, `SL_QOS_CLASS_RESET);
    for (int i = 0; i < 8; i++) csr_write(`SL_CSR_QOS_SLOT0 + 4 * i, `SL_QOS_SLOT_RESET);
    for (int p = 0; p < 6; p++) csr_write(`SL_CSR_QOS_PORT0 + 4 * p, `SL_QOS_PORT_RESET);
    for (int p = 0; p < 6; p++) csr_write(`SL_CSR_QOS_BUCKET0 + 4 * p, `SL_QOS_BUCKET_RESET);
  end
  csr_write(`SL_CSR_QOS_COMMIT, 32'h1);
  csr_poll(`SL_CSR_STATUS, 32'h1 << `SL_STATUS_QOS_PENDING, 32'h0);
  soak_qos_commits++;
endtask

task automatic soak_self_refresh();
  bit [31:0] status;
  int polls = 0;
  csr_write(`SL_CSR_CTRL, 32'h1 | (32'h1 << `SL_CTRL_SR_REQ));
  do begin
    csr_read(`SL_CSR_STATUS, status);
    polls++;
  end while ((!status[`SL_STATUS_SR_ACTIVE0] || !status[`SL_STATUS_SR_ACTIVE1]) && polls < 4000);
  check(status[`SL_STATUS_SR_ACTIVE0] && status[`SL_STATUS_SR_ACTIVE1], $sformatf(
        "SR_ACTIVE not set after SR_REQ, STATUS 0x%08h", status));
  repeat ($urandom_range(3000, 200)) @(posedge clk);
  csr_write(`SL_CSR_CTRL, 32'h1);
  polls = 0;
  do begin
    csr_read(`SL_CSR_STATUS, status);
    polls++;
  end while ((status[`SL_STATUS_SR_ACTIVE0] || status[`SL_STATUS_SR_ACTIVE1]) && polls < 4000);
  check(!status[`SL_STATUS_SR_ACTIVE0] && !status[`SL_STATUS_SR_ACTIVE1], $sformatf(
        "SR_ACTIVE still set after SR_REQ was cleared, STATUS 0x%08h", status));
  soak_sr_entries++;
endtask

// Reliability counts and victim refreshes before the models forget them at a reset
int soak_victims_before = 0;

function automatic void soak_keep_events();
  for (int k = 1; k < 4; k++) soak_events[k] += model.err_count[k];
endfunction

// Traffic held, the scrubber stopped and every queue empty, then the reliability registers and
// the log checked and drained
task automatic soak_quiesce(string where);
  soak_pause = 1;
  wait_idle();
  scrub_stop();
  wait_dram_idle();
  ras_settle();
  check_ras_registers(where);
  pop_log_records(where, 8);
endtask

task automatic soak_resume();
  scrub_start(soak_scrub_interval);
  soak_pause = 0;
endtask

function automatic void soak_set_fault(int sc, soak_fault_e mode);
  if (sc == 0) u_ddr0.clear_faults();
  else u_ddr1.clear_faults();
  model.sc_fault[sc] = FAULT_NONE;
  model.forget_forwardable(sc);
  soak_fault[sc] = mode;
  case (mode)
    SOAK_KILL:
    if (sc == 0) begin
      u_ddr0.kill_device   = $urandom_range(9, 0);
      u_ddr0.kill_all_ones = $urandom_range(1, 0);
    end else begin
      u_ddr1.kill_device   = $urandom_range(9, 0);
      u_ddr1.kill_all_ones = $urandom_range(1, 0);
    end
    SOAK_CORRUPT:
    for (int i = 0; i < 32; i++) begin
      bit [39:0] addr = address_at(
          sc,
          $urandom_range(
              1, 0
          ),
          $urandom_range(
              7, 0
          ),
          $urandom_range(
              3, 0
          ),
          $urandom_range(
              soak_row_base + SoakRows - 1, soak_row_base
          ),
          $urandom_range(
              127, 0)
      );
      corrupt_reads(addr, $urandom_range(9, 0), {$urandom, $urandom});
    end
    SOAK_MISROUTE: begin
      if (sc == 0) u_ddr0.misroute_mask = 18'h1;
      else u_ddr1.misroute_mask = 18'h1;
      model.sc_fault[sc] = FAULT_SLVERR;
    end
    default: ;
  endcase
endfunction

// Double-device faults on hammer lines of a subchannel in the corruption mode, for their next
// read only
function automatic void soak_once_faults();
  for (int sc = 0; sc < 2; sc++) begin
    if (soak_fault[sc] != SOAK_CORRUPT) continue;
    for (int i = 0; i < 4; i++) begin
      corrupt_reads_twice(soak_hammer_line(sc, i, $urandom_range(127, 0)), 1);
      soak_once_count++;
    end
  end
endfunction

// A misroute phase runs its time and is taken out again while the block is idle
task automatic soak_fault_change();
  int sc = $urandom_range(1, 0);
  soak_fault_e mode = soak_fault_e'($urandom_range(3, 0));
  soak_quiesce($sformatf("before fault change %0d", soak_fault_phases));
  soak_set_fault(sc, mode);
  $display("[tb] cycle %0d: subchannel %0d fault mode %s", cycle, sc, mode.name());
  soak_once_faults();
  soak_fault_phases++;
  soak_resume();
  if (mode == SOAK_MISROUTE) begin
    soak_misroute_phases++;
    repeat ($urandom_range(4000, 1000)) @(posedge clk);
    soak_quiesce($sformatf("end of misroute %0d", soak_misroute_phases));
    soak_set_fault(sc, SOAK_CLEAN);
    soak_resume();
  end
endtask

// Reset under traffic, then boot and the soak settings again. The device models reset only after
// the block's reset edge: the command they sample at that edge was issued before it, and the
// block's bank counters counted it before the reset cleared them.
task automatic soak_reset();
  int length = $urandom_range(40, 12);
  soak_keep_events();
  $display("[tb] cycle %0d: reset under traffic", cycle);
  soak_victims_before += u_ddr0.victim_refreshes.sum() + u_ddr1.victim_refreshes.sum();
  @(posedge clk);
  rst_n <= 0;
  bfm_rst_n <= 0;
  soak_row_base = SoakRows;
  @(posedge clk);
  @(negedge clk);
  u_ddr0.controller_reset();
  u_ddr1.controller_reset();
  repeat (length) @(posedge clk);
  model.fw_reset();
  model.clear_counters();
  bfm_rst_n <= 1;
  @(posedge clk);
  rst_n <= 1;
  boot();
  soak_after_boot();
  soak_resets++;
endtask

// ---------------------------------------------------------------------------

task automatic test_soak();
  int cycles = 80000;
  longint stop_at;
  bit reset_done = 0;
  int first_events[$] = '{0, 30, 50, 70};
  void'($value$plusargs("CYCLES=%d", cycles));
  soak_choose_settings();
  apply_reset();
  boot();
  ras_monitor_start();
  ras_trace_on = 0;
  foreach (soak_fault[sc]) soak_fault[sc] = SOAK_CLEAN;
  foreach (soak_events[k]) soak_events[k] = 0;
  for (int k = 0; k < 2; k++) soak_forced_before[k] = forced_refreshes(k);
  soak_after_boot();
  for (int p = 0; p < 6; p++) set_backpressure(p, $urandom_range(100, 70), $urandom_range(3, 0));
  stop_at = cycle + cycles;

  fork
    soak_traffic(0, 30, 8);
    soak_traffic(1, 40, 8);
    soak_traffic(2, 40, 8);
    soak_traffic(3, 30, 12);
    soak_traffic(4, 80, 12);
    soak_traffic(5, 50, 8);
    soak_hammer(4, 0);
    soak_hammer(5, 1);
  join_none

  // One control event after another until the end, with a reset once past the middle when no
  // subchannel is misrouted. The first four events are one of each kind, in random order.
  first_events.shuffle();
  while (cycle < stop_at) begin
    int pick = (first_events.size() > 0) ? first_events.pop_front() : $urandom_range(99, 0);
    repeat ($urandom_range(2500, 300)) @(posedge clk);
    if (!reset_done && cycle > stop_at - cycles / 2) begin
      soak_reset();
      reset_done = 1;
    end else if (pick < 30) soak_fw_commit();
    else if (pick < 50) soak_qos_commit();
    else if (pick < 70) soak_self_refresh();
    else soak_fault_change();
  end

  soak_stop = 1;
  disable fork;
  soak_quiesce("end of the soak");
  soak_keep_events();
  for (int sc = 0; sc < 2; sc++) soak_set_fault(sc, SOAK_CLEAN);

  // Every line of the hammer rows and a sample of the random rows read back through the model
  for (int k = 0; k < 2; k++)
    for (int col = 0; col < 128; col += 8) begin
      void'(read_burst(0, soak_hammer_line(0, k, col), 1));
      void'(read_burst(1, soak_hammer_line(1, k, col), 1));
    end
  for (int i = 0; i < 256; i++) begin
    while (port_outstanding(i % 4) >= 8) @(posedge clk);
    void'(read_burst(i % 4, soak_page() + 64 * $urandom_range(63, 0), 1));
  end
  wait_idle();
  ras_settle();
  check_ras_registers("read-back");

  begin
    int forced_ab = forced_refreshes(1) - soak_forced_before[1];
    int forced_sb = forced_refreshes(0) - soak_forced_before[0];
    int victims = soak_victims_before + u_ddr0.victim_refreshes.sum() +
        u_ddr1.victim_refreshes.sum();
    int rfm = u_ddr0.rfm_sb_count + u_ddr1.rfm_sb_count;
    int decerr = 0;
    int slverr = 0;
    for (int p = 0; p < 6; p++) begin
      decerr += model.decerr_bursts[p];
      slverr += model.slverr_beats[p];
    end
    $display(
        "[tb] soak: %0d firewall commits, %0d QoS commits, %0d self-refresh entries, %0d resets, %0d fault changes (%0d misroutes), %0d one-read faults",
        soak_fw_commits, soak_qos_commits, soak_sr_entries, soak_resets, soak_fault_phases,
        soak_misroute_phases, soak_once_count);
    $display(
        "[tb] soak: %0d CE, %0d UE, %0d MISADDR events; %0d DECERR bursts and %0d SLVERR beats since the last reset",
        soak_events[1], soak_events[2], soak_events[3], decerr, slverr);
    $display(
        "[tb] soak: %0d forced REFab, %0d forced REFsb, %0d RFMsb and %0d victim refreshes in the run",
        forced_ab, forced_sb, rfm, victims);
    for (int sc = 0; sc < 2; sc++)
    $display(
        "[tb] soak: subchannel %0d: %0d hammer spells, %0d done (%0d bank ACTs in them), %0d counts restarted by a clear or reset",
        sc,
        soak_spells[sc],
        soak_spells_met[sc],
        soak_spell_acts[sc],
        soak_spell_restarts[sc]
    );
    check(soak_fw_commits > 0 && soak_qos_commits > 0 && soak_sr_entries > 0 && soak_resets > 0,
          "a control event of the soak never happened");
    check(victims > 0 && rfm > 0, "no victim refresh or no RFMsb in the run");
  end
  report_maintenance();
  check_bank_counters();
  check_port_counters();
endtask

task automatic run_soak_test(string name, output bit found);
  found = 1;
  case (name)
    "soak":
    fork
      test_soak();
    join
    default: found = 0;
  endcase
endtask
