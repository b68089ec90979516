// Functional coverage of the repair unit and of the copy writes of the schedulers

`include "sl_defs.vh"

module sl_repair_cov (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pop,
    input logic                       head_auto,
    input logic                       head_kind,
    input logic                       refused_now,
    input logic [  `SL_REP_OUT_W-1:0] refuse,
    input logic                       finish,
    input logic [  `SL_REP_OUT_W-1:0] outcome,
    input logic [`SL_REP_STATE_W-1:0] state,
    input logic [    `SL_REP_WIN-1:0] lock_valid,
    input logic                       sw_drop,
    input logic                       auto_drop,
    input logic                       ev_dev,
    input logic                       copy_dec,
    input logic                       copy_fwd_now,
    input logic                       copy_fwd_late,
    input logic                       copy_write,
    input logic                       copy_poison
);

  typedef enum int {
    REQ_NONE,
    REQ_SW_PPR,
    REQ_SW_SPARE,
    REQ_AUTO_PPR,
    REQ_AUTO_SPARE
  } request_e;

  typedef enum int {
    EVENT_NONE,
    DROP_SW,
    DROP_AUTO,
    DEVICE_FAIL
  } repair_event_e;

  typedef enum int {
    WRITE_NONE,
    WRITE_AT_DECODE,
    WRITE_AT_FORWARD,
    WRITE_AT_FORWARD_AFTER_DECODE,
    WRITE_POISONED
  } copy_write_e;

  // Requests at the head of the FIFO, one per pop
  covergroup cg_repair_req with function sample (request_e request);
    cp_request: coverpoint request {
      bins sw_ppr = {REQ_SW_PPR};
      bins sw_spare = {REQ_SW_SPARE};
      bins auto_ppr = {REQ_AUTO_PPR};
      bins auto_spare = {REQ_AUTO_SPARE};
    }
  endgroup

  // Refusals at the head and the debit refusal at the end of a PPR
  covergroup cg_repair_refuse with function sample (logic [`SL_REP_OUT_W-1:0] reason);
    cp_reason: coverpoint reason {
      bins no_reserve = {`SL_REP_OUT_NO_RESERVE};
      bins spared_rank = {`SL_REP_OUT_SPARED_RANK};
      bins no_resource = {`SL_REP_OUT_NO_RESOURCE};
      bins debit = {`SL_REP_OUT_DEBIT};
      bins window = {`SL_REP_OUT_WINDOW};
      bins rank_taken = {`SL_REP_OUT_RANK_TAKEN};
      bins range = {`SL_REP_OUT_RANGE};
    }
  endgroup

  // States on entry
  covergroup cg_repair_state with function sample (logic [`SL_REP_STATE_W-1:0] entered);
    cp_state: coverpoint entered {
      bins copy_in = {`SL_REP_STATE_COPY_IN};
      bins wait_window = {`SL_REP_STATE_WAIT_WINDOW};
      bins quiesce = {`SL_REP_STATE_QUIESCE};
      bins ppr_sequence = {`SL_REP_STATE_SEQUENCE};
      bins copy_out = {`SL_REP_STATE_COPY_OUT};
      bins spare_copy = {`SL_REP_STATE_SPARE_COPY};
    }
  endgroup

  // Lines of the copy window in flight, on each change
  covergroup cg_repair_window with function sample (int lines);
    cp_lines: coverpoint lines {bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};}
  endgroup

  covergroup cg_repair_event with function sample (repair_event_e event_kind);
    cp_event: coverpoint event_kind {
      bins fifo_full_sw_drop = {DROP_SW};
      bins fifo_full_auto_drop = {DROP_AUTO};
      bins device_fail = {DEVICE_FAIL};
    }
  endgroup

  // Copy writes placed by a scheduler
  covergroup cg_copy_write with function sample (copy_write_e write_kind);
    cp_write: coverpoint write_kind {
      bins at_decode = {WRITE_AT_DECODE};
      bins at_forward = {WRITE_AT_FORWARD};
      bins at_forward_after_decode = {WRITE_AT_FORWARD_AFTER_DECODE};
      bins poisoned = {WRITE_POISONED};
    }
  endgroup

  cg_repair_req                          req_cg = new;
  cg_repair_refuse                       refuse_cg = new;
  cg_repair_state                        state_cg = new;
  cg_repair_window                       window_cg = new;
  cg_repair_event                        event_cg = new;
  cg_copy_write                          copy_write_cg = new;

  // Last state and window, for the changes
  logic            [`SL_REP_STATE_W-1:0] state_last;
  logic            [    `SL_REP_WIN-1:0] lock_last;
  logic                                  started;

  // Every group is sampled once after reset with a value of no bin. A group whose
  // sample calls are all tied off, as on the other side's bind, otherwise keeps
  // uninitialized counts in the Verilator build, which read as hits.
  always @(posedge clk) begin
    if (rst_n && !started) begin
      req_cg.sample(REQ_NONE);
      refuse_cg.sample(`SL_REP_OUT_DONE);
      state_cg.sample(`SL_REP_STATE_IDLE);
      window_cg.sample(0);
      event_cg.sample(EVENT_NONE);
      copy_write_cg.sample(WRITE_NONE);
    end
    started <= rst_n;
  end

  always @(posedge clk) begin
    state_last <= state;
    lock_last  <= lock_valid;
    if (!rst_n) begin
      state_last <= `SL_REP_STATE_IDLE;
      lock_last  <= '0;
    end else begin
      if (pop) begin
        case ({
          head_auto, head_kind
        })
          {1'b0, `SL_REP_KIND_PPR} :   req_cg.sample(REQ_SW_PPR);
          {1'b0, `SL_REP_KIND_SPARE} : req_cg.sample(REQ_SW_SPARE);
          {1'b1, `SL_REP_KIND_PPR} :   req_cg.sample(REQ_AUTO_PPR);
          default:                     req_cg.sample(REQ_AUTO_SPARE);
        endcase
      end
      if (refused_now) refuse_cg.sample(refuse);
      if (finish && outcome != `SL_REP_OUT_DONE) refuse_cg.sample(outcome);
      if (state != state_last) state_cg.sample(state);
      if (lock_valid != lock_last && lock_valid != '0) window_cg.sample($countones(lock_valid));
      if (sw_drop) event_cg.sample(DROP_SW);
      if (auto_drop) event_cg.sample(DROP_AUTO);
      if (ev_dev) event_cg.sample(DEVICE_FAIL);
      if (copy_dec) copy_write_cg.sample(WRITE_AT_DECODE);
      if (copy_fwd_now) copy_write_cg.sample(WRITE_AT_FORWARD);
      if (copy_fwd_late) copy_write_cg.sample(WRITE_AT_FORWARD_AFTER_DECODE);
      if (copy_write && copy_poison) copy_write_cg.sample(WRITE_POISONED);
    end
  end

endmodule

// The repair side, with the copy write inputs tied off
bind sl_repair sl_repair_cov u_repair_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .pop          (pop),
    .head_auto    (head_auto),
    .head_kind    (head_kind),
    .refused_now  (refused_now),
    .refuse       (refuse),
    .finish       (finish),
    .outcome      (outcome),
    .state        (state_reg),
    .lock_valid   (m_lock_valid),
    .sw_drop      (sw_drop),
    .auto_drop    (auto_drop),
    .ev_dev       (ev_dev),
    .copy_dec     (1'b0),
    .copy_fwd_now (1'b0),
    .copy_fwd_late(1'b0),
    .copy_write   (1'b0),
    .copy_poison  (1'b0)
);

// The copy writes of each scheduler, with the repair inputs tied off
bind sl_sched sl_repair_cov u_repair_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .pop          (1'b0),
    .head_auto    (1'b0),
    .head_kind    (1'b0),
    .refused_now  (1'b0),
    .refuse       (`SL_REP_OUT_DONE),
    .finish       (1'b0),
    .outcome      (`SL_REP_OUT_DONE),
    .state        (`SL_REP_STATE_IDLE),
    .lock_valid   ({`SL_REP_WIN{1'b0}}),
    .sw_drop      (1'b0),
    .auto_drop    (1'b0),
    .ev_dev       (1'b0),
    .copy_dec     (copy_dec),
    .copy_fwd_now (copy_fwd_now),
    .copy_fwd_late(cfwd_valid_reg),
    .copy_write   (cp_ins),
    .copy_poison  (cp_poison)
);
