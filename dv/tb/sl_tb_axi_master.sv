// AXI4 master with independent channels, random delays and back-pressure

`timescale 1ns / 1ps

`include "sl_defs.vh"

module sl_tb_axi_master #(
    parameter int PORT = 0,
    parameter int ID_W = `SL_AXI_ID_W
) (
    input  logic                       clk,
    input  logic                       rst_n,
    output logic [           ID_W-1:0] awid,
    output logic [ `SL_AXI_ADDR_W-1:0] awaddr,
    output logic [  `SL_AXI_LEN_W-1:0] awlen,
    output logic [ `SL_AXI_SIZE_W-1:0] awsize,
    output logic [`SL_AXI_BURST_W-1:0] awburst,
    output logic                       awlock,
    output logic [                3:0] awcache,
    output logic [                2:0] awprot,
    output logic [                3:0] awqos,
    output logic                       awvalid,
    input  logic                       awready,
    output logic [ `SL_AXI_DATA_W-1:0] wdata,
    output logic [ `SL_AXI_STRB_W-1:0] wstrb,
    output logic                       wlast,
    output logic                       wvalid,
    input  logic                       wready,
    input  logic [           ID_W-1:0] bid,
    input  logic [ `SL_AXI_RESP_W-1:0] bresp,
    input  logic                       bvalid,
    output logic                       bready,
    output logic [           ID_W-1:0] arid,
    output logic [ `SL_AXI_ADDR_W-1:0] araddr,
    output logic [  `SL_AXI_LEN_W-1:0] arlen,
    output logic [ `SL_AXI_SIZE_W-1:0] arsize,
    output logic [`SL_AXI_BURST_W-1:0] arburst,
    output logic                       arlock,
    output logic [                3:0] arcache,
    output logic [                2:0] arprot,
    output logic [                3:0] arqos,
    output logic                       arvalid,
    input  logic                       arready,
    input  logic [           ID_W-1:0] rid,
    input  logic [ `SL_AXI_DATA_W-1:0] rdata,
    input  logic [ `SL_AXI_RESP_W-1:0] rresp,
    input  logic                       rlast,
    input  logic                       rvalid,
    output logic                       rready
);

  import sl_tb_pkg::*;

  // Behaviour knobs, set by the tests
  int aw_delay_max = 0;
  int w_delay_max = 0;
  int w_gap_pct = 0;
  int ar_delay_max = 0;
  int b_ready_pct = 100;
  int r_ready_pct = 100;
  bit r_stall = 0;

  longint cycle = 0;

  sl_tb_burst aw_queue[$];
  sl_tb_burst w_queue[$];
  sl_tb_burst ar_queue[$];
  sl_tb_burst b_expect[$];
  sl_tb_burst r_expect[$];

  int aw_wait = 0;
  int w_wait = 0;
  int ar_wait = 0;
  int w_beat = 0;
  int r_beat = 0;
  bit r_first_seen = 0;
  int writes_issued = 0;
  bit in_reset = 0;
  int reads_issued = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Submission, never blocks
  function automatic void write(sl_tb_burst b);
    b.port  = PORT;
    b.write = 1;
    aw_queue.push_back(b);
    w_queue.push_back(b);
    writes_issued++;
  endfunction

  function automatic void read(sl_tb_burst b);
    b.port  = PORT;
    b.write = 0;
    ar_queue.push_back(b);
    reads_issued++;
  endfunction

  function automatic bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
        b_expect.size() == 0 && r_expect.size() == 0;
  endfunction

  function automatic int outstanding_reads();
    return ar_queue.size() + r_expect.size();
  endfunction

  function automatic int outstanding_writes();
    return aw_queue.size() + b_expect.size();
  endfunction

  function automatic string queue_state();
    return $sformatf(
        "aw %0d w %0d ar %0d b %0d r %0d",
        aw_queue.size(),
        w_queue.size(),
        ar_queue.size(),
        b_expect.size(),
        r_expect.size()
    );
  endfunction

  // Bursts submitted and not yet accepted on the address channel
  function automatic int waiting_reads();
    return ar_queue.size();
  endfunction

  function automatic int waiting_writes();
    return aw_queue.size();
  endfunction

  // Everything in flight is lost at a controller reset
  function automatic void flush();
    foreach (b_expect[i]) begin
      b_expect[i].dropped = 1;
      model.write_lost(b_expect[i], cycle);
    end
    foreach (r_expect[i]) begin
      r_expect[i].dropped = 1;
      model.read_lost(r_expect[i]);
    end
    foreach (aw_queue[i]) aw_queue[i].dropped = 1;
    foreach (ar_queue[i]) ar_queue[i].dropped = 1;
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    b_expect.delete();
    r_expect.delete();
    w_beat = 0;
    r_beat = 0;
    r_first_seen = 0;
    aw_wait = 0;
    w_wait = 0;
    ar_wait = 0;
  endfunction

  // Address channel beat of a burst, with random lock, cache, prot and qos
  typedef struct packed {
    logic [ID_W-1:0]            id;
    logic [`SL_AXI_ADDR_W-1:0]  addr;
    logic [`SL_AXI_LEN_W-1:0]   len;
    logic [`SL_AXI_SIZE_W-1:0]  size;
    logic [`SL_AXI_BURST_W-1:0] burst;
    logic                       lock;
    logic [3:0]                 cache;
    logic [2:0]                 prot;
    logic [3:0]                 qos;
  } address_beat_t;

  function automatic address_beat_t address_beat(sl_tb_burst b);
    address_beat_t beat;
    beat.id    = b.id;
    beat.addr  = b.addr;
    beat.len   = b.len;
    beat.size  = b.size;
    beat.burst = b.burst;
    beat.lock  = $urandom_range(1, 0);
    beat.cache = $urandom;
    beat.prot  = $urandom;
    beat.qos   = $urandom;
    b.t_issue  = cycle + 1;
    return beat;
  endfunction

  // Head of an address channel's queue once its delay has run out, else null
  function automatic sl_tb_burst address_due(ref sl_tb_burst queue[$], ref int wait_cycles);
    if (wait_cycles > 0) wait_cycles--;
    else if (queue.size() > 0) return queue[0];
    return null;
  endfunction

  initial begin
    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    bready = 0;
    rready = 0;
    {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos} = '0;
    {wdata, wstrb, wlast} = '0;
    {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos} = '0;
  end

  // Write address
  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 0;
      if (!in_reset) flush();
      in_reset = 1;
    end else begin
      automatic bit presenting = awvalid;
      in_reset = 0;
      if (awvalid && awready) begin
        automatic sl_tb_burst b = aw_queue.pop_front();
        model.write_accepted(b, cycle);
        b_expect.push_back(b);
        presenting = 0;
        aw_wait = $urandom_range(aw_delay_max, 0);
      end
      if (!presenting) begin
        automatic sl_tb_burst b = address_due(aw_queue, aw_wait);
        awvalid <= 0;
        if (b != null) begin
          {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos} <= address_beat(b);
          awvalid <= 1;
        end
      end
    end
  end

  // Write data, runs ahead of its address when the delays allow
  always @(posedge clk) begin
    if (!rst_n) wvalid <= 0;
    else begin
      automatic bit presenting = wvalid;
      if (wvalid && wready) begin
        presenting = 0;
        w_beat++;
        if (w_beat > w_queue[0].len) begin
          void'(w_queue.pop_front());
          w_beat = 0;
          w_wait = $urandom_range(w_delay_max, 0);
        end
      end
      if (!presenting) begin
        wvalid <= 0;
        if (w_wait > 0) w_wait--;
        else if (w_queue.size() > 0 && $urandom_range(99, 0) >= w_gap_pct) begin
          automatic sl_tb_burst b = w_queue[0];
          wdata  <= b.data[w_beat];
          wstrb  <= b.strb[w_beat];
          wlast  <= (w_beat == b.len);
          wvalid <= 1;
        end
      end
    end
  end

  // Write response, in AW order
  always @(posedge clk) begin
    if (!rst_n) bready <= 0;
    else begin
      if (bvalid && bready) begin
        model.check(b_expect.size() > 0, $sformatf("port %0d: B with no write outstanding", PORT));
        if (b_expect.size() > 0) begin
          automatic sl_tb_burst b = b_expect.pop_front();
          model.check(bid == b.id, $sformatf(
                      "port %0d: bid %0d, expected %0d (%s)", PORT, bid, b.id, b.describe()));
          model.write_done(b, bresp, cycle);
        end
      end
      bready <= ($urandom_range(99, 0) < b_ready_pct);
    end
  end

  // Read address
  always @(posedge clk) begin
    if (!rst_n) arvalid <= 0;
    else begin
      automatic bit presenting = arvalid;
      if (arvalid && arready) begin
        automatic sl_tb_burst b = ar_queue.pop_front();
        model.read_accepted(b, cycle);
        r_expect.push_back(b);
        presenting = 0;
        ar_wait = $urandom_range(ar_delay_max, 0);
      end
      if (!presenting) begin
        automatic sl_tb_burst b = address_due(ar_queue, ar_wait);
        arvalid <= 0;
        if (b != null) begin
          {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos} <= address_beat(b);
          arvalid <= 1;
        end
      end
    end
  end

  // Read data, in AR acceptance order for the whole port
  always @(posedge clk) begin
    if (!rst_n) rready <= 0;
    else begin
      if (rvalid && r_expect.size() > 0 && !r_first_seen) begin
        model.first_valid(r_expect[0], cycle);
        r_first_seen = 1;
      end
      if (rvalid && rready) begin
        model.check(r_expect.size() > 0, $sformatf("port %0d: R with no read outstanding", PORT));
        if (r_expect.size() > 0) begin
          automatic sl_tb_burst b = r_expect[0];
          model.check(
              rid == b.id, $sformatf(
              "port %0d: rid %0d, expected %0d (%s) beat %0d", PORT, rid, b.id, b.describe(), r_beat
              ));
          model.check(rlast == (r_beat == b.len), $sformatf(
                      "port %0d: rlast %0d on beat %0d of %s", PORT, rlast, r_beat, b.describe()));
          model.read_beat(b, r_beat, rdata, rresp, cycle);
          r_beat++;
          if (r_beat > b.len) begin
            void'(r_expect.pop_front());
            r_beat = 0;
            r_first_seen = 0;
          end
        end
      end
      rready <= !r_stall && ($urandom_range(99, 0) < r_ready_pct);
    end
  end

endmodule
