// Directed tests for coverage holes

// Error image of one device with a nibble pattern on every beat
function automatic image_t device_image(int device, bit [63:0] pattern);
  image_t image = '0;
  for (int b = 0; b < 16; b++) image[40*b+4*device+:4] = pattern[4*b+:4];
  return image;
endfunction

// Every device corrected on a first read, on both subchannels, and on the retry of a read
// whose first decode was uncorrectable
task automatic test_cover_ecc_devices();
  bit [63:0] pattern = 64'h5A3C_96E1_0F7B_D248;
  bit [63:0] once_pattern = 64'h9876_5432_1FED_CBA9;
  apply_reset();
  boot();
  ras_monitor_start();
  for (int device = 0; device < 10; device++) begin
    sl_tb_burst w[3];
    sl_tb_burst r[3];
    bit [39:0] addr[3];
    bit [30:0] fold[3];
    int other = -1;
    addr[0] = address_at(0, 0, 2, 1, 300 + device, 5);
    addr[1] = address_at(1, 1, 4, 3, 700 + device, 17);
    addr[2] = address_at(0, 1, 6, 0, 900 + device, 33);
    for (int i = 0; i < 3; i++) begin
      fold[i] = fold_of(addr[i]);
      w[i] = write_burst(4, addr[i], 1);
    end
    for (int i = 0; i < 3; i++) wait_done(w[i]);
    wait_dram_idle();

    // Line 2 reads uncorrectable once (this device and another), then corrected on the retry
    for (int step = 1; step < 10 && other < 0; step++) begin
      int candidate = (device + step) % 10;
      decode_t outcome = decode_line(encode_line('0, fold[2]) ^ device_image(device, pattern) ^
                                     device_image(candidate, once_pattern), fold[2]);
      if (outcome.result == DEC_UE) other = candidate;
    end
    check(other >= 0, $sformatf("no second device makes device %0d uncorrectable", device));
    u_ddr0.corrupt_line(fold[0], device, pattern);
    u_ddr1.corrupt_line(fold[1], device, pattern);
    u_ddr0.corrupt_line(fold[2], device, pattern);
    if (other >= 0) u_ddr0.corrupt_next_read(fold[2], other, once_pattern);

    for (int i = 0; i < 3; i++) r[i] = read_burst(5, addr[i], 1);
    for (int i = 0; i < 3; i++) begin
      wait_done(r[i]);
      check_line_read(r[i], merged_line(0, w[i]), 0, $sformatf(
                      "line %0d with device %0d corrupted", i, device));
    end
    wait_dram_idle();
    ras_settle();
    u_ddr0.clear_faults();
    u_ddr1.clear_faults();
  end
  check_ras_counter(`SL_CSR_ERR_CNT_CE, 30, 1, "ERR_CNT_CE");
  check_ras_registers("corrected devices");
  check_port_counters();
endtask

// Aggressors on the first and the last row of a bank, whose outer victims do not exist
task automatic test_cover_rh_edge_rows();
  int rows[$];
  int b = bank_index(0, 1, 2);
  int top = (1 << model.map.row_bits) - 1;
  rh_cfg1 = rh_cfg1_value(16);
  apply_reset();
  boot();
  rows = '{0, top};
  hammer_rows(5, 0, 0, 1, 2, rows, 600);
  finish_hammer(b);
endtask

task automatic run_cover_test(string name, output bit found);
  found = 1;
  case (name)
    "cover_ecc_devices":
    fork
      test_cover_ecc_devices();
    join
    "cover_rh_edge_rows":
    fork
      test_cover_rh_edge_rows();
    join
    default: found = 0;
  endcase
endtask
