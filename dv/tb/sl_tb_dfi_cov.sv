// Functional coverage of the commands on one subchannel's DFI port

`include "sl_defs.vh"

module sl_tb_dfi_cov #(
    parameter int SC = 0
) (
    input logic                     clk,
    input logic                     cmd0_valid,
    input logic [`SL_DFI_CMD_W-1:0] cmd0_cmd,
    input logic [ `SL_DFI_CS_W-1:0] cmd0_cs,
    input logic                     cmd0_ab,
    input logic                     cmd1_valid,
    input logic [`SL_DFI_CMD_W-1:0] cmd1_cmd,
    input logic [ `SL_DFI_CS_W-1:0] cmd1_cs
);

  typedef enum int {
    ACT,
    RD,
    WR,
    PRE,
    PREAB,
    REFAB,
    REFSB,
    RFMAB,
    RFMSB,
    MRW,
    SRE,
    SRX,
    MPC
  } dfi_command_e;

  typedef enum int {
    RANK0,
    RANK1,
    BOTH_RANKS
  } dfi_rank_e;

  // The scheduler drives exactly one rank, and only init commands may select both
  covergroup cg_dfi with function sample (dfi_command_e command, dfi_rank_e rank, int subchannel);
    cp_command: coverpoint command {
      bins act = {ACT};
      bins rd = {RD};
      bins wr = {WR};
      bins pre = {PRE};
      bins preab = {PREAB};
      bins refab = {REFAB};
      bins refsb = {REFSB};
      bins rfmsb = {RFMSB};
      bins mrw = {MRW};
      bins sre = {SRE};
      bins srx = {SRX};
    }
    cp_rank: coverpoint rank {bins rank0 = {RANK0}; bins rank1 = {RANK1};}
    cp_sc: coverpoint subchannel {bins sc0 = {0}; bins sc1 = {1};}
    x_command_rank_sc: cross cp_command, cp_rank, cp_sc;
  endgroup

  cg_dfi dfi_cg = new;

  function automatic dfi_rank_e rank_of(logic [`SL_DFI_CS_W-1:0] cs);
    return cs == 2'b01 ? RANK0 : (cs == 2'b10 ? RANK1 : BOTH_RANKS);
  endfunction

  function automatic int command_of(logic [`SL_DFI_CMD_W-1:0] cmd, logic ab);
    case (cmd)
      `SL_CMD_ACT: return ACT;
      `SL_CMD_RD:  return RD;
      `SL_CMD_WR:  return WR;
      `SL_CMD_PRE: return ab ? PREAB : PRE;
      `SL_CMD_REF: return ab ? REFAB : REFSB;
      `SL_CMD_RFM: return ab ? RFMAB : RFMSB;
      `SL_CMD_MRW: return MRW;
      `SL_CMD_SRE: return SRE;
      `SL_CMD_SRX: return SRX;
      `SL_CMD_MPC: return MPC;
      default:     return -1;
    endcase
  endfunction

  always @(posedge clk) begin
    int command;
    if (cmd0_valid) begin
      command = command_of(cmd0_cmd, cmd0_ab);
      if (command >= 0) dfi_cg.sample(dfi_command_e'(command), rank_of(cmd0_cs), SC);
    end
    if (cmd1_valid) begin
      command = command_of(cmd1_cmd, 1'b0);
      if (command >= 0) dfi_cg.sample(dfi_command_e'(command), rank_of(cmd1_cs), SC);
    end
  end

endmodule
