Design review
=============

Before design work the plan was checked by working concrete cases through it:
requests that meet on the same state, full queues, errors and mode changes in
mid-operation, and the latency and row-hammer budgets. Each row below is a
fault that a case showed, with its severity, the fix now in the design, and
the test or run that covers it. Rows 11 to 14 came from a second pass over the
revised plan, and rows 16 to 22 from the timing closure, the layout and the
saturating and soak tests of the release. Rows 23 to 30 came from a trace of
the worst streaming requests of ``top_stream_latency`` seeds 2 and 3, with the
host and write-back ports saturating, and from recomputing the worst case for
that load. Rows 31 to 39 came from a review of the revised rules and table by a
reviewer who had no part in them, row 40 from a soak seed, row 41 from a
trace of the urgent-read bound that fired in ``top_stream_latency`` seed 4, and
row 42 from synthesis. Rows 43 to 48 came from tracing the counterexample of
the age-cap bounded check and from working the open cases of the latency
table through the rules again. Rows 49 to 52 came from a review of those
fixes and of the revised table by a reviewer who had no part in them, and
rows 53 to 55 from synthesis of that design. Rows 81 to 87 came from faults
found at the ports and in the layout files of release 1.2, and from bound
checkers that stopped a simulation on input that the specification allows.
The specification gives the resulting rules in full.

The status of a row is closed when the fix is in the design and the covering
test or run shows it, open when the fault remains, and listed when the case
stays outside a bound of the specification, which lists it. A test marked as
a known issue fails on the design as it stands and is listed in the README
(Known issues).

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 8 32 12

   * - #
     - Failing case
     - Severity
     - Status
     - Fix
     - Covering test
   * - 1
     - Write W1 to line X is queued and read R1 to X is matched to it for
       forwarding. Write W2 to X then coalesces into W1, and R1, still waiting
       for the buffer or for W1's merge, returns W2's data although it was
       admitted before W2.
     - high
     - closed
     - A write never coalesces into an entry that a queued read is matched to.
       It takes a new entry, WRs to one line issue in admission order, and a
       read forwards from the youngest older write.
     - ``sched_wrw_full``, ``sched_wrw_partial``, ``top_wrw_full``,
       ``top_wrw_partial``
   * - 2
     - Reads of lines L0 to L15 are queued, then writes to the same lines,
       held behind the reads. A drain starts, issues the free writes and stays
       above the low watermark. No read issues during a drain, so the held
       writes and the reads never issue.
     - high
     - closed
     - Only issuable writes count toward the watermarks, a drain ends when no
       queued write can issue, and the reads that hold writes and the merge
       reads of partial writes may issue during a drain.
     - ``sched_deadlock``, ``top_deadlock``
   * - 3
     - Bank A has row r1 open with a queued hit on r1 and a request for r2.
       Stage 1 offers RD to A as the column pick and PRE to A as the row pick,
       both legal on registered state, and stage 2 issues both in one cycle.
     - high
     - closed
     - Stage 2 drops a row command to the bank (or rank, for REF, RFM and SRE)
       of the column command of the same cycle. A PRE is not offered to a
       bank with a queued hit unless the conflicting request is past its age
       cap.
     - Scheduler checker (same-bank and same-rank assertions) in every
       scheduler test, and the device model's timing checks in every
       top-level test
   * - 4
     - A tracker entry of bank X reaches its threshold, ACTs to X are held, and
       the victim requests wait for mitigation slots of the frame. With no
       mitigation slot, or no other requester to advance the frame, bank X
       hangs. With slots present, the wait breaks the streaming budget.
     - high
     - closed
     - Victim refreshes go straight to the scheduler at mitigation priority,
       need no queue entry and wait for no slot. A mitigation charge is posted
       afterwards and consumes the next mitigation slot. Only ACTs to the
       aggressor row are held.
     - ``sched_maint`` for the scheduler side, and ``top_rh_no_slot``, in
       which the host port alone hammers one bank with every slot free, then
       with a one-slot frame owned by an idle port, then with the reset slot
       table.
   * - 5
     - A scrub read of X decodes correctable and its write-back waits for a
       grant. A host write to X is admitted meanwhile and is not held, because
       the scrub read has already decoded. The write-back then replaces the
       host data.
     - high
     - closed
     - The write-back no longer waits for a grant. The scheduler holds it from
       the decode and inserts it in the first cycle without a write insert. It
       is dropped when an open write to X is queued, when a host write to X is
       inserted while it waits, or when the write queue is nearly full.
     - ``sched_scrub_wb`` on the scheduler alone, and at the top level
       ``top_scrub_host_writes_s1``, ``top_scrub_host_writes_s2``,
       ``top_scrub_write_during_scrub_read`` and
       ``top_scrub_write_after_scrub_decode``, where the reference model
       checks every later read of the line
   * - 6
     - A host writes 8 bytes of line L and then reads L. The merge read of L is
       uncorrectable, so 56 bytes of the merged line are unknown, and the
       waiting read is forwarded that line with OKAY, because poison existed
       only as a check-symbol pattern at encode.
     - high
     - closed
     - Each write-data buffer entry has a poison bit, set by an uncorrectable
       merge. A forward from it answers SLVERR, the encoder writes the poison
       pattern, and it clears only when the union of the coalesced masks
       covers the line.
     - ``sched_poison_fwd``, ``top_poison``
   * - 7
     - The streaming latency sum left out the second victim ACT, write recovery
       before a PRE, the RFMsb, and an all-bank refresh pulled in at the end of
       a window that runs 118 cycles into the frame. Stacked on one hammered
       bank they give about 195 to 237 cycles against the limit of 192.
     - high
     - closed
     - All-bank refresh only inside the frame window and only if it ends
       before the window closes, maintenance on one bank serialized with the
       REFsb before the RFMsb, and maintenance that is not forced deferred while
       a streaming read to the bank is queued. The specification keeps the
       worst-case sum as a table.
     - ``top_stream_latency`` on three seeds for the load of the
       requirements, with the number of each maintenance command printed.
       ``top_rh_stream_rfm`` and
       ``top_rh_rfm_ref_stack`` check that an RFMsb that is not forced waits
       while a streaming read to its banks is queued, and that streaming
       reads on a bank with RFMsb and forced REFsb stay within 192 cycles.
       Both pass these checks. ``top_ref_cap_frame``
       and ``top_ref_window`` check that a REFab is issued only inside a
       window and only if it ends before the window closes.
   * - 8
     - A 16-entry frequent-row table undercounts by up to N/17. At about 650k
       ACTs per bank per 32 ms, 17 rows activated in turn stay at counts of 0
       or 1 and each takes about 38k ACTs. Clearing the table more often than
       once per refresh window forgives up to M - 1 ACTs per row per clear.
     - high
     - closed
     - The tables are cleared once per refresh window, and the guarantee is
       stated as 2N/17 + 2M <= T. The testbench programs values that meet it,
       and the specification lists what a 16-entry table cannot protect.
     - The device model checks 2N/17 + 2M against the neighbour activations
       of every row in every top-level test. ``top_rh_many_rows`` activates
       twenty rows of one bank in turn, then one row between seventeen
       others, and ``top_rh_table_clear`` checks the clear at the refresh
       window.
   * - 9
     - Both subchannels finish a line for the same port in the same cycle. The
       port's return buffer takes one line per cycle and decoded DRAM data
       cannot be stalled, so one line is lost.
     - medium
     - closed
     - A one-line skid per subchannel ahead of the return crossbar,
       alternating priority, forwarded lines only in free cycles, and one more
       cycle in the latency budget.
     - ``xbar_s1`` to ``xbar_s3``, scheduler checker (skid assertion),
       ``top_random_s1`` to ``top_random_s3``
   * - 10
     - Shares were kept per subchannel. A saturated port with a 128-byte
       stride puts every line on one subchannel and gets half of its
       programmed share.
     - medium
     - closed
     - One arbiter and one frame for the channel, granting one line per
       cycle, with guaranteed queue entries per port.
     - ``qos_share``, ``qos_share_onesc``, ``top_share``
   * - 11
     - A partial write P to line X issues its merge read while an older
       full-line write W1 to X (which a queued read is matched to, so P could
       not coalesce) has not yet issued its WR. P merges into stale DRAM data,
       and its WR overwrites W1's data under valid check symbols.
     - high
     - closed
     - The merge read of a partial write is not issued while any older write
       to the same line has not yet issued its WR.
     - ``sched_p_after_w1``, ``top_partial_after_full``
   * - 12
     - Writes had no progress guarantee. A port whose entry limit is below the
       high watermark never starts a drain while reads are always pending, and
       with reads always past their age cap every drain ends as soon as it
       starts.
     - high
     - closed
     - A write older than its age cap (``SCHED_CFG2.WR_CAP``) also starts a
       drain, and a drain issues at least ``WR_MIN_BURST`` WRs (or all that can
       issue) before an aged read can end it. Both terms enter the latency sum.
     - ``sched_starve``
   * - 13
     - An RFMsb followed by a forced REFsb on the same bank stacks past the
       streaming limit, to about 197 cycles.
     - high
     - closed
     - Before an RFMsb starts, if the REFsb of that bank group could become
       forced before the RFMsb ends, the REFsb is issued first in its place
       (it lowers the activation count as well). The worst-case table includes
       the QoS and queueing wait.
     - ``rh_rfm_1`` and ``rh_rfm_2`` check that no RFMsb of a group is
       presented while the refresh unit reports its REFsb as soon to be
       forced, and that it is requested again after the REFsb. The forced
       REFsb in its place is tested with the refresh unit (``ref_rfm_s1``).
       At the top level, ``top_rh_rfm_ref_stack`` checks that no RFMsb
       starts when the tick that forces the REFsb of its banks falls before
       it ends, and the streaming latency of that load, on two seeds.
   * - 14
     - A QoS setting that stops all grants (rate or limit 0 on the only active
       port) can never be replaced, because the frame advances only on grants
       and a commit lands only at a frame wrap.
     - high
     - closed
     - While a commit is pending, the slot pointer advances every cycle even
       when no requester is eligible.
     - ``qos_rate0_1``, ``qos_rate0_2``
   * - 15
     - A drain starts with writes whose banks are open on rows that queued
       streaming reads still hit. Those writes need a PRE, which is not
       offered while the hits are queued, and the hits are reads, which wait
       for the drain. With fewer than ``WR_MIN_BURST`` WRs issued, the aged
       reads cannot end the drain, and the subchannel issues nothing for about
       250 cycles (seen under the streaming load with retries).
     - high
     - closed
     - An aged read also ends a drain that has issued no command for 32
       cycles, above the longest gap of a working drain at the reset timing.
     - ``top_ras_stream_retry``, which measured 426 cycles before the fix,
       and ``top_stream_latency`` on three seeds
   * - 16
     - ``rst_n`` reached about 130,000 registers directly. Once it is timed
       like a data input from placement on, no buffer tree of that size meets
       a 2.5 ns cycle.
     - high
     - closed
     - One register per unit instance drives that unit's reset alone, and the
       same registers hold the ports closed. The logic enters and leaves reset
       one cycle later, and the first transfer is accepted at the second edge
       that samples ``rst_n`` high.
     - ``top_reset_s1``, ``top_reset_s2``, ``top_ref_reset_*``,
       ``top_rh_reset``, ``top_scrub_reset``, the reset check of the top-level
       testbench in every test, ``netlist_reset_s1``
   * - 17
     - A read retry waiting for a forced REFsb of its bank held every other
       read, so reads to idle banks waited the whole tRFCsb behind it.
     - medium
     - closed
     - The hold is lifted while every waiting retry sits in a bank blocked by
       maintenance or still in its refresh time.
     - ``sched_retry_hold``, ``top_retry_hold_refresh``
   * - 18
     - A postponable REFsb of a rank with a steady stream of best-effort RDs
       never found a cycle free of column commands to the rank, so it ran only
       when forced at the debit cap.
     - medium
     - closed
     - Every REF, RFM, SRE and SRX offer holds its rank's column pick for the
       cycles it needs, forced or not. A postponable refresh waits for queued
       streaming reads to its banks only, not for best-effort row hits.
     - ``sched_ref_beside_hits``, ``top_refresh_closes_hits``
   * - 19
     - With the host and write-back ports keeping AR and AW valid in every
       cycle, a write past its age cap started a new drain while streaming
       reads left over from the previous drain still waited (228 to 263
       cycles).
     - high
     - closed
     - A write past ``WR_CAP`` starts no drain while streaming reads left
       from the previous drain wait.
     - ``sched_drain_reads``, ``top_stream_latency`` and ``_s2`` to ``_s5``
       (two seeds were still over 192 at the time, traced in rows 23 to 30)
   * - 20
     - A read retry to an aggressor row waits for the bank's victim refresh,
       while the victim refresh, being postponable, stepped aside for the
       waiting retry with its victim row open. Nothing moved again and the
       forced refresh behind it never started (soak seeds 1, 2, 4, 13 and
       19). A retry whose ACT is held at ``RAA_MMT`` met the same loop with a
       postponable refresh.
     - high
     - closed
     - A victim refresh, and any refresh or RFM, runs as if forced while a
       waiting retry needs it to release its ACT, and an opened victim row is
       always closed.
     - ``sched_retry_agg``, ``sched_retry_raa``, the scheduler checker's
       bound on an open victim row, ``top_soak`` seeds
   * - 21
     - A scrub write-back was inserted with two write-queue entries free, but
       the arbiter counts it a cycle late, so two grants in flight could land
       after it and fill 33 entries.
     - medium
     - closed
     - The write-back needs three free entries.
     - The arbiter checker's queue total in every test (seen on soak seed 16
       before the fix, not reproduced on the later testbench), and
       ``top_scrub_wb_queue_full``, which holds both write queues full while
       corrected lines are due for write-back
   * - 22
     - With every bucket above what a port can get, the weighted round robin
       and the queue limits alone let the write-back port take 0.39 to 0.44 of
       the bytes against 0.125, because a reader at its queue limit loses its
       turn. A reader confined to one subchannel whose bursts are single lines
       got about 0.20 against 0.25, because it often had no request up when a
       round ended.
     - medium
     - closed
     - A round is held open while a port with credit waits at its own limit
       or was eligible in one of the last 8 cycles, for at most 1023 waiting
       cycles in a row, and the slots go on meanwhile. An eligible streaming
       port ends the hold, because otherwise a streaming port that needs more
       than its slots waited for the held rounds (687 cycles on
       ``top_stream_latency_s4``). A reload carries up to
       two weights of unused credit into the next round. The hold first moved
       a REFab outside its frame window, which was the fault of row 40.
     - ``top_share_mix_weights``, ``top_share_mix_weights_one_sc``,
       ``top_stream_latency``, ``qos_hold`` and the unit model of every
       ``qos_*`` test, ``qos/qos_commit`` and ``qos/qos_rr`` (grant within
       seven decisions)
   * - 23
     - The streams read row 16 of every bank in turn, so with ``MG_THRESH``
       16 all banks of rank 0 make row 16 an aggressor within about 100
       cycles. Victim refreshes run one at a time (about 40 cycles a pair),
       and ACTs to an aggressor row were held until its own pair was done.
       Seed 3: a streaming read to bank 20 of subchannel 1 (inserted in
       cycle 11536) waited 309 cycles after its bank closed, behind the pairs
       of six other banks and four REFsb, then 38 for its own pair, 6 for tRCD and 22 to its first
       beat (385 cycles for the next burst of the port, which waits in R
       order). Seed 2: the same on bank 24 behind three pairs and two REFsb
       (146 cycles), 203 cycles in all. The worst-case table had no term for
       pairs of other banks.
     - high
     - closed
     - The ACT of an urgent streaming read is not held by an aggressor row.
       The tracker guarantee gains a term for the ACTs this lets through,
       at most one per tRC of the victim refresh's wait.
     - ``sched_urgent_agg``, ``top_stream_latency`` seeds 1 to 5
   * - 24
     - A drain in front of an aged streaming read issued ``WR_MIN_BURST``
       WRs before ending, and at 50% row misses each could need its own
       ``WR + RP + RCD`` (31 cycles), about 100 cycles more than the table.
     - high
     - closed
     - A drain ends in the cycle after an urgent streaming read appears,
       whatever it has issued, and none starts while one waits.
       ``WR_MIN_BURST`` applies to best-effort reads past ``BE_CAP`` only.
     - ``sched_drain_urgent`` (drain with half its writes issued)
   * - 25
     - A drain whose writes all waited on banks blocked by a REFsb, or in
       tRFCsb, issued nothing and held every read until its 32-cycle idle
       limit.
     - medium
     - closed
     - A drain has work only while some write can go on. Writes in blocked or
       refreshing banks, in banks with an urgent read, or needing a PRE that
       queued read hits forbid do not count, so such a drain ends at once.
     - ``sched_drain_blocked``
   * - 26
     - Outside a drain, a row-missing write past ``WR_CAP`` could ACT or PRE
       the bank of an aged streaming read (a tRAS and tRP, 19 cycles, not in
       the table).
     - medium
     - closed
     - No write issues a WR, merge RD, ACT or PRE to a bank on which an
       urgent streaming read waits.
     - ``sched_urgent_bank``
   * - 27
     - An aged streaming read was in one class with best-effort reads past
       ``BE_CAP``, oldest first. The host's saturating reads at 50% row
       misses can be past ``BE_CAP`` and older, and each could take a PRE and
       ACT on the read's bank ahead of it.
     - medium
     - closed
     - Urgent streaming reads rank above best-effort reads past ``BE_CAP``.
       No RD, ACT or PRE of a request that is neither urgent nor a retry goes
       to the bank of a waiting urgent read, so row hits of other reads cannot
       keep its PRE off either.
     - ``sched_urgent_class``, ``sched_urgent_bank``
   * - 28
     - The table assumed the first beat depends only on the request's own
       first line. R beats leave in AR order, and in seed 2 the late line
       belonged to the port's previous burst.
     - low
     - closed
     - No change to the design. The specification shows that the last line
       of the previous burst enters its queue before the next burst's first
       line at the requirement's load and lists faster bursts among the cases
       outside the bound.
     - ``top_stream_latency`` seeds 1 to 5
   * - 29
     - The table had no term for the ACT window (tFAW) in front of the
       read's ACT, the registered hand-over of maintenance commands, or REF
       offers holding the rank's column pick.
     - low
     - closed
     - Terms added to the table (8 cycles together).
     - ``sched_urgent_worst`` (the table's case on one bank in the unit
       testbench)
   * - 30
     - The age-cap property of the scheduler checker ran only in the
       formal wrapper, whose proof is open, so no simulation checked the bound.
     - medium
     - closed
     - A concurrent assertion in the scheduler checker bounds the wait of an
       urgent streaming read, on in every test.
     - Every scheduler and top-level test
   * - 31
     - A streaming read to the line of an open partial write waits for the
       merge and is forwarded, so it never issues an RD. As first written it
       was urgent "until its RD", which kept writes off its bank, so the
       merge read never issued and no drain started again.
     - high
     - closed
     - Only a read that waits for its own RD can be urgent. A read matched to
       an open write is listed among the cases outside the bound.
     - ``sched_urgent_merge``
   * - 32
     - Streaming reads entering every three or four cycles and ageing during
       each drain end every drain before its first WR (RTW after the last RD
       is 8 cycles), so no WR issues while the load lasts.
     - high
     - closed
     - A write is starved once a write has been past ``WR_CAP`` with no WR
       for a further ``WR_CAP`` cycles. A starved write starts a drain
       whatever the urgent reads, and that drain issues one WR before an
       urgent read ends it. Its cost is listed outside the bound.
     - ``sched_urgent_starve``
   * - 33
     - Two urgent reads to different rows of bank X: the younger one waits
       for the older one's ACT, tRAS and PRE, about 19 cycles more than the
       table.
     - high
     - open
     - Open. Listed among the cases outside the bound. The streams of the
       requirement's load read the same rows together and meet it only at
       row boundaries.
     - ``top_stream_latency`` seeds 1 to 5 (measured, not shown)
   * - 34
     - A second aggressor of bank X triggers when the first pair is done and
       takes X again at victim priority, so two pairs stand in front.
     - high
     - closed
     - A victim refresh of X does not start while an urgent read waits on X,
       unless a retry waits.
     - ``sched_urgent_vr``, ``sched_urgent_worst``
   * - 35
     - The added term E of the tracker guarantee is not bounded: victim
       refreshes go lowest bank first and re-trigger, so a high bank can wait
       for many pairs while urgent reads activate its aggressor.
     - high
     - closed
     - One ACT passes the hold per pending victim refresh of a bank, so the
       relation becomes ``2N/17 + 2(M + 1) <= T``. A streaming read held after
       the pass is used asks for its bank's victim refresh, which row-hammer
       control then hands over before those of other banks. The row-hammer
       checker allows exactly one such ACT.
     - ``sched_urgent_agg``, the row-hammer checker in every top-level test
   * - 36
     - The specification said a forced REF or RFM blocks its banks from the
       cycle it is forced, yet counted no wait for a victim refresh of
       another bank in progress (28 cycles more).
     - high
     - closed
     - The specification now says what the design does: a forced operation
       blocks its banks once it has become the maintenance operation, so the
       read issues its own commands while it waits.
     - ``sched_urgent_worst``
   * - 37
     - A forced REFab inside a frame window stands in front of a streaming
       read queued in the window (tRFC1, 118 cycles).
     - medium
     - listed
     - Listed among the cases outside the bound.
     - None
   * - 38
     - The table missed a line of the port's previous burst still waiting
       for its grant (5), eight maintenance PREs of a forced operation ahead
       of the read's ACT (4), older urgent reads on the other rank (RTR, 2)
       and the return crossbar (1): 194 cycles.
     - medium
     - closed
     - The ACT of an urgent read goes ahead of a maintenance PRE to another
       bank, and the other three terms are in the table, which sums to 190.
     - ``top_stream_latency`` seeds 1 to 5
   * - 39
     - The cost of a retry in the list of cases outside the bound was given
       as about 15 cycles.
     - low
     - closed
     - The list gives the hold of a retry (up to ``WR + RP + RCD``) and the
       16 cycles of a streaming read's own retry.
     - ``top_ras_stream_retry``
   * - 40
     - Soak seed 14 issued a REFab whose tRFC1 ended one cycle after its frame
       window. The refresh unit asked for a REFab while it fitted if issued
       two cycles after the decision, which counts the request register and
       the scheduler's offer register but not the DFI command register, so a
       REFab issued at the last moment ended one cycle late.
     - medium
     - closed
     - The refresh unit asks for ``RFC1 + 3`` cycles left at its decision
       (``LEN >= RFC1 + 2`` in the edge cycle). The specification gives the
       rule in DFI cycles and for every latency of the issue path.
     - ``ref_fit_s1`` (a REFab held to its last fitting cycle and one cycle
       past it, windows of ``RFC1 + 2`` to ``RFC1 + 9``), the refresh
       checker's bound on every REFab, ``top_soak_s14``, ``top_ref_window``,
       ``top_ref_cap_frame_streaming``
   * - 41
     - Seed 4: an urgent read used the pass of bank 61 in subchannel 0, and
       the next urgent read to the same aggressor row was held for the victim
       pair. Its 150 counted cycles were 15 for a forced REFsb of rank 1,
       bank address 0, in progress, 17 for the first victim row, 22 for a
       forced REFsb of rank 0, bank address 1, that took maintenance between
       the two rows, 17 for the second row, 21 for the forced REFsb of bank 61
       closing the other banks of its set, 51 of tRFCsb and 7 for tRCD and
       the RD (177 cycles from AR to the first beat). The design followed the
       rules, but the specification gave the wait of this case as a victim
       row of another bank and the pair of its own bank, and the scheduler
       checker bounds it by 136 cycles although the specification places it
       outside the bound.
     - high
     - listed
     - Partly closed by row 47. The victim rows of a bank whose urgent read
       is held after its pass now go ahead of forced work on other banks, so
       the 22 cycles between the rows are gone. The case stays outside the
       bound: the operation in progress, the pair and a forced REFsb of the
       read's set with the closing of its set still add up to 204 cycles,
       and a drain WR to the bank just before the pair adds up to 25, as the
       specification lists. The checker counts these cycles
       against the table's 135.
     - ``sched_urgent_vr_forced``. ``top_stream_latency`` seed 4 reached the
       case before the arbiter and refresh unit changes of rows 22 and 40
       were merged, and with them it no longer does
   * - 42
     - Synthesis of the redesigned scheduler gives +47.7 ps before repair
       against the +150 ps margin, on the path from the row pick's registered
       group winner through the row slot into the bank timers' ACT
       legality. The urgent ACT that goes ahead of a maintenance PRE makes the
       row slot's select (maintenance or queue) wait for the queue pick's
       aggressor and bank checks.
     - medium
     - closed
     - Closed by rows 53 and 68: on the released RTL ``make syn`` gives
       +314.6 ps at the bank timers' worst endpoint (``act_bg_free_reg``
       from the row pick's winner field). Earlier, letting the PRE yield one cycle later from a register took this
       path to +337.2 ps, but whole-block synthesis then gave +112.9 ps in the
       scheduler and -145.2 ps on an unchanged path of ``sl_port``, and the
       change could not be laid out or proved in time, so it was taken out.
       Every unit meets setup and hold after layout.
     - ``make syn``, ``make pnr``
   * - 43
     - The age-cap bounded check failed at 18 cycles. Two streaming reads to
       one row of bank 1 turned urgent while partial writes waited on both
       banks. A merge read to bank 1 picked before the urgency issued in its
       second cycle, and then, each time the two-stage pick had no command of
       the urgent reads ready (the cycle after each of their own commands and
       after a dropped pick), the write queue took the slot: a PRE and an ACT
       of a write to bank 0, whose ACT kept the reads' ACT out for a cycle,
       and a merge read to bank 0 just before their RD was legal. The second
       read issued its RD after 11 counted cycles against 10. No bank rule
       was broken, because every command went to the other bank.
     - medium
     - closed
     - While an urgent read waits, the write queue takes no slot outside a
       drain. The table gains the column command of another request issued
       just before the read's RD is legal (``RTR - 1``), which reads that
       are neither urgent nor retries can still cause, and the wrapper of the
       check counts every timing term at least at the two cycles of the pick
       and the ACT window at least at one cycle, as tRP and tRCD cover them
       at the reset values.
     - ``sched_agecap_trace``, ``sched/sched_agecap`` (a bounded check to
       depth 19 without induction, listed as a known issue for its time-out)
   * - 44
     - With ``STREAM_CAP`` 0 the scheduler checker flagged the merge read of
       the age-cap trace as a command to the bank of an urgent read. The age
       counts from the cycle before the insert, so caps 0 and 1 make a read
       urgent in the same cycle, while the checker took cap 0 to mean one
       cycle earlier.
     - low
     - closed
     - The checker and the unit testbench count ``STREAM_CAP`` 0 as 1, and
       the specification says so.
     - ``sched_agecap_trace``
   * - 45
     - An urgent read took the pass of its aggressor row with its ACT, and
       the victim refresh of its bank was handed over in the next cycles.
       The pass had lifted the wait of that victim refresh, so its first row
       started before the read's RD, closed the read's row and held the read
       again behind the whole pair (RD 64 cycles after the urgency in the
       unit test instead of 9).
     - high
     - closed
     - No victim row of a bank starts while an urgent read on it finds its
       row open.
     - ``sched_urgent_vr_act``
   * - 46
     - The same as row 45 with a forced REFsb of the read's set that became
       the maintenance operation between the read's ACT and its RD. It
       blocked the RD, waited for tRAS to close the row and issued, and the
       read needed a second ACT after tRFCsb (RD 77 cycles after its ACT in
       the unit test). Behind the victim row of the worst case this comes
       to about 196 cycles.
     - high
     - open
     - Open. Letting the RD of an urgent read with an open row pass a
       block that had just started fixed the unit case, but
       ``top_pick_refresh_holds_hits`` then saw RDs to the refreshed banks
       after the refresh was forced, against the rule that a forced refresh
       stops their column commands from then on, and without a time limit
       a stream of urgent hits held the forced REFsb past the debit cap. It
       was taken out. The case is listed outside the bound.
     - ``sched_urgent_ref_act`` (known issue)
   * - 47
     - The case of row 41: a forced REFsb of other banks took maintenance
       between the two victim rows of a bank whose urgent read was held
       after its pass.
     - high
     - closed
     - A victim row of a bank whose urgent read is held after its pass goes
       ahead of a forced REF or RFM that does not cover that bank, two rows
       at most for each forced request. The specification shows that a
       forced REFsb then issues within 181 cycles and a forced round within
       724, inside tREFI, and that a forced RFMsb's counts do not rise while
       it waits.
     - ``sched_urgent_vr_forced``
   * - 48
     - The table counted a whole victim pair beside the write terms, a pair
       that the rules cannot leave in front of one read (only the row in
       progress at the urgency can stand there), and it had no term for a
       forced REFsb that follows that victim row and must first close the
       other seven banks of its set, nor for another request's column
       command just before the read's RD.
     - medium
     - closed
     - The table counts one victim row (``RC``), 16 cycles of closing the
       set and ``RTR - 1`` at the column slot, and sums to 189 cycles (135
       after the urgency, the checker's bound). It describes how to build
       the case from the ports and registers. The REFsb that starts between
       the read's ACT and its RD (row 46) stays outside it.
     - ``sched_urgent_worst``, ``top_stream_worst_bank`` (known issue, its
       check that every traced term was built fails)
   * - 49
     - An urgent read P on aggressor row A of bank X took the pass, and X's
       pair was still pending when read R to another row of X turned urgent
       behind a drain WR. The pass had lifted the wait of X's victim rows
       and R raised the preference of X's pair itself, so after the first
       victim row and a forced REFsb of X's set the second victim row also
       went ahead of R. In the unit test R issued its RD 128 cycles after the
       urgency, the table's limit at that timing, with the second victim ACT
       in front of it, and about 208 cycles in the worst arrangement.
     - high
     - closed
     - After the pass, the victim rows of X wait while any urgent read on X
       is not held by the aggressor row (the read that took the pass and
       finds its row open, or a read to another row). The preference of X's
       pair and its going ahead of forced work follow the same rule. R now
       issues its RD 109 cycles after the urgency, with the second victim
       row behind it.
     - ``sched_urgent_pass_other``, ``sched_urgent_pass_other_noref``
   * - 50
     - The ACT of an urgent read took the row slot ahead of a maintenance
       PRE to another bank even when that operation was the forced REFsb in
       front of another urgent read. Four younger urgent reads to closed
       banks, on both ranks, could each push one of the set's PREs back a
       cycle, and the REFsb issued four cycles later than the table counts
       (193 cycles).
     - medium
     - closed
     - An urgent ACT goes ahead of a maintenance PRE only while no urgent
       read waits in the banks of that operation, which keeps the case of
       row 38. The table is unchanged at 189 cycles.
     - ``sched_urgent_close_acts``, ``sched_urgent_close_other`` (known
       issue on the coverage build only)
   * - 51
     - Bank X in group {rank 0, ba 1} reached ``RAA_MMT`` with an urgent read
       held after its pass, while the forced RFMsb shown was that of the
       lower group {rank 0, ba 0}. Victim rows of X went ahead of forced work
       whenever the shown request did not cover X, and their victim ACTs pass
       the hold, so X's count could reach ``RAA_MMT + 2``.
     - low
     - closed
     - No victim refresh starts on a bank whose ACTs are held. A victim row
       that started in the cycles before the hold still issues its ACT, so a
       count passes ``RAA_MMT`` by at most one. This also covers the gap
       after an RFMsb in which no RFM request is shown.
     - ``sched_urgent_vr_raa``
   * - 52
     - Two bounds of the specification were wrong, with their conclusions
       holding. The operation in progress in front of a forced REFsb was
       given as at most 46 cycles, but a REFab pulled in by a frame window
       closes the 32 banks of its rank one at a time, in 72 cycles. The
       held-read case outside the bound counted 22 cycles for the operation
       in progress where the rules allow 46.
     - low
     - closed
     - The specification bounds a forced REFsb by 207 cycles and a forced
       round by 828, inside tREFI, and gives the held-read case as 228
       cycles, or 253 with a drain WR in front.
     - None, a correction of the text
   * - 53
     - The issued row command reached the bank timers late in the cycle,
       after the row slot's choice between maintenance and the queue pick,
       and then went through the bank decode and the whole legality AND of
       its bank, bank group, rank and refresh group before the registered
       vectors. Synthesis gave +47.7 ps before repair on this path (row 42).
     - medium
     - closed
     - The bank timers register the legality in factors, per bank, per rank
       and bank group and per refresh group, and each vector bit is the AND
       of its three factors after the registers. The refresh summaries are
       registered and the registered command picks among them a cycle later.
       The vectors are the same in every cycle as before, so the issued
       commands and the latency do not change. ``make syn`` gives +278.2 ps
       at the worst bank endpoint (the ACT count decode) and +419.7 ps from
       the factor registers into stage 1 of the pick.
     - ``make syn``, ``bank/bank_timing``, ``make test-bank``, the device
       model's timing checks in every top-level test, ``top_util_seq``,
       ``top_util_mix``, ``top_stream_latency``
   * - 54
     - The read splitter's line update waited for the line grant, which
       waits for the write side's request, and the grant also decided the
       check stage's move into the splitter, so it reached the burst stage
       and the 16 burst records as well. Whole-block synthesis placed this
       path anywhere from -145.2 ps to +246 ps as the logic around it
       changed (``sp_line_reg`` from the write splitter's beat count).
     - medium
     - closed
     - The splitter holds the next legal burst in a second slot, the check
       stage moves into the splitter or that slot on register state alone,
       and the grant only enables the splitter's load, whose source is
       chosen from registers. A burst that follows another still starts one
       cycle after its last line. With ``make syn`` the port's worst
       endpoint is +260.5 ps, on the check stage's highest-byte add.
     - ``make syn``, ``make test-port``, ``port/port_rready`` (the slot is
       front state), ``port/port_rorder``, ``port/port_rbuf``,
       ``port/port_border``, ``top_seq_rw``, ``top_random_s1``
   * - 55
     - With rows 53 and 54, ``make syn`` still gives +115.6 ps before repair,
       on an unchanged path of the row-hammer unit from its aggressor flags
       to the victim-refresh row register, where the RTL before them gave
       +352 ps. The path runs through nets of 137, 66 and 32 loads with
       slews of up to 450 ps in the report, and how synthesis drives such
       nets changes with the rest of the design, so the flat report's slack
       on this path moved by about 240 ps without a change to its logic.
     - medium
     - closed
     - The victim-refresh unit registers the one-hot pick of the aggressor
       bank and selects the row in its load cycle, where only the victim
       rows are computed from it, so the priority pick and the row select
       no longer share a cycle. The issued commands do not change in any
       cycle. ``make syn`` then gives +191.3 ps worst (the write splitter of
       a port) and +221.9 ps at the worst row-hammer endpoint.
     - ``make syn``, ``make test-rh``, the ``top_rh_*`` tests, the M31
       miter

No fault was shown in the ECC detection figures, the utilization targets, the
command-bus rate, or the 400 MHz timing of the Reed-Solomon locator, the CAM
compares and the return crossbar. The 64-entry age-matrix pick was estimated
at about 2.5 ns, too close to call. The first synthesis of the whole design
missed the 2.5 ns cycle by about 8.3 ns, on the scheduler's stage-2 field
multiplexer into the bank timers, a priority chain carried from one cycle's
pick into the next. The pick was restructured so that stage 1 registers one
winner per group of entries and stage 2 only selects among them, and the bank
timers register their command input. The whole design then meets 2.5 ns at
the slow corner in synthesis (``make syn``, whose figures the README gives
under Measured results, Synthesis).

The repair and sparing design was reviewed in the same way by a reviewer who
had no part in it, before its RTL was written. Rows 56 to 60 are the faults
that this review found. The copy-window model of the ordering models checks
the first of them as well.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 8 32 12

   * - #
     - Failing case
     - Severity
     - Status
     - Fix
     - Covering test
   * - 56
     - Bank F is being spared and a full write to its line X waits in the
       write queue. The copy read of X is forwarded from that write and never
       decoded, so the copy write, the redirect switch and the release of the
       lock, all tied to the decode, never happen. Host reads of X are never
       eligible and their port hangs behind them, and four such lines stop
       the copy.
     - high
     - closed
     - The copy write is inserted in the cycle in which the copy read's data
       is known, at its decode or at its forward from the write-data buffer,
       and the redirect and the lock change in that cycle.
     - ``top_repair_copy_forward_full_write``,
       ``top_repair_copy_forward_partial_write``, ``make model``
       (``copy_window_without_COPY_WRITE_AT_FORWARD``)
   * - 57
     - PPR is enabled without sparing, so no reserve exists, and the staging
       row of a PPR is a mapped row with host data. Both logical rows then
       share one DRAM row, and the ECC address check cannot see it. A
       redirect kept over a reset in mid-sparing would alias rows the same
       way.
     - high
     - closed
     - The reserve is a field of ``MAP_CFG``, written only while the
       controller is disabled, and every repair is refused while it is 0. A
       reset clears every redirect together with the enables. Software
       restores a spared bank by writing ``REP_SPARE`` while disabled.
     - ``top_repair_refuse_no_reserve``, ``top_repair_reset_mid_copy``,
       ``top_repair_reset_mid_sequence``, ``top_repair_spare_restore``,
       ``csr_map_s1`` to ``csr_map_s4``
   * - 58
     - A PPR table with a 2^20-cycle wait starts at debit 0, and the rank's
       debit reaches its cap inside the sequence. Either a REF lands in the
       sequence or every row of the rank, the staging row included, misses
       refresh. An automatic sequence started just before its window closes
       runs into the frame, and the reads it holds fill the read queue and
       stall every engine.
     - high
     - closed
     - ``PPR_LEN`` holds the table's length. A sequence starts only if it
       fits in ``(DEBIT_CAP - debit) x REFI``, and an automatic one only if
       it also ends before its frame window closes. Otherwise the request
       waits for the next window or is refused.
     - ``top_repair_refuse_debit_room``, ``top_repair_auto_window_wait``,
       ``top_repair_ppr_auto_frame_end``
   * - 59
     - The PPR steps went out through the init sequencer while the other rank
       kept running, and the sequencer's ACT and the scheduler's ACT met on
       row command slot 0 in one cycle, so one of them was lost.
     - high
     - closed
     - The sequence runs as a rank maintenance operation of the scheduler,
       like self-refresh entry, through the normal pick, and its commands
       load the bank timers.
     - ``top_repair_ppr_other_rank_saturated``
   * - 60
     - A line already stored as poison is read, logged as uncorrectable and
       counted again, so its repaired row becomes a candidate again with no
       PPR resource left, and its whole bank is spared for a loss that was
       already handled.
     - medium
     - closed
     - The decoder reports the fixed syndromes of the poison pattern as an
       outcome of its own, POISON, returned as SLVERR and logged as POISON,
       which the repair unit does not count.
     - ``top_repair_copy_uncorrectable_poison``, ``ecc_vectors_s1``,
       ``make test-ecc-vectors``

Whole-block synthesis of the design with the repair unit (``make syn``) gave
-102.0 ps before repair, against +191.3 ps before the merge and the +150 ps
margin. The worst endpoints were in the scheduler's write queue and in the
refresh unit, and the register file, the repair unit, the init sequencer and
the bank timers stayed between +14.2 ps and +60.4 ps. Rows 61 to 67 are the
paths that were fixed. Rows 66 and 67 came from the second run, which showed
one path that the fix of row 61 had made and one unchanged adder that the
synthesis now mapped slower.

The last run of those fixes, on the design before the rules of rows 49 to 52
were merged, gave -156.1 ps worst (total negative slack -15,097 ps), and the
merged design gives -173.7 ps (-18,695 ps), so the margin is still missed. Its worst endpoints are on paths from the registered
group winner of the write queue's row pick into the maintenance block, the
victim-refresh unit, the bank timers and the refresh unit (-156.1, -109.5,
-107.1 and -53.2 ps), whose logic none of these rows changed, and on the
arbiter insert's own free-entry search into the write queue's byte masks
(-90.8 ps from ``u_wq.valid_reg``). The register file (+383.5 ps) and the
init sequencer (+307.3 ps) meet the margin, and the repair unit's worst
endpoint is +3.8 ps, in its row tracker.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 8 32 12

   * - #
     - Failing case
     - Severity
     - Status
     - Fix
     - Covering test
   * - 61
     - The copy write took the highest free write-queue entry, found by a
       32-entry priority search from the valid bits in its own cycle. The
       search selected the fields of every entry ahead of the arbiter's
       insert, so it ran into all 64 mask bits of each entry: -102.0 ps at
       ``u_wq.mask_reg`` from ``u_wq.valid_reg``.
     - high
     - closed
     - The entry is picked a cycle ahead into a register. It is the highest
       free entry, the arbiter's insert never gets it while a copy write is
       due, and after each copy write the highest free entry beside it
       follows. The field selects then start from that register and the
       valid bit of its own entry. The same-line compare and the ordering
       of the copy write do not change. The arbiter insert's own free-entry
       search, left at -90.8 ps at ``u_wq.mask_reg``, is closed by row 69.
     - ``make syn``, ``make test-sched`` (the ``sched_copy_*`` tests, with
       the checks ``a_copy_room``, ``a_copy_apart`` and the new
       ``a_copy_entry_kept``), ``top_repair_write_after_copy_insert``,
       ``top_repair_copy_forward_full_write``,
       ``top_repair_auto_spare_random``
   * - 62
     - The refresh unit computed the room ``(DEBIT_CAP - debit) x REFI`` in
       one cycle after the cap compare: -59.6 ps at ``room_reg`` from
       ``cap_reg``.
     - medium
     - closed
     - The room takes two stages, the difference and then the multiply,
       with REFI registered. The first stage counts the tick of its own cycle
       into the debit, so the room seen by the start check in QUIESCE is
       never larger than the one-stage room of the cycle before.
     - ``make syn``, ``make test-ref`` (room against the model in every
       cycle), ``top_repair_refuse_debit_room``
   * - 63
     - The register file's read mux was a chain of about 60 assignments, each
       overriding the one before, so the words from other units passed all
       of them: +14.2 ps at ``read_data_reg`` from ``addr_reg``.
     - medium
     - closed
     - The selects are exclusive, so the mux ORs the selected words, which
       synthesis builds as a balanced tree. The read data and the wait state
       do not change.
     - ``make syn``, ``make test-csr`` (every register read against its
       table), ``top_boot``
   * - 64
     - The repair unit selected the room of the rank and the window of the
       subchannel in progress, then compared them with ``PPR_LEN`` and with
       ``PPR_LEN + PPR_SLACK``, whose adder was in the path as well, and the
       result decided the copy back in QUIESCE: +15.9 ps at
       ``u_copy.pace_reg`` from ``cur_loc_reg``.
     - medium
     - closed
     - The result of each compare (the room fit, the window fit and the
       window length against ``PPR_LEN + PPR_SLACK``) is registered once
       more, so the compares stay off the state decision. The window fit
       asks for one cycle more to make up for its age.
     - ``make syn``, ``make test-repair``, ``top_repair_refuse_debit_room``,
       ``top_repair_auto_window_wait``, ``top_repair_sw_requests``
   * - 65
     - The scheduler's step done, late after the row pick, selected the
       step's WAIT into the PPR wait counter: +60.4 ps at
       ``u_init.ppr_wait_reg`` from the row pick's group winner.
     - medium
     - closed
     - The counter loads the step's WAIT in every cycle of a command step, so
       the done only moves the state. The step timing does not change.
     - ``make syn``, ``make test-init``, ``top_repair_sw_requests``
   * - 66
     - The fix of row 61 masked the free-entry search with the copy write's
       entry while a copy write is due, and that flag was the zero test of
       the reservation count: -63.2 ps at ``u_wq.mask_reg`` from
       ``resv_reg``.
     - medium
     - closed
     - The scheduler keeps the flag in a register of its own, set from the
       count of the next cycle.
     - ``make syn``, the ``sched_copy_*`` tests,
       ``top_repair_write_after_copy_insert``
   * - 67
     - The last stage of the ``PPR_LEN`` adder tree saturated the sum into
       ``ppr_len``, and synthesis mapped the sum as a ripple adder with the
       saturation select on a net of 37 loads: -59.6 ps at ``ppr_len`` from
       ``half_reg``, on logic that had not changed.
     - medium
     - closed
     - The sum of the tree is registered, and ``PPR_LEN`` saturates it in a
       register of its own a cycle later, so a table write reaches it five
       cycles later, long before a sequence could start.
     - ``make syn``, ``make test-repair`` (``PPR_LEN`` against the sum),
       ``top_repair_refuse_debit_room``
   * - 68
     - ``make syn`` gave -173.7 ps before repair from the write queue's
       registered row group winner through the row slot into the bank
       timers' ACT registers, and the same start point left the refresh unit
       at +124.8 ps and the victim-refresh unit at +86.2 ps. The row slot
       selected the winner's bank and row first and then compared them with
       the aggressor row of that bank, and the choice between maintenance
       and the queue pick waited for that compare, for the urgent ACT's bank
       compare with the offer and for the clearing of the command's bank by
       its valid. The report then showed the winner's bank register driving
       the bank selects of every winner through nets of 20 to 40 loads,
       about 700 ps before the first check.
     - medium
     - closed
     - Closed: ``make syn`` on the released RTL (this row with rows 69 to
       75) gives +314.6 ps at the bank timers' worst endpoint, +297.8 ps at
       the refresh unit and +482.8 ps at the row-hammer unit; on the RTL of
       this row before that merge it gave +47.2 ps at the bank timers
       (``open_reg``). Stage 2 runs the aggressor compare and the check
       of an urgent ACT against a maintenance PRE per group winner, beside
       the other checks, and takes every condition as the OR over the one-hot
       winners. An
       urgent ACT is exempt from the aggressor compare, so the choice
       between maintenance and the queue never waits for it, and a queue PRE
       does not either. The row field carries its bank as two one-hot
       halves, so each winner's hold, aggressor flag and aggressor row
       selects start one AND gate after the register. The row command's
       bank and row are not cleared in a cycle without a command. The issued
       commands do not change in any cycle. With the per-winner checks
       ``make syn`` gave -24.7 ps at the bank timers (``open_reg``), and
       with the one-hot halves +47.2 ps there, +334.2 ps at the
       victim-refresh unit and +374.9 ps at the refresh unit. The bank
       timers' path now starts at the pick's registered bank of the previous
       row command, which every winner compares with its own.
     - ``make syn``, ``make test-sched`` (with the new checks
       ``a_row_win_onehot`` and ``a_col_win_onehot``), ``make test-bank``,
       ``bank/bank_timing``, ``top_util_seq``, ``top_util_mix``,
       ``top_stream_latency`` seeds 1 to 3, ``top_stream_latency_copy``,
       ``top_rh_stream_rfm``, ``top_stream_vr_act_rd``, ``top_seq_rw``,
       ``top_random_s1``, the ``top_repair_ppr_*`` tests

Runs of the flat pass of ``make syn`` on the merged design put the write
queue's byte masks at -125.4 ps and the address map at +26.1 ps, and the
same paths came out more than 200 ps apart between runs of RTL that differed
elsewhere (the repair unit's worst endpoint was +63.7 ps in one run and -186.0 ps
in another). Rows 69 to 71 and 73 are the paths of the write queue, the
address map and the repair unit that were restructured so that they keep
the margin with room to spare. Row 72 is a fault of the copy write against a
rule that the specification already gave. Rows 74 and 75 are the write
splitter and the victim-refresh release, and rows 76 and 77 are the paths that
the runs with rows 69 to 73 left as the block's worst, which stay open misses
of the +150 ps target on the released RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 8 32 12

   * - #
     - Failing case
     - Severity
     - Status
     - Fix
     - Covering test
   * - 69
     - After rows 61 and 66 the arbiter's insert still searched the valid
       bits for the lowest free entry in the cycle of its use, masked with
       the copy write's entry while the reservation flag was set, and the
       result selected the fields of every entry, all 64 mask bits of each:
       -125.4 ps at ``u_wq.mask_reg`` from ``resv_any_reg``.
     - high
     - closed
     - The write queue picks the insert's entry a cycle ahead into two
       registers, one for a cycle with a copy write due, which passes over
       the entry kept for it, and one for any other cycle. Both are worked
       out for each outcome of the current cycle's host allocation and copy
       write, so the late outcomes and the reservation flag only select. The
       pick is the same entry as before, and the checks ``a_insert_free`` and
       ``a_insert_lowest`` compare it with the lowest free entry in every
       cycle. The copy write's own pick passes over the entry that the
       insert of its cycle allocates.
     - ``make syn``, ``make test-sched`` (the ``sched_copy_*`` tests and
       ``sched_random_*``), ``top_repair_write_after_copy_insert``,
       ``top_repair_copy_full_write_queue``, ``top_random_s1``
   * - 70
     - The address map's decoded fields loaded on the grant together with the
       line, its byte mask and address, about 680 flops on one enable, so
       the late grant of the arbiter ran through a deep buffer tree: +26.1
       ps at ``u_amap3.spare_row_reg`` from ``u_amap2.sc_reg``.
     - medium
     - closed
     - The decoded fields load on the ready alone, a net of their own with
       about 70 loads. Without a line they take whatever the port drives,
       which nothing reads while the register is empty.
     - ``make syn``, ``make test-amap``, ``top_seq_rw``
   * - 71
     - The repair tracker's second stage looked up the valid bit of the
       entry found in the first, then counted, compared with the thresholds
       and decided the request, and the decision wrote the request FIFO in
       the same cycle: -186.0 ps at ``u_repair.fifo_reg`` and -150.6 ps at
       ``u_track.s2_bank_cnt_reg`` from ``u_track.s2_idx_reg``.
     - medium
     - closed
     - The first stage works out whether the entry will still be valid,
       from the clears of its own cycle, into a register. The automatic
       request enters the FIFO from a register in the next cycle, its place
       counted from the decision, so the room and the drops do not change,
       and a software request of the cycle it enters goes first.
     - ``make syn``, ``make test-repair`` (``a_track_ok``, ``a_fifo_count``,
       ``a_fifo_sw_first``), ``top_repair_fifo_full``,
       ``top_repair_sw_requests``
   * - 72
     - A partial write whose merge read is uncorrectable is poisoned, and a
       copy read forwards from it. The copy write took an empty mask, so a
       host partial write of the other bytes that coalesced into it never
       filled the mask, and the line stayed poisoned (SLVERR on good data).
     - medium
     - closed
     - Each write entry keeps a copy mask beside its byte mask, the bytes of
       its old-line data that are good: all of a clean decode, none of a lost
       one and the forwarding entry's byte mask for a forward. A coalescing
       write that fills the union of both masks clears the poison. The data
       stays where it was, so the byte mask still selects only the host's
       bytes.
     - ``sched_copy_fwd_poison`` (fails on the previous RTL),
       ``sched_copy_fwd_part``, ``sched_copy_poison``,
       ``top_repair_copy_forward_partial_write``
   * - 73
     - The copy write's search for the open write ahead of it, which sets its
       predecessor, ran after the window slot selected the destination
       compare of each entry, and that slot comes late from the forward's
       read-queue lookup: +68.0 ps at ``u_wq.pred_valid_reg`` from
       ``fwd_go_idx_reg`` in one run, +127.4 ps in another.
     - low
     - closed
     - The open entries and the predecessor's index are found for every
       window entry's destination, and the slot only selects among the four
       results.
     - ``make syn``, the ``sched_copy_*`` tests,
       ``top_repair_write_after_copy_insert``
   * - 74
     - The write splitter's line update waited for the line grant, as the
       read side's did before row 54. The last-beat test of the beat count,
       the write request, the grant and the check stage's move all came
       before the select of the next line and the clear of the accumulator.
       Whole-block synthesis gave -195.4 ps at ``ws_line_reg`` from
       ``ws_left_reg`` on this unchanged logic, where earlier runs gave
       +191 to +260 ps.
     - medium
     - closed
     - The splitter keeps the next line and a last-beat flag in registers, a
       step ahead of the current beat. The source of every field is chosen
       from register state (the check stage when idle or on the last beat),
       the grant only enables the load, and the accumulator is cleared while
       idle and at the last beat. Beats and bursts move in the same cycles as
       before. ``make syn`` gives +275.6 ps at the port's worst endpoint
       (``ws_line_next_reg`` from the read side's free pointer).
     - ``make syn``, ``make test-port`` (the next line and the last flag
       against the line and the count), ``port/port_rready`` (both are front
       state), ``port/port_border``, ``port/port_rorder``, ``port/port_rbuf``,
       ``top_seq_rw``, ``top_random_s1``
   * - 75
     - The done of the last victim comes from the scheduler's row pick late
       in the cycle, and it cleared the aggressor flag through the bank
       decode of the finish: +89.2 ps at ``u_vr.agg_valid_reg`` from the row
       pick's winner field.
     - medium
     - closed
     - Only the one-hot bank of the finish is registered in the done cycle,
       and the flag is cleared from it a cycle later. The flags leave the
       unit masked by that register, so the scheduler and the next victim
       pick see the release in the same cycle as before. The set by the
       tracker is not delayed, so no ACT to a held row can pass. ``make syn``
       gives +301.1 ps at the worst row-hammer endpoint (the entry register
       of the row command).
     - ``make syn``, ``make test-rh`` (the flag is low in the cycle after a
       finish), the ``top_rh_*`` tests, the M31 miter
   * - 76
     - The read queue's age matrix at insert (the lowest-free-entry search
       over the 64 valid bits into the 2,016 pair registers of
       ``u_rq.pair_older_reg``) stays short of the +150 ps target on logic
       that rows 69 to 75 do not change. The flat pass of ``make syn`` gave
       -75.6 ps there on the RTL with rows 69 to 72 and -44.9 ps with row 73.
       On the released RTL ``make syn`` gives +64.5 ps as the block's worst
       setup slack, total negative slack 0, and 187 endpoints below +150 ps,
       all in ``sl_sched``.
     - medium
     - open
     - No fix is in the design.
     - ``make syn``
   * - 77
     - Stage 1 of the read row pick (``u_pick.u_rq_row.win_group_reg`` from
       ``u_rq.aged_reg`` and ``u_rq.bank_reg``) stays short of the +150 ps
       target. An entry's aged flag sets its pick class and fans out through
       the 64 x 64 order matrix, and its bank selects one of 64 legality bits
       and is compared for the taken row, before the group age pick and the
       one-hot select of the winner's field, mostly the one-hot bank halves
       that row 68 added to the row field. On the released RTL the flat pass
       of ``make syn`` gives +140.2 ps on this path. The block's worst
       setup slack is +64.5 ps, total negative slack 0, with 187 endpoints
       below +150 ps, all in ``sl_sched``.
     - medium
     - open
     - No fix is in the design. The scheduler's own layout is the timing
       figure of this path (see the README, Layout).
     - ``make syn``, ``make pnr``

``make syn`` on the RTL with rows 69 to 72 gave +352.1 ps as the address
map's worst endpoint and +311.2 ps as the repair unit's. A flat pass with
path reports by unit (the first pass of ``make syn`` run alone) gave +127.4 ps as the write queue's worst endpoint, on the path of row
73. The block's worst endpoints stayed on the read queue's row pick into the
bank timers (-89.5 ps, total negative slack -7,335 ps), and the scheduler's
own worst was the read queue's age matrix at insert (-75.6 ps at
``u_rq.pair_older_reg`` from ``u_rq.valid_reg``), logic that these rows do
not change. The same flat pass on the RTL with row 73 gave +248.5 ps as the
write queue's worst endpoint (``u_wq.mask_reg`` from ``resv_any_reg``),
+375.1 ps for the address map and +266.8 ps for the repair unit, with -44.9
ps worst in the block, again at ``u_rq.pair_older_reg`` (total negative
slack -616 ps). The copy masks add 4,096 flops in the two write queues.

``make syn`` on the released RTL gives +64.5 ps worst setup slack (total
negative slack 0), 1,194,263 cells and 179,939 registers. All 187 endpoints
below +150 ps are in the scheduler and none is negative, which rows 76 and
77 keep open. Every other unit keeps the margin, and the bank timers are the
closest at +199.8 ps.

A directed test of the repair corners showed one more fault.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 8 32 12

   * - #
     - Failing case
     - Severity
     - Status
     - Fix
     - Covering test
   * - 78
     - Refresh of a rank is withheld from the start of a PPR's quiesce,
       forced requests included, but the room check against the debit runs
       only once the rank is quiet. With ``DEBIT_CAP`` 1, ``REFI`` 300 and
       about 40 best-effort row-miss reads to one bank queued at the end of
       the copy-in, the drain took 796 cycles with no REF to the rank, the
       debit passed ``DEBIT_CAP``, and the refresh checkers
       (``a_debit0_cap``, ``a_forced_at_cap``) fired before the room check
       refused the sequence with ``DEBIT``. At the reset values a long
       drain can do the same, which postpones refresh past the cap.
     - high
     - closed
     - Through the drain the rank now gets its forced refresh (at the
       cap, and a REFsb forced by a waiting RFMsb), and the drain also waits
       for a forced REF of the rank. Postponable refresh of the rank waits
       with its SRE to the end of the sequence, so it does not lengthen the
       drain, for example a REFab pulled into the frame window in which an
       automatic PPR starts. All refresh is withheld from the closing of its
       banks, which takes at most 190 cycles at reset values. The debit room
       now subtracts the cycles since the last timer step and a 32-cycle
       margin, so a sequence that fits is released before the debit reaches
       the cap.
     - ``top_repair_quiesce_forced_refresh``,
       ``top_repair_auto_window_wait``, the refresh checker's debit cap
       assertions and ``a_quiesced_forced_only``

A directed test of a full read queue showed one more fault.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 8 32 12

   * - #
     - Failing case
     - Severity
     - Status
     - Fix
     - Covering test
   * - 79
     - A port kept a record of each read burst until its R beats began and had
       16 records. A port alone with ``RQ_LIMIT`` 64, no read guarantees and
       ``BE_RD_CAP`` 64, reading 48 single-line rows of one bank, had at most
       18 lines accepted ahead of their RD, so it held about 16 read queue
       entries and took one more AR per RD. A limit above 16 could not be
       reached with single-line bursts, although the interface specification
       (Bandwidth shares) lets every saturated port hold its limit.
     - medium
     - closed
     - The port has a record for each of the 64 return-buffer slots. The
       records stay in flops and are loaded by the same select as before,
       so no stage is added. The port checker's ``a_rec_room`` fires when
       the records stop AR while the buffer has room, and its model of the
       AR order holds 128 bursts. Under the load of ``top_stream_latency``
       in ``make test-top`` ports 4 and 5 get about a fifth more reads and a
       tenth fewer writes accepted. The README (Measured results) gives the
       streaming latency of the released RTL.
     - ``top_bins_rq_one_port`` (45 lines ahead), ``top_bins_rq_full``,
       the single-line phase of every ``port_*`` test
   * - 80
     - Once the requests queued at a PPR's quiesce had left, the scheduler's
       drain could still wait for a forced REF of the rank, and in that time
       a request to the held rank that was not among the drained ones got an
       ACT. The closing then shut its row without a column command, and the
       read was served after the release (``top_repair_drain_refresh_forced``,
       seed 1: ACT at cycle 4226, closing PRE at 4239, ACT and RD again at
       4250 and 4256). The interface specification issues no new ACT or
       column command to the rank once the queued requests have left.
     - low
     - closed
     - The rank's banks take no ACT or column command from the queues from
       the cycle the drained requests have left, also while the drain waits
       for the forced REF. The refresh hold still starts only with the
       closing. The scheduler checker's ``a_ppr_drained_no_act`` and
       ``a_ppr_drained_no_col`` check it. How that request reached the queue
       (in the cycle of the quiesce or after it) was not traced.
     - ``sched_ppr_late_s1`` and ``_s2`` (new requests of the held rank
       inserted once the drained ones have left, while a forced REF keeps
       the drain waiting; on a copy without the block both fail and
       ``a_ppr_drained_no_act`` fires)
   * - 81
     - With ``TIM0.RAS`` below ``TIM0.RCD``, two urgent streaming reads to two
       rows of one bank closed each other's row before its RD, for good
       (``TIM0`` = ``0x1303_0606``, reads at ``0x100`` and ``0x10_0100``: ACT
       and PRE every tRC, no RD, the scheduler checker stopped the run at 136
       counted cycles). The PRE of an aged read or retry ignored every queued
       row hit. The same cause held for two best-effort reads past
       ``BE_CAP``, two aged writes of a drain, and a drain write against an
       aged read. With data-sheet values it closed the older read's row
       whenever its RD waited more than RAS - RCD, at the cost of another
       tRC.
     - high
     - closed
     - The read queue registers by bank the row hits of retries and aged
       reads whose RD can go on, and the write queue those of a drain's
       writes that can go on. These mask the PRE candidates of aged
       requests. No PRE candidate is made for the bank of the previous
       cycle's ACT, whose new hits the registered summaries do not show yet.
     - ``top_stream_ras_livelock`` (RDs 34 and 53 cycles after AR),
       ``sched_two_rows_urgent``, ``_urgent_ras2``, ``_aged``, ``_writes``,
       ``_drain_read``
   * - 82
     - An urgent streaming read that hit its open row waited for a tRTR gap
       that a stream of best-effort or scrub RDs to the other rank, one every
       tCCD_S, never left: 437 cycles from AR to R with two best-effort ports
       streaming over rank 0, and 3,099 with the scrubber walking rank 0.
       Nothing held low-priority RDs off the other rank.
     - high
     - closed
     - The read queue registers per rank whether an urgent read or a retry
       hits its open row in a bank that maintenance does not block, and
       meanwhile issues no RD to another rank for a read that is neither
       urgent nor a retry, scrub reads included. Writes need no such hold,
       because a drain ends at the third cycle of urgency.
     - ``top_stream_rank_starve_a`` (worst 83 and 47 cycles),
       ``top_stream_rank_starve_b`` (46), ``sched_urgent_rank``,
       ``_rank_scrub``, ``_rank_both``
   * - 83
     - A streaming read held by its aggressor row after its bank's pass
       waited as long as other streams kept urgent reads to their own rows of
       the bank, because the victim refresh waited for every urgent read on
       the bank that was not held (3,100 cycles with the tracker alone at
       ``MG_THRESH`` 16). With that wait bounded, the pairs of up to 39 banks
       that reached the threshold together ran one at a time, about 38
       cycles each, and the last held read waited for all of them (2,146
       cycles).
     - high
     - closed
     - The victim refresh of a bank waits only for the urgent reads marked
       when a read of the bank is first held after its pass. After the pass,
       an urgent read's ACT to the aggressor row also passes while another
       bank's victim refresh is handed over, up to E = 127 ACTs per pending
       victim refresh, counted per bank. The tracker guarantee becomes
       2N/17 + 2(M + E) <= T, and the device model and the row-hammer
       checker hold the new bound.
     - ``top_stream_rh_held`` and ``_s2`` (worst 95 and 99 cycles),
       ``sched_urgent_held_stream``
   * - 84
     - With ``SB_MODE`` 1 a pending RFMsb asked for a forced REFsb of a group
       whose round had just been paid, because the request took the soon bit
       of the previous cycle, and a forced request stays until done (a fifth
       REFsb about 50 cycles after a round with the debit at 0). A second
       form: the scheduler took an RFMsb before its group was due soon, the
       group became due soon while the RFMsb's banks closed, and the REFsb
       forced in its place followed the RFMsb tRFMsb later with the debit
       at 0.
     - medium
     - closed
     - An RFMsb asks for a REFsb in its place only while its group is due
       soon in the current cycle. A REFsb forced in place of an RFMsb is
       withdrawn when that RFMsb stops waiting while the rank is below its
       cap. The refresh checker's ``a_refsb_for_rfm`` and
       ``a_refsb_rfm_over`` hold both rules.
     - ``ref_rfm_round_s1``, ``_s2``, ``ref_rfm_taken_s1``, ``_s2``,
       ``top_ref_rfm_round``, ``top_ref_debit_replay`` (0 REFsb at debit 0
       outside an RFMsb, 16 and 24 before)
   * - 85
     - The constraints false-pathed every port named ``frame_sync``. The
       refresh unit has one, driven by the synchronizer inside the block, so
       its layout timed none of the paths from it.
     - medium
     - closed
     - The false path applies only when the whole block is laid out, and
       ``sl_ref`` was laid out again with ``frame_sync`` timed like its other
       inputs.
     - ``make pnr UNIT=sl_ref``
   * - 86
     - Layout sign-off judged setup only at WC and hold only at BC, while
       the requirement asks for no negative slack of either at both corners.
     - medium
     - closed
     - The figures script writes setup and hold WNS and TNS at both corners,
       and both layout reports fail on any negative or missing figure. Every
       unit was laid out again and meets all eight.
     - ``make pnr``, ``make pnr-table``
   * - 87
     - Bound checkers stopped simulations on input that the specification
       allows: init steps with codes that are no scheduler command, masters
       that drop a transfer at the edge that samples reset, the urgent-read
       bound fixed at the reset timing set, a map written while disabled
       with a burst waiting, and thresholds (``RAA_IMT``, ``RAA_MMT``,
       ``STREAM_CAP``) written while the unit used the old value. The
       scheduler's repair checker was bound in its unit bench only.
     - medium
     - closed
     - Each assertion now holds what the specification states. The
       specification gives the delays with which the RFM request and the ACT
       hold follow new thresholds, and the cycle in which a lowered age cap
       takes effect. The urgent-read bound is worked out from the programmed
       timing set. The repair checker is bound in the top-level testbench.
     - ``top_legal_init_codes``, ``top_legal_reset_axi``, ``_apb``,
       ``top_legal_urgent_timing_s1``, ``_s2``, ``top_legal_map_disabled_s1``,
       ``_s2``, ``top_legal_raa_raise``, ``top_legal_stream_cap_lower``,
       ``_s2``
   * - 88
     - An urgent read to another row of a bank waited for as long as younger
       urgent reads kept hitting the open row: with two streaming ports
       keeping 16 reads each on row 5 of one bank, a read of row 9 was
       answered 3,674 cycles after its AR, after the streams stopped. Every
       urgent row hit held the PRE of the older read whatever its age, and
       every urgent read's RD could go to the bank, each restarting tRTP.
       The write queue had the same fault: during a drain a write past
       ``WR_CAP`` waited for every drain write that hit the open row, and
       younger writes kept their WRs to the bank.
     - high
     - closed
     - Both queues keep a pair matrix of bank equality, and each entry
       registers a PRE hold from older hits only and a column hold that
       keeps younger reads (or writes) off a bank on which an older urgent
       read or retry (or an aged write) needs its PRE. The victim refresh
       of a bank with a held read waits only for the urgent reads older
       than the held read.
     - ``top_stream_urgent_row_order`` (``_s2``, ``_early``, ``_late``),
       ``top_starve_vr_other_row``, ``top_wr_aged_row_order``,
       ``_two_ports``, ``sched_urgent_stream_row``, ``_row_slow``,
       ``sched_wq_aged_row``, ``_merge``, ``_behind``
   * - 89
     - The other-rank hold of row 82 kept only reads that are neither urgent
       nor retries off the other rank. Younger urgent reads there took an RD
       every tCCD_L and never left an older urgent read its tRTR: 3,662
       cycles from AR to R, and with urgent streams on both ranks one rank
       got no RD at all.
     - high
     - closed
     - The rank hold is per entry and comes from the older urgent reads and
       retries of the other rank, so younger urgent reads are held as well.
     - ``top_stream_urgent_rank_order``, ``_rank_two_banks``,
       ``top_starve_two_ranks``, ``sched_urgent_stream_rank``
   * - 90
     - The same hold applied while the urgent read's own RD still waited for
       tCCD_L of its bank group, when an RD to the other rank could not delay
       it. A best-effort read on the other rank got its ACT and no RD while
       an urgent stream lasted (3,788 cycles), with the data bus idle four
       cycles in six.
     - high
     - closed
     - The bank timers give per bank whether an RD to another rank would push
       back the bank's earliest RD by its own rank's timing
       (``bank_rd_near``), and the hold applies only then. The specification
       states what bounds a best-effort read against urgent reads.
     - ``top_stream_be_other_rank`` (``_host``, ``_offsets``,
       ``_two_banks``), ``sched_best_effort_rank``, bank unit test
       ``bank_s1``
   * - 91
     - With the holds of rows 88 and 89 on the RTL before the pick of row 93,
       a forced REFsb that became the maintenance operation between an urgent
       read's pass ACT and its RD closed the row, and the read, its pass
       used, then waited for the whole victim pair of its bank: 201 cycles in
       the requirement's load with a bank copy in progress. Giving the pass
       back at the maintenance PRE would let an urgent read ACT its aggressor
       row while its own pair is handed over, against the rule of row-hammer
       control, so the design does not give it back.
     - medium
     - open
     - With the final pick the copy load meets 192 cycles again. The case
       stays outside the worst-case table, with its unit test listed.
     - ``top_stream_latency_copy``, ``sched_urgent_pass_return`` (listed,
       RD 96 cycles after the REFsb, behind both victim rows)
   * - 92
     - Requests that are neither urgent reads nor retries have no bound on a
       bank where urgent reads wait without a break, or on the other rank
       while urgent RDs leave no gap of ``RTR``. Probes at the requirement's
       rates with the traffic of all ports concentrated on one bank build the
       first case.
     - medium
     - open
     - Listed among the known issues. Giving such requests a turn changes the
       class order that the streaming latency bound rests on.
     - ``top_starve_mix`` (four seeds), ``top_starve_paced`` (``_s2``),
       ``top_starve_be_bank``, ``top_starve_write_bank``,
       ``top_starve_vr_chain``, ``top_stream_urgent_rank_best_effort``
   * - 93
     - The repairs of release 1.3 put their terms into stage 1 of the read
       row pick, and ``make syn`` gave -127.4 ps worst (total -314.5 ps, 14
       negative endpoints, all in that stage), against -21.5 ps for release
       1.2. After the row pick was shortened, the worst was -32.4 ps, on a
       path from row-hammer control's victim-refresh bank into the
       maintenance unit's block-rise flag, whose net also fed a bank compare
       in every read-queue entry and the scheduler's selects by bank.
     - medium
     - closed
     - The winning group is the OR of the candidates that no other candidate
       beats, beside the local compare, the bank's one-hot is decoded in
       stage 2, and stage 2 selects the winner's row. Row-hammer control
       sends its registered one-hot of the victim-refresh bank beside the
       index, and the scheduler's selects and per-entry compares use it. The
       block's worst setup slack in ``make syn`` is +64.5 ps, total negative
       slack 0, at the cross-queue order's hold flops of row 94. The +150 ps
       target stays a listed miss, with rows 76 and 77.
     - ``make syn``, row-hammer checker ``a_vr_hot``
   * - 94
     - A best-effort read past ``BE_CAP`` to another row of a bank that a
       steady stream of writes hit waited as long as the stream lasted
       (3,863 cycles from AR to R, with 427 writes accepted after it written
       first). During a drain every write hit held its PRE whatever its age,
       and the drain that the read ended started again in the next cycle on
       a write past ``WR_CAP``, while the last WR's write recovery still kept
       the PRE illegal.
     - high
     - closed
     - A cross-queue order keeps, for every pair of a read and a write entry,
       which is older and whether they share a bank. An aged read's PRE
       waits only for older write hits, an aged write's PRE also for older
       aged reads' hits, and younger writes get no WR, merge read or ACT on
       a bank whose older aged read needs its PRE or ACT. A best-effort read
       past ``BE_CAP`` left waiting by a drain keeps the next one from
       starting unless a write is starved or an older write past ``WR_CAP``
       waits on its bank.
     - ``top_wr_stream_be_read`` (``_be400``, ``_be200``, ``_cap200``,
       ``_two``), ``top_wr_shapes_*``, ``top_pair_order_*``,
       ``sched_wq_be_read``, ``sched_xq_*``, ``sched_two_rows_read_drain``
