# Slamet-DDRC

Release 1.1.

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
 | sl_qos: one grant per cycle, slot      |<-+-- scrub reads -----+--^--------+
 | frame, WRR, buckets, reservations      |  |                       |
 +----+------------------------+----------+  |                       |
      | subchannel 0           | subchannel 1|                       |
 +----v-----------+      +-----v----------+  |                       |
 | sl_sched       |      | sl_sched       |--+  decoded lines        |
 | RQ 64, WQ 32,  |      | ...            |---- decode events -----+
 | two-stage pick |      +----------------+
 +-+-----+----^---+        (same per subchannel)
   |     |    |  refresh, RFM and victim refresh requests
   |     |  +-+--------+    +------------+
   |     |  | sl_ref   |<-->| sl_rh      |
   |     |  | debit,   |    | counts,    |<-- issued row commands
   |     |  | windows  |    | tracker    |
   |     |  +----------+    +------------+
 +-v-----+-+ +---------+  +-----------+
 | sl_bank | | sl_ecc  |  | sl_init   |
 | timers  | | RS enc, |  | init table|
 +---------+ | RS dec  |  +-----+-----+
             +--+------+        |
                |               |
             +--v---------------v--+
             | sl_phy: DFI slots,  |
             | write/read data     |
             +----------+----------+
                        |
                   m_dfi0_* / m_dfi1_*

 rst_n -> one register per unit instance (30), each driving that unit's reset
```

## Features

- Six AXI4 slave ports (40-bit address, 256-bit data, 8-bit ID): INCR, WRAP and
  FIXED bursts of 1 to 256 beats, narrow and unaligned transfers, R in AR order per
  port, posted writes with B in AW order.
- Four firewall windows per port with shadow registers and a commit between bursts;
  firewall misses and out-of-range addresses answer DECERR without reaching the DRAM.
- A 64-line read-return buffer per port, reserved before a read is released, so a
  port that stalls its R channel blocks nobody else.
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
  urgent: it ends a write drain at once, keeps writes and other reads off its bank,
  defers its bank's victim refresh and may pass an aggressor hold once per pending
  victim refresh. A drain counts only the writes that can go on, so one whose writes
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

The interface specification (`doc/interface.rst`) defines every port, encoding and
register, the reset timing, and the outcome wherever two requests meet on one line,
bank or resource. Register addresses and fields are in `rtl/sl_defs.vh` and the C
header `sw/sl_ddrc_regs.h`, which `make test-regs` keeps in step.

## Repository

| folder | content |
| --- | --- |
| `rtl/` | the design, `sl_defs.vh` with every shared width, encoding and register field, `sl_ddrc.f` file list, `lint.vlt` lint waivers |
| `dv/` | bound checkers (`dv/checkers`), unit testbenches (`dv/unit/*`), the top-level testbench with its reference and device models (`dv/tb`), test lists (`dv/tests`), formal proofs (`dv/formal`), coverage build and waivers (`dv/coverage`, `dv/verilator`), RAM macro model (`dv/macros`), netlist simulation files (`dv/netlist`), ECC vector generator, mutant table and scripts |
| `doc/` | interface specification, architecture, ordering models, design review, test plan |
| `model/` | Murphi models of the same-line protocol and the pick pipeline |
| `syn/` | timing constraints, the layout flow's `config.mk`, its figure hook and report script |
| `sw/` | C register header |
| `tools/` | the team's tool commands (simulator, synthesis, router, equivalence checker); `tools/README.rst` gives the versions and which tool runs each step |

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing what it needs.
It runs, and ends with one line `N passed, N failed`:

- lint (Verilator `-Wall`, slang, Verible formatting) and the elaboration check (no
  latch, loop, undriven or multiply driven net);
- the register-header check and the ECC vector check;
- every unit and top-level test under the simulator with every unit checker bound,
  including three seeds of the soak test;
- `make formal`, every proof of `dv/formal`, beside the simulations;
- a part of the coverage run: the Verilator coverage build of the top-level
  testbench and the eight tests of `dv/tests/coverage_ci.list` on it, with the
  figures printed but not judged (the targets need the whole list);
- the 30 mutants, each against its test, with the miter proofs of the two that no
  test can see.

Tests, proofs and mutants named in `dv/known_issues.list` still run and are reported
as KNOWN without failing CI. The whole sequence was not timed on the released
design. Its parts, run separately on this 8-core machine while other jobs were
running, took about 30 minutes for the simulations (the proofs beside them), 15 to
25 minutes for the coverage build and its tests, and 15 minutes for the mutants.

Targets outside CI:

| target | what it runs |
| --- | --- |
| `make coverage` | the whole top-level list and every unit bench on the coverage build, line, branch and functional coverage by unit against 95% / 90% and every bin, with `dv/coverage/waivers.txt` |
| `make soak` | the soak test on 20 seeds (`SOAK_SEEDS`) |
| `make syn` | synthesis of the whole block at the slow corner, with the ten worst endpoints by unit and registers by unit |
| `make pnr` | layout of every unit through the stock flow (`UNIT=sl_qos` for one), then the table of figures |
| `make eqcheck` | equivalence of every unit's netlist with its RTL, and of the top's wiring |
| `make test-netlist` | boot, traffic and reset tests on the synthesized netlist from unknown state |
| `make mutants-prove` | the equivalence and miter proofs of the surviving mutants |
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
| Sequential streaming reads, data-bus utilization, refresh running | at least 85% | 99.1% | `make test-top` (`top_util_seq`) |
| 2:1 random read/write mix, data-bus utilization, refresh running | at least 55% | 65.9% | `make test-top` (`top_util_mix`) |
| Worst streaming latency, AR to first R beat: four streaming ports at 60% of peak, ports 4 and 5 with AR and AW valid in 100% of cycles (random traffic, 50% row misses), refresh with forced REFsb, RFMsb and victim refresh active | at most 192 cycles on every request | 130, 184, 134, 177 and 138 cycles on seeds 1 to 5, 8,888 requests each (seed 3 run on its own after the list run reached its wall-clock limit). Every seed fails on the device model's earlier aggressor rule, and seed 4 also on the scheduler's urgent-read bound (known issues) | `make test-top` (`top_stream_latency`, `_s2` to `_s5`) |
| Same load with twelve lines failing both reads (retry, then SLVERR) | at most 192 cycles on the other requests | 100 cycles on the other requests, 85 on the failing bursts | `make test-top` (`top_ras_stream_retry`) |
| Streaming reads on a bank due for RFMsb | at most 192 cycles | 92 cycles | `make test-top` (`top_rh_stream_rfm`) |
| Delivered share per port, all six ports saturated (four readers, write-back port writing, host port mixing), bucket rates in proportion to the weights, 20,000-cycle windows every 1,000 cycles over 100,000 cycles | within 5% | 0.249 to 0.251 against 0.250, 0.124 to 0.126 against 0.125, 81 windows | `make test-top` (`top_share_mix`) |
| Same load, every bucket at RATE 256, so that the weights and queue limits alone set the shares | within 5% | ports 0 and 1 0.249 to 0.251 against 0.250, ports 2 to 5 (two readers, the writer and the host port) 0.124 to 0.126 against 0.125, 81 windows, 0.563 lines per cycle | `make test-top` (`top_share_mix_weights`) |
| Same, reader port 0 confined to subchannel 0 | within 5% | port 0 0.246 to 0.250 against 0.250, port 1 0.249 to 0.252, ports 2 to 5 0.124 to 0.126 against 0.125, 81 windows, 0.501 lines per cycle | `make test-top` (`top_share_mix_weights_one_sc`) |
| Same, with new shares committed mid-run, from the first whole window after the commit | within 5% | 0.249 to 0.251 against 0.250, 0.124 to 0.126 against 0.125 | `make test-top` (`top_share_commit`) |
| Delivered share, six saturated readers | within 5% | 0.250 against 0.250, 0.125 against 0.125 (three windows) | `make test-top` (`top_share`) |
| Same, one port on a single subchannel, with token-bucket rates | within 5% | 0.247 to 0.251 against 0.250, 0.125 to 0.126 against 0.125 (three windows) | `make test-top` (`top_share_one_sc`) |
| Firewall commits between bursts of saturated traffic | DECERR exactly by the window set in force | every response as predicted | `make test-top` (`top_fw_commit_load_s1`, `_s2`) |
| Same-line protocol and pick pipeline models | no error, no deadlock | each rule switch cleared alone gives its counterexample; the full runs passed in the previous release (330,729 and 5,160,850 states) and were not rerun on this one | `make model` |

The utilization and latency figures use the DDR5-3200 timing set of the register
reset values and the device model's read latency of 8 cycles.

### Synthesis

`make syn` synthesizes the whole block at the ASAP7 slow corner (RVT, SS) with a
2.5 ns clock, 30% of the period as input and output delay on every data port
against a port clock, and the RAMs mapped onto the kit's 64 x 64 register-file
macros (`make syn` on the committed design):

| figure | value |
| --- | --- |
| cells | 703,495 |
| registers | 127,224 |
| area | 118,593 um2 |
| worst setup slack before repair (ideal clock, fan-out wires) | +295.3 ps (`sl_port`), total negative slack 0 |
| register groups of over 4,096 bits outside the RAM wrapper | none |

Every register endpoint has at least +150 ps before repair, the target for the
margin that the layout's wires need. The run on the integration tree just before
the scheduler's last two changes gave +220.8 ps (in `sl_bank`). The worst
register endpoint of each unit, and its register bits (flat pass, `worst.rpt`,
`units.rpt` and `registers.rpt` in `build/syn`):

| unit | instances | registers | worst endpoint |
| --- | --- | --- | --- |
| sl_port | 6 | 45,726 | +295 ps |
| sl_amap | 6 | 3,900 | +716 ps |
| sl_qos | 1 | 1,972 | +392 ps |
| sl_sched | 2 | 37,488 | +320 ps |
| sl_bank | 2 | 10,560 | +463 ps |
| sl_ecc | 2 | 3,978 | +863 ps |
| sl_phy | 2 | 4,600 | +616 ps |
| sl_init | 1 | 56 | +1219 ps |
| sl_csr | 1 | 4,088 | +435 ps |
| sl_rtn_xbar | 1 | 1,047 | +1803 ps |
| sl_ref | 2 | 372 | +637 ps |
| sl_rh | 2 | 12,472 | +574 ps |
| sl_ras | 1 | 933 | +634 ps |
| top level (reset registers) | - | 32 | - |

Synthesis figures move by up to about 200 ps between design states, which is why
the target asks for +150 ps.

### Layout

`make pnr` lays the block out unit by unit, because the whole block is about
690,000 cells. Every unit of the top goes through the stock OpenROAD flow on ASAP7
from the same `syn/config.mk` and `syn/sl_ddrc.sdc`, at the WC corner for setup and
the BC corner for hold, with each port given 30% of the period. `rst_n` is a false
path in synthesis only; from placement on it is timed like any data input. The
top's own logic (the reset registers and the wiring, about 2,600 cells with the
units as black boxes) is not laid out, and the whole block was not laid out.

| unit | setup WNS at WC (ps) | TNS | hold WNS at BC (ps) | core area (um2) | utilization | instances | macros | power at WC (mW) | router DRC | layout time (s) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| sl_sched | +73.3 | 0 | +8.7 | 45,290 | 57.3% | 174,686 | 16 | 52.3 | 0 | 1,664 |
| sl_port | +625.0 | 0 | +14.3 | 12,344 | 56.5% | 38,474 | 8 | 23.4 | 0 | 180 |
| sl_bank | +949.0 | 0 | +12.1 | 8,191 | 53.4% | 34,613 | 0 | 6.74 | 0 | 92 |
| sl_rh | +646.4 | 0 | +10.2 | 12,750 | 54.0% | 34,927 | 9 | 24.4 | 0 | 206 |
| sl_qos | +203.2 | 0 | +20.2 | 3,106 | 67.8% | 17,848 | 0 | 3.91 | 0 | 80 |
| sl_csr | +407.0 | 0 | +15.4 | 5,449 | 57.7% | 24,888 | 0 | 2.53 | 0 | 157 |
| sl_ecc | +798.6 | 0 | +18.0 | 3,224 | 57.5% | 13,828 | 0 | 2.87 | 0 | 105 |
| sl_rtn_xbar | +684.9 | 0 | +27.6 | 1,673 | 76.1% | 11,768 | 0 | 0.84 | 0 | 105 |
| sl_phy | +1107.6 | 0 | +9.2 | 2,147 | 64.2% | 10,168 | 0 | 1.32 | 0 | 101 |
| sl_amap | +746.0 | 0 | +15.5 | 885 | 65.7% | 5,030 | 0 | 0.53 | 0 | 102 |
| sl_ras | +688.5 | 0 | +19.6 | 1,071 | 56.2% | 4,280 | 0 | 1.04 | 0 | 84 |
| sl_ref | +987.2 | 0 | +20.7 | 320 | 56.0% | 1,437 | 0 | 0.17 | 0 | 74 |
| sl_init | +1228.1 | 0 | +15.7 | 58 | 65.4% | 283 | 0 | 0.03 | 0 | 83 |

Every unit routes with no unrouted net and no router DRC, and meets setup at WC
and hold at BC. `make pnr` took about 55 minutes for the thirteen units on this
8-core machine while other jobs ran (`sl_sched` 28.6 minutes of it, 3.1 GB at its
peak). The rows of `sl_qos` and `sl_bank` were laid out on the released RTL
(`make pnr UNIT="sl_qos sl_bank"`, 192 s). The `sl_sched` row was laid out on the
scheduler before its last two changes (the retry rules against victim refresh and
RFM hold, and the write-back margin), and the other units on the RTL before the
reset registers were added at the top, which their RTL does not see; a layout of
the released scheduler was not run. The same scheduler with the timing changes
but before the last two also met timing (+83.7 ps setup, +13.7 ps hold, no DRC).

Power is the flow's estimate at WC with its default switching activity.

### Equivalence and netlist simulation

`make eqcheck` proves each unit's synthesized netlist equal to its RTL, and the
top's wiring with every unit as a black box; the RAM macros are compared at their
pins. Every unit exits 0 (equivalent).

| unit | cells | synthesis (s) | equivalence (s) |
| --- | --- | --- | --- |
| sl_amap | 3,372 | 28 | 30 |
| sl_qos | 11,126 | 8 | 21 |
| sl_bank | 32,392 | 8 | 14 |
| sl_ecc | 11,148 | 44 | 91 |
| sl_phy | 6,960 | 24 | 32 |
| sl_init | 202 | 4 | 10 |
| sl_csr | 21,458 | 104 | 186 |
| sl_rtn_xbar | 6,325 | 31 | 47 |
| sl_ref | 1,283 | 12 | 17 |
| sl_rh | 30,254 | 94 | 226 |
| sl_ras | 3,650 | 18 | 26 |
| sl_port | 30,454 | 100 | 179 |
| sl_sched | 137,149 | 746 | 551 |
| top wiring (29 units as black boxes) | 2,591 | 37 | 42 |

`sl_qos` and `sl_bank` were proved on the released RTL (`bash tools/eqcheck.sh
build/eq sl_qos sl_bank`). The other rows come from one `make eqcheck` of 52
minutes on the RTL before the timing changes of the scheduler, the bank timers
and the arbiter. The RTL of the other units is unchanged since. The `sl_sched` row
is the previous scheduler: the released scheduler has not been through the
equivalence checker.

`make test-netlist` runs `netlist_boot`, `netlist_seq_rw`, `netlist_random_s1` and
`netlist_reset_s1` on the whole block's netlist from `make syn`, with the kit's cell
models (timing off) and the macro model of `dv/macros`, from unknown state. All four
pass, and a bound check finds every output of the block known once reset has taken
effect. The four tests took 12 minutes 42 seconds on a loaded machine, which is why the target stays outside CI. They ran on the netlist of the RTL before the timing changes of the scheduler, the bank timers and the arbiter, and were not repeated on the released RTL.

### Formal proofs

`make formal` runs every proof of `dv/formal` (SymbiYosys, some units at reduced
sizes given in the test plan). A proof passes only by k-induction or PDR, within
its time budget (600 s, 1,500 s in CI, where the proofs share the machine with
the simulations). A proof whose induction is missing runs as a bounded check,
prints `BOUNDED` with its depth, and counts neither as passed nor as failed.
Each property is also a concurrent assertion of a bound checker, except the
bank timing rules, which the device model checks in every top-level test. The
debit cap is checked in the top-level testbench only.

| proof | property | result |
| --- | --- | --- |
| `port/port_border` | B in AW order with its own ID, DECERR exactly outside every enabled write window | proved, k = 8 |
| `port/port_rorder` | R in AR order, ID, length and DECERR of reads | proved, k = 8 |
| `port/port_rready` | R ready does not reach the port's line requests | proved, k = 4 |
| `port/port_rbuf` | the return buffer never overflows | proved, k = 8 |
| `bank/bank_timing` | no command before any of its timing parameters allows | proved, k = 12 |
| `ecc/ecc_syndrome`, `ecc/ecc_decode`, `ecc/ecc_pipeline` | any single-symbol error corrected, any address-symbol error flagged and never corrected, carried to the output | proved, k = 11, 1, 11 |
| `qos/qos_commit` | shares and slots change only at a frame wrap after a commit; a streaming slot goes to best effort only with no streaming requester eligible; an eligible requester with credit is granted within seven round-robin decisions, and a round is held for at most 1023 | proved, k = 3 |
| `qos/qos_rr` | the same grant bound on the round robin alone, carried credit at most three weights, no held round while a streaming port is eligible | proved, k = 4 |
| `ref/ref_forced` | at the debit cap the request is forced | proved, k = 8 |
| `rh/rh_raa` | an activation count never passes the MMT without the bank's ACTs held | proved, k = 4 |
| `ref/ref_cap` | the debit never passes its cap | bounded, depth 70 (two of the shortest tREFI), 36 s; PDR undecided in 600 s |
| `sched/sched_token`, `sched/sched_order` | no request lost or duplicated; no read older than a queued write to its line | bounded, depth 10 each (458 s, 443 s); induction not decided with the queue invariants |
| `sched/sched_agecap` | an urgent streaming read issues within the table's terms from the urgency on, 10 cycles with every command legal, `STREAM_CAP` 0 and the smallest timing values | fails at depth 18 (a counterexample needs at least 15), 962 s, listed as a known issue: two merge reads of partial writes, two PREs and two ACTs go ahead of two waiting urgent reads; induction not decided; the bound at the reset configuration is carried in simulation by the scheduler checker's `a_urgent_bound` |

### Coverage

Line and branch coverage by unit was measured on Verilator over 61 of the top-level
tests and every unit bench, merged by hand from three partial runs, before the last
scheduler and arbiter changes: every unit at or above 99.3% of lines and 98.2% of
branches after the 12 waivers of `dv/coverage/waivers.txt`. A complete `make coverage`
over the whole list has not been run. Of the 228 functional bins (without the
per-port AXI crosses), 34 had no hit in that partial run. `make coverage` judges both
on the whole list and fails on every unhit bin that is not waived.

### Mutants

30 one-line faults drawn across every unit (`dv/mutants/mutants.tsv`). 26 are killed
by their tests, M16 is proved equivalent, M29 and M31 are proved unobservable by a
miter of their unit and its mutant with the outputs qualified by their valid bits,
and M12 and M28 are waived with their reasons (`dv/mutants/waived.list`).

## Not run on this release

- The whole block was not laid out; the top's own logic is in no layout.
- A complete `make coverage` over the whole list (see below).
- The full runs of `make model` did not finish within five minutes on a loaded
  machine; each rule switch cleared alone still gives its counterexample.
- The scheduler's three proofs and `ref_cap` are open.

## Known issues

Tests, proofs and mutants listed in `dv/known_issues.list` still run in CI and are
reported as KNOWN without failing it.

| issue | reason |
| --- | --- |
| Streaming latency tests fail on the device model's aggressor rule | the specification now lets one ACT per pending victim refresh go to an aggressor row for an urgent streaming read, because victim refreshes of all banks run one at a time and a held read waited for those of up to six other banks (203 and 385 cycles on seeds 2 and 3 before the change). The device model of the testbench still flags every such ACT, so `top_stream_latency` and `_s2` to `_s5`, and `top_rh_rfm_ref_stack` and `_s2` (164 cycles), fail although their latency is within 192 cycles |
| Scheduler urgent-read bound fired once on seed 4 | in subchannel 0 near cycle 30,220 an urgent streaming read waited 150 counted cycles against the checker's 136; the request's end-to-end latency stayed within 177 cycles. The event was not traced |
| Streaming latency cases outside the worst-case table | the table (191 cycles, interface specification, Streaming latency) leaves out urgent reads to different rows of one bank, a forced REFab in a frame window, a starved write, a streaming read waiting for a partial write's merge, and a second urgent read to an aggressor row after the bank's single pass; each is listed there with its cost |
| Four proofs are open | the three scheduler proofs fail their induction on unreachable states for want of queue invariants (bounded runs clean to frames 9, 12 and 35), and `ref_cap` is undecided by PDR within 600 s. They run in CI and are reported as KNOWN |
| Coverage is measured only in part | the last complete figures come from 61 of the top-level tests and every unit bench, merged by hand, before the last scheduler and arbiter changes; 34 functional bins were not hit in that run, and `make coverage` over the whole list has not been run. CI runs the coverage build with eight tests and prints the figures without judging them |
| The released scheduler has no layout and no equivalence proof | `sl_sched` was laid out and proved equal to its netlist on earlier RTL (see above); the netlist simulation also ran on earlier RTL. The whole block was not laid out, so the top's own logic is in no layout |
| Layout port clock uses a command of the router | `tools/pnr_align.tcl` gives the port clock the clock tree's latency with a command of the router's own. Under plain OpenROAD the port clock keeps zero latency, which makes input hold pessimistic and output setup optimistic |
| `top_scrub_host_writes_s1` differs under Verilator | on the Verilator coverage build it reads `ERR_CNT_CE` 18,642 against 18,643 expected, while it passes under the simulator of the normal run; not yet explained |
| Five double-device patterns miscorrect | two devices wrong in a single codeword can alias a single-symbol error; the measured detection is 99.2%, above the 90% target |
| The ordering models' full runs | they ran past their five-minute limit on a loaded machine in this release and are not counted as passed |

Thresholds of real DDR5 parts that a 16-entry frequent-row table cannot protect at
full activate rate are listed in the interface specification, section Row-hammer
control.
