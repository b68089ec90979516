// Bound assertions of the holds between reads and writes on one bank
module sl_sched_xq_chk (
    input logic                               clk,
    input logic                               rst_n,
    // Inserts and entry writes
    input logic                               rq_ins_take,
    input logic [           `SL_RQ_IDX_W-1:0] rq_ins_idx,
    input logic [             `SL_BANK_W-1:0] s_ins_bank,
    input logic [           `SL_RQ_DEPTH-1:0] rq_valid,
    input logic [           `SL_WQ_DEPTH-1:0] wq_valid,
    input logic [           `SL_WQ_DEPTH-1:0] wq_host_write,
    input logic [           `SL_WQ_DEPTH-1:0] wq_cp_take,
    input logic [             `SL_BANK_W-1:0] wq_host_bank,
    input logic [             `SL_BANK_W-1:0] wq_cp_bank,
    input logic [`SL_WQ_DEPTH*`SL_BANK_W-1:0] wq_bank,
    // Per-entry state of the queues
    input logic [           `SL_WQ_DEPTH-1:0] wq_drain_hit,
    input logic [           `SL_WQ_DEPTH-1:0] wq_aged_pending,
    input logic [           `SL_RQ_DEPTH-1:0] rq_pre_holder,
    input logic [           `SL_RQ_DEPTH-1:0] rq_row_need,
    input logic [           `SL_RQ_DEPTH-1:0] rq_wait,
    input logic [           `SL_RQ_DEPTH-1:0] rq_be_aged,
    // Hold flops of the cross-queue order
    input logic [           `SL_RQ_DEPTH-1:0] rq_wr_keep,
    input logic [           `SL_RQ_DEPTH-1:0] rq_wr_aged,
    input logic [           `SL_WQ_DEPTH-1:0] wq_rd_keep,
    input logic [           `SL_WQ_DEPTH-1:0] wq_rd_wait,
    // Drains
    input logic                               drain,
    input logic                               drain_end,
    input logic                               starve,
    // Issued commands
    input logic                               row_from_queue,
    input logic                               row_from_wq,
    input logic [           `SL_RQ_IDX_W-1:0] row_idx,
    input logic                               m_row_valid,
    input logic [          `SL_DFI_CMD_W-1:0] m_row_cmd,
    input logic [             `SL_RANK_W-1:0] m_row_rank,
    input logic [               `SL_BG_W-1:0] m_row_bg,
    input logic [               `SL_BA_W-1:0] m_row_ba,
    input logic                               m_col_valid,
    input logic [          `SL_DFI_CMD_W-1:0] m_col_cmd,
    input logic [             `SL_RANK_W-1:0] m_col_rank,
    input logic [               `SL_BG_W-1:0] m_col_bg,
    input logic [               `SL_BA_W-1:0] m_col_ba,
    input logic [              `SL_TAG_W-1:0] m_col_tag
);

  localparam RN = `SL_RQ_DEPTH;
  localparam WN = `SL_WQ_DEPTH;

  wire [`SL_BANK_W-1:0] row_bank = {m_row_rank, m_row_bg, m_row_ba};
  wire [`SL_BANK_W-1:0] col_bank = {m_col_rank, m_col_bg, m_col_ba};
  wire row_pre = m_row_valid && row_from_queue && (m_row_cmd == `SL_CMD_PRE);
  wire row_act = m_row_valid && row_from_queue && (m_row_cmd == `SL_CMD_ACT);
  wire col_write = m_col_valid && ((m_col_cmd == `SL_CMD_WR) || m_col_tag[`SL_TAG_RMW]);
  wire [`SL_WQ_IDX_W-1:0] col_widx = m_col_tag[`SL_WQ_IDX_W-1:0];
  wire [`SL_WQ_IDX_W-1:0] row_widx = row_idx[`SL_WQ_IDX_W-1:0];
  wire col_rd = m_col_valid && (m_col_cmd == `SL_CMD_RD) && !m_col_tag[`SL_TAG_RMW];
  wire [`SL_RQ_IDX_W-1:0] col_ridx = m_col_tag[`SL_RQ_IDX_W-1:0];

  // Ages and banks of the entries, kept here. A read's age is its insert
  // cycle, a write's the cycle of its entry write, and a write written in the
  // cycle of a read insert counts as the older of the two.
  longint now;
  longint rd_time[RN];
  longint wr_time[WN];
  bit [`SL_BANK_W-1:0] rd_bank[RN];

  function automatic bit wr_older(longint wr, longint rd);
    return wr <= rd;
  endfunction

  // The same in the next cycle, for the hold flops written at this edge
  logic [RN-1:0] keep_next;
  logic [RN-1:0] aged_next;
  logic [RN-1:0] aged_ref;
  logic [WN-1:0] rd_keep_next;
  logic [WN-1:0] rd_wait_next;
  logic [RN-1:0] keep_ref;
  logic [WN-1:0] rd_keep_ref;
  logic [WN-1:0] rd_wait_ref;

  always_comb begin
    for (int i = 0; i < RN; i++) begin
      automatic bit ins = rq_ins_take && (rq_ins_idx == i);
      automatic bit [`SL_BANK_W-1:0] bank = ins ? s_ins_bank : rd_bank[i];
      automatic longint born = ins ? now : rd_time[i];
      keep_next[i] = 1'b0;
      aged_next[i] = 1'b0;
      for (int j = 0; j < WN; j++) begin
        if (wq_bank[j*`SL_BANK_W+:`SL_BANK_W] == bank && wr_older(wr_time[j], born)) begin
          if (wq_drain_hit[j]) keep_next[i] = 1'b1;
          if (wq_aged_pending[j]) aged_next[i] = 1'b1;
        end
      end
    end
    for (int j = 0; j < WN; j++) begin
      automatic bit written = wq_host_write[j] || wq_cp_take[j];
      automatic
      bit [`SL_BANK_W-1:0]
      bank = wq_cp_take[j] ? wq_cp_bank :
          (wq_host_write[j] ? wq_host_bank : wq_bank[j*`SL_BANK_W+:`SL_BANK_W]);
      automatic longint born = written ? now : wr_time[j];
      rd_keep_next[j] = 1'b0;
      rd_wait_next[j] = 1'b0;
      for (int i = 0; i < RN; i++) begin
        if (rd_bank[i] == bank && !wr_older(born, rd_time[i])) begin
          if (rq_pre_holder[i]) rd_keep_next[j] = 1'b1;
          if (rq_row_need[i]) rd_wait_next[j] = 1'b1;
        end
      end
    end
  end

  // State two cycles before a command, which the holds act on
  logic [WN-1:0] drain_hit_q, drain_hit_q2;
  logic [RN-1:0] holder_q, holder_q2, need_q, need_q2;
  bit [`SL_BANK_W-1:0] wr_bank_q[WN];
  bit [`SL_BANK_W-1:0] wr_bank_q2[WN];
  longint wr_time_q[WN];
  longint wr_time_q2[WN];
  bit [`SL_BANK_W-1:0] rd_bank_q[RN];
  bit [`SL_BANK_W-1:0] rd_bank_q2[RN];
  longint rd_time_q[RN];
  longint rd_time_q2[RN];

  // Best-effort reads past BE_CAP that waited when the last drain ended,
  // with no older write past WR_CAP left on their bank in the cycle before
  logic [RN-1:0] be_mark;
  logic [RN-1:0] behind_aged;
  logic [RN-1:0] behind_aged_q;

  always_comb begin
    for (int i = 0; i < RN; i++) begin
      behind_aged[i] = 1'b0;
      for (int j = 0; j < WN; j++) begin
        if (wq_aged_pending[j] && wq_bank[j*`SL_BANK_W+:`SL_BANK_W] == rd_bank[i] && wr_older(
                wr_time[j], rd_time[i]
            ))
          behind_aged[i] = 1'b1;
      end
    end
  end

  logic be_mark_q;
  logic starve_q;
  logic drain_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now          <= 0;
      keep_ref     <= '0;
      aged_ref     <= '0;
      rd_keep_ref  <= '0;
      rd_wait_ref  <= '0;
      drain_hit_q  <= '0;
      drain_hit_q2 <= '0;
      holder_q     <= '0;
      holder_q2    <= '0;
      need_q       <= '0;
      need_q2      <= '0;
      be_mark      <= '0;
      be_mark_q    <= 1'b0;
      starve_q     <= 1'b0;
      drain_q      <= 1'b0;
    end else begin
      now          <= now + 1;
      keep_ref     <= keep_next;
      aged_ref     <= aged_next;
      rd_keep_ref  <= rd_keep_next;
      rd_wait_ref  <= rd_wait_next;
      drain_hit_q  <= wq_drain_hit;
      drain_hit_q2 <= drain_hit_q;
      holder_q     <= rq_pre_holder;
      holder_q2    <= holder_q;
      need_q       <= rq_row_need;
      need_q2      <= need_q;
      for (int j = 0; j < WN; j++) begin
        wr_bank_q[j]  <= wq_bank[j*`SL_BANK_W+:`SL_BANK_W];
        wr_bank_q2[j] <= wr_bank_q[j];
        wr_time_q[j]  <= wr_time[j];
        wr_time_q2[j] <= wr_time_q[j];
        if (wq_host_write[j] || wq_cp_take[j]) wr_time[j] <= now;
      end
      for (int i = 0; i < RN; i++) begin
        rd_bank_q[i]  <= rd_bank[i];
        rd_bank_q2[i] <= rd_bank_q[i];
        rd_time_q[i]  <= rd_time[i];
        rd_time_q2[i] <= rd_time_q[i];
      end
      if (rq_ins_take) begin
        rd_time[rq_ins_idx] <= now;
        rd_bank[rq_ins_idx] <= s_ins_bank;
      end

      // Marks leave with the read's RD
      behind_aged_q <= behind_aged;
      be_mark   <= (drain_end ? (rq_wait & rq_be_aged & ~behind_aged_q) : be_mark) & ~(col_rd ? (RN'(1) << col_ridx) : '0);
      be_mark_q <= |be_mark;
      starve_q <= starve;
      drain_q <= drain;

      // During a drain the PRE for a read waits for the older writes that hit
      // the open row as drain work
      if (row_pre && !row_from_wq) begin
        for (int j = 0; j < WN; j++) begin
          a_rd_pre_older_write :
          assert (!(drain_hit_q2[j] && wr_bank_q2[j] == row_bank && wr_older(
              wr_time_q2[j], rd_time[row_idx]
          )))
          else
            $error(
                "PRE to bank %0d for read entry %0d while the older write %0d hits as drain work",
                row_bank,
                row_idx,
                j
            );
        end
      end

      // The PRE for a write waits for the older aged and urgent reads and
      // retries that hit the open row
      if (row_pre && row_from_wq) begin
        for (int i = 0; i < RN; i++) begin
          a_wr_pre_older_read :
          assert (!(holder_q2[i] && rd_bank_q2[i] == row_bank && !wr_older(
              wr_time[row_widx], rd_time_q2[i]
          )))
          else
            $error(
                "PRE to bank %0d for write entry %0d while the older read %0d hits",
                row_bank,
                row_widx,
                i
            );
        end
      end

      // No WR, merge RD or ACT of a write younger than an aged read that needs
      // the PRE or the ACT of the bank and can go on
      if (row_act && row_from_wq) begin
        for (int i = 0; i < RN; i++) begin
          a_wr_act_older_read :
          assert (!(need_q2[i] && rd_bank_q2[i] == row_bank && !wr_older(
              wr_time[row_widx], rd_time_q2[i]
          )))
          else
            $error(
                "ACT to bank %0d for write entry %0d while the older read %0d needs the row",
                row_bank,
                row_widx,
                i
            );
        end
      end
      if (col_write) begin
        for (int i = 0; i < RN; i++) begin
          a_wr_col_older_read :
          assert (!(need_q2[i] && rd_bank_q2[i] == col_bank && !wr_older(
              wr_time[col_widx], rd_time_q2[i]
          )))
          else
            $error(
                "column command of write entry %0d to bank %0d while the older read %0d needs the row",
                col_widx,
                col_bank,
                i
            );
        end
      end

      // No drain starts while a marked best-effort read waits, unless a write
      // is starved. A drain that no write past WR_CAP starts needs no aged
      // read pending, so the check covers every start.
      if (drain && !drain_q) begin
        a_drain_be_mark :
        assert (!be_mark_q || starve_q)
        else
          $error(
              "drain started while a best-effort read past BE_CAP left from the last drain waits"
          );
      end
    end
  end

  // The hold flops follow the order and banks kept here
  generate
    for (genvar i = 0; i < RN; i++) begin : g_rd
      a_rq_wr_keep :
      assert property (@(posedge clk) disable iff (!rst_n)
          rq_valid[i] |-> rq_wr_keep[i] == keep_ref[i])
      else
        $error("read entry %0d: write hold %b, older drain hits %b", i, rq_wr_keep[i], keep_ref[i]);
      a_rq_wr_aged :
      assert property (@(posedge clk) disable iff (!rst_n)
          rq_valid[i] |-> rq_wr_aged[i] == aged_ref[i])
      else
        $error(
            "read entry %0d: aged write flag %b, older aged writes %b",
            i,
            rq_wr_aged[i],
            aged_ref[i]
        );
    end
    for (genvar j = 0; j < WN; j++) begin : g_wr
      a_wq_rd_keep :
      assert property (@(posedge clk) disable iff (!rst_n)
          wq_valid[j] |-> wq_rd_keep[j] == rd_keep_ref[j])
      else
        $error(
            "write entry %0d: PRE hold %b, older read hits %b", j, wq_rd_keep[j], rd_keep_ref[j]
        );
      a_wq_rd_wait :
      assert property (@(posedge clk) disable iff (!rst_n)
          wq_valid[j] |-> wq_rd_wait[j] == rd_wait_ref[j])
      else
        $error(
            "write entry %0d: column hold %b, older reads needing the PRE %b",
            j,
            wq_rd_wait[j],
            rd_wait_ref[j]
        );
    end
  endgenerate

endmodule
