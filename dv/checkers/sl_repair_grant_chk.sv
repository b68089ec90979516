// Bound checks of the repair state at the arbiter's grant: lock and redirect

`include "sl_defs.vh"

module sl_repair_grant_chk (
    input wire clk,
    input wire rst_n,

    input wire [               `SL_NUM_PORTS-1:0] s_req_valid,
    input wire [               `SL_NUM_PORTS-1:0] s_req_ready,
    input wire [               `SL_NUM_PORTS-1:0] s_req_sc,
    input wire [    `SL_NUM_PORTS*`SL_BANK_W-1:0] s_req_bank,
    input wire [     `SL_NUM_PORTS*`SL_ROW_W-1:0] s_req_row,
    input wire [     `SL_NUM_PORTS*`SL_COL_W-1:0] s_req_col,
    input wire [`SL_NUM_PORTS*`SL_REP_BANK_W-1:0] s_req_spare_idx,
    input wire [     `SL_NUM_PORTS*`SL_ROW_W-1:0] s_req_spare_row,
    input wire                                    s_scrub_valid,
    input wire                                    s_scrub_ready,
    input wire                                    s_scrub_sc,
    input wire [                  `SL_BANK_W-1:0] s_scrub_bank,
    input wire [                   `SL_ROW_W-1:0] s_scrub_row,
    input wire [                   `SL_COL_W-1:0] s_scrub_col,
    input wire [              `SL_REP_BANK_W-1:0] s_scrub_spare_idx,
    input wire [                   `SL_ROW_W-1:0] s_scrub_spare_row,

    input wire [               `SL_REP_RANKS-1:0] s_spare_valid,
    input wire [`SL_REP_RANKS*`SL_REP_BANK_W-1:0] s_spare_bank,
    input wire                                    s_spare_busy,
    input wire [              `SL_REP_RANK_W-1:0] s_spare_sel,
    input wire [                   `SL_ROW_W-1:0] s_copy_next_row,
    input wire [                   `SL_COL_W-1:0] s_copy_next_col,
    input wire                                    s_redir_valid,
    input wire                                    s_redir_sc,
    input wire [                  `SL_BANK_W-1:0] s_redir_bank,
    input wire [                   `SL_ROW_W-1:0] s_redir_row,
    input wire [             `SL_REP_PHASE_W-1:0] s_redir_phase,
    input wire [                  `SL_BANK_W-1:0] s_redir_dst_bank,
    input wire [                   `SL_ROW_W-1:0] s_redir_dst_row,
    input wire [                 `SL_REP_WIN-1:0] s_lock_valid,
    input wire [                 `SL_REP_WIN-1:0] s_lock_sc,
    input wire [      `SL_REP_WIN*`SL_BANK_W-1:0] s_lock_bank,
    input wire [       `SL_REP_WIN*`SL_ROW_W-1:0] s_lock_row,
    input wire [       `SL_REP_WIN*`SL_COL_W-1:0] s_lock_col,

    input wire [           `SL_NUM_SC-1:0] m_ins_valid,
    input wire [`SL_NUM_SC*`SL_BANK_W-1:0] m_ins_bank,
    input wire [ `SL_NUM_SC*`SL_ROW_W-1:0] m_ins_row,
    input wire [ `SL_NUM_SC*`SL_COL_W-1:0] m_ins_col
);

  localparam int NP = `SL_NUM_PORTS;
  localparam int NL = NP + 1;
  localparam int BW = `SL_BANK_W;
  localparam int RW = `SL_ROW_W;
  localparam int CW = `SL_COL_W;

  // The ports and then the scrubber, as one list of located lines
  logic [NL-1:0] valid;
  logic [NL-1:0] ready;
  logic [NL-1:0] sc;
  logic [BW-1:0] bank[NL];
  logic [RW-1:0] row[NL];
  logic [CW-1:0] col[NL];
  logic [4:0] spare_idx[NL];
  logic [RW-1:0] spare_row[NL];

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      valid[p] = s_req_valid[p];
      ready[p] = s_req_ready[p];
      sc[p] = s_req_sc[p];
      bank[p] = s_req_bank[p*BW+:BW];
      row[p] = s_req_row[p*RW+:RW];
      col[p] = s_req_col[p*CW+:CW];
      spare_idx[p] = s_req_spare_idx[p*5+:5];
      spare_row[p] = s_req_spare_row[p*RW+:RW];
    end
    valid[NP] = s_scrub_valid;
    ready[NP] = s_scrub_ready;
    sc[NP] = s_scrub_sc;
    bank[NP] = s_scrub_bank;
    row[NP] = s_scrub_row;
    col[NP] = s_scrub_col;
    spare_idx[NP] = s_scrub_spare_idx;
    spare_row[NP] = s_scrub_spare_row;
  end

  function automatic bit locked(input int p);
    for (int e = 0; e < `SL_REP_WIN; e++) begin
      if (s_lock_valid[e] && s_lock_sc[e] == sc[p] && s_lock_bank[e*BW+:BW] == bank[p] &&
          s_lock_row[e*RW+:RW] == row[p] && s_lock_col[e*CW+:CW] == col[p])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Physical location of a line from the redirect rules: the staging row of a PPR
  // row as far as its copy has gone, a lender's reserve for a spared bank where the
  // copy has passed, or the line itself
  function automatic logic [BW+RW-1:0] physical(input int p);
    int k;
    int lender;
    bit copied;
    bit passed;
    bit in_phase;
    // The copy pointer ends in the row after the last line, so the row counts too
    passed = row[p] < s_copy_next_row || (row[p] == s_copy_next_row && col[p] < s_copy_next_col);
    case (s_redir_phase)
      `SL_REP_PHASE_IN: in_phase = passed;
      `SL_REP_PHASE_HELD: in_phase = 1'b1;
      `SL_REP_PHASE_OUT: in_phase = !passed;
      default: in_phase = 1'b0;
    endcase
    if (s_redir_valid && s_redir_sc == sc[p] && s_redir_bank == bank[p] &&
        s_redir_row == row[p] && in_phase)
      return {s_redir_dst_bank, s_redir_dst_row};
    k = 2 * int'(sc[p]) + int'(bank[p][BW-1]);
    copied = !(s_spare_busy && int'(s_spare_sel) == k) || passed;
    if (s_spare_valid[k] && bank[p][4:0] == s_spare_bank[k*5+:5] && copied) begin
      lender = int'(spare_idx[p]) + ((spare_idx[p] >= s_spare_bank[k*5+:5]) ? 1 : 0);
      return {bank[p][BW-1], 5'(lender), spare_row[p]};
    end
    return {bank[p], row[p]};
  endfunction

  // Kept in a signal of its own, so that the assertion samples the lock of the
  // grant's cycle rather than the values after the edge
  logic [NL-1:0] is_locked;

  always_comb begin
    for (int p = 0; p < NL; p++) is_locked[p] = locked(p);
  end

  genvar g;
  generate
    for (g = 0; g < NL; g++) begin : g_line
      // A line in the copy window is never granted to a port or to the scrubber
      a_not_locked :
      assert property (@(posedge clk) disable iff (!rst_n) ready[g] |-> !is_locked[g]);

      // The insert carries the physical location of the granted line
      logic [BW+RW-1:0] expected;
      logic             expected_sc;
      logic [   CW-1:0] expected_col;
      always_ff @(posedge clk) begin
        expected <= physical(g);
        expected_sc <= sc[g];
        expected_col <= col[g];
      end

      a_redirect :
      assert property (@(posedge clk) disable iff (!rst_n)
          ready[g] |=> m_ins_valid[expected_sc] &&
          {m_ins_bank[expected_sc*BW+:BW], m_ins_row[expected_sc*RW+:RW]} == expected &&
          m_ins_col[expected_sc*CW+:CW] == expected_col);
    end
  endgenerate

endmodule
