# Slamet-DDRC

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
 +----v---------------+                      |                    +-----------+
 | sl_amap x6         |               +------+-------+
 | bit select, hashing|               | sl_rtn_xbar  |
 +----+---------------+               +------^-------+
      |                                      |
 +----v-----------------------------------+  |
 | sl_qos: one grant per cycle, slot      |  |
 | frame, WRR, buckets, reservations      |  |
 +----+------------------------+----------+  |
      | subchannel 0           | subchannel 1|
 +----v-----------+      +-----v----------+  |
 | sl_sched       |      | sl_sched       |--+  decoded lines, forwards
 | RQ 64, WQ 32,  |<---->| ...            |
 | two-stage pick |      +----------------+
 +--+--------+----+        (same per subchannel)
    |        |
 +--v-----+ +v--------+  +-----------+
 | sl_bank| | sl_ecc  |  | sl_init   |
 | timers | | RS enc, |  | init table|
 +--------+ | RS dec  |  +-----+-----+
            +--+------+        |
               |               |
            +--v---------------v--+
            | sl_phy: DFI slots,  |
            | write/read data     |
            +----------+----------+
                       |
                  m_dfi0_* / m_dfi1_*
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
- Per-subchannel FR-FCFS scheduler with a 64-entry read queue and a 32-entry write
  queue, a two-stage pick, read/write batching with watermarks, a write age cap,
  separate streaming and best-effort age caps, same-line forwarding, coalescing,
  read-modify-write of partial lines with poison, and one retry of an uncorrectable
  read.
- Per-bank and per-rank timers for the whole DDR5 timing set, every value a CSR in
  controller cycles.
- x4 chipkill Reed-Solomon code over GF(2^8), eight codewords per line with 8 data,
  2 check and 5 virtual address symbols; any single failed device is corrected and
  an error located on an address symbol is reported as a misaddressed access.
- CSR-programmed initialization sequencer and an APB4 register file with a C header
  (`sw/sl_ddrc_regs.h`).

The refresh unit, row-hammer control and the reliability unit (error log, patrol
scrub) are specified in the interface document but are not yet in the RTL. Their
inputs to the scheduler, arbiter and register file are tied to their idle values
at the top, so this release issues no refresh: see Known issues.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | the design, `sl_defs.vh` with every shared width, encoding and register field, `sl_ddrc.f` file list, `lint.vlt` lint waivers |
| `dv/` | bound checkers, unit testbenches (`dv/unit/*`), the top-level testbench (`dv/tb`), test lists, ECC vector generator, mutant table and scripts |
| `doc/` | interface specification, architecture, ordering models, design review |
| `model/` | Murphi models of the same-line protocol and the pick pipeline |
| `syn/` | timing constraints |
| `sw/` | C register header |
| `tools/` | the team's tool commands (simulator, synthesis, router, equivalence checker), see `tools/README.rst` |

## Building and testing

The test command is `make ci`. It runs lint (Verilator `-Wall`, slang, Verible
formatting), the elaboration check (no latch, loop, undriven or multiply driven net),
the register-header check, the ECC vector check, every unit and top-level test, and
the mutants of the units whose own tests pass, and ends with one line
`N passed, N failed`. `.ci/run` installs what it needs and calls it.

Other targets: `make lint`, `make elab`, `make test`, `make test-<unit>`,
`make test-top`, `make mutants`, `make mutants-prove` (eqy), `make model` (needs the Debian package `rumur`),
`make syn`.

## Measured results

Every figure below was measured by the make target named beside it. The
requirement's figure is the target; none was changed to fit a result.

| figure | target | measured | make target (test) |
| --- | --- | --- | --- |
| Single-device faults corrected | 100% | 210 of 210 (all ten devices, random and all-bits) | `make test-ecc` (`ecc_vectors_s1`) |
| Single-symbol address mismatches flagged | 100% | 80 of 80 | `make test-ecc` |
| Double-device faults detected | at least 90% | 640 of 645 (99.2%), 5 miscorrected and printed, none returned OKAY | `make test-ecc` |
| Sequential streaming reads, data-bus utilization | at least 85% | 100.0% | `make test-top` (`top_util_seq`) |
| 2:1 random read/write mix, data-bus utilization | at least 55% | 68.0% | `make test-top` (`top_util_mix`) |
| Delivered share per port, every 20,000-cycle window, six saturated ports | within 5% | 0.250 to 0.253 against 0.250, 0.123 to 0.126 against 0.125 | `make test-top` (`top_share`) |
| Same, one port on a single subchannel, with token-bucket rates | within 5% | 0.249 to 0.250 against 0.250 | `make test-top` (`top_share_one_sc`) |
| Worst streaming latency, AR to first R beat | at most 192 cycles with refresh and mitigation active | 145 cycles over 8,888 requests, without refresh or mitigation (not built); the test fails on its refresh check | `make test-top` (`top_stream_latency`) |
| Slot-frame and weight shares against the formula, unit level | within 5% | ratio 0.999 to 1.0002 | `make test-qos` |
| Same-line protocol model | no error, no deadlock | 307,649 states, no error, liveness proved | `make model` |
| Pick pipeline model | no error, bounded progress | 3,898,150 states, no error; with write ageing 5,516,652 states, no error | `make model` |

The utilization and latency figures use the DDR5-3200 timing set of the
register reset values and the device model's read latency of 8 cycles.

### Synthesis

`make syn` synthesizes the whole design at the ASAP7 slow corner (RVT, SS) with a
2.5 ns clock, 30% of the period as input and output delay on every data port, and
the RAMs mapped onto the kit's 64 x 64 register-file macros.

| figure | value |
| --- | --- |
| cells | 572,978 |
| registers | 113,874 |
| area | 98,254 um2 |
| clock met by synthesis's layout estimate (wires, clock tree, port buffers) | yes, 22 ps to spare |
| worst setup slack before repair (ideal clock, fan-out wires) | -144 ps |

Worst register endpoint of each unit before repair (`build/syn/units.rpt`):

| unit | slack | path |
| --- | --- | --- |
| sl_qos | -144 ps | address map decode at the map register's output, through the grant, into the insert register (`u_amapN.addr_reg` to `u_qos.ins_row_reg`) |
| sl_sched | -4 ps | write-queue bank into the read-queue column pick |
| sl_port | +177 ps | map output into the write side's admission sequence |
| sl_amap | +221 ps | |
| sl_csr | +420 ps | |
| sl_bank | +642 ps | |
| sl_phy | +840 ps | |
| sl_ecc | +861 ps | |
| sl_init | +941 ps | |
| sl_rtn_xbar | +1772 ps | |

No place and route, equivalence check or netlist simulation has been run yet
(`make pnr` does not exist in this release).

## Known issues

Tests listed in `dv/known_issues.list` still run in CI and are reported as
KNOWN without failing it.

| issue | reason |
| --- | --- |
| No refresh, refresh management, victim refresh or self-refresh is issued | the refresh unit `sl_ref` and row-hammer control `sl_rh` are specified but not built; the scheduler's interfaces for them are built and unit-tested, and tied idle at the top. DRAM contents are therefore not retained over time. `top_stream_latency` fails on the device model's refresh check |
| No error log, error counters, error interrupts or patrol scrub | the reliability unit `sl_ras` is not built; corrected data, SLVERR, retry and poison work. `top_ecc_kill_s1`, `top_ecc_kill_s2`, `top_ecc_misroute` and `top_poison` fail on their counter checks only |
| Streaming latency under refresh and mitigation is not measured | depends on the two units above; the worst-case table in the interface specification sums to 192 cycles only with `STREAM_CAP` at 15 (its reset value) and drain writes that hit their rows; with the requirement's 50% row misses each drain write that opens its own row adds up to 31 cycles, so the bound is not shown for that load |
| Shares with a port confined to one subchannel | hold only with token-bucket rates programmed as the interface specification describes; with queue limits alone that port gets about 0.19 against 0.25 |
| Five double-device patterns miscorrect | two devices wrong in a single codeword can alias a single-symbol error; the measured detection is 99.2%, above the 90% target |
| Three of the 26 mutants in the table survive their tests | M16 is proved equivalent by eqy (`make mutants-prove`); M12 and M28 are waived with their reasons in `dv/mutants/waived.list` (a select value the specification leaves undefined, and a one-cycle reset value that no legal command can read). Two rows left the table because their lines are gone; the remaining four of the 30 are drawn when the refresh, row-hammer and reliability units land |
| A retry does not yet go ahead of maintenance that is not forced | the specification puts a pending retry ahead of every request but forced maintenance on its banks; the scheduler still lets a victim refresh or a non-forced refresh take the row slot first. Neither is issued in this release, because their units are not built |
| The scrub write-back waits one or more cycles | the specification inserts it in the cycle of the scrub decode, ahead of that cycle's grant; the scheduler holds it in a one-line register and inserts it in the next cycle with no write insert, dropping it if a host write to the line is queued or arrives first. The line still ends with the host data, but the drop counts differ. Only the scheduler's unit bench exercises it, because the scrubber is not built |
| Bound checkers are not loaded in the top-level testbench | they run in every unit testbench |
| Line and branch coverage, formal proofs | not yet run. Every unit bench builds and runs under Verilator; the top-level bench passes Verilator's lint with `--timing` and ran under Verilator in an earlier state, but its full build of the current state was not completed, and CI does not run Verilator simulations |
| Timing margin at 400 MHz is thin | synthesis's layout estimate meets 2.5 ns with 22 ps to spare; before repair the map decode into the arbiter's grant is at -144 ps and the scheduler's column pick at -4 ps (table above). Place and route, the fast corner, hold and the equivalence check have not been run |

Thresholds of real DDR5 parts that a 16-entry frequent-row table cannot protect
at full activate rate are listed in the interface specification, section
Row-hammer control.
