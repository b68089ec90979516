-- Same-line ordering of one subchannel: two ports, one line, two byte groups

const
  PORTS: 2;
  PORT_REQUESTS: 2;
  RECORDS: 6;
  READ_ENTRIES: 3;
  WRITE_ENTRIES: 3;
  GROUPS: 2;
  RETURN_DEPTH: 4;

  -- Data is the sequence number of the write that supplied it, 0 after
  -- reset. BAD stands for the unknown bytes of an uncorrectable decode.
  BAD: RECORDS + 1;

  -- Rule switches. The run script clears one at a time and expects the
  -- named failure, which shows the rule is needed and the check can fail.
  COALESCE_GUARD: true;
  RMW_AFTER_OLDER_WR: true;
  FREE_READ_AT_DECODE: true;
  SCRUB_DROP_ON_HOST_WRITE: true;
  POISON_CLEAR_BY_UNION: true;
  POISON_ON_FORWARD: true;
  POISON_ONLY_IF_TAKEN: true;

type
  port_t: scalarset(PORTS);
  seq_t: 1 .. RECORDS;
  count_t: 0 .. RECORDS;
  group_t: 0 .. GROUPS - 1;
  value_t: 0 .. BAD;
  line_t: array [group_t] of value_t;
  mask_t: array [group_t] of boolean;

  kind_t: enum { HOST_READ, SCRUB_READ, HOST_WRITE, SCRUB_WRITE };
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
    port: port_t;
    source: seq_t;
    expect: line_t;
    data: line_t;
    mask: mask_t;
    merged: boolean;
    poison: boolean;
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

var
  request: array [seq_t] of request_t;
  admitted: count_t;
  issued: array [port_t] of 0 .. PORT_REQUESTS;
  waiting: array [port_t] of 0 .. PORT_REQUESTS;
  scrub_started: boolean;

  dram: line_t;
  dram_poison: boolean;
  returns: array [0 .. RETURN_DEPTH - 1] of return_t;
  return_count: 0 .. RETURN_DEPTH;

  -- scrub write-back waiting for a cycle without a write insert
  writeback_waiting: boolean;
  writeback_data: line_t;

  -- reference
  golden: line_t;
  last_wr: count_t;

-- Record classes

function read_allocated(s: seq_t): boolean;
begin
  return request[s].state = R_FORWARD | request[s].state = R_QUEUED
       | request[s].state = R_ISSUED | request[s].state = R_RETRY
       | request[s].state = R_RETRY_ISSUED;
end;

-- A read that will use DRAM data and so holds younger writes
function read_holds_writes(s: seq_t): boolean;
begin
  if FREE_READ_AT_DECODE then
    return request[s].state = R_QUEUED | request[s].state = R_ISSUED
         | request[s].state = R_RETRY | request[s].state = R_RETRY_ISSUED;
  else
    return request[s].state = R_QUEUED;
  end;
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

function read_count(): count_t;
var n: count_t;
begin
  n := 0;
  for s: seq_t do
    if read_allocated(s) then n := n + 1; end;
  end;
  return n;
end;

function write_count(): count_t;
var n: count_t;
begin
  n := 0;
  for s: seq_t do
    if write_allocated(s) then n := n + 1; end;
  end;
  return n;
end;

-- An entry that has issued its WR stays only for the forwards already
-- matched to it, and new requests must not see it.
function youngest_open(): count_t;
var y: count_t;
begin
  y := 0;
  for s: seq_t do
    if write_open(s) then y := s; end;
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
  return forall s: seq_t do s >= w | !write_open(s) end;
end;

function held_by_read(w: seq_t): boolean;
begin
  return exists s: seq_t do s < w & read_holds_writes(s) end;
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

function can_coalesce(): boolean;
var y: count_t;
begin
  y := youngest_open();
  return y != 0 & (!COALESCE_GUARD | !matched(y));
end;

function quiescent(): boolean;
begin
  return return_count = 0 & !writeback_waiting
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
begin
  returns[return_count].kind := kind;
  returns[return_count].owner := owner;
  returns[return_count].data := dram;
  returns[return_count].poison := dram_poison;
  return_count := return_count + 1;
end;

-- Response check
-- OKAY must carry exactly the line the read saw at admission. SLVERR is
-- allowed only when some byte group is really unknown, and the groups that
-- are known must still be the right ones.
procedure respond(r: seq_t; slverr: boolean; data: line_t);
begin
  if request[r].kind != HOST_READ then
    error "response for a request that has no return slot";
  end;
  if waiting[request[r].port] = 0 then
    error "response to a port with no read outstanding";
  end;
  waiting[request[r].port] := waiting[request[r].port] - 1;
  if slverr then
    assert exists g: group_t do data[g] = BAD end
      "SLVERR returned on good data";
    assert forall g: group_t do
             data[g] = BAD | data[g] = request[r].expect[g]
           end
      "SLVERR line carries data of the wrong write";
  else
    assert forall g: group_t do data[g] = request[r].expect[g] end
      "read returned data other than the last write admitted before it";
  end;
end;

procedure insert_writeback(data: line_t; others_full: boolean);
var s: seq_t;
begin
  -- An open write here can only come with the drop rule cleared
  if youngest_open() != 0 then
    writeback_waiting := false;
  elsif others_full | write_count() = WRITE_ENTRIES then
    cover "scrub write-back dropped on a full write queue" true;
  else
    assert forall g: group_t do data[g] = golden[g] end
      "scrub write-back carries stale data";
    cover "scrub write-back inserted" true;
    admitted := admitted + 1;
    s := admitted;
    request[s].kind := SCRUB_WRITE;
    request[s].state := W_QUEUED;
    request[s].data := data;
    for g: group_t do request[s].mask[g] := true; end;
    request[s].merged := true;
    request[s].poison := false;
  end;
end;

procedure admit_read(p: port_t);
var s: seq_t;
    y: count_t;
begin
  admitted := admitted + 1;
  s := admitted;
  y := youngest_open();
  request[s].kind := HOST_READ;
  request[s].port := p;
  request[s].expect := golden;
  waiting[p] := waiting[p] + 1;
  if y = 0 then
    request[s].state := R_QUEUED;
  else
    request[s].state := R_FORWARD;
    request[s].source := y;
  end;
end;

procedure admit_write(op: op_t);
var s: seq_t;
    y: count_t;
begin
  -- A host write admitted first wins over a waiting write-back.
  if SCRUB_DROP_ON_HOST_WRITE & writeback_waiting then
    cover "scrub write-back dropped by a later host write" true;
    writeback_waiting := false;
    undefine writeback_data;
  end;
  admitted := admitted + 1;
  s := admitted;
  for g: group_t do
    if op_mask(op, g) then golden[g] := s; end;
  end;

  if can_coalesce() then
    y := youngest_open();
    if request[y].poison then
      cover "write coalesced into a poisoned entry" true;
    end;
    for g: group_t do
      if op_mask(op, g) then
        request[y].data[g] := s;
        request[y].mask[g] := true;
      end;
    end;
    if full(request[y].mask) then
      request[y].merged := true;
      if POISON_CLEAR_BY_UNION & request[y].poison then
        cover "poison cleared by a coalesced write" true;
        request[y].poison := false;
      end;
    end;
    if !POISON_CLEAR_BY_UNION & op = OP_WRITE_FULL then
      request[y].poison := false;
    end;
    release(s);
  else
    if youngest_open() != 0 then
      cover "write takes a new entry behind a queued write" true;
    end;
    request[s].kind := HOST_WRITE;
    request[s].state := W_QUEUED;
    for g: group_t do
      request[s].mask[g] := op_mask(op, g);
      if op_mask(op, g) then request[s].data[g] := s; end;
    end;
    request[s].merged := op = OP_WRITE_FULL;
    request[s].poison := false;
  end;
end;

startstate "reset"
begin
  for s: seq_t do
    undefine request[s];
    request[s].state := FREE;
  end;
  admitted := 0;
  for p: port_t do
    issued[p] := 0;
    waiting[p] := 0;
  end;
  scrub_started := false;
  for g: group_t do
    dram[g] := 0;
    golden[g] := 0;
  end;
  dram_poison := false;
  undefine returns;
  return_count := 0;
  writeback_waiting := false;
  undefine writeback_data;
  last_wr := 0;
end;

-- Admission, the point of coherence

ruleset p: port_t; op: op_t do
  rule "admit"
    issued[p] < PORT_REQUESTS
    & (op = OP_READ -> read_count() < READ_ENTRIES)
    & (op != OP_READ -> (can_coalesce() | write_count() < WRITE_ENTRIES))
  ==>
  begin
    issued[p] := issued[p] + 1;
    if op = OP_READ then
      admit_read(p);
    else
      admit_write(op);
    end;
  end;
end;

rule "scrub admit"
  !scrub_started & read_count() < READ_ENTRIES
==>
var s: seq_t;
begin
  scrub_started := true;
  if youngest_open() = 0 then
    admitted := admitted + 1;
    s := admitted;
    request[s].kind := SCRUB_READ;
    request[s].state := R_QUEUED;
  end;
end;

-- The write-back enters in a later cycle with no write insert. A queue
-- filled by other lines is a choice made here.
ruleset others_full: boolean do
  rule "scrub write-back insert"
    writeback_waiting
  ==>
  begin
    insert_writeback(writeback_data, others_full);
    writeback_waiting := false;
    undefine writeback_data;
  end;
end;

-- Scheduler

ruleset r: seq_t do
  rule "forward"
    request[r].state = R_FORWARD & request[request[r].source].merged
  ==>
  var w: seq_t;
  begin
    w := request[r].source;
    if request[w].mask[0] != request[w].mask[1] then
      cover "read forwarded after a merge" true;
    end;
    if request[w].poison then
      cover "forward from a poisoned entry" true;
    end;
    respond(r, request[w].poison & POISON_ON_FORWARD, request[w].data);
    release(r);
    if request[w].state = W_ISSUED & !matched(w) then
      release(w);
    end;
  end;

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
    & return_count < RETURN_DEPTH
    & (!RMW_AFTER_OLDER_WR | older_writes_issued(w))
  ==>
  begin
    send_read(MSG_RMW, w);
    request[w].state := W_RMW;
  end;

  rule "write issue"
    request[w].state = W_QUEUED & request[w].merged
    & older_writes_issued(w) & !held_by_read(w)
  ==>
  begin
    assert last_wr < w "WRs to the line left out of admission order";
    last_wr := w;
    for g: group_t do
      assert request[w].data[g] = BAD | dram[g] = BAD
           | request[w].data[g] >= dram[g]
        "WR moves the line back to older data";
    end;
    if request[w].poison then
      cover "poisoned line written to DRAM" true;
    end;
    dram := request[w].data;
    dram_poison := request[w].poison;
    if matched(w) then
      request[w].state := W_ISSUED;
    else
      release(w);
    end;
  end;
end;

-- Decoder and error handling, in DRAM return order
-- A stored poison pattern decodes as uncorrectable whatever the fault.

ruleset fault: fault_t do
  rule "decode"
    return_count > 0
  ==>
  var message: return_t;
      owner: seq_t;
      bad: boolean;
      data: line_t;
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
      -- scrub reads have no retry
      if request[owner].kind = SCRUB_READ then
        release(owner);
        if !bad & fault = CORRECTABLE then
          if youngest_open() != 0 then
            cover "scrub write-back dropped behind a queued write" true;
          else
            writeback_waiting := true;
            writeback_data := data;
          end;
        end;
      elsif bad then
        request[owner].state := R_RETRY;
      else
        respond(owner, false, data);
        release(owner);
      end;

    case MSG_RETRY:
      if request[owner].state != R_RETRY_ISSUED then
        error "retry data for a read that is not retrying";
      end;
      if bad then
        cover "retry uncorrectable, SLVERR" true;
      else
        cover "retry returns data" true;
      end;
      respond(owner, bad, data);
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
      else
        cover "merge overtaken by a coalesced full write" true;
      end;
      if bad & (take | !POISON_ONLY_IF_TAKEN) then
        request[owner].poison := true;
      end;
      if exists s: seq_t do
           s < owner & request[s].state = W_ISSUED
           & exists g: group_t do
               !request[owner].mask[g] & request[owner].data[g] = s
             end
         end then
        cover "partial write merges over a matched older write" true;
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

cover "write held behind an older read"
  exists w: seq_t do
    request[w].state = W_QUEUED & request[w].merged
    & older_writes_issued(w) & held_by_read(w)
  end;

invariant "DRAM holds unknown data exactly under the poison pattern"
  dram_poison = exists g: group_t do dram[g] = BAD end;

invariant "no lost write"
  quiescent() ->
    forall g: group_t do
      dram[g] = golden[g] | (dram_poison & dram[g] = BAD)
    end;

invariant "a write-buffer entry is poisoned exactly when it holds unknown data"
  forall s: seq_t do
    write_allocated(s) & request[s].merged ->
      request[s].poison = exists g: group_t do request[s].data[g] = BAD end
  end;

liveness "every request completes"
  quiescent();
