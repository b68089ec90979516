// Refresh, refresh-management, victim-refresh and activate counts seen on one DFI-style port

`timescale 1ns / 1ps

`include "sl_defs.vh"

module sl_tb_maint_monitor (
    input logic                      clk,
    input logic                      cmd0_valid,
    input logic [ `SL_DFI_CMD_W-1:0] cmd0_cmd,
    input logic [  `SL_DFI_CS_W-1:0] cmd0_cs,
    input logic [      `SL_BG_W-1:0] cmd0_bg,
    input logic [      `SL_BA_W-1:0] cmd0_ba,
    input logic [`SL_DFI_ADDR_W-1:0] cmd0_addr,
    input logic                      cmd0_ab,
    input logic                      cmd1_valid,
    input logic [ `SL_DFI_CMD_W-1:0] cmd1_cmd,
    input logic [  `SL_DFI_CS_W-1:0] cmd1_cs,
    input logic [      `SL_BG_W-1:0] cmd1_bg,
    input logic [      `SL_BA_W-1:0] cmd1_ba
);

  localparam int NUM_BANKS = 64;

  // Totals for the subchannel
  int ref_ab_count = 0;
  int ref_sb_count = 0;
  int rfm_ab_count = 0;
  int rfm_sb_count = 0;
  int empty_act_count = 0;
  int victim_count = 0;

  // Per bank {rank, bg, ba}, as the BANK_ACT and BANK_MIT registers count them
  int act_count[NUM_BANKS];
  int mitigation_count[NUM_BANKS];

  // Open row of each bank and whether a column command used it
  bit bank_open[NUM_BANKS];
  int bank_row[NUM_BANKS];
  bit bank_used[NUM_BANKS];

  // Last empty activation of each bank, for the victim pair
  int last_empty_row[NUM_BANKS];
  bit last_empty_pending[NUM_BANKS];

  function automatic void clear();
    ref_ab_count = 0;
    ref_sb_count = 0;
    rfm_ab_count = 0;
    rfm_sb_count = 0;
    empty_act_count = 0;
    victim_count = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_count[b] = 0;
      mitigation_count[b] = 0;
      bank_open[b] = 0;
      bank_used[b] = 0;
      last_empty_pending[b] = 0;
    end
  endfunction

  initial clear();

  // A victim refresh is an ACT and PRE of row - 1 and later of row + 1, each with no column
  // command. Other activations of the bank may fall between the two. An edge row has one victim
  // only and is not counted here.
  function automatic void close_bank(int b);
    if (!bank_open[b]) return;
    bank_open[b] = 0;
    if (bank_used[b]) return;
    empty_act_count++;
    if (last_empty_pending[b] && bank_row[b] == last_empty_row[b] + 2) begin
      victim_count++;
      mitigation_count[b]++;
      last_empty_pending[b] = 0;
    end else begin
      last_empty_row[b] = bank_row[b];
      last_empty_pending[b] = 1;
    end
  endfunction

  always @(posedge clk) begin
    if (cmd1_valid === 1'b1 && cmd1_cmd inside {`SL_CMD_RD, `SL_CMD_WR})
      bank_used[(cmd1_cs[1]?32 : 0)+cmd1_bg*4+cmd1_ba] = 1;

    if (cmd0_valid === 1'b1)
      for (int rank = 0; rank < 2; rank++) begin
        automatic int b = rank * 32 + cmd0_bg * 4 + cmd0_ba;
        if (!cmd0_cs[rank]) continue;
        case (cmd0_cmd)
          `SL_CMD_ACT: begin
            act_count[b]++;
            bank_open[b] = 1;
            bank_row[b]  = cmd0_addr;
            bank_used[b] = 0;
          end
          `SL_CMD_PRE:
          if (cmd0_ab) for (int i = rank * 32; i < rank * 32 + 32; i++) close_bank(i);
          else close_bank(b);
          `SL_CMD_REF:
          if (cmd0_ab) ref_ab_count++;
          else ref_sb_count++;
          `SL_CMD_RFM: begin
            if (cmd0_ab) rfm_ab_count++;
            else rfm_sb_count++;
            for (int g = 0; g < 8; g++)
            for (int a = 0; a < 4; a++)
            if (cmd0_ab || a == cmd0_ba) mitigation_count[rank*32+g*4+a]++;
          end
          default: ;
        endcase
      end
  end

endmodule
