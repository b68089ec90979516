// Unit testbench of the return crossbar: no line lost or duplicated, alternation
`timescale 1ns / 1ps

`include "sl_defs.vh"

module tb_sl_xbar;

  localparam WATCHDOG = 200000;
  localparam NSC = `SL_NUM_SC;
  localparam NP = `SL_NUM_PORTS;

  reg                           clk;
  reg                           rst_n;
  reg  [               NSC-1:0] s_rtn_valid;
  wire [               NSC-1:0] s_rtn_ready;
  reg  [    NSC*`SL_PORT_W-1:0] s_rtn_port;
  reg  [NSC*`SL_RTN_SLOT_W-1:0] s_rtn_slot;
  reg  [    NSC*`SL_LINE_W-1:0] s_rtn_data;
  reg  [NSC*`SL_AXI_RESP_W-1:0] s_rtn_resp;
  wire [                NP-1:0] m_rtn_valid;
  wire [ NP*`SL_RTN_SLOT_W-1:0] m_rtn_slot;
  wire [     NP*`SL_LINE_W-1:0] m_rtn_data;
  wire [ NP*`SL_AXI_RESP_W-1:0] m_rtn_resp;

  sl_rtn_xbar dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_rtn_valid(s_rtn_valid),
      .s_rtn_ready(s_rtn_ready),
      .s_rtn_port (s_rtn_port),
      .s_rtn_slot (s_rtn_slot),
      .s_rtn_data (s_rtn_data),
      .s_rtn_resp (s_rtn_resp),
      .m_rtn_valid(m_rtn_valid),
      .m_rtn_slot (m_rtn_slot),
      .m_rtn_data (m_rtn_data),
      .m_rtn_resp (m_rtn_resp)
  );

  typedef struct {
    bit [`SL_PORT_W-1:0]     port;
    bit [`SL_RTN_SLOT_W-1:0] slot;
    bit [`SL_LINE_W-1:0]     data;
    bit [`SL_AXI_RESP_W-1:0] resp;
  } line_t;

  // Lines taken at the last edge, due at the ports at this edge
  line_t       due        [  $];
  int unsigned seq        [NSC];
  int unsigned sent_total;
  int unsigned got_total;

  `include "sl_unit_report.svh"

  // Clash bookkeeping: the winner of the previous clash
  int          last_winner;
  int unsigned clashes;

  // Traffic shape
  int unsigned valid_pct;
  int          one_port;

  always #5 clk = !clk;

  function automatic line_t make_line(input int sc);
    line_t l;
    l.port = (one_port >= 0) ? one_port[`SL_PORT_W-1:0] : `SL_PORT_W'($urandom_range(NP - 1, 0));
    l.slot = `SL_RTN_SLOT_W'($urandom);
    for (int i = 0; i < `SL_LINE_W / 32; i++) l.data[i*32+:32] = $urandom;
    // Tag every line so that a loss or a duplicate shows
    l.data[31:0] = {sc[3:0], 28'(seq[sc])};
    l.resp = `SL_AXI_RESP_W'($urandom);
    seq[sc]++;
    return l;
  endfunction

  // Sources: each subchannel holds its line until taken, like the skid
  line_t cur[NSC];

  always @(posedge clk) begin
    line_t now_due[$];
    if (!rst_n) begin
      due.delete();
    end else begin
      // Outputs carry exactly the lines taken at the previous edge
      for (int p = 0; p < NP; p++) begin
        int found;
        found = -1;
        foreach (due[k]) if (due[k].port == p) found = k;
        if (m_rtn_valid[p]) begin
          checks++;
          got_total++;
          if (found < 0) begin
            fail($sformatf("port %0d got a line it was not due", p));
          end else begin
            if (m_rtn_slot[p*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W] !== due[found].slot ||
                m_rtn_data[p*`SL_LINE_W+:`SL_LINE_W] !== due[found].data ||
                m_rtn_resp[p*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] !== due[found].resp)
              fail($sformatf("port %0d line %h corrupted", p, due[found].data[31:0]));
            due.delete(found);
          end
        end
      end
      if (due.size() != 0) fail($sformatf("%0d lines lost", due.size()));
      due.delete();
      // Takes at this edge
      for (int sc = 0; sc < NSC; sc++) begin
        if (s_rtn_valid[sc] && s_rtn_ready[sc]) begin
          due.push_back(cur[sc]);
          sent_total++;
        end
      end
      // Two lines for one port: exactly one taken, winners alternate
      if (&s_rtn_valid && cur[0].port == cur[1].port) begin
        int winner;
        checks++;
        clashes++;
        if (s_rtn_ready[0] == s_rtn_ready[1]) fail("clash not resolved to one line");
        winner = s_rtn_ready[0] ? 0 : 1;
        if (winner == last_winner) fail("clash priority did not alternate");
        last_winner = winner;
      end else if (s_rtn_valid != 0) begin
        checks++;
        if ((s_rtn_valid & s_rtn_ready) != s_rtn_valid) fail("line held without a clash");
      end
    end
  end

  // Drive at the negative edge
  always @(negedge clk) begin
    if (!rst_n) begin
      s_rtn_valid <= '0;
    end else begin
      for (int sc = 0; sc < NSC; sc++) begin
        if (!s_rtn_valid[sc] || taken_q[sc]) begin
          if ($urandom_range(99, 0) < valid_pct) begin
            cur[sc] = make_line(sc);
            s_rtn_valid[sc] <= 1'b1;
            s_rtn_port[sc*`SL_PORT_W+:`SL_PORT_W] <= cur[sc].port;
            s_rtn_slot[sc*`SL_RTN_SLOT_W+:`SL_RTN_SLOT_W] <= cur[sc].slot;
            s_rtn_data[sc*`SL_LINE_W+:`SL_LINE_W] <= cur[sc].data;
            s_rtn_resp[sc*`SL_AXI_RESP_W+:`SL_AXI_RESP_W] <= cur[sc].resp;
          end else begin
            s_rtn_valid[sc] <= 1'b0;
          end
        end
      end
    end
  end

  reg [NSC-1:0] taken_q;
  always @(posedge clk) taken_q <= s_rtn_valid & s_rtn_ready;

  // Port throughput under a two-subchannel stream to one port
  int unsigned busy_cycles;
  int unsigned window;
  task automatic full_rate(input int port, input int unsigned n);
    int unsigned got_before;
    one_port  = port;
    valid_pct = 100;
    repeat (4) @(posedge clk);
    got_before = got_total;
    repeat (n) @(posedge clk);
    checks++;
    if (got_total - got_before != n)
      fail($sformatf("port %0d took %0d lines in %0d cycles", port, got_total - got_before, n));
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    sent_total = 0;
    got_total = 0;
    clashes = 0;
    last_winner = -1;
    seq[0] = 0;
    seq[1] = 0;
    valid_pct = 0;
    one_port = -1;
    s_rtn_valid = '0;
    s_rtn_port = '0;
    s_rtn_slot = '0;
    s_rtn_data = '0;
    s_rtn_resp = '0;
    repeat (3) begin
      @(negedge clk);
      checks++;
      if (s_rtn_ready !== '0 || m_rtn_valid !== '0) fail("ready or valid in reset");
    end
    rst_n = 1'b1;
    // Both subchannels to one port at full rate
    for (int p = 0; p < NP; p++) full_rate(p, 500);
    // Random ports and gaps
    one_port = -1;
    for (int phase = 0; phase < 10; phase++) begin
      valid_pct = $urandom_range(100, 20);
      repeat (1000) @(posedge clk);
    end
    // Reset in mid-traffic, then a line in the first cycle after it
    valid_pct = 100;
    @(negedge clk);
    rst_n = 1'b0;
    last_winner = -1;
    repeat (2) @(negedge clk);
    checks++;
    if (s_rtn_ready !== '0 || m_rtn_valid !== '0) fail("ready or valid in reset");
    rst_n = 1'b1;
    for (int p = 0; p < NP; p++) full_rate(p, 200);
    // Drain
    valid_pct = 0;
    repeat (5) @(posedge clk);
    $display("lines sent %0d received %0d clashes %0d", sent_total, got_total, clashes);
    checks++;
    if (clashes == 0) fail("no clash was exercised");
    finish_test();
  end

  initial watchdog(WATCHDOG);

endmodule
