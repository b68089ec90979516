// Bound assertions of the scheduler's copy writes and repair sequence
module sl_sched_rep_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_ins_valid,
    input logic                         s_ins_write,
    input logic [       `SL_PORT_W-1:0] s_ins_port,
    input logic [   `SL_RTN_SLOT_W-1:0] s_ins_slot,
    input logic [       `SL_BANK_W-1:0] s_ins_bank,
    input logic [        `SL_ROW_W-1:0] s_ins_row,
    input logic [        `SL_COL_W-1:0] s_ins_col,
    input logic                         m_copy_done,
    input logic [    `SL_REP_WIN_W-1:0] m_copy_done_slot,
    input logic [      `SL_REP_WIN_W:0] resv,
    input logic                         cp_room,
    input logic [     `SL_WQ_DEPTH-1:0] cp_take,
    input logic [     `SL_WQ_DEPTH-1:0] free_hot,
    input logic                         host_alloc,
    input logic                         host_write,
    input logic                         host_coalesce,
    input logic [     `SL_WQ_DEPTH-1:0] wq_valid,
    input logic                         cp_armed,
    input logic [     `SL_WQ_DEPTH-1:0] cp_pick,
    input logic [       `SL_BANK_W-1:0] cp_bank,
    input logic [        `SL_ROW_W-1:0] cp_row,
    input logic [        `SL_COL_W-1:0] cp_col,
    input logic                         cfwd_valid,
    input logic                         dec_valid,
    input logic                         idle,
    input logic                         s_ppr_hold,
    input logic [       `SL_RANK_W-1:0] ppr_rank,
    input logic                         m_ppr_quiet,
    input logic                         s_ppr_cmd_valid,
    input logic [    `SL_DFI_CMD_W-1:0] s_ppr_cmd,
    input logic                         m_ppr_cmd_done,
    input logic                         m_row_valid,
    input logic [    `SL_DFI_CMD_W-1:0] m_row_cmd,
    input logic [       `SL_RANK_W-1:0] m_row_rank,
    input logic [`SL_DFI_PAYLOAD_W-1:0] m_row_payload,
    input logic                         m_col_valid,
    input logic [       `SL_RANK_W-1:0] m_col_rank,
    input logic                         ppr_drained
);

  localparam WIN = `SL_REP_WIN;

  wire ins_copy = s_ins_valid && !s_ins_write && (s_ins_port == `SL_REQ_COPY);
  wire [`SL_REP_WIN_W-1:0] ins_slot = s_ins_slot[`SL_REP_WIN_W-1:0];

  // Every copy read inserted gets exactly one copy write, in its own slot
  logic [WIN-1:0] pending;

  always_ff @(posedge clk) begin
    if (!rst_n) pending <= '0;
    else begin
      if (m_copy_done) pending[m_copy_done_slot] <= 1'b0;
      if (ins_copy) pending[ins_slot] <= 1'b1;
    end
  end

  a_copy_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) ins_copy |-> !pending[ins_slot])
  else $error("sl_sched: copy read inserted for a window entry whose copy write is still due");

  a_copy_slot_high :
  assert property (@(posedge clk) disable iff (!rst_n) ins_copy |-> s_ins_slot[`SL_RTN_SLOT_W-1:`SL_REP_WIN_W] == '0)
  else $error("sl_sched: copy read with a slot above the window");

  a_copy_done_due :
  assert property (@(posedge clk) disable iff (!rst_n) m_copy_done |-> pending[m_copy_done_slot])
  else $error("sl_sched: copy write placed for a window entry with no copy read");

  a_copy_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) resv == $countones(pending))
  else $error("sl_sched: reserved entries differ from the copy writes still due");

  a_copy_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> pending == '0)
  else $error("sl_sched: idle with a copy write still due");

  // A copy write always finds its reserved entry, and never the entry of the
  // arbiter's insert of the same cycle
  a_copy_room :
  assert property (@(posedge clk) disable iff (!rst_n) m_copy_done |-> cp_room)
  else $error("sl_sched: copy write with no free write-queue entry");

  // The entry picked for the next copy write stays free until that write
  a_copy_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (resv != '0) && cp_room && !m_copy_done |=> cp_room)
  else $error("sl_sched: entry reserved for a copy write taken by another write");

  a_copy_apart :
  assert property (@(posedge clk) disable iff (!rst_n) host_alloc |-> (cp_take & free_hot) == '0)
  else $error("sl_sched: insert into the entry reserved for a copy write");

  // The insert's registered pick is the lowest entry free in its cycle, past
  // the copy write's entry while one is due. Only a write that found no entry
  // at all leaves a released entry out of the next cycle's pick.
  wire [`SL_WQ_DEPTH-1:0] host_free = ~wq_valid & ~(cp_armed ? cp_pick : '0);
  wire [`SL_WQ_DEPTH-1:0] host_lowest = host_free & (~host_free + 1'b1);

  wire host_pick_ok = $onehot(free_hot) && (free_hot & wq_valid) == '0;
  wire host_lost = host_write && !host_coalesce && free_hot == '0;

  a_insert_free :
  assert property (@(posedge clk) disable iff (!rst_n) host_alloc |-> host_pick_ok)
  else $error("sl_sched: insert into a write-queue entry that is not free");

  a_insert_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      host_lost
  ) |-> free_hot == host_lowest)
  else $error("sl_sched: insert's pick is not the lowest free write-queue entry");

  a_copy_line_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_copy_done && s_ins_valid |-> {s_ins_bank, s_ins_row, s_ins_col} != {cp_bank, cp_row, cp_col})
  else $error("sl_sched: insert to the line of a copy write in its cycle");

  // A delayed forwarded line meets no decode, since decodes are two cycles apart
  a_dec_apart :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |=> !dec_valid)
  else $error("sl_sched: decoded lines in consecutive cycles");

  // A delayed forwarded line meets no decode, since decodes are two cycles apart
  a_copy_delay :
  assert property (@(posedge clk) disable iff (!rst_n) cfwd_valid |-> !dec_valid)
  else $error("sl_sched: delayed copy write meets a decode");

  // A quiet rank gets only the sequence's commands
  a_quiet_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ppr_quiet && m_row_valid && (m_row_rank == ppr_rank) |-> m_ppr_cmd_done)
  else $error("sl_sched: row command to a quiet rank outside the sequence");

  a_quiet_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ppr_quiet |-> !(m_col_valid && (m_col_rank == ppr_rank)))
  else $error("sl_sched: column command to a quiet rank");

  a_quiet_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_ppr_quiet |-> s_ppr_hold || $past(
      s_ppr_hold
  ))
  else $error("sl_sched: quiet without a hold");

  a_quiet_drained :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(m_ppr_quiet) |-> ppr_drained)
  else $error("sl_sched: rank quiet before the requests queued at its hold left");

  a_step_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ppr_cmd_done |-> m_row_valid && (m_row_rank == ppr_rank) && $past(
      m_ppr_quiet && s_ppr_cmd_valid
  ) && (m_row_cmd == $past(
      s_ppr_cmd
  )))
  else $error("sl_sched: step done without its command on the row output");

  a_step_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_ppr_cmd_done |=> !m_ppr_cmd_done)
  else $error("sl_sched: two step dones in a row");

  a_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_row_payload != '0 |-> m_row_valid && (m_row_cmd == `SL_CMD_MRW) && m_ppr_cmd_done)
  else $error("sl_sched: payload without a step MRW");

endmodule
