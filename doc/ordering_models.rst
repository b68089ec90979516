Ordering models
===============

Three ordering protocols of the design have Murphi models: the same-line
ordering protocol (``model/same_line.m``), the two-stage pick pipeline
(``model/pick.m``) and the copy window of repair and sparing
(``model/copy_window.m``). The RTL follows the rules that the models check.
``make model`` runs
``model/run.sh``, which translates each model with rumur, compiles the
verifier with ``cc -O2 -mcx16`` and runs it under a five-minute wall-clock
limit. A full run takes one thread per core (``MODEL_THREADS`` sets another
count). A model fails the run on any assertion, invariant, deadlock, cover
that is never reached, or time-out. Build products go to ``build/model/``.
The models leave the fields of a free entry or an idle pick undefined, so
states that differ only in them are stored once. ``MODELS`` limits a run to
the models named (``MODELS=copy_window make model``).

Each model has a few rule switches, which are constants that are normally true.
The script also runs every model once per switch with that switch cleared. Each
such run must stop with a named counterexample. This shows that the rule is
needed and that the check can fail. Switch runs take one thread, because the
search is then breadth-first and stops at the shortest counterexample. With
more threads another check can fail first (clearing ``RMW_AFTER_OLDER_WR``
can then give "WR moves the line back to older data"). The exception is
``DRAIN_ISSUABLE_ONLY``, whose counterexample lies deep. It takes every
thread, because a breadth-first search on one thread explores many times the
states before it reaches the counterexample. Every counterexample of the
models, those of the switch runs included, has a top-level test, listed at
the end.

Same-line model
---------------

The model follows one line of one subchannel as messages between the ports,
the queues, DRAM and the decoder. Two ports each send up to two requests:
reads, full writes, or partial writes of either half of the line. The
patrol scrubber sends one read. Every admitted request gets a record in
admission order, which is the point of coherence. A read record is either
matched to a write entry for forwarding, or queued for DRAM. A write record
is either coalesced into an older entry or holds its own write-queue entry.
That entry carries the write-data buffer contents, its byte mask, a merged
flag and the poison bit.

The model cuts the line into two byte groups, so a full write and a partial write
can be told apart. Each group holds the admission number of the write that
supplied it (0 after reset) or the value *unknown*, which stands for the
bytes of an uncorrectable decode. DRAM holds one such line plus a poison flag
for the stored poison pattern. RDs capture the DRAM line when they issue and
return through a FIFO, because read data comes back in command order. Each
decode then picks clean, correctable or uncorrectable. A line stored with
the poison pattern always decodes as uncorrectable.

A message that its receiver does not expect in its current state is an error.
This covers read data for a read that is not waiting, retry data for a read
that is not retrying, merge data for a write that is not merging, a response
for a request without a return slot, and a response to a port with no read
outstanding.

The model implements these rules:

* A read matched to a full write is forwarded from the youngest older write
  and never goes to DRAM. A forward from a poisoned entry returns SLVERR. A
  read matched to a partial write waits for its merge.
* A write coalesces into the youngest write entry if that entry has not
  issued its WR and no queued read is matched to it. Otherwise it takes a new
  entry. WRs to the line issue in admission order.
* A write WR waits while an older read of the line is still in its DRAM read
  or retry.
* A partial write issues its RMW RD only when every older write to the line
  has issued its WR. The merge takes the bytes outside the mask from the
  decoded line, and an uncorrectable merge sets the poison bit.
* An uncorrectable read is retried once into the same slot. An uncorrectable
  retry returns SLVERR.
* A correctable scrub read leaves a write-back waiting in the scheduler,
  unless a write to the line is queued at the decode. A host write admitted
  while it waits drops it. Otherwise it is inserted in a later step, or
  dropped there if the write queue is full.
* A poisoned entry is written to DRAM with the poison pattern.

The checks are as follows:

* An OKAY response carries exactly the line as it stood when the read was
  admitted.
* An SLVERR response carries at least one unknown group, and its known groups
  are the right ones. SLVERR therefore appears exactly when the data really
  is bad.
* WRs to the line issue in admission order, and no WR moves a byte group back
  to older data.
* A scrub write-back carries the current line.
* DRAM holds unknown data exactly under the poison pattern, and an open
  write-buffer entry is poisoned exactly when it holds unknown data.
* When nothing is in flight, DRAM holds the last admitted write, or unknown
  data under poison (no lost write).
* The verifier runs with deadlock detection. An idle rule is enabled only
  once every request is done, so any other state with no enabled rule is a
  deadlock. A liveness property also requires that every request can
  complete from every reachable state.

The model leaves out a second line. A write queue filled by other lines is
instead a nondeterministic choice at the write-back's insertion, which is the
only place where it changes the outcome. It also leaves out the second
subchannel, the return buffers and the order of R beats, B responses, the
priority of the retry (every interleaving is explored, which includes top
priority), faults that persist in DRAM, and misaddressed reads. A persistent
fault is covered by a fault chosen at every decode. A misaddressed read is
treated like an uncorrectable one.

Pick pipeline model
-------------------

The model runs the pick pipeline of one subchannel cycle by cycle. It covers
one rank with two banks and two rows per bank, a read queue and a write queue
of two entries each (in age order), and per run two reads, two writes and one
forced refresh. The registered bank state holds the open row of each bank.
Stage 1 reads that state and the queues and picks one row command (ACT, PRE or
REF) and one column command (RD, RMW RD or WR). Stage 2 issues the picks of the
previous cycle after its drop rules. Each pick names its entry by queue
position, and positions are renumbered when an older entry leaves. A pick
whose entry has left is kept, so that issuing it is caught. Banks and rows
are scalarsets, so the verifier explores only once the states that differ just
by the naming of banks or rows.

Stage 2 drops a pick in these cases:

* The bank of the pick was hit by a command in the previous cycle. For a REF
  pick this is any command to the rank, and a REF in the previous cycle hits
  every bank of its rank.
* A row command targets the bank of the column command that issues in the
  same cycle. For REF this is any column command.
* A column pick follows a column command issued in the previous cycle, or an
  ACT pick follows an ACT issued in the previous cycle (see Findings).

Stage 1 offers a PRE to a bank only if no entry served in the current direction
hits its open row, or if the entry that wants the PRE is past its age cap. The
age cap of a read or a write is a flag that the environment may set at any
time and that stays set.

Write batching uses ``HIGH_WATERMARK`` = 2, ``LOW_WATERMARK`` = 1 and
``WR_MIN_BURST`` = 1 over issuable writes, which are full or merged writes not
held by a read of their line. A drain needs work, which is an issuable write
or a partial write waiting to issue its RMW RD. It starts when the issuable
writes reach the high watermark or no read is pending, but neither of these
starts it while an aged read is pending. A write past its age cap starts it
in any case. The drain ends when no work is left, on an aged read once it has
issued ``WR_MIN_BURST`` WRs, or when the issuable writes fall to the low
watermark while a read is pending and no write is past its age cap. During a
drain stage 1 serves WRs, reads that hold a write, RMW RDs and retries. This
is the scheduler's rule.

A forced refresh becomes due once per run, at a point the environment
chooses. From the next cycle stage 1 offers no column command, retries
included, and no ACT. It offers a PRE to every open bank whatever its row
hits, starting with a bank that the environment chooses with the refresh, and
offers the REF once every bank is closed.

RDs decode in the cycle after they issue. The environment picks whether the
first decode of a read is uncorrectable, and a retry then takes top priority.
An RMW RD makes its write issuable at the same decode.

The DFI command checks take every same-bank spacing, ``tCCD_S`` and
``tRRD_S`` at their smallest value of two cycles. That is the case in which
the registered state is stalest. The model fails on any of these:

* a row and a column command to one bank in one cycle, or a REF beside a
  column command;
* two commands to one bank in consecutive cycles;
* a command in the cycle after a REF, or a REF in the cycle after any
  command;
* column commands in consecutive cycles, or ACTs in consecutive cycles;
* a command on stale state: ACT to an open bank, PRE to a closed bank, REF
  with a bank open, a column command on a closed row, a second RD for a read
  in flight, a command for an entry that has left, a WR before its merge, or
  a WR still held by its read.

Progress is checked with three counts of cycles. Each runs while a request
waits and restarts from zero when the command named in the table issues. A
run fails when a count reaches its limit.

.. list-table::
   :header-rows: 1

   * - count
     - runs while
     - restarted by
     - limit
     - worst case
   * - ``read_wait``
     - an aged read has an RD to issue
     - any RD
     - 45
     - 44
   * - ``write_wait``
     - an aged write is queued
     - any WR or RMW RD
     - 34
     - 33
   * - ``refresh_wait``
     - a refresh is forced
     - the REF
     - 7
     - 6

Arrivals are bounded and every entry reaches its age cap in the end, so these
bounds mean that every request issues, held writes included. Each limit is the
worst case plus one, so a change that lengthens a wait fails the run. The
counts are in model cycles with every spacing at two cycles, so they are not
latencies of the real timing. With both the read and the write count the
model does not finish within the five-minute limit, so the script runs it
twice, once with each (``CHECK_READ_WAIT`` and
``CHECK_WRITE_WAIT``). The refresh count is kept in both runs.

The counts are kept per kind of request rather than as one count of the
cycles without a column command or REF while every entry is aged. Such a
count cannot see an aged read wait behind a write that has not aged, which
is the case the drain rule is about.

The model leaves out a second rank, same-bank refresh, RFM, self-refresh and
victim refresh, and the streaming class with its separate age cap. It also
leaves out the timers longer than two cycles and the legality vectors, QoS,
and a second write to a line. Forwarding, coalescing and write-after-write
order are checked by the same-line model. With every spacing at two cycles,
every command older than the previous cycle is legal by the issue cycle, so
the legality vectors would pass every candidate. An earlier version that let
the environment block a bank's legality in any cycle exceeded the time limit
and added only delay. All requests of a queue share one age cap, so the
oldest entry of a queue that has not aged is always the next one to age. The
two queues age independently, so the model does not know that ``WR_CAP`` is
longer than ``BE_CAP``, or that a write admitted after a read has aged cannot
age before that read issues.

Copy-window model
-----------------

The model follows one logical line X through a post-package repair. X
starts in its source line S. The copy engine copies it to the staging line D
and redirects X there, the PPR sequence repairs the row of S, and a second
copy brings X back to S and clears the redirect. A bank sparing is the first
copy alone, so every state of a sparing is a state of this run, and the model
treats a run that stops after the first copy as finished. D holds undefined
data (*junk*) until its copy write lands, and the PPR sequence leaves S
undefined. Junk decodes like any data, so a read that returns it with OKAY
fails the data check.

Around the copy the model keeps the same-line rules of the scheduler, on
each of the two physical lines: forwarding, coalescing, WRs in grant order, a
write held behind an older read of its line, the RMW read of a partial write
and its poison, the retry of a read and the scrub write-back with its drop
rules. These are modelled as in the same-line model, with these additions.
Host requests are one read and two writes (full, or either half of the
line), and a second run takes two reads and one write. The scrubber sends one
read. Each grant looks up the redirect of that step and gets S or D. The
copy engine is a requester of its own. Its copy read is an ordinary read of
the source line, and its copy write is a full write of the destination
line. A fault is chosen at every decode, and a stored poison pattern always
decodes as uncorrectable.

The model implements these rules, each with a switch:

* ``LOCK``. From the grant of the copy read to the insertion of the copy
  write, X is locked, and neither a host request nor the scrubber is granted
  to it.
* ``COPY_WRITE_AT_DECODE``. At the final decode of the copy read the copy
  write is inserted in the same step. Cleared, it waits for a later step, the
  way a scrub write-back does, while the lock and the redirect change at the
  decode.
* ``COPY_WRITE_AT_FORWARD``. A copy read forwarded from a queued write to the
  source line inserts the copy write at the forward. It copies the entry as
  it stands, with its poison and, for a poisoned entry, its byte mask, so a
  later write that completes the mask clears the poison as in any entry.
  Cleared, only a decode inserts it.
* ``REDIRECT_AT_INSERT``. X is redirected in the step in which the copy
  write is inserted. Cleared, the lock still clears there but the redirect
  switches in a later step.
* ``RESERVE``. A write-queue entry is reserved at the copy read's grant, so
  the copy write is always inserted. Cleared, a queue filled by other lines
  is a choice at the insertion, and a copy write that finds it full is
  dropped.
* ``SCRUB_DROP_ON_COPY``. A copy read granted while a scrub read of its
  source line is in flight, or while the scrub write-back of that line waits,
  drops that write-back, as a host write to the line does.
* ``RETRY_THEN_POISON``. An uncorrectable copy read is retried once, and an
  uncorrectable retry makes the copy write a poisoned entry. Cleared, the
  first decode is copied as it is.
* ``PPR_AFTER_ROW_DRAIN``. The PPR sequence starts only once neither queue
  holds a request to the row being repaired. Cleared, requests to the row
  that are still queued wait for the sequence, as for self-refresh.

A copy write never coalesces into an older entry of its destination line. It
takes its reserved entry, behind any open write there. The model found no
case in which an open write waits at the destination (the lock and the PPR
rule exclude it), but a copy write that coalesced would also have to carry
its poison and mask into the older entry.

The checks are those of the same-line model: OKAY carries exactly the line as
it stood at the read's grant, SLVERR comes only with unknown bytes and its
known bytes are right, WRs to each line issue in grant order and never move a
byte group back to older data, a scrub write-back carries the current line,
DRAM and open entries hold unknown data exactly under poison, and when
nothing is in flight the line that X maps to holds the last granted write or
poison. The verifier runs with deadlock detection and with the liveness
property that every request, and every copy that has started, can complete.

The model leaves out the window of four lines. The lock, the reservation
and the redirect are per line, and lines of the window do not meet in the
queues, so one line shows every meeting with host traffic, but the model does
not check that the engine keeps at most four lines or four reservations. It
also leaves out the second subchannel (a copy never leaves its subchannel),
the QoS weight and pace of the engine, refresh and the timing of the PPR
sequence, the row table and the policy, a second repair, and reset. The
reuse of a staging line by a later repair is not modelled, so a request to D
that is still queued after the copy back meets no new data there.

Results
-------

Every full run and every switch run of ``make model`` passes. The table
gives the states that each full run explores and its verdict. The README
(Measured results) gives the run times.

.. list-table::
   :header-rows: 1

   * - model
     - state
     - states
     - verdict
   * - ``same_line.m``
     - 323 bits
     - 330,729
     - no error, all 15 covers reached, liveness proved
   * - ``pick.m``, read wait
     - 112 bits
     - 5,160,850
     - no error, all 15 covers reached
   * - ``pick.m``, write wait
     - 112 bits
     - 4,640,290
     - no error, all 15 covers reached
   * - ``copy_window.m``, one read, two writes
     - 487 bits
     - 630,529
     - no error, all 17 covers reached, liveness proved
   * - ``copy_window.m``, two reads, one write
     - 487 bits
     - 691,230
     - no error, all 17 covers reached, liveness proved

The copy-window model runs three host requests at a time, in the two mixes
of the table, which cover every case of the switch runs. With two reads and
two writes (``HOST_READS=2``, ``HOST_WRITES=2``) its liveness proof does not
finish within the five-minute limit, so that mix is not part of ``make
model`` and is not checked by it.

The full runs take one thread per core. On one thread under a heavy load the
read-wait run of the pick model, and its ``DRAIN_ISSUABLE_ONLY`` switch run,
can pass the five-minute limit. Neither model is cut down to fit the limit,
and each checks all that the sections above describe.

The covers include the case of the rule on RMW ordering (a partial write
merging over the data of an older write that a matched read keeps
allocated), a poison cleared by a coalesced write, a scrub write-back
inserted, dropped behind a queued write and dropped by a later host write,
a write held behind a read, the design review's deadlock arrangement (reads of two lines each holding a write to their line),
a REF, a retry waiting for a forced refresh, an aged read ending a drain, an
aged read holding off a drain at the high watermark, an aged write starting
a drain beside an aged read, and a run in which every request is served.

.. list-table:: Switch runs (each must fail)
   :header-rows: 1

   * - model
     - switch cleared
     - first failure
     - states
   * - same-line
     - ``COALESCE_GUARD``
     - read returned data other than the last write admitted before it
     - 546
   * - same-line
     - ``RMW_AFTER_OLDER_WR``
     - read returned data other than the last write admitted before it
     - 13,165
   * - same-line
     - ``FREE_READ_AT_DECODE``
     - scrub write-back carries stale data
     - 8,004
   * - same-line
     - ``SCRUB_DROP_ON_HOST_WRITE``
     - scrub write-back carries stale data
     - 8,195
   * - same-line
     - ``POISON_CLEAR_BY_UNION``
     - a write-buffer entry is poisoned exactly when it holds unknown data
     - 793
   * - same-line
     - ``POISON_ON_FORWARD``
     - read returned data other than the last write admitted before it
     - 2,459
   * - same-line
     - ``POISON_ONLY_IF_TAKEN``
     - a write-buffer entry is poisoned exactly when it holds unknown data
     - 788
   * - pick
     - ``DROP_PREVIOUS_HIT``
     - command in the cycle after REF
     - 1,312
   * - pick
     - ``DROP_SAME_CYCLE``
     - row and column command to one bank in one cycle
     - 30,470
   * - pick
     - ``DROP_BUS_REPEAT``
     - ACTs in consecutive cycles (``tRRD_S``)
     - 4,043
   * - pick
     - ``DRAIN_ISSUABLE_ONLY``
     - no RD for too long while an aged read waits
     - 11,447
   * - pick
     - ``REFRESH_HOLDS_COLUMNS``
     - no REF for too long while a refresh is forced
     - 462,498
   * - copy window
     - ``LOCK``
     - read returned data other than the last write granted before it
     - 3,703
   * - copy window
     - ``COPY_WRITE_AT_DECODE``
     - read returned data other than the last write granted before it
     - 2,903
   * - copy window
     - ``COPY_WRITE_AT_FORWARD``
     - deadlock
     - 790
   * - copy window
     - ``REDIRECT_AT_INSERT``
     - read returned data other than the last write granted before it
     - 4,572
   * - copy window
     - ``RESERVE``
     - no lost write
     - 153
   * - copy window
     - ``SCRUB_DROP_ON_COPY``
     - scrub write-back carries stale data
     - 11,299
   * - copy window
     - ``RETRY_THEN_POISON``
     - a write-buffer entry is poisoned exactly when it holds unknown data
     - 152
   * - copy window
     - ``PPR_AFTER_ROW_DRAIN``
     - read returned data other than the last write granted before it
     - 3,217

The switch runs of the pick model use the read-wait run. The
``DRAIN_ISSUABLE_ONLY`` run takes every thread, so its state count changes
from run to run, and the table gives the failure that it stops on.

The copy-window switch runs end in these counterexamples. W\ *n* is the host
write granted as request *n* and carries that number as its data.

* ``LOCK``. W1 to X is queued in S and the copy read of X is matched to it.
  W3 to X is granted into S during the copy, behind W1. The copy read is
  forwarded from W1 and X is redirected to D. A read of X then forwards from
  the copy write and returns W1 instead of W3.
* ``COPY_WRITE_AT_DECODE``. The copy read of X decodes clean, the lock
  clears and X is redirected to D while the copy write still waits. A read of
  X granted in that step reads D and returns junk with OKAY.
* ``COPY_WRITE_AT_FORWARD``. W1 to X is queued and the copy read of X is
  forwarded from it. No copy write follows, so X stays locked and the copy
  never ends (deadlock). This is the first finding of the design review's
  second part.
* ``REDIRECT_AT_INSERT``. The copy read of X is forwarded from W1 and the
  copy write is inserted, which clears the lock. W4 is granted before the
  redirect switches, goes to S and coalesces into W1. After the switch a
  read of X returns W1.
* ``RESERVE``. The copy write finds the write queue full of other lines and
  is dropped, and X is redirected to D, which holds junk (no lost write).
* ``SCRUB_DROP_ON_COPY``. The scrub read of X and then the copy read of X
  are granted, and both RDs issue. The scrub read decodes correctable and its
  write-back to S waits. The copy read decodes clean, X moves to D, and W4 to
  X coalesces into the copy write. The write-back still carries the line from
  before W4. It does no harm while S is out of use, but nothing in the rules
  without the switch stops it from waiting past the PPR sequence and the copy
  back and landing on the repaired row after the copy write of X.
* ``RETRY_THEN_POISON``. The copy read decodes uncorrectable and its
  unknown bytes are copied without poison, so a later read of X would get
  OKAY.
* ``PPR_AFTER_ROW_DRAIN``. A read R of X is granted to S, and W2 to X is
  queued behind it. The copy read is forwarded from W2 and X moves to D. The
  PPR sequence repairs the row while R is still queued, and R's RD then
  reads the undefined row and returns junk with OKAY.

Findings
--------

Two rules of the scheduler as first written failed in the models and were
changed. Two rules of repair and sparing were added or made precise after
the copy-window model failed, and their account follows that of the
scheduler.

A retired write entry was still matched. Write W1 to X is queued, read R1
matches it, and write W2 takes a new entry behind it. Both WRs issue, and W2's
entry is freed, but W1's entry stays because R1's forward has not yet been
served. A new read R2 then matched W1's entry as the youngest write and
returned W1's data. Now the insertion compare, coalescing and the scrub drop
look only at write entries that have not issued their WR. An entry whose WR
has issued is kept only for the forwards that are already matched to it.

The stage 2 drop rules did not cover spacing across banks. Stage 1 picks from
state that does not yet show the command issued in the current cycle. A
command to another bank of the rank is therefore missed. In one trace a
partial write's ACT to bank 1 issues, stage 1 in that cycle picks ACT to bank
0, and the two ACTs leave in consecutive cycles (``tRRD_S``). In another, an RD
to bank 1 is followed in the next cycle by a retry RD to bank 0 (``tCCD_S``).
Stage 2 now also drops a column pick after any column command in the previous
cycle, and an ACT pick after an ACT to the same rank in the previous cycle.
Because ``tCCD_S`` and ``tRRD_S`` are both at least two cycles, these picks
could never have issued, so the drop costs no bandwidth.

One case needs no change. A drain started by an empty read queue can start
at or below the low watermark. When a read arrives, it ends again in the
next cycle, before its first WR, and stage 1 then changes direction every
cycle. Both runs reach this case. A drain started by the write age cap no
longer ends this way, because the low watermark does not end a drain while a
write is aged. At full size the flapping costs turnaround time, and the drain
should be watched in the bandwidth tests.

The pick model follows the scheduler's present drain start and forced
refresh rules.

Holding column commands during a forced refresh is what bounds the refresh.
With ``REFRESH_HOLDS_COLUMNS`` cleared, two reads to the open row of a bank
are queued when the refresh becomes due. Stage 1 offers their RDs beside the
PRE of that bank, and each RD that issues drops the PRE in its own cycle and
in the next. The REF waits 7 cycles in this trace and 17 in the worst case,
against 6 with the rule. Every further row hit adds two cycles, so a stream
of hits could hold the refresh off for good. The rule costs the other requests
little. Their worst waits rose from 34 to 38 cycles for reads and from 33 to
36 for writes.

The model without the drain start condition beside an aged read is not
checked with the current drain rule. A write may age at any time in the
model, so every drain that the old condition starts beside an aged read can
also start under the new one, either from a drain that began a cycle before the read aged or from a
write that ages at that point. A counterexample would need the age order of
the real caps. The condition therefore has no rule switch, and the top-level
test ``pick_drain_aged_read_first`` checks it instead.

The drain rule as first written left a gap, which the write count showed. An
aged partial write P to row y of bank B waited behind a forced refresh and two
reads to row x of B, each of which needed an RD and, after an uncorrectable
decode, a retry. P started no drain, because it is not issuable before its
merge, and its RMW RD and the row commands for it kept the lowest class
whatever P's age. After each PRE for P the next read's ACT went first and
reopened row x. The worst write wait was 36 cycles, 48 with three reads per
run, and with unbounded read arrivals P never issued: a read to row x arrived
every 12 cycles and the cycle of PRE for P, then ACT, RD and retry for the
read repeated. The scheduler had a wider rule from the start. It counts a
partial write that can issue its RMW RD as drain work, and the low watermark
ends a drain only while a read is pending and no write is aged, so a write
past ``WR_CAP`` starts a drain that issues its RMW RD and then its WR. The
specification and the model now state that rule.

With it the worst write wait falls to 33 cycles. ``READS_UNBOUNDED`` lets
reads arrive without bound, to check that an aged partial write still has a
bound however many reads arrive. That setting stays out of ``make model``,
because the cover of a fully served run cannot be reached with it and it
explores about three times the states of the others, so ``make model`` does
not check it.

The worst read wait rises from 38 to 44 cycles. An aged read R to row x of
bank A waits while a partial write P to row y of A ages and starts a drain.
The drain takes A from R for P's PRE, ACT and RMW RD, and a forced refresh
closes both banks on the way. While P's merge read is in flight P is no
drain work, so the drain ends for one cycle, and stage 1 picks R's PRE in that
cycle. The PRE issues after the merge has made P issuable and the drain has
started again, so the drain has to reopen row y for P's WR. A second partial
write to row y then repeats the pattern before R's ACT and RD. Counting a
write whose merge read is in flight as drain work would remove the one-cycle
break, but the scheduler ends its drain the same way, so the model keeps it.
The top-level test ``top_pick_partial_write_under_reads`` and the scheduler
test ``sched_rmw_aged`` show a partial write completing under a continuous
read stream.

The copy window as planned had no rule for a request that was granted to
the row before its copy and is still queued when the PPR sequence starts.
The quiesce lets queued requests wait, as for self-refresh, so such a read
issues after the sequence and reads the undefined repaired row (the
``PPR_AFTER_ROW_DRAIN`` trace). A read that waits for its retry does the same,
and a scrub read of the row would log and count a fault of the repaired row.
The quiesce now lets every request that was queued to the rank before it
leave the queues before it closes the banks, and the sequence waits for the
quiesce. That covers every request to the row. Once the last line of the row
is redirected no new request can reach it, so the wait ends. The model checks
the weaker rule that only the row's own requests must be gone.

The copy of a poisoned entry first took a full byte mask, because the copy
write is a full write. A half of the line written by the host into that entry
is good data, and the other half is poison. A later host write of the poisoned
half then filled the line but left the poison set, so the line read as
SLVERR with every byte known (the poison invariant failed). The copy write now
copies the entry as it stands, byte mask and poison included, so a host write
that completes the mask clears the poison as in any entry. A copy write from
an uncorrectable retry has an empty mask.

Decisions
---------

The rules left these points open. The models use the following.

.. list-table::
   :header-rows: 1

   * - point
     - decision
   * - really bad data
     - A byte group is really bad when it came from an uncorrectable decode
       (stored poison included). SLVERR is returned exactly when the line
       holds such a group.
   * - write entry lifetime
     - An entry is freed when its WR has issued and every forward matched
       to it has been served.
   * - which reads hold writes
     - Only reads that go to DRAM, scrub reads included. A read holds the
       writes admitted after it until its entry is freed at its final decode.
       This is the first decode if it is clean or correctable, and the retry's
       decode otherwise. The wording "decoded without an uncorrectable error"
       would hold a write forever behind a read that fails twice.
   * - retry of an RMW RD
     - None. An uncorrectable RMW decode poisons the entry at once, because
       the retry path belongs to a return slot.
   * - poison set by a merge
     - Only if the merge takes at least one byte from DRAM. A full write that
       coalesced while the RMW RD was in flight leaves nothing to take.
   * - "fills the whole mask"
     - The union of the coalesced masks covers the line. Clearing only on a
       full write would return SLVERR on good data.
   * - partial write made full by coalescing
     - It needs no RMW RD. If the RD is already in flight, its merge takes
       nothing.
   * - scrub read to a line with an open write
     - Dropped at insertion, because the write rewrites the line.
   * - scrub read uncorrectable
     - Logged only, with no retry and no write-back.
   * - scrub drop test "a write is queued"
     - An entry that has not issued its WR.
   * - misaddressed read
     - Handled as uncorrectable.
   * - stage 2 previous-cycle hit
     - For a bank pick, a command to its bank or a REF to its rank. For a REF
       pick, any command to its rank.
   * - stage 2 same-cycle rule
     - Compared with the column command that actually issues, after its own
       drops.
   * - queued row hit that blocks a PRE
     - An entry served in the current direction that hits the open row.
       Entries of the other direction or held writes do not count.
   * - drain start
     - Needs drain work, an issuable write or a partial write that can issue
       its RMW RD. Otherwise the end condition would hold at once. An aged
       read holds off the starts at the high watermark and on an empty read
       side, but not the start of an aged write.
   * - write age
     - A flag that may be set at any time, oldest write first, and stays
       set. It has no order against the age flags of reads.
   * - read pending
     - A read with a command still to issue (queued or waiting for its
       retry). Reads in flight do not count.
   * - column priority
     - Retry, then aged reads, then WRs during a drain, then reads, then RMW
       RDs, each oldest first. Row commands use the same order, after forced
       refresh work.
   * - forced refresh
     - From the first cycle whose stage 1 sees the refresh, no column command
       (retries included) and no ACT is offered. Stage 1 offers PRE to open
       banks whatever their row hits, in either order, and REF once every
       bank is closed. A column or ACT pick made in the cycle before may
       still issue. A PRE or REF picked beside it is then dropped by the
       stage 2 rules.
   * - picks across a change of direction
     - A pick made in one direction may issue in the first cycle of the
       other.
   * - requesters held by the copy lock
     - Every requester but the copy engine, the scrubber included. A scrub
       read granted to the source line during the copy would leave a
       write-back that no drop rule sees.
   * - copy write entry
     - Its own reserved entry, never coalesced into an older one. Host writes
       granted after the redirect may coalesce into it.
   * - copy write data
     - The final decode of the copy read (the retry's if the first one was
       uncorrectable), or the forwarding entry as it stands.
   * - copy read of a line with a queued partial write
     - It is matched to that entry and waits for its merge, like any read.
   * - undefined data
     - The staging line before its copy write and the row after its PPR
       sequence hold data that decodes with any outcome. OKAY with it is a
       failure.

Top-level test cases
--------------------

Each counterexample becomes a directed test of the top-level testbench. The
reference model predicts the data, and the bound checkers and the device
model check the command stream. X is one line. A device fault is set in the
device model for the reads named.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - expected outcome
   * - ``order_stale_forward_retired_entry``
     - Full write W1 to X, read R1 of X while other ports' reads keep the
       return crossbar busy, so R1's forward waits. Then full write W2 to X,
       and read R2 of X after both WRs have issued.
     - R1 returns W1, and R2 returns W2.
   * - ``order_write_read_write``
     - Write W1 to X (full, then partial in a second run), read R1 of X, and
       write W2 to X, during a write drain.
     - R1 returns W1 (merged with the old line for the partial run), and a
       later read returns W2.
   * - ``order_partial_behind_matched_write``
     - Full write W1 to X, read R1 of X, partial write P of 8 bytes of X,
       then read R2 of X.
     - R1 returns W1. R2 and a later read from DRAM return W1 with P's
       bytes.
   * - ``order_retry_sees_old_data``
     - Read R1 of X whose first read is uncorrectable (two devices corrupted
       for that read only), and full write W1 to X admitted behind R1.
     - R1's retry returns the line from before W1, and a later read returns
       W1.
   * - ``scrub_write_during_scrub_read``
     - One device of X corrupted, the scrubber reads X, and the host writes X
       while the scrub read is in flight.
     - The host write waits for the scrub decode, and the write-back is
       dropped and counted. Later reads return the host data.
   * - ``scrub_write_after_scrub_decode``
     - As above, but the host write arrives in the cycles just after the
       scrub decode.
     - A host write inserted while the write-back waits drops it, and one
       inserted after it coalesces into it or lands behind it. Later reads
       return the host data.
   * - ``poison_forward_slverr``
     - X uncorrectable in DRAM, partial write P to X, then read of X. After
       P's WR, another read of X.
     - Both reads return SLVERR.
   * - ``poison_cleared_by_coalesced_halves``
     - X uncorrectable in DRAM, partial write of bytes 0 to 31 of X, then
       partial write of bytes 32 to 63 before the first one's WR, then read
       of X.
     - The read returns OKAY with both writes' bytes. DRAM holds the line
       without poison.
   * - ``poison_merge_overtaken``
     - X uncorrectable in DRAM, partial write to X, then a full write to X
       coalesced while the RMW RD is in flight, then read of X.
     - OKAY with the full write's data and no poison.
   * - ``pick_ref_after_command``
     - Forced refresh due while the banks of the rank are being precharged
       or one was just activated.
     - Exactly one REF. No command in the cycle after it, and no REF in the
       cycle after any command to its rank.
   * - ``pick_refresh_pre_beside_hit``
     - A read hit on open bank A, and a forced refresh due in the same
       cycle.
     - RD A and PRE A never leave in one cycle.
   * - ``pick_act_after_act``
     - Two writes, one partial, to closed banks of one rank while a drain
       starts.
     - No two ACTs to one rank in consecutive cycles.
   * - ``pick_retry_after_rd``
     - Reads of banks 0 and 1, with the first read of bank 0 uncorrectable.
     - No two column commands in consecutive cycles.
   * - ``pick_drain_held_writes``
     - Reads of L0 to L15 queued, then writes to L0 to L15 behind them, under
       the cycle watchdog.
     - Every read and write completes. The reads issue although the writes
       reach the high watermark.
   * - ``pick_drain_partial_writes``
     - Two aged partial writes to different rows of one bank, with no reads.
     - The RMW RDs issue during the drain, and both WRs follow.
   * - ``pick_drain_low_watermark_start``
     - One aged write and a read to another row of the same bank, with a
       low watermark of one or more.
     - Both complete. The test reports the cycles from the age cap to the
       WR.
   * - ``pick_refresh_holds_hits``
     - Reads to the open row of bank A keep arriving, and a forced refresh
       becomes due.
     - No RD and no ACT to the rank issues after the cycle in which the
       refresh is forced until its REF, and the REF issues once the banks
       are closed.
   * - ``pick_drain_aged_read_first``
     - An aged read to row y of bank A, then writes to row x of bank A that
       reach ``WR_HIGH`` issuable writes, with no write past ``WR_CAP``.
     - No WR issues before the read's RD. A drain starts only after it, or
       once a write passes ``WR_CAP``.
   * - ``pick_partial_write_under_reads``
     - A partial write to row y of bank A that passes ``WR_CAP`` with no
       other write queued, under continuous reads to row x of bank A.
     - The partial write's WR issues within the cycle watchdog.
   * - ``repair_lock_write_during_copy``
     - Bank sparing of the bank of X. Full write W1 to X queued just before
       X's copy read, and full write W2 to X presented while the copy read
       is in flight. Then a read of X.
     - W2 is granted only after X's copy write is inserted and lands on the
       spare. The read returns W2.
   * - ``repair_read_at_copy_decode``
     - Reads of X presented in every cycle from X's copy read grant until
       after its decode, with the reserve rows filled with other data by the
       device model.
     - Every read returns X's data, never the reserve's old contents.
   * - ``repair_copy_forward_full_write``, ``repair_copy_forward_partial_write``
     - A full (second test, partial) write to X queued just before its copy
       read, then host reads of X, under the cycle watchdog.
     - The copy completes, the reads return the write's data (merged with
       the old line for the partial write), and the copy goes on to the next
       lines.
   * - ``repair_write_after_copy_insert``
     - Writes of X presented in every cycle around the insertion of X's copy
       write, then a read of X.
     - The read returns the last write. No write lands on the source line
       after the copy write's insertion.
   * - ``repair_copy_full_write_queue``
     - A bank copy while other ports keep the write queue of the subchannel
       full with writes to other banks, then reads of every line of the
       spared bank.
     - No copy write is lost, and every read returns the last write.
   * - ``repair_scrub_writeback_during_copy``
     - A correctable fault on X, the scrubber's read of X granted just
       before X's copy read in a PPR, a host write to X after the redirect,
       then the PPR sequence, the copy back and a read of X.
     - The write-back is dropped and counted, and the read returns the host
       write.
   * - ``repair_copy_uncorrectable_poison``
     - Two devices of X corrupted for both the copy read and its retry
       (second run, for the first read only).
     - The copy write is poisoned. A read of X returns SLVERR, is logged as
       poisoned and makes no new candidate. In the second run the retry's
       data is copied and the read returns OKAY.
   * - ``repair_ppr_queued_read_of_row``
     - Reads of lines of the target row queued behind other traffic when the
       row's copy ends, one of them with an uncorrectable first decode.
     - The PPR sequence starts only after these reads have completed, and
       each returns the line from before the repair.
