// Bound checks of the repair unit: copy handshake, window, FIFO and PPR control

`include "sl_defs.vh"

module sl_repair_chk #(
    parameter int LOCK_MAX = 200000
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                m_copy_valid,
    input logic                                m_copy_ready,
    input logic                                m_copy_sc,
    input logic [              `SL_BANK_W-1:0] m_copy_bank,
    input logic [               `SL_ROW_W-1:0] m_copy_row,
    input logic [               `SL_COL_W-1:0] m_copy_col,
    input logic [           `SL_REP_WIN_W-1:0] m_copy_slot,
    input logic [              `SL_NUM_SC-1:0] s_copy_done,
    input logic [`SL_NUM_SC*`SL_REP_WIN_W-1:0] s_copy_done_slot,
    input logic [             `SL_REP_WIN-1:0] m_lock_valid,
    input logic [             `SL_REP_WIN-1:0] m_lock_sc,
    input logic [   `SL_REP_WIN*`SL_ROW_W-1:0] m_lock_row,
    input logic [   `SL_REP_WIN*`SL_COL_W-1:0] m_lock_col,
    input logic [               `SL_ROW_W-1:0] m_copy_next_row,
    input logic [               `SL_COL_W-1:0] m_copy_next_col,
    input logic [           `SL_REP_RANKS-1:0] m_spare_valid,
    input logic                                m_spare_busy,
    input logic [          `SL_REP_RANK_W-1:0] m_spare_sel,
    input logic                                m_redir_valid,
    input logic [         `SL_REP_PHASE_W-1:0] m_redir_phase,
    input logic                                m_ppr_hold,
    input logic                                m_ppr_start,
    input logic                                s_ppr_quiet,
    input logic [         `SL_REP_STATE_W-1:0] state,
    input logic                                copy_done,
    input logic [      `SL_REP_FIFO_CNT_W-1:0] fifo_count,
    input logic                                sw_push,
    input logic                                auto_push,
    input logic                                track_ok,
    input logic                                track_hit,
    input logic [            `SL_REP_ROWS-1:0] track_valid,
    input logic [       `SL_REP_ROW_IDX_W-1:0] track_idx,
    input logic                                pop,
    input logic                                req_valid
);

  localparam int WIN = `SL_REP_WIN;
  localparam int WW = `SL_REP_WIN_W;

  wire grant = m_copy_valid && m_copy_ready;

  // Lines in flight as the handshakes count them
  int outstanding;
  int age[WIN];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
      for (int w = 0; w < WIN; w++) age[w] <= 0;
    end else begin
      outstanding <= outstanding + int'(grant) - int'(s_copy_done[0]) - int'(s_copy_done[1]);
      for (int w = 0; w < WIN; w++) age[w] <= m_lock_valid[w] ? age[w] + 1 : 0;
    end
  end

  // The offer holds its line until granted
  a_copy_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_copy_valid && !m_copy_ready |=> m_copy_valid && $stable(
      {m_copy_sc, m_copy_bank, m_copy_row, m_copy_col, m_copy_slot}
  ));

  // A grant takes a free window entry
  a_copy_free :
  assert property (@(posedge clk) disable iff (!rst_n) m_copy_valid |-> !m_lock_valid[m_copy_slot]);

  // The window never holds more than four lines, and the lock shows every one of them
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= WIN);
  a_window_locks :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding == $countones(m_lock_valid));

  // A copy write names a line in flight of its own subchannel, one per cycle
  a_done_valid0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_copy_done[0] |-> m_lock_valid[s_copy_done_slot[0+:WW]] && !m_lock_sc[s_copy_done_slot[0+:WW]]);
  a_done_valid1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_copy_done[1] |-> m_lock_valid[s_copy_done_slot[WW+:WW]] && m_lock_sc[s_copy_done_slot[WW+:WW]]);
  a_done_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_copy_done[0] && s_copy_done[1]));

  // No copy write is dropped: every line in flight comes back, and a copy ends with none left
  a_lock_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      (age[0] < LOCK_MAX) && (age[1] < LOCK_MAX) && (age[2] < LOCK_MAX) && (age[3] < LOCK_MAX));
  a_copy_end :
  assert property (@(posedge clk) disable iff (!rst_n) copy_done |-> outstanding == 0);

  // A locked line is below the next-line pointer, so the redirect never sends a host to it
  generate
    for (genvar w = 0; w < WIN; w++) begin : g_lock
      a_lock_below :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_lock_valid[w] |-> {m_lock_row[w*`SL_ROW_W+:`SL_ROW_W], m_lock_col[w*`SL_COL_W+:`SL_COL_W]} <
          {m_copy_next_row, m_copy_next_col});
    end
  endgenerate

  // FIFO count
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= `SL_REP_FIFO_DEPTH);
  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1 |=> int'(fifo_count) == int'($past(
      fifo_count
  )) + int'($past(
      sw_push
  )) + int'($past(
      auto_push
  )) - int'($past(
      pop
  )));
  a_fifo_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> fifo_count != 0);
  a_fifo_sw_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && int'(fifo_count) + int'(auto_push) < `SL_REP_FIFO_DEPTH |-> sw_push);

  // The tracker's stage 2 takes the entry's valid bit from stage 1
  a_track_ok :
  assert property (@(posedge clk) disable iff (!rst_n) track_ok == ($past(
      track_hit
  ) && track_valid[track_idx]));

  // Redirect and sparing state agree
  a_spare_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_spare_busy |-> m_spare_valid[m_spare_sel]);
  a_redir_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_redir_valid == (m_redir_phase != `SL_REP_PHASE_NONE));

  // The sequence starts only on a quiet held rank, and the hold lasts through it
  a_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) m_ppr_start |-> $past(
      m_ppr_hold && s_ppr_quiet
  ));
  a_hold_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == `SL_REP_STATE_SEQUENCE |-> m_ppr_hold);
  a_start_one :
  assert property (@(posedge clk) disable iff (!rst_n) m_ppr_start |=> !m_ppr_start);

endmodule
