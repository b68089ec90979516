// Bound checker of sl_csr: APB4 protocol, wait states, pulses and event counts

`include "sl_defs.vh"

module sl_csr_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_apb_psel,
    input wire                      s_apb_penable,
    input wire                      s_apb_pwrite,
    input wire [`SL_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`SL_APB_DATA_W-1:0] s_apb_pwdata,
    input wire                      s_apb_pready,
    input wire                      s_apb_pslverr,
    input wire                      init_start,
    input wire                      log_pop,
    input wire                      log_ovf_clr,
    input wire                      ev_ce,
    input wire                      ev_ue,
    input wire                      ev_misaddr,
    input wire                      ev_swb_drop,
    input wire [    `SL_NUM_SC-1:0] ev_rd_unexp,
    input wire [     `SL_CNT_W-1:0] ce_cnt_reg,
    input wire [     `SL_CNT_W-1:0] ue_cnt_reg,
    input wire [     `SL_CNT_W-1:0] misaddr_cnt_reg,
    input wire [     `SL_CNT_W-1:0] rd_unexp_cnt_reg,
    input wire [     `SL_CNT_W-1:0] swb_drop_cnt_reg,
    input wire                      ctrl_enable,
    input wire                      rep_req_valid,
    input wire                      rep_spare_wr,
    input wire                      rep_ppr_res_wr,
    input wire                      ev_poison,
    input wire [     `SL_CNT_W-1:0] poison_cnt_reg
);

  // Requester side of APB4
  a_penable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_apb_penable
  ) |-> $past(
      s_apb_psel
  ) && !$past(
      s_apb_penable
  ))
  else $error("sl_csr: penable without a setup cycle");

  a_penable_needs_psel :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel)
  else $error("sl_csr: penable without psel");

  // A requester reset with the block may drop its transfer at the edge that
  // samples rst_n low. The unit's reset is registered one edge later, so a
  // dropped or changed transfer fails only when no reset follows.
  a_hold_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !(s_apb_penable && s_apb_pready) ##1 !(s_apb_psel && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && (!s_apb_pwrite || $stable(
      s_apb_pwdata
  ))) |=> !rst_n)
  else $error("sl_csr: transfer dropped or changed before pready");

  // Completer side: writes take no wait state, reads exactly one
  a_ready_only_in_access :
  assert property (@(posedge clk) s_apb_pready |-> s_apb_psel && s_apb_penable && rst_n)
  else $error("sl_csr: pready outside an access phase or during reset");

  a_write_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && s_apb_pwrite |-> s_apb_pready)
  else $error("sl_csr: write access not ready in its first cycle");

  // A read that its requester drops is judged by a_hold_until_ready
  a_read_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_apb_penable
  ) && !s_apb_pwrite |-> !s_apb_pready ##1 (s_apb_pready || !s_apb_psel))
  else $error("sl_csr: read not ready in exactly its second access cycle");

  a_slverr_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready)
  else $error("sl_csr: pslverr without pready");

  // Single-cycle pulses
  a_init_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) init_start |=> !init_start)
  else $error("sl_csr: init_start longer than one cycle");

  a_log_pop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) log_pop |=> !log_pop)
  else $error("sl_csr: log_pop longer than one cycle");

  a_ovf_clr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) log_ovf_clr |=> !log_ovf_clr)
  else $error("sl_csr: log_ovf_clr longer than one cycle");

  // One count per event pulse
  a_ce_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ce_cnt_reg == $past(
      ce_cnt_reg
  ) + $past(
      {31'd0, ev_ce}
  ))
  else $error("sl_csr: CE count does not follow ev_ce");

  a_ue_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ue_cnt_reg == $past(
      ue_cnt_reg
  ) + $past(
      {31'd0, ev_ue}
  ))
  else $error("sl_csr: UE count does not follow ev_ue");

  a_misaddr_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> misaddr_cnt_reg == $past(
      misaddr_cnt_reg
  ) + $past(
      {31'd0, ev_misaddr}
  ))
  else $error("sl_csr: MISADDR count does not follow ev_misaddr");

  a_swb_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> swb_drop_cnt_reg == $past(
      swb_drop_cnt_reg
  ) + $past(
      {31'd0, ev_swb_drop}
  ))
  else $error("sl_csr: write-back drop count does not follow ev_swb_drop");

  a_rd_unexp_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> rd_unexp_cnt_reg == $past(
      rd_unexp_cnt_reg
  ) + $past(
      {31'd0, ev_rd_unexp[0]}
  ) + $past(
      {31'd0, ev_rd_unexp[1]}
  ))
  else $error("sl_csr: RD_UNEXP count does not follow ev_rd_unexp");

  a_poison_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> poison_cnt_reg == $past(
      poison_cnt_reg
  ) + $past(
      {31'd0, ev_poison}
  ))
  else $error("sl_csr: POISON count does not follow ev_poison");

  // Writes passed on to the repair unit, one pulse per accepted write
  a_rep_write_after_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_req_valid || rep_spare_wr || rep_ppr_res_wr |->
      $past(
      s_apb_psel && s_apb_penable && s_apb_pwrite && !s_apb_pslverr
  ))
  else $error("sl_csr: repair write pulse without an accepted write");

  a_rep_write_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rep_req_valid, rep_spare_wr, rep_ppr_res_wr}
  ))
  else $error("sl_csr: two repair write pulses in one cycle");

  a_rep_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_req_valid || rep_spare_wr || rep_ppr_res_wr |=>
      !(rep_req_valid || rep_spare_wr || rep_ppr_res_wr))
  else $error("sl_csr: repair write pulse longer than one cycle");

  a_spare_write_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) rep_spare_wr |-> !$past(ctrl_enable))
  else $error("sl_csr: REP_SPARE written while enabled");

endmodule
