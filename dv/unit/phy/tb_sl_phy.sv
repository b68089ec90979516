// Unit testbench for sl_phy: slot encodings, write data, read gathering, init passthrough
`timescale 1ns / 1ps
`include "sl_defs.vh"

module tb_sl_phy;

  localparam int DW = `SL_DFI_DATA_W;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  `include "sl_unit_report.svh"

  logic ctrl_enable;
  logic row_valid, row_ab, col_valid, init_valid, init_ab, wdata_valid;
  logic [`SL_DFI_CMD_W-1:0] row_cmd, col_cmd, init_cmd;
  logic [`SL_RANK_W-1:0] row_rank, col_rank;
  logic [`SL_BG_W-1:0] row_bg, col_bg;
  logic [`SL_BA_W-1:0] row_ba, col_ba;
  logic [`SL_ROW_W-1:0] row_row;
  logic [`SL_COL_W-1:0] col_col;
  logic [`SL_TAG_W-1:0] col_tag;
  logic [`SL_FOLD_W-1:0] col_fold;
  logic [`SL_DFI_CS_W-1:0] init_cs;
  logic [`SL_DFI_PAYLOAD_W-1:0] init_payload;
  logic [`SL_DFI_PAYLOAD_W-1:0] row_payload;
  logic [DW-1:0] wdata;
  logic rd_valid, rd_half, ev_unexp;
  logic [DW-1:0] rd_data;
  logic [`SL_TAG_W-1:0] rd_tag;
  logic [`SL_FOLD_W-1:0] rd_fold;
  logic c0_valid, c0_ab, c1_valid, c1_ab;
  logic [`SL_DFI_CMD_W-1:0] c0_cmd, c1_cmd;
  logic [`SL_DFI_CS_W-1:0] c0_cs, c1_cs;
  logic [`SL_BG_W-1:0] c0_bg, c1_bg;
  logic [`SL_BA_W-1:0] c0_ba, c1_ba;
  logic [`SL_DFI_ADDR_W-1:0] c0_addr, c1_addr;
  logic [`SL_DFI_PAYLOAD_W-1:0] c0_payload, c1_payload;
  logic [DW-1:0] dfi_wrdata, dfi_rddata;
  logic dfi_wrdata_en, dfi_rddata_valid;

  sl_phy dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_enable       (ctrl_enable),
      .s_row_valid       (row_valid),
      .s_row_cmd         (row_cmd),
      .s_row_rank        (row_rank),
      .s_row_bg          (row_bg),
      .s_row_ba          (row_ba),
      .s_row_row         (row_row),
      .s_row_ab          (row_ab),
      .s_row_payload     (row_payload),
      .s_col_valid       (col_valid),
      .s_col_cmd         (col_cmd),
      .s_col_rank        (col_rank),
      .s_col_bg          (col_bg),
      .s_col_ba          (col_ba),
      .s_col_col         (col_col),
      .s_col_tag         (col_tag),
      .s_col_fold        (col_fold),
      .s_init_valid      (init_valid),
      .s_init_cmd        (init_cmd),
      .s_init_cs         (init_cs),
      .s_init_ab         (init_ab),
      .s_init_payload    (init_payload),
      .s_wdata_valid     (wdata_valid),
      .s_wdata           (wdata),
      .m_rd_valid        (rd_valid),
      .m_rd_half         (rd_half),
      .m_rd_data         (rd_data),
      .m_rd_tag          (rd_tag),
      .m_rd_fold         (rd_fold),
      .ev_rd_unexp       (ev_unexp),
      .m_dfi_cmd0_valid  (c0_valid),
      .m_dfi_cmd0_cmd    (c0_cmd),
      .m_dfi_cmd0_cs     (c0_cs),
      .m_dfi_cmd0_bg     (c0_bg),
      .m_dfi_cmd0_ba     (c0_ba),
      .m_dfi_cmd0_addr   (c0_addr),
      .m_dfi_cmd0_ab     (c0_ab),
      .m_dfi_cmd0_payload(c0_payload),
      .m_dfi_cmd1_valid  (c1_valid),
      .m_dfi_cmd1_cmd    (c1_cmd),
      .m_dfi_cmd1_cs     (c1_cs),
      .m_dfi_cmd1_bg     (c1_bg),
      .m_dfi_cmd1_ba     (c1_ba),
      .m_dfi_cmd1_addr   (c1_addr),
      .m_dfi_cmd1_ab     (c1_ab),
      .m_dfi_cmd1_payload(c1_payload),
      .m_dfi_wrdata      (dfi_wrdata),
      .m_dfi_wrdata_en   (dfi_wrdata_en),
      .m_dfi_rddata      (dfi_rddata),
      .m_dfi_rddata_valid(dfi_rddata_valid)
  );

  // Expected slot contents {valid, cmd, cs, bg, ba, addr, ab, payload}
  typedef struct packed {
    logic valid;
    logic [`SL_DFI_CMD_W-1:0] cmd;
    logic [`SL_DFI_CS_W-1:0] cs;
    logic [`SL_BG_W-1:0] bg;
    logic [`SL_BA_W-1:0] ba;
    logic [`SL_DFI_ADDR_W-1:0] addr;
    logic ab;
    logic [`SL_DFI_PAYLOAD_W-1:0] payload;
  } slot_t;

  typedef struct packed {
    logic valid;
    logic half;
    logic [DW-1:0] data;
    logic [`SL_TAG_W-1:0] tag;
    logic [`SL_FOLD_W-1:0] fold;
  } rd_t;

  int now;
  int wl;
  slot_t exp_slot0[int];
  slot_t exp_slot1[int];
  logic [DW-1:0] wr_at[int];
  logic [DW-1:0] exp_wr[int];
  logic [DW-1:0] dev_rd[int];
  rd_t exp_rd[int];
  bit exp_unexp[int];
  int last_burst;
  int last_col;
  int count_rd, count_wr, count_row, count_init, count_unexp, count_halves;

  function automatic logic [DW-1:0] random_data();
    logic [DW-1:0] value;
    for (int k = 0; k < DW; k += 32) value[k+:32] = $urandom;
    return value;
  endfunction

  // Output comparison for the current cycle
  task automatic check_outputs();
    slot_t got0, got1, want0, want1;
    rd_t got_rd, want_rd;
    logic [DW-1:0] want_wr;
    bit want_en, want_unexp;
    got0  = '{c0_valid, c0_cmd, c0_cs, c0_bg, c0_ba, c0_addr, c0_ab, c0_payload};
    got1  = '{c1_valid, c1_cmd, c1_cs, c1_bg, c1_ba, c1_addr, c1_ab, c1_payload};
    want0 = exp_slot0.exists(now) ? exp_slot0[now] : '0;
    want1 = exp_slot1.exists(now) ? exp_slot1[now] : '0;
    checks += 2;
    if (got0 !== want0) fail($sformatf("slot 0 %h, expected %h", got0, want0));
    if (got1 !== want1) fail($sformatf("slot 1 %h, expected %h", got1, want1));
    want_en = exp_wr.exists(now);
    want_wr = want_en ? exp_wr[now] : '0;
    checks++;
    if (dfi_wrdata_en !== want_en || dfi_wrdata !== want_wr)
      fail($sformatf("wrdata_en %b, expected %b", dfi_wrdata_en, want_en));
    want_rd = exp_rd.exists(now) ? exp_rd[now] : '0;
    checks++;
    if (rd_valid !== want_rd.valid) begin
      fail($sformatf("m_rd_valid %b, expected %b", rd_valid, want_rd.valid));
    end else if (want_rd.valid) begin
      got_rd = '{rd_valid, rd_half, rd_data, rd_tag, rd_fold};
      count_halves++;
      if (got_rd !== want_rd)
        fail($sformatf(
             "read half %b tag %h fold %h, expected half %b tag %h fold %h",
             rd_half,
             rd_tag,
             rd_fold,
             want_rd.half,
             want_rd.tag,
             want_rd.fold
             ));
    end
    want_unexp = exp_unexp.exists(now);
    checks++;
    if (ev_unexp !== want_unexp)
      fail($sformatf("ev_rd_unexp %b, expected %b", ev_unexp, want_unexp));
  endtask

  // Idle inputs carry random values: only the valid bits mark them unused
  task automatic drive_idle();
    row_valid = 0;
    row_cmd = $urandom;
    row_rank = $urandom;
    row_bg = $urandom;
    row_ba = $urandom;
    row_row = $urandom;
    row_ab = $urandom;
    row_payload = $urandom;
    col_valid = 0;
    col_cmd = $urandom;
    col_rank = $urandom;
    col_bg = $urandom;
    col_ba = $urandom;
    col_col = $urandom;
    col_tag = $urandom;
    col_fold = $urandom;
    init_valid = 0;
    init_cmd = $urandom;
    init_cs = $urandom;
    init_ab = $urandom;
    init_payload = $urandom;
    wdata_valid = 0;
    wdata = random_data();
    dfi_rddata_valid = 0;
    dfi_rddata = random_data();
  endtask

  // Scheduler traffic for one cycle
  task automatic drive_traffic(int min_latency, int max_latency, bit reads_allowed, bit dense);
    int pick;
    slot_t s;
    if ($urandom_range(0, 99) < 50) begin
      pick = $urandom_range(0, 6);
      row_valid = 1;
      row_cmd = (pick == 0) ? `SL_CMD_ACT : (pick == 1) ? `SL_CMD_PRE : (pick == 2) ? `SL_CMD_REF :
          (pick == 3) ? `SL_CMD_RFM : (pick == 4) ? `SL_CMD_SRE : (pick == 5) ? `SL_CMD_SRX : `SL_CMD_MRW;
      if (pick == 0 && $urandom_range(0, 1)) row_cmd = `SL_CMD_ACT;
      row_rank = $urandom;
      row_bg = $urandom;
      row_ba = $urandom;
      row_row = $urandom;
      row_ab = $urandom;
      row_payload = $urandom;
      // Idle init requests must lose to the scheduler
      s = '0;
      s.valid = 1;
      s.cmd = row_cmd;
      s.cs = 2'b01 << row_rank;
      if (row_cmd == `SL_CMD_ACT) begin
        s.bg   = row_bg;
        s.ba   = row_ba;
        s.addr = row_row;
      end else if (row_cmd == `SL_CMD_PRE) begin
        s.ab = row_ab;
        if (!row_ab) begin
          s.bg = row_bg;
          s.ba = row_ba;
        end
      end else if (row_cmd == `SL_CMD_REF || row_cmd == `SL_CMD_RFM) begin
        s.ab = row_ab;
        if (!row_ab) s.ba = row_ba;
      end else if (row_cmd == `SL_CMD_MRW) begin
        s.payload = row_payload;
      end
      exp_slot0[now+1] = s;
      count_row++;
    end
    if (now - last_col >= 2 && (dense || $urandom_range(0, 99) < 60)) begin
      bit is_rd;
      is_rd = reads_allowed && (dense || $urandom_range(0, 1));
      last_col = now;
      col_valid = 1;
      col_cmd = is_rd ? `SL_CMD_RD : `SL_CMD_WR;
      col_rank = $urandom;
      col_bg = $urandom;
      col_ba = $urandom;
      col_col = $urandom;
      col_tag = $urandom;
      col_fold = $urandom;
      s = '0;
      s.valid = 1;
      s.cmd = col_cmd;
      s.cs = 2'b01 << col_rank;
      s.bg = col_bg;
      s.ba = col_ba;
      s.addr = col_col;
      exp_slot1[now+1] = s;
      if (is_rd) begin
        // Device returns the burst in order at a random latency
        int  start;
        rd_t half;
        start = now + 1 + $urandom_range(min_latency, max_latency);
        if (start < last_burst + 2) start = last_burst + 2;
        last_burst = start;
        for (int h = 0; h < 2; h++) begin
          dev_rd[start+h] = random_data();
          half = '{1'b1, h[0], dev_rd[start+h], col_tag, col_fold};
          exp_rd[start+h+2] = half;
        end
        count_rd++;
      end else begin
        // Encoder output timed so that data leaves WL after the DFI WR
        for (int h = 0; h < 2; h++) begin
          wr_at[now+wl+h] = random_data();
          exp_wr[now+wl+h+1] = wr_at[now+wl+h];
        end
        count_wr++;
      end
    end
  endtask

  // Inputs that were scheduled for this cycle
  task automatic drive_scheduled();
    if (wr_at.exists(now)) begin
      wdata_valid = 1;
      wdata = wr_at[now];
    end
    if (dev_rd.exists(now)) begin
      dfi_rddata_valid = 1;
      dfi_rddata = dev_rd[now];
    end
  endtask

  task automatic clear_expect();
    exp_slot0.delete();
    exp_slot1.delete();
    wr_at.delete();
    exp_wr.delete();
    dev_rd.delete();
    exp_rd.delete();
    exp_unexp.delete();
    last_burst = -100;
    last_col   = -100;
  endtask

  task automatic step();
    @(posedge clk);
    #0.1;
    now++;
    drive_idle();
    if (rst_n) check_outputs();
    drive_scheduled();
  endtask

  task automatic do_reset();
    drive_idle();
    rst_n = 0;
    repeat (2) step();
    clear_expect();
    drive_idle();
    rst_n = 1;
  endtask

  initial watchdog(WATCHDOG);

  initial begin
    int rounds;
    int max_latency;
    rounds = 6;
    void'($value$plusargs("rounds=%d", rounds));
    now = 0;
    drive_idle();
    ctrl_enable = 0;
    clear_expect();
    do_reset();
    for (int round = 0; round < rounds; round++) begin
      wl = $urandom_range(3, 24);
      max_latency = (round % 3 == 0) ? 2 : (round % 3 == 1) ? 12 : 60;

      // Scheduler traffic, ending in a reset with reads and writes in flight
      ctrl_enable = 1;
      for (int n = 0; n < 1500; n++) begin
        step();
        drive_traffic(1, max_latency, 1'b1, 1'b0);
      end

      // Back-to-back RDs at the longest read latency fill the in-flight FIFO
      for (int n = 0; n < 300; n++) begin
        step();
        drive_traffic(60, 60, 1'b1, 1'b1);
      end
      repeat (70) step();
      if (round % 2 == 1) begin
        do_reset();
      end else begin
        repeat (max_latency + wl + 8) step();
      end

      // Read data with no RD outstanding
      for (int n = 0; n < 200; n++) begin
        step();
        if ($urandom_range(0, 99) < 20) begin
          dfi_rddata_valid = 1;
          dfi_rddata = random_data();
          exp_unexp[now+2] = 1'b1;
          count_unexp++;
        end
      end
      repeat (4) step();

      // Init passthrough with the controller disabled
      ctrl_enable = 0;
      for (int n = 0; n < 300; n++) begin
        step();
        if ($urandom_range(0, 99) < 40) begin
          int pick;
          slot_t s;
          pick = $urandom_range(0, 6);
          s = '0;
          init_valid = 1;
          init_cmd = (pick == 0) ? `SL_CMD_MRW : (pick == 1) ? `SL_CMD_MPC : (pick == 2) ?
              `SL_CMD_PRE : (pick == 3) ? `SL_CMD_REF : (pick == 4) ? `SL_CMD_SRE :
              (pick == 5) ? `SL_CMD_SRX : `SL_CMD_RFM;
          init_cs = $urandom;
          init_ab = $urandom;
          init_payload = $urandom;
          s.valid = 1;
          s.cmd = init_cmd;
          s.cs = init_cs;
          if (pick >= 2 && pick != 4 && pick != 5) s.ab = init_ab;
          if (pick <= 1) s.payload = init_payload;
          exp_slot0[now+1] = s;
          count_init++;
        end
      end
      repeat (2) step();
    end
    $display("RD %0d WR %0d row %0d init %0d unexpected %0d read halves %0d", count_rd, count_wr,
             count_row, count_init, count_unexp, count_halves);
    if (count_rd == 0 || count_wr == 0 || count_init == 0 || count_unexp == 0 || count_halves == 0)
      fail("a stimulus class never ran");
    finish_test();
  end

endmodule
