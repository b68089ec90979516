// Bound checks of the redirect and lock at the arbiter's grant, on the arbiter's ports

`include "sl_defs.vh"

module sl_repair_grant_chk (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [               `SL_NUM_PORTS-1:0] s_req_valid,
    input logic [               `SL_NUM_PORTS-1:0] s_req_ready,
    input logic [               `SL_NUM_PORTS-1:0] s_req_sc,
    input logic [    `SL_NUM_PORTS*`SL_BANK_W-1:0] s_req_bank,
    input logic [     `SL_NUM_PORTS*`SL_ROW_W-1:0] s_req_row,
    input logic [     `SL_NUM_PORTS*`SL_COL_W-1:0] s_req_col,
    input logic [`SL_NUM_PORTS*`SL_REP_BANK_W-1:0] s_req_spare_idx,
    input logic [     `SL_NUM_PORTS*`SL_ROW_W-1:0] s_req_spare_row,
    input logic                                    s_scrub_valid,
    input logic                                    s_scrub_ready,
    input logic                                    s_scrub_sc,
    input logic [                  `SL_BANK_W-1:0] s_scrub_bank,
    input logic [                   `SL_ROW_W-1:0] s_scrub_row,
    input logic [                   `SL_COL_W-1:0] s_scrub_col,
    input logic [              `SL_REP_BANK_W-1:0] s_scrub_spare_idx,
    input logic [                   `SL_ROW_W-1:0] s_scrub_spare_row,
    input logic                                    s_copy_ready,
    input logic [               `SL_REP_RANKS-1:0] s_spare_valid,
    input logic [`SL_REP_RANKS*`SL_REP_BANK_W-1:0] s_spare_bank,
    input logic                                    s_spare_busy,
    input logic [              `SL_REP_RANK_W-1:0] s_spare_sel,
    input logic [                   `SL_ROW_W-1:0] s_copy_next_row,
    input logic [                   `SL_COL_W-1:0] s_copy_next_col,
    input logic                                    s_redir_valid,
    input logic                                    s_redir_sc,
    input logic [                  `SL_BANK_W-1:0] s_redir_bank,
    input logic [                   `SL_ROW_W-1:0] s_redir_row,
    input logic [             `SL_REP_PHASE_W-1:0] s_redir_phase,
    input logic [                  `SL_BANK_W-1:0] s_redir_dst_bank,
    input logic [                   `SL_ROW_W-1:0] s_redir_dst_row,
    input logic [                 `SL_REP_WIN-1:0] s_lock_valid,
    input logic [                 `SL_REP_WIN-1:0] s_lock_sc,
    input logic [      `SL_REP_WIN*`SL_BANK_W-1:0] s_lock_bank,
    input logic [       `SL_REP_WIN*`SL_ROW_W-1:0] s_lock_row,
    input logic [       `SL_REP_WIN*`SL_COL_W-1:0] s_lock_col,
    input logic [                  `SL_NUM_SC-1:0] m_ins_valid,
    input logic [       `SL_NUM_SC*`SL_PORT_W-1:0] m_ins_port,
    input logic [       `SL_NUM_SC*`SL_BANK_W-1:0] m_ins_bank,
    input logic [        `SL_NUM_SC*`SL_ROW_W-1:0] m_ins_row,
    input logic [        `SL_NUM_SC*`SL_COL_W-1:0] m_ins_col
);

  localparam int NR = `SL_NUM_PORTS + 1;
  localparam int BW = `SL_BANK_W;
  localparam int RW = `SL_ROW_W;
  localparam int CW = `SL_COL_W;
  localparam int SW = `SL_REP_BANK_W;

  // Requests of the ports and the scrubber, requester 6 last
  logic [NR-1:0] grant;
  logic [NR-1:0] sc;
  logic [BW-1:0] bank[NR];
  logic [RW-1:0] row[NR];
  logic [CW-1:0] col[NR];
  logic [SW-1:0] idx[NR];
  logic [RW-1:0] spare_row[NR];

  always_comb begin
    for (int p = 0; p < `SL_NUM_PORTS; p++) begin
      grant[p] = s_req_valid[p] && s_req_ready[p];
      sc[p] = s_req_sc[p];
      bank[p] = s_req_bank[p*BW+:BW];
      row[p] = s_req_row[p*RW+:RW];
      col[p] = s_req_col[p*CW+:CW];
      idx[p] = s_req_spare_idx[p*SW+:SW];
      spare_row[p] = s_req_spare_row[p*RW+:RW];
    end
    grant[NR-1] = s_scrub_valid && s_scrub_ready;
    sc[NR-1] = s_scrub_sc;
    bank[NR-1] = s_scrub_bank;
    row[NR-1] = s_scrub_row;
    col[NR-1] = s_scrub_col;
    idx[NR-1] = s_scrub_spare_idx;
    spare_row[NR-1] = s_scrub_spare_row;
  end

  function automatic logic locked(logic l_sc, logic [BW-1:0] l_bank, logic [RW-1:0] l_row,
                                  logic [CW-1:0] l_col);
    for (int w = 0; w < `SL_REP_WIN; w++) begin
      if (s_lock_valid[w] && (s_lock_sc[w] == l_sc) && (s_lock_bank[w*BW+:BW] == l_bank) &&
          (s_lock_row[w*RW+:RW] == l_row) && (s_lock_col[w*CW+:CW] == l_col))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // The location the redirect rule gives, {bank, row}
  function automatic logic [BW+RW-1:0] physical(int p);
    logic [`SL_REP_RANK_W-1:0] sel;
    logic [SW-1:0] spared;
    logic [SW-1:0] lender;
    logic below;
    sel = {sc[p], bank[p][BW-1]};
    spared = s_spare_bank[sel*SW+:SW];
    below = {row[p], col[p]} < {s_copy_next_row, s_copy_next_col};
    lender = idx[p] + SW'(idx[p] >= spared);
    if (s_spare_valid[sel] && (bank[p][SW-1:0] == spared) && (!(s_spare_busy && s_spare_sel == sel) || below))
      return {bank[p][BW-1], lender, spare_row[p]};
    if (s_redir_valid && (s_redir_sc == sc[p]) && (s_redir_bank == bank[p]) && (s_redir_row == row[p]) &&
        ((s_redir_phase == `SL_REP_PHASE_HELD) || ((s_redir_phase == `SL_REP_PHASE_IN) && below) ||
         ((s_redir_phase == `SL_REP_PHASE_OUT) && !below)))
      return {s_redir_dst_bank, s_redir_dst_row};
    return {bank[p], row[p]};
  endfunction

  // The insert of the cycle after a grant
  logic          want_valid;
  logic          want_sc;
  logic [   2:0] want_port;
  logic [BW-1:0] want_bank;
  logic [RW-1:0] want_row;
  logic [CW-1:0] want_col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      want_valid <= 1'b0;
    end else begin
      want_valid <= 1'b0;
      for (int p = 0; p < NR; p++) begin
        if (grant[p]) begin
          want_valid <= 1'b1;
          want_sc <= sc[p];
          want_port <= 3'(p);
          {want_bank, want_row} <= physical(p);
          want_col <= col[p];
        end
      end
    end
  end

  // No host or scrub request is granted to a locked line
  generate
    for (genvar p = 0; p < NR; p++) begin : g_req
      a_grant_unlocked :
      assert property (@(posedge clk) disable iff (!rst_n) grant[p] |-> !locked(
          sc[p], bank[p], row[p], col[p]
      ));
    end
  endgenerate

  // One grant per cycle, the copy's included
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({grant, s_copy_ready}));

  // Every insert of a port or the scrubber carries the redirected location
  a_insert_redirect :
  assert property (@(posedge clk) disable iff (!rst_n)
      want_valid |-> m_ins_valid[want_sc] && (m_ins_port[want_sc*3+:3] == want_port) &&
      (m_ins_bank[want_sc*BW+:BW] == want_bank) && (m_ins_row[want_sc*RW+:RW] == want_row) &&
      (m_ins_col[want_sc*CW+:CW] == want_col));

endmodule
