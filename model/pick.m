-- Two-stage pick pipeline of one subchannel, cycle by cycle

const
  BANKS: 2;
  ROWS: 2;
  READ_ENTRIES: 2;
  WRITE_ENTRIES: 2;
  SLOTS: 2;
  READS_PER_RUN: 2;
  WRITES_PER_RUN: 2;
  REFRESHES_PER_RUN: 1;

  HIGH_WATERMARK: 2;
  LOW_WATERMARK: 1;
  WR_MIN_BURST: 1;

  -- Wait counts, in cycles, at which the run fails
  READ_WAIT_LIMIT: 45;
  WRITE_WAIT_LIMIT: 34;
  REFRESH_WAIT_LIMIT: 7;

  -- The read wait and the write wait are bounded in separate runs, because
  -- the two counts together give too many states.
  CHECK_READ_WAIT: true;
  CHECK_WRITE_WAIT: false;

  -- Reads keep arriving for good when set, for a run outside the script
  -- (the cover of a fully served run is then never reached).
  READS_UNBOUNDED: false;

  -- Rule switches. The run script clears one at a time and expects the
  -- named failure.
  DROP_PREVIOUS_HIT: true;
  DROP_SAME_CYCLE: true;
  DROP_BUS_REPEAT: true;
  DRAIN_ISSUABLE_ONLY: true;
  REFRESH_HOLDS_COLUMNS: true;

type
  bank_t: scalarset(BANKS);
  row_t: scalarset(ROWS);
  slot_t: 0 .. SLOTS;
  class_t: 0 .. 7;

  read_state_t: enum { R_QUEUED, R_INFLIGHT, R_RETRY, R_RETRY_INFLIGHT };
  read_t: record
    state: read_state_t;
    bank: bank_t;
    row: row_t;
    aged: boolean;
  end;

  write_state_t: enum { W_RMW_WAIT, W_MERGING, W_READY };
  write_t: record
    state: write_state_t;
    bank: bank_t;
    row: row_t;
    aged: boolean;
  end;

  -- A pick names its entry by queue position. Positions are renumbered
  -- when an older entry leaves, and SLOTS marks an entry that has left.
  cmd_t: enum { NONE, ACT, PRE, REF, RD, RMW, WR };
  pick_t: record
    cmd: cmd_t;
    bank: bank_t;
    row: row_t;
    entry: slot_t;
  end;

  arrival_t: enum { READ, WRITE_FULL, WRITE_PARTIAL };

var
  -- queues in age order, oldest at 0
  reads: array [0 .. READ_ENTRIES - 1] of read_t;
  read_count: 0 .. READ_ENTRIES;
  writes: array [0 .. WRITE_ENTRIES - 1] of write_t;
  write_count: 0 .. WRITE_ENTRIES;

  -- registered bank state
  bank_open: array [bank_t] of boolean;
  bank_row: array [bank_t] of row_t;

  -- stage 1 to stage 2
  row_pick: pick_t;
  col_pick: pick_t;

  -- commands issued in the previous cycle
  last_row: pick_t;
  last_col: pick_t;

  -- write batching
  drain: boolean;
  burst: 0 .. WR_MIN_BURST;

  -- forced refresh, and the bank it closes first
  refresh_due: boolean;
  refresh_first: bank_t;

  -- environment budget
  reads_left: 0 .. READS_PER_RUN;
  writes_left: 0 .. WRITES_PER_RUN;
  refreshes_left: 0 .. REFRESHES_PER_RUN;

  read_wait: 0 .. READ_WAIT_LIMIT;
  write_wait: 0 .. WRITE_WAIT_LIMIT;
  refresh_wait: 0 .. REFRESH_WAIT_LIMIT;

-- Entry classes

function held(j: slot_t): boolean;
begin
  return exists i: 0 .. READ_ENTRIES - 1 do
    i < read_count & reads[i].bank = writes[j].bank
    & reads[i].row = writes[j].row
  end;
end;

function holds_write(i: slot_t): boolean;
begin
  return exists j: 0 .. WRITE_ENTRIES - 1 do
    j < write_count & writes[j].bank = reads[i].bank
    & writes[j].row = reads[i].row
  end;
end;

function write_issuable(j: slot_t): boolean;
begin
  return writes[j].state = W_READY & !held(j);
end;

function issuable_count(): 0 .. WRITE_ENTRIES;
var n: 0 .. WRITE_ENTRIES;
begin
  n := 0;
  for j: 0 .. WRITE_ENTRIES - 1 do
    if j < write_count then
      if write_issuable(j) then n := n + 1; end;
    end;
  end;
  return n;
end;

function read_pending(): boolean;
begin
  return exists i: 0 .. READ_ENTRIES - 1 do
    i < read_count
    & (reads[i].state = R_QUEUED | reads[i].state = R_RETRY)
  end;
end;

function aged_read_pending(): boolean;
begin
  return exists i: 0 .. READ_ENTRIES - 1 do
    i < read_count & reads[i].aged
    & (reads[i].state = R_QUEUED | reads[i].state = R_RETRY)
  end;
end;

-- A write that waits only for its merge read is drain work too, so an aged
-- partial write starts a drain that issues its RMW RD.
function drain_work(): boolean;
begin
  return issuable_count() > 0
       | exists j: 0 .. WRITE_ENTRIES - 1 do
           j < write_count & writes[j].state = W_RMW_WAIT
         end;
end;

function aged_write_queued(): boolean;
begin
  return exists j: 0 .. WRITE_ENTRIES - 1 do
    j < write_count & writes[j].aged
  end;
end;

-- Entries served in the current direction

function read_wants(i: slot_t): boolean;
begin
  if reads[i].state = R_RETRY then return true; end;
  if reads[i].state != R_QUEUED then return false; end;
  if !drain then return true; end;
  return DRAIN_ISSUABLE_ONLY & holds_write(i);
end;

function rmw_wants(j: slot_t): boolean;
begin
  return writes[j].state = W_RMW_WAIT & (!drain | DRAIN_ISSUABLE_ONLY);
end;

function wr_wants(j: slot_t): boolean;
begin
  return drain & write_issuable(j);
end;

-- retry 0, aged read 1, WR in a drain 2, read 3, RMW RD 4
function read_class(i: slot_t): class_t;
begin
  if reads[i].state = R_RETRY then return 0; end;
  if reads[i].aged then return 1; end;
  return 3;
end;

function hit(b: bank_t; r: row_t): boolean;
begin
  return bank_open[b] & bank_row[b] = r;
end;

function bank_has_hit(b: bank_t): boolean;
begin
  return (exists i: 0 .. READ_ENTRIES - 1 do
            i < read_count & reads[i].bank = b & read_wants(i)
            & hit(b, reads[i].row)
          end)
       | (exists j: 0 .. WRITE_ENTRIES - 1 do
            j < write_count & writes[j].bank = b
            & (rmw_wants(j) | wr_wants(j)) & hit(b, writes[j].row)
          end);
end;

function quiescent(): boolean;
begin
  return read_count = 0 & write_count = 0 & !refresh_due;
end;

-- Stage 1
-- Reads registered bank state and queues only. Every command older than
-- the previous cycle is at least two cycles before the issue cycle, so the
-- legality vectors pass every candidate and are left out.

procedure offer(var best: pick_t; var best_class: class_t;
                cmd: cmd_t; b: bank_t; r: row_t; entry: slot_t;
                c: class_t);
begin
  if c < best_class then
    best_class := c;
    best.cmd := cmd;
    best.bank := b;
    best.row := r;
    best.entry := entry;
  end;
end;

procedure offer_row(var best: pick_t; var best_class: class_t;
                    b: bank_t; r: row_t; aged: boolean; c: class_t);
begin
  if !bank_open[b] then
    offer(best, best_class, ACT, b, r, SLOTS, c);
  elsif bank_row[b] != r & (aged | !bank_has_hit(b)) then
    offer(best, best_class, PRE, b, r, SLOTS, c);
  end;
end;

procedure stage1(var col: pick_t; var row: pick_t);
var col_class: class_t;
    row_class: class_t;
begin
  undefine col;
  undefine row;
  col.cmd := NONE;
  row.cmd := NONE;
  col_class := 7;
  row_class := 7;

  -- column command, none while a REF is forced
  if !(REFRESH_HOLDS_COLUMNS & refresh_due) then
    for i: 0 .. READ_ENTRIES - 1 do
      if i < read_count then
        if read_wants(i) & hit(reads[i].bank, reads[i].row) then
          offer(col, col_class, RD, reads[i].bank, reads[i].row, i,
                read_class(i));
        end;
      end;
    end;
    for j: 0 .. WRITE_ENTRIES - 1 do
      if j < write_count then
        if hit(writes[j].bank, writes[j].row) then
          if wr_wants(j) then
            offer(col, col_class, WR, writes[j].bank, writes[j].row, j, 2);
          elsif rmw_wants(j) then
            offer(col, col_class, RMW, writes[j].bank, writes[j].row, j, 4);
          end;
        end;
      end;
    end;
  end;

  -- row command
  if refresh_due then
    if forall k: bank_t do !bank_open[k] end then
      row.cmd := REF;
    else
      row.cmd := PRE;
      row.entry := SLOTS;
      if bank_open[refresh_first] then
        row.bank := refresh_first;
      else
        -- with two banks, only one can still be open
        for k: bank_t do
          if bank_open[k] then row.bank := k; end;
        end;
      end;
    end;
  else
    for i: 0 .. READ_ENTRIES - 1 do
      if i < read_count then
        if read_wants(i) then
          offer_row(row, row_class, reads[i].bank, reads[i].row,
                    reads[i].aged, read_class(i));
        end;
      end;
    end;
    for j: 0 .. WRITE_ENTRIES - 1 do
      if j < write_count then
        if wr_wants(j) then
          offer_row(row, row_class, writes[j].bank, writes[j].row,
                    writes[j].aged, 2);
        elsif rmw_wants(j) then
          offer_row(row, row_class, writes[j].bank, writes[j].row,
                    writes[j].aged, 4);
        end;
      end;
    end;
  end;
  if row.cmd = PRE then undefine row.row; end;
end;

-- Queue removal, renumbering the picks that stage 1 made this cycle

procedure renumber(var p: pick_t; removed: slot_t; is_write: boolean);
begin
  if (p.cmd = RD & !is_write) | ((p.cmd = WR | p.cmd = RMW) & is_write) then
    if p.entry = removed then
      p.entry := SLOTS;
    elsif p.entry != SLOTS & p.entry > removed then
      p.entry := p.entry - 1;
    end;
  end;
end;

procedure remove_read(i: slot_t; var next_col: pick_t);
begin
  for k: 0 .. READ_ENTRIES - 2 do
    if k >= i & k + 1 < read_count then reads[k] := reads[k + 1]; end;
  end;
  read_count := read_count - 1;
  undefine reads[read_count];
  renumber(next_col, i, false);
end;

procedure remove_write(j: slot_t; var next_col: pick_t);
begin
  for k: 0 .. WRITE_ENTRIES - 2 do
    if k >= j & k + 1 < write_count then writes[k] := writes[k + 1]; end;
  end;
  write_count := write_count - 1;
  undefine writes[write_count];
  renumber(next_col, j, true);
end;

-- Stage 2 drop rules

function hit_last_cycle(b: bank_t): boolean;
begin
  return last_row.cmd = REF
       | (last_row.cmd != NONE & last_row.bank = b)
       | (last_col.cmd != NONE & last_col.bank = b);
end;

function drop_row(p: pick_t; col: pick_t): boolean;
begin
  if p.cmd = NONE then return false; end;
  if DROP_PREVIOUS_HIT then
    if p.cmd = REF & (last_row.cmd != NONE | last_col.cmd != NONE) then
      return true;
    end;
    if p.cmd != REF & hit_last_cycle(p.bank) then return true; end;
  end;
  if DROP_BUS_REPEAT & p.cmd = ACT & last_row.cmd = ACT then return true; end;
  if DROP_SAME_CYCLE & col.cmd != NONE
     & (p.cmd = REF | p.bank = col.bank) then
    return true;
  end;
  return false;
end;

function drop_col(p: pick_t): boolean;
begin
  if p.cmd = NONE then return false; end;
  if DROP_PREVIOUS_HIT & hit_last_cycle(p.bank) then return true; end;
  if DROP_BUS_REPEAT & last_col.cmd != NONE then return true; end;
  return false;
end;

-- Command checks on the DFI slots
-- Every same-bank spacing, tCCD_S and tRRD_S are taken at their smallest
-- value of two cycles, the case in which the registered state is stalest.

procedure check_pair(row: pick_t; col: pick_t);
begin
  if row.cmd != NONE & col.cmd != NONE then
    assert row.cmd != REF "REF and a column command in one cycle";
    assert row.bank != col.bank "row and column command to one bank in one cycle";
  end;
end;

procedure check_spacing(p: pick_t);
begin
  if p.cmd != NONE then
    assert last_row.cmd != REF "command in the cycle after REF";
    if p.cmd = REF then
      assert last_row.cmd = NONE & last_col.cmd = NONE
        "REF in the cycle after a command";
    else
      assert !(last_row.cmd != NONE & last_row.bank = p.bank)
           & !(last_col.cmd != NONE & last_col.bank = p.bank)
        "two commands to one bank in consecutive cycles";
    end;
    if p.cmd = RD | p.cmd = RMW | p.cmd = WR then
      assert last_col.cmd = NONE "column commands in consecutive cycles (tCCD_S)";
    end;
    if p.cmd = ACT then
      assert last_row.cmd != ACT "ACTs in consecutive cycles (tRRD_S)";
    end;
  end;
end;

procedure check_state(p: pick_t);
begin
  switch p.cmd
  case ACT:
    assert !bank_open[p.bank] "ACT to an open bank";
  case PRE:
    assert bank_open[p.bank] "PRE to a closed bank";
  case REF:
    assert forall k: bank_t do !bank_open[k] end "REF with a bank open";
  case RD:
    assert p.entry != SLOTS "RD for a read that has left the queue";
    assert reads[p.entry].state = R_QUEUED | reads[p.entry].state = R_RETRY
      "RD for a read that is already in flight";
    assert hit(reads[p.entry].bank, reads[p.entry].row) "RD on a closed row";
  case RMW:
    assert p.entry != SLOTS "RMW RD for a write that has left the queue";
    assert writes[p.entry].state = W_RMW_WAIT "RMW RD issued twice";
    assert hit(writes[p.entry].bank, writes[p.entry].row) "RMW RD on a closed row";
  case WR:
    assert p.entry != SLOTS "WR for a write that has already issued";
    assert writes[p.entry].state = W_READY "WR before the merge";
    assert !held(p.entry) "WR passed the read that holds it";
    assert hit(writes[p.entry].bank, writes[p.entry].row) "WR on a closed row";
  else
  end;
end;

startstate "reset"
begin
  undefine reads;
  read_count := 0;
  undefine writes;
  write_count := 0;
  for b: bank_t do
    bank_open[b] := false;
    undefine bank_row[b];
  end;
  undefine row_pick;
  row_pick.cmd := NONE;
  undefine col_pick;
  col_pick.cmd := NONE;
  undefine last_row;
  last_row.cmd := NONE;
  undefine last_col;
  last_col.cmd := NONE;
  drain := false;
  burst := 0;
  refresh_due := false;
  undefine refresh_first;
  reads_left := READS_PER_RUN;
  writes_left := WRITES_PER_RUN;
  refreshes_left := REFRESHES_PER_RUN;
  read_wait := 0;
  write_wait := 0;
  refresh_wait := 0;
end;

-- Environment
-- Arrivals, age caps and a forced refresh take effect between cycles, so
-- stage 1 sees them in the next cycle. All requests of a queue share one age
-- cap, so the oldest entry that has not aged is the next to age. A forced
-- refresh also chooses the open bank it closes first.

ruleset kind: arrival_t; bank: bank_t; row: row_t do
  rule "arrive"
    (kind = READ -> reads_left > 0 & read_count < READ_ENTRIES)
    & (kind != READ -> writes_left > 0 & write_count < WRITE_ENTRIES)
    & !exists j: 0 .. WRITE_ENTRIES - 1 do
         j < write_count & writes[j].bank = bank & writes[j].row = row
       end
  ==>
  begin
    if kind = READ then
      reads[read_count].state := R_QUEUED;
      reads[read_count].bank := bank;
      reads[read_count].row := row;
      reads[read_count].aged := false;
      read_count := read_count + 1;
      if !READS_UNBOUNDED then reads_left := reads_left - 1; end;
    else
      if kind = WRITE_FULL then
        writes[write_count].state := W_READY;
      else
        writes[write_count].state := W_RMW_WAIT;
      end;
      writes[write_count].bank := bank;
      writes[write_count].row := row;
      writes[write_count].aged := false;
      write_count := write_count + 1;
      writes_left := writes_left - 1;
    end;
  end;
end;

rule "read reaches its age cap"
  exists i: 0 .. READ_ENTRIES - 1 do i < read_count & !reads[i].aged end
==>
var done: boolean;
begin
  done := false;
  for i: 0 .. READ_ENTRIES - 1 do
    if !done & i < read_count then
      if !reads[i].aged then
        reads[i].aged := true;
        done := true;
      end;
    end;
  end;
end;

rule "write reaches its age cap"
  exists j: 0 .. WRITE_ENTRIES - 1 do j < write_count & !writes[j].aged end
==>
var done: boolean;
begin
  done := false;
  for j: 0 .. WRITE_ENTRIES - 1 do
    if !done & j < write_count then
      if !writes[j].aged then
        writes[j].aged := true;
        done := true;
      end;
    end;
  end;
end;

ruleset b: bank_t do
  rule "forced refresh due"
    !refresh_due & refreshes_left > 0
  ==>
  begin
    refresh_due := true;
    refresh_first := b;
    refreshes_left := refreshes_left - 1;
  end;
end;

-- One controller cycle. The environment chooses the outcome of a decode.

ruleset fault: boolean do
  rule "cycle"
    fault -> exists i: 0 .. READ_ENTRIES - 1 do
               i < read_count & reads[i].state = R_INFLIGHT
             end
  ==>
  var next_row: pick_t;
      next_col: pick_t;
      row: pick_t;
      col: pick_t;
      decoding: array [0 .. READ_ENTRIES - 1] of boolean;
      merging: array [0 .. WRITE_ENTRIES - 1] of boolean;
      refresh_waiting: boolean;
      read_waiting: boolean;
      write_waiting: boolean;
      ready: boolean;
      full: boolean;
      n: slot_t;
      i: slot_t;
  begin
    -- stage 1 on the state at the start of the cycle
    stage1(next_col, next_row);

    read_waiting := CHECK_READ_WAIT & aged_read_pending();
    write_waiting := CHECK_WRITE_WAIT & aged_write_queued();
    refresh_waiting := refresh_due;

    -- stage 2 on the picks of the previous cycle
    col := col_pick;
    if drop_col(col) then
      undefine col;
      col.cmd := NONE;
    end;
    row := row_pick;
    if drop_row(row, col) then
      undefine row;
      row.cmd := NONE;
    end;

    check_pair(row, col);
    check_spacing(row);
    check_spacing(col);
    check_state(row);
    check_state(col);

    -- decodes and merges of the commands issued in the previous cycle
    for k: 0 .. READ_ENTRIES - 1 do
      decoding[k] := k < read_count
                   & (reads[k].state = R_INFLIGHT
                      | reads[k].state = R_RETRY_INFLIGHT);
    end;
    for k: 0 .. WRITE_ENTRIES - 1 do
      merging[k] := k < write_count & writes[k].state = W_MERGING;
    end;

    -- issue
    switch row.cmd
    case ACT:
      bank_open[row.bank] := true;
      bank_row[row.bank] := row.row;
    case PRE:
      bank_open[row.bank] := false;
      undefine bank_row[row.bank];
    case REF:
      cover "REF issued" true;
      refresh_due := false;
      undefine refresh_first;
    else
    end;
    switch col.cmd
    case RD:
      if reads[col.entry].state = R_RETRY then
        reads[col.entry].state := R_RETRY_INFLIGHT;
      else
        if drain & holds_write(col.entry) then
          cover "read that holds a write issued in a drain" true;
        end;
        reads[col.entry].state := R_INFLIGHT;
      end;
    case RMW:
      if drain then cover "RMW RD issued in a drain" true; end;
      writes[col.entry].state := W_MERGING;
    case WR:
      if burst < WR_MIN_BURST then burst := burst + 1; end;
      n := col.entry;
      for k: 0 .. WRITE_ENTRIES - 2 do
        if k >= n then merging[k] := merging[k + 1]; end;
      end;
      merging[WRITE_ENTRIES - 1] := false;
      remove_write(n, next_col);
    else
    end;
    if row_pick.cmd != NONE & row.cmd = NONE then
      cover "row pick dropped" true;
    end;
    if col_pick.cmd != NONE & col.cmd = NONE then
      cover "column pick dropped" true;
    end;

    -- decode results, one read at most
    for k: 0 .. WRITE_ENTRIES - 1 do
      if merging[k] then writes[k].state := W_READY; end;
    end;
    i := READ_ENTRIES;
    for k: 0 .. READ_ENTRIES - 1 do
      if decoding[k] then i := k; end;
    end;
    if i != READ_ENTRIES then
      if fault & reads[i].state = R_INFLIGHT then
        reads[i].state := R_RETRY;
      else
        if reads[i].state = R_RETRY_INFLIGHT then
          cover "retried read decoded" true;
        end;
        remove_read(i, next_col);
      end;
    end;

    -- progress
    -- Arrivals are bounded and every entry ages in the end, so these bounds
    -- mean that every request issues.
    if read_waiting & col.cmd != RD then
      read_wait := read_wait + 1;
      assert read_wait < READ_WAIT_LIMIT "no RD for too long while an aged read waits";
    else
      read_wait := 0;
    end;
    if write_waiting & col.cmd != WR & col.cmd != RMW then
      write_wait := write_wait + 1;
      assert write_wait < WRITE_WAIT_LIMIT "no WR or RMW RD for too long while an aged write waits";
    else
      write_wait := 0;
    end;
    if refresh_waiting & row.cmd != REF then
      refresh_wait := refresh_wait + 1;
      assert refresh_wait < REFRESH_WAIT_LIMIT "no REF for too long while a refresh is forced";
    else
      refresh_wait := 0;
    end;

    -- write batching
    if !drain then
      if DRAIN_ISSUABLE_ONLY then
        ready := drain_work();
        full := issuable_count() >= HIGH_WATERMARK;
      else
        ready := write_count > 0;
        full := write_count >= HIGH_WATERMARK;
      end;
      -- An aged read holds off every start but that of an aged write.
      drain := ready
             & ((full | !read_pending()) & !aged_read_pending()
                | aged_write_queued());
      if ready & full & !drain then
        cover "aged read holds off a drain at the high watermark" true;
      end;
      if drain & aged_read_pending() then
        cover "aged write starts a drain beside an aged read" true;
      end;
    elsif DRAIN_ISSUABLE_ONLY then
      -- The low watermark ends a drain only while a read is pending and no
      -- write is aged.
      if !drain_work() then
        drain := false;
      elsif burst >= WR_MIN_BURST & aged_read_pending() then
        cover "aged read ends a drain" true;
        drain := false;
      elsif issuable_count() <= LOW_WATERMARK & read_pending()
            & !aged_write_queued() then
        if burst = 0 then
          cover "drain ends at the low watermark before its first WR" true;
        end;
        drain := false;
      end;
    elsif write_count <= LOW_WATERMARK
          | (burst >= WR_MIN_BURST & aged_read_pending()) then
      drain := false;
    end;
    if !drain then burst := 0; end;

    last_row := row;
    undefine last_row.row;
    undefine last_row.entry;
    last_col := col;
    undefine last_col.row;
    undefine last_col.entry;
    row_pick := next_row;
    col_pick := next_col;
    if col_pick.cmd != NONE then undefine col_pick.row; end;
  end;
end;

-- Checks

cover "write held behind a read"
  exists j: 0 .. WRITE_ENTRIES - 1 do j < write_count & held(j) end;

cover "drain running"
  drain;

cover "retry waits for a forced refresh"
  refresh_due
  & exists i: 0 .. READ_ENTRIES - 1 do
      i < read_count & reads[i].state = R_RETRY
    end;

cover "reads of two lines each hold a write to their line"
  read_count = 2 & write_count = 2 & held(0) & held(1)
  & (reads[0].bank != reads[1].bank | reads[0].row != reads[1].row);

cover "every request served"
  reads_left = 0 & writes_left = 0 & quiescent();

