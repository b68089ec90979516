// Drives a scheduler with the inputs of a port dump and compares its outputs with the dump.
// A run with +DUMP_SCHED_IO=PREFIX on a bench that adds sl_sched_io_dump.sv and
// sl_sched_io_bind.sv writes one dump per scheduler; this bench (sched_replay.f) reads one
// back with +DUMP=FILE, so that a run of one simulator can be repeated on the other.
`timescale 1ns / 1ps
`include "sl_defs.vh"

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

  sl_sched dut (.*);

  localparam int IN_W = $bits(
      {
        rst_n,
        ctrl_enable,
        s_ins_valid,
        s_ins_write,
        s_ins_port,
        s_ins_stream,
        s_ins_bank,
        s_ins_row,
        s_ins_col,
        s_ins_slot,
        s_ins_mask,
        s_ins_data,
        s_copy_dst_bank,
        s_copy_dst_row,
        s_copy_dst_col,
        bank_act_ok,
        bank_rd_ok,
        bank_wr_ok,
        bank_pre_ok,
        group_ref_ok,
        rank_ref_ok,
        s_dec_valid,
        s_dec_tag,
        s_dec_data,
        s_dec_result,
        s_dec_synd,
        s_dec_fold,
        m_rtn_ready,
        s_ref_valid,
        s_ref_cmd,
        s_ref_ab,
        s_ref_rank,
        s_ref_ba,
        s_ref_force,
        s_rfm_valid,
        s_rfm_rank,
        s_rfm_ba,
        s_rfm_force,
        s_vr_valid,
        s_vr_bank,
        s_vr_row,
        rh_act_hold,
        rh_agg_valid,
        rh_agg_row,
        s_ppr_hold,
        s_ppr_rank,
        s_ppr_cmd_valid,
        s_ppr_cmd,
        s_ppr_bg,
        s_ppr_ba,
        s_ppr_row,
        s_ppr_payload,
        cfg_sched0,
        cfg_sched1,
        cfg_sched2,
        cfg_tim4,
        cfg_ras
      }
  );
  localparam int OUT_W = $bits(
      {
        m_copy_done,
        m_copy_done_slot,
        m_rq_free_valid,
        m_rq_free_port,
        m_wq_free_valid,
        m_wq_free_port,
        m_wq_alloc_valid,
        m_wq_alloc_port,
        m_row_valid,
        m_row_cmd,
        m_row_rank,
        m_row_bg,
        m_row_ba,
        m_row_row,
        m_row_ab,
        m_row_payload,
        m_col_valid,
        m_col_cmd,
        m_col_rank,
        m_col_bg,
        m_col_ba,
        m_col_col,
        m_col_tag,
        m_col_fold,
        m_wdata_valid,
        m_wdata_half,
        m_wdata,
        m_wdata_fold,
        m_wdata_poison,
        m_rtn_valid,
        m_rtn_port,
        m_rtn_slot,
        m_rtn_data,
        m_rtn_resp,
        m_err_valid,
        m_err_type,
        m_err_port,
        m_err_retry,
        m_err_final,
        m_err_fold,
        m_err_synd,
        m_scrub_done,
        m_swb_drop,
        s_ref_done,
        s_rfm_done,
        s_vr_done,
        m_vr_prefer,
        m_ppr_quiet,
        m_ppr_cmd_done,
        idle
      }
  );
  logic [ IN_W-1:0] in_vec;
  logic [OUT_W-1:0] out_vec;

  // Compares every output field with the dump. A field that the dump shows
  // unknown in any bit is not compared, which is only the case for a dump of a
  // four-state run. A field that is unknown here but known in the dump is
  // counted apart, with the first cycle it was seen in.
  localparam int FIELDS = 50;
  longint unknown_count[FIELDS];
  longint unknown_first[FIELDS];
  string field_name[FIELDS] = '{
      "idle",
      "m_ppr_cmd_done",
      "m_ppr_quiet",
      "m_vr_prefer",
      "s_vr_done",
      "s_rfm_done",
      "s_ref_done",
      "m_swb_drop",
      "m_scrub_done",
      "m_err_synd",
      "m_err_fold",
      "m_err_final",
      "m_err_retry",
      "m_err_port",
      "m_err_type",
      "m_err_valid",
      "m_rtn_resp",
      "m_rtn_data",
      "m_rtn_slot",
      "m_rtn_port",
      "m_rtn_valid",
      "m_wdata_poison",
      "m_wdata_fold",
      "m_wdata",
      "m_wdata_half",
      "m_wdata_valid",
      "m_col_fold",
      "m_col_tag",
      "m_col_col",
      "m_col_ba",
      "m_col_bg",
      "m_col_rank",
      "m_col_cmd",
      "m_col_valid",
      "m_row_payload",
      "m_row_ab",
      "m_row_row",
      "m_row_ba",
      "m_row_bg",
      "m_row_rank",
      "m_row_cmd",
      "m_row_valid",
      "m_wq_alloc_port",
      "m_wq_alloc_valid",
      "m_wq_free_port",
      "m_wq_free_valid",
      "m_rq_free_port",
      "m_rq_free_valid",
      "m_copy_done_slot",
      "m_copy_done"
  };

  function automatic bit compare(longint cycle, bit show);
    logic [OUT_W-1:0] expected = out_vec;
    bit differ = 0;
    if (!$isunknown(expected[$bits(idle)-1:0])) begin
      if ($isunknown(idle)) begin
        if (unknown_count[0] == 0) unknown_first[0] = cycle;
        unknown_count[0]++;
      end else if (expected[$bits(idle)-1:0] !== idle) begin
        differ = 1;
        if (show) $display("cycle %0d: idle %h, dump %h", cycle, idle, expected[$bits(idle)-1:0]);
      end
    end
    expected = expected >> $bits(idle);
    if (!$isunknown(expected[$bits(m_ppr_cmd_done)-1:0])) begin
      if ($isunknown(m_ppr_cmd_done)) begin
        if (unknown_count[1] == 0) unknown_first[1] = cycle;
        unknown_count[1]++;
      end else if (expected[$bits(m_ppr_cmd_done)-1:0] !== m_ppr_cmd_done) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_ppr_cmd_done %h, dump %h",
              cycle,
              m_ppr_cmd_done,
              expected[$bits(
                  m_ppr_cmd_done
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_ppr_cmd_done);
    if (!$isunknown(expected[$bits(m_ppr_quiet)-1:0])) begin
      if ($isunknown(m_ppr_quiet)) begin
        if (unknown_count[2] == 0) unknown_first[2] = cycle;
        unknown_count[2]++;
      end else if (expected[$bits(m_ppr_quiet)-1:0] !== m_ppr_quiet) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_ppr_quiet %h, dump %h",
              cycle,
              m_ppr_quiet,
              expected[$bits(
                  m_ppr_quiet
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_ppr_quiet);
    if (!$isunknown(expected[$bits(m_vr_prefer)-1:0])) begin
      if ($isunknown(m_vr_prefer)) begin
        if (unknown_count[3] == 0) unknown_first[3] = cycle;
        unknown_count[3]++;
      end else if (expected[$bits(m_vr_prefer)-1:0] !== m_vr_prefer) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_vr_prefer %h, dump %h",
              cycle,
              m_vr_prefer,
              expected[$bits(
                  m_vr_prefer
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_vr_prefer);
    if (!$isunknown(expected[$bits(s_vr_done)-1:0])) begin
      if ($isunknown(s_vr_done)) begin
        if (unknown_count[4] == 0) unknown_first[4] = cycle;
        unknown_count[4]++;
      end else if (expected[$bits(s_vr_done)-1:0] !== s_vr_done) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: s_vr_done %h, dump %h", cycle, s_vr_done, expected[$bits(s_vr_done)-1:0]
          );
      end
    end
    expected = expected >> $bits(s_vr_done);
    if (!$isunknown(expected[$bits(s_rfm_done)-1:0])) begin
      if ($isunknown(s_rfm_done)) begin
        if (unknown_count[5] == 0) unknown_first[5] = cycle;
        unknown_count[5]++;
      end else if (expected[$bits(s_rfm_done)-1:0] !== s_rfm_done) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: s_rfm_done %h, dump %h",
              cycle,
              s_rfm_done,
              expected[$bits(
                  s_rfm_done
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(s_rfm_done);
    if (!$isunknown(expected[$bits(s_ref_done)-1:0])) begin
      if ($isunknown(s_ref_done)) begin
        if (unknown_count[6] == 0) unknown_first[6] = cycle;
        unknown_count[6]++;
      end else if (expected[$bits(s_ref_done)-1:0] !== s_ref_done) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: s_ref_done %h, dump %h",
              cycle,
              s_ref_done,
              expected[$bits(
                  s_ref_done
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(s_ref_done);
    if (!$isunknown(expected[$bits(m_swb_drop)-1:0])) begin
      if ($isunknown(m_swb_drop)) begin
        if (unknown_count[7] == 0) unknown_first[7] = cycle;
        unknown_count[7]++;
      end else if (expected[$bits(m_swb_drop)-1:0] !== m_swb_drop) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_swb_drop %h, dump %h",
              cycle,
              m_swb_drop,
              expected[$bits(
                  m_swb_drop
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_swb_drop);
    if (!$isunknown(expected[$bits(m_scrub_done)-1:0])) begin
      if ($isunknown(m_scrub_done)) begin
        if (unknown_count[8] == 0) unknown_first[8] = cycle;
        unknown_count[8]++;
      end else if (expected[$bits(m_scrub_done)-1:0] !== m_scrub_done) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_scrub_done %h, dump %h",
              cycle,
              m_scrub_done,
              expected[$bits(
                  m_scrub_done
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_scrub_done);
    if (!$isunknown(expected[$bits(m_err_synd)-1:0])) begin
      if ($isunknown(m_err_synd)) begin
        if (unknown_count[9] == 0) unknown_first[9] = cycle;
        unknown_count[9]++;
      end else if (expected[$bits(m_err_synd)-1:0] !== m_err_synd) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_err_synd %h, dump %h",
              cycle,
              m_err_synd,
              expected[$bits(
                  m_err_synd
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_err_synd);
    if (!$isunknown(expected[$bits(m_err_fold)-1:0])) begin
      if ($isunknown(m_err_fold)) begin
        if (unknown_count[10] == 0) unknown_first[10] = cycle;
        unknown_count[10]++;
      end else if (expected[$bits(m_err_fold)-1:0] !== m_err_fold) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_err_fold %h, dump %h",
              cycle,
              m_err_fold,
              expected[$bits(
                  m_err_fold
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_err_fold);
    if (!$isunknown(expected[$bits(m_err_final)-1:0])) begin
      if ($isunknown(m_err_final)) begin
        if (unknown_count[11] == 0) unknown_first[11] = cycle;
        unknown_count[11]++;
      end else if (expected[$bits(m_err_final)-1:0] !== m_err_final) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_err_final %h, dump %h",
              cycle,
              m_err_final,
              expected[$bits(
                  m_err_final
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_err_final);
    if (!$isunknown(expected[$bits(m_err_retry)-1:0])) begin
      if ($isunknown(m_err_retry)) begin
        if (unknown_count[12] == 0) unknown_first[12] = cycle;
        unknown_count[12]++;
      end else if (expected[$bits(m_err_retry)-1:0] !== m_err_retry) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_err_retry %h, dump %h",
              cycle,
              m_err_retry,
              expected[$bits(
                  m_err_retry
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_err_retry);
    if (!$isunknown(expected[$bits(m_err_port)-1:0])) begin
      if ($isunknown(m_err_port)) begin
        if (unknown_count[13] == 0) unknown_first[13] = cycle;
        unknown_count[13]++;
      end else if (expected[$bits(m_err_port)-1:0] !== m_err_port) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_err_port %h, dump %h",
              cycle,
              m_err_port,
              expected[$bits(
                  m_err_port
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_err_port);
    if (!$isunknown(expected[$bits(m_err_type)-1:0])) begin
      if ($isunknown(m_err_type)) begin
        if (unknown_count[14] == 0) unknown_first[14] = cycle;
        unknown_count[14]++;
      end else if (expected[$bits(m_err_type)-1:0] !== m_err_type) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_err_type %h, dump %h",
              cycle,
              m_err_type,
              expected[$bits(
                  m_err_type
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_err_type);
    if (!$isunknown(expected[$bits(m_err_valid)-1:0])) begin
      if ($isunknown(m_err_valid)) begin
        if (unknown_count[15] == 0) unknown_first[15] = cycle;
        unknown_count[15]++;
      end else if (expected[$bits(m_err_valid)-1:0] !== m_err_valid) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_err_valid %h, dump %h",
              cycle,
              m_err_valid,
              expected[$bits(
                  m_err_valid
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_err_valid);
    if (!$isunknown(expected[$bits(m_rtn_resp)-1:0])) begin
      if ($isunknown(m_rtn_resp)) begin
        if (unknown_count[16] == 0) unknown_first[16] = cycle;
        unknown_count[16]++;
      end else if (expected[$bits(m_rtn_resp)-1:0] !== m_rtn_resp) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_rtn_resp %h, dump %h",
              cycle,
              m_rtn_resp,
              expected[$bits(
                  m_rtn_resp
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_rtn_resp);
    if (!$isunknown(expected[$bits(m_rtn_data)-1:0])) begin
      if ($isunknown(m_rtn_data)) begin
        if (unknown_count[17] == 0) unknown_first[17] = cycle;
        unknown_count[17]++;
      end else if (expected[$bits(m_rtn_data)-1:0] !== m_rtn_data) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_rtn_data %h, dump %h",
              cycle,
              m_rtn_data,
              expected[$bits(
                  m_rtn_data
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_rtn_data);
    if (!$isunknown(expected[$bits(m_rtn_slot)-1:0])) begin
      if ($isunknown(m_rtn_slot)) begin
        if (unknown_count[18] == 0) unknown_first[18] = cycle;
        unknown_count[18]++;
      end else if (expected[$bits(m_rtn_slot)-1:0] !== m_rtn_slot) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_rtn_slot %h, dump %h",
              cycle,
              m_rtn_slot,
              expected[$bits(
                  m_rtn_slot
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_rtn_slot);
    if (!$isunknown(expected[$bits(m_rtn_port)-1:0])) begin
      if ($isunknown(m_rtn_port)) begin
        if (unknown_count[19] == 0) unknown_first[19] = cycle;
        unknown_count[19]++;
      end else if (expected[$bits(m_rtn_port)-1:0] !== m_rtn_port) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_rtn_port %h, dump %h",
              cycle,
              m_rtn_port,
              expected[$bits(
                  m_rtn_port
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_rtn_port);
    if (!$isunknown(expected[$bits(m_rtn_valid)-1:0])) begin
      if ($isunknown(m_rtn_valid)) begin
        if (unknown_count[20] == 0) unknown_first[20] = cycle;
        unknown_count[20]++;
      end else if (expected[$bits(m_rtn_valid)-1:0] !== m_rtn_valid) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_rtn_valid %h, dump %h",
              cycle,
              m_rtn_valid,
              expected[$bits(
                  m_rtn_valid
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_rtn_valid);
    if (!$isunknown(expected[$bits(m_wdata_poison)-1:0])) begin
      if ($isunknown(m_wdata_poison)) begin
        if (unknown_count[21] == 0) unknown_first[21] = cycle;
        unknown_count[21]++;
      end else if (expected[$bits(m_wdata_poison)-1:0] !== m_wdata_poison) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_wdata_poison %h, dump %h",
              cycle,
              m_wdata_poison,
              expected[$bits(
                  m_wdata_poison
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_wdata_poison);
    if (!$isunknown(expected[$bits(m_wdata_fold)-1:0])) begin
      if ($isunknown(m_wdata_fold)) begin
        if (unknown_count[22] == 0) unknown_first[22] = cycle;
        unknown_count[22]++;
      end else if (expected[$bits(m_wdata_fold)-1:0] !== m_wdata_fold) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_wdata_fold %h, dump %h",
              cycle,
              m_wdata_fold,
              expected[$bits(
                  m_wdata_fold
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_wdata_fold);
    if (!$isunknown(expected[$bits(m_wdata)-1:0])) begin
      if ($isunknown(m_wdata)) begin
        if (unknown_count[23] == 0) unknown_first[23] = cycle;
        unknown_count[23]++;
      end else if (expected[$bits(m_wdata)-1:0] !== m_wdata) begin
        differ = 1;
        if (show)
          $display("cycle %0d: m_wdata %h, dump %h", cycle, m_wdata, expected[$bits(m_wdata)-1:0]);
      end
    end
    expected = expected >> $bits(m_wdata);
    if (!$isunknown(expected[$bits(m_wdata_half)-1:0])) begin
      if ($isunknown(m_wdata_half)) begin
        if (unknown_count[24] == 0) unknown_first[24] = cycle;
        unknown_count[24]++;
      end else if (expected[$bits(m_wdata_half)-1:0] !== m_wdata_half) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_wdata_half %h, dump %h",
              cycle,
              m_wdata_half,
              expected[$bits(
                  m_wdata_half
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_wdata_half);
    if (!$isunknown(expected[$bits(m_wdata_valid)-1:0])) begin
      if ($isunknown(m_wdata_valid)) begin
        if (unknown_count[25] == 0) unknown_first[25] = cycle;
        unknown_count[25]++;
      end else if (expected[$bits(m_wdata_valid)-1:0] !== m_wdata_valid) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_wdata_valid %h, dump %h",
              cycle,
              m_wdata_valid,
              expected[$bits(
                  m_wdata_valid
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_wdata_valid);
    if (!$isunknown(expected[$bits(m_col_fold)-1:0])) begin
      if ($isunknown(m_col_fold)) begin
        if (unknown_count[26] == 0) unknown_first[26] = cycle;
        unknown_count[26]++;
      end else if (expected[$bits(m_col_fold)-1:0] !== m_col_fold) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_col_fold %h, dump %h",
              cycle,
              m_col_fold,
              expected[$bits(
                  m_col_fold
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_col_fold);
    if (!$isunknown(expected[$bits(m_col_tag)-1:0])) begin
      if ($isunknown(m_col_tag)) begin
        if (unknown_count[27] == 0) unknown_first[27] = cycle;
        unknown_count[27]++;
      end else if (expected[$bits(m_col_tag)-1:0] !== m_col_tag) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_col_tag %h, dump %h", cycle, m_col_tag, expected[$bits(m_col_tag)-1:0]
          );
      end
    end
    expected = expected >> $bits(m_col_tag);
    if (!$isunknown(expected[$bits(m_col_col)-1:0])) begin
      if ($isunknown(m_col_col)) begin
        if (unknown_count[28] == 0) unknown_first[28] = cycle;
        unknown_count[28]++;
      end else if (expected[$bits(m_col_col)-1:0] !== m_col_col) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_col_col %h, dump %h", cycle, m_col_col, expected[$bits(m_col_col)-1:0]
          );
      end
    end
    expected = expected >> $bits(m_col_col);
    if (!$isunknown(expected[$bits(m_col_ba)-1:0])) begin
      if ($isunknown(m_col_ba)) begin
        if (unknown_count[29] == 0) unknown_first[29] = cycle;
        unknown_count[29]++;
      end else if (expected[$bits(m_col_ba)-1:0] !== m_col_ba) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_col_ba %h, dump %h", cycle, m_col_ba, expected[$bits(m_col_ba)-1:0]
          );
      end
    end
    expected = expected >> $bits(m_col_ba);
    if (!$isunknown(expected[$bits(m_col_bg)-1:0])) begin
      if ($isunknown(m_col_bg)) begin
        if (unknown_count[30] == 0) unknown_first[30] = cycle;
        unknown_count[30]++;
      end else if (expected[$bits(m_col_bg)-1:0] !== m_col_bg) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_col_bg %h, dump %h", cycle, m_col_bg, expected[$bits(m_col_bg)-1:0]
          );
      end
    end
    expected = expected >> $bits(m_col_bg);
    if (!$isunknown(expected[$bits(m_col_rank)-1:0])) begin
      if ($isunknown(m_col_rank)) begin
        if (unknown_count[31] == 0) unknown_first[31] = cycle;
        unknown_count[31]++;
      end else if (expected[$bits(m_col_rank)-1:0] !== m_col_rank) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_col_rank %h, dump %h",
              cycle,
              m_col_rank,
              expected[$bits(
                  m_col_rank
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_col_rank);
    if (!$isunknown(expected[$bits(m_col_cmd)-1:0])) begin
      if ($isunknown(m_col_cmd)) begin
        if (unknown_count[32] == 0) unknown_first[32] = cycle;
        unknown_count[32]++;
      end else if (expected[$bits(m_col_cmd)-1:0] !== m_col_cmd) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_col_cmd %h, dump %h", cycle, m_col_cmd, expected[$bits(m_col_cmd)-1:0]
          );
      end
    end
    expected = expected >> $bits(m_col_cmd);
    if (!$isunknown(expected[$bits(m_col_valid)-1:0])) begin
      if ($isunknown(m_col_valid)) begin
        if (unknown_count[33] == 0) unknown_first[33] = cycle;
        unknown_count[33]++;
      end else if (expected[$bits(m_col_valid)-1:0] !== m_col_valid) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_col_valid %h, dump %h",
              cycle,
              m_col_valid,
              expected[$bits(
                  m_col_valid
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_col_valid);
    if (!$isunknown(expected[$bits(m_row_payload)-1:0])) begin
      if ($isunknown(m_row_payload)) begin
        if (unknown_count[34] == 0) unknown_first[34] = cycle;
        unknown_count[34]++;
      end else if (expected[$bits(m_row_payload)-1:0] !== m_row_payload) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_row_payload %h, dump %h",
              cycle,
              m_row_payload,
              expected[$bits(
                  m_row_payload
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_row_payload);
    if (!$isunknown(expected[$bits(m_row_ab)-1:0])) begin
      if ($isunknown(m_row_ab)) begin
        if (unknown_count[35] == 0) unknown_first[35] = cycle;
        unknown_count[35]++;
      end else if (expected[$bits(m_row_ab)-1:0] !== m_row_ab) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_row_ab %h, dump %h", cycle, m_row_ab, expected[$bits(m_row_ab)-1:0]
          );
      end
    end
    expected = expected >> $bits(m_row_ab);
    if (!$isunknown(expected[$bits(m_row_row)-1:0])) begin
      if ($isunknown(m_row_row)) begin
        if (unknown_count[36] == 0) unknown_first[36] = cycle;
        unknown_count[36]++;
      end else if (expected[$bits(m_row_row)-1:0] !== m_row_row) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_row_row %h, dump %h", cycle, m_row_row, expected[$bits(m_row_row)-1:0]
          );
      end
    end
    expected = expected >> $bits(m_row_row);
    if (!$isunknown(expected[$bits(m_row_ba)-1:0])) begin
      if ($isunknown(m_row_ba)) begin
        if (unknown_count[37] == 0) unknown_first[37] = cycle;
        unknown_count[37]++;
      end else if (expected[$bits(m_row_ba)-1:0] !== m_row_ba) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_row_ba %h, dump %h", cycle, m_row_ba, expected[$bits(m_row_ba)-1:0]
          );
      end
    end
    expected = expected >> $bits(m_row_ba);
    if (!$isunknown(expected[$bits(m_row_bg)-1:0])) begin
      if ($isunknown(m_row_bg)) begin
        if (unknown_count[38] == 0) unknown_first[38] = cycle;
        unknown_count[38]++;
      end else if (expected[$bits(m_row_bg)-1:0] !== m_row_bg) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_row_bg %h, dump %h", cycle, m_row_bg, expected[$bits(m_row_bg)-1:0]
          );
      end
    end
    expected = expected >> $bits(m_row_bg);
    if (!$isunknown(expected[$bits(m_row_rank)-1:0])) begin
      if ($isunknown(m_row_rank)) begin
        if (unknown_count[39] == 0) unknown_first[39] = cycle;
        unknown_count[39]++;
      end else if (expected[$bits(m_row_rank)-1:0] !== m_row_rank) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_row_rank %h, dump %h",
              cycle,
              m_row_rank,
              expected[$bits(
                  m_row_rank
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_row_rank);
    if (!$isunknown(expected[$bits(m_row_cmd)-1:0])) begin
      if ($isunknown(m_row_cmd)) begin
        if (unknown_count[40] == 0) unknown_first[40] = cycle;
        unknown_count[40]++;
      end else if (expected[$bits(m_row_cmd)-1:0] !== m_row_cmd) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_row_cmd %h, dump %h", cycle, m_row_cmd, expected[$bits(m_row_cmd)-1:0]
          );
      end
    end
    expected = expected >> $bits(m_row_cmd);
    if (!$isunknown(expected[$bits(m_row_valid)-1:0])) begin
      if ($isunknown(m_row_valid)) begin
        if (unknown_count[41] == 0) unknown_first[41] = cycle;
        unknown_count[41]++;
      end else if (expected[$bits(m_row_valid)-1:0] !== m_row_valid) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_row_valid %h, dump %h",
              cycle,
              m_row_valid,
              expected[$bits(
                  m_row_valid
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_row_valid);
    if (!$isunknown(expected[$bits(m_wq_alloc_port)-1:0])) begin
      if ($isunknown(m_wq_alloc_port)) begin
        if (unknown_count[42] == 0) unknown_first[42] = cycle;
        unknown_count[42]++;
      end else if (expected[$bits(m_wq_alloc_port)-1:0] !== m_wq_alloc_port) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_wq_alloc_port %h, dump %h",
              cycle,
              m_wq_alloc_port,
              expected[$bits(
                  m_wq_alloc_port
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_wq_alloc_port);
    if (!$isunknown(expected[$bits(m_wq_alloc_valid)-1:0])) begin
      if ($isunknown(m_wq_alloc_valid)) begin
        if (unknown_count[43] == 0) unknown_first[43] = cycle;
        unknown_count[43]++;
      end else if (expected[$bits(m_wq_alloc_valid)-1:0] !== m_wq_alloc_valid) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_wq_alloc_valid %h, dump %h",
              cycle,
              m_wq_alloc_valid,
              expected[$bits(
                  m_wq_alloc_valid
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_wq_alloc_valid);
    if (!$isunknown(expected[$bits(m_wq_free_port)-1:0])) begin
      if ($isunknown(m_wq_free_port)) begin
        if (unknown_count[44] == 0) unknown_first[44] = cycle;
        unknown_count[44]++;
      end else if (expected[$bits(m_wq_free_port)-1:0] !== m_wq_free_port) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_wq_free_port %h, dump %h",
              cycle,
              m_wq_free_port,
              expected[$bits(
                  m_wq_free_port
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_wq_free_port);
    if (!$isunknown(expected[$bits(m_wq_free_valid)-1:0])) begin
      if ($isunknown(m_wq_free_valid)) begin
        if (unknown_count[45] == 0) unknown_first[45] = cycle;
        unknown_count[45]++;
      end else if (expected[$bits(m_wq_free_valid)-1:0] !== m_wq_free_valid) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_wq_free_valid %h, dump %h",
              cycle,
              m_wq_free_valid,
              expected[$bits(
                  m_wq_free_valid
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_wq_free_valid);
    if (!$isunknown(expected[$bits(m_rq_free_port)-1:0])) begin
      if ($isunknown(m_rq_free_port)) begin
        if (unknown_count[46] == 0) unknown_first[46] = cycle;
        unknown_count[46]++;
      end else if (expected[$bits(m_rq_free_port)-1:0] !== m_rq_free_port) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_rq_free_port %h, dump %h",
              cycle,
              m_rq_free_port,
              expected[$bits(
                  m_rq_free_port
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_rq_free_port);
    if (!$isunknown(expected[$bits(m_rq_free_valid)-1:0])) begin
      if ($isunknown(m_rq_free_valid)) begin
        if (unknown_count[47] == 0) unknown_first[47] = cycle;
        unknown_count[47]++;
      end else if (expected[$bits(m_rq_free_valid)-1:0] !== m_rq_free_valid) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_rq_free_valid %h, dump %h",
              cycle,
              m_rq_free_valid,
              expected[$bits(
                  m_rq_free_valid
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_rq_free_valid);
    if (!$isunknown(expected[$bits(m_copy_done_slot)-1:0])) begin
      if ($isunknown(m_copy_done_slot)) begin
        if (unknown_count[48] == 0) unknown_first[48] = cycle;
        unknown_count[48]++;
      end else if (expected[$bits(m_copy_done_slot)-1:0] !== m_copy_done_slot) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_copy_done_slot %h, dump %h",
              cycle,
              m_copy_done_slot,
              expected[$bits(
                  m_copy_done_slot
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_copy_done_slot);
    if (!$isunknown(expected[$bits(m_copy_done)-1:0])) begin
      if ($isunknown(m_copy_done)) begin
        if (unknown_count[49] == 0) unknown_first[49] = cycle;
        unknown_count[49]++;
      end else if (expected[$bits(m_copy_done)-1:0] !== m_copy_done) begin
        differ = 1;
        if (show)
          $display(
              "cycle %0d: m_copy_done %h, dump %h",
              cycle,
              m_copy_done,
              expected[$bits(
                  m_copy_done
              )-1:0]
          );
      end
    end
    expected = expected >> $bits(m_copy_done);
    return differ;
  endfunction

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
    {rst_n, ctrl_enable, s_ins_valid, s_ins_write, s_ins_port, s_ins_stream, s_ins_bank, s_ins_row, s_ins_col, s_ins_slot, s_ins_mask, s_ins_data, s_copy_dst_bank, s_copy_dst_row, s_copy_dst_col, bank_act_ok, bank_rd_ok, bank_wr_ok, bank_pre_ok, group_ref_ok, rank_ref_ok, s_dec_valid, s_dec_tag, s_dec_data, s_dec_result, s_dec_synd, s_dec_fold, m_rtn_ready, s_ref_valid, s_ref_cmd, s_ref_ab, s_ref_rank, s_ref_ba, s_ref_force, s_rfm_valid, s_rfm_rank, s_rfm_ba, s_rfm_force, s_vr_valid, s_vr_bank, s_vr_row, rh_act_hold, rh_agg_valid, rh_agg_row, s_ppr_hold, s_ppr_rank, s_ppr_cmd_valid, s_ppr_cmd, s_ppr_bg, s_ppr_ba, s_ppr_row, s_ppr_payload, cfg_sched0, cfg_sched1, cfg_sched2, cfg_tim4, cfg_ras} = in_vec;
    while (count == 2) begin
      @(negedge clk);
      {rst_n, ctrl_enable, s_ins_valid, s_ins_write, s_ins_port, s_ins_stream, s_ins_bank, s_ins_row, s_ins_col, s_ins_slot, s_ins_mask, s_ins_data, s_copy_dst_bank, s_copy_dst_row, s_copy_dst_col, bank_act_ok, bank_rd_ok, bank_wr_ok, bank_pre_ok, group_ref_ok, rank_ref_ok, s_dec_valid, s_dec_tag, s_dec_data, s_dec_result, s_dec_synd, s_dec_fold, m_rtn_ready, s_ref_valid, s_ref_cmd, s_ref_ab, s_ref_rank, s_ref_ba, s_ref_force, s_rfm_valid, s_rfm_rank, s_rfm_ba, s_rfm_force, s_vr_valid, s_vr_bank, s_vr_row, rh_act_hold, rh_agg_valid, rh_agg_row, s_ppr_hold, s_ppr_rank, s_ppr_cmd_valid, s_ppr_cmd, s_ppr_bg, s_ppr_ba, s_ppr_row, s_ppr_payload, cfg_sched0, cfg_sched1, cfg_sched2, cfg_tim4, cfg_ras} = in_vec;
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
