Test plan
=========

Every unit with its own testbench is checked against a model written from the
interface specification, and the whole block is checked by the top-level
testbench in ``dv/tb``, whose reference model predicts every AXI response and
read value and whose DDR5 device model checks every DRAM timing rule. The lists
``dv/unit/*/tests.list`` and ``dv/tests/top.list`` name every test with its
seed. Tests that fail for a known reason are listed in ``dv/known_issues.list``
and still run. ``dv/tests/figures.list`` repeats the lines of the tests whose
streaming latency, utilization and share figures are quoted under Measured
results in the Slamet-DDRC overview, so that they can be run alone with
``make test-top TOP_LIST=dv/tests/figures.list``.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``top_boot``
     - init sequence on both DFI ports, ID register, PSLVERR cases, INIT_DONE
       interrupt, first access through the enabled controller
   * - ``top_seq_rw``
     - sequential full lines and long bursts, read-back and port counters
   * - ``top_random_*``
     - six ports of mixed random traffic with back-pressure, full read-back;
       ``top_random_map`` with a hashed map; ``top_random_s13`` keeps a
       testbench hang found at that seed from returning
   * - ``top_firewall_*``
     - window directions, a burst ending exactly at a limit and one byte past,
       the range limit, a commit under traffic, DECERR counters and interrupt
   * - ``top_partial_*``, ``top_fixed``
     - narrow, unaligned and FIXED writes through read-modify-write
   * - ``top_ecc_kill_*``, ``top_ecc_misroute``, ``top_ecc_double``
     - a killed device corrected end to end, a misroute answered SLVERR after
       the retry, double-device faults answered SLVERR or correct data, and the
       error counters, interrupt and log
   * - ``top_wrw_full``, ``top_wrw_partial``, ``top_deadlock``,
       ``top_partial_after_full``, ``top_drain_read``, ``top_poison``
     - the same-line cases of the design review and of the ordering models
   * - ``top_order_stale_forward_retired_entry``,
       ``top_order_retry_sees_old_data``
     - a read admitted after two WRs to its line is never matched to the
       retired older entry, and a write behind a read whose first decode is
       uncorrectable lands only after the retry, which returns the old line
   * - ``top_poison_cleared_by_coalesced_halves``,
       ``top_poison_merge_overtaken``
     - a merge read that decodes uncorrectable poisons nothing when coalesced
       writes cover the whole line by the time it decodes
   * - ``top_pick_act_after_act``, ``top_pick_retry_after_rd``
     - no two ACTs to one rank and no two column commands in consecutive
       cycles, with partial writes opening banks as a drain starts and with a
       retry next to an RD of another bank group
   * - ``top_pick_drain_partial_writes``,
       ``top_pick_drain_low_watermark_start``
     - aged partial writes with no reads complete through their merge reads,
       and an aged write among reads to another row of its bank completes with
       a low watermark of 1 and 8 (the cycles from the age cap to its WR are
       printed)
   * - ``top_pick_drain_aged_read_first``,
       ``top_pick_partial_write_under_reads``
     - an aged read issues its RD before writes that reach ``WR_HIGH`` start a
       drain, and an aged partial write gets its WR while reads to another row
       of its bank keep arriving
   * - ``top_r_stall``
     - a stalled R channel on one port while the others complete
   * - ``top_reset_*``
     - reset in mid-traffic, then an AXI write, an AXI read and an APB read in
       the first cycle after reset
   * - ``top_stream_latency``, ``top_stream_latency_s2`` to ``_s10``
     - AR-to-first-R latency of every streaming burst under the load of the
       requirements (four streaming ports at 60% of peak, the host and
       write-back ports saturating with 50% row misses), with refresh and
       row-hammer control active: frame windows every 20,000 cycles, during
       which the streaming ports are idle as in an inter-frame gap, REFsb
       rounds with ``DEBIT_CAP`` 2 in one frame and 1 in the next, so that
       forced refreshes happen, and ``MG_THRESH`` 16 with ``REFW_MULT`` 4 so
       that victim refreshes happen. Ports 4 and 5 each run a read and a write
       source that keep two bursts waiting on their address channel whatever
       is outstanding, so only the block holds them back. The test prints the
       fraction of cycles with AR or AW valid on each of them and fails below
       90%. The REFab, REFsb, RFMsb and victim refreshes seen on the DFI and
       the forced refreshes served (counted by the refresh units' bound
       checkers) are printed, and the test fails if any of them is missing.
       The slowest bursts are printed with their AR cycle, and so is the
       number of ACTs of urgent streaming reads that passed an aggressor hold
   * - ``top_stream_worst_bank``
     - the worst case of the streaming latency table built on one bank X
       (rank 0, bank group 3, bank address 3, whose REFsb ends the round),
       with the table's terms computed from the programmed timing values.
       ``DEBIT_CAP`` 2 and ``PULLIN`` 0 make every tick start a postponable
       REFsb round and ``MG_THRESH`` is 16. In each of 24 trials the other
       seven banks of X's set get a row opened, a drain of writes to new rows
       of X is at work when a streaming read R to another new row arrives,
       and the third write opens an aggressor row that reads have brought to
       one ACT short of ``MG_THRESH``, so that its WR comes at R's urgency and
       the first victim row starts with it. R arrives just after the tick, so
       the round refreshes bank addresses 0 to 2 of both ranks before the
       victim row, and X's REFsb waits for R. Writing ``DEBIT_CAP`` 1 40 to 52
       cycles after R's AR forces it alone behind the victim row, and the cap
       goes back to 2 once it has issued. Two streaming reads to R's row
       arrive one to three cycles before R, so they are urgent and older. Once
       X's REFsb is seen, four reads to closed banks of bank addresses 0 to 2
       are sent to issue their ACTs just before tRFCsb ends, and a
       best-effort read on the other rank to issue its RD just before R's RD
       can be legal. Each trial prints R's latency beside the table's total
       and, from the DFI, the cycles of the last WR to X, the victim ACT and
       the next one, the REFsb with the PREs of its set before it and the
       other REFsb of the rank within its tRFCsb, R's ACT with the ACTs of its
       rank in the tFAW window before it, and R's RD with the older urgent
       reads, the column commands of the other rank and the REF commands of
       R's rank before it. Every latency must be at most 192 cycles, and at
       least one trial must show every traced term: a WR to X after the AR on
       a row opened for a write, exactly one victim row in front after that
       WR with the second after R's RD, the forced REFsb after the victim row
       and the lowered cap with seven PREs of its set between them, four ACTs
       in the window delaying R's ACT past tRFCsb with no other REFsb of the
       rank in that tRFCsb, and at the column slot two older urgent reads, a
       column command of the other rank and a REF offer of R's rank. The
       count of trials showing each term is printed beside the term
   * - ``top_stream_second_urgent``
     - the second urgent read after a pass, as traced in ``top_stream_latency``
       seed 4. Bank X (rank 1, bank group 7, bank address 3, whose REFsb ends
       the forced round) and banks Y1 and Y2 of bank groups 5 and 6 have an
       aggressor row one ACT short of ``MG_THRESH`` 16, ``DEBIT_CAP`` 1 and
       ``PULLIN`` 0 force the REFsb round at every tick, and best-effort row
       misses keep the banks of the other groups open. At the tick the three
       aggressors are made, Y1 and Y2 first so that their victim refreshes
       hold X's back. A read to another row closes X's aggressor row, a first
       streaming read R1 to it waits for its age cap and takes the pass,
       another row closes it again, and a second streaming read R2 to it
       follows 0 to 42 cycles later (eight trials). A trial has built the
       case when the DFI shows R1's ACT between the ACT that made the
       aggressor and the victim pair, with R1 urgent and matched by the
       aggressor check, R2 accepted after R1's RD with the row closed, both
       victim ACTs after R2 became urgent and R2's ACT after them, and the
       round forced before R2 was urgent, with at least two REFsb of other
       groups and then X's own issued after that. Each trial prints these
       cycles and both latencies. Every latency must be at most 192 cycles,
       and at least one trial must build the case
   * - ``top_stream_vr_act_rd``
     - no victim refresh of a bank between an urgent read's ACT and its RD.
       Bank X (rank 0, bank group 6, bank address 2) and one or two lower
       banks of its bank address have an aggressor row one ACT short of
       ``MG_THRESH`` 16. The lower aggressors are made first, X's follows 0 to
       64 cycles later (12 trials), and a read to another row closes it.
       Eight streaming reads to X's aggressor row, two per streaming port, are
       held until they are urgent and share the pass ACT of the first, so
       their RDs follow one another for about 20 cycles. Any victim-row ACT
       of X, or PRE of X followed by one, between the shared ACT and the RD
       of a read that was urgent by then fails the test. A trial has built
       the case when the ACT is the pass, a victim row of X is still to come
       after it and the lower pairs are done before the last RD, and at least
       one trial must build it. Every latency must be at most 192 cycles
   * - ``top_stream_rh_held``
     - streaming reads on banks with victim refreshes pending. ``RH_CFG0`` is
       0x1 (tracker only) and ``MG_THRESH`` is 16, the rest at reset. Ports 0
       to 3 each present an INCR read of eight 32-byte beats every 27 cycles,
       port n walking upward from n x 2^28 plus a random line offset, the
       ports 7 cycles apart, for 14,000 cycles with no other traffic. Every
       read must be answered with correct data within 192 cycles of its AR,
       with the device model's row-hammer and timing checks on, and at least
       one victim refresh must be seen. The worst latency, the count over 192
       and the victim refreshes are printed (two seeds)
   * - ``top_stream_ras_livelock``
     - two streaming reads to two rows of one bank with ``RAS`` below
       ``RCD``. ``TIM0`` is 0x1303_0606 (RCD 6, RAS 3) and ``SCHED_CFG1``
       0x0190_0000 (``STREAM_CAP`` 0). In one cycle after the enable, port 0
       reads one preloaded beat at 0x100 (subchannel 0, rank 0, bank group 2,
       bank 0, row 0) and port 1 one at 0x10_0100 (row 1 of the same bank).
       Both must be accepted in that cycle and answered with their data
       within 192 cycles, and the bank must see exactly ACT and RD of the
       read whose row opened first, then PRE, ACT and RD of the other
   * - ``top_stream_rank_starve_a``, ``top_stream_rank_starve_a_s2``
     - an urgent read on one rank against a column stream on the other.
       Ports 4 and 5 (best effort) keep 16 reads of 512 bytes each
       outstanding, in turn along one sequential stream over rank 0 (byte
       address bit 19 clear). From cycle 200 port 0 reads one preloaded beat
       of a random rank-1 line every 100 cycles, 40 reads. The stream must
       take at least 85% of the tCCD_S column slots of each subchannel, and
       every rank-1 read must be answered within 192 cycles (two seeds)
   * - ``top_stream_rank_starve_b``, ``top_stream_rank_starve_b_s2``
     - the same read on rank 1 against the patrol scrubber walking rank 0,
       with ``SCRUB_INTERVAL`` 0 and ``RAS_CFG`` 0x7 and no other traffic.
       Port 0 reads one preloaded beat of a random rank-1 line every 300
       cycles, 19 reads, and each must be answered within 192 cycles. The
       scrubber must issue RDs meanwhile (two seeds)
   * - ``top_stream_urgent_row_order``, ``_s2``, ``_early``, ``_late``
     - an urgent read to another row of a bank behind younger urgent row hits.
       Ports 0 and 2 keep 16 single-line reads each outstanding to row 5 of
       bank X (subchannel 0, rank 0, bank group 2, bank 0), port 0 over
       columns 0 to 63 and port 2 over 64 to 127, with R always ready, so the
       reads turn urgent while they hit. 400 cycles after the streams start
       (200 and 700 in the variants, start phases drawn in ``_s2``) port 1
       reads row 9 of X, column 5. It must be answered within 192 cycles
       while the streams run, and from its AR + 32 (path to the queue,
       ``STREAM_CAP``, the picks made before the rule applies) until the PRE
       of X no RD for a row-5 read accepted more than 7 cycles after it may
       issue. The streams stop at a bound, so a starved read fails the test
   * - ``top_stream_urgent_rank_order``, ``top_stream_urgent_rank_two_banks``
     - the same streams (on one bank, or on bank groups 2 and 3), the older
       read to rank 1, bank group 5, bank 0, row 9. It must be answered within
       192 cycles while the streams run, with at most one rank-0 RD of a
       younger read between max(ACT + ``RCD``, AR + 32) and its RD
   * - ``top_stream_urgent_rank_best_effort``
     - the same streams at reset timing with the data bus full, and a
       best-effort read of port 4 to rank 1: it must be answered while the
       streams run. It fails and is listed, because every RD to rank 1 would
       push back an urgent RD on rank 0
   * - ``top_stream_be_other_rank``, ``_host``, ``_offsets``, ``_two_banks``
     - ``TIM1`` 0x0602_0202 (``CCD_L`` 6), the same streams on X, and one
       best-effort read to rank 1 (port 4, port 5 in ``_host``; six reads
       101 cycles apart over every phase of X's RD pattern in ``_offsets``;
       two reads to two banks in ``_two_banks``): each answered within 500
       cycles of its AR while the streams run, X taking at least one RD in
       every 7 cycles from the first read until 200 cycles after the last
       answer, and the streams' latency beside the reads no worse than before
       them by more than ``CCD_L``
   * - ``top_wr_aged_row_order``, ``_two_ports``
     - bank Y (rank 0, bank group 3, bank 1): four writes open row 20, a port
       5 write to row 30 follows, and port 4 (ports 4 and 5 in ``_two_ports``)
       streams writes to row 20, with ``WR_CAP`` 64 and refresh off. The
       older write's WR must reach the DFI within 600 cycles of its B, no
       younger WR may go to Y from its cap (B + 68) until its PRE, and the
       line must read back
   * - ``top_wr_stream_be_read``, ``_be400``, ``_be200``, ``_cap200``,
       ``_two``
     - bank X (subchannel 0, rank 0, bank group 2, bank 0): port 4 keeps 16
       full writes to row 5 of X outstanding for 4,000 cycles, and 400 cycles
       in port 5 reads row 9 (``BE_CAP`` / ``WR_CAP`` 100 / 64, 400 / 128, 200
       / 100, 100 / 200; two reads to rows 9 and 11 in ``_two``). Each read
       must be answered while the stream runs, within the bound of the writes
       that can be older than it (written one every ``CCD_L_WR``), their drain
       starts, write recovery, ``RP``, ``RCD`` and the read latency, and no
       WR of a write that is certainly younger (AW after the read's entry)
       may go to X between the read's cap and its RD
   * - ``top_wr_shapes_partial`` (``_s2``), ``_two_ports``, ``_refresh``,
       ``_rows`` (``_s2``), ``_other_bank``
     - the same situation with partial writes and their merge reads, with
       ports 4 and 5 both streaming, on rank 1 of subchannel 1 with REFsb of
       X's set between cap and RD, with the stream switching between two rows
       of X, and with the stream on another bank (control): each aged read
       within its bound, data of every read and streamed line checked
   * - ``top_pair_order_read_older``, ``_write_older``
     - ``TIM0`` with ``RAS`` 4 below ``RCD`` 20, an aged best-effort read and
       an aged write to two rows of one bank during a drain, in both age
       orders: at most three ACTs on the bank before both column commands,
       the older request's column command first, both within their bounds
   * - ``top_pair_order_young_reads``, ``_write_bound``,
       ``_older_write_holds``
     - an aged write older than a stream of aged best-effort reads to another
       row of its bank, written within the write bound; urgent streams keeping
       an aged best-effort read waiting while writes to other banks stay
       within one WR per ``WR_CAP`` plus a drain start; an aged read during a
       drain whose older writes hit the open row, with no WR of a younger
       write between its hold and its PRE
   * - ``top_starve_mix``, ``_s2`` to ``_s4``
     - probes of the command choice beyond the requirement's load: row-hit
       streams past ``STREAM_CAP`` on one or two rank-0 banks, streaming and
       host reads to other rows of those banks, reads on rank 1, best-effort
       reads of other banks and full and partial writes, with ``CCD_L``,
       ``CCD_S``, ``RTR``, ``RCD``, ``RP``, ``RAS``, tREFI and the caps drawn
       per seed. Every read must see its first R beat within 2,000 cycles of
       its AR and every write its WR within 2,000 + 2 x ``WR_CAP`` cycles of
       its AW while the streams run; a request past its bound stops the test
       (listed, see the known issues)
   * - ``top_starve_paced``, ``_s2``
     - the requirement's rates on one bank: two streaming ports read one line
       every 5 to 9 cycles each from one row of X, two more read rank 1 every
       20 to 60 cycles, and ports 4 and 5 send random traffic with half of its
       rows in X at other rows. Every request must be served within the same
       bounds and every streaming read within 192 cycles (listed)
   * - ``top_starve_be_bank``, ``top_starve_write_bank``
     - best-effort reads past ``BE_CAP`` 64 (to X's open row and to another
       row) and 24 writes to X (``WR_CAP`` 200) beside an urgent stream on X
       at ``CCD_L`` 6, with a read and writes of another bank as controls
       (listed)
   * - ``top_starve_two_ranks``
     - urgent row-hit streams on both ranks at once, twelve reads outstanding
       on each of four ports: both ranks must be served within 2,000 cycles
   * - ``top_starve_retry``
     - reads whose first decode is uncorrectable beside an urgent stream,
       with an urgent read queued behind the retry: every bad line read
       exactly twice and every request served
   * - ``top_starve_vr_chain``, ``top_starve_vr_other_row``
     - ``MG_THRESH`` 16, row 5 of X one ACT short of it so that the stream's
       own ACT makes it an aggressor. ``_vr_chain`` then triggers bank Y and
       reads Y's aggressor row with a best-effort read (listed); ``_vr_other_row``
       sends an urgent read to row 9 of X while X's victim refresh is pending.
       Each request must be served within 2,000 cycles
   * - ``top_util_seq``, ``top_util_mix``
     - data-bus utilization for sequential streaming reads and a 2:1 random mix
   * - ``top_share``, ``top_share_one_sc``
     - six saturated reading ports with weights 8, 8, 4, 4, 4, 4: every
       port's delivered bytes within 5% of its share over every 20,000-cycle
       window, with windows taken every 1,000 cycles over 100,000 cycles, also
       with port 0 confined to subchannel 0 (bucket rates summing to 192).
       Each port must have an address waiting in at least 90% of the
       measured cycles
   * - ``top_share_mix``
     - six saturated best-effort ports, four reading, the write-back port
       writing and the host port mixing reads and writes. Read limits are
       shared among the readers and write limits among the two writers, the
       bucket rates sum to 96 (0.375 lines per cycle) in proportion to the
       weights 8, 8, 4, 4, 4, 4, and ``WR_HIGH`` is 8. Every port's read and
       written bytes stay within 5% of its share over each 20,000-cycle
       window, with windows taken every 1,000 cycles over 100,000 cycles, and
       each port has an address waiting in at least 90% of those cycles. The
       share tests below measure the same way
   * - ``top_share_mix_weights``, ``top_share_mix_weights_one_sc``
     - the load of ``top_share_mix`` with every bucket at ``RATE`` 256, so
       that the weights and queue limits alone set the shares, held to the
       same 5% over the same windows; in the second test reader port 0 sends
       all of its lines to subchannel 0. The lowest and highest share of every
       port are printed, and every port's ``RATE`` must be above the most
       lines per cycle that the port got in any window
   * - ``top_share_commit``
     - the same load, with new weights (4, 4, 8, 8, 4, 4) committed in the
       middle of the run. Windows that end before the ``QOS_COMMIT`` write are
       held to the old shares, windows that start after ``QOS_PENDING`` reads
       0 to the new ones, and the commit must land within one frame
   * - ``top_fw_commit_load_*``
     - firewall commits of random window sets on random ports every 50 to 400
       cycles while all six ports run random reads and writes. A burst whose
       address handshake is in the ``FW_COMMIT`` access cycle or earlier is
       judged on the old set and every later one on the new set, the port
       takes no address in the cycle after the commit write, and
       ``FW_PENDING`` reads 0 at the next read. DECERR counters are compared
       at the end
   * - ``top_legal_init_codes``
     - an init table of seven steps with codes 2, 3 and 11 to 15, rank mask 1
       and ``WAIT`` 2, run with ``CTRL`` = 0x2. Each step must appear on slot
       0 of both subchannels with its code, ``cs`` 1 and every other field 0,
       step *k* in cycle *w* + 4 + 3\ *k* after the ``CTRL`` write's access
       cycle *w*, with no other command during init. A line is then written
       and read back through the enabled block
   * - ``top_legal_reset_axi``
     - port 0 presents an INCR write of eight 32-byte beats with its AW held
       back, so four W beats fill the W queue and the fifth waits with
       ``wvalid`` high and ``wready`` low. ``rst_n`` is then sampled low at
       the same edge as ``awvalid``, ``wvalid`` and ``arvalid`` low. The cut
       write gets no response, and after the reset the block boots, ID reads
       its value and a new write of a line at the same address reads back
       with its own data and ``WR_BYTES``
   * - ``top_legal_reset_apb``
     - an APB read of ``ID`` is cut after its first access cycle (``pready``
       low), with ``psel`` and ``penable`` low at the edge that samples
       ``rst_n`` low. After the reset the block boots, ID reads its value and
       a line is written and read back
   * - ``top_legal_urgent_timing_s1``, ``_s2``
     - ``TIM4`` = 0x3478_0006 (``RFCSB`` 120) and ``REF_CFG`` = 0x413
       (``DEBIT_CAP`` 1), the rest at reset. All six ports keep six random
       INCR bursts of one to four 32-byte beats outstanding over the first
       2^30 bytes, 10% of them writes, for 8,000 cycles, and every written
       burst is read back. Data, responses and counters must be correct and
       at least one forced REFsb must be served. The worst streaming
       AR-to-first-R latency is printed beside the latency table's sum at
       the programmed timing values (257 cycles). It is not held to that sum,
       because the streaming ports send faster than the load of the
       requirements
   * - ``top_legal_map_disabled_s1``, ``_s2``
     - with ``ENABLE`` 0 after boot, port 2 writes two 32-byte beats at
       0x12_3440 and 20 cycles later port 3 reads two beats there. Once both
       are accepted, ``MAP_SEL0`` to ``MAP_SEL7`` get a random permutation of
       line bits 0 to 29, the five ``HASH_*`` masks random values and
       ``MAP_CFG`` ``ROW_BITS`` 16 and ``RANK_EN`` 1, and then ``ENABLE`` is
       set. The write's WR must go to the line's location under the new map
       and no column command to its location under the old one. The read
       must return the old line if its RD came before that WR and the
       written line otherwise, a read after the B the written line, and
       random traffic under the new map must reach both subchannels with
       correct data
   * - ``top_legal_raa_raise``
     - ``RH_CFG0`` = 0x81 (``RAA_IMT`` 8, ``RAA_MMT`` 0) and ``RH_CFG1`` = 0.
       Ports 0 to 3 keep streaming reads queued to bank address 1 of bank
       groups 1, 3, 5 and 7 of rank 0, two rows in turn, while port 4 reads
       ten single lines of bank X (bank group 0, bank address 1), alternating
       between two rows. X's activation count must reach 8 with no RFMsb of
       its set. ``RH_CFG0`` is then written with ``RAA_IMT`` 200, port 4
       makes ten more ACTs to X and the streams stop. No RFMsb of X's set may
       reach the DFI later than five cycles after the write's access cycle
       *w*. The RFM request follows the new ``RAA_IMT`` in cycle *w* + 4, so
       the last pick on the old request is made in *w* + 3 and is on the DFI
       in *w* + 5. The data must be correct
   * - ``top_legal_stream_cap_lower``, ``_s2``
     - ``SCHED_CFG1`` is written after boot with ``STREAM_CAP`` 200 and
       ``BE_CAP`` at reset, and all six ports run the random traffic of
       ``top_legal_urgent_timing`` (ports 0 to 3 streaming) for 8,000 cycles.
       ``STREAM_CAP`` is written 0 after 30% of the run and 200 again after
       65%, and streaming reads must be in flight at both writes. The cap acts
       from the cycle after the access cycle, so the waiting streaming reads
       turn urgent within a few cycles of the first write, and those still
       urgent at the second write stay urgent until their RDs. The
       scheduler checker judges the urgency rules through both changes.
       Data and responses of every read, the read-back of every written
       burst and the counters must be correct, and every phase must have
       streaming reads. The worst AR-to-first-R latency of the reads
       accepted under each cap is printed, with that read's RD on the DFI
       and the last beat of its port's previous burst, beside the latency
       table's sum at ``STREAM_CAP`` 0 (175 cycles, the cap acting as 1). It
       is not held to that sum, because every port sends faster than the
       load of the requirements and the urgent reads go to random rows, two
       cases that the specification leaves outside the bound (interface
       specification, Streaming latency)

Ordering-model counterexamples
------------------------------

Every counterexample of the ordering models is a top-level test. Where an
older test already drives the same stimulus and checks the same outcome, it
is named here instead of a new one. The new tests use lines of one bank on
subchannel 0. A read whose address handshake follows the B of a write is
admitted after it, so their data is checked exactly, line by line. Reads
that the port rules let go either way are checked against both orders, and
the device model's command trace shows which one the design took. An
uncorrectable read is made by corrupting two devices of the line for its next
RD only, because a line rewritten by a WR must read clean.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Covering test
   * - ``order_stale_forward_retired_entry``
     - ``top_order_stale_forward_retired_entry``
   * - ``order_write_read_write``
     - ``top_wrw_full``, ``top_wrw_partial``
   * - ``order_partial_behind_matched_write``
     - ``top_partial_after_full``
   * - ``order_retry_sees_old_data``
     - ``top_order_retry_sees_old_data``
   * - ``scrub_write_during_scrub_read``
     - ``top_scrub_write_during_scrub_read``
   * - ``scrub_write_after_scrub_decode``
     - ``top_scrub_write_after_scrub_decode``
   * - ``poison_forward_slverr``
     - ``top_poison``
   * - ``poison_cleared_by_coalesced_halves``
     - ``top_poison_cleared_by_coalesced_halves``
   * - ``poison_merge_overtaken``
     - ``top_poison_merge_overtaken``
   * - ``pick_ref_after_command``
     - ``top_pick_ref_after_command``
   * - ``pick_refresh_pre_beside_hit``
     - ``top_pick_refresh_pre_beside_hit``
   * - ``pick_act_after_act``
     - ``top_pick_act_after_act``
   * - ``pick_retry_after_rd``
     - ``top_pick_retry_after_rd``
   * - ``pick_drain_held_writes``
     - ``top_deadlock``
   * - ``pick_drain_partial_writes``
     - ``top_pick_drain_partial_writes``
   * - ``pick_drain_low_watermark_start``
     - ``top_pick_drain_low_watermark_start``
   * - ``pick_refresh_holds_hits``
     - ``top_pick_refresh_holds_hits``
   * - ``pick_drain_aged_read_first``
     - ``top_pick_drain_aged_read_first``
   * - ``pick_partial_write_under_reads``
     - ``top_pick_partial_write_under_reads``

Repair and sparing tests
------------------------

The repair tests run on a map with a reserve (``MAP_CFG.RESERVE`` 5), most of
them with ``ROW_BITS`` 5, so that a spared bank keeps 31 rows and every one of
its lines can be read back. The reference model stays transparent to repair:
every read is checked against the last write to its address, and a line that
a copy wrote as poison is expected to answer SLVERR until a full write. The
model also knows the spared banks and the staged row, so it can name every
requester of a logged read (the copy engine is requester 7), and it predicts
the error log, the counters including ``ERR_CNT_POISON`` and the interrupt
bits. The device model checks every PPR sequence against the step table: the
command and payload of each step, at least ``WAIT + 1`` cycles between
commands, one ACT row and its bank for the PRE, every bank of the rank closed
at the start and no other command to the rank until the last wait ends, and,
where the test asks for it, the whole sequence inside a frame window. It
clears the faults of a repaired row and fills its lines with undefined data,
which only the copy back can make readable. Faults can be set per row and for
many rows of one bank on one device. ``top_repair_model_selfcheck`` feeds the
device model hand-made command lists and checks that each of these rules
fires on the case it is meant to catch.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``top_repair_sw_requests``
     - a software PPR and a software sparing with host traffic on the rank,
       ``REP_RESULT``, ``REP_SPARE``, ``PPR_RES``, ``IRQ_STATUS.REP_DONE``,
       then every line of the row and of the bank read back
   * - ``top_repair_refuse_no_reserve``
     - PPR and sparing refused with ``RESERVE`` 0 (review row 57)
   * - ``top_repair_refuse_spared_rank``
     - PPR on a rank with a spared bank, a second sparing of that rank, a PPR
       with no resource in its bank group and one of a reserve row, each
       refused with its outcome
   * - ``top_repair_refuse_debit_room``
     - a table longer than the debit room refused after the copy back, with
       no sequence on the DFI and the row intact (review row 58)
   * - ``top_repair_auto_window_wait``
     - an automatic PPR held with no window, then through a window too short
       for its sequence, runs in the next full one inside it (review row 58)
   * - ``top_repair_ppr_auto_frame_end``
     - automatic PPR of a row that fails on one device on every read, with
       frame windows and host traffic on the rank, the sequence inside a
       window, the repaired row read back clean
   * - ``top_repair_ppr_other_rank_saturated``
     - PPR of rank 0 while four ports saturate rank 1 of the same subchannel
       (review row 59)
   * - ``top_repair_copy_forward_full_write``,
       ``top_repair_copy_forward_partial_write``
     - full and partial writes presented as the copy reads the line two
       before theirs, then host reads, under the cycle watchdog; the run must
       show a copy read served from a queued write (review row 56)
   * - ``top_repair_copy_uncorrectable_poison``
     - a line failing for the copy read and its retry is copied as poison,
       reads back SLVERR, is logged as POISON and leaves the row table and
       ``REP_CAND_ROW`` as they were; a line failing only for the first read
       is copied from its retry (review row 60)
   * - ``top_repair_reset_mid_copy``, ``top_repair_reset_mid_sequence``
     - reset during a bank copy and during a PPR sequence, an AXI and an APB
       access in the first cycle after it, the repair registers at their
       reset values, and reads that would show a kept redirect (review row 57)
   * - ``top_repair_spare_restore``
     - a spared bank restored after a reset by a direct ``REP_SPARE`` write
       while disabled, its lines then read from the lenders' reserve rows
   * - ``top_repair_fifo_full``
     - six requests behind a running sparing: four wait, two are dropped and
       counted in ``REP_DROPS`` with ``IRQ_STATUS.REP_DROP``
   * - ``top_repair_window_each_step``
     - a host read and write to each line of the copy window as the copy of a
       row steps along it
   * - ``top_repair_auto_spare_random``
     - a bank with six failing rows on one device made a sparing candidate
       under random traffic from all six ports, then every line of the bank
       read back
   * - ``top_stream_latency_copy``
     - the load of ``top_stream_latency`` with a bank copy in progress at the
       reset pace; streaming bursts to the bank being copied are reported but
       not held to the 192-cycle target
   * - ``top_repair_ce_device``
     - single-device faults on known devices (a data device and a check
       device) in rows of several banks: ``REP_ROW.DEV`` of each row's last
       CE, ``REP_DEV_FAIL`` and ``IRQ_STATUS.REP_DEV`` only once a device has
       CEs in more than ``REP_THRESH.DEV`` banks, no automatic request for a
       candidate of the failed device, an automatic PPR of another device's
       candidate and a software PPR of the failed device's row
   * - ``top_repair_refuse_window``
     - an automatic PPR whose ``PPR_LEN + 16`` is one above
       ``REF_WINDOW.LEN`` refused with ``WINDOW`` before any copy read, a
       software PPR of the same row done, one at exactly ``REF_WINDOW.LEN``
       taken, and queued automatic requests refused with ``NO_RESOURCE`` and
       ``SPARED_RANK`` ahead of ``WINDOW``
   * - ``top_repair_refuse_rank_range``
     - with ``RANK_EN`` 0, PPR and sparing of rank 1 refused with ``RANGE``,
       also on a rank that ``REP_SPARE`` marks spared, a row at
       ``2^ROW_BITS`` refused, a PPR of rank 0 done, and ``NO_RESERVE``
       ahead of ``RANGE`` with ``ROW_BITS`` 4
   * - ``top_repair_spare_write_enabled``
     - ``REP_SPARE`` writes while enabled, whole and by one byte, idle and
       during a sparing, refused with no effect; the lenders' reserve rows
       hold other data, so a redirect let through shows as a wrong read
   * - ``top_repair_copy_retry_off``
     - with ``RETRY_EN`` 0, a line whose first read only is uncorrectable is
       copied as poison by a PPR and by a sparing and reads SLVERR until a
       full write, while a line with a single-device fault is copied
       corrected
   * - ``top_repair_ppr_res_race``
     - a write of all ones to ``PPR_RES`` swept cycle by cycle across the
       start of a PPR sequence, timed from the last copy-in WR: ordered by
       its distance to the first sequence command, the used bit ends
       cleared and then set, set for every write from that command on, and a
       second PPR of the bank group agrees with it
   * - ``top_repair_window_starved``
     - an automatic PPR held in ``WAIT_WINDOW`` with no ``frame_sync`` and a
       software request held in the FIFO behind it, while reads of the row
       come from the staging row; with ``REF_WINDOW.LEN`` four cycles above
       ``PPR_LEN + 16`` and row misses queued to the rank, the request goes from
       ``QUIESCE`` back to ``WAIT_WINDOW`` in every frame, with no refusal
       and no sequence; once ``LEN`` is raised both PPRs run, the automatic
       one inside a window
   * - ``top_repair_debit_candidate``
     - an automatic PPR longer than any debit room refused with ``DEBIT``
       after its copy back; its row stays a candidate, so four more CEs raise
       its count with no new request and no ``IRQ_STATUS.REP_ROW``; a
       software PPR with a short table then repairs it and clears its entry
   * - ``top_repair_quiesce_forced_refresh``
     - with ``DEBIT_CAP`` 1 and ``REFI`` 300, row-miss reads of two
       best-effort ports to one bank of the rank, started late in the copy
       in, make the drain of a software PPR's quiesce longer than two
       ``REFI``: at least one REF reaches the rank in the drain, none and no
       RFM or victim-refresh ACT from the closing of its banks to the end of
       the sequence or the refusal, the outcome is the one the room check
       gives with the debit and refresh timer at the quiet point, refresh
       catches up within two ``REFI`` and the device model never counts more
       than ``DEBIT_CAP`` refreshes missing for the rank. At the ports the
       closing starts with the first PRE to the rank after the drain's last
       column command and ends when a rank-wide command is legal after its
       last PRE and refresh (known issue)
   * - ``top_repair_drain_refresh_forced``
     - with ``DEBIT_CAP`` 1 and ``REFI`` 500, the held rank's debit reaches
       the cap in a drain longer than ``REFI``: a REF with the debit at the
       cap (forced) issues to the rank in the drain, the debit never passes
       the cap, and the sequence then has room and ends ``DONE``; an attempt
       whose quiet point falls too late in the refresh interval must be
       refused with ``DEBIT`` and is repeated, up to twelve in all, each with
       the checks of ``top_repair_quiesce_forced_refresh``; row-hammer control
       is on with ``RAA_IMT`` 8 and ``RAA_MMT`` 16, so that RFMs issue in the
       drain (known issue)
   * - ``top_repair_close_at_cap``
     - with ``DEBIT_CAP`` 1 and ``REFI`` 300 and the drain's reads spread over
       seven bank groups, so that the closing takes one PRE every two cycles
       for many banks, the PPR is requested again on new rows until the debit
       reaches the cap between the start of the closing and the quiet point
       (at most 60 attempts): that attempt is refused with ``DEBIT`` and a
       REF follows the release within 400 cycles, and every attempt has the
       checks of ``top_repair_quiesce_forced_refresh`` (known issue)
   * - ``top_repair_quiesce_rh_limit``
     - with ``RAA_IMT`` 8 and ``RAA_MMT`` 16, the quiesce of a software PPR
       drains about 40 row-miss reads of one bank of the rank, more ACTs than
       ``RAA_MMT``; the quiesce must end within 20,000 cycles and the PPR
       finish, because a request to the rank waits only for the drain, the
       closing of the banks and the sequence
   * - ``top_repair_poison_check_devices``
     - devices 8 and 9 of a row inverted in every codeword, which is the
       poison pattern: each read returns SLVERR and counts in
       ``ERR_CNT_POISON``, and the row gets no table entry, no interrupt and
       no request; device 8 alone on another row is a CE counted with its
       device

Each counterexample of the copy-window model has a top-level test.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Covering test
   * - ``LOCK``
     - ``top_repair_lock_write_during_copy``
   * - ``COPY_WRITE_AT_DECODE``, ``REDIRECT_AT_INSERT``
     - ``top_repair_read_at_copy_decode``, ``top_repair_write_after_copy_insert``
   * - ``COPY_WRITE_AT_FORWARD``
     - ``top_repair_copy_forward_full_write``,
       ``top_repair_copy_forward_partial_write``
   * - ``RESERVE``
     - ``top_repair_copy_full_write_queue``
   * - ``SCRUB_DROP_ON_COPY``
     - ``top_repair_scrub_writeback_during_copy``
   * - ``RETRY_THEN_POISON``
     - ``top_repair_copy_uncorrectable_poison``
   * - ``PPR_AFTER_ROW_DRAIN``
     - ``top_repair_ppr_queued_read_of_row``

Reliability tests
-----------------

The reference model sees every line that the device models return on the DFI,
pairs it with its RD and the fold address of the row open in that bank, and
decodes it with the testbench's own Reed-Solomon model, which is checked
against the worked example of the specification at the start of each of
these tests. Every decode that is not clean is an expected event, with its
type, subchannel, fold address and syndrome word. The requester is any port
with a read or a partial write of the line outstanding, or the scrubber once
it has been enabled, and the retry flag follows from the previous bad decode
of the line. Where a partial write of the line or the scrubber could also
have sent the read, either retry flag is accepted. The model keeps the
counters, the eight-record log in decode order (subchannel 0 first within a
cycle) with its overflow flag, and the ``IRQ_STATUS`` bits of the
reliability sources. It
learns ``RAS_CFG``, ``IRQ_MASK``, ``IRQ_STATUS`` clears, ``ERRLOG_POP`` and
``OVF`` clears from the APB port as they are written. The registers are
compared once no DRAM read is left in flight, and each log record is
compared with the model before it is popped. The scrub tests use a map of one
rank and no row bits, so a pass has 8,192 lines, and load the lines and their
faults directly into the device models.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``top_ras_log``
     - CE, UE and MISADDR events from host reads, an intermittent UE whose
       retry is clean, a solid one that gets SLVERR, the same with
       ``RETRY_EN`` 0, the log filled past eight records twice, ``OVF`` and
       ``LOG_OVF``, a write to ``COUNT``, ``ERRLOG_POP`` of a full and an empty
       log, and every record against the model. Scrub reads misaddressed on
       one subchannel give one event each as requester 6, with no retry and
       no write
   * - ``top_ras_irq``
     - ``IRQ_MASK`` gating ``irq``, write-1-to-clear of one bit and of the
       others, ``irq`` changing exactly two cycles after the access cycle of a
       mask or status write, and a clearing write of ``CE`` swept over twelve
       cycles around the event, which must leave the bit set when the write's
       access cycle is the event's cycle or earlier (the event cycle is taken
       as two cycles before ``irq`` rises)
   * - ``top_ras_log_race``
     - an ``OVF`` clear and an ``ERRLOG_POP`` swept over twelve cycles around
       a record reaching the full log. Both act in the cycle after their
       access cycle and the arrival cycle is not visible, so the test checks
       that each sweep changes its outcome exactly once, and that the two
       same-cycle rules (a drop keeps ``OVF`` set, the pop goes first) put
       the last clear that leaves ``OVF`` set and the last pop that keeps the
       record at the same cycle
   * - ``top_ras_stream_retry``
     - a double-device fault on twelve lines of the four streaming ports
       under the load of the streaming latency test, with refresh windows of
       length 0: two RDs and two UE events (the second with ``RETRY`` set) per
       bad line, SLVERR on that line only, and every other streaming burst
       within 192 cycles of its AR
   * - ``top_retry_hold_refresh``
     - 800 fresh lines of bank address 1 read with two devices corrupted for
       their first RD, every eighth one followed by a write to the line from
       another port once the first RD is on the DFI, while streaming row hits hold back the postponable REFsb
       of that bank address until it is forced at a ``DEBIT_CAP`` of 2 and
       best-effort reads keep rank 1 and the other bank addresses busy. Every line is
       retried and returns its old data, and the write's WR follows the retry
       RD. Where the REFsb of the line's banks falls between its two RDs, RDs
       to other banks issue between the REFsb and the retry RD, unless a REFsb
       of rank 1 or a queued write (which can start a drain) stands beside
       it, and at least one such retry sees them. The longest wait from the REFsb to the retry RD is printed
       beside tRFCsb + tRCD, the specification's approximate figure
   * - ``top_scrub_kill``
     - one device of every stored line changed, by a random pattern on one
       subchannel and to all ones on the other, and a second device on four
       lines, with no host traffic. A pass with ``SCRUB_WB_EN`` 0 gives one
       event per bad line and writes nothing, and no read follows the clear of
       ``SCRUB_EN``. Two passes with the write-back on start at the first
       line, read every line once, raise no ``SCRUB_PASS`` before the last
       line, write back every correctable line once and never retry the
       uncorrectable ones, and leave the corrected line in the device models
   * - ``top_scrub_reset``
     - reset after about 3,000 reads of a pass, a write, a read and an APB
       read in the first cycle after it, the reliability registers at their
       reset values, no scrub read until ``SCRUB_EN`` is set again, and a new
       pass from the first line
   * - ``top_scrub_write_during_scrub_read``,
       ``top_scrub_write_after_scrub_decode``
     - partial host writes to a corrupted line timed from the scrub read of
       the line before, each classified from its column commands as held and
       dropped (two RDs, one WR), coalesced into the write-back (one RD, one
       WR), behind it (two WRs) or ahead of the scrub read;
       ``SCRUB_WB_DROPS`` equal to the held rounds, the host bytes over the
       corrected line on every later read, and at least one round of the
       test's own case
   * - ``top_scrub_host_writes``
     - a failed device on each subchannel, the scrubber running, and two
       ports writing (full and partial) and reading the lines the scrubber is
       about to reach, with every later read and a read-back of the whole
       range checked by the model. ``SCRUB_WB_DROPS`` is printed, not
       predicted, because it depends on the grant order
   * - ``top_scrub_wb_queue_full``
     - the scrub write-back's margin of free write-queue entries. A killed
       device on each subchannel makes every scrub read correct, the
       scrubber offers a read every second cycle over row 0 of rank 0, four
       ports write full lines to rows 1 to 63 and two ports read there, with
       ``WR_HIGH`` 32, ``WR_LOW`` 28, ``WR_CAP`` 4,095 and no write-queue
       guarantee for the reading ports, so both write queues sit at their
       limit. A watcher bound to each scheduler counts the cycles at 32 and
       the cycles with fewer than three free entries, and the test fails if
       either queue is never full. Every WR to row 0 is then a write-back.
       Each scrubbed line must be read once and end either written back once
       after its read or counted, so ``SCRUB_WB_DROPS`` must equal the lines
       read and not written, and both outcomes must occur. The scheduler
       checker's bound on the queue count catches an overflow, and a read-back
       of every scrubbed and every host-written line through the killed
       devices is checked by the model

Refresh and row-hammer tests
----------------------------

Refresh runs in every top-level test at the reset ``TIM6.REFI`` of 1,560
cycles, and the device model checks the maintenance rules of the
specification in every test. It learns the registers from the testbench's APB
writes. For each rank it counts the cycles T in which refresh runs
(``CTRL.ENABLE`` and ``REF_CFG.EN`` set, the rank in use and not in
self-refresh, restarting tXS after an SRX) and requires at any time at least
``floor(T / REFI) - DEBIT_CAP - 1`` refreshes of every ``{rank, ba}``, a REFab
counting for all four. With ``SB_MODE`` 1 a REFab must start inside the
window of the latest ``frame_sync`` edge and end by its close, and no RFMab is
ever issued.

For row-hammer control the model keeps the activation count of every bank and
a sixteen-entry frequent-row table per bank as the specification describes
them, fed with the ACTs on the DFI and emptied every ``REFW_MULT x REFI``
enabled cycles. It fails an ACT to a bank whose count is at ``RAA_MMT`` (victim
ACTs excepted), an RFMsb whose banks are all below ``RAA_IMT``, an ACT to an
aggressor row before both of its victims have been activated and precharged
(except as below), and a victim refresh that the
tables do not expect. A victim refresh is seen
as an ACT and a PRE with no column command between them, on the rows next to
the expected aggressor.

While a victim refresh is pending, its aggressor row may take up to E = 127
ACTs. For each of them a streaming read to that row must be outstanding and
accepted at least ``6 + STREAM_CAP`` cycles earlier, so that it can be urgent.
The first (the pass) needs nothing more, and each later one needs the victim
refresh of another bank handed over. The DFI shows a hand-over only through
the victim rows that follow it, so the model accepts a later ACT in these
cases:

* another bank's pair has its first victim row done and its second still to
  come;
* another bank's pair ended fewer than four cycles before the ACT, the delay
  that the specification gives for the aggressor hold;
* the next victim row of the subchannel is of another bank whose victim
  refresh was already pending at the ACT. The ACT is judged at that row.

A cycle in which row-hammer control hands over nothing, between two pairs,
cannot be told from the start of the next pair's hand-over, so a later ACT
in such a cycle passes. A later ACT that no victim row follows before a
reset or the end of the test fails as not judged. With ``TIM0.RC`` below 4,
an ACT in the four cycles after the row became an aggressor comes before the
hold and needs no streaming read, but it counts towards E.

The model also counts the neighbour activations of
every row since its last refresh or activation, and fails when one passes
``2N/17 + 2M`` (N the ACTs to the bank since reset, M the programmed
``MG_THRESH``) plus ``2(M - 1)`` for each table clear, and plus twice the
most ACTs that one aggressor row of the bank took while its victim refresh
was pending (at most 2E). An RFM refreshes no row in the model, so this bound rests on the
tables alone.

Each test prints the REFab, REFsb, RFMsb and victim refreshes that the device
models saw, and fails if the event it is about never happened. ``DEBIT_CAP``
1 with ``PULLIN`` 0 forces the refresh of every interval at the timer tick,
whose cycle the first refresh of an idle controller shows. The hammer tests
program ``MG_THRESH`` 16 (8 in ``top_rh_reset``, 32 in
``top_rh_table_clear``), so that victim refreshes happen within a few hundred
ACTs.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``top_ref_cap_frame``, ``top_ref_cap_frame_s2``
     - refresh debit at its cap just as a frame starts: with ``DEBIT_CAP`` 1,
       twenty frame edges placed one cycle later each across the tick, with a
       window of 400 cycles and then of 100 cycles. Every bank address gets
       one refresh per interval, some forced refreshes become REFab in the
       long windows and none in the short ones
   * - ``top_ref_cap_frame_streaming``, ``top_ref_cap_frame_streaming_s2``
     - the same sweep at the reset ``DEBIT_CAP`` of 4, with streaming reads
       on every bank address of both ranks holding the postponable refresh
       back so that the debit sits at the cap: REFab in the long windows and
       none in the short ones
   * - ``top_ref_fit_pullin``
     - an idle controller with windows opened half an interval after each
       tick, of ``RFC1 - 2`` to ``RFC1 + 10`` cycles, so that the close falls
       on every cycle of the issue path of the pulled-in REFab of each rank.
       No REFab below ``RFC1 + 4``, one with zero cycles to spare at
       ``RFC1 + 4`` (DFI cycle k + 7), none one cycle short of that, and every
       REFab ends by the close
   * - ``top_ref_fit_forced``
     - ``DEBIT_CAP`` 1 and ``PULLIN`` 0, with windows of 300 cycles whose
       close lands from four cycles before to eight cycles after the end of a
       REFab issued at the tick: a forced REFab with zero cycles to spare when
       the close is exactly at its end, and the forced REFsb round of the rank
       in its place when the window is one to four cycles short
   * - ``top_ref_debit_replay``, ``top_ref_debit_replay_s2``
     - REFsb against the debit while RFMsb are pending. ``TIM6.REFI`` is
       700, ``REF_CFG`` 0x13 (``DEBIT_CAP`` 1, ``PULLIN`` 0), ``RH_CFG0``
       0x61 (``RAA_IMT`` 6, ``RAA_MMT`` 0) and ``RH_CFG1`` 0xFFFF_0000
       (tracker off). Every port keeps six single-line bursts outstanding to
       random lines over 2^28 lines, 30% writes, for 30,000 cycles. The test
       replays each rank's debit from the device model's timer steps and its
       log of REF and RFM commands by the rules of the specification. A
       REFsb that finds the debit at 0 fails unless a count of its banks is
       at ``RAA_IMT`` or more and the next step is at most 259 cycles away
       (``RFMSB`` after the specification's 207-cycle bound on a forced
       REFsb), and a second REFsb to one bank address within a round fails.
       At least one RFMsb must be seen (two seeds)
   * - ``top_ref_window``
     - ten intervals without a window under streaming reads on every bank
       address (REFsb only, forced at the cap), an edge inside a window after
       which a REFab ends past the first window's close, then windows of 600
       and 150 cycles
   * - ``top_pick_ref_after_command``, ``top_pick_ref_after_command_s2``
     - a forced refresh at every tick while host reads and writes open and
       close the banks of the rank: no command to the rank in the cycle after
       a REF, no REF in the cycle after a command to its rank, and one
       refresh of every bank address per interval
   * - ``top_pick_refresh_pre_beside_hit``
     - a forced refresh at every tick while streaming reads hit open rows of
       eight banks: a PRE and a column command to one bank never share a cycle
   * - ``top_pick_refresh_holds_hits``
     - a forced refresh at every tick while streaming reads keep hitting one
       open bank: no RD and no ACT to its banks from the tick until the REFsb,
       which follows the closing PRE within tRP and a few cycles
   * - ``top_self_refresh``, ``top_self_refresh_s2``
     - two rounds of ``SR_REQ`` under traffic from every port, with requests
       queued during self-refresh: one SRE per rank, ``SR_ACTIVE`` only while
       every rank of the subchannel is in self-refresh, no command to a rank
       in self-refresh, tXS after the SRX, queued requests served after the
       exit and the data written before the entry read back
   * - ``top_ref_sb_mode0_*``
     - ``SB_MODE`` 0 under random traffic from six ports with back-pressure
       and frame edges: REFab only, at least one per rank
   * - ``top_refresh_closes_hits``
     - best-effort reads that keep hitting one open row of a bank with bank
       address 2, at the reset ``DEBIT_CAP`` with ``PULLIN`` 0: the
       postponable REFsb of that bank address issues within tRAS + tRP and
       10 cycles of the tick or of the refresh before it in the round, no RD
       or ACT reaches its banks between the closing PRE and the REF, and the
       hits open their row again tRFCsb after it. In the second half a
       streaming read to another bank of that bank address is accepted 20
       cycles before each tick, and a REFsb that follows one in the interval
       before (so that it is not forced) issues only after its RD
   * - ``top_ref_reset_refab``, ``top_ref_reset_round``,
       ``top_ref_reset_self_refresh``
     - reset 30 cycles into a REFab, one cycle after the first REFsb of a
       forced round, and during self-refresh (the init table then starts with
       an SRX), each followed by an AXI write, an AXI read and an APB read in
       the first cycle after reset
   * - ``top_ref_rfm_round``, ``top_ref_rfm_round_s2``
     - ``TIM6.REFI`` 700, ``DEBIT_CAP`` 1 with ``PULLIN`` 0, ``RAA_IMT`` 6
       and the tracker off, with all six ports keeping six single lines
       outstanding at random over 2^28 lines, 30% of them writes, for
       30,000 cycles. The refresh checker's ``a_refsb_for_rfm`` fails the
       run on a REFsb forced below the cap without an RFMsb waiting for a
       group due soon in the cycle of the decision. Every rank gets its
       REFsb rounds and each subchannel at least one RFM
   * - ``top_rh_single``, ``top_rh_double``
     - two rows far apart, and the two rows on either side of a victim, read
       in turn: RFMsb and victim refreshes as the tables expect, and
       ``BANK_ACT`` and ``BANK_MIT`` of every bank equal to the ACTs, RFMs and
       victim refreshes on the DFI
   * - ``top_rh_many_rows``
     - twenty rows of one bank in turn, the tracker's worst case, which
       triggers no victim refresh and keeps every row within the bound, then
       one row between each of seventeen others
   * - ``top_rh_stream_rfm``, ``top_rh_stream_rfm_s2``
     - refresh management due on a bank holding streaming row hits: host reads
       to other rows of the bank while four streaming ports hit it, RFMsb
       issued, none that is not forced while a streaming read to its banks
       waits for its RD, and every streaming read within 192 cycles
   * - ``top_rh_rfm_ref_stack``, ``top_rh_rfm_ref_stack_s2``
     - the same load with ``DEBIT_CAP`` 1: no RFMsb starts when the tick that
       forces the REFsb of its banks falls before it ends, and every streaming
       read within 192 cycles
   * - ``top_rh_no_slot``
     - victim refreshes with every slot free and with a one-slot frame owned
       by an idle streaming port, the host port the only requester, then the
       reset slot table: the victim refreshes complete and nothing hangs
   * - ``top_rh_table_clear``
     - ``REFW_MULT`` 8: four bursts of 20 ACTs per row, more than tREFW apart,
       trigger nothing, and 70 ACTs per row within one tREFW trigger
   * - ``top_rh_reset``
     - reset two cycles after a victim ACT, then the first-cycle accesses and
       more hammering
   * - ``top_rh_self_refresh``
     - ``SR_REQ`` while an RFMsb of the hit bank is due (``RAA_IMT`` 4) and
       while a victim refresh is pending, three rounds: one SRE and one SRX per
       rank, and the streaming and host reads completed after the exit

Scheduler unit tests
--------------------

The testbench ``dv/unit/sched/tb_sl_sched.sv`` drives one ``sl_sched`` alone.
It keeps its own bank timers and legality vectors, a DRAM with an abstracted
decoder that can return CE, UE or MISADDR per read, and a reference memory in
admission order that predicts every returned line and response. The bound
checker runs in every test, including its urgent-read assertions: the oldest
urgent streaming read issues its RD within the table's terms after the
urgency, worked out from the programmed timing set with no term below its
reset value (135 counted cycles at reset, which the unit bench keeps), and
from the third
cycle of urgency its bank sees no command of a write and none of a read that
is neither urgent nor a retry. Each test is in ``dv/unit/sched/tests.list``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``sched_basic``, ``sched_random_s*``, ``sched_random_err_s*``
     - mixed reads, full and partial writes and scrub reads with row misses,
       with and without decode faults, every line, response, release and
       event
   * - ``sched_wrw_*``, ``sched_p_after_w1``, ``sched_poison_fwd``,
       ``sched_deadlock``
     - the same-line cases of the design review
   * - ``sched_drain_hold``, ``sched_starve``, ``sched_rmw_aged``
     - the drain end at ``WR_LOW``, reads and writes under their age caps,
       and an aged partial write completing under a read stream to its bank
   * - ``sched_retry_clean``, ``sched_retry_ue``, ``sched_retry_drain``
     - one retry into the same slot, and no WR between a bad decode and the
       retry's RD during a drain
   * - ``sched_retry_maint``
     - no REF and no victim ACT between a bad decode and the retry's RD for
       maintenance that is not forced, requested before or after the decode,
       and a forced refresh ahead of the retry
   * - ``sched_maint``, ``sched_maint_s2``
     - refresh, RFM and victim refresh requests beside random traffic, each
       completed
   * - ``sched_ref_withdraw``, ``sched_ref_stream``
     - a refresh request withdrawn 0 to 15 cycles after it is made issues no
       REF and no done, and a forced REFsb issues within 40 cycles under a
       column stream to the other banks of its rank
   * - ``sched_retry_hold``
     - reads to banks outside a forced REFsb keep issuing while a retry waits
       for that REFsb and its tRFCsb, and the retry's RD follows the REF
       within ``RFCSB + RCD + 16`` cycles
   * - ``sched_ref_hits``, ``sched_ref_beside_hits``
     - a refresh that is not forced closes banks with queued row hits within
       ``RAS + RP + 20`` cycles of its request, and one whose banks are idle
       issues within 12 cycles beside an RD stream to its rank
   * - ``sched_drain_reads``
     - streaming reads under writes past ``WR_CAP`` reach their RD within
       ``STREAM_CAP + WR_MIN_BURST x (WR + RP + RCD) + 8 x CCD_L + RCD``
       cycles of their insert
   * - ``sched_scrub_wb``
     - a scrub write-back dropped behind a queued host write, inserted, and
       dropped by a host write to its line inserted while it waits
   * - ``sched_util_seq``, ``sched_util_mix``
     - data-bus utilization with full queues (printed)
   * - ``sched_drain_urgent``
     - a drain with about half of its 24 writes issued, several at row misses
       on bank X, ended by a streaming read to X that becomes urgent
       (``WR_MIN_BURST`` above the writes left): no WR from the third cycle of
       urgency to the read's RD, the RD within ``WR + RP + RCD + 9`` cycles of
       the urgency, and reads to lines written in the drain, before and after
       their WR, return the new data
   * - ``sched_drain_blocked``
     - a drain whose writes all wait on a forced REFsb and its tRFCsb ends,
       and reads to the other banks issue before the tRFCsb has passed, with
       no read past a cap
   * - ``sched_urgent_bank``
     - bank X open with a stream of best-effort hits and writes past
       ``WR_CAP`` for another row: from the third cycle of urgency of a
       streaming read to a third row, X sees only that read's commands, and
       its RD follows within ``RTP + RP + RCD + 10`` cycles
   * - ``sched_urgent_class``
     - an urgent streaming read issues before an older best-effort read past
       ``BE_CAP`` to another row of its bank
   * - ``sched_urgent_agg``
     - a streaming read to an aggressor row whose victim refresh is not handed
       over activates the row once urgent and not before, RD within
       ``RCD + 8`` cycles of the urgency
   * - ``sched_urgent_vr``, ``sched_urgent_merge``
     - a victim refresh of X requested while an urgent read waits on X starts
       after that read's RD, and a streaming read to a line with an open
       partial write is forwarded after the merge with no hang
   * - ``sched_urgent_worst``
     - the core of the table's worst case on one bank X: a drain WR to X
       just before the urgency, a victim row of X started with it, and a
       forced REFsb of X's set requested behind the victim row while the
       other seven banks of the set are open. The RD within the table's
       terms after the urgency at the testbench timing (128 cycles, printed
       with the victim ACT and the REF)
   * - ``sched_urgent_vr_act``
     - an urgent read takes the pass of its aggressor row, and its bank's
       victim refresh is handed over right after the urgency: no victim ACT
       between the read's ACT and its RD, the RD within ``RCD + 8`` cycles of
       the urgency (fails on the scheduler before the rule: two victim ACTs
       in between and the RD 64 cycles after the urgency)
   * - ``sched_urgent_vr_forced``
     - a second urgent read to the aggressor row after the pass is used
       waits for its bank's pair, and a forced REFsb of other banks
       requested during the first victim row issues after the second (fails
       on the scheduler before the rule, with the REFsb between the rows)
   * - ``sched_urgent_ref_act``
     - a forced REFsb of the read's set requested right after the ACT of an
       urgent read: the RD should issue on the open row within ``RCD + 4``
       cycles of the ACT, ahead of the REF. It fails (known issue): the RD
       comes 77 cycles after the ACT, behind the REF
   * - ``sched_urgent_pass_other``, ``sched_urgent_pass_other_noref``
     - an earlier urgent read has used the pass of X's aggressor and X's pair
       is pending when an urgent read to another row of X turns urgent behind
       a drain WR, with and without a forced REFsb of X's set: no victim ACT
       of X other than the row started before the urgency comes ahead of the
       read's RD, and the RD is within the table's terms (128 cycles at the
       testbench timing). Both fail on the scheduler before the rule, with the
       second victim ACT in front (RD 128 cycles after the urgency with the
       REFsb, 61 without)
   * - ``sched_urgent_close_acts``, ``sched_urgent_close_other``
     - a forced REFsb closes its set while streaming reads to closed banks of
       both ranks outside the set turn urgent, each held by an aggressor row
       until then. With an urgent read waiting in the set no queue ACT takes
       the row slot from a PRE of the REFsb (fails on the scheduler before
       the rule: one ACT ahead and the REFsb a cycle later), and without one
       at least one urgent ACT still goes ahead of the PREs
   * - ``sched_urgent_vr_raa``
     - a held urgent read after the pass on a bank whose ACTs are held at
       ``RAA_MMT``, while the forced RFMsb shown is that of a lower group: no
       victim ACT of the bank under the hold, the RFMsb commands of both
       groups first (fails on the scheduler before the rule with both victim
       ACTs under the hold)
   * - ``sched_urgent_held_stream``
     - after an urgent read has used the pass of bank X (aggressor row 16), a
       second read to that row (port 1) is held while ports 2 and 3 keep
       streaming reads to rows 40 and 41 of X coming, faster than tRC serves
       them, with ``STREAM_CAP`` 4. The pair of X is handed over with the held
       read's insert. The first victim ACT must come within
       ``RAS + RP + 6`` cycles of the later of the hold and the last RD of the
       reads urgent two cycles after it, the held read's RD within
       ``RC + RCD + 6`` of the second victim ACT and before the streams' last
       RD (fails on the scheduler before the rule: RD 496 cycles after
       urgency, after the streams had ended)
   * - ``sched_agecap_trace``
     - the counterexample of ``sched/sched_agecap`` replayed with every
       command legal and ``STREAM_CAP`` 0: no merge read and no write row
       command outside a drain from the third cycle of urgency to the
       followed read's RD, and the RD within 10 counted cycles (fails on the
       scheduler before the rule with a write's ACT in front)
   * - ``sched_urgent_starve``
     - streaming reads that become urgent two cycles after insert keep
       cutting drains, and writes past ``WR_CAP`` (64) still see a WR at least
       every ``2 x WR_CAP + 100`` cycles
   * - ``sched_two_rows_*``
     - two requests past their caps to two rows of one bank with ``RAS`` 3
       below ``RCD`` 6: two urgent streaming reads (also at ``RAS`` 2, where
       the PRE is legal in the cycle after the ACT), two best-effort reads
       past ``BE_CAP``, two writes past ``WR_CAP`` in a drain, and a drain
       write with a best-effort read past ``BE_CAP``. Each pair is served
       within 600 cycles with exactly two ACTs, the older read's RD first.
       All fail on the scheduler before the open-row rule, with an ACT and a
       PRE every ``RC``
   * - ``sched_urgent_rank``, ``sched_urgent_rank_scrub``
     - best-effort (or scrub) reads keep rank 0 busy at one RD every
       ``CCD_S`` while a streaming read to rank 1 turns urgent on its open
       row: at most one column command of another rank between the cycle its
       RD is legal but for the rank switch (and the third cycle of urgency)
       and its RD, and the RD within ``2 + 2 x RTR`` cycles of the urgency.
       Both fail on the scheduler before the rank rule, where the scheduler
       checker's urgent bound fires
   * - ``sched_urgent_rank_both``
     - best-effort streams on both ranks, writes, and a streaming read every
       37 cycles to random banks: every request served and every streaming
       RD within 135 cycles of its urgency (214 on the scheduler before the
       rank rule)
   * - ``sched_urgent_stream_row``, ``_row_slow``, ``sched_urgent_stream_rank``
     - ports 0 and 2 keep streaming reads to row 5 of bank 8 queued so that
       they turn urgent while they hit, and another streaming read to row 9
       of bank 8 (at ``CCD_L`` 2, and at 6, where its PRE would be legal
       between two older RDs) or of bank 52 on rank 1 is inserted among them.
       From its second cycle of urgency no younger read may take an RD on the
       bank (on the other rank), and its RD must follow the last older RD
       within its PRE, ACT and ``RCD`` (the rank switch)
   * - ``sched_best_effort_rank``
     - the stream at ``CCD_L`` 6 and a best-effort read on rank 1, served
       within 60 cycles while the stream goes on
   * - ``sched_wq_aged_row``, ``_merge``, ``_behind``
     - a steady stream of writes to the open row of a bank in a drain and an
       older write to another row (full writes, partial writes with their
       merge reads, and older partial writes that opened the row and must
       write before the PRE): the older write is written within its bound
       while the stream goes on, and no younger WR or merge read goes to the
       bank while it needs the PRE
   * - ``sched_wq_be_read``
     - the same write stream with a write past ``WR_CAP`` and a best-effort
       read to another row of the bank, which must be answered while the
       stream goes on
   * - ``sched_xq_older_write``, ``sched_xq_younger_write``
     - writes round robin over eight banks, X taking every eighth WR, and a
       best-effort read past ``BE_CAP`` to another row of X: older drain
       writes hitting the open row hold its PRE until their last WR, younger
       ones do not, their WRs to X stop from the third cycle and the PRE
       follows the last WR to X by tWR
   * - ``sched_xq_drain_restart``
     - the write stream against an aged read: no drain start before the
       read's RD once the writes older than it have issued, and, with the
       read's ACT held by row-hammer control, drains that start only once a
       write is starved
   * - ``sched_xq_copy_scrub``
     - copy writes and scrub write-backs entering on banks where aged reads
       hit or need the PRE, with reads inserted in the same cycles: the
       scheduler checker compares every cross-queue hold flop with the
       entries' ages and banks
   * - ``sched_urgent_pass_return``
     - bank 6 with aggressor row 50 and its victim refresh handed over, an
       urgent read to row 50 taking the pass ACT, and a forced REFsb of its
       set requested right after it, so that the REFsb issues between the
       ACT and the RD. The read must ACT row 50 again after the REFsb and
       take its RD within 64 cycles of the REFsb, before any victim row of
       the bank (listed: the pass is used, so both victim rows go first)
   * - ``sched_swb_margin``
     - the write queue filled to its 32 entries by an arbiter that counts the
       write-back a cycle late, while 120 scrub reads decode CE: every
       corrected line is inserted or counted as dropped, at least one is
       inserted with three entries free, and the queue never passes 32
   * - ``sched_pred_same_cycle``
     - a partial write inserted in the cycle in which the open write to its
       line (kept from coalescing by a forwarded read) issues its WR does not
       wait on that WR, and every write completes
   * - ``sched_ppr_late_s1``, ``sched_ppr_late_s2``
     - a hold of rank 0 whose drain waits for a forced REFsb of the rank
       after the recorded reads and write have left, with new reads and
       writes of the rank inserted once they are gone: no queue ACT and no
       RD or WR to rank 0 from the leaving of the recorded requests (the
       write leaves at its free) to the release, apart from the sequence's
       own steps, and every new request served after the release with its
       data in admission order. The test fails when the drain never waited
       with a new request queued.

Reliability unit tests
----------------------

The testbench ``dv/unit/ras/tb_sl_ras.sv`` drives ``sl_ras`` alone and plays
the schedulers, the arbiter and the register file around it. Its model keeps
the expected events in decode order, the eight-record log with the pop taken
before the push, and the scrub line as the bits of a read index, so the walk
is checked line by line against the rule of the specification rather than
against the unit's own field counters. Each of these tests is in
``dv/unit/ras/tests.list``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``ras_events_*``
     - random decode events on both subchannels, also in one cycle, with
       random pops and ``OVF`` clears, the log filling and overflowing, every
       pulse, count, head record and overflow flag
   * - ``ras_max_rate``
     - both subchannels reporting every second cycle, in and out of phase
   * - ``ras_log_full``
     - a full log, an overflow from both subchannels at once, a pop and an
       ``OVF`` clear in each cycle around a push, and a pop of an empty log in
       the cycle its first record arrives
   * - ``ras_drops``
     - dropped write-backs from both subchannels, each counted once
   * - ``ras_scrub_small``, ``ras_scrub_ranks``
     - whole passes over maps of 8,192 to 65,536 lines with and without the
       rank, every line offered once and in order, the request held until its
       grant, and ``SCRUB_PASS`` after the last completion
   * - ``ras_pace``
     - the offer exactly ``SCRUB_INTERVAL`` cycles after each grant (2, 37,
       1,000 and 65,536), and whole passes at 40 whose completions come back
       before the interval runs out
   * - ``ras_toggle_*``
     - ``SCRUB_EN`` cleared and set at random points, also after the last
       grant of a pass while its completions are pending
   * - ``ras_reset``
     - reset in the middle of a scrub pass with events and drops in flight,
       then a whole pass
   * - ``ras_mixed_*``
     - events, drops, scrub passes and restarts together
   * - ``ras_repair_events_*``
     - random events including POISON, with random final flags and
       requester 7: each one reaches the repair side in the cycle of its
       pulse with its type, requester, subchannel, final flag, fold address
       and located position, and POISON pulses ``ev_poison`` only
   * - ``ras_scrub_reserve``
     - whole passes over 32 rows with ``RESERVE`` 1 and 7 that end below the
       reserve base, with the lender index and reserve row of every offered
       line
   * - ``ras_scrub_shrink``
     - a reserve set while the walk is inside it: no reserve line is offered
       once the new map has reached the walk, and the next pass is whole

Map, arbiter and port tests of the spare reserve and the copy engine
--------------------------------------------------------------------

The benches of ``sl_amap``, ``sl_qos`` and ``sl_port`` gain tests of the
repair side, each in the ``tests.list`` of its unit. The arbiter's model takes
the copy engine as requester 7 and draws the lines of the ports, the
scrubber, the window and the redirects from a small pool of locations, so
that they meet.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``amap_reserve_*``
     - random maps with a random ``RESERVE``: a line whose row is in the
       reserve is out of range, and every other line carries the lender index
       and reserve row of its row
   * - ``qos_repair_*``
     - random traffic with copy reads and changing window, spare and PPR
       state: a locked line is never eligible, a copy read needs room for a
       read and a write and takes both, and every insert goes to the location
       of the redirect rules (also asserted by ``sl_repair_grant_chk``)
   * - ``port_reserve_*``
     - random and edge bursts with ``RESERVE`` 2 and 7 on the reset map: a
       burst whose highest byte is in the reserve is DECERR and sends no line

Refresh unit tests
------------------

The testbench ``dv/unit/ref/tb_sl_ref.sv`` drives ``sl_ref`` alone. A
scheduler stand-in takes a request, takes forced ones at once and postponable
ones only now and then (as a queued streaming read would hold them back),
closes banks for a random time and issues only in a cycle that follows one
with valid high, giving a request up when it is withdrawn. The model keeps
each rank's debit, timer, round and self-refresh state from the
specification, compares the debit every cycle, and checks each request
against the rules: REFsb only for bank addresses still to do and only with a
positive debit or when forced, REFab only above the floor and inside the
window with ``t + RFC1`` at or before its end, a forced REFsb only when no
REFab fits, the guarantee ``floor(T / REFI) - DEBIT_CAP - 1`` for every
``{rank, ba}``, ``ref_soon`` and ``SR_ACTIVE`` cycle by cycle, and that a
rank at the cap or a group with a waiting RFMsb gets its forced refresh
within a bounded time. A rank whose quiesce hold was high in the cycle before
may be offered only a forced refresh or an SRX. Each of these tests is in
``dv/unit/ref/tests.list``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``ref_debit_s1``
     - no window for many intervals, postponable rounds that the stand-in
       rarely takes, forced rounds at the cap, then a fast and a stalled
       stand-in
   * - ``ref_window_*``
     - windows with edges inside them, long windows that pull every rank down
       to the floor, a window that barely fits one REFab and one too short
       for any
   * - ``ref_cap_frame_s1``
     - the debit reaching the cap in the cycles around a frame edge, with a
       window that fits a REFab, one that does not, and one that fits it only
       when the banks close quickly, so that the forced REFab is often
       withdrawn for the forced REFsb
   * - ``ref_sb0_s1``
     - ``SB_MODE`` 0: REFab only, inside and outside windows, and at the cap
   * - ``ref_sr_s1``
     - self-refresh entry and exit of both ranks and of one rank in use, and
       an ``SR_REQ`` pulse that ends before the SRE
   * - ``ref_rfm_s1``
     - RFMsb requests raised at random against groups whose REFsb is due
       soon, each answered by a forced REFsb of that group
   * - ``ref_rfm_round_*``
     - forced rounds only, with RFMsb requests that fall two cycles after
       the REFsb covering their group, as ``sl_rh`` lowers them, at
       ``DEBIT_CAP`` 1 and 3 on one rank and at 1 on two ranks. A forced
       REFsb below the cap must follow a waiting RFMsb of a group that was
       due soon in the cycle before, so a REFsb forced by the stale soon bit
       of a round just paid fails. The test also fails unless at least 20
       rounds were paid with the last group's RFMsb still waiting
   * - ``ref_rfm_taken_*``
     - a stand-in for the scheduler's RFMsb, which takes a group's RFMsb
       while the group is not due soon and issues it 3 to 40 cycles later,
       holding every refresh until then and a REF of the group for tRFMsb
       after it. ``rfm_pend`` falls two cycles after the RFMsb, as ``sl_rh``
       lowers it. It runs at ``DEBIT_CAP`` 1 and 3 on one rank and at 1 on two
       ranks. A REFsb with the debit below 1 fails unless its group's RFMsb
       still waited two cycles before the done, and the checker's
       ``a_refsb_rfm_over`` fails a REFsb forced in place of an RFMsb that is
       kept after the RFMsb has gone. The test also fails unless at least 20
       RFMsb issue with the REFsb of their group forced in their place and at
       least 20 of those REFsb are withdrawn. The stand-in can take a further
       RFMsb in the cycle between two requests, so each REFsb ahead of a
       waiting group's own can wait for one. The bench's bound on that wait
       therefore counts the cycles held by every RFMsb taken during it, on
       top of 40 cycles for one already taken when the wait starts
   * - ``ref_reset_s1``
     - reset in the middle of a REFab, of a forced REFsb round and of
       self-refresh
   * - ``ref_overload_s1``
     - ``REFI`` 0, 1 and 5, faster than any scheduler serves: the debit
       saturating at 15 cycle by cycle, every group due soon while ``REFI`` is
       below tRFMsb, and the debit draining back under the cap afterwards,
       at most once one above it after reaching it
   * - ``ref_lower_cap_s1``
     - ``DEBIT_CAP`` lowered from 8 to 4 while refresh runs with the debit at
       7, at 31 phases of the timer. The debit may step one above the new cap
       once, when the drain reaches the cap just before a step, and never
       passes the cap after it has been below it. The test fails if no phase
       gives that step
   * - ``ref_random_*``
     - random timing sets, caps, floors, window lengths, modes, rank maps and
       stand-in speeds with edges, ``SR_REQ`` toggles, resets, ``ENABLE``
       and ``REF_CFG.EN`` drops and RFMsb requests
   * - ``ref_hold_*``
     - twelve repair holds on random ranks with frame edges: a drain of up to
       400 cycles or of 1,000 to 2,000 cycles, in which the rank gets only
       forced refresh and the longer drains can reach the cap, then a closing as
       long as half the room with no request to the rank; the test fails
       unless some drain saw a forced refresh

Row-hammer unit tests
---------------------

The testbench ``dv/unit/rh/tb_sl_rh.sv`` drives ``sl_rh`` alone. A scheduler
stand-in issues ACTs and PREs of host traffic, never an ACT to a held bank or
to a held aggressor row, and serves the unit's requests like the scheduler:
it takes an RFMsb or a victim row after a random delay, closes the banks,
issues the RFM with its done, or the victim ACT and, two to six cycles later,
its PRE with the done. A refresh stand-in issues REFsb and REFab at random
and toggles ``ref_soon``. The model keeps the activation counts and the
sixteen-entry tables from the specification, processes every issued command
in its cycle, and compares every cycle the holds, the aggressor rows, the RFMsb
request, ``rfm_pend``, ``mit_charge`` and ``BANK_MIT`` of a random bank. The
latencies it allows are those of the unit (hold two cycles after the command,
aggressor four, request three). Each test is in ``dv/unit/rh/tests.list``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``rh_single``, ``rh_double``
     - single-sided and double-sided hammering of one bank among random
       traffic, each victim refresh and its two victim rows
   * - ``rh_edge_rows``
     - aggressors at row 0 and at the last row of a 10-bit row map, each with
       one victim only
   * - ``rh_rows17``
     - twenty rows of one bank in turn trigger nothing, then one hot row among
       them does
   * - ``rh_b2b``
     - ACT, PRE and ACT to one bank in consecutive cycles, so the tracker
       forwards the word two and three cycles apart and an ACT right after
       a finished victim refresh
   * - ``rh_rfm_1``, ``rh_rfm_2``
     - RFMsb requests not forced and forced, held ACTs, REFsb and REFab
       lowering the counts, and no request while ``ref_soon`` is set
   * - ``rh_clear``
     - tables cleared every 161 cycles under hammering
   * - ``rh_reset``
     - reset twice in the middle of a victim refresh, then normal operation
   * - ``rh_saturate``
     - ``RAA_IMT`` at 1023 with no hold and a slow RFMsb, so the count of the
       hot bank stays at 1023 under further ACTs until the RFMsb
   * - ``rh_disabled``
     - ``RH_CFG0.EN`` at 0: no count, request or hold
   * - ``rh_toggle``
     - ``RH_CFG0.EN`` switched off and on at random under traffic, with
       victim refreshes finishing while it is off
   * - ``rh_random_*``
     - random thresholds, clear intervals, row maps, ACT spacing down to two
       cycles and stand-in delays, with everything above at once

Repair unit tests and proof
---------------------------

The testbench ``dv/unit/repair/tb_sl_repair.sv`` drives ``sl_repair`` alone and
plays the arbiter, the schedulers and ``sl_init`` around it. Its models keep the
row table, bank counts and device maps by the rules of the specification, and
the place of every logical line's data during a copy, against which the
redirect and lock rule is applied to the unit's registered outputs in every
cycle. ``repair_tracking_*`` and ``repair_forward`` check the row table,
victim choice, candidates and device failures under random and back-to-back
events, ``repair_refuse`` every refusal reason and the direct ``REP_SPARE``
write, ``repair_fifo`` the order, a full FIFO and the dropped request that
comes back, ``repair_spare*`` whole bank copies at three paces and grant rates
with every line's source, destination, lock and redirect, ``repair_ppr`` and
``repair_ppr_auto`` the PPR states with the debit refusal and the frame window,
``repair_len`` ``PPR_LEN``, and ``repair_reset`` a reset in the middle of a
copy. ``init_ppr_*`` in ``dv/unit/init`` check the PPR step walk of
``sl_init`` to the exact cycle. The proof ``repair/repair_redirect`` (k-induction,
k = 6, on ``sl_repair_copy`` at full width with five to seven row bits) shows
that a host request to a symbolic line is locked while the copy moves it and is
otherwise sent where its data is.

Soak test
---------

``top_soak`` runs every feature at once under constrained-random traffic,
checked by the reference model, the device models and every bound checker.
``make soak`` runs it on the first ``SOAK_SEEDS`` seeds (20 by default) of
``dv/tests/soak.list``, and three of them are also in ``dv/tests/top.list``.
Each seed picks its settings and its order of events.

* Six ports of random bursts (INCR, WRAP and FIXED, narrow and partial) over
  64 rows of both ranks, with back-pressure, most bursts keeping the port's
  previous ID. Two hammer readers, on the best-effort ports 4 and 5, read two
  rows of one bank of each subchannel in turn, rows that nothing else writes.
  They read in spells a few thousand cycles apart. A spell goes on until each
  row has had ``M + ceil(N/17) + 2`` ACTs within one table clear interval and
  the bank at least ``RAA_MMT``, where N counts every ACT to the bank in that
  interval. By the undercount bound of the tracker's guarantee both rows have
  then become aggressors, whatever the seed's thresholds. A clear or a reset
  starts the count again, and a spell that has not finished after three clear
  intervals, or whose rows a firewall commit shuts out, is cut short. During a
  spell the hammer port's own random traffic writes only and every random port
  keeps at most two bursts outstanding, because a full read queue would slow
  the hammer below the rate that the shortest interval (``REFW_MULT`` 4)
  needs.
* Refresh with frame windows of 200 to 2,500 cycles every 6,000 to 20,000
  cycles, ``DEBIT_CAP`` 1 or 2, ``PULLIN`` 0 to 4, and ``SB_MODE`` 0 in one
  seed in five. Row-hammer control with ``RAA_IMT`` 12 to 32, ``RAA_MMT``
  three times that, ``MG_THRESH`` 16 to 40 and ``REFW_MULT`` 4 to 8. The
  device model holds every row to ``2N/17 + 2M``, the rule of the
  specification.
* The patrol scrubber with write-back, at an interval of 20 to 200 cycles,
  and a random ``IRQ_MASK``.
* One control event at a time, 300 to 2,500 cycles apart, the first four
  one of each kind: a firewall commit on a random port (window 0 opens the
  whole range in 85% of them), a QoS commit of random weights and rates or of
  the reset settings, a self-refresh entry and exit, and a change of the fault
  mode of one subchannel. A subchannel is in one mode at a time: clean, a
  killed device, single-device faults on 32 lines with double-device faults
  on hammer lines for their next read (which the retry reads clean), or a
  misroute of row bit 0, which is taken out again after 1,000 to 4,000
  cycles. Faults change only with the traffic held and the block idle, where
  the reliability registers and the error log are compared with the model.
* One reset under traffic once past the middle of the run, followed by boot.

At the end every hammer line and 256 random lines are read back, and the
reliability registers, the bank counters and the port counters are compared.
The test fails if a kind of control event, a reset, a victim refresh or an
RFMsb never happened. Every spell is printed with its ACT counts and its
outcome.

Coverage
--------

``make coverage`` measures line, branch and functional coverage of the RTL
under Verilator. The top-level testbench is built once with line and user
coverage and every unit bench on a build of its own with the same options, so
the covergroups that a bench binds to its unit count as well. Each
test of ``dv/tests/top.list`` and of the unit lists runs on its build and
writes its own coverage file, and ``dv/coverage/run.sh`` merges them with
``verilator_coverage``, so no figure is merged by hand. The report
(``dv/coverage/report.py``) gives line and branch coverage by unit, counting
the statement lines of ``if``, ``else`` and ``case`` arms as lines, and the
hits of every functional bin. The RAM bench is the one bench left out: it
builds the macro model and the behavioural RAM as two libraries of one
module, which Verilator cannot, so it runs only under the simulator and the
RAM wrapper is counted from the top level.

Every unit must reach 95% of its lines and 90% of its branches, and every
functional bin must be hit. A point that no test can reach is waived in
``dv/coverage/waivers.txt`` with the reason, and leaves the figures. A
waived point that is hit or no longer exists fails the report, and so do a
failing test, a missing coverage file and a unit without points.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Sampled in
     - Bins
   * - ``cg_port``
     - ``sl_port_cov``, bound to each port
     - AR and AW burst types, lengths 1, 2 to 15 and 16 or more, narrow
       transfers and DECERR, a firewall commit under back-pressure, a line
       returned ahead of 1, 2 to 3 and 4 or more older ones, each crossed
       with the port
   * - ``cg_qos``
     - ``sl_qos_cov``
     - ports held back in the cycle a QoS commit takes effect: none, one,
       two or more
   * - ``cg_sched``
     - ``sl_sched_cov``, each subchannel
     - queues full, drain starts and ends, aged reads and writes, row hit,
       miss and conflict of reads and writes, forwarding while draining, RFM
       on streaming hits, a streaming uncorrectable first read and its retry,
       a poisoned write, each crossed with the subchannel
   * - ``cg_ecc``
     - ``sl_sched_cov``, each subchannel
     - decode outcome (clean, corrected by each of the ten devices,
       misaddressed, uncorrectable) crossed with the source (host read,
       retry, scrub)
   * - ``cg_ref``
     - ``sl_ref_cov``, each subchannel
     - forced REFab and REFsb at the cap, REFsb ahead of an RFM, window and
       pulled-in REFab, postponed REFab and REFsb, the cap reached at a frame
       start, each crossed with the subchannel
   * - ``cg_rh``
     - ``sl_rh_cov``, each subchannel
     - RFMsb at IMT and at MMT, victim rows below and above, aggressors on
       the first and last row, each crossed with the subchannel
   * - ``cg_repair_req``, ``cg_repair_refuse``, ``cg_repair_state``,
       ``cg_repair_window``, ``cg_repair_event``
     - ``sl_repair_cov``, bound to the repair unit
     - each request kind from each source (software PPR and sparing,
       automatic PPR, automatic sparing), each refusal reason including the
       debit refusal after the copy back, entry to each state of a PPR and to
       the sparing copy, the copy window at 1, 2, 3 and 4 lines, a software
       and an automatic request dropped at a full FIFO, a device failure
   * - ``cg_copy_write``
     - ``sl_repair_cov``, bound to each scheduler
     - a copy write placed at the copy read's decode, at its forward, at a
       forward that waited a cycle for a decode, and a poisoned copy write
   * - ``cg_dfi``
     - ``sl_tb_dfi_cov``, each DFI port
     - every command the scheduler and the init sequencer issue, crossed
       with the rank and the subchannel
   * - ``cg_r_stall``
     - ``sl_tb_axi_cov``
     - each port with its R channel stalled for 32 cycles while another
       port moves data

CI runs a part of ``make coverage`` that ``dv/coverage/ci_part.txt``
defines: every unit bench and the top-level tests of
``dv/tests/coverage_ci.list``: ``top_boot``, ``top_seq_rw`` and every
``top_cover_*`` test except ``top_cover_init_preab_ranks``, which runs only in
the whole list. It is judged on its own against 95% of lines and 90% of branches in
every unit, and on the bins that it reaches alone: the decode outcomes and
sources of ``cg_ecc``, every port of ``cg_r_stall`` and ``cg_port``, the
rank and subchannel bins of ``cg_dfi``, ``cg_rh`` and ``cg_sched``, and
every bin of the repair unit's groups and of ``cg_copy_write``, which the
repair and scheduler benches reach. A figure
below its target fails CI, and so does a stale waiver. The other bins are
judged only by the whole run.

The ``top_cover_*`` tests of ``dv/tests/top.list`` are written for points
that the other tests miss.

.. list-table::
   :header-rows: 1

   * - Test
     - What it reaches
   * - ``top_cover_ecc_devices``
     - a corrected error of every device on a first read of both
       subchannels and on the retry of a read whose first decode was
       uncorrectable
   * - ``top_cover_rh_edge_rows``, ``top_cover_rh_write_rows``
     - aggressors on the first and the last row of a bank, whose outer
       victims do not exist, with reads alone and with writes
   * - ``top_cover_rh_no_victims``
     - a map of one row, where every aggressor has no victim to refresh
   * - ``top_cover_init_ranks``
     - init steps aimed at one rank each
   * - ``top_cover_init_preab_ranks``
     - a PREab step aimed at each rank alone, which only the init table can
       give, because the scheduler closes banks one at a time
   * - ``top_cover_decerr_ports``, ``top_cover_r_stall_ports``
     - DECERR on every port, and every port holding its R channel while
       another reads and writes
   * - ``top_cover_map_all_rows``
     - the widest map, 18 row bits, up to its highest rows
   * - ``top_cover_scrub_outcomes``
     - one scrub pass that meets a corrected error of every device, an
       uncorrectable and a misaddressed line on both subchannels

The ``top_bins_*`` tests aim at the postponed REFab of ``cg_ref``, the RFMsb
at MMT of ``cg_rh`` and the full read queue of ``cg_sched``, on both
subchannels. Each also checks at the ports what its bin stands for, and the
device model checks every command's timing and every read's data.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``top_bins_postponed_refab``
     - ``SB_MODE`` 0, ``DEBIT_CAP`` 8 and ``REFI`` 400. Streaming row hits
       to rank 0 of both subchannels for six intervals hold its postponable
       REFab back, so the debit climbs without reaching the cap, and the
       idle rank then catches up.
     - at most three REFab of rank 0 in the last five intervals of the
       reads; afterwards at least two REFab of rank 0, each at least tRFC1
       and at most tRFC1 + 100 cycles after the one before; no REFsb;
       preloaded lines of rank 0 read back
   * - ``top_bins_rfm_at_mmt``
     - ``RAA_IMT`` 4 and ``RAA_MMT`` 12. Streaming row misses to the eight
       banks of rank 0, bank address 0 keep a streaming read to that set
       queued, so its RFMsb is not issued until it is forced. ``STREAM_CAP``
       is raised to 2000, because this load is far above the streaming load
       of the latency bound.
     - an RFMsb of the set in each subchannel whose bank's activation count,
       as the device model counts it, is at ``RAA_MMT``; no ACT to the set
       within tRFMsb of it, and ACTs to the set after it; no ACT to a bank
       at ``RAA_MMT``; every streaming read OKAY; ``BANK_ACT`` and
       ``BANK_MIT`` against the DFI
   * - ``top_bins_rq_full``
     - every port best-effort with no read guarantee and ``BE_RD_CAP`` 64.
       Ports 2 to 5 read 96 rows of one bank, one subchannel after the
       other, much faster than the bank serves them.
     - at least 64 lines accepted at the ports ahead of their RD; every
       line's data and OKAY response; one RD per line
   * - ``top_bins_rq_one_port``
     - the settings of ``top_bins_rq_full``, with port 5 alone reading 48
       rows of one bank
     - at least 40 of its lines accepted ahead of their RD, since a
       saturated port can hold its ``RQ_LIMIT`` of 64

Counting from reset
~~~~~~~~~~~~~~~~~~~

Coverage counts from the end of the first reset. Before it the device has no
defined state, and the specification defines its behaviour only from reset on.
The coverage build starts every register at a random value of the test's seed,
so in the cycles before the first reset edge a state register can hold a value
that the logic never gives it, and a state case then takes its default. Such a
hit says nothing about the design, yet it would fail the waiver of that default
on some seeds and not on others.

The coverage build binds ``sl_cov_reset_start`` (in ``dv/coverage``) to the top
level and to every unit that a bench tests alone. At every falling clock edge
while its reset is low, it clears every count of the model through Verilator's
coverage API, from a DPI call. The first release of any bound reset stops the
clearing for the rest of the test, so a point reached after that release always
counts and still fails its waiver. In the top level the counts start at the
release of ``rst_n``, and because each unit takes its reset through a register,
the units' last reset edge is counted too. A bench that releases its unit's
reset just after a rising edge keeps that last reset edge as well. A reset later
in a test is counted in full. The hook is compiled into the coverage builds
alone, so the simulator's runs are unchanged. Each test's log gives the time
from which its counts start, for example ``coverage counted from time 6350,
after 2 cleared edges of the first reset``.

No test checks the hook itself. Each test's log shows where its counts
start, and a waived point that a test reaches after the first reset still
fails its waiver.

The rule has a cost. Verilator counts some points once, when the model settles
at time zero, and never again: the statement lines of a combinational block
whose statements it splits, and the arms of a conditional operator with a
constant condition. The block of ``sl_ras_log`` that builds ``info_word``, for
example, follows every new log head, yet without the hook only its settle at
time zero is counted. Under the rule these points read as not hit. In CI's
part they are the lines of that block, of the room difference of ``sl_ref``
(the combinational block that works out ``room_ahead`` and ``room_left``) and
of the ``below`` function of ``sl_csr``, and constant conditional branches of
``sl_sched_age_pick``, ``sl_sched_rq`` and ``sl_sched_wq``. They are not
waived, and every unit reaches its target without them. The README
(Measured results, Coverage) gives the figures of CI's part and of the
complete run.

Run time
~~~~~~~~

The top-level model dominates the build. Verilator translates it on one
thread, and the C++ compile then scales with ``VERILATOR_JOBS``. At ``-O1``
the compile takes several times the processor time of ``-O0``, but the
code runs far faster, and the top-level tests are the long ones, so the
whole list builds the top level at ``-O1``. CI's part, whose few top-level
tests are short, builds it at ``-O0``. The 14 unit builds (``COV_UNITS`` in
the Makefile) run one after another beside the top level, at ``-O0`` with
one compile job each.

The whole run is started with six cores:

.. code-block:: sh

   nice -n 10 make coverage JOBS=6 VERILATOR_JOBS=5

The top-level compile then takes five jobs and the unit builds the sixth, and
the tests run six at a time once both builds are done. The report gives the
build and test wall times of its own run, with the ten slowest tests.

Results
~~~~~~~

The results of ``make coverage`` and of CI's part, with the tests that failed
on the coverage build, are given in the README (Measured results, Coverage).
CI's part runs the unit benches of ``COV_UNITS`` and the tests of
``dv/tests/coverage_ci.list``. The whole run adds the rest of
``dv/tests/top.list``, among them the ``top_bins_*`` tests and
``top_cover_init_preab_ranks``, which aim at bins that the other tests
miss.

The coverage build keeps every covergroup handle as a member of its module
through ``dv/coverage/coverage.vlt``. Without it Verilator makes a handle
whose sample calls are all optimized away a local of the constructor and
frees the group while the coverage file still counts its bins.
``dv/coverage/check_groups.py`` fails the run when a covergroup is freed.

``top_stream_latency_copy`` is not listed among the known issues. The README
(Measured results) gives its figure.

Formal proofs
-------------

The rules that the tests only sample are proved with SymbiYosys on the RTL
(``make formal``). Each proof is a wrapper ``dv/formal/UNIT/NAME.sv`` around
one unit and a ``NAME.sby`` beside it. The wrapper holds the properties and the
shadow state they need, because the proof front end takes only immediate
assertions and a clocked ``assert property`` of one expression. Settings that
the proof leaves symbolic are registers with an unknown first value that hold
it, and everything else at the unit's inputs is free unless an assumption of
the wrapper names it. ``dv/formal/run.sh`` runs every ``.sby`` below
``dv/formal``, two at a time within 600 seconds each (``FORMAL_JOBS``,
``FORMAL_BUDGET``), and passes a proof only when sby ends in PASS in prove
mode. A time-out, an error or a missing tool is a failure. Where the induction
did not close, the ``.sby`` is in bmc mode and the run is a bounded check. It
prints ``BOUNDED`` with its depth when no counterexample is found, counts
neither as passed nor as failed, and is never reported as proved. Its missing
induction is listed in ``dv/known_issues.list``.

Every property of the proofs is also a concurrent assertion in its unit's
bound checker, so it runs in the unit bench and in every top-level test, with
one exception given below. The table gives the assertions.

.. list-table::
   :header-rows: 1

   * - proof
     - checker and assertions
   * - ``port/port_border``, ``port/port_rorder``
     - ``sl_port_chk``: ``a_b_order``, ``a_b_decerr``, ``a_r_order``,
       ``a_r_decerr``
   * - ``port/port_rready``
     - ``sl_port_chk``: ``a_rd_own_room``, the single-run form of the
       two-copy proof
   * - ``bank/bank_timing``
     - ``sl_bank_chk``: ``a_act_after_act``, ``a_act_after_pre``,
       ``a_act_after_act_l``, ``a_act_after_act_s``, ``a_act_faw``,
       ``a_rd_after_act``, ``a_rd_after_rd_l``, ``a_rd_after_rd_s``,
       ``a_rd_after_wr_l``, ``a_rd_after_wr_s``, ``a_wr_after_act``,
       ``a_wr_after_wr_l``, ``a_wr_after_wr_s``, ``a_pre_after_act``,
       ``a_pre_after_rd``, ``a_pre_after_wr``, ``a_ref_after_pre``,
       ``a_cmd_after_refab``, ``a_cmd_after_srx``, ``a_cmd_after_refsb``,
       ``a_cmd_after_rfmsb``, ``a_cmd_in_self_refresh``
   * - ``port/port_rbuf``
     - ``sl_port_chk``: ``a_rbuf_bound``, ``a_slot_reuse``,
       ``a_slot_unused``, ``a_read_filled``, ``a_free_landed``
   * - ``ecc/ecc_syndrome``, ``ecc/ecc_decode``, ``ecc/ecc_pipeline``
     - ``sl_ecc_chk``: ``a_dec_code``, ``a_dec_valid``, ``a_dec_unchanged``,
       ``a_dec_one_device``
   * - ``qos/qos_commit``, ``qos/qos_rr``
     - ``sl_qos_chk``: ``a_set_on_commit``, ``a_commit_at_wrap``,
       ``a_stream_slot``, ``a_granted_within``, ``a_rr_pointer``,
       ``a_pick_onehot``, ``a_hold_count``, ``a_hold_no_candidate``,
       ``a_hold_not_urgent``, ``a_hold_no_pick``, ``a_credit_bound``
   * - ``ref/ref_forced``, ``ref/ref_cap``
     - ``sl_ref_chk``: ``a_forced_at_cap``, ``a_debit0_cap``,
       ``a_debit1_cap``
   * - ``rh/rh_raa``
     - ``sl_rh_chk``: ``a_act_count``, ``a_count_held``, ``a_rfm_forced``,
       ``a_rfm_force``
   * - ``sched/sched_token``, ``sched/sched_order``
     - ``sl_sched_chk``: ``a_rtn_once``, ``a_idle_empty``,
       ``a_write_placed``, ``a_write_entry``, ``a_write_kept``,
       ``a_wr_pending``, ``a_fwd_pending``, ``a_rd_after_wr``
   * - ``sched/sched_agecap``
     - ``sl_sched_chk``: ``a_urgent_bound``, with its bound worked out from
       the programmed timing set
   * - ``repair/repair_redirect``
     - ``sl_repair_chk``: ``a_offer_pointer``, ``a_pointer_step``,
       ``a_pointer_hold``, ``a_moving_locked``, ``a_lock_line``,
       ``a_lock_below``, and ``sl_repair_grant_chk`` (bound to ``sl_qos``):
       ``a_not_locked``, ``a_redirect``

The ECC assertion works out the syndromes of each read line from the code
itself and expects a correction only where every erroneous codeword shows a
single error at one device, and a misaddressed line only where all eight
show the same single error at one virtual symbol. Other patterns are left to
the decoder. The debit bound of ``ref_cap`` holds only under the proof's
assumption, which is its condition in the checker: it stands down until reset
once a forced request has waited so long that tREFI no longer covers eight
times the wait plus 32 cycles. A hold for a repair sequence does not stand
it down. After a new setting the check of each rank waits until its debit is
at or under the cap, and a debit that comes down to the cap from above may
take one step past it until it has been below it. The unit bench of ``sl_ref`` answers forced requests within 3 to 3 +
``close_max`` cycles, so there it is armed only where tREFI is long enough.

The bank checker keeps the proof's shadow for every bank at once. Each bank
has the age of its last ACT, PRE, RD and WR, each bank group the ages of ACT,
RD and WR to itself and to the other groups of its rank, each refresh group
(rank and bank address) those of REFsb and RFMsb, and each rank those of
REFab and SRX, its last four ACTs and its self-refresh state. A PREab counts
as a PRE to every bank of its rank, and a REF or RFM as a refresh of every
bank it covers. One assertion per rule family checks every bank that a
command of the cycle reaches against the timing registers of that cycle,
with the proof's rules and the same command sets: a RD is spaced from RD by
tCCD_S/L and from WR by tWTR_S/L, a WR from WR by tCCD_S and tCCD_L_WR, and
refresh, SRX and self-refresh block the commands of their banks. The checker
also counts the command of the previous cycle, which the proof assumes and
the scheduler's drop rules keep, so it is the stricter of the two. The
spacing of a RD and a WR on the data bus (tRTW) is not among the proof's
rules and is not asserted here.

No test of the repository plants a fault in ``sl_bank``, so that these
assertions fail on their own rules is not shown by any kept run. The device
model checks the same spacings in every top-level test.

The one exception is the two-copy property of ``port_rready``, which no
single simulation can state.

Some proofs run at reduced sizes, set on the ``read_slang`` line of the
``.sby`` through the guarded macros of ``rtl/sl_defs.vh``. The logic of those
units is written for any width and count, so the reduced build has the same
structure with fewer copies and shorter counters.

Port and scheduler proofs
~~~~~~~~~~~~~~~~~~~~~~~~~

The port proofs follow one burst (the AR or AW handshake that a free input
picks) or one symbolic return slot. Their wrappers also assert the invariants
that let the induction close: where the chosen burst sits among the bursts in
flight, that the working firewall windows equal the model's copy, and how the
return-buffer pointers, the pending frees and the WRAP walker relate. The
firewall verdict comes from a reference model of the windows and the address
range (``dv/formal/port/port_fw_model.sv``) written from the specification.
The return buffer is proved at 16 lines, not 8, because a WRAP burst can hold
8 lines. At 8 lines the induction counterexample starts the walker's next
burst on a slot whose free is still pending, which cannot happen when the
buffer is larger than one WRAP burst. Whether that state is reachable at 8
lines is not checked. The port has one read burst
record per return slot, so these proofs also run with 16 records.

The scheduler proofs drive ``sl_sched`` with reads and writes to two banks, two
rows and two columns, keep to the arbiter's queue credits and return every
RD's decode in issue order, with no two decodes in consecutive cycles. The
return crossbar holds a line back for at most one cycle. Refresh, RFM and
victim refresh are tied off.

The three wrappers share ``sched_inv.svh``, whose assertions tie the
followed requests to the scheduler's state: the credit counts equal the
valid entries and the releases in flight, every decode-queue slot names a
distinct issued read entry or merge read (and their count matches), the
return stage never holds more than two lines, every slot of the WR timing
queue names a distinct entry whose WR issued and whose data is due in order
within WL - 2 cycles, the registered column picks name entries that can
still issue, the age orders are transitive, and writes to one line keep one
tail, issue in arrival order and each wait on the youngest older pending one.
``sched_token`` also places the followed read in exactly one of its read
entry, the return head and the skid, and ``sched_order`` ties the followed
write and read to their entries and to the writes queued after the write.

With these invariants the induction step of ``sched_token`` and
``sched_order`` is still not decided (a known issue), so both run as bounded
checks at depth 10.

``sched_agecap`` is set up so that its bounded check passes the bound it
checks. Every command is legal, ``STREAM_CAP`` is 0 (which acts as 1) and the
timing values are the smallest the registers take (``CCD_S`` and ``RTR`` 2,
``WL`` 3, every other value 1), with the rest of the configuration at reset.
The wrapper adds up the bound from those values with the terms of the worst
case in the streaming-latency section of the interface specification that
follow the urgency, without the maintenance terms. The pick needs two cycles
from one command of a read to its next, which tRP and tRCD cover at the reset
values, so each timing term counts at least 2 here, and the ACT window at
least the one cycle that an ACT of another request to the rank costs:

.. list-table::
   :header-rows: 1

   * - Term
     - Formula
     - Cycles
   * - WR or merge read picked before the urgency
     - 1
     - 1
   * - Write recovery and precharge
     - ``WR + RP``, each at least 2
     - 4
   * - ACT window
     - ``FAW - 3 x RRD_S``, at least 1
     - 1
   * - ACT to RD
     - ``RCD``, at least 2
     - 2
   * - Older urgent reads and another request's column command
     - ``2 x RTR + (RTR - 1)`` (no REF offer, maintenance is tied off)
     - 5
   * - Total
     -
     - 13

A read turns urgent one cycle after it enters the queue, so the assertion
can first fail 18 cycles into the check (reset, insert, entry, urgency and 14
counted cycles), and the check runs to depth 19, one cycle past it. Depth 20
is not the committed depth, because its run time is too close to the budget
that CI gives each proof. The README (Measured results, Formal proofs) gives
the result and its time, and the known issues list a time-out of this check
on a loaded machine.

``sched_agecap_trace`` replays in the unit testbench the case of row 43 of
the design review, which a 10-cycle bound without the pick's two cycles, the
ACT window or the column command of another request does not cover: two
streaming reads to row 1 of bank 1, urgent from the cycle after they enter
the queue, while a merge read to bank 1 picked before the urgency issues,
then a PRE and an ACT of a write to bank 0 and a merge read to bank 0 take
the cycles in which the pick has no command of the urgent reads ready. The
followed read's RD comes after 11 counted cycles.

The environment keeps to the cases that the table counts. The streaming reads
to a bank all read one row (a symbolic one), and at most three streaming
reads wait for their RD at a time, so no more than two older urgent reads
stand in front. Without these two assumptions the check fails at 16 cycles,
on a trace that starts with an older urgent read to another row of the
read's bank, a case the specification lists as exceeding the sum, and ends
with four urgent streaming reads waiting. That trace is not analysed
further.

No test of the repository plants a fault in the scheduler, so that this
check can fail on its own property is not shown by any kept run.

A write allocated in the cycle of its predecessor's WR could keep that
predecessor and wait for a later write to the same entry. The scheduler
clears such a predecessor, and the invariant that every predecessor is
pending is part of the bounded checks.

The bound checkers ``sl_port_chk`` and ``sl_sched_chk`` carry the same rules in
every simulation, in the form one run can check: R and B order with ID, length
and firewall verdict, slot allocation, fill and free, a line request offered
whenever the port's own buffer has room, reads returned once and none left at
idle, WRs only of pending entries and the same-line order. The age-cap bound
is ``a_urgent_bound`` of ``sl_sched_chk``: the oldest urgent streaming read
issues its RD within the terms of the worst case from the urgency on with
maintenance included, worked out from the programmed timing set with no term
below its reset value (135 counted cycles at reset, 203 with ``RFCSB`` 120),
which is the form of the bound that
holds with the DRAM timing and maintenance of a simulation.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Sizes
     - Engine
     - k or depth
     - Result
   * - ``port/port_border``
     - B responses leave in AW order with their own ID, and B is DECERR
       exactly when the burst is outside every enabled write window or out of
       range.
     - return buffer 16, ID 2 bits, read side idle, ``RESERVE`` 0 (the
       reserve part of the range is checked by ``port_reserve_*`` and the
       port checker, not by a proof)
     - smtbmc bitwuzla
     - k = 8
     - proved
   * - ``port/port_rorder``
     - R bursts leave in AR order with their own ID and length, whatever the
       order in which lines return, and every beat is DECERR exactly when the
       burst is outside every enabled read window or out of range.
     - return buffer 16, ID 2 bits, write side idle, ``RESERVE`` 0
     - smtbmc bitwuzla
     - k = 8
     - proved
   * - ``port/port_rready``
     - Two copies of the port that differ only in R ready make the same line
       requests and the same AR, AW, W and B handshakes until the return
       buffer or the burst records of one of them fill up.
     - return buffer 16, ID 1 bit, two copies
     - smtbmc bitwuzla
     - k = 4
     - proved
   * - ``port/port_rbuf``
     - A read line request takes only a free return slot, a slot is read and
       freed only after its line has landed, and the buffer never holds more
       than its lines.
     - return buffer 16, ID 1 bit, write side idle
     - smtbmc bitwuzla
     - k = 8
     - proved
   * - ``sched/sched_token``
     - A host read returns exactly once for its port and slot, nothing is in
       flight when the scheduler reports idle, and a write stays in a pending
       entry of its line until that entry's WR.
     - read queue 8, write queue 4, tag 4 bits
     - smtbmc yices
     - depth 10
     - bounded, no counterexample (known issue)
   * - ``sched/sched_order``
     - A read that arrives while a write to its line is queued is forwarded
       from that write or a younger entry of the line, or its RD issues after
       the write's WR.
     - read queue 8, write queue 4, tag 4 bits
     - smtbmc yices
     - depth 10
     - bounded, no counterexample (known issue)
   * - ``sched/sched_agecap``
     - An urgent streaming read issues its RD within 13 cycles, the terms of
       the worst case in the streaming-latency section of the interface
       specification that follow the urgency without maintenance, summed by
       the wrapper from its configuration (above), with every command legal,
       ``STREAM_CAP`` 0, the smallest timing values, one row per bank for
       streaming reads and at most three streaming reads waiting.
     - read queue 8, write queue 4, tag 4 bits
     - abc bmc3
     - depth 19, one cycle past the 18 a counterexample needs
     - bounded, no counterexample; induction open (known issue)

ECC, refresh, row-hammer, bank, QoS and repair proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Sizes
     - Engine
     - k or depth
     - Result
   * - ``bank/bank_timing``
     - Every ACT, RD, WR, PRE, REF and RFM to a symbolic bank that the
       legality vectors allow keeps tRCD, tRP, tRAS, tRC, tCCD_S/L,
       tCCD_L_WR, tRRD_S/L, tFAW, tWTR_S/L, tRTP, tWR, tRFC1, tXS, tRFCsb and
       tRFMsb against the shadow age of every earlier command. Commands to
       the other banks are free. A spacing to the command of the previous
       cycle is the scheduler's and is assumed.
     - 3-bit counters, 16 banks
     - smtbmc yices
     - k = 12
     - proved
   * - ``ecc/ecc_syndrome``
     - A line with symbolic data, fold address and a read gap of 0 or 1
       cycle before each half, written by the encoder and read back clean,
       with one failed device (any value per codeword) or with one wrong
       virtual symbol, gives in every codeword the syndromes of the error
       alone.
     - full
     - smtbmc yices after abc collapses the check to BDDs
     - k = 11
     - proved
   * - ``ecc/ecc_decode``
     - With those syndromes in the syndrome registers, the locator finds the
       position of every codeword with a non-zero syndrome, and with those in
       the slot registers the decision and correction logic give the result,
       the reported position and the corrected symbols.
     - full
     - smtbmc bitwuzla
     - k = 1
     - proved
   * - ``ecc/ecc_pipeline``
     - With the syndrome, locator and decision logic cut and set to the
       values the two proofs above show: a clean line returns OK, a failed
       device is corrected and the data returned with its position and
       codeword mask, a wrong virtual symbol is MISADDR with nothing
       corrected, the encoder's output register holds its lanes, and the
       result leaves exactly three cycles after the second half with its tag
       and fold address.
     - full
     - smtbmc bitwuzla
     - k = 11
     - proved
   * - ``qos/qos_commit``
     - The slot table, weights, classes, scrub and copy weights and frame
       length in force are those of the last acknowledged commit, a commit
       is acknowledged only at the last slot of the frame, the queue flags
       switch with it, and a streaming slot whose owner is eligible goes to
       that owner, so best effort gets it only when the owner is not. The
       copy reads and the repair unit's lock and redirect state are free
       inputs.
     - full
     - smtbmc yices
     - k = 3
     - proved
   * - ``qos/qos_rr``
     - The weighted round robin alone (``sl_qos_wrr``), with eligibility,
       blocking, urgency, decisions, weights and commits free: a pick goes to
       one eligible requester, a requester that stays eligible with credit
       left loses at most seven decisions in a row, carried credit stays
       within three times its weight, a held round ends after at most 1023
       decisions, no round is held while an eligible requester has credit or
       is urgent, and a held round picks nothing.
     - full
     - smtbmc yices
     - k = 4
     - proved
   * - ``ref/ref_forced``
     - A rank that refreshes with its debit at the cap for three cycles
       without a done has had a forced request offered in one of the last
       two (the gap is a forced REFab that no longer fits giving way to the
       forced REFsb).
     - 8-bit timers
     - smtbmc yices
     - k = 8
     - proved
   * - ``ref/ref_cap``
     - The debit never passes its cap while the scheduler answers every
       forced request within a symbolic latency that tREFI covers eight
       times.
     - 8-bit timers
     - abc bmc3 (abc pdr undecided)
     - depth 70, two of the shortest tREFI
     - bounded, no counterexample (known issue)
   * - ``rh/rh_raa``
     - Against a shadow count per bank kept from the issue bus: the ACTs of a
       bank are held exactly while its count is at or above ``RAA_MMT``, and
       a group at the MMT gets the forced RFM unless ``ref_soon``, a REF, RFM
       or done of the last two cycles holds requests off.
     - full
     - smtbmc bitwuzla
     - k = 4
     - proved
   * - ``repair/repair_redirect``
     - One copy of ``sl_repair_copy`` (a row to its staging row or a staging
       row back, or a spared bank), with its parameters and a watched line
       symbolic, grants and the placement of copy writes of lines in flight
       free: a host request to the watched line is locked exactly while the
       copy moves it, and otherwise goes where its data is, the destination
       once the copy pointer has passed the line and the source before. The
       copy offers the line at its pointer on a free lock slot, and every
       lock names a distinct line of the copy below the pointer.
     - full width, a map of five to seven row bits with a reserve
     - smtbmc yices
     - k = 6
     - proved

The README (Measured results, Formal proofs) gives the results of ``make
formal`` with the run times of the bounded checks. ``ref_cap`` runs on abc
bmc3, which reaches depth 70 far sooner than smtbmc.

``ref_cap`` is bounded at 70 cycles. The debit rises by one per tREFI and the
assumptions allow a tREFI of 33 cycles at the least, so 70 cycles hold two of
the shortest tREFI after reset, which is what the debit needs to pass the
smallest cap (1). A larger cap or tREFI takes longer to pass and is not
reached.

The ECC proofs are split into three stages, because the check symbols cancel
only through long chains of exclusive-ors that the SAT solvers behind smtbmc
do not get through in time. In ``ecc_syndrome`` the check of the syndromes on
the read port is one combinational cone from the symbolic line to the
comparison, and abc collapses it to BDDs before the proof, which cancels the
data and address terms exactly. ``ecc_decode`` checks the locator and the
decision and correction logic, each as an implication over its own
registers. ``ecc_pipeline`` cuts those three blocks of logic, gives them the
values the stage proofs show in the cycles where their inputs are valid, and
follows the registers to the outputs.

The bank proof tracks one symbolic bank with its rank, bank group and
same-bank group, so it holds for every bank. Its shadow keeps, per kind of
command, the cycles since the last one that constrains the target, and the
last five ACTs of the rank for tFAW. A legality vector shown in cycle *t*
counts the commands up to *t-1* and rules a command in *t+1*, so a spacing to
the command of the previous cycle, and for tFAW an ACT of the previous cycle,
is the scheduler's to keep and is assumed. Nothing issues in the cycle after
reset, where every vector was 0, and no refresh reaches a rank in
self-refresh, where the rank vector stands for SRX.

Mutant miters
~~~~~~~~~~~~~

A mutant that survives its test and cannot be killed by a test at the
unit's ports is proved unobservable by a miter (``dv/mutants/miter/ID.sv``
and ``ID.sby``, listed in ``dv/mutants/miter.list``). ``dv/mutants/miter.sh``
copies the unit's files to ``build/``, applies the mutant to the copy and
renames its module, and the miter drives both with the same inputs and
asserts that every output is equal whenever its valid bit is set. The lemma
that closes the induction is the state of both copies being equal, with the
mutated register allowed to differ only where its valid bit is low. Both
copies start from the same state. ``make mutants-prove`` runs the miters with
the eqy proof, and the mutant run of ``make ci`` reports a survivor whose
miter passes as PROVED.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Change
     - Sizes
     - Engine
   * - M29
     - reset value of ``req_rank_reg`` in ``sl_ref``. The scheduler answers
       only a request offered in the cycle before, which is assumed.
     - full
     - smtbmc yices, k = 4 (``dv/mutants/miter.sh M29``)
   * - M31
     - reset value of ``e_ab_reg`` in ``sl_rh``
     - 16 banks, tracker tables of 2 entries
     - smtbmc bitwuzla, k = 3 (``dv/mutants/miter.sh M31``)
