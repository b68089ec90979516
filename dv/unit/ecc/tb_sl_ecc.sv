// Unit testbench of sl_ecc: galois vectors through encoder and decoder back to back

`timescale 1ns / 1ps
`include "sl_defs.vh"

module tb_sl_ecc;

  localparam MAX_VEC = 4096;
  localparam DEC_LATENCY = 3;
  localparam WATCHDOG_CYCLES = 200000;

  localparam KIND_CLEAN = 0;
  localparam KIND_SINGLE = 1;
  localparam KIND_ADDR = 2;
  localparam KIND_POISON = 3;
  localparam KIND_DOUBLE = 4;
  localparam KIND_MIXED = 5;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  `include "sl_unit_report.svh"

  // Vectors
  reg     [               3:0] v_kind                [MAX_VEC];
  reg     [    `SL_FOLD_W-1:0] v_fold                [MAX_VEC];
  reg                          v_poison              [MAX_VEC];
  reg     [    `SL_LINE_W-1:0] v_line                [MAX_VEC];
  reg     [`SL_DFI_DATA_W-1:0] v_enc                 [MAX_VEC] [2];
  reg     [`SL_DFI_DATA_W-1:0] v_err                 [MAX_VEC] [2];
  reg     [    `SL_FOLD_W-1:0] v_rd_fold             [MAX_VEC];
  reg     [ `SL_ECC_RES_W-1:0] v_result              [MAX_VEC];
  reg     [    `SL_LINE_W-1:0] v_data                [MAX_VEC];
  reg     [`SL_ERR_SYND_W-1:0] v_synd                [MAX_VEC];
  integer                      num_vec = 0;

  // DUT
  reg                          s_wdata_valid = 1'b0;
  reg                          s_wdata_half = 1'b0;
  reg     [    `SL_HALF_W-1:0] s_wdata = '0;
  reg     [    `SL_FOLD_W-1:0] s_wdata_fold = '0;
  reg                          s_wdata_poison = 1'b0;
  wire                         m_wdata_valid;
  wire    [`SL_DFI_DATA_W-1:0] m_wdata;
  wire                         s_rd_valid;
  wire                         s_rd_half;
  wire    [`SL_DFI_DATA_W-1:0] s_rd_data;
  wire    [     `SL_TAG_W-1:0] s_rd_tag;
  wire    [    `SL_FOLD_W-1:0] s_rd_fold;
  wire                         m_dec_valid;
  wire    [     `SL_TAG_W-1:0] m_dec_tag;
  wire    [    `SL_LINE_W-1:0] m_dec_data;
  wire    [ `SL_ECC_RES_W-1:0] m_dec_result;
  wire    [`SL_ERR_SYND_W-1:0] m_dec_synd;
  wire    [    `SL_FOLD_W-1:0] m_dec_fold;

  sl_ecc dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_wdata_valid (s_wdata_valid),
      .s_wdata_half  (s_wdata_half),
      .s_wdata       (s_wdata),
      .s_wdata_fold  (s_wdata_fold),
      .s_wdata_poison(s_wdata_poison),
      .m_wdata_valid (m_wdata_valid),
      .m_wdata       (m_wdata),
      .s_rd_valid    (s_rd_valid),
      .s_rd_half     (s_rd_half),
      .s_rd_data     (s_rd_data),
      .s_rd_tag      (s_rd_tag),
      .s_rd_fold     (s_rd_fold),
      .m_dec_valid   (m_dec_valid),
      .m_dec_tag     (m_dec_tag),
      .m_dec_data    (m_dec_data),
      .m_dec_result  (m_dec_result),
      .m_dec_synd    (m_dec_synd),
      .m_dec_fold    (m_dec_fold)
  );

  // Encoder output goes straight to the decoder with the vector's error image
  integer enc_index_q = 0;
  reg     enc_half_q = 1'b0;
  integer drive_index = 0;

  always @(posedge clk) begin
    enc_index_q <= drive_index;
    enc_half_q  <= s_wdata_half;
  end

  assign s_rd_valid = m_wdata_valid;
  assign s_rd_half  = enc_half_q;
  assign s_rd_data  = m_wdata ^ v_err[enc_index_q][enc_half_q];
  assign s_rd_tag   = enc_index_q[`SL_TAG_W-1:0];
  assign s_rd_fold  = v_rd_fold[enc_index_q];

  // Bookkeeping
  integer cycle = 0;
  integer line_in_cycle[MAX_VEC];
  integer expect_index = 0;
  integer single_total = 0;
  integer single_fixed = 0;
  integer addr_total = 0;
  integer addr_flagged = 0;
  integer double_total = 0;
  integer double_detected = 0;
  integer double_miscorrected = 0;
  integer double_wrong_ok = 0;
  integer poison_total = 0;
  integer poison_flagged = 0;
  integer poison_named = 0;

  reg rst_n_q = 1'b0;

  always @(posedge clk) begin
    cycle   <= cycle + 1;
    rst_n_q <= rst_n;
  end

  // Vector file
  task automatic load_vectors(input string path);
    integer fd;
    integer got;
    string text;
    reg [3:0] kind;
    reg [31:0] fold;
    reg [3:0] poison;
    reg [`SL_LINE_W-1:0] line;
    reg [`SL_DFI_DATA_W-1:0] enc0, enc1, err0, err1;
    reg [31:0] rd_fold;
    reg [3:0] result;
    reg [`SL_LINE_W-1:0] data;
    reg [31:0] synd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      $error("vector file missing");
      $finish;
    end
    while (!$feof(
        fd
    )) begin
      text = "";
      got  = $fgets(text, fd);
      if (got == 0) break;
      if (text.len() < 2 || text.getc(0) == "#") continue;
      got = $sscanf(
          text,
          "%h %h %h %h %h %h %h %h %h %h %h %h",
          kind,
          fold,
          poison,
          line,
          enc0,
          enc1,
          err0,
          err1,
          rd_fold,
          result,
          data,
          synd
      );
      if (got != 12 || num_vec >= MAX_VEC) begin
        $display("ERROR: unparsed vector line %0d", num_vec);
        $error("bad vector file");
        $finish;
      end
      v_kind[num_vec]    = kind;
      v_fold[num_vec]    = fold[`SL_FOLD_W-1:0];
      v_poison[num_vec]  = poison[0];
      v_line[num_vec]    = line;
      v_enc[num_vec][0]  = enc0;
      v_enc[num_vec][1]  = enc1;
      v_err[num_vec][0]  = err0;
      v_err[num_vec][1]  = err1;
      v_rd_fold[num_vec] = rd_fold[`SL_FOLD_W-1:0];
      v_result[num_vec]  = result[`SL_ECC_RES_W-1:0];
      v_data[num_vec]    = data;
      v_synd[num_vec]    = synd;
      num_vec            = num_vec + 1;
    end
    $fclose(fd);
  endtask

  // Encoder output check
  always @(negedge clk) begin
    if (rst_n && m_wdata_valid)
      check(m_wdata === v_enc[enc_index_q][enc_half_q], $sformatf(
            "vector %0d half %0d: encoder image differs", enc_index_q, enc_half_q));
    if (rst_n && s_rd_valid && s_rd_half) line_in_cycle[enc_index_q] = cycle;
  end

  // Decoder output check against the vector and the ECC targets
  always @(negedge clk) begin
    if (!rst_n_q) begin
      check(!m_dec_valid && !m_wdata_valid, "valid output during reset");
    end else if (rst_n && m_dec_valid) begin
      integer idx;
      idx = expect_index;
      expect_index = expect_index + 1;
      check(idx < num_vec, "decoded line with no vector");
      check(m_dec_tag == idx[`SL_TAG_W-1:0], $sformatf("vector %0d: tag %0h", idx, m_dec_tag));
      check(m_dec_fold == v_rd_fold[idx], $sformatf("vector %0d: fold differs", idx));
      check(cycle - line_in_cycle[idx] == DEC_LATENCY, $sformatf(
            "vector %0d: latency %0d", idx, cycle - line_in_cycle[idx]));
      check(m_dec_result == v_result[idx], $sformatf(
            "vector %0d kind %0d: result %0d, expected %0d",
            idx,
            v_kind[idx],
            m_dec_result,
            v_result[idx]
            ));
      check(m_dec_data == v_data[idx], $sformatf(
            "vector %0d kind %0d: data differs", idx, v_kind[idx]));
      check(m_dec_synd == v_synd[idx], $sformatf(
            "vector %0d kind %0d: syndrome %08h, expected %08h",
            idx,
            v_kind[idx],
            m_dec_synd,
            v_synd[idx]
            ));

      case (v_kind[idx])
        KIND_CLEAN:
        check(m_dec_result == `SL_ECC_OK && m_dec_data == v_line[idx], $sformatf(
              "vector %0d: clean line not returned", idx));
        KIND_SINGLE: begin
          single_total = single_total + 1;
          if (m_dec_result == `SL_ECC_CE && m_dec_data == v_line[idx])
            single_fixed = single_fixed + 1;
        end
        KIND_ADDR: begin
          addr_total = addr_total + 1;
          if (m_dec_result == `SL_ECC_MISADDR) addr_flagged = addr_flagged + 1;
        end
        KIND_POISON: begin
          poison_total = poison_total + 1;
          if (m_dec_result == `SL_ECC_POISON || m_dec_result == `SL_ECC_UE)
            poison_flagged = poison_flagged + 1;
          if (m_dec_result == `SL_ECC_POISON) poison_named = poison_named + 1;
        end
        KIND_DOUBLE: begin
          double_total = double_total + 1;
          // Both check devices inverted in every codeword is the poison pattern
          // itself, which is still returned as an error
          if (m_dec_result == `SL_ECC_UE || m_dec_result == `SL_ECC_MISADDR ||
              m_dec_result == `SL_ECC_POISON)
            double_detected = double_detected + 1;
          else if (m_dec_result == `SL_ECC_CE) begin
            double_miscorrected = double_miscorrected + 1;
            $display("MISCORRECTION vector %0d: syndrome %08h", idx, m_dec_synd);
          end else begin
            double_wrong_ok = double_wrong_ok + 1;
            $display("WRONG OKAY vector %0d", idx);
          end
        end
        default: ;
      endcase
    end
  end

  // Stimulus
  task automatic drive_half(input integer idx, input bit half);
    s_wdata_valid  = 1'b1;
    s_wdata_half   = half;
    s_wdata        = half ? v_line[idx][`SL_LINE_W-1:`SL_HALF_W] : v_line[idx][`SL_HALF_W-1:0];
    s_wdata_fold   = v_fold[idx];
    s_wdata_poison = v_poison[idx];
    drive_index    = idx;
  endtask

  task automatic idle_cycle();
    s_wdata_valid = 1'b0;
    s_wdata       = {`SL_HALF_W{1'bx}};
    @(negedge clk);
  endtask

  integer gaps;
  integer reset_at;
  integer order[MAX_VEC];
  integer fed;
  integer skipped;
  string path;

  initial begin
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/ecc_vectors.txt";
    gaps = $test$plusargs("gaps");
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    load_vectors(path);
    $display("loaded %0d vectors", num_vec);
    if (num_vec == 0) fail("no vectors");

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    fed = 0;
    skipped = 0;
    while (fed < num_vec) begin
      if (fed == reset_at) begin
        // Half a line, then reset with lines in flight
        drive_half(fed, 1'b0);
        @(negedge clk);
        s_wdata_valid = 1'b0;
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        expect_index = fed + 1;
        skipped = skipped + 1;
        for (int k = fed - 4; k <= fed; k++) begin
          if (k >= 0) line_in_cycle[k] = -100;
        end
        fed = fed + 1;
        repeat (DEC_LATENCY + 1) begin
          check(!m_dec_valid && !m_wdata_valid, "valid output after reset");
          @(negedge clk);
        end
        // Lines still in the pipeline at reset are lost; the next one is expected next
        expect_index = fed;
        continue;
      end
      drive_half(fed, 1'b0);
      @(negedge clk);
      if (gaps && ($urandom % 4 == 0)) repeat ($urandom % 3 + 1) idle_cycle();
      drive_half(fed, 1'b1);
      @(negedge clk);
      if (gaps && ($urandom % 3 == 0)) repeat ($urandom % 3 + 1) idle_cycle();
      fed = fed + 1;
    end
    s_wdata_valid = 1'b0;
    repeat (DEC_LATENCY + 4) @(negedge clk);

    check(expect_index == num_vec, $sformatf(
          "%0d lines decoded, %0d expected", expect_index, num_vec));
    $display("single-device faults corrected: %0d of %0d", single_fixed, single_total);
    $display("address mismatches flagged: %0d of %0d", addr_flagged, addr_total);
    $display("poisoned lines flagged: %0d of %0d, reported as poisoned %0d", poison_flagged,
             poison_total, poison_named);
    $display(
        "double-device faults detected: %0d of %0d (%0.2f%%), miscorrected %0d, wrong OKAY %0d",
        double_detected, double_total, double_total ? 100.0 * double_detected / double_total : 0.0,
        double_miscorrected, double_wrong_ok);
    check(single_total > 0 && single_fixed == single_total, "single-device target missed");
    check(addr_total > 0 && addr_flagged == addr_total, "address-mismatch target missed");
    check(poison_flagged == poison_total, "poisoned line not flagged");
    check(poison_named > 0, "no line reported as poisoned");
    check(double_total > 0 && double_detected * 10 >= double_total * 9,
          "double-device detection below 90%");
    check(double_wrong_ok == 0, "double-device fault returned OKAY");
    finish_test();
  end

  initial watchdog(WATCHDOG_CYCLES);

endmodule
