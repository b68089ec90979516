// Repair policy corners: an automatic PPR that no window fits, a debit refusal and its
// candidate, refresh through a PPR's drain and closing, the row-hammer limit met in a drain, and a
// poison-like check device pair

// ---------------------------------------------------------------------------
// Helpers

// REP_STATUS read back to back for a number of cycles: the states seen, the returns from
// QUIESCE to WAIT_WINDOW, and whether the FIFO count left the given value
task automatic watch_repair_states(int cycles, int fifo, output int seen[8], output int returns,
                                   output bit fifo_changed);
  bit [31:0] status;
  int last = -1;
  longint stop_at = cycle + cycles;
  foreach (seen[i]) seen[i] = 0;
  returns = 0;
  fifo_changed = 0;
  while (cycle < stop_at) begin
    csr_read(`SL_CSR_REP_STATUS, status);
    seen[status[`SL_REP_STATUS_STATE]]++;
    if (last == `SL_REP_STATE_QUIESCE && status[`SL_REP_STATUS_STATE] == `SL_REP_STATE_WAIT_WINDOW)
      returns++;
    if (status[`SL_REP_STATUS_FIFO] != fifo) fifo_changed = 1;
    last = status[`SL_REP_STATUS_STATE];
  end
endtask

// Waits until REP_RESULT holds a location, returns it
task automatic wait_result_of(bit [31:0] location, output bit [31:0] result, input int limit);
  longint start = cycle;
  do begin
    repeat (20) @(posedge clk);
    csr_read(`SL_CSR_REP_RESULT, result);
  end while (location_of(
      result
  ) != location_of(
      location
  ) && cycle - start < limit);
  check(location_of(result) == location_of(location), $sformatf(
        "REP_RESULT %s after %0d cycles, expected %s",
        location_text(
            result
        ),
        limit,
        location_text(
            location
        )
        ));
endtask

function automatic string state_counts(int seen[8]);
  string text = "";
  foreach (seen[i]) if (seen[i] > 0) text = {text, $sformatf(" state %0d x%0d", i, seen[i])};
  return text;
endfunction

// ---------------------------------------------------------------------------
// Automatic PPR that no frame window fits

// An automatic PPR waits in WAIT_WINDOW with no frame_sync at all, and a software request behind
// it waits in the FIFO, while reads of the row are served from the staging row. With the window
// four cycles longer than PPR_LEN + 16 and row misses kept queued to the rank, the request
// passes the WAIT_WINDOW check at the start of each window, but the quiesce drains the queued
// reads and leaves too little of it, so it goes back to WAIT_WINDOW in every frame, is never
// refused and runs no sequence. Once REF_WINDOW.LEN is raised it runs in a window, and the
// software request follows.
task automatic test_repair_window_starved();
  bit [31:0] thresholds = `SL_REP_THRESH_RESET;
  bit [31:0] window = ref_window;
  bit [31:0] result;
  bit [31:0] result_before;
  bit [31:0] length;
  bit fifo_changed;
  int seen[8];
  int returns;
  int sc = 1;
  int rank = 0, bg = 3, ba = 2, row = 6;
  int queued_rank = 1, queued_bg = 5, queued_ba = 1, queued_row = 9;
  bit [31:0] automatic_ppr = location_word(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
  bit [31:0] software_ppr = location_word(
      `SL_REP_KIND_PPR, sc, queued_rank, queued_bg, queued_ba, queued_row
  );
  thresholds[`SL_REP_THRESH_PPR] = 2;
  repair_cfg = 32'h1 << `SL_REP_CFG_PPR_EN;
  frame_period = 0;
  repair_boot(5, 5, 1, thresholds);
  u_ddr1.ppr_window_check = 1;
  csr_read(`SL_CSR_PPR_LEN, length);
  preload_row(sc, rank, bg, ba, row);
  preload_row(sc, queued_rank, queued_bg, queued_ba, queued_row);

  // No frame_sync: the automatic request holds in WAIT_WINDOW, the software one in the FIFO
  expect_ppr(sc, rank, bg, ba, row);
  make_candidate(sc, rank, bg, ba, row);
  wait_repair_state(`SL_REP_STATE_WAIT_WINDOW, 40000);
  csr_read(`SL_CSR_REP_RESULT, result_before);
  repair_request(`SL_REP_KIND_PPR, sc, queued_rank, queued_bg, queued_ba, queued_row);
  read_row_back(2, sc, rank, bg, ba, row);
  watch_repair_states(30000, 1, seen, returns, fifo_changed);
  check(seen[`SL_REP_STATE_WAIT_WINDOW] > 0 && seen.sum() == seen[`SL_REP_STATE_WAIT_WINDOW],
        $sformatf("automatic PPR with no frame window left WAIT_WINDOW:%s", state_counts(seen)));
  check(!fifo_changed, "software request behind the waiting PPR left the FIFO");
  csr_read(`SL_CSR_REP_RESULT, result);
  check(result == result_before, $sformatf(
        "REP_RESULT %s while the automatic PPR waited for a window", location_text(result)));
  check(ppr_sequences(sc) == 0, "PPR sequence with no frame window");
  $display("[tb] no frame window for 30000 cycles:%s", state_counts(seen));

  // A window that passes WAIT_WINDOW but not the check after the quiesce
  window[`SL_REF_WINDOW_LEN] = length + 16 + 4;
  csr_write(`SL_CSR_REF_WINDOW, window);
  frame_period = 4000;
  fork
    rank_traffic(4, sc, rank, 100000, 0);
    rank_traffic(5, sc, rank, 100000, 0);
  join_none
  watch_repair_states(8 * frame_period, 1, seen, returns, fifo_changed);
  disable fork;
  $display("[tb] window of PPR_LEN + 20 cycles for 8 frames:%s, %0d returns to WAIT_WINDOW",
           state_counts(seen), returns);
  check(
      returns >= 4, $sformatf(
      "%0d returns from QUIESCE to WAIT_WINDOW in 8 frames with the window at PPR_LEN + 20", returns
      ));
  check(
      seen[`SL_REP_STATE_SEQUENCE] == 0 && seen[`SL_REP_STATE_COPY_OUT] == 0 &&
            seen[`SL_REP_STATE_IDLE] == 0,
      $sformatf(
      "automatic PPR left its window states with the window at PPR_LEN + 20:%s", state_counts(seen)
      ));
  check(!fifo_changed, "software request behind the PPR left the FIFO during the frames");
  csr_read(`SL_CSR_REP_RESULT, result);
  check(result == result_before, $sformatf(
        "REP_RESULT %s with the window at PPR_LEN + 20, expected no refusal", location_text(result)
        ));
  check(ppr_sequences(sc) == 0, "PPR sequence started in a window that the quiesce left too short");
  wait_idle();

  // LEN raised: the automatic PPR runs in a window, then the software request
  csr_write(`SL_CSR_REF_WINDOW, ref_window);
  wait_result_of(automatic_ppr, result, 4 * frame_period + 20000);
  check_result(result, automatic_ppr, `SL_REP_OUT_DONE, "automatic PPR once LEN was raised");
  check(result[`SL_REP_LOC_AUTO], "automatic PPR not flagged AUTO");
  ppr_finished(sc, rank, bg, ba, row);
  u_ddr1.ppr_window_check = 0;
  expect_ppr(sc, queued_rank, queued_bg, queued_ba, queued_row);
  repair_wait_idle(result, 100000);
  check_result(result, software_ppr, `SL_REP_OUT_DONE, "software PPR queued behind it");
  check(!result[`SL_REP_LOC_AUTO], "software PPR flagged AUTO");
  check(ppr_sequences(sc) == 2, $sformatf("%0d PPR sequences, expected 2", ppr_sequences(sc)));
  ppr_finished(sc, queued_rank, queued_bg, queued_ba, queued_row);
  check_repair_irq(15'h1 << `SL_IRQ_REP_DONE, "both PPRs");
  frame_period = 0;
  wait_dram_idle();
  clear_device_faults(sc);
  read_row_back(2, sc, rank, bg, ba, row);
  read_row_back(2, sc, queued_rank, queued_bg, queued_ba, queued_row);
  ras_settle();
  check_ras_registers("after the repairs");
  check_repair_status("after the repairs");
  repair_cfg = `SL_REP_CFG_RESET;
endtask

// ---------------------------------------------------------------------------
// Candidate of a PPR refused for its debit room

// An automatic PPR longer than any debit room ((DEBIT_CAP + PULLIN) x REFI) in a window long
// enough for it is refused with DEBIT after its copy back. Its row stays a candidate in the row
// table, so more CEs of the row raise its count but make no new request and no REP_ROW
// interrupt. A software PPR of the row with a short table repairs it and clears its entry.
task automatic test_repair_debit_candidate();
  bit [31:0] thresholds = `SL_REP_THRESH_RESET;
  bit [31:0] window = ref_window;
  bit [31:0] result;
  bit [31:0] length;
  bit [31:0] word1;
  bit [31:0] data;
  bit found;
  int count;
  int sc = 0, rank = 1, bg = 2, ba = 1, row = 7;
  bit [31:0] location = location_word(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
  int room = (ref_cfg[`SL_REF_CFG_DEBIT_CAP] + ref_cfg[`SL_REF_CFG_PULLIN]) *
      tim_value[6][`SL_TIM6_REFI];
  thresholds[`SL_REP_THRESH_PPR] = 2;
  repair_cfg = 32'h1 << `SL_REP_CFG_PPR_EN;
  ppr_program_wait = room + 100;
  window[`SL_REF_WINDOW_LEN] = ppr_table_length(ppr_program_wait) + 16 + 400;
  ref_window = window;
  frame_period = window[`SL_REF_WINDOW_LEN] + 3000;
  repair_boot(5, 5, 1, thresholds);
  csr_read(`SL_CSR_PPR_LEN, length);
  check(length > room, $sformatf("PPR_LEN %0d not above the largest debit room %0d", length, room));

  // Automatic request refused with DEBIT
  preload_row(sc, rank, bg, ba, row);
  expect_ppr(sc, rank, bg, ba, row, 0);
  make_candidate(sc, rank, bg, ba, row);
  repair_wait_idle(result, 3 * frame_period);
  check_result(result, location, `SL_REP_OUT_DEBIT, "automatic PPR longer than the debit room");
  check(result[`SL_REP_LOC_AUTO], "refused automatic PPR not flagged AUTO");
  check(ppr_sequences(sc) == 0, "PPR sequence longer than the debit room was run");
  model.spare.ppr_valid = 0;
  model.copy_rows.delete();
  check_repair_irq((15'h1 << `SL_IRQ_REP_ROW) | (15'h1 << `SL_IRQ_REP_REFUSED), "DEBIT refusal");
  ras_settle();
  row_entry(sc, rank, bg, ba, row, word1, found);
  check(found && word1[`SL_REP_ROW_CAND], $sformatf(
        "row refused with DEBIT: entry found %0d, REP_ROW word 1 0x%08h, expected a candidate",
        found,
        word1
        ));
  count = word1[`SL_REP_ROW_COUNT];
  check_repair_status("after the DEBIT refusal");

  // More CEs of the row: counted, no new request
  reads_of_row(5, sc, rank, bg, ba, row, 4, 40);
  check_no_request(result, frame_period + 2000, "more CEs of a row refused with DEBIT");
  row_entry(sc, rank, bg, ba, row, word1, found);
  check(
      found && word1[`SL_REP_ROW_CAND] &&
            word1[`SL_REP_ROW_COUNT] == (count + 4 > 255 ? 255 : count + 4),
      $sformatf(
      "row refused with DEBIT after 4 more CEs: entry found %0d, word 1 0x%08h, expected count %0d",
      found,
      word1,
      count + 4 > 255 ? 255 : count + 4
      ));
  read_irq_status(data);
  check(!data[`SL_IRQ_REP_ROW], "IRQ_STATUS.REP_ROW set again by the row refused with DEBIT");
  check(ppr_sequences(sc) == 0, "PPR sequence after the DEBIT refusal");
  check_repair_status("after more CEs of the refused row");

  // A software PPR with a short table repairs it
  ppr_program_wait = 200;
  write_ppr_table(ppr_program_wait);
  expect_ppr(sc, rank, bg, ba, row);
  repair_request(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
  repair_wait_idle(result);
  check_result(result, location, `SL_REP_OUT_DONE, "software PPR of the refused row");
  check(ppr_sequences(sc) == 1, $sformatf("%0d PPR sequences, expected 1", ppr_sequences(sc)));
  ppr_finished(sc, rank, bg, ba, row);
  row_entry(sc, rank, bg, ba, row, word1, found);
  check(!found, "row table entry of the repaired row not cleared");
  frame_period = 0;
  wait_dram_idle();
  clear_device_faults(sc);
  read_row_back(2, sc, rank, bg, ba, row);
  ras_settle();
  check_ras_registers("after the repair");
  check_repair_status("after the repair");
  ref_window = `SL_REF_WINDOW_RESET;
  repair_cfg = `SL_REP_CFG_RESET;
endtask

// ---------------------------------------------------------------------------
// Refresh through a PPR's drain and its closing

// Row-miss reads of one bank of the rank from two best-effort ports, kept queued until the
// quiesce, make the drain. Streaming reads are left out because, held at the rank, they would
// keep every write waiting for a starved write. A negative bank group spreads the reads over
// the banks of every other bank group, so that many banks are open when the drain ends.
task automatic deep_bank_reads(int port, int sc, int rank, int bg, int ba, int depth);
  forever begin
    int read_bg = bg, read_ba = ba;
    while (port_outstanding(port) >= depth) @(posedge clk);
    if (bg < 0) begin
      read_bg = (-bg - 1 + $urandom_range(7, 1)) % 8;
      read_ba = $urandom_range(3);
    end
    void'(read_burst(
        port,
        address_at(
            sc,
            rank,
            read_bg,
            read_ba,
            $urandom_range(
                model.spare.reserve_first() - 1
            ),
            $urandom_range(
                127)
        ),
        1
    ));
  end
endtask

// One hold of a rank by a software PPR on subchannel 0, as seen on its DFI. The drain is every
// column command to the rank from the quiesce on that belongs neither to the copy out (RD of
// the staging row, WR of the repaired row) nor to a later request, and the forced REFs it waits
// for. The closing of its banks starts at the first PRE to the rank after that, or at the
// sequence's first command if no PRE comes before it. The closing ends, and the room check
// falls, once every bank of the rank is closed, a rank-wide command to it is legal and no
// maintenance operation runs: RP after its last PRE, the end of the tRFC of its last refresh,
// or the last REF or RFM of the other rank in the closing, whichever comes last. The hold ends
// with the sequence's last wait, or for a refusal at the start of the last REP_STATUS read that
// still showed QUIESCE.
typedef struct {
  longint quiesce;
  longint released;
  longint held_until;
  longint last_column;
  longint closing;
  longint quiet;
  longint sequence_start;
  longint sequence_end;
  longint first_ref_after;
  int state_after;
  int outcome;
  int drain_refs;
  int drain_forced;
  int drain_rfms;
  int held_commands;
  int missing_before;
  int missing_early;
  int missing_late;
  longint early;
  longint late;
} hold_t;

// Missing refreshes of the held rank and the count of its refresh timer after each cycle's
// commands, by cycle, from the device model
int hold_missing[longint];
int hold_timer[longint];
bit hold_watching = 0;
bit hold_feeding = 0;

task automatic watch_missing(int rank);
  while (hold_watching) begin
    @(negedge clk);
    hold_missing[cycle-1] = u_ddr0.refresh_missing(rank);
    hold_timer[cycle-1]   = u_ddr0.refresh_time[rank] % (u_ddr0.t_refi == 0 ? 1 : u_ddr0.t_refi);
  end
endtask

function automatic int missing_at(longint t);
  return hold_missing.exists(t) ? hold_missing[t] : -100;
endfunction

function automatic bit trace_to_rank(int i, int rank);
  return (u_ddr0.trace[i].cs >> rank) & 1;
endfunction

// The room check at cycle t: PPR_LEN <= (DEBIT_CAP - debit) x REFI - timer - 32
function automatic bit hold_room(longint t, int cap, int refi, longint length);
  longint room;
  if (!hold_missing.exists(t)) return 0;
  room = longint'(cap - hold_missing[t]) * refi - hold_timer[t] - 32;
  return room > 0 && length <= room;
endfunction

task automatic ppr_hold(int rank, int bg, int ba, int row, int drain_bg, int drain_ba, int depth,
                        output hold_t hold);
  bit [31:0] status;
  bit [31:0] result;
  int sc = 0;
  int copy_reads = 0;
  int scanned;
  int trace_from;
  int log_from = u_ddr0.ppr_log.size();
  int staged_bank, staged_row;
  longint poll_start;
  longint last_held_poll;
  longint stop;
  longint decided;
  longint drain_end;
  longint start;
  bit [31:0] location = location_word(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
  hold = '{default: -1};
  hold.drain_refs = 0;
  hold.drain_forced = 0;
  hold.drain_rfms = 0;
  hold.held_commands = 0;
  model.spare.redirect(bg * 4 + ba, row, staged_bank, staged_row);
  expect_ppr(sc, rank, bg, ba, row);
  trace_from = ras_columns.size();
  repair_request(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);

  // Queued reads of the rank from the 100th copy read on
  scanned = trace_from;
  start   = cycle;
  while (copy_reads < 100 && cycle - start < 100000) begin
    @(posedge clk);
    for (; scanned < ras_columns.size(); scanned++)
    if (ras_columns[scanned].sc == sc && !ras_columns[scanned].write &&
        ras_columns[scanned].fold[30:7] == {rank[0], bg[2:0], ba[1:0], row[17:0]})
      copy_reads++;
  end
  check(copy_reads >= 100, $sformatf("%0d copy reads of the row in 100000 cycles", copy_reads));
  u_ddr0.trace.delete();
  u_ddr0.trace_on = 1;

  // The readers are stopped from their own parent, so that the watch of the missing refreshes
  // goes on
  hold_feeding = 1;
  fork
    begin
      fork
        deep_bank_reads(4, sc, rank, drain_bg, drain_ba, depth);
        deep_bank_reads(5, sc, rank, drain_bg, drain_ba, depth);
      join_none
      wait (!hold_feeding);
      disable fork;
    end
  join_none

  // Quiesce and release, REP_STATUS read back to back
  start = cycle;
  do begin
    csr_read(`SL_CSR_REP_STATUS, status);
  end while (status[`SL_REP_STATUS_STATE] inside {`SL_REP_STATE_IDLE, `SL_REP_STATE_COPY_IN} &&
             cycle - start < 100000);
  hold.quiesce = cycle;
  hold_feeding = 0;
  check(status[`SL_REP_STATUS_STATE] == `SL_REP_STATE_QUIESCE, $sformatf(
        "PPR went from COPY_IN to state %0d, expected QUIESCE", status[`SL_REP_STATUS_STATE]));
  last_held_poll = cycle;
  do begin
    poll_start = cycle;
    csr_read(`SL_CSR_REP_STATUS, status);
    if (status[`SL_REP_STATUS_STATE] == `SL_REP_STATE_QUIESCE) last_held_poll = poll_start;
  end while (status[`SL_REP_STATUS_STATE] == `SL_REP_STATE_QUIESCE && cycle - hold.quiesce < 20000);
  hold.released = cycle;
  hold.state_after = status[`SL_REP_STATUS_STATE];
  check(hold.state_after != `SL_REP_STATE_QUIESCE, $sformatf(
        "quiesce of rank %0d still running 20000 cycles after it began", rank));

  // A quiesce that does not end leaves the outcome at -1 and the test ends here
  if (hold.state_after == `SL_REP_STATE_QUIESCE) begin
    u_ddr0.trace_on = 0;
    report_axi_state();
    return;
  end
  repair_wait_idle(result);
  u_ddr0.trace_on = 0;
  hold.outcome = result[`SL_REP_LOC_OUTCOME];
  check(location_of(result) == location_of(location), $sformatf(
        "REP_RESULT %s, expected %s", location_text(result), location_text(location)));
  if (u_ddr0.ppr_log.size() > log_from) begin
    hold.sequence_start = u_ddr0.ppr_log[log_from].start;
    hold.sequence_end   = u_ddr0.ppr_log[log_from].finish;
  end

  // End of the drain: the sequence, the copy out or the release, whichever comes first
  stop = (hold.sequence_start >= 0) ? hold.sequence_start : hold.released;
  foreach (u_ddr0.trace[i]) begin
    bit [23:0] line_row = u_ddr0.trace[i].fold[30:7];
    if (u_ddr0.trace[i].t < hold.quiesce || !trace_to_rank(i, rank)) continue;
    if (u_ddr0.trace[i].cmd == `SL_CMD_RD &&
            line_row == {rank[0], staged_bank[4:0], staged_row[17:0]} ||
        u_ddr0.trace[i].cmd == `SL_CMD_WR && line_row == {rank[0], bg[2:0], ba[1:0], row[17:0]}) begin
      if (u_ddr0.trace[i].t < stop) stop = u_ddr0.trace[i].t;
      break;
    end
  end
  hold.last_column = hold.quiesce;
  foreach (u_ddr0.trace[i])
    if (u_ddr0.trace[i].t >= hold.quiesce && u_ddr0.trace[i].t < stop && trace_to_rank(
            i, rank
        ) && u_ddr0.trace[i].cmd inside {`SL_CMD_RD, `SL_CMD_WR})
      hold.last_column = u_ddr0.trace[i].t;

  // The drain also waits for a forced REF of the rank that was raised while it ran, so it takes
  // in the REFs issued at the cap from a timer step at least four cycles before its end
  drain_end = hold.last_column;
  foreach (u_ddr0.trace[i]) begin
    longint t = u_ddr0.trace[i].t;
    longint step = t - 1;
    if (t <= hold.last_column || t >= stop || !trace_to_rank(
            i, rank
        ) || u_ddr0.trace[i].cmd != `SL_CMD_REF)
      continue;
    if (missing_at(t - 1) < u_ddr0.debit_cap) break;
    while (missing_at(step - 1) >= u_ddr0.debit_cap) step--;
    if (step > drain_end - 4) break;
    drain_end = t;
  end
  foreach (u_ddr0.trace[i])
    if (u_ddr0.trace[i].t > drain_end && u_ddr0.trace[i].t < stop && trace_to_rank(
            i, rank
        ) && u_ddr0.trace[i].cmd == `SL_CMD_PRE) begin
      hold.closing = u_ddr0.trace[i].t;
      break;
    end
  if (hold.closing < 0) hold.closing = stop;
  hold.quiet = hold.closing;
  foreach (u_ddr0.trace[i])
    if (u_ddr0.trace[i].t >= hold.closing && u_ddr0.trace[i].t < stop && trace_to_rank(
            i, rank
        ) && u_ddr0.trace[i].cmd == `SL_CMD_PRE && u_ddr0.trace[i].t + u_ddr0.t_rp > hold.quiet)
      hold.quiet = u_ddr0.trace[i].t + u_ddr0.t_rp;
  foreach (u_ddr0.maint_log[i]) begin
    longint t = u_ddr0.maint_log[i].t;
    longint busy_until = t;
    if (t < hold.quiesce || t >= stop) continue;
    if (u_ddr0.maint_log[i].rank == rank && t < hold.closing)
      busy_until = t + (u_ddr0.maint_log[i].ab ? u_ddr0.t_rfc1 :
          u_ddr0.maint_log[i].cmd == `SL_CMD_RFM ? u_ddr0.t_rfmsb : u_ddr0.t_rfcsb);
    else if (u_ddr0.maint_log[i].rank == rank || t < hold.closing) continue;
    if (busy_until > hold.quiet) hold.quiet = busy_until;
  end
  hold.held_until = (hold.sequence_start >= 0) ? hold.sequence_end : last_held_poll;

  if ($test$plusargs("HOLD_TRACE"))
    foreach (u_ddr0.trace[i])
      if (u_ddr0.trace[i].t >= hold.last_column - 60 && u_ddr0.trace[i].t <= hold.quiet + 40)
        $display(
            "[tb] cycle %0d: %s cs %0d bg %0d ba %0d addr 0x%0h",
            u_ddr0.trace[i].t,
            u_ddr0.command_name(
                u_ddr0.trace[i].cmd
            ),
            u_ddr0.trace[i].cs,
            u_ddr0.trace[i].bank / 4,
            u_ddr0.trace[i].bank % 4,
            u_ddr0.trace[i].addr
        );

  // Maintenance of the rank in the drain, in the hold and after it
  foreach (u_ddr0.trace[i]) begin
    longint t = u_ddr0.trace[i].t;
    int cmd = u_ddr0.trace[i].cmd;
    bit own_act = hold.sequence_start >= 0 && t >= hold.sequence_start &&
        t <= hold.sequence_end && u_ddr0.trace[i].bank == bg * 4 + ba &&
        u_ddr0.trace[i].addr == row;
    if (!trace_to_rank(i, rank) || t < hold.quiesce) continue;
    if (cmd == `SL_CMD_REF && t < hold.closing) begin
      hold.drain_refs++;
      if (missing_at(t - 1) >= u_ddr0.debit_cap) hold.drain_forced++;
    end
    if (cmd == `SL_CMD_RFM && t < hold.closing) hold.drain_rfms++;
    if (t >= hold.closing && t <= hold.held_until &&
        (cmd inside {`SL_CMD_REF, `SL_CMD_RFM} || cmd == `SL_CMD_ACT && !own_act)) begin
      hold.held_commands++;
      $display("[tb] %s to rank %0d bg %0d ba %0d at cycle %0d, %0d cycles into the closing",
               u_ddr0.command_name(cmd), rank, u_ddr0.trace[i].bank / 4, u_ddr0.trace[i].bank % 4,
               t, t - hold.closing);
    end
    if (cmd == `SL_CMD_REF && t > hold.held_until && hold.first_ref_after < 0)
      hold.first_ref_after = t;
  end
  // The check uses values up to four cycles old, and the testbench's timer may be a cycle or
  // two off the controller's; never past the decision the ports show
  decided = (hold.sequence_start >= 0) ? hold.sequence_start - 1 : hold.released;
  hold.early = (hold.quiet - 6 < decided) ? hold.quiet - 6 : decided;
  hold.late = (hold.quiet + 4 < decided) ? hold.quiet + 4 : decided;
  hold.missing_before = missing_at(hold.closing - 1);
  hold.missing_early = missing_at(hold.early);
  hold.missing_late = missing_at(hold.late);
  $display(
      "[tb] hold of rank %0d: quiesce %0d, drain to %0d with %0d REF (%0d at the cap) and %0d RFM, closing %0d, quiet %0d, missing %0d/%0d/%0d, sequence %0d to %0d, released %0d, outcome %0d, next REF %0d",
      rank, hold.quiesce, hold.last_column, hold.drain_refs, hold.drain_forced, hold.drain_rfms,
      hold.closing, hold.quiet, hold.missing_before, hold.missing_early, hold.missing_late,
      hold.sequence_start, hold.sequence_end, hold.released, hold.outcome, hold.first_ref_after);

  // Bookkeeping of the row
  if (hold.outcome == `SL_REP_OUT_DONE) ppr_finished(sc, rank, bg, ba, row);
  else begin
    model.spare.ppr_valid = 0;
    model.copy_rows.delete();
    u_ddr0.ppr_expected.delete();
  end
endtask

// Checks of one hold under the rule of the interface specification (Refresh during repair)
task automatic check_hold(hold_t hold, int rank, int sequences_before, string where);
  int cap = u_ddr0.debit_cap;
  int refi = u_ddr0.t_refi;
  bit [31:0] length;
  bit room_early, room_late;
  longint start;
  csr_read(`SL_CSR_PPR_LEN, length);
  check(hold.held_commands == 0, $sformatf(
        "%s: %0d REF, RFM or ACT to rank %0d between the closing of its banks at cycle %0d and the end of the hold at %0d",
        where,
        hold.held_commands,
        rank,
        hold.closing,
        hold.held_until
        ));

  // Outcome of the room check at the quiet point; a room that crosses PPR_LEN next to it leaves
  // both open
  room_early = hold_room(hold.early, cap, refi, length);
  room_late  = hold_room(hold.late, cap, refi, length);
  check(hold.missing_early >= 0 && hold.missing_late >= 0, $sformatf(
        "%s: missing refreshes of rank %0d not sampled at the quiet point", where, rank));
  if (room_early == room_late)
    check(hold.outcome == (room_late ? `SL_REP_OUT_DONE : `SL_REP_OUT_DEBIT), $sformatf(
          "%s: outcome %0d with %0d refreshes of rank %0d missing and its timer at %0d at the quiet point, DEBIT_CAP %0d, REFI %0d and PPR_LEN %0d, expected %0d",
          where,
          hold.outcome,
          hold.missing_late,
          rank,
          hold_timer.exists(
              hold.late
          ) ? hold_timer[hold.late] : -1,
          cap,
          refi,
          length,
          (room_late ? `SL_REP_OUT_DONE : `SL_REP_OUT_DEBIT)
          ));
  else begin
    $display("[tb] %s: room crosses PPR_LEN next to the quiet point, DONE and DEBIT both allowed",
             where);
    check(hold.outcome inside {`SL_REP_OUT_DONE, `SL_REP_OUT_DEBIT}, $sformatf(
          "%s: outcome %0d, expected DONE or DEBIT", where, hold.outcome));
  end
  check(ppr_sequences(0) == sequences_before + (hold.outcome == `SL_REP_OUT_DONE), $sformatf(
        "%s: %0d PPR sequences with outcome %0d, %0d before",
        where,
        ppr_sequences(
            0
        ),
        hold.outcome,
        sequences_before
        ));
  check((hold.outcome == `SL_REP_OUT_DONE) == (hold.state_after == `SL_REP_STATE_SEQUENCE),
        $sformatf(
        "%s: state %0d after QUIESCE with outcome %0d", where, hold.state_after, hold.outcome));

  // A rank left at the cap is refreshed right after the release
  if (hold.outcome != `SL_REP_OUT_DONE && hold.missing_late >= cap)
    check(hold.first_ref_after >= 0 && hold.first_ref_after - hold.released <= 400, $sformatf(
          "%s: rank %0d released at its cap at cycle %0d, next REF at %0d",
          where,
          rank,
          hold.released,
          hold.first_ref_after
          ));

  // Refresh catches up: no refresh missing again within two intervals
  start = cycle;
  while (u_ddr0.refresh_missing(rank) > 0 && cycle - start < 2 * refi + 400) @(posedge clk);
  check(u_ddr0.refresh_missing(rank) <= 0, $sformatf(
        "%s: rank %0d still %0d refreshes short %0d cycles after the hold",
        where,
        rank,
        u_ddr0.refresh_missing(
            rank
        ),
        cycle - start
        ));
  check(u_ddr0.refresh_missing_most[rank] <= cap, $sformatf(
        "%s: up to %0d refreshes of rank %0d missing, DEBIT_CAP %0d",
        where,
        u_ddr0.refresh_missing_most[rank],
        rank,
        cap
        ));
endtask

// With hammer set, RAA_IMT 8 and RAA_MMT 16 make the drain's row misses of one bank ask for RFMs
task automatic hold_boot(int rank, int refi, bit hammer = 0);
  tim_value[6][`SL_TIM6_REFI] = refi;
  ref_cfg[`SL_REF_CFG_DEBIT_CAP] = 1;
  rh_cfg0[`SL_RH_CFG0_EN] = hammer;
  if (hammer) begin
    rh_cfg0[`SL_RH_CFG0_RAA_IMT] = 8;
    rh_cfg0[`SL_RH_CFG0_RAA_MMT] = 16;
  end
  repair_boot(5, 16, 1);
  u_ddr0.refresh_cap_check[rank] = 1;
  u_ddr0.refresh_missing_most[rank] = 0;
  hold_missing.delete();
  hold_watching = 1;
  fork
    watch_missing(rank);
  join_none
endtask

task automatic hold_done(int sc, int rank, int bg, int ba, int row);
  hold_watching = 0;
  u_ddr0.refresh_cap_check[rank] = 0;
  wait_idle();
  wait_dram_idle();
  read_row_back(5, sc, rank, bg, ba, row);
  report_maintenance();
  tim_value[6] = `SL_TIM6_RESET;
  ref_cfg = `SL_REF_CFG_RESET;
  rh_cfg0 = `SL_RH_CFG0_RESET;
endtask

// With DEBIT_CAP 1 and a short REFI every timer step forces a refresh. Row-miss reads of one bank
// of the rank, started as the copy in nears its end, keep the read queue deep, so the quiesce of
// a software PPR drains them for more than two REFI. The rank is refreshed as usual through the
// drain, nothing refreshes it from the closing of its banks to the end of the hold, and the
// outcome is the one the room check gives with the debit and timer count at the quiet point.
task automatic test_repair_quiesce_forced_refresh();
  hold_t hold;
  int sc = 0, rank = 1, bg = 1, ba = 3, row = 14;
  int refi = 300;
  hold_boot(rank, refi);
  preload_row(sc, rank, bg, ba, row);
  ppr_hold(rank, bg, ba, row, 6, 0, 20, hold);
  if (hold.outcome < 0) return;
  check(hold.closing - hold.quiesce > 2 * refi, $sformatf(
        "drain of %0d cycles, not longer than two REFI (%0d)", hold.closing - hold.quiesce, refi));
  check(hold.drain_refs > 0, $sformatf(
        "no REF to rank %0d in a drain of %0d cycles with REFI %0d",
        rank,
        hold.closing - hold.quiesce,
        refi
        ));
  check_hold(hold, rank, 0, "PPR after a long drain");
  hold_done(sc, rank, bg, ba, row);
endtask

// The debit of the held rank reaches DEBIT_CAP 1 in the drain (more than REFI long), so a forced
// REF must issue to the rank while the drain goes on. After it the debit room holds PPR_LEN and
// the sequence runs to DONE. The room also shrinks with the count of the refresh timer, so an
// attempt whose quiet point falls late in the interval is refused with DEBIT; that attempt is
// checked as well and the PPR is requested again, up to twelve times. Row-hammer control is on
// with low thresholds, so RFMsb of the drained bank issue in the drain and must stop from the
// closing too.
task automatic test_repair_drain_refresh_forced();
  hold_t hold;
  int sc = 0, rank = 1, bg = 2, ba = 1, row = 23;
  int refi = 500;
  int attempts = 0;
  hold_boot(rank, refi, 1);
  preload_row(sc, rank, bg, ba, row);
  do begin
    ppr_hold(rank, bg, ba, row, 6, 0, 20, hold);
    if (hold.outcome < 0) return;
    check_hold(hold, rank, 0, $sformatf("attempt %0d", attempts));
    attempts++;
    wait_idle();
  end while (hold.outcome == `SL_REP_OUT_DEBIT && attempts < 12 &&
             u_ddr0.refresh_missing_most[rank] <= u_ddr0.debit_cap);
  check(hold.outcome == `SL_REP_OUT_DONE, $sformatf(
        "PPR of rank %0d refused %0d times after a forced REF in its drain", rank, attempts));
  check(hold.closing - hold.quiesce > refi, $sformatf(
        "drain of %0d cycles, not longer than REFI %0d", hold.closing - hold.quiesce, refi));
  check(hold.drain_forced > 0, $sformatf(
        "no REF to rank %0d with its debit at the cap in a drain of %0d cycles",
        rank,
        hold.closing - hold.quiesce
        ));
  hold_done(sc, rank, bg, ba, row);
endtask

// The debit reaches DEBIT_CAP 1 while the banks of the held rank close. The drain's reads are
// spread over the banks of seven bank groups, so that the closing, one PRE every two cycles,
// spans a fair part of REFI 300, and the PPR is requested until an attempt sees the timer step
// between the closing and the quiet point, each time on a new row with PPR_RES refilled. That
// attempt must be refused with DEBIT and the forced REF follow the release. Once the debit has
// passed the cap no further attempt is made.
task automatic test_repair_close_at_cap();
  hold_t hold;
  int sc = 0, rank = 1, bg = 4, ba = 2, row = 30;
  int refi = 300;
  int attempts = 0;
  int sequences = 0;
  bit at_cap = 0;
  watchdog_limit = cycle + 1000000;
  hold_boot(rank, refi);
  do begin
    preload_row(sc, rank, bg, ba, row + attempts);
    csr_write(`SL_CSR_PPR_RES, 32'hFFFF_FFFF);
    sequences = ppr_sequences(sc);
    ppr_hold(rank, bg, ba, row + attempts, -1 - bg, 0, 20, hold);
    if (hold.outcome < 0) return;
    check_hold(hold, rank, sequences, $sformatf("attempt %0d", attempts));
    at_cap = hold.missing_before >= 0 && hold.missing_before < u_ddr0.debit_cap &&
        hold.missing_early >= u_ddr0.debit_cap;
    attempts++;
    wait_idle();
  end while (!at_cap && attempts < 60 && u_ddr0.refresh_missing_most[rank] <= u_ddr0.debit_cap);
  $display("[tb] %0d attempts, the last with the debit %sat the cap in its closing", attempts,
           at_cap ? "" : "not ");
  check(at_cap, $sformatf(
        "no timer step of rank %0d fell in the closing in %0d attempts", rank, attempts));
  if (at_cap)
    check(
        hold.outcome == `SL_REP_OUT_DEBIT && hold.first_ref_after >= 0 &&
              hold.first_ref_after - hold.released <= 400,
        $sformatf(
        "debit at the cap in the closing: outcome %0d, released at %0d, next REF at %0d",
        hold.outcome,
        hold.released,
        hold.first_ref_after
        ));
  hold_done(sc, rank, bg, ba, row + attempts - 1);
endtask

// ---------------------------------------------------------------------------
// Row-hammer limit reached in a PPR's drain

// With RAA_IMT 8 and RAA_MMT 16, the quiesce of a software PPR drains about 40 row-miss reads of
// one bank of the rank, more ACTs than RAA_MMT. The RFMsb of the rank waits until the sequence
// ends and ACTs to a bank at RAA_MMT stay held, but every request queued before the quiesce
// must leave and the wait of a request to the rank is bounded by the drain, the closing of the
// banks and PPR_LEN (interface specification, Repair and sparing, Latency), so the quiesce must
// end and the PPR finish.
task automatic test_repair_quiesce_rh_limit();
  bit [31:0] result;
  bit [31:0] status;
  int sc = 1, rank = 0, bg = 2, ba = 2, row = 21;
  int drain_bg = 5, drain_ba = 1;
  int trace_from;
  int copy_reads = 0;
  int scanned;
  int drain_acts;
  int drain_rfms = 0;
  int rfm_from;
  longint quiesce_start;
  longint start;
  bit [31:0] location = location_word(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
  rh_cfg0[`SL_RH_CFG0_RAA_IMT] = 8;
  rh_cfg0[`SL_RH_CFG0_RAA_MMT] = 16;
  repair_boot(5, 16, 1);
  preload_row(sc, rank, bg, ba, row);
  expect_ppr(sc, rank, bg, ba, row);
  trace_from = ras_columns.size();
  repair_request(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);

  // Queued reads of one bank from the 100th copy read on
  scanned = trace_from;
  start   = cycle;
  while (copy_reads < 100 && cycle - start < 100000) begin
    @(posedge clk);
    for (; scanned < ras_columns.size(); scanned++)
    if (ras_columns[scanned].sc == sc && !ras_columns[scanned].write &&
        ras_columns[scanned].fold[30:7] == {rank[0], bg[2:0], ba[1:0], row[17:0]})
      copy_reads++;
  end
  check(copy_reads >= 100, $sformatf("%0d copy reads of the row in 100000 cycles", copy_reads));
  fork
    deep_bank_reads(4, sc, rank, drain_bg, drain_ba, 20);
    deep_bank_reads(5, sc, rank, drain_bg, drain_ba, 20);
  join_none
  start = cycle;
  do begin
    csr_read(`SL_CSR_REP_STATUS, status);
  end while (status[`SL_REP_STATUS_STATE] inside {`SL_REP_STATE_IDLE, `SL_REP_STATE_COPY_IN} &&
             cycle - start < 100000);
  disable fork;
  quiesce_start = cycle;
  drain_acts = u_ddr1.bank_acts_since_reset[bank_index(rank, drain_bg, drain_ba)];
  rfm_from = u_ddr1.maint_log.size();
  check(status[`SL_REP_STATUS_STATE] == `SL_REP_STATE_QUIESCE, $sformatf(
        "PPR went from COPY_IN to state %0d, expected QUIESCE", status[`SL_REP_STATUS_STATE]));

  // The quiesce ends well within the bound of the drain
  do begin
    csr_read(`SL_CSR_REP_STATUS, status);
  end while (status[`SL_REP_STATUS_STATE] == `SL_REP_STATE_QUIESCE &&
             cycle - quiesce_start < 20000);
  drain_acts = u_ddr1.bank_acts_since_reset[bank_index(rank, drain_bg, drain_ba)] - drain_acts;
  for (int i = rfm_from; i < u_ddr1.maint_log.size(); i++)
    if (u_ddr1.maint_log[i].cmd == `SL_CMD_RFM && u_ddr1.maint_log[i].rank == rank) drain_rfms++;
  $display(
      "[tb] quiesce of rank %0d: %0d cycles, %0d ACTs of the drained bank and %0d RFMsb of the rank in it, state %0d after it",
      rank, cycle - quiesce_start, drain_acts, drain_rfms, status[`SL_REP_STATUS_STATE]);
  check(drain_acts > 16, $sformatf(
        "%0d ACTs of the drained bank in the quiesce, not above RAA_MMT, so the limit was not met",
        drain_acts
        ));
  check(status[`SL_REP_STATUS_STATE] != `SL_REP_STATE_QUIESCE, $sformatf(
        "quiesce of rank %0d still running 20000 cycles after it began", rank));
  if (status[`SL_REP_STATUS_STATE] == `SL_REP_STATE_QUIESCE) begin
    report_axi_state();
    return;
  end
  repair_wait_idle(result);
  check_result(result, location, `SL_REP_OUT_DONE,
               "PPR with the row-hammer limit met in its drain");
  check(ppr_sequences(sc) == 1, $sformatf("%0d PPR sequences, expected 1", ppr_sequences(sc)));
  ppr_finished(sc, rank, bg, ba, row);
  wait_idle();
  wait_dram_idle();
  read_row_back(5, sc, rank, bg, ba, row);
  report_maintenance();
  rh_cfg0 = `SL_RH_CFG0_RESET;
endtask

// ---------------------------------------------------------------------------
// Both check devices failing as the poison pattern

// Devices 8 and 9 of a row fail with every bit inverted, which turns both check symbols of each
// codeword into the poison pattern: every read of the row decodes POISON and returns SLVERR, is
// counted in ERR_CNT_POISON, and the repair unit counts none of them, so the row takes no table
// entry and makes no request, though more reads than REP_THRESH.PPR were made. Device 8 alone on
// another row is a CE that the unit counts with its device.
task automatic test_repair_poison_check_devices();
  bit [31:0] thresholds = `SL_REP_THRESH_RESET;
  bit [31:0] result;
  bit [31:0] word1;
  bit [31:0] data;
  bit found;
  sl_tb_burst r;
  int sc = 1, rank = 0, bg = 6, ba = 0, row = 11;
  int other_row = 12;
  int slverr = 0;
  thresholds[`SL_REP_THRESH_PPR] = 4;
  repair_cfg = 32'h1 << `SL_REP_CFG_PPR_EN;
  frame_period = 12000;
  repair_boot(5, 5, 1, thresholds);
  preload_row(sc, rank, bg, ba, row);
  preload_row(sc, rank, bg, ba, other_row);
  u_ddr1.fault_row(bank_index(rank, bg, ba), row, 8, 64'hFFFF_FFFF_FFFF_FFFF);
  u_ddr1.fault_row(bank_index(rank, bg, ba), row, 9, 64'hFFFF_FFFF_FFFF_FFFF);
  for (int col = 0; col < 8; col++)
    model.line_fault[address_at(sc, rank, bg, ba, row, col)>>6] = FAULT_SLVERR;
  csr_read(`SL_CSR_REP_RESULT, result);

  // Eight reads of the row, one line each
  for (int col = 0; col < 8; col++) begin
    r = read_burst(5, address_at(sc, rank, bg, ba, row, col), 1);
    wait_done(r);
    if (r.resp == 2'b10) slverr++;
  end
  ras_settle();
  check(slverr == 8, $sformatf(
        "%0d of 8 reads of the row with both check devices inverted returned SLVERR", slverr));
  check(model.err_count[4] == 8, $sformatf(
        "%0d POISON decodes predicted for the 8 reads, expected 8", model.err_count[4]));
  check_ras_registers("after the reads of the poison-like row");
  row_entry(sc, rank, bg, ba, row, word1, found);
  check(!found, $sformatf(
        "row whose reads decoded POISON has a row table entry, word 1 0x%08h", word1));
  read_irq_status(data);
  check(data[`SL_IRQ_POISON] && !data[`SL_IRQ_REP_ROW], $sformatf(
        "IRQ_STATUS 0x%08h after POISON reads, expected POISON and no REP_ROW", data));
  check_no_request(result, frame_period + 2000, "row whose reads decoded POISON");
  check(ppr_sequences(sc) == 0, "PPR sequence for a row whose reads decoded POISON");
  check_repair_status("after the POISON reads");

  // Device 8 alone: a CE of device 8, counted
  u_ddr1.fault_row(bank_index(rank, bg, ba), other_row, 8, 64'hFFFF_FFFF_FFFF_FFFF);
  reads_of_row(5, sc, rank, bg, ba, other_row, 2);
  check_row_device(sc, rank, bg, ba, other_row, 8, "CE of check device 8");
  row_entry(sc, rank, bg, ba, other_row, word1, found);
  check(word1[`SL_REP_ROW_COUNT] == 2 && !word1[`SL_REP_ROW_CAND], $sformatf(
        "row with check device 8 failing: REP_ROW word 1 0x%08h, expected count 2", word1));
  check_ras_registers("after the CE reads");
  check_repair_status("after the CE reads");
  frame_period = 0;
  repair_cfg   = `SL_REP_CFG_RESET;
endtask

// ---------------------------------------------------------------------------

task automatic run_repair_corner_test(string name, output bit found);
  found = 1;
  case (name)
    "repair_window_starved":
    fork
      test_repair_window_starved();
    join
    "repair_debit_candidate":
    fork
      test_repair_debit_candidate();
    join
    "repair_quiesce_forced_refresh":
    fork
      test_repair_quiesce_forced_refresh();
    join
    "repair_drain_refresh_forced":
    fork
      test_repair_drain_refresh_forced();
    join
    "repair_close_at_cap":
    fork
      test_repair_close_at_cap();
    join
    "repair_quiesce_rh_limit":
    fork
      test_repair_quiesce_rh_limit();
    join
    "repair_poison_check_devices":
    fork
      test_repair_poison_check_devices();
    join
    default: found = 0;
  endcase
endtask
