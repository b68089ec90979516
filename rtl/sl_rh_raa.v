// Rolling activation counts and refresh-management requests
//
// Every bank keeps a 10-bit saturating count that ACTs raise and REF or RFM
// commands covering the bank lower by RAA_IMT. The counts are compared in the
// cycle they are updated, so the ACT hold and the per-group request flags are
// registered two cycles after the command issues. One RFMsb is presented at a
// time, forced groups first and then the lowest {rank, ba}.

`include "sl_defs.vh"

module sl_rh_raa (
    input wire clk,
    input wire rst_n,

    // Issued row command, registered on entry
    input wire                     cmd_valid,
    input wire [`SL_DFI_CMD_W-1:0] cmd,
    input wire [   `SL_BANK_W-1:0] cmd_bank,
    input wire                     cmd_ab,
    input wire                     cmd_en,

    // Count-lowering command on the issue bus in this cycle
    input wire lower_now,

    // Settings
    input wire                 cfg_en,
    input wire [`SL_RAA_W-1:0] cfg_imt,
    input wire [`SL_RAA_W-1:0] cfg_mmt,

    // Refresh-management request
    output reg                   m_rfm_valid,
    output reg  [`SL_RANK_W-1:0] m_rfm_rank,
    output reg  [  `SL_BA_W-1:0] m_rfm_ba,
    output reg                   m_rfm_force,
    input  wire                  m_rfm_done,

    // Refresh unit
    input  wire [`SL_NUM_SB-1:0] ref_soon,
    output wire [`SL_NUM_SB-1:0] rfm_pend,

    // Held banks
    output wire [`SL_NUM_BANKS-1:0] act_hold
);

  localparam NB = `SL_NUM_BANKS;
  localparam NG = `SL_NUM_SB;
  localparam CW = `SL_RAA_W;
  localparam GW = `SL_RANK_W + `SL_BA_W;
  localparam [CW-1:0] COUNT_MAX = {CW{1'b1}};

  reg     [NB*CW-1:0] count_reg;
  reg     [   NB-1:0] hold_reg;
  reg     [   NG-1:0] need_reg;
  reg     [   NG-1:0] force_reg;

  reg     [NB*CW-1:0] count_next;
  reg     [   NB-1:0] hold_next;
  reg     [   NG-1:0] need_next;
  reg     [   NG-1:0] force_next;

  reg                 en_reg;
  reg                 imt_on_reg;
  reg                 mmt_on_reg;
  reg     [   CW-1:0] imt_reg;
  reg     [   CW-1:0] mmt_reg;
  wire                is_act;
  wire                is_lower;
  reg     [   CW-1:0] count;
  reg     [   CW-1:0] updated;

  integer             b;

  // Settings are registered here, because each bit fans out to every bank's
  // compare. A threshold of 0 turns its check off.
  always @(posedge clk) begin
    if (!rst_n) begin
      en_reg     <= 1'b0;
      imt_on_reg <= 1'b0;
      mmt_on_reg <= 1'b0;
      imt_reg    <= {CW{1'b0}};
      mmt_reg    <= {CW{1'b0}};
    end else begin
      en_reg     <= cfg_en;
      imt_on_reg <= |cfg_imt;
      mmt_on_reg <= |cfg_mmt;
      imt_reg    <= cfg_imt;
      mmt_reg    <= cfg_mmt;
    end
  end

  assign is_act   = cmd_valid & cmd_en & (cmd == `SL_CMD_ACT);
  assign is_lower = cmd_valid & cmd_en & ((cmd == `SL_CMD_REF) | (cmd == `SL_CMD_RFM));

  // Count update and threshold compares
  always @* begin
    count_next = count_reg;
    hold_next  = {NB{1'b0}};
    need_next  = {NG{1'b0}};
    force_next = {NG{1'b0}};
    for (b = 0; b < NB; b = b + 1) begin
      count   = count_reg[b*CW+:CW];
      updated = count;
      if (is_act && (cmd_bank == b[`SL_BANK_W-1:0])) begin
        if (count != COUNT_MAX) updated = count + 1'b1;
      end else if (is_lower && (cmd_bank[`SL_BANK_RANK] == b[`SL_BANK_RANK]) &&
                   (cmd_ab || (cmd_bank[`SL_BANK_BA] == b[`SL_BANK_BA]))) begin
        updated = (count > imt_reg) ? count - imt_reg : {CW{1'b0}};
      end
      count_next[b*CW+:CW] = updated;
      hold_next[b] = en_reg & imt_on_reg & mmt_on_reg & (updated >= mmt_reg);
      if (en_reg && imt_on_reg && (updated >= imt_reg)) begin
        need_next[{b[`SL_BANK_RANK], b[`SL_BANK_BA]}] = 1'b1;
      end
      if (hold_next[b]) force_next[{b[`SL_BANK_RANK], b[`SL_BANK_BA]}] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {NB * CW{1'b0}};
      hold_reg  <= {NB{1'b0}};
      need_reg  <= {NG{1'b0}};
      force_reg <= {NG{1'b0}};
    end else begin
      count_reg <= count_next;
      hold_reg  <= hold_next;
      need_reg  <= need_next;
      force_reg <= force_next;
    end
  end

  // Request pick: forced groups first, then the lowest group
  wire    [NG-1:0] eligible = (need_reg | force_reg) & ~ref_soon;
  wire    [NG-1:0] eligible_forced = force_reg & ~ref_soon;
  wire    [NG-1:0] pick_set = (|eligible_forced) ? eligible_forced : eligible;
  reg     [GW-1:0] pick_group;
  integer          g;

  always @* begin
    pick_group = {GW{1'b0}};
    for (g = NG - 1; g >= 0; g = g - 1) begin
      if (pick_set[g]) pick_group = g[GW-1:0];
    end
  end

  // The counts lag the issue bus by two cycles. No request is shown in the two
  // cycles after a REF or RFM, so the scheduler never takes a request whose
  // count that command has already lowered.
  reg lower_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lower_reg   <= 1'b0;
      m_rfm_valid <= 1'b0;
      m_rfm_rank  <= {`SL_RANK_W{1'b0}};
      m_rfm_ba    <= {`SL_BA_W{1'b0}};
      m_rfm_force <= 1'b0;
    end else begin
      lower_reg   <= lower_now;
      m_rfm_valid <= (|eligible) & ~lower_now & ~lower_reg & ~m_rfm_done;
      m_rfm_rank  <= pick_group[GW-1:`SL_BA_W];
      m_rfm_ba    <= pick_group[`SL_BA_W-1:0];
      m_rfm_force <= |eligible_forced;
    end
  end

  assign rfm_pend = need_reg | force_reg;
  assign act_hold = hold_reg;

endmodule
