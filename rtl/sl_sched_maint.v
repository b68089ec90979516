// Maintenance requests of the scheduler
//
// One refresh, refresh-management or victim-refresh operation runs at a time,
// which serializes maintenance on every bank. While an operation is active it
// blocks queue commands to its banks, precharges the open ones and then issues
// its own command. A request that is not forced first waits until no
// streaming read to its banks is queued, and it steps aside while a read
// retry waits: it starts no new step, lifts its block and closes its banks
// again once the retry's RD has issued. Every operation instead runs as if
// forced while a waiting retry needs an ACT that row-hammer control holds,
// which only a victim refresh, REF or RFM releases.

`include "sl_defs.vh"

module sl_sched_maint (
    input wire clk,
    input wire rst_n,

    // Requests
    input  wire                     s_ref_valid,
    input  wire [`SL_DFI_CMD_W-1:0] s_ref_cmd,
    input  wire                     s_ref_ab,
    input  wire [   `SL_RANK_W-1:0] s_ref_rank,
    input  wire [     `SL_BA_W-1:0] s_ref_ba,
    input  wire                     s_ref_force,
    output wire                     s_ref_done,
    input  wire                     s_rfm_valid,
    input  wire [   `SL_RANK_W-1:0] s_rfm_rank,
    input  wire [     `SL_BA_W-1:0] s_rfm_ba,
    input  wire                     s_rfm_force,
    output wire                     s_rfm_done,
    input  wire                     s_vr_valid,
    input  wire [   `SL_BANK_W-1:0] s_vr_bank,
    input  wire [`SL_NUM_BANKS-1:0] s_vr_hot,
    input  wire [    `SL_ROW_W-1:0] s_vr_row,
    input  wire                     s_vr_urgent,
    output wire                     s_vr_done,

    // Bank state
    input wire [`SL_NUM_BANKS-1:0] bank_open,
    input wire [`SL_NUM_BANKS-1:0] bank_act_ok,
    input wire [`SL_NUM_BANKS-1:0] bank_pre_ok,
    input wire [   `SL_NUM_SB-1:0] group_ref_ok,
    input wire [`SL_NUM_RANKS-1:0] rank_ref_ok,
    input wire [`SL_NUM_BANKS-1:0] stream_bank,
    input wire [`SL_NUM_BANKS-1:0] urgent_bank,
    input wire                     retry_wait,
    input wire                     retry_wait_next,
    input wire                     retry_rh,

    // Command towards stage 2
    output wire [`SL_NUM_BANKS-1:0] block,
    output reg  [`SL_NUM_RANKS-1:0] block_rise_reg,
    output reg                      cmd_valid,
    output reg  [`SL_DFI_CMD_W-1:0] cmd,
    output reg  [   `SL_BANK_W-1:0] cmd_bank,
    output reg  [    `SL_ROW_W-1:0] cmd_row,
    output reg                      cmd_ab,
    output wire                     cmd_rank_wide,
    output wire                     cmd_urgent_area,
    input  wire                     cmd_taken,
    output wire                     busy
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CLOSE = 3'd1;
  localparam [2:0] ST_ISSUE = 3'd2;
  localparam [2:0] ST_VR_ACT = 3'd3;
  localparam [2:0] ST_VR_PRE = 3'd4;

  localparam [1:0] SRC_REF = 2'd0;
  localparam [1:0] SRC_RFM = 2'd1;
  localparam [1:0] SRC_VR = 2'd2;

  reg     [              2:0] state_reg;
  reg     [              1:0] source_reg;
  reg     [`SL_DFI_CMD_W-1:0] op_reg;
  reg                         ab_reg;
  reg     [   `SL_RANK_W-1:0] rank_reg;
  reg     [     `SL_BA_W-1:0] ba_reg;
  reg     [   `SL_BANK_W-1:0] vr_bank_reg;
  reg     [    `SL_ROW_W-1:0] vr_row_reg;
  reg     [`SL_NUM_BANKS-1:0] area_reg;
  reg     [`SL_NUM_RANKS-1:0] self_refresh_reg;
  reg                         force_reg;
  reg     [`SL_NUM_BANKS-1:0] block_reg;
  reg     [`SL_NUM_BANKS-1:0] area_next;
  reg                         force_next;
  reg     [`SL_NUM_RANKS-1:0] self_refresh_next;
  reg     [`SL_NUM_BANKS-1:0] block_next;

  reg     [`SL_NUM_BANKS-1:0] ref_area;
  reg     [`SL_NUM_BANKS-1:0] rfm_area;
  wire    [`SL_NUM_BANKS-1:0] close_hot;
  wire    [   `SL_BANK_W-1:0] close_bank;
  wire                        close_any;
  wire    [`SL_NUM_BANKS-1:0] vr_area;
  wire    [`SL_NUM_BANKS-1:0] close_set;
  wire                        ref_go;
  wire                        rfm_go;
  wire                        vr_go;
  wire                        take_ref;
  wire                        take_rfm;
  wire                        take_vr;
  wire                        forced_pending;
  wire                        vr_first;
  reg     [              1:0] vr_ahead_reg;
  wire                        ref_ready;
  wire                        rank_op;
  wire                        yield;
  wire                        withdrawn;
  wire                        abandon;

  integer                     b;
  integer                     k;
  genvar bank_index;

  // Banks touched by each request
  always @* begin
    ref_area = {`SL_NUM_BANKS{1'b0}};
    rfm_area = {`SL_NUM_BANKS{1'b0}};
    for (b = 0; b < `SL_NUM_BANKS; b = b + 1) begin
      if ((b[`SL_BANK_RANK] == s_ref_rank) &&
          (s_ref_ab || (s_ref_cmd == `SL_CMD_SRE) || (b[1:0] == s_ref_ba))) begin
        ref_area[b] = (s_ref_cmd != `SL_CMD_SRX);
      end
      if ((b[`SL_BANK_RANK] == s_rfm_rank) && (b[1:0] == s_rfm_ba)) rfm_area[b] = 1'b1;
    end
  end

  // Ranks in self-refresh by bank
  wire [`SL_NUM_BANKS-1:0] self_refresh_bank;

  generate
    for (bank_index = 0; bank_index < `SL_NUM_BANKS; bank_index = bank_index + 1) begin : g_sr_bank
      localparam [`SL_BANK_W-1:0] BANK = bank_index;
      assign self_refresh_bank[bank_index] = self_refresh_reg[BANK[`SL_BANK_RANK]];
    end
  endgenerate

  // The victim refresh bank is selected by its one-hot copy, whose fan-out
  // stays off the index that the operation registers
  assign vr_area = s_vr_hot;
  assign ref_go = s_ref_valid &
                  (s_ref_force | ((~retry_wait | retry_rh) & ~|(ref_area & stream_bank)));
  // An RFM or a victim refresh of a rank in self-refresh waits until it has left it
  assign rfm_go = s_rfm_valid & ~self_refresh_reg[s_rfm_rank] &
                  (s_rfm_force | ((~retry_wait | retry_rh) & ~|(rfm_area & stream_bank)));
  assign vr_go = s_vr_valid & (~retry_wait | retry_rh) & ~|(self_refresh_bank & s_vr_hot);

  // Forced work first, then a victim refresh, whose aggressor row may hold
  // streaming reads, then refresh and RFM that can still be postponed
  //
  // A victim row of a bank whose urgent read is held after its pass goes ahead
  // of forced work that does not cover that bank, two rows at most for each
  // forced request. The urgent read would otherwise wait for a forced REFsb
  // or RFMsb of other banks between its two victim rows. Victim ACTs of other
  // banks do not raise the counts of a forced RFMsb's banks.
  assign forced_pending = (s_ref_valid & s_ref_force) | (s_rfm_valid & s_rfm_force);
  assign vr_first = vr_go & s_vr_urgent & (vr_ahead_reg != 2'd2) &
                    ~(s_ref_valid & s_ref_force & |(ref_area & s_vr_hot)) &
                    ~(s_rfm_valid & s_rfm_force & |(rfm_area & s_vr_hot));
  assign take_ref = ref_go & ~vr_first & (s_ref_force | ~(rfm_go & s_rfm_force) & ~vr_go);
  assign take_rfm = rfm_go & ~vr_first & ~take_ref & (s_rfm_force | ~vr_go);
  assign take_vr = vr_go & ~take_ref & ~take_rfm;

  // A waiting retry goes ahead of every operation that is not forced. The
  // queues offer only retries meanwhile, so lifting the block frees nothing else.
  assign yield = retry_wait & ~force_reg;

  // A refresh request may be withdrawn until it issues. The offer needs it in
  // its own cycle, so the issue in the next cycle is still within its rules.
  assign withdrawn = (source_reg == SRC_REF) & ~s_ref_valid &
                     ((state_reg == ST_CLOSE) | (state_reg == ST_ISSUE));

  // A refresh or RFM that is not forced also gives up when a streaming read to
  // its banks is queued after it started. It starts again once none is queued.
  assign abandon = withdrawn | (~force_reg & (source_reg != SRC_VR) & |(area_reg & stream_bank) &
                                ((state_reg == ST_CLOSE) | (state_reg == ST_ISSUE)));

  // Open banks of the area, lowest first
  assign close_set = area_reg & bank_open & bank_pre_ok;

  sl_lowest_one #(
      .WIDTH  (`SL_NUM_BANKS),
      .INDEX_W(`SL_BANK_W)
  ) u_close (
      .vec   (close_set),
      .onehot(close_hot),
      .index (close_bank),
      .valid (close_any)
  );

  wire unused_close_hot = &{1'b0, close_hot};

  assign rank_op = ab_reg | (op_reg == `SL_CMD_SRE) | (op_reg == `SL_CMD_SRX);
  assign ref_ready = (op_reg == `SL_CMD_SRX) ? 1'b1 :
                     rank_op ? rank_ref_ok[rank_reg] : group_ref_ok[{rank_reg, ba_reg}];

  // Command offered this cycle
  always @* begin
    cmd_valid = 1'b0;
    cmd       = `SL_CMD_PRE;
    cmd_bank  = close_bank;
    cmd_row   = {`SL_ROW_W{1'b0}};
    cmd_ab    = 1'b0;
    case (state_reg)
      ST_CLOSE: begin
        cmd_valid = close_any;
      end
      ST_ISSUE: begin
        cmd_valid = ref_ready;
        cmd       = op_reg;
        cmd_bank  = {rank_reg, {`SL_BG_W{1'b0}}, ba_reg};
        cmd_ab    = ab_reg;
      end
      ST_VR_ACT: begin
        cmd_valid = bank_act_ok[vr_bank_reg];
        cmd       = `SL_CMD_ACT;
        cmd_bank  = vr_bank_reg;
        cmd_row   = vr_row_reg;
      end
      ST_VR_PRE: begin
        cmd_valid = bank_pre_ok[vr_bank_reg];
        cmd       = `SL_CMD_PRE;
        cmd_bank  = vr_bank_reg;
      end
      default: ;
    endcase

    // The victim row, once opened, is closed even while a retry waits
    if ((yield && (state_reg != ST_VR_PRE)) || abandon) cmd_valid = 1'b0;
  end

  assign cmd_rank_wide   = (state_reg == ST_ISSUE) & rank_op;
  assign cmd_urgent_area = |(area_reg & urgent_bank);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= ST_IDLE;
      source_reg  <= SRC_REF;
      op_reg      <= `SL_CMD_NOP;
      ab_reg      <= 1'b0;
      rank_reg    <= {`SL_RANK_W{1'b0}};
      ba_reg      <= {`SL_BA_W{1'b0}};
      vr_bank_reg <= {`SL_BANK_W{1'b0}};
      vr_row_reg  <= {`SL_ROW_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (take_ref) begin
            state_reg  <= ST_CLOSE;
            source_reg <= SRC_REF;
            op_reg     <= s_ref_cmd;
            ab_reg     <= s_ref_ab & (s_ref_cmd != `SL_CMD_SRE) & (s_ref_cmd != `SL_CMD_SRX);
            rank_reg   <= s_ref_rank;
            ba_reg     <= s_ref_ba;
          end else if (take_rfm) begin
            state_reg  <= ST_CLOSE;
            source_reg <= SRC_RFM;
            op_reg     <= `SL_CMD_RFM;
            ab_reg     <= 1'b0;
            rank_reg   <= s_rfm_rank;
            ba_reg     <= s_rfm_ba;
          end else if (take_vr) begin
            state_reg   <= ST_CLOSE;
            source_reg  <= SRC_VR;
            vr_bank_reg <= s_vr_bank;
            vr_row_reg  <= s_vr_row;
          end
        end
        ST_CLOSE: begin
          if (abandon) begin
            state_reg <= ST_IDLE;
          end else if (~|(area_reg & bank_open) && !(cmd_valid && cmd_taken) && !yield) begin
            state_reg <= (source_reg == SRC_VR) ? ST_VR_ACT : ST_ISSUE;
          end
        end
        ST_ISSUE: begin
          if (cmd_taken || abandon) begin
            state_reg <= ST_IDLE;
          end else if (yield) begin
            state_reg <= ST_CLOSE;
          end
        end
        ST_VR_ACT: begin
          if (cmd_taken) state_reg <= ST_VR_PRE;
          else if (yield) state_reg <= ST_CLOSE;
        end
        ST_VR_PRE: begin
          if (cmd_taken) state_reg <= ST_IDLE;
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Blocked area, forced flag and self-refresh state
  always @* begin
    area_next = area_reg;
    force_next = force_reg;
    self_refresh_next = self_refresh_reg;
    case (state_reg)
      ST_IDLE: begin
        if (take_ref) begin
          area_next  = ref_area;
          force_next = s_ref_force | retry_rh;
        end else if (take_rfm) begin
          area_next  = rfm_area;
          force_next = s_rfm_force | retry_rh;
        end else if (take_vr) begin
          area_next  = vr_area;
          force_next = retry_rh;
        end
      end
      ST_CLOSE: begin
        if (abandon) area_next = {`SL_NUM_BANKS{1'b0}};
      end
      ST_ISSUE: begin
        if (cmd_taken || abandon) area_next = {`SL_NUM_BANKS{1'b0}};
        if (cmd_taken && (op_reg == `SL_CMD_SRE)) self_refresh_next[rank_reg] = 1'b1;
        if (cmd_taken && (op_reg == `SL_CMD_SRX)) self_refresh_next[rank_reg] = 1'b0;
      end
      ST_VR_PRE: begin
        if (cmd_taken) area_next = {`SL_NUM_BANKS{1'b0}};
      end
      default: ;
    endcase

    // A request may become forced while it runs
    if (state_reg != ST_IDLE) begin
      if ((source_reg == SRC_REF) && s_ref_valid && s_ref_force) force_next = 1'b1;
      if ((source_reg == SRC_RFM) && s_rfm_valid && s_rfm_force) force_next = 1'b1;
      if (retry_rh) force_next = 1'b1;
    end

    for (k = 0; k < `SL_NUM_BANKS; k = k + 1) begin
      block_next[k] = (area_next[k] & ~(retry_wait_next & ~force_next)) |
                      self_refresh_next[k[`SL_BANK_RANK]];
    end
  end

  // The block is registered from next-state values, because the retry wait
  // that lifts it would otherwise fan out ahead of every queue's bank select.
  // A rank whose block grows is flagged for a cycle, so that stage 2 drops the
  // picks that stage 1 made before the block, without a per-bank select.
  localparam BANKS_PER_RANK = `SL_NUM_BANKS / `SL_NUM_RANKS;
  integer r;

  always @(posedge clk) begin
    if (!rst_n) begin
      block_rise_reg <= {`SL_NUM_RANKS{1'b0}};
    end else begin
      for (r = 0; r < `SL_NUM_RANKS; r = r + 1) begin
        block_rise_reg[r] <= |(block_next[r*BANKS_PER_RANK+:BANKS_PER_RANK] &
                               ~block_reg[r*BANKS_PER_RANK+:BANKS_PER_RANK]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      area_reg         <= {`SL_NUM_BANKS{1'b0}};
      force_reg        <= 1'b0;
      self_refresh_reg <= {`SL_NUM_RANKS{1'b0}};
      block_reg        <= {`SL_NUM_BANKS{1'b0}};
    end else begin
      area_reg         <= area_next;
      force_reg        <= force_next;
      self_refresh_reg <= self_refresh_next;
      block_reg        <= block_next;
    end
  end

  // Victim rows taken ahead of the forced request that waits
  always @(posedge clk) begin
    if (!rst_n) begin
      vr_ahead_reg <= 2'd0;
    end else if (!forced_pending || ((state_reg == ST_IDLE) && (take_ref || take_rfm))) begin
      vr_ahead_reg <= 2'd0;
    end else if ((state_reg == ST_IDLE) && take_vr && vr_first) begin
      vr_ahead_reg <= vr_ahead_reg + 2'd1;
    end
  end

  assign block      = block_reg;
  assign busy       = (state_reg != ST_IDLE);
  assign s_ref_done = (state_reg == ST_ISSUE) & (source_reg == SRC_REF) & cmd_taken;
  assign s_rfm_done = (state_reg == ST_ISSUE) & (source_reg == SRC_RFM) & cmd_taken;
  assign s_vr_done  = (state_reg == ST_VR_PRE) & cmd_taken;

endmodule
