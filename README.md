# Slamet-DDRC

Release 1.5: release 1.4 with a best-effort read's wait under a write stream to
its bank mended, the synthesis slack repaired, and the scheduler and row-hammer
control laid out and signed off again. Reads and writes are now ordered against
each other: an aged read's PRE waits only for older write hits, an aged write's
also for older aged reads' hits, younger writes keep their WR, merge read and ACT
off a bank whose older aged read needs its PRE or ACT, and a best-effort read
left waiting by a drain holds the next one until its RD unless a write is starved
or an older aged write waits on its bank (design review row 94). Row-hammer
control sends the victim-refresh bank also as a one-hot, and `make syn` gives
+64.5 ps worst with no negative endpoint, against -32.4 ps on release 1.4 and
-21.5 ps on release 1.2 (the +150 ps target stays missed, row 93). Requests that
are neither urgent reads nor retries still have no bound where urgent reads wait
on their bank without a break (row 92, see Known issues), and the layout of the
top with the units as blocks does not complete, so the paths between units are
timed by synthesis only. The tests of aged reads beside write streams count
their own checks and fail when their case was not built, and CI runs one
simulator thread a test, so that `make ci` finishes in 45 minutes, and counts a crash,
a lost test, an unlisted bounded check or a waived mutant as no pass.

Slamet-DDRC is a six-port DDR5-3200 RDIMM memory controller for one channel of two
40-bit subchannels, written in Verilog-2005 with SystemVerilog checkers bound to it.
It runs on one 400 MHz clock (a 1:4 ratio to the 1600 MHz DRAM clock) and talks to
the PHY through a DFI-style command and data port per subchannel. It was built for a
CT/PET reconstruction accelerator, where four backprojection engines stream
projection data while a write-back port and a host port share the same DIMMs.

```
 s_axi0..3 (streaming)   s_axi4 (write-back)   s_axi5 (host)        s_apb
      |                        |                    |                 |
 +----v------------------------v--------------------v----+      +-----v-----+
 | sl_port x6: AXI4 slave, burst split to 64 B lines,     |      |  sl_csr   |
 |   firewall windows, 64-line read-return buffer         |      | registers |
 +----+---------------------------------------------------+      | counters  |
      | line requests                        ^ returned lines     |  irq      |
 +----v---------------+                      |                    +-----^-----+
 | sl_amap x6         |               +------+-------+                  | events, log
 | decode into flops  |               | sl_rtn_xbar  |            +-----+-----+
 +----+---------------+               +------^-------+            |  sl_ras   |
      |                                      |                    | error log |
 +----v-----------------------------------+  |                    | scrubber  |
 | sl_qos: one grant per cycle, slot      |<-+-- scrub reads -----+--^--+-----+
 | frame, WRR, buckets, reservations,     |  |                       |  | located events
 | redirect and lock at the grant         |<-+-- copy reads, --+  +--+--v--------+
 +----+------------------------+----------+  |   redirect,     +--+ sl_repair    |
      | subchannel 0           | subchannel 1|   lock             | row table,   |
 +----v-----------+      +-----v----------+  |                    | request FIFO,|
 | sl_sched       |      | sl_sched       |--+  decoded lines     | copy engine, |
 | RQ 64, WQ 32,  |      | ...            |---- decode events, ---+ PPR control  |
 | two-stage pick,|      +----------------+     copy writes done  +------+-------+
 | rank hold      |        (same per subchannel)                        | PPR steps
 +-+-----+----^---+                                                     |
   |     |    |  refresh, RFM and victim refresh requests               |
   |     |  +-+--------+    +------------+                              |
   |     |  | sl_ref   |<-->| sl_rh      |                              |
   |     |  | debit,   |    | counts,    |<-- issued row commands       |
   |     |  | windows  |    | tracker    |                              |
   |     |  +----------+    +------------+                              |
 +-v-----+-+ +---------+  +---------------+                             |
 | sl_bank | | sl_ecc  |  | sl_init       |<----------------------------+
 | timers  | | RS enc, |  | init and PPR  |
 +---------+ | RS dec  |  | step tables   |
             +--+------+  +-----+---------+
                |               |
             +--v---------------v--+
             | sl_phy: DFI slots,  |
             | write/read data     |
             +----------+----------+
                        |
                   m_dfi0_* / m_dfi1_*

 rst_n -> one register per unit instance (31), each driving that unit's reset
```

## Features

- Six AXI4 slave ports (40-bit address, 256-bit data, 8-bit ID): INCR, WRAP and
  FIXED bursts of 1 to 256 beats, narrow and unaligned transfers, R in AR order per
  port, posted writes with B in AW order.
- Four firewall windows per port with shadow registers and a commit between bursts;
  firewall misses and out-of-range addresses answer DECERR without reaching the DRAM.
- A 64-line read-return buffer per port, reserved before a read is released, so a
  port that stalls its R channel blocks nobody else, and a record per slot for the
  read bursts behind the address checks, so single-line reads can fill it.
- CSR-programmed address map with XOR bank hashing.
- One channel arbiter with a repeating slot frame for the streaming class, weighted
  round robin for best effort, token buckets, per-port queue limits, guaranteed
  entries and a best-effort read cap, all changed through a commit at a frame wrap.
  A round is held (for at most 1,023 cycles, and never while a streaming port is
  eligible) for a port with credit that waits at its own queue limit, and unused
  credit of up to two weights is carried into the next round, so the weights alone
  set the shares.
- Per-subchannel FR-FCFS scheduler with a 64-entry read queue and a 32-entry write
  queue, a two-stage pick that starts from registered per-entry row and class state,
  read/write batching with watermarks, a write age cap, separate streaming and
  best-effort age caps, same-line forwarding, coalescing, read-modify-write of
  partial lines with poison, and one retry of an uncorrectable read that holds other
  traffic only while it can itself issue. A streaming read past its age cap is
  urgent: it ends a write drain at once, keeps writes and other reads off its bank
  and the write queue off the command slots, and keeps younger and low-priority
  RDs off the other rank while it hits its open row and such an RD would push its
  own RD back. Every hold comes from requests that go first: an aged request's PRE
  waits only for older row hits of either queue, and younger reads and writes
  keep off a bank whose older urgent read, retry, aged read or aged write needs
  its PRE (younger writes also off its ACT), by a pair matrix of age and bank
  between every read and write entry. Its bank's victim
  refresh waits only for the older urgent reads marked when a read there is first
  held by its aggressor row. The read may
  pass that hold once, and again while another bank's victim refresh runs (127
  ACTs at most per pending victim refresh), after which its bank's victim rows go
  ahead of forced maintenance of other banks. A
  drain counts only the writes that can go on, so one whose writes
  wait on maintenance ends at once, and once a write past its age cap has seen no WR
  for another `WR_CAP` cycles, the next drain issues one WR before an urgent read
  can end it.
- Per-bank and per-rank timers for the whole DDR5 timing set, every value a CSR in
  controller cycles.
- x4 chipkill Reed-Solomon code over GF(2^8), eight codewords per line with 8 data,
  2 check and 5 virtual address symbols; any single failed device is corrected and
  an error located on an address symbol is reported as a misaddressed access.
- Refresh per rank with a signed debit: REFab pulled in inside the window that a
  `frame_sync` edge opens (asked for only while its tRFC1 ends inside the window for
  every latency of the issue path), postponable
  same-bank refresh rounds inside a frame that wait for queued streaming reads (not
  for best-effort row hits), forced refresh at the debit cap, an all-bank mode, and
  self-refresh entry and exit.
- Row-hammer control per bank: a 10-bit activation count that asks for RFMsb at
  `RAA_IMT` and holds ACTs and forces it at `RAA_MMT`, and a 16-entry Misra-Gries
  table per bank (in the RAM wrapper) that hands victim refreshes of both neighbours
  to the scheduler at mitigation priority and charges each one to a mitigation slot
  of the arbiter's frame.
- Reliability unit: CE, UE and misaddressed counters, an 8-record error log with
  address and syndrome, interrupts with mask and write-one-to-clear status, and a
  CSR-paced patrol scrubber over both subchannels that writes corrected lines back.
- Post-package repair and bank sparing driven by the error log: a 16-entry row
  table with per-row CE counts, per-bank candidate counts, device-failure
  detection, a four-entry request FIFO for automatic and software requests, a
  spare reserve of the top rows of every bank, and a copy engine that moves a row
  or a whole bank line by line with a locked window of four lines while host
  traffic goes on. The arbiter redirects each request at its grant. A PPR runs its
  CSR step table on a drained and quiet rank through the scheduler's own pick,
  only when it fits in the refresh debit room (and, when automatic, in the frame
  window). The rank keeps its forced refresh through the drain and is held only
  from the closing of its banks, while its postponable refresh and SRE wait. A line that cannot be copied is written as poison and read back as
  SLVERR, and the decoder reports the poison pattern as its own outcome.
- CSR-programmed initialization sequencer and an APB4 register file with a C header
  (`sw/sl_ddrc_regs.h`), per-port bandwidth and worst-latency counters and per-bank
  activate and mitigation counters.

## Ports and registers

| port | direction | content |
| --- | --- | --- |
| `clk`, `rst_n` | in | 400 MHz clock and synchronous active-low reset; the logic enters and leaves reset one cycle after `rst_n`, and the first transfer is accepted at the second edge that samples `rst_n` high |
| `s_axi0_*` .. `s_axi5_*` | slave | AXI4, 40-bit address, 256-bit data, 8-bit ID (parameter `ID_W`), all five channels; ports 0 to 3 are streaming after reset |
| `s_apb_*` | slave | APB4 with `pprot`, `pstrb` and `pslverr`, 32-bit data |
| `m_dfi0_*`, `m_dfi1_*` | master | per subchannel: a row and a column command slot per cycle, 320-bit write data with its enable, 320-bit read data with its valid |
| `phy_ready` | in | the PHY is trained and can take commands |
| `frame_sync` | in, asynchronous | one pulse per image frame, through a two-flop synchronizer |
| `irq` | out | level, masked per source |

The interface specification defines every port, encoding and
register, the reset timing, and the outcome wherever two requests meet on one line,
bank or resource, its chapter Repair and sparing the repair registers (`REP_*`,
`PPR_*`, the reserve field `MAP_CFG.RESERVE`), the redirect function with worked
examples and the outcome wherever a host request meets a copied line. Register
addresses and fields are in `rtl/sl_defs.vh` and the C header `sw/sl_ddrc_regs.h`,
which `make test-regs` keeps in step.

## Repository

| folder | content |
| --- | --- |
| `rtl/` | the design, `sl_defs.vh` with every shared width, encoding and register field, `sl_ddrc.f` file list, `lint.vlt` lint waivers |
| `dv/` | bound checkers (`dv/checkers`), unit testbenches (`dv/unit/*`), the top-level testbench with its reference and device models (`dv/tb`), test lists (`dv/tests`), formal proofs (`dv/formal`), coverage build and waivers (`dv/coverage`, `dv/verilator`), RAM macro model (`dv/macros`), netlist simulation files (`dv/netlist`), ECC vector generator, mutant table and scripts |
| `doc/` | interface specification, architecture, ordering models, design review, test plan |
| `model/` | Murphi models of the same-line protocol, the pick pipeline and the repair copy window |
| `syn/` | timing constraints, the layout flow's `config.mk`, its figure hook and report script, the scheduler's pin placement, and the top layout's configuration, floorplan and report (`syn/top`) |
| `sw/` | C register header |
| `tools/` | the team's tool commands (simulator, synthesis, router, equivalence checker), whose own document gives the versions and which tool runs each step |

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing what it needs.
It runs, and ends with one line `N passed, N failed`:

- lint (Verilator `-Wall`, slang, Verible formatting of the RTL, checkers and
  testbenches) and the elaboration check (no
  latch, loop, undriven or multiply driven net);
- the register-header check and the ECC vector check;
- every unit and top-level test under the simulator with every unit checker bound,
  including three seeds of the soak test;
- `make formal`, every proof and bounded check of `dv/formal`, beside the
  simulations;
- a part of the coverage run (`dv/coverage/ci_part.txt`): every unit bench (14,
  the repair unit's included) and the eleven tests of `dv/tests/coverage_ci.list` on
  the Verilator coverage builds, judged against 95% of lines and 90% of branches on
  every unit and on the functional bins that the part reaches alone (among them
  every bin of the repair unit's groups), so a figure below target fails CI;
- the 42 mutants, each against its test, with the miter proofs of the three that no
  test can see (M29, M31, M34).

Tests, proofs and mutants named in `dv/known_issues.list` still run and are reported
as KNOWN without failing CI. Each lint, elaboration and header or vector check must
finish within 1,800 s, and an interrupted run prints `FAIL  ci interrupted` before
its count. CI runs the tests with one simulator thread and one build thread
each, eight at a time, below the priority of the proofs and of the coverage
part's Verilator build, whose tests run four at a time beside them.

`.ci/run` from a clean clone with an empty HOME, alone on an 8-core machine, on
the commit that carries this RTL (`ce83a64`), passed in 2,716 s (45 minutes, 21,318 s of CPU time): `500 passed,
0 failed`. Lint, elaboration and the two checks passed; 441 of the 456
simulations passed and the 15 listed known issues failed; the coverage part
passed (below); 13 proofs were proved and the four listed bounded checks ended
`BOUNDED`; of the 42 mutants 36 were killed by their tests, three proved
unobservable by their miters, two shown as `WAIVED` and one as `EQUIV`. The
simulations ended at 2,647 s. After that run the three write-stream, write-shape
and pair-order test files took one shared counted check in place of their own
copies, and the test, mutant and proof runners find listed items without a
result in one pass; those 17 tests gave the same case and check counts, the
phy mutants, one proof, the amap bench and the coverage report of that run were
run again with the same results, and the top-level testbench was translated by
Verilator, but no complete CI run was made on these last commits.

Targets outside CI:

| target | what it runs |
| --- | --- |
| `make coverage` | the whole top-level list and every unit bench on the coverage build, line, branch and functional coverage by unit against 95% / 90% and every bin, with `dv/coverage/waivers.txt` |
| `make soak` | the soak test on 20 seeds (`SOAK_SEEDS`) |
| `make syn` | synthesis of the whole block at the slow corner, with the ten worst endpoints by unit and registers by unit |
| `make pnr` | layout of every unit through the stock flow (`UNIT=sl_qos` for one), then the table of figures |
| `make pnr-top` | layout of the top with the units as blocks, from the layouts of `make pnr` (does not complete, see Known issues) |
| `make eqcheck` | equivalence of every unit's netlist with its RTL, and of the top's wiring |
| `make test-netlist` | boot, traffic and reset tests on the synthesized netlist from unknown state |
| `make mutants-prove` | the equivalence and miter proofs of the surviving mutants |
| `make ecc-checker-faults` | one planted fault per assertion of the ECC checker, on copies of the tree, each passing only when its own assertion fires |
| `make model` | the Murphi ordering models (needs the Debian package `rumur`) |

Other targets: `make lint`, `make elab`, `make test`, `make test-<unit>`,
`make test-top`, `make test-top-verilator`, `make mutants`, `make formal`.

## Measured results

Every figure below was measured by the make target named beside it. The
requirement's figure is the target; none was changed to fit a result.

| figure | target | measured | make target (test) |
| --- | --- | --- | --- |
| Single-device faults corrected | 100% | 210 of 210 (all ten devices, random and all-bits) | `make test-ecc` (`ecc_vectors_s1`) |
| Single-symbol address mismatches flagged | 100% | 80 of 80 | `make test-ecc` |
| Double-device faults detected | at least 90% | 640 of 645 (99.2%), 5 miscorrected and printed, none returned OKAY | `make test-ecc` |
| Poisoned lines (the poison pattern, alone, with a device error, with constant data or read at a wrong address) | reported as poisoned, never as data | 32 of 32 flagged, 12 of them reported as POISON and the rest as uncorrectable or misaddressed | `make test-ecc` (`ecc_vectors_s1`) |
| Sequential streaming reads (one sequential address stream, its 512-byte bursts taken by the four streaming ports in turn), data-bus utilization, refresh running | at least 85% | 99.1% | `make test-top` (`top_util_seq`) |
| 2:1 random read/write mix, data-bus utilization, refresh running | at least 55% | 65.9% | `make test-top` (`top_util_mix`) |
| Worst streaming latency, AR to first R beat: four streaming ports at 60% of peak, ports 4 and 5 with AR or AW valid in 100.0% of cycles (random traffic, 50% row misses), refresh with forced REFsb, RFMsb and victim refresh active | at most 192 cycles on every request | 126, 130, 131, 136, 134, 134, 137, 129, 129 and 129 cycles on seeds 1 to 10, 8,888 requests each, none over 192; per run 60 or 61 REFab and 448 or 447 REFsb, of which 128 forced, 16 to 23 RFMsb and 83 to 123 victim refreshes | `make test-top` (`top_stream_latency`, `_s2` to `_s10`) |
| Same load with twelve lines failing both reads (retry, then SLVERR) | at most 192 cycles on the other requests | 92 cycles on the other requests, 79 on the failing bursts | `make test-top` (`top_ras_stream_retry`) |
| Streaming reads on a bank due for RFMsb | at most 192 cycles | 92 cycles | `make test-top` (`top_rh_stream_rfm`) |
| The worst case of the latency table built on one bank (a drain WR to the read's bank X at the urgency, one victim row of X, the forced REFsb of X alone in its round closing its set, four ACTs in the tFAW window, a column read of the other rank), 24 trials | at most 192 cycles | 164 cycles at worst against the table's 189; 22 of 24 trials build every term on X and 15 the ACT window, no trial builds the column slot term (the rank hold keeps RDs of the other rank off once the read is urgent) or the REF offer, so the test's check that the whole case was built fails (known issue) | `make test-top` (`top_stream_worst_bank`) |
| A second urgent streaming read to an aggressor row after its bank's pass, with forced REFsb of other groups due (the traced case of design review row 41), 8 trials | at most 192 cycles | 96 cycles at worst, 2 of 8 trials built the case (96 cycles at worst among them) | `make test-top` (`top_stream_second_urgent`) |
| Urgent reads sharing the pass ACT of their aggressor row while a victim pair of the bank is pending, 12 trials | no victim command on the bank between their ACT and RDs | 0 victim commands between, 6 of 12 trials built, worst latency 76 cycles | `make test-top` (`top_stream_vr_act_rd`) |
| An urgent read to another row of a bank behind two streams of younger urgent row hits (16 reads outstanding on each of two streaming ports, the older read 200, 400 or 700 cycles after the streams start, two seeds) | answered within 192 cycles while the streams run, and no RD of a younger read to the bank between its urgency and its PRE | 74 to 76 cycles, 0 younger RDs between | `make test-top` (`top_stream_urgent_row_order`, `_s2`, `_early`, `_late`) |
| Same streams, the older read on the other rank (streams on one bank or two) | within 192 cycles while the streams run, at most one RD of the other rank's younger reads after its RD needs only the rank switch | 62 cycles, 0 younger RDs | `make test-top` (`top_stream_urgent_rank_order`, `top_stream_urgent_rank_two_banks`) |
| A best-effort read on the other rank beside urgent row hits at `CCD_L` 6 (one, six at several phases of the pattern, two to two banks, the host port) | answered while the streams run, the urgent bank's RD pace kept | 34 to 45 cycles, one RD of the urgent bank every 6 cycles throughout | `make test-top` (`top_stream_be_other_rank`, `_host`, `_offsets`, `_two_banks`) |
| A write past `WR_CAP` to another row of a bank behind a steady stream of younger writes to its open row (one port, two ports) | its WR while the stream runs, no younger WR to the bank between its cap and its PRE | WR 91 cycles after its B, 0 younger WRs between | `make test-top` (`top_wr_aged_row_order`, `_two_ports`) |
| A best-effort read past `BE_CAP` to another row of a bank whose open row a steady write stream hits (16 writes outstanding on port 4; `BE_CAP`/`WR_CAP` 100/64, 200/100, 400/128, two reads) | answered while the stream runs, within the bound of the writes older than it, no younger write's WR to the bank between its cap and its RD | 221, 253 and 453 cycles against bounds of 255, 271 and 471 (221 and 261 for the two reads), 0 younger WRs | `make test-top` (`top_wr_stream_be_read`, `_be200`, `_be400`, `_two`) |
| Same with partial writes, two write ports, refresh on rank 1, a stream switching rows, a stream on another bank | within each bound while the stream runs | worst 360, 374, 506, 245 and 137 cycles against 809, 524, 605, 343 and 182, 0 younger WRs | `make test-top` (`top_wr_shapes_*`) |
| An aged read and an aged write to two rows of one bank in a drain with `RAS` 4 below `RCD` 20, both age orders | no turns on the bank (at most three ACTs on it per pair before both column commands) | at most 3 ACTs per pair with the read older and 2 with the write older, 7 pairs each, the older's column command at most 105 cycles after its cap | `make test-top` (`top_pair_order_read_older`, `_write_older`) |
| Four streaming ports at about 60% of peak with the tracker alone at `MG_THRESH` 16, which brings the rows of many banks to the threshold together | at most 192 cycles | 85 and 88 cycles on seeds 1 and 2, 2,072 requests each, none over 192, with 286 and 244 victim refreshes | `make test-top` (`top_stream_rh_held`, `_s2`) |
| The requirement's streaming load (seed 1) with a bank spared at the reset pace | at most 192 cycles | 119 cycles at worst over all 8,888 requests, none over 192 (bursts to the copied bank: 133 at worst) | `make test-top` (`top_stream_latency_copy`) |
| Repair and sparing under traffic: automatic PPR of a failing row at the end of a frame window, automatic sparing of a bank with many failing rows under random traffic from all six ports and a read of every line of the bank, host reads and writes at each step of the copy window, forwarded copies, an uncorrectable line copied as poison, refusals, a full request FIFO, PPR under saturating traffic to the other rank, resets in mid-copy and mid-sequence | every read returns the last write or a flagged error; the device model's PPR checks; the predicted error log and repair status | 34 of the 36 `top_repair_*` tests pass on this RTL, among them `top_repair_quiesce_forced_refresh` and `top_repair_close_at_cap`; `top_repair_drain_refresh_forced` fails on its port-side boundary of the closing, and `top_repair_auto_window_wait`, which passed on release 1.3, fails because its quiesce no longer fits its one frame window (known issues) | `make test-top` (`top_repair_*`) |
| Delivered share per port, all six ports saturated (four readers, write-back port writing, host port mixing), bucket rates in proportion to the weights, 20,000-cycle windows every 1,000 cycles over 100,000 cycles | within 5% | 0.249 to 0.251 against 0.250, 0.124 to 0.126 against 0.125, 81 windows | `make test-top` (`top_share_mix`) |
| Same load, every bucket at RATE 256, so that the weights and queue limits alone set the shares | within 5% | ports 0 and 1 0.249 to 0.251 against 0.250, ports 2 to 5 (two readers, the writer and the host port) 0.125 against 0.125, 81 windows | `make test-top` (`top_share_mix_weights`) |
| Same, reader port 0 confined to subchannel 0 | within 5% | ports 0 and 1 0.249 to 0.251 against 0.250, ports 2 to 5 0.124 to 0.126 against 0.125, 81 windows | `make test-top` (`top_share_mix_weights_one_sc`) |
| Same, with new shares committed mid-run, from the first whole window after the commit | within 5% | 0.249 to 0.251 against 0.250, 0.124 to 0.126 against 0.125 | `make test-top` (`top_share_commit`) |
| Delivered share, six saturated readers, 20,000-cycle windows every 1,000 cycles over 100,000 cycles | within 5% | 0.250 to 0.251 against 0.250, 0.125 against 0.125 | `make test-top` (`top_share`) |
| Same, one port on a single subchannel, with token-bucket rates | within 5% | port 0 0.249 to 0.251 against 0.250 | `make test-top` (`top_share_one_sc`) |
| Firewall commits between bursts of saturated traffic | DECERR exactly by the window set in force | every response as predicted | `make test-top` (`top_fw_commit_load_s1`, `_s2`) |
| REFab at the end of a frame window | its tRFC1 ends inside the window | a REFab with zero cycles to spare at LEN = RFC1 + 4, none at RFC1 + 3, and the forced REFsb round in its place when the window closes one to four cycles early | `make test-top` (`top_ref_fit_pullin`, `top_ref_fit_forced`) |
| Soak: every feature at once, 20 seeds, hammer sized from each seed's thresholds | no failure | 20 of 20 seeds passed on the RTL of the first sign-off, with 58 to 403 RFMsb and 27 to 79 victim refreshes per seed (65 minutes for the 20 at two at a time on a loaded machine); on this RTL only the three seeds of CI were run, and they passed | `make soak` (CI runs `top_soak_s1`, `_s3`, `_s5`) |
| Scrub write-back with both write queues held full | no overflow, no lost write-back | 4,017 corrected scrub reads, 232 written back, 3,785 counted as dropped, no queue-bound assertion, every line read back correct | `make test-top` (`top_scrub_wb_queue_full`) |
| Same-line protocol and pick pipeline models | no error, no deadlock, each run within five minutes | no error: 330,729 states in 13 s, 5,160,850 in 75 s (read wait) and 4,640,290 in 79 s (write wait); `make model` with every model and its rule switches took 7 min 15 s on a loaded 8-core machine (the model files are unchanged in this release); each rule switch cleared alone gives its counterexample | `make model` |
| Repair copy-window model (a row copied to its staging row and back, host reads and full or partial writes, forwarding, coalescing, retry, poison and a scrub write-back on one line) | no error, no deadlock, within five minutes | no error: 630,529 and 691,230 states in 35 s and 31 s in the same `make model` run; each switch cleared alone gives its counterexample, and each counterexample has a top-level test | `MODELS=copy_window make model` |

The utilization and latency figures use the DDR5-3200 timing set of the register
reset values and the device model's read latency of 8 cycles.
The figures of `make test-top` above come from the logs of the CI run of this RTL
(see Building and testing).

### Synthesis

`make syn` synthesizes the whole block at the ASAP7 slow corner (RVT, SS) with a
2.5 ns clock, 30% of the period as input and output delay on every data port
against a port clock, and the RAMs mapped onto the kit's 64 x 64 register-file
macros. It was run once on this RTL (493 s of CPU time, 3.9 GB at the peak) and
writes `margin.rpt`, the endpoints below +150 ps and below zero by unit:

| figure | value |
| --- | --- |
| cells (flat pass) | 1,194,263 |
| registers (flat pass) | 179,939 |
| area (flat pass) | 178,904 um2 |
| worst setup slack before repair (ideal clock, fan-out wires) | +64.5 ps, total negative slack 0; target +150 ps, missed (known issue) |
| register endpoints below +150 ps | 187, all in `sl_sched`, none negative |

The worst path of release 1.4 (-32.4 ps) ran from row-hammer control's
victim-refresh bank into the maintenance unit's block-rise flag, on a net that
also fed a bank compare in every read-queue entry and the scheduler's 64-way
selects by bank. Row-hammer control now sends its registered one-hot of that
bank beside the index (the register it already kept, reset to bank 0 so that it
is the index's decode in every cycle, which the row-hammer checker asserts), and
the selects and compares use it; that path is now above +150 ps. The cross-queue
order adds 8,578 registers to the flat pass and about 92,800 cells to the two
schedulers. The worst endpoints are now its hold flops (+64.5 ps, a read entry's
bank field into the flop that holds a younger write behind an aged read) and the
write queue's column pick (+83.5 ps); the read row pick, -4.0 ps on release 1.4,
is at +140.2 ps. The flat pass moves untouched units by 100 ps and more
on small RTL changes. The worst endpoint of each unit:

| unit | instances | cells (grouped pass) | register bits | area (um2) | worst endpoint |
| --- | --- | --- | --- | --- | --- |
| sl_port | 6 | 267,156 | 68,178 | 49,618.5 | +212.7 ps |
| sl_amap | 6 | 15,473 | 4,038 | 2,416.2 | +264.4 ps |
| sl_qos | 1 | 13,023 | 2,100 | 1,802.3 | +258.0 ps |
| sl_sched | 2 | 660,512 | 60,264 | 89,204.5 | +64.5 ps |
| sl_bank | 2 | 79,522 | 12,538 | 9,939.7 | +199.8 ps |
| sl_ecc | 2 | 21,608 | 3,996 | 3,277.7 | +916.4 ps |
| sl_phy | 2 | 13,196 | 4,600 | 2,138.4 | +613.5 ps |
| sl_init | 1 | 1,581 | 148 | 213.1 | +611.5 ps |
| sl_csr | 1 | 19,501 | 4,643 | 2,855.2 | +431.4 ps |
| sl_rtn_xbar | 1 | 2,105 | 1,047 | 430.4 | +1,693.9 ps |
| sl_ref | 2 | 3,750 | 710 | 528.2 | +318.3 ps |
| sl_rh | 2 | 61,496 | 12,692 | 12,852.6 | +295.4 ps |
| sl_ras | 1 | 3,043 | 1,002 | 497.8 | +465.0 ps |
| sl_repair | 1 | 21,108 | 4,990 | 3,081.3 | +328.4 ps |
| top | - | 18,362 | 31 | 1,334.5 | no endpoint below +150 ps |

The grouped pass, which counts by unit, keeps 1,201,441 cells. The layouts below are
the timing figures that count for each unit.

### Layout

`make pnr` lays the block out unit by unit, because the whole block is about
990,000 cells. Every unit of the top goes through the stock OpenROAD flow on ASAP7
from the same `syn/config.mk` and `syn/sl_ddrc.sdc`, timed for setup and hold at
both the WC and the BC corner, with each port given 30% of the period, and then
writes its abstract (`U.lef`) and timing models at both corners for the layout of
the top. `syn/pnr_report.py` fails a unit on any negative or missing WNS or TNS of
the four checks. `rst_n` is a false path in synthesis only; from placement on it is
timed like any data input. `frame_sync`, the block's asynchronous input, is a false
path only when the whole block is laid out, so the refresh unit's `frame_sync`
input, which the synchronizer inside the block drives, is timed like its other
inputs. The scheduler's layout places its 16 row payload outputs beside the row
command outputs, on the edge that holds most of the five row command pins, and
repairs setup to a 20 ps margin (`syn/sl_sched_pins.tcl` and two settings in
`syn/config.mk`), because the stock pin placement puts those outputs on the far edge
of the die from the row command and the row-hammer unit's aggressor row input,
where they miss setup at WC. Its hold repair keeps a 10 ps margin, because
without it an output can end below zero after detailed routing.

`sl_sched` and `sl_rh`, whose RTL changed in this release, were laid out again
on this RTL with `make pnr UNIT=...`. `sl_bank` keeps its layout of release 1.4 and the eleven
other units theirs of release 1.3, whose figures are given. Every unit routed with no unrouted net and no router
DRC, and met setup and hold at both corners with every TNS 0 (`make pnr-table`):

| unit | setup WNS at WC (ps) | setup WNS at BC (ps) | hold WNS at WC (ps) | hold WNS at BC (ps) | core area (um2) | utilization | instances | macros | power at WC (mW) | layout (s) | abstract (s) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| sl_sched | +11.9 | +375.4 | +30.7 | +15.8 | 88,402 | 57.9% | 405,158 | 16 | 63.6 | 1,967 | 2,660 |
| sl_port | +543.5 | +683.8 | +23.0 | +14.1 | 16,275 | 56.5% | 55,047 | 8 | 25.4 | 192 | 126 |
| sl_rh | +629.4 | +1077.9 | +44.1 | +10.5 | 12,878 | 55.2% | 37,696 | 9 | 24.6 | 111 | 54 |
| sl_bank | +634.1 | +1116.1 | +53.8 | +15.4 | 9,723 | 52.8% | 40,755 | 0 | 7.86 | 61 | 28 |
| sl_csr | +387.3 | +634.8 | +28.4 | +12.9 | 6,491 | 58.0% | 30,957 | 0 | 2.89 | 169 | 103 |
| sl_repair | +592.3 | +1132.1 | +32.5 | +8.5 | 5,330 | 55.7% | 21,951 | 0 | 2.54 | 126 | 73 |
| sl_qos | +81.5 | +494.2 | +19.2 | +9.0 | 3,900 | 65.1% | 21,061 | 0 | 4.40 | 114 | 321 |
| sl_ecc | +884.3 | +1241.8 | +23.5 | +19.0 | 3,230 | 57.4% | 13,891 | 0 | 2.90 | 91 | 57 |
| sl_rtn_xbar | +684.9 | +790.6 | +15.3 | +27.6 | 1,673 | 76.1% | 11,768 | 0 | 0.84 | 235 | 150 |
| sl_phy | +1106.1 | +1354.5 | +21.3 | +9.2 | 2,162 | 63.5% | 10,237 | 0 | 1.32 | 84 | 32 |
| sl_amap | +701.4 | +805.0 | +2.7 | +15.5 | 937 | 65.4% | 5,327 | 0 | 0.56 | 188 | 362 |
| sl_ras | +460.5 | +683.3 | +21.9 | +15.1 | 1,168 | 57.0% | 4,809 | 0 | 1.15 | 78 | 38 |
| sl_ref | +686.3 | +1170.7 | +18.9 | +12.9 | 558 | 55.9% | 2,300 | 0 | 0.40 | 143 | 59 |
| sl_init | +565.3 | +1116.4 | +14.4 | +15.1 | 239 | 72.5% | 1,509 | 0 | 0.15 | 221 | 56 |

The lowest margins are the hold of `sl_amap` at WC (+2.7 ps) and the scheduler's
setup at WC (+11.9 ps, against +68.3 ps on release 1.4), a path from the
`rh_agg_row` input through the row payload gating to the `m_row_payload` output,
whose pins `syn/sl_sched_pins.tcl` places together; the worst path inside the
scheduler is +37.6 ps (a read-queue entry's bank field into the column pick's
winning group). The scheduler has 405,158 instances against 350,760 on release
1.4, for the cross-queue order. The flow left seven slew violations in it that
the figures script does not judge: a hold buffer at 354.5 ps against the 320 ps
limit, the others within 0.6 ps of it (see Known issues). Power is the flow's estimate at WC with its
default switching activity. The router warns for every unit that the port clock's
latency spans both corners, so paths through the ports read worse than they are;
one timing mode per corner would remove that pessimism and was not tried.

`make pnr-top` lays out the top with the 30 unit instances as blocks (their
abstracts and WC and BC timing models from `make pnr`) and the top's own logic (the
31 reset registers and about 2,600 cells of gating and wiring), from the same
configuration and SDC, on a die of 1,380 x 689 um with the hub units (`u_csr`,
`u_qos`, `u_rtn_xbar` and the other channel-wide units) in a row between the ports
and the maps beside their ports (`syn/top`). It did not complete on the release
1.2 RTL (known issue) and was not run again on this one. In two attempts there, placement, the clock tree and global routing finished
(global routing with 903 overflow after 12 minutes, in the second attempt), and
detailed routing did not: the first run was stopped for lack of memory at 10.8 GB,
and a run resumed from the global route at four threads still had 15,176 router
violations after two iterations (26 minutes, 11.3 GB), mostly shorts on M8 and M9
and spacing on M7 along the row of hub units, where global routing was allowed
every track of M8 and M9. At the global-route stage, with its wire estimates, the
top gave -427.8 ps of setup at WC (TNS -18,341 ps) and -472.7 ps of hold at BC,
the worst setup path between units -378.6 ps (from the repair unit's lock valid
through the arbiter's scrub ready into the scrubber) and the worst hold path
between units -28.4 ps (a port's request data into its address map). These are
estimates of an unfinished layout on the release 1.2 RTL, not sign-off figures,
and they judged setup only at WC and hold only at BC. Nearly every hold
failure ends at a top port, where the port clock has one latency across both
corners, and no strap of the top's power grid reaches into any block.

No finished layout therefore times the paths between units, the paths from each
reset register to its unit's reset input, or the paths from the top's ports
through its gating. They are timed only by `make syn`, flat, with an ideal clock
and fan-out wires, and each unit's layout assumes 30% of the period outside it on
every port, budgets that do not add up for a path between two units (the
global-route figures above show such paths through combinational logic of several
units).

### Equivalence and netlist simulation

`make eqcheck` proves each unit's routed netlist from `make pnr` equal to its RTL,
and the top's wiring (synthesized, every unit a black box); the RAM macros are
compared at their pins. `EQ_UNITS` picks some units (for example
`EQ_UNITS="sl_ref wiring"`). The layouts of the scheduler and of row-hammer
control and the top's wiring were proved on this RTL, and every entry exited 0
(equivalent). The scheduler needs more than the default budget of 1,800 s on a
loaded machine, so it is run with `EQ_BUDGET_S=5400`. The bank timers' row is that of
release 1.4, and the other units' rows those of release 1.3, whose RTL and
layouts they keep:

| unit | cells | equivalence (s) |
| --- | --- | --- |
| sl_sched | 405,142 | 451 |
| sl_port | 55,039 | 26 |
| sl_rh | 37,687 | 21 |
| sl_bank | 40,755 | 10 |
| sl_csr | 30,957 | 35 |
| sl_repair | 21,951 | 31 |
| sl_qos | 21,061 | 21 |
| sl_ecc | 13,891 | 10 |
| sl_rtn_xbar | 11,768 | 14 |
| sl_phy | 10,237 | 6 |
| sl_amap | 5,327 | 11 |
| sl_ras | 4,809 | 3 |
| sl_ref | 2,300 | 7 |
| sl_init | 1,509 | 3 |
| top wiring (30 units as black boxes) | 2,591 | 4 |

`make test-netlist` runs `netlist_boot`, `netlist_seq_rw`, `netlist_random_s1` and
`netlist_reset_s1` on the whole block's netlist from `make syn` of this RTL, with
the kit's cell models (timing off) and the macro model of `dv/macros`, from unknown
state. All four passed on this RTL, run four at once with `TEST_TIMEOUT=3600`,
because `netlist_random_s1` can pass the default limit of 1,200 s on a loaded
machine:

| test | checks |
| --- | --- |
| `netlist_boot` | 4,873 |
| `netlist_seq_rw` | 128,295 |
| `netlist_random_s1` | 598,913 |
| `netlist_reset_s1` | 48,695 |

### Formal proofs

`make formal` runs every proof of `dv/formal` (SymbiYosys, some units at reduced
sizes given in the test plan). The results below are those of the CI run of this
RTL unless a row says otherwise. A proof passes only by k-induction or PDR, within
its time budget (600 s, 2,400 s in CI, where the proofs share the machine with
the simulations). A proof whose induction is missing runs as a bounded check,
prints `BOUNDED` with its depth, and counts neither as passed nor as failed.
CI accepts a `BOUNDED` result only for a proof listed as `formal:UNIT/NAME:induction`
in `dv/known_issues.list`, and counts any other as a failure.
Each property is also a concurrent assertion of its unit's bound checker, so it
runs in the unit bench and in every top-level test (the test plan names the
assertions). The bank checker shadows every spacing of the bank timing proof for
every bank. The debit cap is asserted under the proof's own assumption: the check
stands down until reset once a forced refresh has waited so long that tREFI is no
longer more than eight times the wait plus 32 cycles. A hold for a repair sequence
no longer stands it down, and after a change of the refresh settings a debit that
comes down to the cap from above may take one step past it until it has been below
it, as the interface specification (Inside a frame) states. Two properties are asserted in a narrower form. For the
two-copy property of `port_rready`, the port checker asserts its single-run form,
that a line ready in the splitter is offered whenever the port's own buffer has
room, and the age bound of `sched_agecap` is asserted as `a_urgent_bound`, the
latency table's terms from the urgency to the RD worked out from the programmed
timing set with no term below its reset value (135 counted cycles at reset, 203
with `RFCSB` 120).

| proof | property | result |
| --- | --- | --- |
| `port/port_border` | B in AW order with its own ID, DECERR exactly outside every enabled write window | proved, k = 8 |
| `port/port_rorder` | R in AR order, ID, length and DECERR of reads | proved, k = 8 |
| `port/port_rready` | R ready does not reach the port's line requests | proved, k = 4 |
| `port/port_rbuf` | the return buffer never overflows | proved, k = 8 |
| `bank/bank_timing` | no command before any of its timing parameters allows | proved, k = 12 |
| `ecc/ecc_syndrome`, `ecc/ecc_decode`, `ecc/ecc_pipeline` | any single-symbol error corrected, any address-symbol error flagged and never corrected, carried to the output, and neither ever gives the poison syndromes | proved, k = 11, 1, 11 |
| `qos/qos_commit` | shares and slots change only at a frame wrap after a commit; a streaming slot goes to best effort only with no streaming requester eligible; an eligible requester with credit is granted within seven round-robin decisions, and a round is held for at most 1023 | proved, k = 3 |
| `qos/qos_rr` | the same grant bound on the round robin alone, carried credit at most three weights, no held round while a streaming port is eligible | proved, k = 4 |
| `ref/ref_forced` | at the debit cap the request is forced | proved, k = 8 |
| `rh/rh_raa` | an activation count never passes the MMT without the bank's ACTs held | proved, k = 4 |
| `ref/ref_cap` | the debit never passes its cap | bounded, depth 70 (two of the shortest tREFI), 30 s; PDR undecided in 600 s |
| `sched/sched_token`, `sched/sched_order` | no request lost or duplicated; no read older than a queued write to its line | bounded, depth 10 each (289 s, 223 s); induction not decided with the queue invariants |
| `sched/sched_agecap` | an urgent streaming read issues within the table's terms from the urgency on, 13 cycles with every command legal, `STREAM_CAP` 0 and the smallest timing values | bounded, depth 19 (a counterexample needs at least 18), no counterexample in 557 s (to depth 20 in 2,193 s with `FORMAL_ONLY=sched/sched_agecap make formal` on the scheduler before the review's rules); listed as a known issue because an earlier run on a loaded machine timed out at depth 17 within 2,400 s; induction not decided |
| `repair/repair_redirect` | a host request to a line is locked while the copy moves it, and otherwise goes where its data is, on the copy engine at full width with 5 to 7 row bits | proved, k = 6 |

### Coverage

`make coverage` builds the top-level testbench once under Verilator with line and
user coverage (at `-O1`; the unit benches and CI's part build at `-O0`), runs the
whole top-level list and every unit bench on their builds, merges the results with
the coverage tool and judges line and branch coverage by unit against 95% and 90%,
and every functional bin, with the 19 waivers of `dv/coverage/waivers.txt`; a
waiver whose point is hit or gone fails it. Coverage counts from the end of the
first reset: the coverage build clears every count at each clock edge while the
first reset is low, so a point that a register's random start value reaches before
reset is not counted, and a point reached after it always is (test plan, Coverage).

The complete run was last made from commit `a2cfdcc` (`make coverage JOBS=6
VERILATOR_JOBS=5`, 1,627 s to build and 3,490 s to run the 360 tests then listed),
on the RTL before the last fixes of release 1.2. The scheduler and the refresh unit
have changed since (design review rows 80 to 84), so its figures are those of that
RTL: every target was met,

- every unit at 100% of lines and branches except `sl_sched` (721 of 721 lines,
  410 of 417 branches, 98.3%), `sl_csr` (277 of 279 lines, 99.3%), `sl_ref` (163
  of 167 lines, 97.6%) and `sl_ras` (132 of 138 lines, 95.7%);
- all 402 functional bins hit, none waived, and no waived point hit.

The points left unhit are lines of combinational blocks and functions
(`sl_ref` room difference, `sl_ras_log` info word, `sl_csr` range function) and
the branches of `?:` selects in the scheduler's age pick and queues. Without the
count from reset each of them is counted, and only in the model's evaluation at
time zero, so this build does not count their evaluations after reset. Their
inputs change after reset (the `sl_ref` lines read the debit), but that they are
reached there was not shown by a count. They are not waived, and the unit targets
hold without them. In that run `top_soak_s3` failed on the Verilator build (see
Known issues) and passes under the simulator; it is not listed, because CI runs it
under the simulator.

CI runs a part of it (`dv/coverage/ci_part.txt`, see Building and testing): every
unit bench and the tests of `dv/tests/coverage_ci.list`, 244 tests, judged against
the same targets on every unit and on the bins the part reaches alone, and a bin
pattern of the part that matches no bin fails it. In the CI run of this RTL it
passed: 241 of its 244 tests passed and the three listed unit-bench known issues
failed, every unit was at target (below 100% only `sl_sched` lines 804 of 805 and
branches 464 of 474, `sl_csr` lines 277 of 279, `sl_ref` lines 173 of 177 and
`sl_ras` lines 132 of 138), and 64 of its 64 judged bins were hit.

### Mutants

A mutant counts as killed only when its test's log holds the testbench's
`TEST FAILED` line or a run-time assertion or `$error` report of the simulator.
A simulator that did not start or crashed, an edit that left the file unchanged, a
build error, a time-out or a log without a result line is reported as a `FAIL`
that is not a kill, and so is a mutant that gave no result at all. Waived mutants
are printed as `WAIVED` with their reason and the mutants listed as equivalent as
`EQUIV`, because their eqy proof runs only in `make mutants-prove`. CI shows both
beside its count and counts neither as passed. The miter proofs (`PROVED`) run in
CI and count as passed.

The table (`dv/mutants/mutants.tsv`) holds 42 one-line faults across every unit.
These are deliberate test bugs, each applied to a copy of the tree and run against
the test named in its row (`make mutants`, which CI runs):

| mutants | fault | outcome expected |
| --- | --- | --- |
| M01 to M36 but those below | faults drawn across every unit, M33 to M36 for the repair unit | killed by the test of the row |
| M12, M28 | faults that no test can tell from the design | `WAIVED`, with the reasons of `dv/mutants/waived.list` |
| M16 | a fault equal to the design | `EQUIV`, proved by `make mutants-prove` |
| M29, M31, M34 | reset values of registers read only under their valid bits (the refresh unit's request rank, a stage flag of row-hammer control, a stage flag of the repair unit's tracker) | `PROVED` unobservable by a miter of the unit and its mutant, with the outputs qualified by their valid bits, by induction, in CI |
| M37 to M40 | the read queue's PRE, RD and rank holds and the write queue's column wait switched off | killed by `sched_urgent_stream_row_slow`, `sched_urgent_stream_row`, `sched_urgent_stream_rank` and `sched_wq_aged_row` |
| M41 to M44 | the three hold flops of the cross-queue order set to zero (an aged read's PRE by older drain hits, an aged write's PRE by older aged reads' hits, younger writes behind an aged read that needs its row) and the drain-start term of a best-effort read left by a drain dropped | killed by `sched_xq_older_write`, `sched_two_rows_read_drain`, `sched_xq_younger_write` and `sched_xq_drain_restart` |

In the CI run of this RTL every row ended as expected: 36 killed, M29, M31 and M34
proved, M12 and M28 `WAIVED` and M16 `EQUIV`.

## Not run on this RTL

- A finished layout of the top (see Layout and Known issues); `make pnr-top` was
  not run on this RTL, so the four-corner part of its figures script
  (`syn/top/figures.tcl`, worst paths into and between blocks) has run only on a
  unit layout, whose RAM macros stood in for blocks and stopped its
  between-blocks section, and `syn/top/report.py` only on a missing report.
- `make pnr` and `make eqcheck` of the twelve units whose RTL did not change;
  the bank timers' layout and proof of release 1.4 and the others' of release
  1.3 stand.
- `make soak` on all 20 seeds; the three seeds of CI passed.
- `make model`; the model files did not change.
- `make mutants-prove` as a whole; the miters that CI runs are run.
- `make coverage` as a whole; CI's part ran.
- `make test-top-verilator`; the top-level testbench was built under Verilator
  only by CI's coverage part, which runs the tests of `dv/tests/coverage_ci.list`.

## Known issues

Tests, proofs and mutants listed in `dv/known_issues.list` still run in CI and are
reported as KNOWN without failing it.

| issue | reason |
| --- | --- |
| Synthesis margin before repair missed | the target is +150 ps at every register endpoint before repair. `make syn` on this RTL gives +64.5 ps worst with no negative endpoint, and 187 endpoints below +150 ps, all in the two `sl_sched` instances: the hold flops of the cross-queue order (+64.5 ps, a read entry's bank field into the flop that holds a younger write behind an aged read), the write queue's column pick and the read queue's age matrix. No fix for them is in the design. Every unit meets setup and hold at both corners in its own layout. Design review rows 76 and 77 stay open |
| Slew not judged in the unit layouts | `syn/pnr_report.py` judges setup and hold WNS and TNS, DRC and unrouted nets, not slew. The scheduler's layout of this RTL ends with seven slew violations over the 320 ps limit (a hold buffer at 354.5 ps, the others within 0.6 ps of it); an earlier layout of the same unit drove eight mask bits of a write-buffer macro from such a buffer. The other units' reports were not read for slew |
| Scheduler's layout margin at WC lower than release 1.4 | the scheduler's layout of this RTL meets setup at WC by +11.9 ps, against +68.3 ps on release 1.4. The worst path runs from the `rh_agg_row` input through the row payload gating to the `m_row_payload` output (the port pair that `syn/sl_sched_pins.tcl` places together), and the worst path inside the unit is +37.6 ps. The cross-queue order adds about 54,000 instances and 10,000 um2 of core, which moves the placement. Only one complete layout of this RTL was made (an earlier one ran out of memory during its clock tree), so no attempt to regain the margin was made |
| Layout of the top does not complete | `make pnr-top` finishes placement, the clock tree and global routing, but detailed routing ends with about 15,000 router violations on M7 to M9 along the row of hub units (two attempts, the second resumed from its global route, up to 11.3 GB), so the paths between units, from the reset registers and through the top's gating have no layout timing; at the global-route stage they gave -427.8 ps setup at WC and -472.7 ps hold at BC (see Layout). A routing margin on M8 and M9 and a power grid that reaches the blocks are the next steps |
| Streaming latency cases outside the worst-case table | the table (189 cycles, interface specification, Streaming latency) leaves out, each with its cost there: a second urgent read to an aggressor row after its bank's pass while no other bank's victim refresh is handed over (228 cycles, or 253 with a drain WR, by the specification's sum, and about 19 more for each marked urgent read to another row of the bank, about 310 at the requirement's load), an urgent read that turns urgent after its bank's victim-refresh wait was marked (both victim rows in front, 208 cycles), an urgent read younger than a read held by its aggressor row after the pass (both victim rows and the held read's row cycle in front, about 227 cycles), a forced REFsb that becomes the maintenance operation between an urgent read's ACT and its RD (about 196 cycles; the unit test `sched_urgent_ref_act` builds it and stays listed), and, when that ACT was the read's aggressor pass, both victim rows of its bank after the REFsb as well, because the pass is used (the unit test `sched_urgent_pass_return` builds it, RD 96 cycles after the REFsb, and stays listed; the pass cannot be given back at the maintenance PRE, because the read would then ACT its aggressor row while its own pair is handed over, which row-hammer control's rule forbids), an aggressor row that has taken its 127 ACTs while its victim refresh is pending (one pair of each bank served before it), a forced REFab in a frame window, a starved write, a streaming read waiting for a partial write's merge, a read retry, small `RAA_IMT`/`RAA_MMT`, and the waits of repair (a locked line, a rank in its PPR sequence). Every seed of `top_stream_latency` meets 192 |
| `top_stream_worst_bank` does not build the whole table | the test builds every term on X (drain WR, one victim row, the forced REFsb closing its set) in 22 of 24 trials and the ACT window in 15, worst 164 cycles against the table's 189 (`make test-top`). No trial builds the column slot term: the rank hold keeps the other rank's RDs off from the read's second cycle of urgency whenever they would push its RD back, so only an RD picked in its first cycle of urgency could take the term, and two older urgent reads on the other rank cannot stand with the drain term (a read older than R turns urgent first and ends the drain at its third cycle of urgency). The REF offer of R's rank was not built either (it needs the debit still positive after X's forced round), so the test's check that every term was built fails, and the port-slot and previous-burst terms are not traced. The table's two column terms are upper bounds |
| `sched_agecap` may time out under load | the bounded check found no counterexample to depth 19 in 557 s in the CI run of this RTL and to depth 20 in 2,193 s earlier, but a run on a loaded machine timed out at depth 17 within its 2,400 s budget, so a time-out of it is listed and reported as KNOWN, while a counterexample still fails |
| `rh_edge_rows0` fails in the row-hammer bench | with `ROW_BITS` 0 every ACT goes to row 0, whose two victims lie outside the rows. The interface specification (Row-hammer control) has that victim refresh issue no command and finish at once, and the design posts the charge and shows no hold, but the unit bench's model has no rule for the case and expects the hold until a victim refresh finishes, so it reports a mismatch from the first trigger. The bench model lacks the case, so the design's cycle timing of it is not judged |
| Four proofs have no induction | `sched_token`, `sched_order`, `sched_agecap` and `ref_cap` run as bounded checks (depths 10, 10, 19 and 70). With the queue, decode-queue, return-stage and write-timing invariants the induction step of the scheduler proofs was not decided at k = 4 in 17 minutes or k = 2 in 25 minutes on the scheduler before its redesign, and it was not tried again since; no invariant over a whole tREFI was written for `ref_cap` |
| Repair policy corners | an automatic PPR that passes the `WINDOW` check but never fits a frame window (a window only a little longer than `PPR_LEN + 16`, or exactly that long) waits with no limit, and the FIFO behind it waits (`top_repair_window_starved`); a PPR refused for debit room leaves its row a candidate, so it is not requested again automatically (`top_repair_debit_candidate`); a `REP_SPARE` or map write while a repair is busy is undefined by the specification; two check devices failing together in all eight codewords look like the poison pattern and are not counted by the repair unit (`top_repair_poison_check_devices`); held urgent reads of a quiesced rank keep write drains of both ranks of the subchannel waiting until a write starves. Each is the specified behaviour and the tests pass |
| Two repair tests misplace the closing | `top_repair_drain_refresh_forced` and `top_repair_close_at_cap` find the closing of a held rank from the DFI as the first PRE after the drain's last column command, taking in only forced REFs whose timer step came at least four cycles before that command. The specification gives no cycle relation between a request's last column command and its leaving the queue that a port-side boundary could use. In `top_repair_close_at_cap` (`make test-top`, attempt 15: PRE 82006, REF 82021) a forced REF whose step fell in the last cycles of the drain is issued inside the drain, as the interface specification (Refresh during repair) requires, and counted as one in the closing. In `top_repair_drain_refresh_forced` (seed 1, attempt 0) this RTL puts an ACT to the held rank 6 cycles after the PRE that the test takes as the closing (drain to 4344, PRE 4351, ACT 4357); the scheduler checker's drain and closing assertions stay silent, and whether that ACT belongs to a drained request was not traced |
| A request to a held rank outside the drain | a request that reaches a held rank after its quiesce started enters the queues and can issue while the drain goes on, as the interface specification (Refresh during repair) states. The drain does not wait for it, and from the drain's end it gets no ACT or column command until the hold ends. Such a read can precharge and activate its bank while the last drained read waits for its decode, which a port-side test can take for an ACT in the closing; whether the ACTs of the two listed repair tests are this case was not traced |
| Port proofs leave out the reserve | the port proofs assume the reserve is 0, so its DECERR rule is covered by tests and the port checker only |
| Complete coverage run fails on one test | the complete `make coverage` (from `a2cfdcc`, before the last changes to `sl_ref` and `sl_sched`) met every unit's line and branch target and hit all 402 bins, but `top_soak_s3` failed on its Verilator build: on that build's random traffic (431 forced REFsb and 323 RFMsb in the run) the scheduler checker's urgent-read bound fired 28 times at 136 to 147 counted cycles against 135, while every check of the test passed. The seed passes under the simulator in CI. The case was not traced; it belongs with the streaming latency cases outside the worst-case table. 19 lines and branches of combinational blocks are counted by that build only at time zero and stay unhit under the count from reset (see Coverage) |
| Requests beside urgent streams have no bound | the interface specification (Command choice) issues no command to a bank for a request that is neither an urgent read nor a retry while an urgent read waits there, and holds RDs off the other rank in the cycles in which they would push an urgent RD back. Streams of urgent reads that a bank cannot serve as fast as they arrive therefore hold best-effort reads and writes to their bank, and, with the data bus full, best-effort reads on the other rank, for as long as they last. Ten top-level tests build it and fail (known issue): `top_starve_mix` (four seeds, drawn timing and caps), `top_starve_paced` and `_s2` (two streaming ports at about 60% of the subchannel's peak on one bank, with half of the best-effort traffic at other rows of that bank: once a best-effort read passes `BE_CAP` its PRE closes the bank and the stream's urgent reads take the next ACT back), `top_starve_be_bank`, `top_starve_write_bank`, `top_stream_urgent_rank_best_effort`, and `top_starve_vr_chain` (a victim pair waiting for such a stream keeps other banks' victim refreshes waiting, since they are handed over one at a time). No test at the requirement's spread of addresses shows it. Giving such requests a turn changes the class order on which the streaming latency bound rests (design review row 92) |
| `top_repair_auto_window_wait` fails on this RTL | the test passed on release 1.3. Its automatic PPR quiesces rank 1 of subchannel 1 at a frame pulse and must fit a sequence that ends close to the window's end into the one full window the test gives. Since release 1.4 the quiesce takes about 440 cycles against 203 (`make test-top`), the sequence misses the window, the repair waits for another one, and with no further frame pulse the test's watchdog ends it. The three writes queued to one bank at the hold are written only in short drains, because a drain starts only when no read is pending and ends at `WR_LOW` as soon as a read comes in, and reads that reach the rank after the hold precharge the rows those writes opened. Counting the writes queued at the hold as past `WR_CAP` while the rank drains would shorten the quiesce, but makes `top_repair_quiesce_forced_refresh` fail on its port-side boundary of the closing and lengthens a rank-1 streaming read's wait beside the held rank in `sched_ppr_s1`, so it is not in the design. The specification puts no bound on the quiesce |
| Testbench latency helpers read the current `STREAM_CAP` | `judge_aggressor_acts` and `urgent_from` in the top-level testbench take the age cap in force when they judge, not the one in force when a read aged, so a test that writes `STREAM_CAP` while reads are queued could be misjudged by them. The tests that write it mid-run (`top_legal_stream_cap_lower`) do not use them |
| Refresh bench's liveness bound for a REFsb in place of an RFMsb | `ref_rfm_taken` lets a group wait for its forced REFsb as long as the RFMsb holds that the bench's stand-in takes during the wait, which the specification allows before every REFsb of a round. The bound failed on the Verilator coverage build's random stream (three holds in one wait, 104 cycles, in `make coverage`, with no fault of the design traced) and was widened by those holds. A planted fault that never forces a REFsb below the cap is then first caught in the two-rank phase of the test, no longer in the one-rank phases, and the tRFMsb that follows an RFMsb of the REFsb's own group rests on the bound's slack, not on a proof |
| Limits of the write-stream and pair-order tests | the tests of aged reads beside write streams and of the PRE order between aged reads and writes judge the DFI trace from the ports, so some of their checks rest on the test's own reading: `top_wr_shapes_other_bank` requires only 3 of its 6 reads past their cap before their RD, because a read's RD can follow the drain's end within the six cycles in which its queue entry time is not known from the ports; the drain-start allowance of that test takes a drain to start after the last RD, the last refresh block of a stream bank or the last gap of more than twice `CCD_L_WR` between WRs, which the specification does not show at the ports; the older writes are required after the cap only in the specification's example setting (`BE_CAP` 100, `WR_CAP` 64); the check that an ACT of the stream row after the hold serves an older write saw few ACTs (one in `top_wr_stream_be_read_two`, four in `top_wr_shapes_partial`, none in `top_wr_shapes_rows`); and in `top_pair_order_read_older` the bound is only 5 cycles above the read's RD in its closest round |
| Write traffic under the streaming latency load | urgent streaming reads end drains at once, so the write ports get fewer writes accepted under that load than in release 1.0 (about 6,500 against 9,700 per run of `top_stream_latency` in `make test-top`). Since each port has a read burst record per return slot, ports 4 and 5 get about a fifth more reads and a tenth fewer writes accepted under that load (seeds 7 and 9, `make test-top`); writes never stall, and a starved write gets a WR through |
| Scheduler source past the house limit | `rtl/sl_sched.v` holds about 1,500 lines, of which well over the house limit of about 600 are logic (the PPR block, the maintenance offers and the queue wiring). It was not split in this release, because a split moves the scheduler's layout and pin script, which were signed off on this file |
| Layout port clock uses a command of the router | `tools/pnr_align.tcl` gives the port clock the clock tree's latency with a command of the router's own. Under plain OpenROAD the port clock keeps zero latency, which makes input hold pessimistic and output setup optimistic |
| Five double-device patterns miscorrect | two devices wrong in a single codeword can alias a single-symbol error; the measured detection is 99.2% (`make test-ecc`), above the 90% target |

Thresholds of real DDR5 parts that a 16-entry frequent-row table cannot protect at
full activate rate are listed in the interface specification, section Row-hammer
control.
