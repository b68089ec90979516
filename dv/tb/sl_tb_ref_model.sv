// Transaction-level reference model of the controller as seen at its ports

`timescale 1ns / 1ps

package sl_tb_pkg;

  import sl_tb_ecc_pkg::*;

  localparam longint FOREVER = 64'h7FFF_FFFF_FFFF_FFFF;

  typedef enum int {
    FAULT_NONE   = 0,
    FAULT_SLVERR = 1,
    FAULT_EITHER = 2
  } fault_e;

  // Address map as programmed
  class sl_tb_map;
    bit [5:0] select[32];
    int row_bits = 16;
    bit rank_en = 1;
    bit [17:0] hash_bg[3];
    bit [17:0] hash_ba[2];

    function new();
      bit [31:0] regs[8] = '{
          32'h02_01_0D_00,
          32'h06_05_04_03,
          32'h0A_09_08_07,
          32'h0F_0E_0C_0B,
          32'h13_12_11_10,
          32'h17_16_15_14,
          32'h1B_1A_19_18,
          32'h1F_1E_1D_1C
      };
      set_selects(regs);
      foreach (hash_bg[i]) hash_bg[i] = 0;
      foreach (hash_ba[i]) hash_ba[i] = 0;
    endfunction

    function void set_selects(bit [31:0] regs[8]);
      for (int i = 0; i < 32; i++) select[i] = regs[i/4][8*(i%4)+:6];
    endfunction

    function bit [31:0] select_register(int n);
      bit [31:0] value = 0;
      for (int i = 0; i < 4; i++) value[8*i+:6] = select[4*n+i];
      return value;
    endfunction

    function int range_bits();
      return 6 + 1 + rank_en + 3 + 2 + 7 + row_bits;
    endfunction

    function void decode(bit [33:0] line, output int sc, output int rank, output int bg,
                         output int ba, output int row, output int col);
      bit [17:0] r = 0;
      bit [ 2:0] g;
      bit [ 1:0] a;
      bit [ 6:0] c;
      for (int i = 0; i < 18; i++) if (i < row_bits) r[i] = line[select[14+i]];
      for (int i = 0; i < 3; i++) g[i] = line[select[2+i]] ^ (^(r & hash_bg[i]));
      for (int i = 0; i < 2; i++) a[i] = line[select[5+i]] ^ (^(r & hash_ba[i]));
      for (int i = 0; i < 7; i++) c[i] = line[select[7+i]];
      sc   = line[select[0]];
      rank = rank_en ? line[select[1]] : 0;
      bg   = g;
      ba   = a;
      row  = r;
      col  = c;
    endfunction

    function bit [30:0] fold(bit [33:0] line);
      int sc, rank, bg, ba, row, col;
      decode(line, sc, rank, bg, ba, row, col);
      return fold_address(rank[0], bg[2:0], ba[1:0], row[17:0], col[6:0]);
    endfunction

    function int subchannel(bit [33:0] line);
      int sc, rank, bg, ba, row, col;
      decode(line, sc, rank, bg, ba, row, col);
      return sc;
    endfunction

    // Line address from a DRAM location, for the test's own address choices
    function bit [33:0] line_of(int sc, int rank, int bg, int ba, int row, int col);
      bit [33:0] line = 0;
      bit [17:0] r = row;
      bit [ 2:0] g = bg;
      bit [ 1:0] a = ba;
      for (int i = 0; i < 18; i++) if (i < row_bits) line[select[14+i]] = r[i];
      for (int i = 0; i < 3; i++) line[select[2+i]] = g[i] ^ (^(r & hash_bg[i]));
      for (int i = 0; i < 2; i++) line[select[5+i]] = a[i] ^ (^(r & hash_ba[i]));
      for (int i = 0; i < 7; i++) line[select[7+i]] = col[i];
      line[select[0]] = sc[0];
      if (rank_en) line[select[1]] = rank[0];
      return line;
    endfunction
  endclass

  // Spare reserve and the redirects of spared banks. Row r of a spared bank F goes to the
  // reserve of bank r / (rows / 32), counting the rank's banks other than F, at offset
  // r mod (rows / 32); a PPR staging row is placed by the same function with F the row's bank.
  class sl_tb_spare_map;
    int row_bits = 16;
    int reserve_j = 0;
    int spared[2][2];

    // The row of a PPR in progress, whose lines the staging row can hold
    bit ppr_valid = 0;
    int ppr_sc;
    int ppr_rank;
    int ppr_bank;
    int ppr_row;

    function new();
      clear();
    endfunction

    function void clear();
      foreach (spared[sc, rank]) spared[sc][rank] = -1;
      ppr_valid = 0;
    endfunction

    // MAP_CFG.RESERVE j makes the top 2^(ROW_BITS - j) rows the reserve, 6 and 7 counting as 5
    function int reserve_rows();
      int j = (reserve_j > 5) ? 5 : reserve_j;
      return (j == 0 || row_bits < 5) ? 0 : 1 << (row_bits - j);
    endfunction

    function bit in_reserve(int row);
      return reserve_rows() > 0 && row >= reserve_first();
    endfunction

    function int rows();
      return 1 << row_bits;
    endfunction

    function int unit_rows();
      return (row_bits >= 5) ? 1 << (row_bits - 5) : 1;
    endfunction

    // First row of the reserve, and the rows a spared bank keeps
    function int reserve_first();
      return rows() - reserve_rows();
    endfunction

    function void redirect(int from_bank, int row, output int bank, output int new_row);
      int q = row / unit_rows();
      bank = (q < from_bank) ? q : q + 1;
      new_row = reserve_first() + row % unit_rows();
    endfunction

    // Logical row of a spared bank that a reserve row holds, or -1
    function int spared_row_at(int from_bank, int bank, int row);
      int offset = row - reserve_first();
      int q;
      int r;
      if (from_bank < 0 || bank == from_bank || offset < 0 || offset >= unit_rows()) return -1;
      q = (bank < from_bank) ? bank : bank - 1;
      r = q * unit_rows() + offset;
      return (r < reserve_first()) ? r : -1;
    endfunction

    // Physical bank and row of a logical one after every completed sparing
    function void physical(int sc, int rank, int bank, int row, output int out_bank,
                           output int out_row);
      out_bank = bank;
      out_row  = row;
      if (spared[sc][rank] == bank) redirect(bank, row, out_bank, out_row);
    endfunction
  endclass

  // Error tracking of the repair unit, fed with the decode events in log order: the row table,
  // the bank counts, the candidates and the failed devices. Requests are not modelled; the tests
  // that make them say what became of them.
  typedef struct {
    bit valid;
    int sc;
    int rank;
    int bank;
    int row;
    int count;
    int dev;
    bit dev_valid;
    bit ue;
    bit cand;
  } repair_entry_t;

  class sl_tb_repair_model;
    int ppr_thresh = 16;
    int bank_thresh = 4;
    int dev_thresh = 8;
    bit [31:0] ppr_res = 0;
    repair_entry_t entries[16];
    int bank_count[128];
    bit bank_cand[128];
    bit [63:0] dev_map[2][10];
    bit [9:0] dev_failed[2];
    bit [31:0] cand_row = 0;
    bit [31:0] cand_bank = 0;
    int new_candidate_rows = 0;

    // An event whose finality the model cannot tell makes the table unknown from then on
    bit unknown = 0;

    function new();
      clear();
    endfunction

    function void clear();
      foreach (entries[e]) entries[e] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
      foreach (bank_count[b]) bank_count[b] = 0;
      foreach (bank_cand[b]) bank_cand[b] = 0;
      foreach (dev_map[sc, d]) dev_map[sc][d] = 0;
      dev_failed[0] = 0;
      dev_failed[1] = 0;
      cand_row = 0;
      cand_bank = 0;
      new_candidate_rows = 0;
      unknown = 0;
      ppr_res = 0;
      ppr_thresh = 16;
      bank_thresh = 4;
      dev_thresh = 8;
    endfunction

    function bit [31:0] location(int sc, int rank, int bank, int row);
      bit [31:0] word = 0;
      word[17:0] = row;
      word[19:18] = bank % 4;
      word[22:20] = bank / 4;
      word[23] = rank;
      word[24] = sc;
      return word;
    endfunction

    // final: 1 no retry follows, 0 one does, 2 unknown
    function void decode_event(int kind, int sc, bit [30:0] fold, int position, int final_state);
      int rank = fold[30];
      int bank = fold[29:25];
      int row = fold[24:7];
      int hit = -1;
      int e;
      int device = 15;
      if (kind == 4) return;
      if (kind != 1 && final_state == 0) return;
      if (kind != 1 && final_state == 2) begin
        unknown = 1;
        return;
      end
      // Codeword positions 0 and 1 are stored on devices 8 and 9, position i of 2 to 9 on
      // device i - 2
      if (kind == 1 && position < 10) begin
        device = (position < 2) ? position + 8 : position - 2;
        dev_map[sc][device][rank*32+bank] = 1;
        if ($countones(dev_map[sc][device]) > (dev_thresh == 0 ? 1 : dev_thresh))
          dev_failed[sc][device] = 1;
      end
      foreach (entries[i])
      if (entries[i].valid && entries[i].sc == sc && entries[i].rank == rank &&
          entries[i].bank == bank && entries[i].row == row)
        hit = i;
      if (hit >= 0) e = hit;
      else begin
        e = -1;
        foreach (entries[i]) if (e < 0 && !entries[i].valid) e = i;
        if (e < 0) begin
          e = 0;
          foreach (entries[i]) if (entries[i].count < entries[e].count) e = i;
        end
        entries[e] = '{1, sc, rank, bank, row, 0, 0, 0, 0, 0};
      end
      if (kind == 1) begin
        if (entries[e].count < 255) entries[e].count++;
        entries[e].dev = device;
        entries[e].dev_valid = 1;
      end else entries[e].ue = 1;
      if (!entries[e].cand && (kind != 1 || entries[e].count >= (ppr_thresh == 0 ? 1 : ppr_thresh)))
      begin
        int b = sc * 64 + rank * 32 + bank;
        entries[e].cand = 1;
        new_candidate_rows++;
        cand_row = location(sc, rank, bank, row);
        if (bank_count[b] < 15) bank_count[b]++;
        if (!bank_cand[b] && (bank_count[b] >= (bank_thresh == 0 ? 1 : bank_thresh) ||
                              !ppr_res[16*sc+8*rank+bank/4])) begin
          bank_cand[b] = 1;
          cand_bank = location(sc, rank, bank, 0);
        end
      end
    endfunction

    function void row_repaired(int sc, int rank, int bank, int row);
      ppr_res[16*sc+8*rank+bank/4] = 0;
      foreach (entries[i])
      if (entries[i].valid && entries[i].sc == sc && entries[i].rank == rank &&
          entries[i].bank == bank && entries[i].row == row)
        entries[i].valid = 0;
    endfunction

    function void bank_spared(int sc, int rank, int bank);
      foreach (entries[i])
      if (entries[i].valid && entries[i].sc == sc && entries[i].rank == rank &&
          entries[i].bank == bank)
        entries[i].valid = 0;
      bank_cand[sc*64+rank*32+bank] = 0;
    endfunction
  endclass

  // Firewall window set of one port
  typedef struct {
    bit [31:0] base[4];
    bit [31:0] limit[4];
  } fw_set_t;

  // One AXI burst
  class sl_tb_burst;
    static int next_seq = 0;
    int seq;
    int port;
    bit write;
    bit [7:0] id;
    bit [39:0] addr;
    int len;
    int size;
    int burst;
    bit [255:0] data[$];
    bit [31:0] strb[$];
    bit streaming;

    longint t_issue = -1;
    longint t_accept = -1;
    longint t_done = -1;
    longint t_first_valid = -1;
    bit done;
    bit dropped;
    bit [1:0] resp;
    bit may_okay;
    bit may_decerr;
    bit got_decerr;
    int beats_seen;
    int latency = -1;
    bit [255:0] rdata[$];
    bit [1:0] rresp_beats[$];

    function new(int port = 0, bit write = 0, bit [39:0] addr = 0, int len = 0, int size = 5,
                 int burst = 1, bit [7:0] id = 0);
      this.seq = next_seq++;
      this.port = port;
      this.write = write;
      this.addr = addr;
      this.len = len;
      this.size = size;
      this.burst = burst;
      this.id = id;
    endfunction

    function int bytes_per_beat();
      return 1 << size;
    endfunction

    // Start address of beat n, per the AXI burst rules
    function bit [39:0] beat_address(int n);
      bit [39:0] nb = bytes_per_beat();
      bit [39:0] aligned = addr & ~(nb - 1);
      bit [39:0] wrap_size = nb * (len + 1);
      bit [39:0] wrap_base = addr & ~(wrap_size - 1);
      bit [39:0] a;
      if (burst == 0) return addr;
      if (n == 0) return addr;
      if (burst == 1) return aligned + n * nb;
      a = aligned + n * nb;
      if (a >= wrap_base + wrap_size) a -= wrap_size;
      return a;
    endfunction

    // Bytes of beat n: [first, last]. Loops over them stop at last + 1, which wraps to 0 for a
    // beat at the top of the address space where "a <= last" would never end.
    function void beat_bytes(int n, output bit [39:0] first, output bit [39:0] last);
      bit [39:0] nb = bytes_per_beat();
      first = beat_address(n);
      last  = (first & ~(nb - 1)) + nb - 1;
    endfunction

    function void extent(output bit [39:0] low, output bit [39:0] high);
      bit [39:0] f, l;
      low  = '1;
      high = 0;
      for (int n = 0; n <= len; n++) begin
        beat_bytes(n, f, l);
        if (f < low) low = f;
        if (l > high) high = l;
      end
    endfunction

    // Fill a write with data and byte strobes on the active lanes
    function void fill_random(int strobe_pct = 100);
      data.delete();
      strb.delete();
      for (int n = 0; n <= len; n++) begin
        bit [255:0] d;
        bit [ 31:0] s = 0;
        bit [39:0] f, l;
        for (int w = 0; w < 8; w++) d[32*w+:32] = $urandom;
        beat_bytes(n, f, l);
        for (bit [39:0] a = f; a != l + 40'd1; a++)
        if ($urandom_range(99) < strobe_pct) s[a[4:0]] = 1;
        data.push_back(d);
        strb.push_back(s);
      end
    endfunction

    function string describe();
      return $sformatf(
          "%s port %0d id %0d addr 0x%010h len %0d size %0d burst %0d seq %0d",
          write ? "write" : "read",
          port,
          id,
          addr,
          len,
          size,
          burst,
          seq
      );
    endfunction
  endclass

  // One write burst's effect on one line
  class sl_tb_write_record;
    int port;
    int seq;
    longint t_aw;
    longint t_b = FOREVER;
    bit committed;
    bit maybe;
    bit beat;
    bit [63:0] mask;
    bit [511:0] data;
  endclass

  class sl_tb_line;
    bit [511:0] base;
    sl_tb_write_record records[$];
  endclass

  // One decode event as the error log should hold it
  class sl_tb_ras_event;
    int kind;
    bit [7:0] requesters;
    int sc;
    int retry;
    bit [30:0] fold;
    bit [31:0] syndrome;
    longint t;

    // Register images of the record: ERRLOG_INFO without its requester, ERRLOG_ADDR, ERRLOG_SYND
    function bit agrees_with(bit [31:0] info, bit [31:0] addr, bit [31:0] synd);
      if (info[2:0] != kind || info[8] != sc || !requesters[info[6:4]]) return 0;
      if ((info & ~32'h0000_0377) != 0) return 0;
      if (retry != 2 && info[9] != retry) return 0;
      return addr == {1'b0, fold} && synd == syndrome;
    endfunction

    function string describe();
      string who = "";
      for (int p = 0; p < 8; p++) if (requesters[p]) who = {who, $sformatf("%0d", p)};
      return $sformatf(
          "%s sc %0d requester {%s} retry %s fold 0x%08h syndrome 0x%08h at cycle %0d",
          kind == 1 ? "CE" : kind == 2 ? "UE" : kind == 3 ? "MISADDR" : "POISON",
          sc,
          who,
          retry == 2 ? "0/1" : $sformatf(
              "%0d", retry
          ),
          fold,
          syndrome,
          t
      );
    endfunction
  endclass

  class sl_tb_ref_model;
    sl_tb_map map;
    sl_tb_spare_map spare;
    sl_tb_repair_model repair;
    fw_set_t fw_current[6];
    fw_set_t fw_previous[6];
    longint fw_change_start[6];
    longint fw_change_end[6];

    sl_tb_line lines[bit [33:0]];
    sl_tb_burst reads_outstanding[$];

    fault_e sc_fault[2];
    fault_e line_fault[bit [33:0]];
    fault_e line_poison[bit [33:0]];

    // Lines with a full write accepted while their subchannel's reads fail. A read of such a
    // line can forward from the queued write and return its data with OKAY.
    bit forwardable[bit [33:0]];

    int errors = 0;
    int checks = 0;
    int max_messages = 30;

    longint rd_bytes[6];
    longint wr_bytes[6];
    int decerr_bursts[6];
    int bursts_done[6];
    int slverr_beats[6];
    int either_reads = 0;
    int either_misses = 0;
    int worst_latency[6];
    int streaming_worst = 0;
    int streaming_count = 0;

    // Reliability reports, predicted from every DRAM read the DFI returns
    bit ras_retry_en = 1;
    bit ras_scrub_seen = 0;
    bit [14:0] irq_mask = 0;
    bit [14:0] irq_status = 0;
    longint err_count[5];

    // Copy reads the block may be making: source rows, by {sc, rank, bg, ba, row}
    bit copy_rows[bit [24:0]];
    longint scrub_wb_drops = 0;
    bit scrub_wb_drops_known = 1;
    sl_tb_ras_event ras_events[$];
    sl_tb_ras_event ras_log[$];
    bit ras_log_ovf = 0;
    int retry_pending[bit [31:0]];
    bit [5:0] partial_writers[bit [33:0]];
    longint dram_reads[2];
    longint rd_unexpected = 0;

    function new();
      map    = new();
      spare  = new();
      repair = new();
      for (int p = 0; p < 6; p++) begin
        for (int w = 0; w < 4; w++) begin
          fw_current[p].base[w]  = (w == 0) ? 32'hC000_0000 : 0;
          fw_current[p].limit[w] = (w == 0) ? 32'h0FFF_FFFF : 0;
        end
        fw_previous[p] = fw_current[p];
        fw_change_start[p] = FOREVER;
        fw_change_end[p] = FOREVER;
      end
      sc_fault[0] = FAULT_NONE;
      sc_fault[1] = FAULT_NONE;
      clear_counters();
    endfunction

    // Reliability state after a reset of the block
    function void ras_reset();
      ras_retry_en = 1;
      ras_scrub_seen = 0;
      irq_mask = 0;
      irq_status = 0;
      foreach (err_count[i]) err_count[i] = 0;
      scrub_wb_drops = 0;
      scrub_wb_drops_known = 1;
      ras_events.delete();
      ras_log.delete();
      copy_rows.delete();
      spare.clear();
      repair.clear();
      ras_log_ovf = 0;
      retry_pending.delete();
      partial_writers.delete();
      dram_reads[0] = 0;
      dram_reads[1] = 0;
      rd_unexpected = 0;
    endfunction

    // A cycle of read data that no RD of the block's current life asked for
    function void unexpected_read_data();
      rd_unexpected++;
      irq_status[5] = 1;
    endfunction

    // Register writes as the APB port takes them
    function void register_written(bit [15:0] addr, bit [31:0] data);
      case (addr)
        16'h000C: irq_status &= ~data[14:0];
        16'h0010: irq_mask = data[14:0];
        16'h0240: begin
          ras_retry_en = data[0];
          if (data[1]) ras_scrub_seen = 1;
        end
        16'h0260: if (data[8]) ras_log_ovf = 0;
        16'h0284: begin
          repair.ppr_thresh  = data[7:0];
          repair.bank_thresh = data[11:8];
          repair.dev_thresh  = data[19:16];
        end
        16'h02AC: repair.ppr_res = data;
        16'h0270: if (data[0] && ras_log.size() > 0) void'(ras_log.pop_front());
        default:  ;
      endcase
    endfunction

    // Who may have sent a DRAM read of a line: ports with a read or a partial write of it
    // outstanding, and the scrubber once it has been enabled
    function bit [7:0] requesters_of(bit [33:0] line, longint t, output bit [7:0] readers);
      bit [7:0] who = 0;
      readers = 0;
      foreach (reads_outstanding[i]) begin
        sl_tb_burst b = reads_outstanding[i];
        bit [39:0] low, high;
        if (!b.may_okay || b.t_accept > t) continue;
        b.extent(low, high);
        if (low[39:6] <= line && high[39:6] >= line) readers[b.port] = 1;
      end
      who = readers;
      if (partial_writers.exists(line)) who[5:0] |= partial_writers[line];
      if (ras_scrub_seen) who[6] = 1;
      return who;
    endfunction

    // Logical lines that a physical line of one subchannel can hold
    function void logical_lines(int sc, bit [30:0] fold, ref longint lines_out[3]);
      int rank = fold[30];
      int bank = fold[29:25];
      int row = fold[24:7];
      int col = fold[6:0];
      int r;
      lines_out[0]   = map.line_of(sc, rank, bank / 4, bank % 4, row, col);
      spare.row_bits = map.row_bits;
      if (spare.in_reserve(row)) lines_out[0] = -1;
      r = spare.spared_row_at(spare.spared[sc][rank], bank, row);
      if (r >= 0)
        lines_out[1] = map.line_of(
            sc, rank, spare.spared[sc][rank] / 4, spare.spared[sc][rank] % 4, r, col
        );
      if (spare.ppr_valid && spare.ppr_sc == sc && spare.ppr_rank == rank) begin
        int staged_bank, staged_row;
        spare.redirect(spare.ppr_bank, spare.ppr_row, staged_bank, staged_row);
        if (bank == staged_bank && row == staged_row)
          lines_out[2] = map.line_of(
              sc, rank, spare.ppr_bank / 4, spare.ppr_bank % 4, spare.ppr_row, col
          );
      end
    endfunction

    // Every DRAM read as returned on the DFI, decoded with the independent code model
    function void dram_decode(int sc, bit [30:0] fold, image_t image, longint t);
      decode_t outcome = decode_line(image, fold);
      bit [31:0] key = {sc[0], fold};
      int kind = log_type(outcome.result);
      bit [33:0] line;
      bit [7:0] readers;
      longint logical[3];
      bit partial;
      sl_tb_ras_event e;
      dram_reads[sc]++;
      if (kind == 0) begin
        if (retry_pending.exists(key)) retry_pending.delete(key);
        return;
      end
      e = new();
      e.kind = kind;
      e.sc = sc;
      e.fold = fold;
      e.syndrome = outcome.syndrome;
      e.t = t;
      // Every logical line the physical one can hold: its own, and while a bank is spared or a
      // row is staged, the line redirected into this reserve row
      e.requesters = 0;
      readers = 0;
      partial = 0;
      foreach (logical[i]) logical[i] = -1;
      logical_lines(sc, fold, logical);
      foreach (logical[i]) begin
        bit [7:0] line_readers;
        if (logical[i] < 0) continue;
        line = logical[i];
        e.requesters |= requesters_of(line, t, line_readers);
        readers |= line_readers;
        if (partial_writers.exists(line)) partial = 1;
      end
      if (copy_rows.exists({sc[0], fold[30:7]})) begin
        e.requesters[7] = 1;
        readers[7] = 1;
      end

      // A host or copy read with a bad first decode reads once more, merge and scrub reads
      // never do, and a poisoned line is never retried. When other requesters could have sent
      // the read, the retry flag may be either.
      e.retry = 0;
      if (retry_pending.exists(key)) begin
        e.retry = retry_pending[key];
        retry_pending.delete(key);
      end
      if (e.retry != 1 && readers != 0 && ras_retry_en && kind inside {2, 3})
        retry_pending[key] = (e.retry == 0 && !ras_scrub_seen && !partial) ? 1 : 2;

      begin
        int final_state = 1;
        if (retry_pending.exists(key)) final_state = (retry_pending[key] == 1) ? 0 : 2;
        repair.decode_event(kind, sc, fold, outcome.position, final_state);
      end
      err_count[kind]++;
      irq_status[kind==4?14 : kind-1] = 1;
      ras_events.push_back(e);
      if (ras_log.size() < 8) ras_log.push_back(e);
      else begin
        ras_log_ovf   = 1;
        irq_status[3] = 1;
      end
    endfunction

    // Index in the predicted log of the record the block shows, 0 or -1. Events enter the log
    // in decode order, subchannel 0 first within a cycle, which is the order the model sees them.
    function int find_log_record(bit [31:0] info, bit [31:0] addr, bit [31:0] synd);
      if (ras_log.size() > 0 && ras_log[0].agrees_with(info, addr, synd)) return 0;
      return -1;
    endfunction

    function void clear_counters();
      for (int p = 0; p < 6; p++) begin
        rd_bytes[p] = 0;
        wr_bytes[p] = 0;
        decerr_bursts[p] = 0;
        bursts_done[p] = 0;
        slverr_beats[p] = 0;
        worst_latency[p] = 0;
      end
      ras_reset();
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= max_messages) $error("[model] %s", message);
    endfunction

    function void check(bit condition, string message);
      checks++;
      if (!condition) fail(message);
    endfunction

    // Firewall updates: the new set is certain only once the commit is seen complete
    function void fw_commit_started(int port, fw_set_t windows, longint t);
      fw_previous[port] = fw_current[port];
      fw_current[port] = windows;
      fw_change_start[port] = t;
      fw_change_end[port] = FOREVER;
    endfunction

    function void fw_commit_seen(int port, longint t);
      fw_change_end[port] = t;
    endfunction

    function void fw_reset();
      sl_tb_ref_model fresh = new();
      fw_current = fresh.fw_current;
      fw_previous = fresh.fw_previous;
      fw_change_start = fresh.fw_change_start;
      fw_change_end = fresh.fw_change_end;
    endfunction

    function bit window_allows(fw_set_t windows, bit write, bit [39:0] low, bit [39:0] high);
      for (int w = 0; w < 4; w++) begin
        bit enabled = write ? windows.base[w][30] : windows.base[w][31];
        if (enabled && low[39:12] >= windows.base[w][27:0] && high[39:12] <= windows.limit[w][27:0])
          return 1;
      end
      return 0;
    endfunction

    function bit line_in_reserve(bit [33:0] line);
      int sc, rank, bg, ba, row, col;
      map.decode(line, sc, rank, bg, ba, row, col);
      spare.row_bits = map.row_bits;
      return spare.in_reserve(row);
    endfunction

    // Which responses a burst may get, decided at its acceptance
    function void classify(sl_tb_burst b);
      bit [39:0] low, high;
      bit in_range;
      bit allow_current, allow_previous;
      b.extent(low, high);
      in_range = (high >> map.range_bits()) == 0 && !line_in_reserve(low[39:6]);
      allow_current = window_allows(fw_current[b.port], b.write, low, high);
      allow_previous = window_allows(fw_previous[b.port], b.write, low, high);
      if (b.t_accept < fw_change_start[b.port]) allow_current = allow_previous;
      else if (b.t_accept > fw_change_end[b.port]) allow_previous = allow_current;
      b.may_okay   = in_range && (allow_current || allow_previous);
      b.may_decerr = !in_range || !allow_current || !allow_previous;
    endfunction

    // Line images of a write burst, beats applied in order
    function void write_lines(sl_tb_burst b, ref bit [63:0] masks[bit [33:0]],
                              ref bit [511:0] datas[bit [33:0]]);
      for (int n = 0; n <= b.len; n++) begin
        bit [39:0] f, l;
        b.beat_bytes(n, f, l);
        for (bit [39:0] a = f; a != l + 40'd1; a++) begin
          bit [33:0] line = a[39:6];
          if (!b.strb[n][a[4:0]]) continue;
          if (!masks.exists(line)) begin
            masks[line] = 0;
            datas[line] = 0;
          end
          masks[line][a[5:0]] = 1;
          datas[line][8*a[5:0]+:8] = b.data[n][8*a[4:0]+:8];
        end
      end
    endfunction

    function sl_tb_line get_line(bit [33:0] line);
      if (!lines.exists(line)) lines[line] = new();
      return lines[line];
    endfunction

    function void forget_forwardable(int sc);
      bit [33:0] stale[$];
      foreach (forwardable[line]) if (map.subchannel(line) == sc) stale.push_back(line);
      foreach (stale[i]) forwardable.delete(stale[i]);
    endfunction

    function fault_e fault_of(bit [33:0] line);
      fault_e f = sc_fault[map.subchannel(line)];
      if (line_fault.exists(line) && line_fault[line] > f) f = line_fault[line];
      if (line_poison.exists(line) && line_poison[line] > f) f = line_poison[line];
      return f;
    endfunction

    // Write accepted: its lines become possible values for overlapping reads
    function void write_accepted(sl_tb_burst b, longint t);
      bit [ 63:0] masks[bit [33:0]];
      bit [511:0] datas[bit [33:0]];
      b.t_accept = t;
      classify(b);
      if (!b.may_okay) return;
      write_lines(b, masks, datas);
      if (b.burst == 0) fixed_beats(b, t);
      foreach (masks[line]) begin
        sl_tb_write_record r = new();
        if (masks[line] == '1 && sc_fault[map.subchannel(line)] != FAULT_NONE)
          forwardable[line] = 1;
        if (masks[line] != '1) begin
          if (!partial_writers.exists(line)) partial_writers[line] = 0;
          partial_writers[line][b.port] = 1;
        end
        r.port = b.port;
        r.seq  = b.seq;
        r.t_aw = t;
        r.mask = masks[line];
        r.data = datas[line];
        get_line(line).records.push_back(r);
      end
    endfunction

    // A FIXED write stores its line once per beat, so until its B an overlapping read may see
    // any beat. These records carry the beats before the last and never fold into the base.
    function void fixed_beats(sl_tb_burst b, longint t);
      for (int n = 0; n < b.len; n++) begin
        bit [39:0] f, l;
        sl_tb_write_record r = new();
        r.port = b.port;
        r.seq  = b.seq;
        r.t_aw = t;
        r.beat = 1;
        b.beat_bytes(n, f, l);
        for (bit [39:0] a = f; a != l + 40'd1; a++)
        if (b.strb[n][a[4:0]]) begin
          r.mask[a[5:0]] = 1;
          r.data[8*a[5:0]+:8] = b.data[n][8*a[4:0]+:8];
        end
        if (r.mask != 0) get_line(f[39:6]).records.push_back(r);
      end
    endfunction

    function void drop_records(sl_tb_burst b);
      foreach (lines[line]) begin
        sl_tb_line li = lines[line];
        for (int i = li.records.size() - 1; i >= 0; i--)
        if (li.records[i].seq == b.seq) li.records.delete(i);
      end
    endfunction

    function void write_done(sl_tb_burst b, bit [1:0] bresp, longint t);
      bit [ 63:0] masks[bit [33:0]];
      bit [511:0] datas[bit [33:0]];
      b.t_done = t;
      b.done   = 1;
      b.resp   = bresp;
      bursts_done[b.port]++;
      check(bresp == 2'b00 && b.may_okay || bresp == 2'b11 && b.may_decerr, $sformatf(
            "%s: bresp %0d, expected %s%s",
            b.describe(),
            bresp,
            b.may_okay ? "OKAY " : "",
            b.may_decerr ? "DECERR" : ""
            ));
      if (bresp == 2'b11) begin
        decerr_bursts[b.port]++;
        if (b.may_okay) drop_records(b);
        return;
      end
      wr_bytes[b.port] += (b.len + 1) * b.bytes_per_beat();
      write_lines(b, masks, datas);
      foreach (masks[line]) begin
        sl_tb_line li = get_line(line);
        fault_e f = fault_of(line);
        foreach (li.records[i])
        if (li.records[i].seq == b.seq) begin
          li.records[i].committed = 1;
          li.records[i].t_b = t;
        end
        // A partial write merges over a read: a bad read poisons the line
        if (masks[line] == '1) begin
          if (line_poison.exists(line)) line_poison.delete(line);
        end else if (masks[line] != 0 && f != FAULT_NONE) begin
          if (!line_poison.exists(line) || line_poison[line] < f) line_poison[line] = f;
        end
        fold_records(li, t);
      end
    endfunction

    // Pending writes at a reset may or may not have reached the DRAM
    function void write_lost(sl_tb_burst b, longint t);
      foreach (lines[line]) begin
        sl_tb_line li = lines[line];
        foreach (li.records[i])
        if (li.records[i].seq == b.seq) begin
          li.records[i].committed = 1;
          li.records[i].maybe = 1;
          li.records[i].t_b = t;
        end
      end
    endfunction

    function bit definitely_after(sl_tb_write_record later, sl_tb_write_record earlier);
      if (later.maybe) return 0;
      if (later.port == earlier.port && later.seq > earlier.seq) return 1;
      return earlier.committed && later.t_aw > earlier.t_b;
    endfunction

    // Fold the oldest record into the base once no read can see the older value
    function void fold_records(sl_tb_line li, longint t);
      longint oldest_read = t;
      foreach (reads_outstanding[i])
      if (reads_outstanding[i].t_accept < oldest_read) oldest_read = reads_outstanding[i].t_accept;

      // Beats of a FIXED write that no outstanding read overlaps
      for (int i = li.records.size() - 1; i >= 0; i--)
      if (li.records[i].beat && li.records[i].committed && !li.records[i].maybe &&
          li.records[i].t_b < oldest_read)
        li.records.delete(i);

      while (li.records.size() > 0) begin
        sl_tb_write_record r = li.records[0];
        bit ordered = r.committed && !r.maybe && r.t_b < oldest_read;
        for (int j = 1; j < li.records.size() && ordered; j++)
        if (!definitely_after(li.records[j], r) && !(li.records[j].t_aw > r.t_b)) ordered = 0;
        if (!ordered) break;
        for (int o = 0; o < 64; o++) if (r.mask[o]) li.base[8*o+:8] = r.data[8*o+:8];
        void'(li.records.pop_front());
      end
    endfunction

    // A byte value a read may return
    function bit byte_allowed(bit [33:0] line, int o, bit [7:0] value, longint t_ar, longint t_r,
                              ref string candidates);
      sl_tb_line li;
      bit base_possible = 1;
      bit found = 0;
      if (!lines.exists(line)) begin
        candidates = "00";
        return value == 0;
      end
      li = lines[line];
      candidates = "";
      foreach (li.records[i]) begin
        sl_tb_write_record r = li.records[i];
        bit in_before;
        if (!r.mask[o]) continue;
        in_before = r.committed && r.t_b < t_ar;

        // After its B a FIXED write holds its last beat, unless a reset cut it short
        if (r.beat && in_before && !r.maybe) continue;

        if (in_before) begin
          bit superseded = 0;
          if (!r.maybe) base_possible = 0;
          foreach (li.records[j]) begin
            sl_tb_write_record r2 = li.records[j];
            if (j == i || !r2.mask[o] || r2.maybe || !(r2.committed && r2.t_b < t_ar)) continue;
            if (definitely_after(r2, r)) superseded = 1;
          end
          if (!superseded) begin
            candidates = {candidates, $sformatf("%02h ", r.data[8*o+:8])};
            if (r.data[8*o+:8] == value) found = 1;
          end
        end else if (r.t_aw <= t_r) begin
          candidates = {candidates, $sformatf("%02h~ ", r.data[8*o+:8])};
          if (r.data[8*o+:8] == value) found = 1;
        end
      end
      if (base_possible) begin
        candidates = {candidates, $sformatf("%02h(base)", li.base[8*o+:8])};
        if (li.base[8*o+:8] == value) found = 1;
      end
      return found;
    endfunction

    function void read_accepted(sl_tb_burst b, longint t);
      b.t_accept = t;
      classify(b);
      reads_outstanding.push_back(b);
    endfunction

    function void read_beat(sl_tb_burst b, int n, bit [255:0] rdata, bit [1:0] rresp, longint t);
      bit [39:0] f, l;
      bit [33:0] line;
      fault_e fault;
      bit may_forward;
      b.rdata.push_back(rdata);
      b.rresp_beats.push_back(rresp);
      if (n == 0) begin
        b.got_decerr = (rresp == 2'b11);
        check(b.got_decerr ? b.may_decerr : b.may_okay, $sformatf(
              "%s: first rresp %0d, expected %s%s",
              b.describe(),
              rresp,
              b.may_okay ? "OKAY/SLVERR " : "",
              b.may_decerr ? "DECERR" : ""
              ));
      end
      if (b.got_decerr) begin
        check(rresp == 2'b11, $sformatf(
              "%s beat %0d: rresp %0d after DECERR", b.describe(), n, rresp));
        check(rdata == 0, $sformatf("%s beat %0d: DECERR data not zero", b.describe(), n));
      end else begin
        b.beat_bytes(n, f, l);
        line = f[39:6];
        fault = fault_of(line);
        may_forward = fault == FAULT_SLVERR && forwardable.exists(line) &&
            !line_fault.exists(line) && !line_poison.exists(line);
        rd_bytes[b.port] += b.bytes_per_beat();
        if (rresp == 2'b10) slverr_beats[b.port]++;
        if (fault == FAULT_NONE)
          check(rresp == 2'b00, $sformatf(
                "%s beat %0d line 0x%0h: rresp %0d, expected OKAY", b.describe(), n, line, rresp));
        else if (fault == FAULT_SLVERR && !may_forward)
          check(rresp == 2'b10, $sformatf(
                "%s beat %0d line 0x%0h: rresp %0d, expected SLVERR", b.describe(), n, line, rresp
                ));
        else
          check(rresp == 2'b10 || rresp == 2'b00, $sformatf(
                "%s beat %0d line 0x%0h: rresp %0d, expected OKAY or SLVERR",
                b.describe(),
                n,
                line,
                rresp
                ));
        if (rresp == 2'b00) begin
          bit beat_ok = 1;
          string message = "";
          for (bit [39:0] a = f; a != l + 40'd1; a++) begin
            string candidates;
            bit [7:0] value = rdata[8*a[4:0]+:8];
            if (!byte_allowed(a[39:6], a[5:0], value, b.t_accept, t, candidates)) begin
              if (beat_ok)
                message = $sformatf("byte 0x%010h read %02h, possible %s", a, value, candidates);
              beat_ok = 0;
            end
          end
          if (fault == FAULT_EITHER) begin
            either_reads++;
            if (!beat_ok) begin
              either_misses++;
              $display("[model] miscorrected line 0x%0h returned OKAY: %s", line, message);
            end
          end else check(beat_ok, $sformatf("%s beat %0d: %s", b.describe(), n, message));
        end else if (fault == FAULT_EITHER) either_reads++;
      end
      if (n == b.len) begin
        b.done   = 1;
        b.t_done = t;
        b.resp   = rresp;
        bursts_done[b.port]++;
        if (b.got_decerr) decerr_bursts[b.port]++;
        read_lost(b);
      end
    endfunction

    function void read_lost(sl_tb_burst b);
      foreach (reads_outstanding[i])
      if (reads_outstanding[i] == b) begin
        reads_outstanding.delete(i);
        break;
      end
    endfunction

    // First R valid of a burst: AR-to-first-R latency
    function void first_valid(sl_tb_burst b, longint t);
      b.t_first_valid = t;
      b.latency = t - b.t_accept;
      if (b.latency > worst_latency[b.port]) worst_latency[b.port] = b.latency;
      if (b.streaming) begin
        streaming_count++;
        if (b.latency > streaming_worst) streaming_worst = b.latency;
      end
    endfunction

    // Expected value of a line, when no write to it is in flight
    function bit [511:0] settled_line(bit [33:0] line);
      bit [511:0] value = 0;
      if (!lines.exists(line)) return 0;
      value = lines[line].base;
      foreach (lines[line].records[i]) begin
        sl_tb_write_record r = lines[line].records[i];
        if (r.beat) continue;
        for (int o = 0; o < 64; o++) if (r.mask[o]) value[8*o+:8] = r.data[8*o+:8];
      end
      return value;
    endfunction
  endclass

  sl_tb_ref_model model;

endpackage
