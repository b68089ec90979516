// Formal wrapper of the copy engine: a host request is never sent to a line that
// the copy has moved or is moving, under the arbiter's redirect and lock rule

`include "sl_defs.vh"

module sl_repair_copy_fv (
    input wire                                clk,
    input wire                                rst_in,
    input wire                                m_copy_ready,
    input wire [              `SL_NUM_SC-1:0] s_copy_done,
    input wire [`SL_NUM_SC*`SL_REP_WIN_W-1:0] s_copy_done_slot,
    input wire [          `SL_REP_PACE_W-1:0] cfg_pace
);

  localparam WIN = `SL_REP_WIN;
  localparam WW = `SL_REP_WIN_W;
  localparam BW = `SL_BANK_W;
  localparam RW = `SL_ROW_W;
  localparam CW = `SL_COL_W;

  // One copy, its parameters and the watched line symbolic and constant
  reg                      spare_reg;
  reg                      back_reg;
  reg                      sc_reg;
  reg [            BW-1:0] bank_reg;
  reg [            RW-1:0] row_reg;
  reg [            BW-1:0] dst_bank_reg;
  reg [            RW-1:0] dst_row_reg;
  reg [`SL_APB_DATA_W-1:0] map_reg;
  reg [            RW-1:0] line_row_reg;
  reg [            CW-1:0] line_col_reg;

  always @(posedge clk) begin
    spare_reg    <= spare_reg;
    back_reg     <= back_reg;
    sc_reg       <= sc_reg;
    bank_reg     <= bank_reg;
    row_reg      <= row_reg;
    dst_bank_reg <= dst_bank_reg;
    dst_row_reg  <= dst_row_reg;
    map_reg      <= map_reg;
    line_row_reg <= line_row_reg;
    line_col_reg <= line_col_reg;
  end

  // Small map: five to seven row bits, a reserve, and the copy inside it
  wire [4:0] row_bits = map_reg[`SL_MAP_CFG_ROW_BITS];
  wire reserve_on;
  wire [RW-1:0] base;
  wire [`SL_REP_BANK_W-1:0] unused_idx;
  wire [RW-1:0] unused_row;
  wire unused_in;

  sl_repair_spare u_spare (
      .row        (row_reg),
      .cfg_map_cfg(map_reg),
      .reserve_on (reserve_on),
      .spare_idx  (unused_idx),
      .spare_row  (unused_row),
      .in_reserve (unused_in),
      .base       (base)
  );

  wire [RW-1:0] last_row = spare_reg ? base - 1'b1 : row_reg;

  always @* begin
    assume (row_bits >= 5 && row_bits <= 7);
    assume (reserve_on);
    assume (!(spare_reg && back_reg));
    assume (row_reg < base);
    if (spare_reg) begin
      assume (line_row_reg < base);
    end else begin
      assume (line_row_reg == row_reg);
    end
  end

  // Reset in the first cycle, the copy starts in the next one
  reg started_reg = 1'b0;
  reg start_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    start_reg   <= !started_reg;
  end

  wire rst_n = started_reg & rst_in;

  always @* assume (rst_in || !started_reg);

  wire              done;
  wire              m_copy_valid;
  wire              m_copy_sc;
  wire [    BW-1:0] m_copy_bank;
  wire [    RW-1:0] m_copy_row;
  wire [    CW-1:0] m_copy_col;
  wire [    WW-1:0] m_copy_slot;
  wire [   WIN-1:0] lock_valid;
  wire [   WIN-1:0] lock_sc;
  wire [WIN*BW-1:0] lock_bank;
  wire [WIN*RW-1:0] lock_row;
  wire [WIN*CW-1:0] lock_col;
  wire [WIN*BW-1:0] dst_bank;
  wire [WIN*RW-1:0] dst_row;
  wire [WIN*CW-1:0] dst_col;
  wire [    RW-1:0] next_row;
  wire [    CW-1:0] next_col;

  sl_repair_copy dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start_reg),
      .start_spare     (spare_reg),
      .start_back      (back_reg),
      .start_sc        (sc_reg),
      .start_bank      (bank_reg),
      .start_row       (row_reg),
      .start_last_row  (last_row),
      .start_dst_bank  (dst_bank_reg),
      .start_dst_row   (dst_row_reg),
      .cfg_map_cfg     (map_reg),
      .cfg_pace        (cfg_pace),
      .done            (done),
      .m_copy_valid    (m_copy_valid),
      .m_copy_ready    (m_copy_ready),
      .m_copy_sc       (m_copy_sc),
      .m_copy_bank     (m_copy_bank),
      .m_copy_row      (m_copy_row),
      .m_copy_col      (m_copy_col),
      .m_copy_slot     (m_copy_slot),
      .s_copy_done     (s_copy_done),
      .s_copy_done_slot(s_copy_done_slot),
      .lock_valid      (lock_valid),
      .lock_sc         (lock_sc),
      .lock_bank       (lock_bank),
      .lock_row        (lock_row),
      .lock_col        (lock_col),
      .dst_bank        (dst_bank),
      .dst_row         (dst_row),
      .dst_col         (dst_col),
      .next_row        (next_row),
      .next_col        (next_col)
  );

  // The scheduler places one copy write per cycle, of a line in flight of the copy's subchannel
  always @* begin
    if (rst_n) begin
      assume (!(s_copy_done[0] && s_copy_done[1]));
      if (s_copy_done[0]) assume (!sc_reg && lock_valid[s_copy_done_slot[0+:WW]]);
      if (s_copy_done[1]) assume (sc_reg && lock_valid[s_copy_done_slot[WW+:WW]]);
    end
  end

  wire done_any = |s_copy_done;
  wire [WW-1:0] done_slot = s_copy_done[1] ? s_copy_done_slot[WW+:WW] : s_copy_done_slot[0+:WW];

  // Where the watched line's data is: 0 its source, 1 in flight, 2 its destination
  wire grant = m_copy_valid && m_copy_ready;
  wire [BW-1:0] logical_bank = back_reg ? bank_reg : m_copy_bank;
  wire [RW-1:0] logical_row = back_reg ? row_reg : m_copy_row;
  wire grant_line = grant && (logical_bank == bank_reg) && (logical_row == line_row_reg) &&
      (m_copy_col == line_col_reg);

  reg [1:0] where_reg;
  reg [WW-1:0] slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      where_reg <= 2'd0;
      slot_reg  <= {WW{1'b0}};
    end else if (grant_line) begin
      where_reg <= 2'd1;
      slot_reg  <= m_copy_slot;
    end else if ((where_reg == 2'd1) && done_any && (done_slot == slot_reg)) begin
      where_reg <= 2'd2;
    end
  end

  // The arbiter's rule for the watched line, from the registered state
  reg locked;
  integer w;

  always @* begin
    locked = 1'b0;
    for (w = 0; w < WIN; w = w + 1) begin
      if (lock_valid[w] && (lock_sc[w] == sc_reg) && (lock_bank[w*BW+:BW] == bank_reg) &&
          (lock_row[w*RW+:RW] == line_row_reg) && (lock_col[w*CW+:CW] == line_col_reg))
        locked = 1'b1;
    end
  end

  wire below = ({line_row_reg, line_col_reg} < {next_row, next_col});

  always @(posedge clk) begin
    if (rst_n && started_reg && !start_reg) begin
      // A line in flight is locked, so no host request is granted to it
      a_moving_locked : assert (where_reg != 2'd1 || locked);
      a_locked_moving : assert (!locked || where_reg == 2'd1);
      // A granted line goes where its data is: the destination below the pointer
      a_moved_below : assert (locked || !below || where_reg == 2'd2);
      a_ahead_source : assert (below || where_reg == 2'd0);
      // Its lock names the line and its destination the one the copy chose
      a_slot_line :
      assert (where_reg != 2'd1 || (lock_valid[slot_reg] && (lock_row[slot_reg*RW+:RW] == line_row_reg) &&
                                    (lock_col[slot_reg*CW+:CW] == line_col_reg)));
      a_offer_pointer :
      assert (!m_copy_valid || ((m_copy_col == next_col) && (logical_row == next_row) &&
                                (logical_bank == bank_reg) && !lock_valid[m_copy_slot]));
    end
  end

  // Lemmas for the induction: the copy keeps its parameters, the pointer stays
  // inside the copy, and every locked line is a distinct line of the copy below it
  wire [RW:0] end_row = {1'b0, last_row} + 1'b1;
  wire in_copy_ptr = ({1'b0, next_row, next_col} <= {end_row, {CW{1'b0}}}) &&
      (spare_reg ? 1'b1 : ((next_row == row_reg) || ((next_row == row_reg + 1'b1) && (next_col == 0))));

  always @(posedge clk) begin
    if (rst_n && started_reg && !start_reg) begin
      a_param :
      assert ((dut.sc_reg == sc_reg) && (dut.bank_reg == bank_reg) && (dut.spare_reg == spare_reg) &&
                        (dut.back_reg == back_reg) && (dut.last_row_reg == last_row) &&
                        (dut.dst_bank_reg == dst_bank_reg) && (dut.dst_row_reg == dst_row_reg));
      a_pointer : assert (in_copy_ptr);
      a_issued :
      assert (dut.issued_all_reg == ({1'b0, next_row, next_col} == {end_row, {CW{1'b0}}}));
      a_offer_live : assert (!m_copy_valid || (dut.active_reg && !dut.issued_all_reg));
      a_idle :
      assert (dut.active_reg || (lock_valid == {WIN{1'b0}} && dut.issued_all_reg && !m_copy_valid));
    end
  end

  genvar g;
  genvar h;
  generate
    for (g = 0; g < WIN; g = g + 1) begin : g_lemma
      always @(posedge clk) begin
        if (rst_n && started_reg && !start_reg && lock_valid[g]) begin
          a_lock_below : assert ({lock_row[g*RW+:RW], lock_col[g*CW+:CW]} < {next_row, next_col});
          a_lock_copy :
          assert ((lock_sc[g] == sc_reg) && (lock_bank[g*BW+:BW] == bank_reg) &&
                                (spare_reg ? (lock_row[g*RW+:RW] <= last_row) :
                                             (lock_row[g*RW+:RW] == row_reg)));
        end
      end
      for (h = g + 1; h < WIN; h = h + 1) begin : g_pair
        always @(posedge clk) begin
          if (rst_n && started_reg && !start_reg && lock_valid[g] && lock_valid[h]) begin
            a_lock_distinct :
            assert ({lock_row[g*RW+:RW], lock_col[g*CW+:CW]} != {lock_row[h*RW+:RW], lock_col[h*CW+:CW]});
          end
        end
      end
    end
  endgenerate

endmodule
