// Drives a scheduler with the inputs of a port dump and compares its outputs with the dump.
// A run with +DUMP_SCHED_IO=PREFIX on a bench that adds +incdir+dv/verilator,
// sl_sched_io_dump.sv and sl_sched_io_bind.sv writes one dump per scheduler; this bench
// (sched_replay.f) reads one back with +DUMP=FILE, so that a run of one simulator can be
// repeated on the other.
`timescale 1ns / 1ps
`include "sl_defs.vh"
`include "sl_sched_io_fields.svh"

module tb_sl_sched_replay;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  logic rst_n;
  logic ctrl_enable;
  logic s_ins_valid;
  logic s_ins_write;
  logic [`SL_PORT_W-1:0] s_ins_port;
  logic s_ins_stream;
  logic [`SL_BANK_W-1:0] s_ins_bank;
  logic [`SL_ROW_W-1:0] s_ins_row;
  logic [`SL_COL_W-1:0] s_ins_col;
  logic [`SL_RTN_SLOT_W-1:0] s_ins_slot;
  logic [`SL_MASK_W-1:0] s_ins_mask;
  logic [`SL_LINE_W-1:0] s_ins_data;
  logic [`SL_REP_WIN*`SL_BANK_W-1:0] s_copy_dst_bank;
  logic [`SL_REP_WIN*`SL_ROW_W-1:0] s_copy_dst_row;
  logic [`SL_REP_WIN*`SL_COL_W-1:0] s_copy_dst_col;
  logic [`SL_NUM_BANKS-1:0] bank_act_ok;
  logic [`SL_NUM_BANKS-1:0] bank_rd_ok;
  logic [`SL_NUM_BANKS-1:0] bank_wr_ok;
  logic [`SL_NUM_BANKS-1:0] bank_pre_ok;
  logic [`SL_NUM_BANKS-1:0] bank_rd_near;
  logic [`SL_NUM_SB-1:0] group_ref_ok;
  logic [`SL_NUM_RANKS-1:0] rank_ref_ok;
  logic s_dec_valid;
  logic [`SL_TAG_W-1:0] s_dec_tag;
  logic [`SL_LINE_W-1:0] s_dec_data;
  logic [`SL_ECC_RES_W-1:0] s_dec_result;
  logic [`SL_ERR_SYND_W-1:0] s_dec_synd;
  logic [`SL_FOLD_W-1:0] s_dec_fold;
  logic m_rtn_ready;
  logic s_ref_valid;
  logic [`SL_DFI_CMD_W-1:0] s_ref_cmd;
  logic s_ref_ab;
  logic [`SL_RANK_W-1:0] s_ref_rank;
  logic [`SL_BA_W-1:0] s_ref_ba;
  logic s_ref_force;
  logic s_rfm_valid;
  logic [`SL_RANK_W-1:0] s_rfm_rank;
  logic [`SL_BA_W-1:0] s_rfm_ba;
  logic s_rfm_force;
  logic s_vr_valid;
  logic [`SL_BANK_W-1:0] s_vr_bank;
  wire [`SL_NUM_BANKS-1:0] s_vr_hot = {{(`SL_NUM_BANKS - 1) {1'b0}}, 1'b1} << s_vr_bank;
  logic [`SL_ROW_W-1:0] s_vr_row;
  logic [`SL_NUM_BANKS-1:0] rh_act_hold;
  logic [`SL_NUM_BANKS-1:0] rh_agg_valid;
  logic [`SL_NUM_BANKS*`SL_ROW_W-1:0] rh_agg_row;
  logic s_ppr_hold;
  logic [`SL_RANK_W-1:0] s_ppr_rank;
  logic s_ppr_cmd_valid;
  logic [`SL_DFI_CMD_W-1:0] s_ppr_cmd;
  logic [`SL_BG_W-1:0] s_ppr_bg;
  logic [`SL_BA_W-1:0] s_ppr_ba;
  logic [`SL_ROW_W-1:0] s_ppr_row;
  logic [`SL_DFI_PAYLOAD_W-1:0] s_ppr_payload;
  logic [`SL_APB_DATA_W-1:0] cfg_sched0;
  logic [`SL_APB_DATA_W-1:0] cfg_sched1;
  logic [`SL_APB_DATA_W-1:0] cfg_sched2;
  logic [`SL_APB_DATA_W-1:0] cfg_tim4;
  logic [`SL_APB_DATA_W-1:0] cfg_ras;
  wire m_copy_done;
  wire [`SL_REP_WIN_W-1:0] m_copy_done_slot;
  wire [1:0] m_rq_free_valid;
  wire [2*`SL_PORT_W-1:0] m_rq_free_port;
  wire m_wq_free_valid;
  wire [`SL_PORT_W-1:0] m_wq_free_port;
  wire m_wq_alloc_valid;
  wire [`SL_PORT_W-1:0] m_wq_alloc_port;
  wire m_row_valid;
  wire [`SL_DFI_CMD_W-1:0] m_row_cmd;
  wire [`SL_RANK_W-1:0] m_row_rank;
  wire [`SL_BG_W-1:0] m_row_bg;
  wire [`SL_BA_W-1:0] m_row_ba;
  wire [`SL_ROW_W-1:0] m_row_row;
  wire m_row_ab;
  wire [`SL_DFI_PAYLOAD_W-1:0] m_row_payload;
  wire m_col_valid;
  wire [`SL_DFI_CMD_W-1:0] m_col_cmd;
  wire [`SL_RANK_W-1:0] m_col_rank;
  wire [`SL_BG_W-1:0] m_col_bg;
  wire [`SL_BA_W-1:0] m_col_ba;
  wire [`SL_COL_W-1:0] m_col_col;
  wire [`SL_TAG_W-1:0] m_col_tag;
  wire [`SL_FOLD_W-1:0] m_col_fold;
  wire m_wdata_valid;
  wire m_wdata_half;
  wire [`SL_HALF_W-1:0] m_wdata;
  wire [`SL_FOLD_W-1:0] m_wdata_fold;
  wire m_wdata_poison;
  wire m_rtn_valid;
  wire [`SL_PORT_W-1:0] m_rtn_port;
  wire [`SL_RTN_SLOT_W-1:0] m_rtn_slot;
  wire [`SL_LINE_W-1:0] m_rtn_data;
  wire [`SL_AXI_RESP_W-1:0] m_rtn_resp;
  wire m_err_valid;
  wire [`SL_ECC_RES_W-1:0] m_err_type;
  wire [`SL_PORT_W-1:0] m_err_port;
  wire m_err_retry;
  wire m_err_final;
  wire [`SL_FOLD_W-1:0] m_err_fold;
  wire [`SL_ERR_SYND_W-1:0] m_err_synd;
  wire m_scrub_done;
  wire m_swb_drop;
  wire s_ref_done;
  wire s_rfm_done;
  wire s_vr_done;
  wire [`SL_NUM_BANKS-1:0] m_vr_prefer;
  wire m_ppr_quiet;
  wire m_ppr_cmd_done;
  wire idle;
  wire [`SL_NUM_RANKS-1:0] m_ref_hold;

  sl_sched dut (.*);

  localparam int IN_W = $bits(`SL_SCHED_IO_IN);
  localparam int OUT_W = $bits(`SL_SCHED_IO_OUT);
  localparam int FIELDS = 51;

  logic [IN_W-1:0] in_vec;
  logic [OUT_W-1:0] out_vec;
  longint unknown_count[FIELDS];
  longint unknown_first[FIELDS];
  string field_name[FIELDS];

  // Compares every output field with the dump, from the lowest bits up. A
  // field that the dump shows unknown in any bit is not compared, which is only
  // the case for a dump of a four-state run. A field that is unknown here but
  // known in the dump is counted apart, with the first cycle it was seen in.
  `define SL_REPLAY_FIELD(INDEX, SIG) \
    if (!$isunknown(expected[$bits(SIG)-1:0])) begin \
      if ($isunknown(SIG)) begin \
        if (unknown_count[INDEX] == 0) begin \
          unknown_first[INDEX] = cycle; \
          field_name[INDEX] = `"SIG`"; \
        end \
        unknown_count[INDEX]++; \
      end else if (expected[$bits(SIG)-1:0] !== SIG) begin \
        differ = 1; \
        if (show) $display("cycle %0d: %s %h, dump %h", cycle, `"SIG`", SIG, expected[$bits(SIG)-1:0]); \
      end \
    end \
    expected = expected >> $bits(SIG);

  function automatic bit compare(longint cycle, bit show);
    logic [OUT_W-1:0] expected = out_vec;
    bit differ = 0;
    `SL_REPLAY_FIELD(0, m_ref_hold)
    `SL_REPLAY_FIELD(1, idle)
    `SL_REPLAY_FIELD(2, m_ppr_cmd_done)
    `SL_REPLAY_FIELD(3, m_ppr_quiet)
    `SL_REPLAY_FIELD(4, m_vr_prefer)
    `SL_REPLAY_FIELD(5, s_vr_done)
    `SL_REPLAY_FIELD(6, s_rfm_done)
    `SL_REPLAY_FIELD(7, s_ref_done)
    `SL_REPLAY_FIELD(8, m_swb_drop)
    `SL_REPLAY_FIELD(9, m_scrub_done)
    `SL_REPLAY_FIELD(10, m_err_synd)
    `SL_REPLAY_FIELD(11, m_err_fold)
    `SL_REPLAY_FIELD(12, m_err_final)
    `SL_REPLAY_FIELD(13, m_err_retry)
    `SL_REPLAY_FIELD(14, m_err_port)
    `SL_REPLAY_FIELD(15, m_err_type)
    `SL_REPLAY_FIELD(16, m_err_valid)
    `SL_REPLAY_FIELD(17, m_rtn_resp)
    `SL_REPLAY_FIELD(18, m_rtn_data)
    `SL_REPLAY_FIELD(19, m_rtn_slot)
    `SL_REPLAY_FIELD(20, m_rtn_port)
    `SL_REPLAY_FIELD(21, m_rtn_valid)
    `SL_REPLAY_FIELD(22, m_wdata_poison)
    `SL_REPLAY_FIELD(23, m_wdata_fold)
    `SL_REPLAY_FIELD(24, m_wdata)
    `SL_REPLAY_FIELD(25, m_wdata_half)
    `SL_REPLAY_FIELD(26, m_wdata_valid)
    `SL_REPLAY_FIELD(27, m_col_fold)
    `SL_REPLAY_FIELD(28, m_col_tag)
    `SL_REPLAY_FIELD(29, m_col_col)
    `SL_REPLAY_FIELD(30, m_col_ba)
    `SL_REPLAY_FIELD(31, m_col_bg)
    `SL_REPLAY_FIELD(32, m_col_rank)
    `SL_REPLAY_FIELD(33, m_col_cmd)
    `SL_REPLAY_FIELD(34, m_col_valid)
    `SL_REPLAY_FIELD(35, m_row_payload)
    `SL_REPLAY_FIELD(36, m_row_ab)
    `SL_REPLAY_FIELD(37, m_row_row)
    `SL_REPLAY_FIELD(38, m_row_ba)
    `SL_REPLAY_FIELD(39, m_row_bg)
    `SL_REPLAY_FIELD(40, m_row_rank)
    `SL_REPLAY_FIELD(41, m_row_cmd)
    `SL_REPLAY_FIELD(42, m_row_valid)
    `SL_REPLAY_FIELD(43, m_wq_alloc_port)
    `SL_REPLAY_FIELD(44, m_wq_alloc_valid)
    `SL_REPLAY_FIELD(45, m_wq_free_port)
    `SL_REPLAY_FIELD(46, m_wq_free_valid)
    `SL_REPLAY_FIELD(47, m_rq_free_port)
    `SL_REPLAY_FIELD(48, m_rq_free_valid)
    `SL_REPLAY_FIELD(49, m_copy_done_slot)
    `SL_REPLAY_FIELD(50, m_copy_done)
    return differ;
  endfunction

  `undef SL_REPLAY_FIELD

  string  name;
  integer file;
  integer count;
  longint cycle = 0;
  longint mismatches = 0;
  longint limit = 20;

  initial begin
    if (!$value$plusargs("DUMP=%s", name)) $fatal(1, "no +DUMP=FILE");
    void'($value$plusargs("LIMIT=%d", limit));
    file = $fopen(name, "r");
    if (file == 0) $fatal(1, "cannot open %s", name);
    count = $fscanf(file, "%h %h\n", in_vec, out_vec);
    `SL_SCHED_IO_IN = in_vec;
    while (count == 2) begin
      @(negedge clk);
      `SL_SCHED_IO_IN = in_vec;
      #0.1;
      if (compare(cycle, mismatches < limit)) mismatches++;
      cycle++;
      count = $fscanf(file, "%h %h\n", in_vec, out_vec);
    end
    $display("replayed %0d cycles, %0d with different outputs", cycle, mismatches);
    for (int k = 0; k < FIELDS; k++)
    if (unknown_count[k] > 0)
      $display(
          "%s unknown here in %0d cycles, first in cycle %0d",
          field_name[k],
          unknown_count[k],
          unknown_first[k]
      );
    if (cycle > 0 && mismatches == 0) $display("REPLAY MATCHED");
    else $display("REPLAY DIFFERED");
    $finish;
  end

endmodule
