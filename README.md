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
- Refresh per rank with a signed debit: REFab pulled in inside the window that a
  `frame_sync` edge opens (only when it ends before the window closes), postponable
  same-bank refresh rounds inside a frame that wait for queued streaming reads, forced
  refresh at the debit cap, an all-bank mode, and self-refresh entry and exit.
- Row-hammer control per bank: a 10-bit activation count that asks for RFMsb at
  `RAA_IMT` and holds ACTs and forces it at `RAA_MMT`, and a 16-entry Misra-Gries
  table per bank (in the RAM wrapper, read and written back once per ACT) that hands
  victim refreshes of both neighbours to the scheduler at mitigation priority and
  charges each one to a mitigation slot of the arbiter's frame.
- Reliability unit: CE, UE and misaddressed counters, an 8-record error log with
  address and syndrome, interrupts with mask and write-one-to-clear status, and a
  CSR-paced patrol scrubber over both subchannels that writes corrected lines back.
- CSR-programmed initialization sequencer and an APB4 register file with a C header
  (`sw/sl_ddrc_regs.h`), per-port bandwidth and worst-latency counters and per-bank
  activate and mitigation counters.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | the design, `sl_defs.vh` with every shared width, encoding and register field, `sl_ddrc.f` file list, `lint.vlt` lint waivers |
| `dv/` | bound checkers, unit testbenches (`dv/unit/*`), the top-level testbench (`dv/tb`), test lists (`dv/tests`), the Verilator build of the top-level testbench (`dv/verilator`), ECC vector generator, mutant table and scripts |
| `doc/` | interface specification, architecture, ordering models, design review, test plan |
| `model/` | Murphi models of the same-line protocol and the pick pipeline |
| `syn/` | timing constraints |
| `sw/` | C register header |
| `tools/` | the team's tool commands (simulator, synthesis, router, equivalence checker), see `tools/README.rst` |

## Building and testing

The test command is `make ci`. It runs lint (Verilator `-Wall`, slang, Verible
formatting), the elaboration check (no latch, loop, undriven or multiply driven net),
the register-header check, the ECC vector check, every unit and top-level test with
every unit checker bound, one top-level test on the Verilator build, and the mutants
of the units whose own tests pass, and ends with one line `N passed, N failed`.
`.ci/run` installs what it needs and calls it.

Other targets: `make lint`, `make elab`, `make test`, `make test-<unit>`,
`make test-top`, `make test-top-verilator` (four top-level tests on the Verilator
build), `make mutants`, `make mutants-prove` (eqy), `make model` (needs the Debian
package `rumur`), `make syn`.

## Measured results

Every figure below was measured by the make target named beside it, on the
design as committed. The requirement's figure is the target; none was changed
to fit a result.

| figure | target | measured | make target (test) |
| --- | --- | --- | --- |
| Single-device faults corrected | 100% | 210 of 210 (all ten devices, random and all-bits) | `make test-ecc` (`ecc_vectors_s1`) |
| Single-symbol address mismatches flagged | 100% | 80 of 80 | `make test-ecc` |
| Double-device faults detected | at least 90% | 640 of 645 (99.2%), 5 miscorrected and printed, none returned OKAY | `make test-ecc` |
| Sequential streaming reads, data-bus utilization, refresh running | at least 85% | 99.1% | `make test-top` (`top_util_seq`) |
| 2:1 random read/write mix, data-bus utilization, refresh running | at least 55% | 66.2% | `make test-top` (`top_util_mix`) |
| Worst streaming latency, AR to first R beat, four streaming ports at 60% of peak, ports 4 and 5 saturating random traffic at 50% row misses, refresh and mitigation active | at most 192 cycles on every request | 176, 181 and 176 cycles on three seeds, 8,888 requests each; per run 60 to 61 REFab, 447 to 448 REFsb, 33 to 36 RFMsb and 228 to 290 victim refreshes | `make test-top` (`top_stream_latency`, `_s2`, `_s3`) |
| Same load with twelve lines failing both reads (retry, then SLVERR) | at most 192 cycles on the other requests | 177 cycles; the failing bursts 78 | `make test-top` (`top_ras_stream_retry`) |
| Streaming reads on a bank due for RFMsb | at most 192 cycles | 92 cycles | `make test-top` (`top_rh_stream_rfm`) |
| Delivered share per port, all six ports saturated (four readers, write-back port writing, host port mixing), 20,000-cycle windows every 1,000 cycles over 100,000 cycles | within 5% | 0.249 to 0.251 against 0.250, 0.124 to 0.126 against 0.125, 81 windows | `make test-top` (`top_share_mix`) |
| Same, with new shares committed mid-run, from the first whole window after the commit | within 5% | 0.249 to 0.251 against 0.250, 0.124 to 0.126 against 0.125, 40 windows after the commit | `make test-top` (`top_share_commit`) |
| Delivered share, six saturated readers | within 5% | 0.250 to 0.253 against 0.250, 0.123 to 0.126 against 0.125 | `make test-top` (`top_share`) |
| Same, one port on a single subchannel, with token-bucket rates | within 5% | 0.242 to 0.254 against 0.250 | `make test-top` (`top_share_one_sc`) |
| Firewall commits between bursts of saturated traffic | DECERR exactly by the window set in force | 46 commits, 6,727 of 9,000 bursts DECERR, every response as predicted | `make test-top` (`top_fw_commit_load_s1`) |
| Slot-frame and weight shares against the formula, unit level | within 5% | ratio 0.999 to 1.0002 | `make test-qos` |
| Same-line protocol model | no error, no deadlock | 330,729 states, no error, 20 s; each of its seven rule switches cleared alone gives its counterexample | `make model` |
| Pick pipeline model | no error, bounded progress | 5,160,850 states, no error, 88 s; with write ageing 4,640,290 states, no error, 90 s; each of its five rule switches cleared alone gives its counterexample | `make model` |

The utilization and latency figures use the DDR5-3200 timing set of the
register reset values and the device model's read latency of 8 cycles. The
streaming test programs `DEBIT_CAP` 2, `MG_THRESH` 16 and `REFW_MULT` 4 so
that forced refresh, RFMsb and victim refreshes occur within its 60,000 cycles.

### Synthesis

`make syn` synthesizes the whole design at the ASAP7 slow corner (RVT, SS) with a
2.5 ns clock, 30% of the period as input and output delay on every data port, and
the RAMs mapped onto the kit's 64 x 64 register-file macros. Its figures move by
up to about 200 ps between runs and design states, so each is given with the run
it came from (`SYN_THREADS=3 make syn` on the committed design).

| figure | value |
| --- | --- |
| cells | 691,336 |
| registers | 130,635 |
| area | 118,635 um2 |
| clock met by synthesis's layout estimate (wires, clock tree, port buffers) | yes, 123 ps to spare |
| worst setup slack before repair (ideal clock, fan-out wires) | +33.6 ps, total negative slack 0 |
| register groups of over 4,096 bits outside the RAM wrapper | none |

By unit (cells, registers and area from the grouped pass in
`build/syn/units_area.rpt`, worst register endpoint before repair from the flat
pass in `build/syn/units.rpt`):

| unit | instances | cells | registers | area (um2) | worst endpoint |
| --- | --- | --- | --- | --- | --- |
| sl_port | 6 | 163,683 | 45,456 | 35,914 | +286 ps |
| sl_amap | 6 | 13,636 | 3,900 | 2,448 | +230 ps |
| sl_qos | 1 | 9,221 | 1,797 | 1,359 | +34 ps |
| sl_sched | 2 | 278,446 | 41,122 | 45,932 | +56 ps |
| sl_bank | 2 | 63,768 | 10,376 | 8,059 | +48 ps |
| sl_ecc | 2 | 21,611 | 3,978 | 3,232 | +962 ps |
| sl_phy | 2 | 13,271 | 4,600 | 2,148 | +326 ps |
| sl_init | 1 | 976 | 56 | 127 | +1142 ps |
| sl_csr | 1 | 16,709 | 4,088 | 2,482 | +370 ps |
| sl_rtn_xbar | 1 | 2,112 | 1,047 | 432 | +1786 ps |
| sl_ref | 2 | 2,248 | 354 | 285 | +266 ps |
| sl_rh | 2 | 64,164 | 12,472 | 12,844 | +423 ps |
| sl_ras | 1 | 2,697 | 933 | 456 | +473 ps |
| top level wiring | - | 28,918 | 0 | 1,707 | - |

No place and route, equivalence check or netlist simulation has been run
(`make pnr` does not exist in this release).

## Known issues

Tests and mutants listed in `dv/known_issues.list` still run in CI and are
reported as KNOWN without failing it.

| issue | reason |
| --- | --- |
| Timing margin at 400 MHz is thin | the committed design meets 2.5 ns before repair with 33.6 ps to spare in one `make syn` run, but the same script gave -71.6 ps on an earlier state of the scheduler (its read-queue row class select, an OR of 64 late candidates ahead of the age pick), and figures move by up to about 200 ps between runs. Place and route adds wire delay that the estimate does not see, and the fast corner and hold are not checked |
| Two of the 30 mutants survive with neither a killing test nor a proof | M29 and M31 each change the reset value of a field that is read only together with its valid bit (the refresh request's rank, the registered all-bank flag of row-hammer control), so no test at the ports can see them. eqy cannot prove them: its partitions take the valid bit as a free input, and the two waivers allowed are taken by M12 and M28. Both are in `dv/known_issues.list`. M16 is proved equivalent (`make mutants-prove`) |
| eqy's sat strategy is not sound for reset values here | it proved equal a mutant that makes an output valid during reset, so `make mutants-prove` runs each partition through the formal engine instead (`dv/mutants/eqy/sl_qos.eqy`) |
| The streaming bound of 192 cycles is measured, not shown | the worst-case table in the interface specification sums to 192 only with `STREAM_CAP` at 15, drain writes that hit their rows and the reset RFM thresholds. The requirement's load (50% row misses, refresh and mitigation active) meets it on three seeds (table above), with as little as one cycle to spare. With `RAA_IMT` 8 and `RAA_MMT` 16 the same load measured 221 cycles in a run outside the test list |
| A forced refresh at the debit cap is not counted by the streaming test | the test counts REFab, REFsb, RFMsb and victim refreshes on the DFI, but a forced REFsb looks the same there as a postponable one. `DEBIT_CAP` 2 makes it likely, and the refresh tests (`top_ref_cap_frame*`) force it on purpose |
| A drain that cannot issue waits 32 cycles for an aged read | a drain write whose bank holds queued read hits gets no PRE, and those reads wait for the drain, so the drain is ended by an aged read after 32 idle cycles. The pick model (`make model`) does not model that PRE rule and so does not cover this case |
| Shares with a port confined to one subchannel | hold only with token-bucket rates programmed as the interface specification describes; with queue limits alone that port gets about 0.19 against 0.25. The mixed-traffic share tests also use bucket rates in proportion to the weights |
| Five double-device patterns miscorrect | two devices wrong in a single codeword can alias a single-symbol error; the measured detection is 99.2%, above the 90% target |
| Line and branch coverage, formal proofs, place and route | not run. The top-level testbench builds and runs under Verilator (`make test-top-verilator`, four tests, about 8 minutes on two jobs, most of it the C++ compile), which is what coverage will be measured on. Place and route, the fast corner, hold, the equivalence check and netlist simulation have not been run |

Thresholds of real DDR5 parts that a 16-entry frequent-row table cannot protect
at full activate rate are listed in the interface specification, section
Row-hammer control.
