// Bound assertions of the write queue's row order on one bank
module sl_sched_wq_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 drain,
    input logic [             `SL_WQ_DEPTH-1:0] valid,
    input logic [  `SL_WQ_DEPTH*`SL_BANK_W-1:0] bank_flat,
    input logic [`SL_WQ_DEPTH*`SL_WQ_DEPTH-1:0] older,
    input logic [`SL_WQ_DEPTH*`SL_WQ_DEPTH-1:0] same_bank,
    input logic [             `SL_WQ_DEPTH-1:0] aged,
    input logic [             `SL_WQ_DEPTH-1:0] needs_row,
    input logic [             `SL_WQ_DEPTH-1:0] open_now,
    input logic [             `SL_WQ_DEPTH-1:0] hit_now,
    input logic [             `SL_WQ_DEPTH-1:0] hit_src,
    input logic [             `SL_WQ_DEPTH-1:0] agg_block,
    input logic [            `SL_NUM_BANKS-1:0] bank_stuck,
    input logic [            `SL_NUM_BANKS-1:0] bank_pre_ok,
    input logic [            `SL_NUM_BANKS-1:0] bank_off,
    input logic                                 last_act,
    input logic [               `SL_BANK_W-1:0] last_bank,
    input logic                                 row_live,
    input logic [               `SL_BANK_W-1:0] row_live_bank,
    input logic [             `SL_WQ_DEPTH-1:0] row_w,
    input logic [             `SL_WQ_DEPTH-1:0] col_wr,
    input logic [             `SL_WQ_DEPTH-1:0] col_rmw,
    input logic [             `SL_WQ_DEPTH-1:0] rd_keep
);

  localparam N = `SL_WQ_DEPTH;

  function automatic logic [`SL_BANK_W-1:0] bank_of(int e);
    return bank_flat[e*`SL_BANK_W+:`SL_BANK_W];
  endfunction

  // Reference of both holds from the entries' bank fields, one cycle late
  // like the queue's own
  logic [N-1:0] need;
  logic [N-1:0] older_hit_next;
  logic [N-1:0] older_need_next;
  logic [N-1:0] older_hit;
  logic [N-1:0] older_need;
  logic [N-1:0] pre_ready;
  logic         pairs_ok;

  always_comb begin
    pairs_ok = 1'b1;
    for (int i = 0; i < N; i++) begin
      need[i] = aged[i] & needs_row[i] & open_now[i] & ~hit_now[i] & ~agg_block[i] &
          ~bank_stuck[bank_of(i)];
      pre_ready[i] = aged[i] & needs_row[i] & open_now[i] & ~hit_now[i] &
          bank_pre_ok[bank_of(i)] & ~bank_off[bank_of(i)] & ~(
          last_act & (last_bank == bank_of(i))) & ~(row_live & (row_live_bank == bank_of(i)));
    end
    for (int i = 0; i < N; i++) begin
      older_hit_next[i]  = 1'b0;
      older_need_next[i] = 1'b0;
      for (int j = 0; j < N; j++) begin
        if (older[i*N+j] && bank_of(i) == bank_of(j)) begin
          older_hit_next[i]  = older_hit_next[i] | (drain & hit_src[j]);
          older_need_next[i] = older_need_next[i] | need[j];
        end
        if (valid[i] && valid[j] && i != j && same_bank[i*N+j] != (bank_of(i) == bank_of(j)))
          pairs_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_hit  <= '0;
      older_need <= '0;
    end else begin
      older_hit  <= older_hit_next & valid;
      older_need <= older_need_next & valid;
    end
  end

  // Same-bank pairs of valid entries follow their bank fields
  a_same_bank :
  assert property (@(posedge clk) disable iff (!rst_n) pairs_ok)
  else $error("sl_sched_wq: same-bank pair differs from the entries' banks");

  // The PRE of an aged write waits for the older drain writes and merge reads
  // that hit the open row, and for no other write. The holds by older reads
  // are checked with the cross-queue order.
  a_pre_older_hit :
  assert property (@(posedge clk) disable iff (!rst_n) (row_w & aged & open_now & older_hit) == '0)
  else $error("sl_sched_wq: PRE of an aged write while an older write hits the open row");

  a_pre_younger_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pre_ready & valid & ~older_hit & ~rd_keep & ~row_w) == '0)
  else $error("sl_sched_wq: PRE of an aged write held with no older write hitting the open row");

  // No WR and no merge RD of a younger write while an older aged write needs
  // the PRE of its bank
  a_younger_col :
  assert property (@(posedge clk) disable iff (!rst_n) ((col_wr | col_rmw) & older_need) == '0)
  else
    $error(
        "sl_sched_wq: column command of a younger write while an older aged write needs the PRE"
    );

endmodule
