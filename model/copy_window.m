-- Copy window of one line: a PPR copy to the staging line and back, with host
-- and scrub traffic on the same logical line

const
  HOST_READS: 1;
  HOST_WRITES: 2;
  RECORDS: HOST_READS + HOST_WRITES + 6;
  GROUPS: 2;
  RETURN_DEPTH: 3;

  -- Data is the admission number of the write that supplied it, 0 for the
  -- line as it stood at reset. JUNK is the undefined contents of a row that
  -- was never written or that a PPR sequence has just repaired. BAD stands
  -- for the unknown bytes of an uncorrectable decode.
  JUNK: RECORDS + 1;
  BAD: RECORDS + 2;

  -- Physical lines. The logical line lives in SOURCE until its copy moves
  -- it to STAGING, and the copy back moves it home again.
  SOURCE: 0;
  STAGING: 1;

  -- Rule switches. The run script clears one at a time and expects the
  -- named failure, which shows the rule is needed and the check can fail.
  LOCK: true;
  COPY_WRITE_AT_DECODE: true;
  COPY_WRITE_AT_FORWARD: true;
  REDIRECT_AT_INSERT: true;
  RESERVE: true;
  SCRUB_DROP_ON_COPY: true;
  RETRY_THEN_POISON: true;
  PPR_AFTER_ROW_DRAIN: true;

type
  seq_t: 1 .. RECORDS;
  count_t: 0 .. RECORDS;
  group_t: 0 .. GROUPS - 1;
  value_t: 0 .. BAD;
  line_t: array [group_t] of value_t;
  mask_t: array [group_t] of boolean;
  physical_t: SOURCE .. STAGING;

  kind_t: enum {
    HOST_READ, SCRUB_READ, COPY_READ, HOST_WRITE, SCRUB_WRITE, COPY_WRITE
  };
  state_t: enum {
    FREE,
    R_FORWARD, R_QUEUED, R_ISSUED, R_RETRY, R_RETRY_ISSUED,
    W_QUEUED, W_RMW, W_ISSUED,
    DONE
  };

  -- One record per admitted request, indexed by admission order. A write
  -- that coalesces goes straight to DONE and its data lives in the older
  -- entry.
  request_t: record
    kind: kind_t;
    state: state_t;
    place: physical_t;
    source: seq_t;
    expect: line_t;
    data: line_t;
    mask: mask_t;
    merged: boolean;
    poison: boolean;
    dropped: boolean;
  end;

  message_t: enum { MSG_READ, MSG_RETRY, MSG_RMW };
  return_t: record
    kind: message_t;
    owner: seq_t;
    data: line_t;
    poison: boolean;
  end;

  op_t: enum { OP_READ, OP_WRITE_FULL, OP_WRITE_LOW, OP_WRITE_HIGH };
  fault_t: enum { CLEAN, CORRECTABLE, UNCORRECTABLE };

  -- The copy to the staging line ends a bank sparing (STAGED), and a PPR
  -- goes on through the sequence and the copy back.
  stage_t: enum { IDLE, TO_STAGING, STAGED, REPAIRED, BACK, RESTORED };

var
  request: array [seq_t] of request_t;
  admitted: count_t;
  host_reads: 0 .. HOST_READS;
  host_writes: 0 .. HOST_WRITES;
  scrub_sent: boolean;

  dram: array [physical_t] of line_t;
  dram_poison: array [physical_t] of boolean;
  returns: array [0 .. RETURN_DEPTH - 1] of return_t;
  return_count: 0 .. RETURN_DEPTH;

  -- copy engine
  stage: stage_t;
  locked: boolean;
  redirected: boolean;
  reserved: boolean;
  switch_waiting: boolean;
  copy_waiting: boolean;
  copy_data: line_t;
  copy_mask: mask_t;
  copy_poison: boolean;

  -- scrub write-back waiting for a cycle without a write insert
  writeback_waiting: boolean;
  writeback_place: physical_t;
  writeback_data: line_t;

  -- reference
  golden: line_t;
  last_wr: array [physical_t] of count_t;

-- Places

function home(): physical_t;
begin
  if redirected then return STAGING; else return SOURCE; end;
end;

function copy_from(): physical_t;
begin
  if stage = TO_STAGING then return SOURCE; else return STAGING; end;
end;

function copy_to(): physical_t;
begin
  if stage = TO_STAGING then return STAGING; else return SOURCE; end;
end;

-- Record classes

function read_allocated(s: seq_t): boolean;
begin
  return request[s].state = R_FORWARD | request[s].state = R_QUEUED
       | request[s].state = R_ISSUED | request[s].state = R_RETRY
       | request[s].state = R_RETRY_ISSUED;
end;

function read_holds_writes(s: seq_t): boolean;
begin
  return request[s].state = R_QUEUED | request[s].state = R_ISSUED
       | request[s].state = R_RETRY | request[s].state = R_RETRY_ISSUED;
end;

function write_allocated(s: seq_t): boolean;
begin
  return request[s].state = W_QUEUED | request[s].state = W_RMW
       | request[s].state = W_ISSUED;
end;

function write_open(s: seq_t): boolean;
begin
  return request[s].state = W_QUEUED | request[s].state = W_RMW;
end;

function youngest_open(p: physical_t): count_t;
var y: count_t;
begin
  y := 0;
  for s: seq_t do
    if write_open(s) & request[s].place = p then y := s; end;
  end;
  return y;
end;

function matched(w: seq_t): boolean;
begin
  return exists r: seq_t do
    request[r].state = R_FORWARD & request[r].source = w
  end;
end;

function older_writes_issued(w: seq_t): boolean;
begin
  return forall s: seq_t do
    s >= w | !write_open(s) | request[s].place != request[w].place
  end;
end;

function held_by_read(w: seq_t): boolean;
begin
  return exists s: seq_t do
    s < w & read_holds_writes(s) & request[s].place = request[w].place
  end;
end;

function row_idle(p: physical_t): boolean;
begin
  return forall s: seq_t do
    !(read_allocated(s) | write_allocated(s)) | request[s].place != p
  end;
end;

function full(m: mask_t): boolean;
begin
  return forall g: group_t do m[g] end;
end;

function op_mask(op: op_t; g: group_t): boolean;
begin
  return op = OP_WRITE_FULL | (op = OP_WRITE_LOW & g = 0)
       | (op = OP_WRITE_HIGH & g = 1);
end;

function can_coalesce(p: physical_t): boolean;
var y: count_t;
begin
  y := youngest_open(p);
  return y != 0 & !matched(y);
end;

-- Requests that the lock holds off at the grant
function held_by_lock(): boolean;
begin
  return LOCK & locked;
end;

function quiescent(): boolean;
begin
  return return_count = 0 & !writeback_waiting & !locked & !reserved
       & !switch_waiting & !copy_waiting
       & (stage = IDLE | stage = STAGED | stage = RESTORED)
       & forall s: seq_t do
           request[s].state = FREE | request[s].state = DONE
         end;
end;

-- Record updates

procedure release(s: seq_t);
begin
  undefine request[s];
  request[s].state := DONE;
end;

procedure send_read(kind: message_t; owner: seq_t);
var p: physical_t;
begin
  p := request[owner].place;
  returns[return_count].kind := kind;
  returns[return_count].owner := owner;
  returns[return_count].data := dram[p];
  returns[return_count].poison := dram_poison[p];
  return_count := return_count + 1;
end;

-- Response check
-- OKAY must carry exactly the line the read saw at its grant. SLVERR is
-- allowed only when some byte group is really unknown, and the groups that
-- are known must still be the right ones.
procedure respond(r: seq_t; slverr: boolean; data: line_t);
begin
  if request[r].kind != HOST_READ then
    error "response for a request that has no return slot";
  end;
  if slverr then
    assert exists g: group_t do data[g] = BAD end
      "SLVERR returned on good data";
    assert forall g: group_t do
             data[g] = BAD | data[g] = request[r].expect[g]
           end
      "SLVERR line carries data of the wrong write";
  else
    assert forall g: group_t do data[g] = request[r].expect[g] end
      "read returned data other than the last write granted before it";
  end;
end;

-- Any write to the line drops a waiting scrub write-back.
procedure drop_writeback(p: physical_t);
begin
  if writeback_waiting & writeback_place = p then
    cover "scrub write-back dropped by a later write" true;
    writeback_waiting := false;
    undefine writeback_place;
    undefine writeback_data;
  end;
end;

procedure admit_write(k: kind_t; p: physical_t; data: line_t; mask: mask_t;
                      merged: boolean; poison: boolean);
var s: seq_t;
    y: count_t;
    covered: boolean;
begin
  drop_writeback(p);
  admitted := admitted + 1;
  s := admitted;
  -- A copy write always takes its reserved entry.
  if k != COPY_WRITE & can_coalesce(p) then
    y := youngest_open(p);
    if request[y].kind = COPY_WRITE & k = HOST_WRITE then
      cover "host write coalesced into a copy write" true;
    end;
    -- A poisoned entry is cleared once the coalesced masks cover the line.
    covered := full(request[y].mask);
    for g: group_t do
      if mask[g] then
        request[y].data[g] := data[g];
        request[y].mask[g] := true;
      end;
    end;
    if full(mask) then
      request[y].poison := poison;
    elsif !covered & full(request[y].mask) then
      request[y].poison := false;
    end;
    if full(request[y].mask) then
      request[y].merged := true;
    end;
    release(s);
  else
    request[s].kind := k;
    request[s].state := W_QUEUED;
    request[s].place := p;
    request[s].data := data;
    request[s].mask := mask;
    request[s].merged := merged;
    request[s].poison := poison;
    request[s].dropped := false;
  end;
end;

procedure admit_read(k: kind_t; p: physical_t);
var s: seq_t;
    y: count_t;
begin
  admitted := admitted + 1;
  s := admitted;
  y := youngest_open(p);
  request[s].kind := k;
  request[s].place := p;
  request[s].expect := golden;
  request[s].dropped := false;
  if y = 0 then
    request[s].state := R_QUEUED;
  else
    request[s].state := R_FORWARD;
    request[s].source := y;
  end;
end;

procedure switch_redirect();
begin
  redirected := !redirected;
  if stage = TO_STAGING then stage := STAGED; else stage := RESTORED; end;
end;

procedure insert_copy_write(p: physical_t; data: line_t; mask: mask_t;
                            poison: boolean; others_full: boolean);
begin
  reserved := false;
  if !others_full then
    admit_write(COPY_WRITE, p, data, mask, true, poison);
  end;
end;

-- The copy read's data is known, from its decode or from a forward. The
-- mask is that of the host bytes in a poisoned line, so that later writes
-- that cover the line clear the poison as in any entry.
procedure copy_data_known(data: line_t; mask: mask_t; poison: boolean;
                          at_decode: boolean; others_full: boolean);
var p: physical_t;
begin
  p := copy_to();
  if at_decode & !COPY_WRITE_AT_DECODE then
    -- the write-back way, in a later cycle
    copy_waiting := true;
    copy_data := data;
    copy_mask := mask;
    copy_poison := poison;
    locked := false;
    switch_redirect();
  else
    insert_copy_write(p, data, mask, poison, others_full);
    locked := false;
    if REDIRECT_AT_INSERT then
      switch_redirect();
    else
      switch_waiting := true;
    end;
  end;
end;

startstate "reset"
begin
  for s: seq_t do
    undefine request[s];
    request[s].state := FREE;
  end;
  admitted := 0;
  host_reads := 0;
  host_writes := 0;
  scrub_sent := false;
  for g: group_t do
    dram[SOURCE][g] := 0;
    dram[STAGING][g] := JUNK;
    golden[g] := 0;
  end;
  for p: physical_t do
    dram_poison[p] := false;
    last_wr[p] := 0;
  end;
  undefine returns;
  return_count := 0;
  stage := IDLE;
  locked := false;
  redirected := false;
  reserved := false;
  switch_waiting := false;
  copy_waiting := false;
  undefine copy_data;
  undefine copy_mask;
  copy_poison := false;
  writeback_waiting := false;
  undefine writeback_place;
  undefine writeback_data;
end;

-- Grants, the point of coherence. The redirect is applied here.

ruleset op: op_t do
  rule "host grant"
    !held_by_lock()
    & (op = OP_READ -> host_reads < HOST_READS)
    & (op != OP_READ -> host_writes < HOST_WRITES)
  ==>
  var data: line_t;
      mask: mask_t;
  begin
    if redirected then
      cover "host request redirected to the staging line" true;
    end;
    if op = OP_READ then
      host_reads := host_reads + 1;
      admit_read(HOST_READ, home());
    else
      host_writes := host_writes + 1;
      for g: group_t do
        mask[g] := op_mask(op, g);
        if mask[g] then
          golden[g] := admitted + 1;
          data[g] := admitted + 1;
        else
          data[g] := 0;
        end;
      end;
      admit_write(HOST_WRITE, home(), data, mask, full(mask), false);
    end;
  end;
end;

-- A scrub read of a line with an open write finishes against that write.
rule "scrub grant"
  !held_by_lock() & !scrub_sent
==>
begin
  scrub_sent := true;
  if youngest_open(home()) = 0 then
    admit_read(SCRUB_READ, home());
  end;
end;

-- The copy engine takes a write-queue entry when its read is granted. A copy
-- read drops a scrub write-back of its line, waiting or still to come.
rule "copy grant"
  (stage = IDLE | stage = REPAIRED)
==>
begin
  if stage = IDLE then stage := TO_STAGING; else stage := BACK; end;
  locked := true;
  reserved := RESERVE;
  if SCRUB_DROP_ON_COPY then
    drop_writeback(copy_from());
    for s: seq_t do
      if read_allocated(s) & request[s].kind = SCRUB_READ
         & request[s].place = copy_from() then
        request[s].dropped := true;
      end;
    end;
  end;
  admit_read(COPY_READ, copy_from());
end;

-- The PPR sequence leaves the repaired row undefined. Requests still
-- queued for it wait for the sequence, as for self-refresh.
rule "ppr sequence"
  stage = STAGED & !switch_waiting
  & (PPR_AFTER_ROW_DRAIN -> row_idle(SOURCE))
==>
begin
  for g: group_t do dram[SOURCE][g] := JUNK; end;
  dram_poison[SOURCE] := false;
  stage := REPAIRED;
end;

rule "late redirect switch"
  switch_waiting
==>
begin
  switch_waiting := false;
  switch_redirect();
end;

ruleset others_full: boolean do
  rule "late copy write insert"
    copy_waiting & (RESERVE -> !others_full)
  ==>
  begin
    -- the later stage is already set, so the place comes from the redirect
    insert_copy_write(home(), copy_data, copy_mask, copy_poison, others_full);
    copy_waiting := false;
    undefine copy_data;
    undefine copy_mask;
    copy_poison := false;
  end;

  -- A queue filled by other lines is a choice made here.
  rule "scrub write-back insert"
    writeback_waiting
  ==>
  begin
    if youngest_open(writeback_place) != 0 | others_full then
      cover "scrub write-back dropped at insertion" true;
    else
      assert forall g: group_t do writeback_data[g] = golden[g] end
        "scrub write-back carries stale data";
      cover "scrub write-back inserted" true;
      admitted := admitted + 1;
      request[admitted].kind := SCRUB_WRITE;
      request[admitted].state := W_QUEUED;
      request[admitted].place := writeback_place;
      request[admitted].data := writeback_data;
      for g: group_t do request[admitted].mask[g] := true; end;
      request[admitted].merged := true;
      request[admitted].poison := false;
      request[admitted].dropped := false;
    end;
    writeback_waiting := false;
    undefine writeback_place;
    undefine writeback_data;
  end;
end;

-- Scheduler

ruleset r: seq_t; others_full: boolean do
  rule "forward"
    request[r].state = R_FORWARD & request[request[r].source].merged
    & (RESERVE -> !others_full)
  ==>
  var w: seq_t;
      mask: mask_t;
  begin
    w := request[r].source;
    if request[r].kind = COPY_READ then
      if request[w].kind = HOST_WRITE & request[w].mask[0] != request[w].mask[1] then
        cover "copy read forwarded from a merged partial write" true;
      end;
      if request[w].kind = SCRUB_WRITE then
        cover "copy read forwarded from a scrub write-back" true;
      end;
      if COPY_WRITE_AT_FORWARD then
        if request[w].poison then
          cover "copy read forwarded from a poisoned entry" true;
          mask := request[w].mask;
        else
          for g: group_t do mask[g] := true; end;
        end;
        copy_data_known(request[w].data, mask, request[w].poison, false,
                        others_full);
      end;
    else
      if request[w].kind = COPY_WRITE then
        cover "host read forwarded from a copy write" true;
      end;
      respond(r, request[w].poison, request[w].data);
    end;
    release(r);
    if request[w].state = W_ISSUED & !matched(w) then
      release(w);
    end;
  end;
end;

ruleset r: seq_t do
  rule "read issue"
    request[r].state = R_QUEUED & return_count < RETURN_DEPTH
  ==>
  begin
    send_read(MSG_READ, r);
    request[r].state := R_ISSUED;
  end;

  rule "retry issue"
    request[r].state = R_RETRY & return_count < RETURN_DEPTH
  ==>
  begin
    send_read(MSG_RETRY, r);
    request[r].state := R_RETRY_ISSUED;
  end;
end;

ruleset w: seq_t do
  rule "rmw read issue"
    request[w].state = W_QUEUED & !request[w].merged
    & older_writes_issued(w) & return_count < RETURN_DEPTH
  ==>
  begin
    send_read(MSG_RMW, w);
    request[w].state := W_RMW;
  end;

  rule "write issue"
    request[w].state = W_QUEUED & request[w].merged
    & older_writes_issued(w) & !held_by_read(w)
  ==>
  var p: physical_t;
  begin
    p := request[w].place;
    assert last_wr[p] < w "WRs to a line left out of grant order";
    last_wr[p] := w;
    for g: group_t do
      assert request[w].data[g] = BAD | dram[p][g] = BAD | dram[p][g] = JUNK
           | request[w].data[g] >= dram[p][g]
        "WR moves the line back to older data";
    end;
    if request[w].kind = COPY_WRITE & request[w].poison then
      cover "copy written as poison" true;
    end;
    dram[p] := request[w].data;
    dram_poison[p] := request[w].poison;
    if matched(w) then
      request[w].state := W_ISSUED;
    else
      release(w);
    end;
  end;
end;

-- Decoder and error handling, in DRAM return order
-- A stored poison pattern decodes as uncorrectable whatever the fault.

ruleset fault: fault_t; others_full: boolean do
  rule "decode"
    return_count > 0 & (RESERVE -> !others_full)
  ==>
  var message: return_t;
      owner: seq_t;
      bad: boolean;
      data: line_t;
      mask: mask_t;
      take: boolean;
  begin
    message := returns[0];
    return_count := return_count - 1;
    for i: 0 .. RETURN_DEPTH - 2 do
      if i < return_count then returns[i] := returns[i + 1]; end;
    end;
    undefine returns[return_count];

    owner := message.owner;
    bad := fault = UNCORRECTABLE | message.poison;
    for g: group_t do
      if bad then data[g] := BAD; else data[g] := message.data[g]; end;
    end;

    switch message.kind
    case MSG_READ:
      if request[owner].state != R_ISSUED then
        error "read data for a read that is not waiting";
      end;
      if request[owner].kind = SCRUB_READ then
        if !bad & fault = CORRECTABLE then
          if request[owner].dropped then
            cover "scrub write-back dropped by a copy read" true;
          elsif youngest_open(request[owner].place) != 0 then
            cover "scrub write-back dropped behind a queued write" true;
          else
            writeback_waiting := true;
            writeback_place := request[owner].place;
            writeback_data := data;
          end;
        end;
        release(owner);
      elsif bad & (request[owner].kind = HOST_READ | RETRY_THEN_POISON) then
        request[owner].state := R_RETRY;
      elsif request[owner].kind = COPY_READ then
        -- without the retry the decoded line is copied as it is
        for g: group_t do mask[g] := true; end;
        copy_data_known(data, mask, false, true, others_full);
        release(owner);
      else
        respond(owner, false, data);
        release(owner);
      end;

    case MSG_RETRY:
      if request[owner].state != R_RETRY_ISSUED then
        error "retry data for a read that is not retrying";
      end;
      if request[owner].kind = COPY_READ then
        if bad then
          cover "copy read uncorrectable after its retry" true;
        else
          cover "copy read corrected by its retry" true;
        end;
        for g: group_t do mask[g] := !bad; end;
        copy_data_known(data, mask, bad, true, others_full);
      else
        respond(owner, bad, data);
      end;
      release(owner);

    case MSG_RMW:
      if request[owner].state != W_RMW then
        error "merge data for a write that is not merging";
      end;
      take := !full(request[owner].mask);
      if take then
        for g: group_t do
          if !request[owner].mask[g] then
            request[owner].data[g] := data[g];
          end;
        end;
        if bad then request[owner].poison := true; end;
      end;
      request[owner].merged := true;
      request[owner].state := W_QUEUED;
    end;
  end;
end;

-- Idle once every request is done, so that a state with no rule enabled
-- is a deadlock.
rule "quiescent"
  quiescent()
==>
begin
end;

-- Checks

cover "copy read waits behind a partial write"
  exists r: seq_t do
    request[r].state = R_FORWARD & request[r].kind = COPY_READ
    & !request[request[r].source].merged
  end;

cover "staged line read back after a bank copy"
  stage = STAGED & host_reads > 0 & quiescent();

cover "line restored with the host write"
  stage = RESTORED & host_writes > 0 & quiescent();

invariant "DRAM holds unknown data exactly under the poison pattern"
  forall p: physical_t do
    dram_poison[p] = exists g: group_t do dram[p][g] = BAD end
  end;

invariant "a write-buffer entry is poisoned exactly when it holds unknown data"
  forall s: seq_t do
    write_allocated(s) & request[s].merged ->
      request[s].poison = exists g: group_t do request[s].data[g] = BAD end
  end;

invariant "no lost write"
  quiescent() ->
    forall g: group_t do
      dram[home()][g] = golden[g] | (dram_poison[home()] & dram[home()][g] = BAD)
    end;

liveness "every request completes"
  quiescent();
