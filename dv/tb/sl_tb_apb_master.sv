// APB4 master

`timescale 1ns / 1ps

`include "sl_defs.vh"

module sl_tb_apb_master (
    input  logic                      clk,
    input  logic                      rst_n,
    output logic                      psel,
    output logic                      penable,
    output logic                      pwrite,
    output logic [`SL_APB_ADDR_W-1:0] paddr,
    output logic [`SL_APB_DATA_W-1:0] pwdata,
    output logic [               3:0] pstrb,
    output logic [               2:0] pprot,
    input  logic [`SL_APB_DATA_W-1:0] prdata,
    input  logic                      pready,
    input  logic                      pslverr
);

  // Wait states and access cycle of the last transfer
  int last_waits = 0;
  longint last_access_cycle = 0;
  int transfers = 0;
  int timeout = 1000;
  bit timed_out = 0;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
  end

  // Setup phase in the cycle after the call's edge, then access until pready
  task automatic transfer(input bit write, input bit [15:0] addr, input bit [31:0] data,
                          input bit [3:0] strb, output bit [31:0] rdata, output bit slverr);
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? data : $urandom;
    pstrb <= write ? strb : 4'h0;
    pprot <= $urandom;
    @(posedge clk);
    penable <= 1;
    last_waits = 0;
    forever begin
      @(posedge clk);
      last_access_cycle = cycle;
      if (pready) break;
      last_waits++;
      if (last_waits > timeout) begin
        timed_out = 1;
        break;
      end
    end
    rdata  = prdata;
    slverr = pslverr;
    psel <= 0;
    penable <= 0;
    pwrite <= 0;
    paddr <= 0;
    pwdata <= 0;
    pstrb <= 0;
    transfers++;
  endtask

  task automatic write(input bit [15:0] addr, input bit [31:0] data, output bit slverr,
                       input bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    transfer(1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(input bit [15:0] addr, output bit [31:0] data, output bit slverr);
    transfer(0, addr, 0, 0, data, slverr);
  endtask

endmodule
