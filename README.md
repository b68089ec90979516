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
`make test-top`, `make mutants`, `make model` (needs the Debian package `rumur`),
`make syn`.

## Measured results

See the sections below; every figure names the make target that measured it.

## Known issues
