// Unit testbench for sl_ras: decode events, error log, write-back drops and the scrub walk
`timescale 1ns / 1ps
`include "sl_defs.vh"

module tb_sl_ras;

  localparam int WATCHDOG = 3000000;
  // Cycles from an input event to its pulse, and from a drop to its pulse
  localparam int EVENT_LAT_MAX = 6;
  localparam int DROP_LAT_MAX = 10;
  localparam int LOG_DEPTH = `SL_ERRLOG_DEPTH;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  `include "sl_unit_report.svh"

  // Unit ports
  logic [`SL_NUM_SC-1:0] err_valid;
  logic [`SL_NUM_SC*`SL_ECC_RES_W-1:0] err_type;
  logic [`SL_NUM_SC*`SL_PORT_W-1:0] err_port;
  logic [`SL_NUM_SC-1:0] err_retry;
  logic [`SL_NUM_SC-1:0] err_final;
  logic [`SL_NUM_SC*`SL_FOLD_W-1:0] err_fold;
  logic [`SL_NUM_SC*`SL_ERR_SYND_W-1:0] err_synd;
  logic [`SL_NUM_SC-1:0] scrub_done;
  logic [`SL_NUM_SC-1:0] swb_drop;
  logic scrub_valid, scrub_ready, scrub_sc;
  logic [`SL_BANK_W-1:0] scrub_bank;
  logic [`SL_ROW_W-1:0] scrub_row;
  logic [`SL_COL_W-1:0] scrub_col;
  logic [`SL_REP_BANK_W-1:0] scrub_spare_idx;
  logic [`SL_ROW_W-1:0] scrub_spare_row;
  logic event_valid, event_sc, event_final;
  logic [`SL_ECC_RES_W-1:0] event_type;
  logic [`SL_PORT_W-1:0] event_port;
  logic [`SL_FOLD_W-1:0] event_fold;
  logic [`SL_REP_DEV_W-1:0] event_dev;

  // Device of a located codeword position (interface specification, Codeword positions)
  function automatic logic [`SL_REP_DEV_W-1:0] device_of(input logic [3:0] pos);
    if (pos < 2) return pos + 4'd8;
    if (pos < 10) return pos - 4'd2;
    return pos;
  endfunction
  logic ev_ce, ev_ue, ev_misaddr, ev_poison, ev_log_ovf, ev_scrub_pass, ev_swb_drop;
  logic [`SL_ERRLOG_CNT_W-1:0] log_count;
  logic log_ovf, log_pop, log_ovf_clr;
  logic [31:0] log_info, log_addr, log_synd;
  logic [31:0] cfg_ras, cfg_scrub_interval, cfg_map_cfg;

  sl_ras dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_err_valid       (err_valid),
      .s_err_type        (err_type),
      .s_err_port        (err_port),
      .s_err_retry       (err_retry),
      .s_err_final       (err_final),
      .s_err_fold        (err_fold),
      .s_err_synd        (err_synd),
      .s_scrub_done      (scrub_done),
      .s_swb_drop        (swb_drop),
      .m_scrub_valid     (scrub_valid),
      .m_scrub_ready     (scrub_ready),
      .m_scrub_sc        (scrub_sc),
      .m_scrub_bank      (scrub_bank),
      .m_scrub_row       (scrub_row),
      .m_scrub_col       (scrub_col),
      .m_scrub_spare_idx (scrub_spare_idx),
      .m_scrub_spare_row (scrub_spare_row),
      .m_event_valid     (event_valid),
      .m_event_type      (event_type),
      .m_event_port      (event_port),
      .m_event_sc        (event_sc),
      .m_event_final     (event_final),
      .m_event_fold      (event_fold),
      .m_event_dev       (event_dev),
      .ev_ce             (ev_ce),
      .ev_ue             (ev_ue),
      .ev_misaddr        (ev_misaddr),
      .ev_poison         (ev_poison),
      .ev_log_ovf        (ev_log_ovf),
      .ev_scrub_pass     (ev_scrub_pass),
      .ev_swb_drop       (ev_swb_drop),
      .log_count         (log_count),
      .log_ovf           (log_ovf),
      .log_info          (log_info),
      .log_addr          (log_addr),
      .log_synd          (log_synd),
      .log_pop           (log_pop),
      .log_ovf_clr       (log_ovf_clr),
      .cfg_ras           (cfg_ras),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_map_cfg       (cfg_map_cfg)
  );

  // Decode event as the error log keeps it
  typedef struct packed {
    logic [2:0]  kind;
    logic [2:0]  port;
    logic        sc;
    logic        retry;
    logic        final_decode;
    logic [30:0] fold;
    logic [31:0] synd;
  } record_t;

  typedef struct {
    int arrival;
    record_t rec;
  } event_t;

  int now = 0;

  // -------------------------------------------------------------------------
  // Stimulus knobs, set per test
  // -------------------------------------------------------------------------
  int event_pct = 0;  // chance per subchannel and cycle of a decode event
  bit event_max_rate = 0;  // both subchannels every second cycle
  int pop_pct = 0;
  int clr_pct = 0;
  int drop_pct = 0;
  int ready_pct = 100;
  // Poisoned results, the final flag and the spare reserve, only with +repair
  bit repair_mode = 0;
  int reserve = 0;
  int count_poison = 0;
  int count_reserve_offers = 0;
  // While set, the walk is only checked to stay out of the reserve
  bit loose = 0;
  int loose_from = 0;
  int count_loose_offers = 0;
  int done_lat_max = 8;

  // -------------------------------------------------------------------------
  // Reference model: events and log
  // -------------------------------------------------------------------------
  event_t expected_events[$];
  record_t model_log[$];
  bit model_ovf;
  bit pop_last;  // log_pop and log_ovf_clr driven in the previous cycle
  bit clr_last;
  bit [`SL_NUM_SC-1:0] event_last;
  int count_events, count_drops_log, count_pop_push, count_pop_full, count_clr_drop;
  int count_pop_empty_push, count_both;

  function automatic logic [31:0] info_word(record_t rec);
    logic [31:0] word;
    word = '0;
    word[`SL_ERRLOG_INFO_TYPE] = rec.kind;
    word[`SL_ERRLOG_INFO_PORT] = rec.port;
    word[`SL_ERRLOG_INFO_SC] = rec.sc;
    word[`SL_ERRLOG_INFO_RETRY] = rec.retry;
    return word;
  endfunction

  // The log after the previous cycle's pop, then this cycle's pushed record
  task automatic check_events();
    int pulses;
    bit pushed;
    bit drop;
    record_t rec;
    pulses = int'(ev_ce) + int'(ev_ue) + int'(ev_misaddr) + int'(ev_poison);
    check(event_valid === (pulses != 0), "repair event without its pulse, or a pulse without it");
    check(pulses <= 1, "more than one decode pulse in a cycle");
    if (pop_last && model_log.size() != 0) begin
      void'(model_log.pop_front());
      if (pulses != 0 && model_log.size() == LOG_DEPTH - 1) count_pop_full++;
      if (pulses != 0) count_pop_push++;
    end else if (pop_last && pulses != 0) begin
      count_pop_empty_push++;
    end
    pushed = 0;
    drop   = 0;
    if (pulses != 0) begin
      if (expected_events.size() == 0) begin
        fail("decode pulse with no event pending");
      end else begin
        rec = expected_events[0].rec;
        void'(expected_events.pop_front());
        checks++;
        if (ev_ce !== (rec.kind == `SL_ECC_CE) || ev_ue !== (rec.kind == `SL_ECC_UE) ||
            ev_misaddr !== (rec.kind == `SL_ECC_MISADDR) || ev_poison !== (rec.kind == `SL_ECC_POISON))
          fail($sformatf(
               "pulse ce %b ue %b misaddr %b poison %b, expected type %0d",
               ev_ce,
               ev_ue,
               ev_misaddr,
               ev_poison,
               rec.kind
               ));
        if (rec.kind == `SL_ECC_POISON) count_poison++;
        // The repair unit gets the same event with its location and device
        checks++;
        if ({event_type, event_port, event_sc, event_final, event_fold, event_dev} !==
            {rec.kind, rec.port, rec.sc, rec.final_decode, rec.fold, device_of(
                rec.synd[27:24]
            )})
          fail($sformatf(
               "repair event type %0d port %0d sc %0d final %0d fold %h dev %0d, expected %0d %0d %0d %0d %h %0d",
               event_type,
               event_port,
               event_sc,
               event_final,
               event_fold,
               event_dev,
               rec.kind,
               rec.port,
               rec.sc,
               rec.final_decode,
               rec.fold,
               device_of(
                   rec.synd[27:24]
               )
               ));
        if (model_log.size() < LOG_DEPTH) begin
          model_log.push_back(rec);
          pushed = 1;
        end else begin
          drop = 1;
          count_drops_log++;
          if (clr_last) count_clr_drop++;
        end
      end
    end
    if (expected_events.size() != 0)
      check(now - expected_events[0].arrival <= EVENT_LAT_MAX, $sformatf(
            "event of cycle %0d not reported by cycle %0d", expected_events[0].arrival, now));
    check(ev_log_ovf === drop, $sformatf("ev_log_ovf %b, expected %b", ev_log_ovf, drop));
    model_ovf = (model_ovf && !clr_last) || drop;
    check(log_ovf === model_ovf, $sformatf("OVF %b, expected %b", log_ovf, model_ovf));
    check(log_count === model_log.size(), $sformatf(
          "COUNT %0d, expected %0d", log_count, model_log.size()));
    if (model_log.size() == 0) begin
      check(log_info === 0 && log_addr === 0 && log_synd === 0, "empty log shows a record");
    end else begin
      rec = model_log[0];
      check(log_info === info_word(rec), $sformatf("INFO %h, expected %h", log_info, info_word(rec)
            ));
      check(log_addr === {1'b0, rec.fold}, $sformatf(
            "ADDR %h, expected %h", log_addr, {1'b0, rec.fold}));
      check(log_synd === rec.synd, $sformatf("SYND %h, expected %h", log_synd, rec.synd));
    end
  endtask

  function automatic record_t random_record(bit sc);
    record_t rec;
    rec.kind  = 3'($urandom_range(1, 3));
    rec.port  = 3'($urandom_range(0, 6));
    rec.sc    = sc;
    rec.retry = 1'($urandom_range(0, 1));
    rec.final_decode = 1'b0;
    if (repair_mode) begin
      if ($urandom_range(0, 3) == 0) rec.kind = `SL_ECC_POISON;
      rec.port = 3'($urandom_range(0, 7));
      rec.final_decode = 1'($urandom_range(0, 1));
    end
    rec.fold = 31'($urandom);
    rec.synd = $urandom;
    return rec;
  endfunction

  task automatic drive_event(bit sc, record_t rec);
    event_t ev;
    err_valid[sc] = 1;
    err_type[sc*3+:3] = rec.kind;
    err_port[sc*3+:3] = rec.port;
    err_retry[sc] = rec.retry;
    err_final[sc] = rec.final_decode;
    err_fold[sc*31+:31] = rec.fold;
    err_synd[sc*32+:32] = rec.synd;
    ev.arrival = now;
    ev.rec = rec;
    expected_events.push_back(ev);
    count_events++;
  endtask

  // A scheduler reports at most one decode event every second cycle
  task automatic drive_events();
    bit fire[2];
    for (int sc = 0; sc < 2; sc++) begin
      if (event_max_rate) fire[sc] = !event_last[sc];
      else fire[sc] = !event_last[sc] && ($urandom_range(0, 99) < event_pct);
    end
    if (fire[0] && fire[1]) count_both++;
    for (int sc = 0; sc < 2; sc++) begin
      if (fire[sc]) drive_event(1'(sc), random_record(1'(sc)));
      event_last[sc] = fire[sc];
    end
    log_pop = ($urandom_range(0, 99) < pop_pct);
    log_ovf_clr = ($urandom_range(0, 99) < clr_pct);
  endtask

  // -------------------------------------------------------------------------
  // Reference model: dropped write-backs, one pulse each within a bound
  // -------------------------------------------------------------------------
  int drop_cycles[$];
  int count_swb;

  task automatic check_drops();
    if (ev_swb_drop) begin
      checks++;
      if (drop_cycles.size() == 0) fail("write-back drop pulse with no drop");
      else if (drop_cycles[0] >= now - 1) fail("write-back drop pulse before its drop");
      else void'(drop_cycles.pop_front());
    end
    if (drop_cycles.size() != 0)
      check(now - drop_cycles[0] <= DROP_LAT_MAX, $sformatf(
            "drop of cycle %0d not reported by cycle %0d", drop_cycles[0], now));
  endtask

  task automatic drive_drops();
    for (int sc = 0; sc < 2; sc++) begin
      swb_drop[sc] = ($urandom_range(0, 99) < drop_pct);
      if (swb_drop[sc]) begin
        drop_cycles.push_back(now);
        count_swb++;
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Reference model: scrub walk
  // -------------------------------------------------------------------------
  typedef enum {
    WALK_OFF,
    WALK_ON,
    WALK_DRAIN
  } walk_t;

  bit scrub_en;  // RAS_CFG.SCRUB_EN as driven this cycle
  bit en_seen;  // the scrubber acts on the value of the previous cycle
  bit en_seen_last;
  int interval;  // SCRUB_INTERVAL as driven
  int interval_seen;
  int row_bits;
  bit rank_en;
  walk_t walk;
  longint line_index;
  longint pass_lines;
  int offer_at;
  int next_due;  // earliest next offer after the last grant
  int pass_at;
  bit drained_at_start;
  bit offered_last;
  bit granted_last;
  logic [31:0] offered_fields;
  int inflight;
  int done_at[2][$];
  int count_grants, count_passes, count_lines_checked, count_restarts;

  // The reserve is the top 2^(ROW_BITS - RESERVE) rows, RESERVE above 5 counting as 5
  function automatic int reserve_rows();
    if (reserve == 0 || row_bits < 5 || row_bits > 18) return 0;
    return 1 << (row_bits - ((reserve > 5) ? 5 : reserve));
  endfunction

  function automatic longint lines_per_pass();
    return longint'((1 << row_bits) - reserve_rows()) << (int'(rank_en) + 13);
  endfunction

  // Line i of a pass: subchannel, column, bank, bank group, rank, row from the bottom bit up
  function automatic logic [31:0] line_fields(longint i);
    logic sc;
    logic [6:0] col;
    logic [1:0] ba;
    logic [2:0] bg;
    logic rank;
    logic [17:0] row;
    sc   = i[0];
    col  = i[7:1];
    ba   = i[9:8];
    bg   = i[12:10];
    rank = rank_en ? i[13] : 1'b0;
    row  = rank_en ? i[31:14] : i[30:13];
    return {sc, rank, bg, ba, row, col};
  endfunction

  function automatic string fields_text(logic [31:0] f);
    return $sformatf("sc %0d bank %0d row %0d col %0d", f[31], f[30:25], f[24:7], f[6:0]);
  endfunction

  function automatic int max_int(int a, int b);
    return a > b ? a : b;
  endfunction

  task automatic check_scrub();
    logic [31:0] got;
    bit want_valid;
    bit want_pass;
    got = {scrub_sc, scrub_bank, scrub_row, scrub_col};
    if (loose) begin
      if (scrub_valid && now >= loose_from) begin
        count_loose_offers++;
        check(scrub_row < 18'((1 << row_bits) - reserve_rows()), $sformatf(
              "scrub offers row %h of the reserve", scrub_row));
      end
      return;
    end
    want_valid = (walk == WALK_ON) && (now >= offer_at);
    want_pass  = (pass_at == now);
    check(scrub_valid === want_valid, $sformatf(
          "scrub valid %b, expected %b (offer due at %0d)", scrub_valid, want_valid, offer_at));
    check(ev_scrub_pass === want_pass, $sformatf(
          "pass pulse %b, expected %b", ev_scrub_pass, want_pass));
    if (ev_scrub_pass && want_pass) count_passes++;
    if (scrub_valid && want_valid && reserve_rows() != 0) begin
      // Lender index and reserve row of the offered line
      int shift;
      logic [17:0] share_mask;
      logic [17:0] base;
      shift = row_bits - 5;
      share_mask = (18'd1 << shift) - 1;
      base = ((18'd1 << row_bits) - 1) & ~18'((1 << row_bits) - reserve_rows() - 1);
      base = 18'((1 << row_bits) - reserve_rows());
      checks++;
      count_reserve_offers++;
      if (scrub_spare_idx !== 5'(scrub_row >> shift) ||
          scrub_spare_row !== (base | (scrub_row & share_mask)))
        fail($sformatf(
             "row %h gives spare index %0d row %h, expected %0d %h",
             scrub_row,
             scrub_spare_idx,
             scrub_spare_row,
             scrub_row >> shift,
             base | (scrub_row & share_mask)
             ));
      check(scrub_row < base, "scrub line in the reserve");
    end
    if (scrub_valid && want_valid) begin
      checks++;
      if (got !== line_fields(line_index))
        fail($sformatf(
             "scrub offers %s, expected line %0d: %s",
             fields_text(
                 got
             ),
             line_index,
             fields_text(
                 line_fields(line_index)
             )
             ));
      count_lines_checked++;
    end
    if (offered_last && !granted_last && scrub_valid)
      check(got === offered_fields, "scrub request changed before its grant");
  endtask

  // Completions come back one per subchannel and cycle, in grant order per subchannel
  task automatic drive_done();
    for (int sc = 0; sc < 2; sc++) begin
      scrub_done[sc] = (done_at[sc].size() != 0) && (done_at[sc][0] <= now);
      if (scrub_done[sc]) begin
        void'(done_at[sc].pop_front());
        inflight--;
      end
    end
  endtask

  // The model's state for the next cycle, from this cycle's inputs
  task automatic advance_scrub();
    bit grant;
    int lat;
    int sc;
    grant = scrub_valid && scrub_ready;
    offered_last = scrub_valid;
    granted_last = grant;
    offered_fields = {scrub_sc, scrub_bank, scrub_row, scrub_col};
    if (grant) begin
      count_grants++;
      sc  = scrub_sc;
      lat = $urandom_range(1, done_lat_max);
      if (done_at[sc].size() != 0) lat = max_int(now + lat, done_at[sc][$] + 1) - now;
      done_at[sc].push_back(now + lat);
      inflight++;
    end
    // The completions driven this cycle are already out of the in-flight count, so
    // the drained test sees the count of the cycle's start: reads granted before
    // this cycle minus completions before this cycle
    if (loose) begin
      walk = WALK_OFF;
    end else if (!en_seen) begin
      walk = WALK_OFF;
    end else if (!en_seen_last) begin
      walk = WALK_ON;
      line_index = 0;
      pass_lines = lines_per_pass();
      offer_at = now + 1;
      count_restarts++;
    end else if (walk == WALK_ON && grant) begin
      next_due = now + max_int(interval_seen, 1);
      line_index++;
      if (line_index == pass_lines) walk = WALK_DRAIN;
      else offer_at = next_due;
    end else if (walk == WALK_DRAIN && drained_at_start) begin
      walk = WALK_ON;
      line_index = 0;
      pass_at = now + 1;
      offer_at = max_int(now + 1, next_due);
    end
    drained_at_start = (inflight == 0);
    en_seen_last = en_seen;
    en_seen = scrub_en;
    interval_seen = interval;
  endtask

  task automatic drive_cfg();
    cfg_ras = 32'h5;
    cfg_ras[`SL_RAS_CFG_SCRUB_EN] = scrub_en;
    cfg_scrub_interval = interval;
    cfg_map_cfg = '0;
    cfg_map_cfg[`SL_MAP_CFG_ROW_BITS] = 5'(row_bits);
    cfg_map_cfg[`SL_MAP_CFG_RANK_EN] = rank_en;
    cfg_map_cfg[`SL_MAP_CFG_RESERVE] = 3'(reserve);
  endtask

  // -------------------------------------------------------------------------
  // Cycle loop
  // -------------------------------------------------------------------------
  task automatic drive_idle();
    err_valid = 0;
    err_type = 6'($urandom);
    err_final = 2'($urandom);
    err_port = 6'($urandom);
    err_retry = 2'($urandom);
    err_fold = 62'({$urandom, $urandom});
    err_synd = {$urandom, $urandom};
    swb_drop = 0;
    scrub_done = 0;
    log_pop = 0;
    log_ovf_clr = 0;
    scrub_ready = 0;
  endtask

  task automatic step();
    pop_last = log_pop;
    clr_last = log_ovf_clr;
    @(posedge clk);
    #0.1;
    now++;
    drive_idle();
    if (rst_n) begin
      check_events();
      check_drops();
      check_scrub();
      drive_events();
      drive_drops();
      drive_done();
      scrub_ready = ($urandom_range(0, 99) < ready_pct);
      drive_cfg();
      advance_scrub();
    end else begin
      drive_cfg();
    end
  endtask

  task automatic clear_model();
    expected_events.delete();
    model_log.delete();
    model_ovf  = 0;
    event_last = 0;
    drop_cycles.delete();
    done_at[0].delete();
    done_at[1].delete();
    inflight = 0;
    walk = WALK_OFF;
    en_seen = 0;
    en_seen_last = 0;
    drained_at_start = 1;
    offered_last = 0;
    granted_last = 0;
    pass_at = -1;
    offer_at = 0;
    next_due = 0;
    line_index = 0;
    interval_seen = interval;
  endtask

  // Configuration returns to its reset values with the register file
  task automatic do_reset();
    rst_n = 0;
    scrub_en = 0;
    interval = 32'h1_0000;
    row_bits = 16;
    rank_en = 1;
    drive_idle();
    drive_cfg();
    repeat (3) step();
    clear_model();
    pop_last = 0;
    clr_last = 0;
    rst_n = 1;
  endtask

  initial watchdog(WATCHDOG);

  // -------------------------------------------------------------------------
  // Tests
  // -------------------------------------------------------------------------
  task automatic settle();
    event_pct = 0;
    event_max_rate = 0;
    drop_pct = 0;
    repeat (EVENT_LAT_MAX + DROP_LAT_MAX) step();
    check(expected_events.size() == 0 && drop_cycles.size() == 0, "events left unreported");
  endtask

  task automatic run_cycles(int n);
    repeat (n) step();
  endtask

  // Random events with the log filling and draining
  task automatic test_events(int rounds);
    for (int round = 0; round < rounds; round++) begin
      event_pct = $urandom_range(5, 50);
      pop_pct   = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(5, 60);
      clr_pct   = $urandom_range(0, 20);
      run_cycles(400);
      event_max_rate = 1;
      run_cycles($urandom_range(4, 40));
      event_max_rate = 0;
      event_pct = 0;
      pop_pct = 80;
      run_cycles(40);
    end
    settle();
  endtask

  // Both subchannels at full rate, in phase and out of phase
  task automatic test_max_rate();
    pop_pct = 50;
    clr_pct = 10;
    for (int round = 0; round < 20; round++) begin
      event_max_rate = 1;
      event_last = (round % 2 == 1) ? 2'b01 : 2'b00;
      run_cycles(200);
      event_max_rate = 0;
      run_cycles(20);
    end
    settle();
  endtask

  // Directed: fill, overflow, pop and clear in the cycle of an event
  task automatic one_event(bit sc, bit pop, bit clr);
    step();
    drive_event(sc, random_record(sc));
    event_last[sc] = 1;
    log_pop = pop;
    log_ovf_clr = clr;
  endtask

  task automatic test_log_full();
    pop_pct = 0;
    clr_pct = 0;
    // Fill with single events, then two in one cycle
    for (int n = 0; n < 6; n++) begin
      one_event(1'(n % 2), 0, 0);
      step();
    end
    step();
    drive_event(0, random_record(0));
    drive_event(1, random_record(1));
    event_last = 2'b11;
    repeat (8) step();
    check(log_count == LOG_DEPTH, "log not full after eight events");
    // Overflow from both subchannels at once
    step();
    drive_event(0, random_record(0));
    drive_event(1, random_record(1));
    event_last = 2'b11;
    repeat (8) step();
    check(log_ovf === 1'b1, "no overflow on a full log");
    // Pop and clear in every cycle offset around a pushed event
    for (int offset = 0; offset < 5; offset++) begin
      for (int pop = 0; pop < 2; pop++) begin
        step();
        drive_event(1'(offset % 2), random_record(1'(offset % 2)));
        event_last[offset%2] = 1;
        repeat (offset) step();
        log_pop = 1'(pop);
        log_ovf_clr = 1;
        repeat (8) step();
      end
    end
    // Clear alone, then events on an empty log with a pop in the same cycles
    repeat (10) begin
      step();
      log_pop = 1;
    end
    step();
    log_ovf_clr = 1;
    repeat (4) step();
    check(log_count == 0 && log_ovf === 1'b0, "log not empty and clear after pops");
    for (int offset = 0; offset < 4; offset++) begin
      step();
      drive_event(0, random_record(0));
      event_last[0] = 1;
      repeat (offset) step();
      log_pop = 1;
      repeat (6) step();
      log_pop = 1;
      repeat (3) step();
    end
    settle();
    if (count_pop_full == 0 || count_clr_drop == 0 || count_pop_empty_push == 0)
      fail($sformatf(
           "a same-cycle log case never ran: %0d %0d %0d",
           count_pop_full,
           count_clr_drop,
           count_pop_empty_push
           ));
  endtask

  // Dropped write-backs from both subchannels
  task automatic test_drops();
    for (int round = 0; round < 10; round++) begin
      drop_pct = $urandom_range(5, 40);
      run_cycles(300);
      drop_pct = 100;
      run_cycles($urandom_range(1, 4));
      drop_pct = 0;
      run_cycles(20);
    end
    settle();
  endtask

  // Wait for the end of the current pass
  task automatic wait_pass(int limit);
    int start_passes;
    start_passes = count_passes;
    for (int n = 0; n < limit && count_passes == start_passes; n++) step();
    check(count_passes != start_passes, "scrub pass did not end");
  endtask

  task automatic scrub_config(int rows, bit ranks, int gap, int res = 0);
    step();
    row_bits = rows;
    rank_en  = ranks;
    reserve  = res;
    interval = gap;
    repeat (3) step();
  endtask

  // Whole passes over small maps
  task automatic test_scrub(int rows, bit ranks, int gap, int passes, int res = 0);
    longint lines;
    int limit;
    scrub_config(rows, ranks, gap, res);
    lines = lines_per_pass();
    limit = int'(lines) * (max_int(gap, 1) + 100 / ready_pct + 2) + 1000;
    step();
    scrub_en = 1;
    for (int p = 0; p < passes; p++) wait_pass(limit);
    check(count_grants >= passes * lines, "fewer grants than lines walked");
    step();
    scrub_en = 0;
    repeat (done_lat_max + 10) step();
  endtask

  // Pacing at long intervals over the first lines of a pass
  task automatic test_pace(int gap, int grants);
    int start;
    scrub_config(16, 1, gap);
    start = count_grants;
    step();
    scrub_en = 1;
    while (count_grants - start < grants) step();
    step();
    scrub_en = 0;
    repeat (done_lat_max + 10) step();
  endtask

  // SCRUB_EN cleared and set at random points, also during the wait for completions
  task automatic test_toggle(int rounds);
    scrub_config(0, 0, 1);
    for (int round = 0; round < rounds; round++) begin
      step();
      scrub_en = 1;
      interval = $urandom_range(0, 3);
      case ($urandom_range(
          0, 3
      ))
        0: run_cycles($urandom_range(1, 30));
        1: run_cycles($urandom_range(100, 3000));
        2: begin
          // Stop once the last line is granted, while completions are pending
          while (walk != WALK_DRAIN) step();
          run_cycles($urandom_range(0, 3));
        end
        default: wait_pass(200000);
      endcase
      step();
      scrub_en = 0;
      run_cycles($urandom_range(1, 12));
    end
    step();
    scrub_en = 1;
    wait_pass(200000);
    step();
    scrub_en = 0;
    repeat (done_lat_max + 10) step();
  endtask

  // Reset in the middle of a pass, then a whole pass
  task automatic test_reset();
    for (int round = 0; round < 3; round++) begin
      scrub_config(0, 1'(round % 2), round);
      event_pct = 20;
      pop_pct   = 10;
      drop_pct  = 10;
      step();
      scrub_en = 1;
      run_cycles($urandom_range(500, 6000));
      do_reset();
      check(!scrub_valid && log_count == 0 && !log_ovf, "state left after reset");
    end
    event_pct = 0;
    drop_pct  = 0;
    test_scrub(0, 1, 1, 1);
  endtask

  // Passes that end below the reserve, with the spare fields of every line
  task automatic test_scrub_reserve();
    ready_pct = 100;
    done_lat_max = 3;
    test_scrub(5, 0, 0, 1, 1);
    test_scrub(5, 0, 0, 1, 7);
    check(count_reserve_offers > 0, "no offer checked with a reserve");
  endtask

  // A reserve set while the walk is inside it: the walk starts again at the first line
  // and never offers a reserve line
  task automatic test_scrub_shrink();
    ready_pct = 100;
    done_lat_max = 3;
    scrub_config(5, 0, 0, 0);
    step();
    scrub_en = 1;
    while (line_index < 17 * 8192 + 5) step();
    // From here on the model no longer follows the walk line by line
    // The map changes only while the controller is disabled, so nothing is granted
    // until the new limit has reached the walk
    ready_pct = 0;
    step();
    loose = 1;
    loose_from = now + 3;
    reserve = 1;
    run_cycles(3);
    ready_pct = 100;
    run_cycles(2000);
    check(count_loose_offers > 1000, "the walk did not go on after the reserve was set");
    step();
    scrub_en = 0;
    repeat (done_lat_max + 10) step();
    check(!scrub_valid, "scrub offer with SCRUB_EN clear");
    loose = 0;
    scrub_en = 1;
    wait_pass(200000);
    check(count_reserve_offers > 0, "no offer checked with a reserve");
    step();
    scrub_en = 0;
    repeat (done_lat_max + 10) step();
  endtask

  // Everything at once
  task automatic test_mixed();
    event_pct = 25;
    pop_pct   = 20;
    clr_pct   = 5;
    drop_pct  = 15;
    test_scrub(0, 0, 0, 2);
    test_toggle(6);
    settle();
  endtask

  initial begin
    string name;
    int seed_rounds;
    if (!$value$plusargs("test=%s", name)) name = "events";
    seed_rounds = 20;
    void'($value$plusargs("rounds=%d", seed_rounds));
    do_reset();
    ready_pct = 60;
    done_lat_max = 12;
    case (name)
      "events": test_events(seed_rounds);
      "max_rate": test_max_rate();
      "log_full": test_log_full();
      "drops": test_drops();
      "scrub_small": begin
        ready_pct = 100;
        done_lat_max = 3;
        test_scrub(0, 0, 0, 2);
        ready_pct = 50;
        done_lat_max = 40;
        test_scrub(0, 1, 1, 1);
        test_scrub(1, 0, 2, 1);
      end
      "scrub_ranks": begin
        test_scrub(1, 1, 1, 1);
        test_scrub(0, 1, 3, 1);
        ready_pct = 100;
        done_lat_max = 2;
        test_scrub(2, 1, 0, 1);
      end
      "pace": begin
        test_pace(2, 200);
        test_pace(37, 100);
        test_pace(1000, 20);
        test_pace(65536, 4);
        // A whole pass whose completions are back before the interval runs out
        ready_pct = 100;
        done_lat_max = 3;
        test_scrub(0, 0, 40, 2);
      end
      "toggle": test_toggle(seed_rounds);
      "reset": test_reset();
      "mixed": test_mixed();
      "repair_events": begin
        repair_mode = 1;
        test_events(seed_rounds);
        test_max_rate();
        check(count_poison > 0, "no poisoned event");
      end
      "scrub_reserve": test_scrub_reserve();
      "scrub_shrink": test_scrub_shrink();
      default: fail($sformatf("unknown test %s", name));
    endcase
    $display("events %0d (both subchannels %0d) log drops %0d pop+push %0d pop on full %0d",
             count_events, count_both, count_drops_log, count_pop_push, count_pop_full);
    $display("write-back drops %0d, scrub grants %0d passes %0d restarts %0d lines checked %0d",
             count_swb, count_grants, count_passes, count_restarts, count_lines_checked);
    finish_test();
  end

endmodule
