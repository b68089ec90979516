// Repair rules from the register side: device tracking, refusal order, REP_SPARE and PPR_RES
// writes, and copies without retry

// ---------------------------------------------------------------------------
// Helpers

// One-line reads of the first columns of a row, one after another, each decoded before the next
task automatic reads_of_row(int port, int sc, int rank, int bg, int ba, int row, int count,
                            int first_col = 0);
  for (int i = 0; i < count; i++) begin
    sl_tb_burst r = read_burst(port, address_at(sc, rank, bg, ba, row, first_col + i), 1);
    wait_done(r);
  end
  ras_settle();
endtask

// Every read of a row sees one device XORed, on the device model of its subchannel
function automatic void device_fault_row(int sc, int rank, int bg, int ba, int row, int device);
  if (sc == 0) u_ddr0.fault_row(bank_index(rank, bg, ba), row, device, 64'h0102_0408_1020_4080);
  else u_ddr1.fault_row(bank_index(rank, bg, ba), row, device, 64'h0102_0408_1020_4080);
endfunction

function automatic void clear_device_faults(int sc);
  if (sc == 0) u_ddr0.clear_faults();
  else u_ddr1.clear_faults();
endfunction

// Word 1 of the row table entry that holds a row, or 0 with found cleared
task automatic row_entry(int sc, int rank, int bg, int ba, int row, output bit [31:0] word1,
                         output bit found);
  bit [31:0] word0;
  bit [31:0] location = location_word(0, sc, rank, bg, ba, row);
  found = 0;
  word1 = 0;
  for (int e = 0; e < 16 && !found; e++) begin
    csr_read(`SL_CSR_REP_ROW0 + e * `SL_REP_ROW_STRIDE, word0);
    if (word0[`SL_REP_LOC_VALID] && word0[24:0] == location[24:0]) begin
      csr_read(`SL_CSR_REP_ROW0 + e * `SL_REP_ROW_STRIDE + 4, word1);
      found = 1;
    end
  end
endtask

// The device of the last CE of a row, read from the row table
task automatic check_row_device(int sc, int rank, int bg, int ba, int row, int device,
                                string where);
  bit [31:0] word1;
  bit found;
  row_entry(sc, rank, bg, ba, row, word1, found);
  check(found, $sformatf(
        "%s: no row table entry for sc %0d rank %0d bg %0d ba %0d row %0d",
        where,
        sc,
        rank,
        bg,
        ba,
        row
        ));
  check(word1[`SL_REP_ROW_DEV] == device && word1[`SL_REP_ROW_DEV_VALID], $sformatf(
        "%s: REP_ROW DEV %0d valid %0d, expected device %0d",
        where,
        word1[`SL_REP_ROW_DEV],
        word1[`SL_REP_ROW_DEV_VALID],
        device
        ));
endtask

task automatic read_irq_status(output bit [31:0] status);
  csr_read(`SL_CSR_IRQ_STATUS, status);
endtask

// No request is queued or running for a while, and REP_RESULT keeps its value
task automatic check_no_request(bit [31:0] result_before, int cycles, string where);
  bit [31:0] status;
  bit [31:0] result;
  longint stop_at = cycle + cycles;
  bit seen = 0;
  while (cycle < stop_at) begin
    csr_read(`SL_CSR_REP_STATUS, status);
    if (status[`SL_REP_STATUS_BUSY] || status[`SL_REP_STATUS_FIFO] != 0) seen = 1;
    repeat (20) @(posedge clk);
  end
  csr_read(`SL_CSR_REP_RESULT, result);
  check(!seen && result == result_before, $sformatf(
        "%s: a request was made (REP_STATUS seen busy or queued %0d, REP_RESULT %s)",
        where,
        seen,
        location_text(
            result
        )
        ));
endtask

function automatic void ppr_finished(int sc, int rank, int bg, int ba, int row);
  model.repair.row_repaired(sc, rank, bg * 4 + ba, row);
  model.spare.ppr_valid = 0;
  model.copy_rows.delete();
endfunction

// ---------------------------------------------------------------------------
// Device of a CE and device failure

// CEs on known devices (a data device and a check device) in rows of several banks: REP_ROW.DEV
// follows the last CE of each row, and a device fails in REP_DEV_FAIL once it has had CEs in more
// than REP_THRESH.DEV banks, a second row of a counted bank adding none. A row whose last CE came
// from the failed device then becomes a candidate without an automatic request, a row of another
// device makes one, and a software request for the first row is not filtered.
task automatic test_repair_ce_device();
  bit [31:0] thresholds = `SL_REP_THRESH_RESET;
  bit [31:0] data;
  bit [31:0] result;
  int sc = 1;
  int failing = 3;
  thresholds[`SL_REP_THRESH_PPR] = 3;
  thresholds[`SL_REP_THRESH_BANK] = 15;
  thresholds[`SL_REP_THRESH_DEV] = 2;
  repair_cfg = `SL_REP_CFG_RESET;
  frame_period = 12000;
  repair_boot(5, 5, 1, thresholds);

  // Data device 5 then check device 9 on one row, device 0 on another
  device_fault_row(sc, 0, 0, 1, 2, 5);
  reads_of_row(5, sc, 0, 0, 1, 2, 1);
  check_row_device(sc, 0, 0, 1, 2, 5, "CE on device 5");
  clear_device_faults(sc);
  device_fault_row(sc, 0, 0, 1, 2, 9);
  reads_of_row(5, sc, 0, 0, 1, 2, 1, 10);
  check_row_device(sc, 0, 0, 1, 2, 9, "later CE on device 9");
  device_fault_row(sc, 1, 1, 0, 4, 0);
  reads_of_row(5, sc, 1, 1, 0, 4, 1);
  check_row_device(sc, 1, 1, 0, 4, 0, "CE on device 0");
  check_repair_status("devices of single CEs");

  // Failing device in two banks of the subchannel, and a second row of one of them
  device_fault_row(sc, 0, 2, 2, 6, failing);
  device_fault_row(sc, 1, 3, 3, 7, failing);
  device_fault_row(sc, 0, 2, 2, 8, failing);
  reads_of_row(5, sc, 0, 2, 2, 6, 1);
  reads_of_row(5, sc, 1, 3, 3, 7, 1);
  reads_of_row(5, sc, 0, 2, 2, 8, 1);
  csr_read(`SL_CSR_REP_DEV_FAIL, data);
  check(data == 0, $sformatf(
        "REP_DEV_FAIL 0x%08h with device %0d in two banks, REP_THRESH.DEV 2", data, failing));
  read_irq_status(data);
  check(!data[`SL_IRQ_REP_DEV], "IRQ_STATUS.REP_DEV set before any device failed");
  check_repair_status("device in two banks");

  // A third bank fails it
  device_fault_row(sc, 0, 6, 1, 9, failing);
  reads_of_row(5, sc, 0, 6, 1, 9, 1);
  csr_read(`SL_CSR_REP_DEV_FAIL, data);
  check(data == 32'h1 << (16 + failing), $sformatf(
        "REP_DEV_FAIL 0x%08h with device %0d of subchannel 1 in three banks, expected 0x%08h",
        data,
        failing,
        32'h1 << (16 + failing)
        ));
  check_repair_irq(15'h1 << `SL_IRQ_REP_DEV, "device failure");
  check_row_device(sc, 0, 6, 1, 9, failing, "CE on the failing device");
  check_repair_status("device failed");

  // Candidate of the failed device: no request
  csr_write(`SL_CSR_REP_CFG, 32'h1 << `SL_REP_CFG_PPR_EN);
  csr_read(`SL_CSR_REP_RESULT, result);
  reads_of_row(5, sc, 0, 2, 2, 6, 2, 20);
  csr_read(`SL_CSR_REP_CAND_ROW, data);
  check(location_of(data) == location_word(0, sc, 0, 2, 2, 6), $sformatf(
        "REP_CAND_ROW %s, expected the row of the failed device", location_text(data)));
  check_repair_irq(15'h1 << `SL_IRQ_REP_ROW, "candidate of the failed device");
  check_no_request(result, 3000, "candidate whose last CE came from a failed device");
  check(ppr_sequences(sc) == 0, "PPR sequence for a row of a failed device");

  // Candidate of a good device: automatic PPR
  preload_row(sc, 0, 5, 1, 10);
  device_fault_row(sc, 0, 5, 1, 10, 6);
  expect_ppr(sc, 0, 5, 1, 10);
  reads_of_row(5, sc, 0, 5, 1, 10, 3, 30);
  repair_wait_idle(result, 200000);
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, 0, 5, 1, 10), `SL_REP_OUT_DONE,
               "automatic PPR of a row of a good device");
  check(result[`SL_REP_LOC_AUTO], "automatic PPR not flagged AUTO");
  check(ppr_sequences(sc) == 1, $sformatf("%0d PPR sequences, expected 1", ppr_sequences(sc)));
  ppr_finished(sc, 0, 5, 1, 10);
  check_repair_irq(15'h1 << `SL_IRQ_REP_DONE, "automatic PPR");

  // Software request for the row of the failed device
  preload_row(sc, 0, 2, 2, 6);
  expect_ppr(sc, 0, 2, 2, 6);
  repair_request(`SL_REP_KIND_PPR, sc, 0, 2, 2, 6);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, 0, 2, 2, 6), `SL_REP_OUT_DONE,
               "software PPR of a row of a failed device");
  check(!result[`SL_REP_LOC_AUTO], "software PPR flagged AUTO");
  check(ppr_sequences(sc) == 2, $sformatf("%0d PPR sequences, expected 2", ppr_sequences(sc)));
  ppr_finished(sc, 0, 2, 2, 6);
  wait_dram_idle();
  read_row_back(2, sc, 0, 5, 1, 10);
  read_row_back(2, sc, 0, 2, 2, 6);
  ras_settle();
  check_ras_registers("after the repairs");
  check_repair_status("after the repairs");
  csr_read(`SL_CSR_REP_DEV_FAIL, data);
  check(data == 32'h1 << (16 + failing), $sformatf("REP_DEV_FAIL 0x%08h after the repairs", data));
  frame_period = 0;
endtask

// ---------------------------------------------------------------------------
// WINDOW refusal and its order

// Row made a candidate by CEs on device 4
task automatic make_candidate(int sc, int rank, int bg, int ba, int row, int reads = 2);
  device_fault_row(sc, rank, bg, ba, row, 4);
  reads_of_row(5, sc, rank, bg, ba, row, reads, 50);
endtask

// Frame window one cycle short of PPR_LEN + 16, so an automatic PPR is refused with WINDOW at
// once, with no copy, while a software PPR of the row runs. With the window at exactly
// PPR_LEN + 16 an automatic PPR is taken. SPARED_RANK and NO_RESOURCE come before WINDOW.
task automatic test_repair_refuse_window();
  bit [31:0] thresholds = `SL_REP_THRESH_RESET;
  bit [31:0] result;
  bit [31:0] status;
  bit [31:0] data;
  bit [31:0] length;
  bit [31:0] window = ref_window;
  int sc = 0;
  int trace_from;
  int column_reads;
  thresholds[`SL_REP_THRESH_PPR] = 2;
  repair_cfg = 32'h1 << `SL_REP_CFG_PPR_EN;
  frame_period = 12000;
  repair_boot(5, 5, 4, thresholds);
  csr_read(`SL_CSR_PPR_LEN, length);
  check(length == ppr_table_length(ppr_program_wait), $sformatf(
        "PPR_LEN %0d, expected %0d", length, ppr_table_length(ppr_program_wait)));
  window[`SL_REF_WINDOW_LEN] = length + 15;
  csr_write(`SL_CSR_REF_WINDOW, window);

  // Automatic request refused at once: only the two host reads of the row on the DFI
  preload_row(sc, 1, 2, 3, 5);
  trace_from = ras_columns.size();
  make_candidate(sc, 1, 2, 3, 5);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, 1, 2, 3, 5), `SL_REP_OUT_WINDOW,
               "automatic PPR longer than the frame window");
  check(result[`SL_REP_LOC_AUTO], "refused automatic PPR not flagged AUTO");
  check_repair_irq(15'h1 << `SL_IRQ_REP_REFUSED, "WINDOW refusal");
  column_reads = 0;
  for (int col = 0; col < 128; col++)
    column_reads += physical_columns(
        trace_from, sc, fold_address(1'b1, 3'd2, 2'd3, 18'd5, col[6:0]), 0
    );
  check(column_reads == 2, $sformatf(
        "%0d RDs of the refused row, expected the 2 host reads and no copy", column_reads));
  check(ppr_sequences(sc) == 0, "PPR sequence of a request refused with WINDOW");

  // Software PPR of the same row; meanwhile an automatic request of another rank waits in the
  // FIFO and loses its PPR resource during the copy back
  expect_ppr(sc, 1, 2, 3, 5);
  repair_request(`SL_REP_KIND_PPR, sc, 1, 2, 3, 5);
  wait_repair_busy();
  make_candidate(sc, 0, 6, 0, 12);
  csr_read(`SL_CSR_REP_STATUS, status);
  check(status[`SL_REP_STATUS_FIFO] == 1, $sformatf(
        "REP_STATUS 0x%08h, expected the automatic request queued behind the PPR", status));
  wait_repair_state(`SL_REP_STATE_COPY_OUT);
  csr_read(`SL_CSR_PPR_RES, data);
  csr_write(`SL_CSR_PPR_RES, data & ~(32'h1 << (16 * sc + 8 * 0 + 6)));
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, 0, 6, 0, 12), `SL_REP_OUT_NO_RESOURCE,
               "queued automatic PPR with no resource and too long for the window");
  check(ppr_sequences(sc) == 1, $sformatf(
        "%0d PPR sequences, expected the software PPR only", ppr_sequences(sc)));
  check_repair_irq((15'h1 << `SL_IRQ_REP_DONE) | (15'h1 << `SL_IRQ_REP_REFUSED),
                   "software PPR and NO_RESOURCE");
  ppr_finished(sc, 1, 2, 3, 5);

  // Window of exactly PPR_LEN + 16: taken, not refused
  window[`SL_REF_WINDOW_LEN] = length + 16;
  csr_write(`SL_CSR_REF_WINDOW, window);
  preload_row(sc, 1, 4, 1, 20);
  expect_ppr(sc, 1, 4, 1, 20);
  csr_read(`SL_CSR_REP_RESULT, data);
  make_candidate(sc, 1, 4, 1, 20);
  wait_repair_busy();
  csr_read(`SL_CSR_REP_RESULT, result);
  check(result == data, $sformatf(
        "REP_RESULT %s with the window at PPR_LEN + 16, expected no refusal", location_text(result)
        ));
  repeat (3 * 12000) @(posedge clk);
  csr_read(`SL_CSR_REP_STATUS, status);
  if (status[`SL_REP_STATUS_BUSY]) begin
    $display(
        "[tb] automatic PPR with the window at PPR_LEN + 16 still in state %0d after three frames; window set back to %0d",
        status[`SL_REP_STATUS_STATE], ref_window[`SL_REF_WINDOW_LEN]);
    csr_write(`SL_CSR_REF_WINDOW, ref_window);
  end else $display("[tb] automatic PPR with the window at PPR_LEN + 16 ran in a window");
  repair_wait_idle(result, 200000);
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, 1, 4, 1, 20), `SL_REP_OUT_DONE,
               "automatic PPR that fits the window");
  ppr_finished(sc, 1, 4, 1, 20);
  window[`SL_REF_WINDOW_LEN] = length + 15;
  csr_write(`SL_CSR_REF_WINDOW, window);

  // Automatic request of rank 0 queued behind a sparing of rank 0: SPARED_RANK
  expect_spare(sc, 0, 7, 3);
  repair_request(`SL_REP_KIND_SPARE, sc, 0, 7, 3);
  wait_repair_busy();
  make_candidate(sc, 0, 1, 1, 9);
  csr_read(`SL_CSR_REP_STATUS, status);
  check(status[`SL_REP_STATUS_BUSY] && status[`SL_REP_STATUS_FIFO] == 1, $sformatf(
        "REP_STATUS 0x%08h, expected the automatic request queued behind the sparing", status));
  repair_wait_idle(result, 200000);
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, 0, 1, 1, 9), `SL_REP_OUT_SPARED_RANK,
               "queued automatic PPR on a spared rank and too long for the window");
  model.repair.bank_spared(sc, 0, 7 * 4 + 3);
  wait_dram_idle();
  read_row_back(2, sc, 1, 2, 3, 5);
  read_row_back(2, sc, 1, 4, 1, 20);
  for (int r = 0; r < model.spare.reserve_first(); r += 5) read_row_back(2, sc, 0, 7, 3, r);
  ras_settle();
  check_ras_registers("after the refusals");
  frame_period = 0;
  repair_cfg   = `SL_REP_CFG_RESET;
endtask

// ---------------------------------------------------------------------------
// RANGE of rank 1 and NO_RESERVE before it

// With MAP_CFG.RANK_EN 0 every request of rank 1 is refused with RANGE, also on a rank whose
// REP_SPARE byte names a spared bank, where SPARED_RANK and RANK_TAKEN would follow; a row at
// 2^ROW_BITS is RANGE too, and rank 0 is repaired. With ROW_BITS below 5, NO_RESERVE comes first.
task automatic test_repair_refuse_rank_range();
  bit [31:0] result;
  bit [31:0] data;
  model.map.rank_en = 0;
  repair_boot(5, 5);
  repair_request(`SL_REP_KIND_PPR, 0, 1, 2, 1, 3);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, 0, 1, 2, 1, 3), `SL_REP_OUT_RANGE,
               "PPR of rank 1 with RANK_EN 0");
  repair_request(`SL_REP_KIND_SPARE, 1, 1, 5, 0);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_SPARE, 1, 1, 5, 0, 0), `SL_REP_OUT_RANGE,
               "sparing of rank 1 with RANK_EN 0");
  repair_request(`SL_REP_KIND_PPR, 1, 0, 3, 3, 32);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, 1, 0, 3, 3, 32), `SL_REP_OUT_RANGE,
               "PPR of row 2^ROW_BITS");
  check_repair_irq(15'h1 << `SL_IRQ_REP_REFUSED, "RANGE refusals");
  check(ppr_sequences(0) + ppr_sequences(1) == 0, "PPR sequence of a refused request");

  // Rank 1 of subchannel 0 marked spared through REP_SPARE before the enable
  apply_reset();
  boot(0);
  ras_monitor_start();
  csr_write(`SL_CSR_REP_SPARE, 32'h0000_8200);
  model.spare.spared[0][1] = 2;
  csr_write(`SL_CSR_CTRL, 32'h1);
  write_ppr_table(ppr_program_wait);
  csr_write(`SL_CSR_PPR_RES, 32'hFFFF_FFFF);
  csr_write(`SL_CSR_REP_PACE, 1);
  repair_request(`SL_REP_KIND_PPR, 0, 1, 4, 2, 7);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, 0, 1, 4, 2, 7), `SL_REP_OUT_RANGE,
               "PPR of rank 1 with RANK_EN 0 and a spared bank");
  repair_request(`SL_REP_KIND_SPARE, 0, 1, 6, 1);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_SPARE, 0, 1, 6, 1, 0), `SL_REP_OUT_RANGE,
               "sparing of rank 1 with RANK_EN 0 and a spared bank");
  csr_read(`SL_CSR_REP_SPARE, data);
  check(data == 32'h0000_8200, $sformatf("REP_SPARE 0x%08h after the refusals", data));
  preload_row(0, 0, 4, 2, 7);
  expect_ppr(0, 0, 4, 2, 7);
  repair_request(`SL_REP_KIND_PPR, 0, 0, 4, 2, 7);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, 0, 0, 4, 2, 7), `SL_REP_OUT_DONE,
               "PPR of rank 0 with RANK_EN 0");
  check(ppr_sequences(0) == 1, $sformatf("%0d PPR sequences, expected 1", ppr_sequences(0)));
  ppr_finished(0, 0, 4, 2, 7);
  wait_dram_idle();
  read_row_back(2, 0, 0, 4, 2, 7);

  // ROW_BITS 4 with a reserve: NO_RESERVE, also for rank 1
  repair_boot(1, 4);
  u_ddr0.ppr_log.delete();
  u_ddr1.ppr_log.delete();
  repair_request(`SL_REP_KIND_PPR, 0, 1, 1, 1, 2);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, 0, 1, 1, 1, 2), `SL_REP_OUT_NO_RESERVE,
               "PPR of rank 1 with RANK_EN 0 and ROW_BITS 4");
  repair_request(`SL_REP_KIND_SPARE, 1, 0, 2, 2);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_SPARE, 1, 0, 2, 2, 0), `SL_REP_OUT_NO_RESERVE,
               "sparing with ROW_BITS 4");
  check(ppr_sequences(0) + ppr_sequences(1) == 0, "PPR sequence with ROW_BITS 4");
  model.map.rank_en = 1;
endtask

// ---------------------------------------------------------------------------
// REP_SPARE written while enabled

// The reserve rows that a sparing of a bank would use hold other data, so a redirect that a
// refused write let through shows as a wrong read
function automatic void fill_lender_rows(int sc, int rank, int bg, int ba);
  for (int row = 0; row < model.spare.reserve_first(); row++) begin
    int lender, staged;
    model.spare.redirect(bg * 4 + ba, row, lender, staged);
    for (int col = 0; col < 128; col += 16) begin
      bit [30:0] fold = fold_address(rank[0], lender[4:2], lender[1:0], staged[17:0], col[6:0]);
      if (sc == 0) u_ddr0.storage[fold] = encode_line(random_line(), fold);
      else u_ddr1.storage[fold] = encode_line(random_line(), fold);
    end
  end
endfunction

task automatic sample_bank_reads(int port, int sc, int rank, int bg, int ba);
  for (int row = 0; row < model.spare.reserve_first(); row++)
    for (int col = 0; col < 128; col += 16) begin
      while (port_outstanding(port) >= 8) @(posedge clk);
      void'(read_burst(port, address_at(sc, rank, bg, ba, row, col), 1));
    end
  wait_idle(6'h1 << port);
endtask

// A REP_SPARE write while CTRL.ENABLE is 1 is refused with no effect, whole or by one byte, while
// idle and while a sparing runs; the sparing still sets its own byte and completes
task automatic test_repair_spare_write_enabled();
  bit [31:0] result;
  bit [31:0] data;
  bit error;
  int sc = 1, rank = 0, bg = 3, ba = 2;
  int bank = bg * 4 + ba;
  repair_boot(5, 5, 4);
  for (int row = 0; row < model.spare.reserve_first(); row++)
    for (int col = 0; col < 128; col += 16)
      preload_line(address_at(sc, rank, bg, ba, row, col) >> 6, random_line());
  fill_lender_rows(sc, rank, bg, ba);

  // Idle: the whole word and one byte
  csr_write(`SL_CSR_REP_SPARE,
            32'h0000_0080 << (8 * (2 * sc + rank)) | bank << (8 * (2 * sc + rank)), 1);
  @(posedge clk);
  u_apb.write(`SL_CSR_REP_SPARE, {4{8'h80 | 8'(bank)}}, error, 4'h1 << (2 * sc + rank));
  check(error, "REP_SPARE write of one byte while enabled not refused");
  csr_read(`SL_CSR_REP_SPARE, data);
  check(data == 0, $sformatf("REP_SPARE 0x%08h after refused writes, expected 0", data));
  sample_bank_reads(2, sc, rank, bg, ba);

  // During the sparing: the byte is set by the sparing, and a clearing write is refused
  expect_spare(sc, rank, bg, ba);
  repair_request(`SL_REP_KIND_SPARE, sc, rank, bg, ba);
  wait_repair_state(`SL_REP_STATE_SPARE_COPY);
  csr_read(`SL_CSR_REP_SPARE, data);
  check(data == {1'b1, 2'b0, 5'(bank)} << (8 * (2 * sc + rank)), $sformatf(
        "REP_SPARE 0x%08h during the sparing of bank %0d", data, bank));
  csr_write(`SL_CSR_REP_SPARE, 32'h0, 1);
  @(posedge clk);
  u_apb.write(`SL_CSR_REP_SPARE, 32'h0, error, 4'h1 << (2 * sc + rank));
  check(error, "REP_SPARE write of the spared byte during the sparing not refused");
  repair_wait_idle(result, 200000);
  check_result(result, location_word(`SL_REP_KIND_SPARE, sc, rank, bg, ba, 0), `SL_REP_OUT_DONE,
               "sparing with refused REP_SPARE writes");
  csr_read(`SL_CSR_REP_SPARE, data);
  check(data == {1'b1, 2'b0, 5'(bank)} << (8 * (2 * sc + rank)), $sformatf(
        "REP_SPARE 0x%08h after the sparing of bank %0d", data, bank));
  model.repair.bank_spared(sc, rank, bank);
  wait_dram_idle();
  sample_bank_reads(2, sc, rank, bg, ba);
  ras_settle();
  check_ras_registers("after the sparing");
endtask

// ---------------------------------------------------------------------------
// Copies with RETRY_EN 0

// With RAS_CFG.RETRY_EN 0 the first bad decode of a copy read is final: a line whose first read
// only is uncorrectable is copied as poison, by a PPR and by a bank sparing, and then reads
// SLVERR, while a line with a single-device fault is copied corrected
task automatic test_repair_copy_retry_off();
  bit [31:0] result;
  sl_tb_burst r;
  int sc = 0, rank = 1, bg = 6, ba = 1, row = 12;
  bit [39:0] x = address_at(sc, rank, bg, ba, row, 40);
  bit [39:0] y = address_at(sc, rank, bg, ba, row, 90);
  int spare_sc = 1, spare_rank = 0, spare_bg = 2, spare_ba = 0;
  bit [39:0] w = address_at(spare_sc, spare_rank, spare_bg, spare_ba, 7, 3);
  bit [39:0] v = address_at(spare_sc, spare_rank, spare_bg, spare_ba, 19, 77);
  ras_cfg = `SL_RAS_CFG_RESET & ~(32'h1 << `SL_RAS_CFG_RETRY_EN);
  repair_boot(5, 5);

  // PPR: x fails on its first read only, y on every read of one device
  preload_row(sc, rank, bg, ba, row);
  corrupt_reads_twice(x, 1);
  corrupt_reads(y, 2, 64'h1111_1111_1111_1111);
  expect_ppr(sc, rank, bg, ba, row);
  repair_request(`SL_REP_KIND_PPR, sc, rank, bg, ba, row);
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, sc, rank, bg, ba, row), `SL_REP_OUT_DONE,
               "PPR with RETRY_EN 0");
  ppr_finished(sc, rank, bg, ba, row);
  model.line_poison[x[39:6]] = FAULT_SLVERR;
  ras_settle();
  check_ras_registers("after the PPR");
  check_repair_status("after the PPR");
  r = read_burst(5, x, 1);
  wait_done(r);
  check(r.resp == 2'b10, $sformatf(
        "read of a line whose copy read failed once with RETRY_EN 0 returned %0d, expected SLVERR",
        r.resp
        ));
  r = read_burst(5, y, 1);
  wait_done(r);
  check(r.resp == 2'b00, $sformatf("read of the line copied corrected returned %0d", r.resp));

  // Bank sparing: w fails on its first read only, v on one device once
  for (int rr = 0; rr < model.spare.reserve_first(); rr += 6)
    preload_row(spare_sc, spare_rank, spare_bg, spare_ba, rr);
  preload_row(spare_sc, spare_rank, spare_bg, spare_ba, 7);
  preload_row(spare_sc, spare_rank, spare_bg, spare_ba, 19);
  corrupt_reads_twice(w, 1);
  corrupt_reads(v, 7, 64'h2222_2222_2222_2222, 1);
  expect_spare(spare_sc, spare_rank, spare_bg, spare_ba);
  repair_request(`SL_REP_KIND_SPARE, spare_sc, spare_rank, spare_bg, spare_ba);
  repair_wait_idle(result, 200000);
  check_result(result, location_word(`SL_REP_KIND_SPARE, spare_sc, spare_rank, spare_bg, spare_ba, 0
               ), `SL_REP_OUT_DONE, "sparing with RETRY_EN 0");
  model.repair.bank_spared(spare_sc, spare_rank, spare_bg * 4 + spare_ba);
  model.copy_rows.delete();
  model.line_poison[w[39:6]] = FAULT_SLVERR;
  ras_settle();
  check_ras_registers("after the sparing");
  check_repair_status("after the sparing",
                      spare_sc * 64 + spare_rank * 32 + spare_bg * 4 + spare_ba);
  r = read_burst(4, w, 1);
  wait_done(r);
  check(r.resp == 2'b10, $sformatf(
        "read of a spared line whose copy read failed once returned %0d, expected SLVERR", r.resp));
  r = read_burst(4, v, 1);
  wait_done(r);
  check(r.resp == 2'b00, $sformatf("read of the spared line copied corrected returned %0d", r.resp
        ));

  // Full writes clear the poison
  void'(write_burst(3, x, 1));
  void'(write_burst(3, w, 1));
  wait_idle();
  model.line_poison.delete(x[39:6]);
  model.line_poison.delete(w[39:6]);
  wait_dram_idle();
  read_row_back(2, sc, rank, bg, ba, row);
  read_row_back(2, spare_sc, spare_rank, spare_bg, spare_ba, 7);
  read_row_back(2, spare_sc, spare_rank, spare_bg, spare_ba, 19);
  ras_settle();
  check_ras_registers("after the read-back");
  ras_cfg = `SL_RAS_CFG_RESET;
endtask

// ---------------------------------------------------------------------------
// PPR_RES write racing a sequence start

// One PPR per trial from the same reset, with a write of all ones to PPR_RES whose access cycle
// is swept across the start of the sequence. The sweep is timed from the last copy write of the
// copy in on the DFI, and each write is then placed against the trial's own first sequence
// command. The bit that the sequence uses ends cleared for a write that reaches the repair unit
// in or before the cycle of the start and set for a later one, so, ordered by that offset, the
// trials give zeros and then ones. The first sequence command comes after the start, so every
// write from that cycle on leaves the bit set. A second PPR of the bank group in each trial
// agrees with the bit read back: refused with NO_RESOURCE after a 0, done after a 1.
int race_sc = 1;
int race_rank = 0;
int race_bg = 5;
int race_ba = 2;

// Cycle of the last copy write of a PPR's copy in, the 128th WR of the subchannel since a point
// of the column trace
task automatic wait_copy_in_writes(int from, output longint last_write);
  int writes = 0;
  int scanned = from;
  last_write = -1;
  while (writes < 128) begin
    @(posedge clk);
    for (; scanned < ras_columns.size(); scanned++)
    if (ras_columns[scanned].sc == race_sc && ras_columns[scanned].write) begin
      writes++;
      if (writes == 128) last_write = ras_columns[scanned].t;
    end
  end
endtask

task automatic race_trial(int write_offset, bit second, output longint access_cycle,
                          output longint command, output longint last_write,
                          output bit [31:0] value);
  bit [31:0] result;
  bit error;
  int trace_from;
  int bit_index = 16 * race_sc + 8 * race_rank + race_bg;
  repair_boot(5, 5, 1);
  u_ddr0.ppr_log.delete();
  u_ddr1.ppr_log.delete();
  expect_ppr(race_sc, race_rank, race_bg, race_ba, 3);
  trace_from = ras_columns.size();
  repair_request(`SL_REP_KIND_PPR, race_sc, race_rank, race_bg, race_ba, 3);
  wait_copy_in_writes(trace_from, last_write);
  access_cycle = -1;
  if (write_offset != 1 << 30) begin
    // The transfer's access cycle is two edges after the call's edge
    while (cycle < last_write + write_offset - 2) @(posedge clk);
    u_apb.write(`SL_CSR_PPR_RES, 32'hFFFF_FFFF, error);
    access_cycle = u_apb.last_access_cycle;
    check(!error, "PPR_RES write refused");
  end
  repair_wait_idle(result);
  check_result(result, location_word(`SL_REP_KIND_PPR, race_sc, race_rank, race_bg, race_ba, 3),
               `SL_REP_OUT_DONE, "PPR of the race");
  check(ppr_sequences(race_sc) == 1, "no PPR sequence in the race trial");
  command = (race_sc == 0) ? u_ddr0.ppr_log[0].start : u_ddr1.ppr_log[0].start;
  ppr_finished(race_sc, race_rank, race_bg, race_ba, 3);
  csr_read(`SL_CSR_PPR_RES, value);
  if (!second) return;

  // The next PPR of the bank group
  if (value[bit_index]) expect_ppr(race_sc, race_rank, race_bg, race_ba, 9);
  repair_request(`SL_REP_KIND_PPR, race_sc, race_rank, race_bg, race_ba, 9);
  repair_wait_idle(result);
  check_result(
      result, location_word(`SL_REP_KIND_PPR, race_sc, race_rank, race_bg, race_ba, 9),
      value[bit_index] ? `SL_REP_OUT_DONE : `SL_REP_OUT_NO_RESOURCE, $sformatf(
      "second PPR of the bank group after PPR_RES bit %0d read %0d", bit_index, value[bit_index]));
  if (value[bit_index]) ppr_finished(race_sc, race_rank, race_bg, race_ba, 9);
endtask

task automatic test_repair_ppr_res_race();
  longint access_cycle, command, last_write;
  bit [31:0] value;
  int bit_index = 16 * race_sc + 8 * race_rank + race_bg;
  bit [31:0] others = ~(32'h1 << bit_index);
  int delay;
  int offsets[$];
  bit bits[$];
  int last_clear = -1 << 30;
  int first_set = 1 << 30;
  int disorder = 0;
  int set_late = 0;

  // Calibration: the first sequence command after the last copy-in write, with no write
  race_trial(1 << 30, 0, access_cycle, command, last_write, value);
  delay = int'(command - last_write);
  check(value == others, $sformatf(
        "PPR_RES 0x%08h after a PPR with no write, expected 0x%08h", value, others));
  $display("[tb] first PPR sequence command %0d cycles after the last copy-in WR", delay);

  for (int k = delay - 24; k <= delay + 2; k++) begin
    int offset;
    race_trial(k, 1, access_cycle, command, last_write, value);
    offset = int'(access_cycle - command);
    check((value & others) == others, $sformatf(
          "PPR_RES 0x%08h after a write of all ones at offset %0d: other bits lost", value, offset
          ));
    offsets.push_back(offset);
    bits.push_back(value[bit_index]);
    $display(
        "[tb] PPR_RES write %0d cycles from the first sequence command (%0d after the last copy-in WR): bit %0d ends %0d",
        offset, int'(command - last_write), bit_index, value[bit_index]);
    if (offset >= 0 && !value[bit_index]) set_late++;
    if (value[bit_index] && offset < first_set) first_set = offset;
    if (!value[bit_index] && offset > last_clear) last_clear = offset;
  end
  foreach (offsets[i])
    foreach (offsets[j]) if (offsets[i] < offsets[j] && bits[i] && !bits[j]) disorder++;
  check(last_clear > -1 << 30 && first_set < 1 << 30, $sformatf(
        "the sweep did not cross the sequence start (latest write leaving 0 at %0d, earliest leaving 1 at %0d)",
        last_clear,
        first_set
        ));
  check(disorder == 0, $sformatf(
        "%0d pairs of trials where an earlier write left the bit set and a later one left it cleared",
        disorder
        ));
  check(set_late == 0, $sformatf(
        "%0d writes at or after the first sequence command left the bit cleared", set_late));
  $display(
      "[tb] latest write leaving the bit cleared %0d cycles before the first sequence command, earliest leaving it set %0d cycles before",
      -last_clear, -first_set);
endtask

// ---------------------------------------------------------------------------

task automatic run_repair_rules_test(string name, output bit found);
  found = 1;
  case (name)
    "repair_ce_device":
    fork
      test_repair_ce_device();
    join
    "repair_refuse_window":
    fork
      test_repair_refuse_window();
    join
    "repair_refuse_rank_range":
    fork
      test_repair_refuse_rank_range();
    join
    "repair_spare_write_enabled":
    fork
      test_repair_spare_write_enabled();
    join
    "repair_copy_retry_off":
    fork
      test_repair_copy_retry_off();
    join
    "repair_ppr_res_race":
    fork
      test_repair_ppr_res_race();
    join
    default: found = 0;
  endcase
endtask
