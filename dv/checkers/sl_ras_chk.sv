// Bound checks of the reliability unit: event queue, error log and scrub handshake

`include "sl_defs.vh"

module sl_ras_chk #(
    parameter int QCNT_W = 3,
    parameter int OUT_W  = 9,
    parameter int DROP_W = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [              `SL_NUM_SC-1:0] s_err_valid,
    input logic [`SL_NUM_SC*`SL_ECC_RES_W-1:0] s_err_type,
    input logic [              `SL_NUM_SC-1:0] s_scrub_done,
    input logic [              `SL_NUM_SC-1:0] s_swb_drop,
    input logic                                m_scrub_valid,
    input logic                                m_scrub_ready,
    input logic                                m_scrub_sc,
    input logic [              `SL_BANK_W-1:0] m_scrub_bank,
    input logic [               `SL_ROW_W-1:0] m_scrub_row,
    input logic [               `SL_COL_W-1:0] m_scrub_col,
    input logic                                ev_ce,
    input logic                                ev_ue,
    input logic                                ev_misaddr,
    input logic                                ev_poison,
    input logic                                m_event_valid,
    input logic [           `SL_ECC_RES_W-1:0] m_event_type,
    input logic                                scrub_beyond,
    input logic                                scrub_reserve_on,
    input logic [               `SL_ROW_W-1:0] scrub_reserve_base,
    input logic                                ev_log_ovf,
    input logic                                ev_scrub_pass,
    input logic [        `SL_ERRLOG_CNT_W-1:0] log_count,
    input logic                                log_ovf,
    input logic                                log_pop,
    input logic [                  QCNT_W-1:0] queue_count,
    input logic                                queue_pop,
    input logic [                   OUT_W-1:0] scrub_out,
    input logic                                scrub_en,
    input logic [                  DROP_W-1:0] drop_count
);

  localparam int QUEUE_DEPTH = 4;
  localparam int OUT_MAX = 2 * `SL_RQ_DEPTH + 2;

  int   queue_next;
  logic log_full;
  logic pop_taken;

  assign queue_next = int'(queue_count) + int'(s_err_valid[0]) + int'(s_err_valid[1]) -
      int'(queue_pop);
  assign log_full = (log_count == `SL_ERRLOG_DEPTH);
  assign pop_taken = log_pop && (log_count != 0);

  // Decode events carry a bad result
  a_err_type0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_err_valid[0] |-> s_err_type[0+:`SL_ECC_RES_W] != `SL_ECC_OK);
  a_err_type1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_err_valid[1] |-> s_err_type[`SL_ECC_RES_W+:`SL_ECC_RES_W] != `SL_ECC_OK);

  // A scheduler decodes at most one line every second cycle
  a_err_spacing0 :
  assert property (@(posedge clk) disable iff (!rst_n) s_err_valid[0] |=> !s_err_valid[0]);
  a_err_spacing1 :
  assert property (@(posedge clk) disable iff (!rst_n) s_err_valid[1] |=> !s_err_valid[1]);

  // The event queue never overflows, so no event goes uncounted
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_next <= QUEUE_DEPTH);

  // With one event per subchannel every second cycle, two entries are enough
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 2);

  // One event per cycle towards the counters
  a_event_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ev_ce, ev_ue, ev_misaddr, ev_poison}
  ));

  // The repair unit sees every counted event, with its type, and nothing else
  a_event_repair :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_event_valid == (ev_ce | ev_ue | ev_misaddr | ev_poison));
  a_event_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_event_valid |-> (ev_ce && m_event_type == `SL_ECC_CE) ||
      (ev_ue && m_event_type == `SL_ECC_UE) || (ev_misaddr && m_event_type == `SL_ECC_MISADDR) ||
      (ev_poison && m_event_type == `SL_ECC_POISON));

  // No scrub read is offered in the spare reserve, except in the two cycles in which
  // a map written while the controller is disabled reaches the walk
  a_scrub_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) m_scrub_valid && scrub_reserve_on && $stable(
      scrub_reserve_base
  ) && $past(
      $stable(scrub_reserve_base)
  ) && $past(
      $stable(scrub_reserve_base), 2
  ) |-> m_scrub_row < scrub_reserve_base);

  // Log count in range
  a_log_count :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= `SL_ERRLOG_DEPTH);

  // Every push is stored or reported as an overflow
  a_push_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop && !(log_full && !log_pop) |=> !ev_log_ovf &&
      int'(log_count) == int'($past(
      log_count
  )) + 1 - int'($past(
      pop_taken
  )));
  a_push_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop && log_full && !log_pop |=> ev_log_ovf && log_ovf &&
      log_count == `SL_ERRLOG_DEPTH);
  a_ovf_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ev_log_ovf |-> $past(queue_pop) && log_ovf);

  // Scrub request stable until granted, unless the scrubber was switched off or a new
  // map left the walk beyond its last row
  a_scrub_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_scrub_valid && !m_scrub_ready && scrub_en && !scrub_beyond |=> m_scrub_valid && $stable(
      {m_scrub_sc, m_scrub_bank, m_scrub_row, m_scrub_col}
  ));

  // Nothing offered once the scrubber is off, and a pass ends with every read back
  a_scrub_off :
  assert property (@(posedge clk) disable iff (!rst_n) !scrub_en |=> !m_scrub_valid);
  a_pass_drained :
  assert property (@(posedge clk) disable iff (!rst_n) ev_scrub_pass |-> $past(scrub_out) == 0);

  // Scrub completions only for reads handed out, and no count overflow
  a_scrub_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(s_scrub_done[0]) + int'(s_scrub_done[1]) <= int'(scrub_out));
  a_scrub_out :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_out <= OUT_MAX);

  // Dropped write-backs waiting for their pulse
  a_drop_room :
  assert property (@(posedge clk) disable iff (!rst_n) int'(drop_count) + 2 < (1 << DROP_W));

endmodule
