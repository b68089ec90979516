Test plan
=========

Every unit with its own testbench is checked against a model written from the
interface specification, and the whole block is checked by the top-level
testbench in ``dv/tb``, whose reference model predicts every AXI response and
read value and whose DDR5 device model checks every DRAM timing rule. The lists
``dv/unit/*/tests.list`` and ``dv/tests/top.list`` name every test with its
seed. Tests that fail for a known reason are listed in ``dv/known_issues.list``
and still run.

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
   * - ``top_r_stall``
     - a stalled R channel on one port while the others complete
   * - ``top_reset_*``
     - reset in mid-traffic, then an AXI write, an AXI read and an APB read in
       the first cycle after reset
   * - ``top_stream_latency``
     - worst AR-to-first-R latency of the streaming class under the load of the
       requirements, and the refresh interval
   * - ``top_util_seq``, ``top_util_mix``
     - data-bus utilization for sequential streaming reads and a 2:1 random mix
   * - ``top_share``, ``top_share_one_sc``
     - delivered shares over every 20,000-cycle window, also with one port
       confined to one subchannel

Planned tests
-------------

These cases belong to units that are specified but not yet built (refresh,
row-hammer control and reliability). They are written when the unit lands.

.. list-table::
   :header-rows: 1

   * - Case
     - Expected outcome
   * - Refresh debit at its cap just as a frame starts
     - the forced refresh issues, and the frame window's all-bank refresh is
       issued only if its tRFC1 ends before the window closes
   * - An RFMsb on a bank whose REFsb could become forced before the RFMsb ends
     - the REFsb is issued first in its place, and the streaming latency stays
       within the worst-case table
   * - Refresh management due on a bank holding streaming row hits
     - non-forced maintenance waits while a streaming read to the bank is
       queued; forced maintenance stops column commands to the bank first
   * - Host hammering two rows of one bank with an empty slot table and with no
       mitigation slot
     - victim refreshes issue without waiting for a slot, and no row passes
       the programmed activation threshold between refreshes of its neighbours
   * - Seventeen rows of one bank activated in turn
     - the tracker guarantee 2N/17 + 2M <= T holds in the device model
   * - A failed device, the scrubber running, and host writes to the line being
       scrubbed
     - every later read returns the host data
   * - An uncorrectable error on a streaming read, its retry, then poison
     - one retry into the same slot, SLVERR on the line, one log record
   * - Self-refresh entry and exit under traffic
     - tXS is honoured after SRX and the debit restarts at zero
