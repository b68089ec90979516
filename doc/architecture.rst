Slamet-DDRC architecture
========================

Slamet-DDRC is one DDR5 channel controller with six AXI4 ports in front and
two independent 40-bit subchannels behind. Everything runs on one 400 MHz
clock with one synchronous reset, and ``frame_sync`` is the only asynchronous
input. This document walks through the design unit by unit, for a colleague
who is about to work on it. What is seen at the ports and registers, and
every number a testbench needs, is in the interface specification. Here we
explain how the units produce it.

Overview
--------

A read travels like this. The port (``sl_port``) accepts the burst, checks it
against its firewall windows and cuts it into 64-byte line requests, each of
which first reserves a slot in the port's own return buffer. The map
(``sl_amap``) turns the line address into subchannel, rank, bank group, bank,
row and column. The arbiter (``sl_qos``) grants at most one line per cycle for
the whole channel and inserts it into the read queue of its subchannel. The
scheduler of that subchannel (``sl_sched``) picks the DRAM commands with the
help of the bank timers (``sl_bank``), and the PHY port (``sl_phy``) puts them
on the DFI. The read data comes back through ``sl_phy``, is decoded by
``sl_ecc``, leaves the scheduler through a one-line skid, crosses the return
crossbar (``sl_rtn_xbar``) into the port's return buffer, and the port replays
it on R in AR order. Writes take the same path up to the write queue, where
the line waits with its data in the write-data buffer until a write drain
sends it out through the encoder.

::

    s_axi0..5 --> sl_port --> sl_amap ---+
     (x6)           ^          (x6)      |
                    |                    v
                    |                 sl_qos <--- sl_ras (scrub reads)
                    |                    |
                    |         +----------+-----------+
                    |         v                      v
                    |    subchannel 0           subchannel 1
                    |    sl_sched  sl_bank      (the same)
                    |    sl_ref    sl_rh
                    |    sl_ecc    sl_phy  <--> m_dfi0_*, m_dfi1_*
                    |         |                      |
                    +---- sl_rtn_xbar <--------------+

    s_apb --> sl_csr (registers, counters, irq)
    sl_init --> slot 0 of both sl_phy
    frame_sync --> sl_sync --> sl_ref of both subchannels

There is one copy of ``sl_qos``, ``sl_rtn_xbar``, ``sl_ras``, ``sl_init`` and
``sl_csr``. There are six copies of ``sl_port`` and ``sl_amap``, and two of
``sl_sched``, ``sl_bank``, ``sl_ref``, ``sl_rh``, ``sl_ecc`` and ``sl_phy``.
``sl_ddrc`` holds only instances and wiring.

Flow control is simple on purpose. Only the front end can stall: the AXI
handshakes, the port's line requests (valid and ready towards the map and
the arbiter) and the scheduler's return skid. Everything the arbiter grants
is taken by the scheduler without a ready, because the arbiter keeps its own
count of free queue entries. DRAM commands, write data, read data and decoded
lines move at fixed latencies and are never stalled, and a port always takes
a returned line, because the line owns a slot reserved before its request
left the port.

In the port tables below, a width written ``n x w`` is n packed fields of w
bits, field 0 in the low bits.

RAMs
~~~~

All RAMs go through the ``sl_ram_1r1w`` wrapper. Everything else, including
the queue entries that the scheduler compares against bank state every cycle,
is in flops.

.. list-table:: RAMs
   :header-rows: 1
   :widths: 30 18 30 22

   * - RAM
     - Copies
     - Shape
     - Access
   * - Return buffer
     - one per port
     - two halves of 64 x 256
     - line write, beat read
   * - Write-data buffer
     - one per subchannel
     - two halves of 32 x 256
     - line write, half read
   * - Frequent-row tables
     - one per subchannel
     - 64 x 544
     - read-modify-write per ACT

Ports (sl_port)
---------------

Each port has a read side and a write side that share one line-request output.
Each side takes its bursts through two check stages, built from one module
(``sl_port_burst``) that both sides instantiate. The first registers the
AR (or AW) payload at the handshake. In the next cycle the highest byte
address is added up from those registers, and in the cycle after that the
burst is checked against the working windows and ``MAP_CFG``. This gives the
AXI input delay, the 40-bit add and the window compares a cycle each.
``arready`` looks only at the stages and is low while both hold a burst, so
with both full a port takes at most two bursts every three cycles. A
checked read burst is queued as a record in AR order (64 records, one per
return-buffer slot, so that single-line bursts can fill the buffer), and a legal
one is walked line by line by the splitter (INCR in address order, WRAP from
the first line round the container, FIXED once per beat). A read line request
carries an all-ones mask and zero data, and takes the next slot of the return
buffer before it is offered to the map. If the buffer is full, the splitter
waits, which is how a port with a stalled R channel holds back only itself.

The line grant is decided late in the cycle, after the write side has said
whether it wants the request queue. We keep it away from the check stages
and the burst records. Beside the burst that it walks, the splitter holds the
next legal burst in a second slot, and a burst leaves the check stage when
the splitter is idle or that slot is free, which are both register states.
A burst still under its firewall check may take the slot and keeps its
verdict there as the valid bit. When the grant takes the last line of a
burst, the splitter loads the waiting burst, or the one leaving the check
stage in that cycle, so a burst that follows another starts one cycle after
its last line. The source of the splitter's next state is chosen
from registers, and the grant only enables the load.

The return buffer is a ring of 64 line slots. A slot is allocated in AR order,
written as a whole line (both halves) when the crossbar delivers it, and read
one 32-byte half per beat. A per-slot valid bit says that the line has arrived,
and the R side waits at the head slot until it is valid. A narrow burst reads
the same slot for several beats and moves on when the next beat falls into the
next line. A DECERR burst takes no DRAM read and no slot. The R side produces
its beats with ``rresp`` DECERR and ``rdata`` zero in its place in the AR
order. The R side reads a slot in one cycle and registers the beat in a small
output queue in the next, so a line written into the buffer in cycle *t*
gives ``rvalid`` in cycle *t + 2* at the earliest.

The write side has the same two check stages for AW. W beats go into a
four-beat queue, and ``wready`` depends on nothing but the room in it, so
beats can arrive before their AW. The line assembler collects the beats of a
line (data and strobes) into a 512-bit line and a 64-bit mask, and offers the
line once its last beat has arrived. A line whose mask is zero is skipped. A
WRAP burst that starts partway into a line sends that line last, because it is
only complete after the final beats have wrapped back into it. For each burst
the port counts its outstanding lines, and ``wr_admit`` from the arbiter
counts them down in request order. B is sent when the count is zero and the
last beat has arrived, in AW order. DECERR bursts drain their W beats and
queue their B behind the earlier bursts.

The write splitter's beat step waits for the same late line grant, so its
state is kept in a form that the grant only has to enable. Beside the current
line it holds the next line of the burst and a flag that the beat is the last
one, both computed a step ahead from registers. The source of every field is
chosen from register state alone. It is the check stage when the splitter is
idle or on its last beat, and the step values otherwise. A last beat with no burst
waiting loads the idle check stage, which does no harm because the splitter
goes idle in the same cycle. A burst that follows another still starts on the
beat after its last one.

Firewall commit: while ``fw_commit_req`` is high the port holds ``arready``
and ``awready`` low. It copies the four shadow windows into its working set
and pulses ``fw_commit_ack`` in the first such cycle that does not follow an
AR or AW handshake directly. A burst taken in the previous cycle is checked
only in the next one and must still meet the windows of its handshake cycle,
so the commit waits for it.

The byte counters, the worst latency and the DECERR counter live here and are
read by the register file. A DECERR burst is counted, and ``ev_decerr``
pulses, when the verdict leaves the check stages, not when the response goes
out. For the worst latency the port stamps each burst with the cycle of its
AR handshake. In the first cycle ``rvalid`` is high for the burst it takes the
stamp and the current cycle, subtracts them in the next cycle and updates
``PORT_WORST_LAT`` in the cycle after that, so the register follows the first
``rvalid`` by two cycles and a clear in that cycle keeps the new value.

.. list-table:: Ports of ``sl_port``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Controller clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axi_awid``
     - in
     - ID_W
     - AXI write address channel, as at the top level
   * - ``s_axi_awaddr``
     - in
     - 40
     - Byte address
   * - ``s_axi_awlen``
     - in
     - 8
     - Beats minus one
   * - ``s_axi_awsize``
     - in
     - 3
     - Bytes per beat, log2
   * - ``s_axi_awburst``
     - in
     - 2
     - Burst type
   * - ``s_axi_awlock``
     - in
     - 1
     - Exclusive, handled as normal
   * - ``s_axi_awcache``
     - in
     - 4
     - Ignored
   * - ``s_axi_awprot``
     - in
     - 3
     - Ignored
   * - ``s_axi_awqos``
     - in
     - 4
     - Ignored
   * - ``s_axi_awvalid``
     - in
     - 1
     - Handshake
   * - ``s_axi_awready``
     - out
     - 1
     - Handshake, 0 while both check stages are full or a firewall commit is
       pending
   * - ``s_axi_wdata``
     - in
     - 256
     - Write data
   * - ``s_axi_wstrb``
     - in
     - 32
     - Byte strobes
   * - ``s_axi_wlast``
     - in
     - 1
     - Last beat
   * - ``s_axi_wvalid``
     - in
     - 1
     - Handshake
   * - ``s_axi_wready``
     - out
     - 1
     - Handshake, 1 while the W queue has room
   * - ``s_axi_bid``
     - out
     - ID_W
     - Response ID
   * - ``s_axi_bresp``
     - out
     - 2
     - OKAY or DECERR
   * - ``s_axi_bvalid``
     - out
     - 1
     - Handshake
   * - ``s_axi_bready``
     - in
     - 1
     - Handshake
   * - ``s_axi_arid``
     - in
     - ID_W
     - AXI read address channel, as at the top level
   * - ``s_axi_araddr``
     - in
     - 40
     - Byte address
   * - ``s_axi_arlen``
     - in
     - 8
     - Beats minus one
   * - ``s_axi_arsize``
     - in
     - 3
     - Bytes per beat, log2
   * - ``s_axi_arburst``
     - in
     - 2
     - Burst type
   * - ``s_axi_arlock``
     - in
     - 1
     - Exclusive, handled as normal
   * - ``s_axi_arcache``
     - in
     - 4
     - Ignored
   * - ``s_axi_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axi_arqos``
     - in
     - 4
     - Ignored
   * - ``s_axi_arvalid``
     - in
     - 1
     - Handshake
   * - ``s_axi_arready``
     - out
     - 1
     - Handshake, 0 while both check stages are full or a firewall commit is
       pending
   * - ``s_axi_rid``
     - out
     - ID_W
     - Response ID
   * - ``s_axi_rdata``
     - out
     - 256
     - Read data
   * - ``s_axi_rresp``
     - out
     - 2
     - OKAY, SLVERR or DECERR
   * - ``s_axi_rlast``
     - out
     - 1
     - Last beat
   * - ``s_axi_rvalid``
     - out
     - 1
     - Handshake
   * - ``s_axi_rready``
     - in
     - 1
     - Handshake
   * - ``m_req_valid``
     - out
     - 1
     - Line request valid
   * - ``m_req_ready``
     - in
     - 1
     - Line request taken by the map
   * - ``m_req_write``
     - out
     - 1
     - 1 write line, 0 read line
   * - ``m_req_addr``
     - out
     - 34
     - Line address (byte address bits 39:6)
   * - ``m_req_slot``
     - out
     - 6
     - Return slot of a read line
   * - ``m_req_mask``
     - out
     - 64
     - Byte mask of the line, never 0 for a write, all ones for a read
   * - ``m_req_data``
     - out
     - 512
     - Write line data, 0 for a read
   * - ``wr_admit``
     - in
     - 1
     - Pulse per write line of this port granted into a write queue, in request order
   * - ``s_rtn_valid``
     - in
     - 1
     - Returned read line, always taken
   * - ``s_rtn_slot``
     - in
     - 6
     - Slot of the returned line
   * - ``s_rtn_data``
     - in
     - 512
     - Line data
   * - ``s_rtn_resp``
     - in
     - 2
     - OKAY or SLVERR for the whole line
   * - ``cfg_map_cfg``
     - in
     - 32
     - ``MAP_CFG`` for the range check
   * - ``cfg_fw_base``
     - in
     - 4 x 32
     - Shadow ``FW_BASE`` of the four windows
   * - ``cfg_fw_limit``
     - in
     - 4 x 32
     - Shadow ``FW_LIMIT`` of the four windows
   * - ``fw_commit_req``
     - in
     - 1
     - Commit pending (``STATUS.FW_PENDING`` bit)
   * - ``fw_commit_ack``
     - out
     - 1
     - Pulse in the cycle the working set is loaded
   * - ``cnt_rd_bytes``
     - out
     - 32
     - ``PORT_RD_BYTES``
   * - ``cnt_wr_bytes``
     - out
     - 32
     - ``PORT_WR_BYTES``
   * - ``cnt_worst_lat``
     - out
     - 16
     - ``PORT_WORST_LAT``
   * - ``cnt_decerr``
     - out
     - 32
     - ``PORT_DECERR``
   * - ``cnt_lat_clr``
     - in
     - 1
     - Pulse, clears ``PORT_WORST_LAT``
   * - ``ev_decerr``
     - out
     - 1
     - Pulse per burst judged DECERR, at the verdict


Address map (sl_amap)
---------------------

The map is one register stage between the port and the arbiter. It decodes
the line address on its way into the register and keeps the subchannel, bank,
row, column and out-of-range flag beside the request, so the arbiter's
eligibility and grant start from flops. The decode picks line bits with the 32
six-bit selects, then XORs the bank-group and bank bits with the parity of the
row ANDed with the hash masks.

The map CSRs change only while ``CTRL.ENABLE`` is 0, and a new map must also
reach a request that is already held in the register. While the controller is
disabled the register therefore decodes its own held address again every
cycle, and it takes no new request until the held one has left. The arbiter
grants nothing while disabled, so in practice the request stays. A map write
reaches the decoded fields one cycle later, and the register write that sets
``CTRL.ENABLE`` again completes at least two cycles after it, so the first
grant always sees the new map. With the controller enabled only the incoming
request is decoded, and the decoder's input select does not wait for the
grant. The decoded fields load whenever the register is ready for a new
request, whether or not the port offers one, so the late grant reaches only
those fields and the request's own enable. Without a request they hold
whatever the port drives, which nothing reads while the register is empty.
``m_req_oor`` flags a line with an address bit at or above ``RANGE_BITS - 6``,
or whose row lies in the spare reserve. The port never sends such a line, and
a bound assertion checks that. Beside the decoded fields the map registers the
lender index and reserve row of the line's row (``m_req_spare_*``), from the
shared function ``sl_repair_spare``, so that the arbiter can redirect a line of
a spared bank without a second decode.

.. list-table:: Ports of ``sl_amap``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Controller clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``ctrl_enable``
     - in
     - 1
     - ``CTRL.ENABLE``, while 0 the held request is decoded again every cycle
   * - ``s_req_valid``
     - in
     - 1
     - Line request from the port
   * - ``s_req_ready``
     - out
     - 1
     - Request taken
   * - ``s_req_write``
     - in
     - 1
     - Write line
   * - ``s_req_addr``
     - in
     - 34
     - Line address
   * - ``s_req_slot``
     - in
     - 6
     - Return slot
   * - ``s_req_mask``
     - in
     - 64
     - Byte mask
   * - ``s_req_data``
     - in
     - 512
     - Write data
   * - ``m_req_valid``
     - out
     - 1
     - Mapped request valid
   * - ``m_req_ready``
     - in
     - 1
     - Granted by the arbiter
   * - ``m_req_write``
     - out
     - 1
     - Write line
   * - ``m_req_sc``
     - out
     - 1
     - Subchannel
   * - ``m_req_bank``
     - out
     - 6
     - Bank index {rank, bg, ba}
   * - ``m_req_row``
     - out
     - 18
     - Row
   * - ``m_req_col``
     - out
     - 7
     - Column (line within the row)
   * - ``m_req_slot``
     - out
     - 6
     - Return slot
   * - ``m_req_mask``
     - out
     - 64
     - Byte mask
   * - ``m_req_data``
     - out
     - 512
     - Write data
   * - ``m_req_oor``
     - out
     - 1
     - Line address bit at or above ``RANGE_BITS - 6`` set (never for a request the port sends)
   * - ``cfg_map_cfg``
     - in
     - 32
     - ``MAP_CFG``
   * - ``cfg_map_sel``
     - in
     - 8 x 32
     - ``MAP_SEL0`` to ``MAP_SEL7``, word k in bits 32k+31:32k
   * - ``cfg_hash``
     - in
     - 5 x 32
     - ``HASH_BG0..2``, ``HASH_BA0..1`` in register order


Arbiter (sl_qos)
----------------

The arbiter sees the head request of each of the six maps and the scrubber.
In one cycle it computes every requester's eligibility (request for a
subchannel, bucket level, per-port limit over both subchannels, room in the
target queue after the other ports' unused guarantees, and the best-effort
read cap), applies the slot-frame rule at the current slot, and otherwise
picks by weighted round robin. The grant raises ``s_req_ready`` of that port
(or ``s_scrub_ready``), and the line is registered onto ``m_ins_*`` for one
subchannel in the next cycle. A write grant also pulses ``wr_admit`` of its
port.

The request fields of the insert register are kept in one copy per
subchannel, and a copy loads only with a grant into its own subchannel. Each
copy then drives the queue compares of one scheduler only, which halves the
fan-out that synthesis sees before layout buffers it.

The arbiter keeps, per subchannel, per requester and per queue, the number of
entries in use. A grant adds one, each release reported by the scheduler
(``s_rq_free_*``, ``s_wq_free_*``) takes one off, and a scrub write-back
(``s_wq_alloc_*``) adds one for requester 6. The read queue can release two
entries per cycle because a decode and a forward can finish together.

The limits ``RQ_LIMIT`` and ``WQ_LIMIT`` count a port's entries in the queues
of both subchannels, so the arbiter also keeps one read and one write count per
port for the whole channel, updated from the same grants and releases (up to
four read releases per cycle). A port whose lines all map to one subchannel can
then keep as many lines outstanding as a port spread over both. With a
per-queue limit it would hold half as many, and when the DRAM is the
bottleneck its share of the bandwidth would drop to about half. Guarantees
and the best-effort read cap stay per queue, because they protect room in
each queue.

The copy engine of ``sl_repair`` is requester 7, a best-effort reader held to
the read cap like the scrubber, with the weight ``COPY_WEIGHT`` (0 counts as
1) and no guarantee. A copy read is eligible only with room for one entry in
both queues of its subchannel, and its grant counts one entry of requester 7
in each, the write entry being the reservation of its copy write. The
scheduler releases both with port 7. A copy read goes in at its physical
location with its window entry in the slot field.

The lines of the six ports and the scrubber are locked and redirected here.
For each of them we compare the held location with the four window entries of
``sl_repair`` and clear its eligibility on a match, and we compute its
physical location (a lender's reserve row, a PPR staging row or the line
itself) from the map's registers and the repair unit's registers. The lock
puts one 32-bit compare and a four-input OR in front of the eligibility, and
the redirect only passes the grant's select on its way to the insert
register. With repair idle every lock valid and redirect input is 0, so the
grants are those of the arbiter without the copy engine.

The grant path starts from registers and ends in one round-robin pick. Every
term of the eligibility is kept in a register, prepared in the cycle before
from the counts after that cycle's releases. The limit, read-cap and bucket
flags are registered for both outcomes of that cycle's grant, and the grant
only selects one of them. The room takes one sum per requester of the free
entries beyond the other ports' unused guarantees, registered before the
grant, and beside it one bit for the grant of that cycle, which takes an entry
off unless it went to another port that still held some of its guarantee.
The room is then a sign and zero test of that register, picked by that bit,
so the adders never sit between a grant and the next one. The round robin
makes its three picks (eligible with credit, eligible with weight, all
eligible) side by side, and whether any credit or weight is left only selects
one of them. A port that waits at its limit with credit left holds the round
open, and so does one that was eligible in one of the last 8 cycles, unless
a streaming port is eligible. We take
that flag from the registered limit flags, port counts and an 8-deep shift
register of the port's eligibility, so it only adds a select after the picks.
Without the hold, a port whose lines take longer (all on one subchannel, or
reads beside a writer whose entries leave the queue sooner) loses its unused
credit at every reload and falls well below its weight. A reload also carries
up to two weights of unused credit into the next round. The refill
(``weight + min(credit, 2 * weight)``, 10 bits) is computed from registers
only, so the late reload flag and the pick still just select between
precomputed values. The guarantees and the read cap switch on a commit signal of
their own, built from a flop copy of the last-slot flag, so the late
``qos_commit_req`` drives only those selects and not the whole committed set.
The scrubber has no bucket, no limit and no guarantee, and its reads count
towards the best-effort read cap.

Configuration comes from the register file's shadows. The commit lands in the
cycle in which the slot pointer is at the last slot while ``qos_commit_req``
is high. ``qos_commit_ack`` is a combinational pulse in that cycle, the copy of
the slot table, classes, weights, buckets, limits, guarantees and read cap is
taken at its end, and the new set applies from the next cycle with the
pointer at slot 0 and every round-robin credit reloaded. Bucket levels are
kept and clipped to the new size, and every bucket resets full. While a
commit waits, the slot pointer moves every cycle even with nobody eligible,
so a setting that stops every grant can still be replaced. ``FRAME_LEN``
above 64 counts as 64, and owner codes 8 to 15 are free slots. Mitigation
charges (``mit_charge``) are counted, saturating at 255, and consumed by
mitigation slots.

.. list-table:: Ports of ``sl_qos``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Controller clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``ctrl_enable``
     - in
     - 1
     - ``CTRL.ENABLE``
   * - ``s_req_valid``
     - in
     - 6
     - Mapped request of each port
   * - ``s_req_ready``
     - out
     - 6
     - Grant, one bit at most per cycle
   * - ``s_req_write``
     - in
     - 6
     - Write line
   * - ``s_req_sc``
     - in
     - 6
     - Subchannel
   * - ``s_req_bank``
     - in
     - 6 x 6
     - Bank index
   * - ``s_req_row``
     - in
     - 6 x 18
     - Row
   * - ``s_req_col``
     - in
     - 6 x 7
     - Column
   * - ``s_req_slot``
     - in
     - 6 x 6
     - Return slot
   * - ``s_req_mask``
     - in
     - 6 x 64
     - Byte mask
   * - ``s_req_data``
     - in
     - 6 x 512
     - Write data
   * - ``s_scrub_valid``
     - in
     - 1
     - Scrub read request
   * - ``s_scrub_ready``
     - out
     - 1
     - Scrub read granted
   * - ``s_scrub_sc``
     - in
     - 1
     - Subchannel
   * - ``s_scrub_bank``
     - in
     - 6
     - Bank index
   * - ``s_scrub_row``
     - in
     - 18
     - Row
   * - ``s_scrub_col``
     - in
     - 7
     - Column
   * - ``m_ins_valid``
     - out
     - 2
     - Insert into the queue of subchannel 0 or 1, one cycle after the grant
   * - ``m_ins_write``
     - out
     - 2 x 1
     - Write line, one copy per subchannel (subchannel k in bit k)
   * - ``m_ins_port``
     - out
     - 2 x 3
     - Requester 0 to 6, per subchannel
   * - ``m_ins_stream``
     - out
     - 2 x 1
     - Streaming class, per subchannel
   * - ``m_ins_bank``
     - out
     - 2 x 6
     - Bank index, per subchannel
   * - ``m_ins_row``
     - out
     - 2 x 18
     - Row, per subchannel
   * - ``m_ins_col``
     - out
     - 2 x 7
     - Column, per subchannel
   * - ``m_ins_slot``
     - out
     - 2 x 6
     - Return slot, per subchannel
   * - ``m_ins_mask``
     - out
     - 64
     - Byte mask
   * - ``m_ins_data``
     - out
     - 512
     - Write data
   * - ``wr_admit``
     - out
     - 6
     - Pulse per granted write line, per port
   * - ``s_rq_free_valid``
     - in
     - 2 x 2
     - Read entry releases, two per subchannel
   * - ``s_rq_free_port``
     - in
     - 4 x 3
     - Requester of each release
   * - ``s_wq_free_valid``
     - in
     - 2
     - Write entry release per subchannel
   * - ``s_wq_free_port``
     - in
     - 2 x 3
     - Requester of the release
   * - ``s_wq_alloc_valid``
     - in
     - 2
     - Write entry allocated by the scheduler (scrub write-back)
   * - ``s_wq_alloc_port``
     - in
     - 2 x 3
     - Requester of the allocation (6)
   * - ``mit_charge``
     - in
     - 2
     - Mitigation charge pulse per subchannel
   * - ``cfg_qos_cfg``
     - in
     - 32
     - Shadow ``QOS_CFG``
   * - ``cfg_qos_class``
     - in
     - 32
     - Shadow ``QOS_CLASS``
   * - ``cfg_qos_slot``
     - in
     - 8 x 32
     - Shadow ``QOS_SLOT0..7``
   * - ``cfg_qos_port``
     - in
     - 6 x 32
     - Shadow ``QOS_PORT0..5``
   * - ``cfg_qos_bucket``
     - in
     - 6 x 32
     - Shadow ``QOS_BUCKET0..5``
   * - ``qos_commit_req``
     - in
     - 1
     - Commit pending (``STATUS.QOS_PENDING``)
   * - ``qos_commit_ack``
     - out
     - 1
     - Combinational pulse in the cycle the commit lands


Scheduler (sl_sched)
--------------------

Each subchannel has a scheduler with a 64-entry read queue, a 32-entry write
queue and the 32-line write-data buffer. An entry holds the bank, row, column,
requester, return slot, class, age and hazard flags. A write entry also holds
its 64-bit mask and its poison bit, and its data sits in the buffer RAM.

Insertion
~~~~~~~~~

An insert is compared against the other queue in its own cycle (one CAM
compare on bank, row and column). A read that finds an open write to its line
is matched to the youngest one and will be forwarded. A write that finds an
open write with no matched read is coalesced into it, its data and mask merged
into the existing entry through the buffer's byte enables. Entries whose WR
has issued take no part in these compares. A write that is not coalesced
takes the lowest free write entry, which the write queue picks a cycle
ahead. It keeps two registered picks, one for a cycle in which a copy write
is due, which passes over the entry kept for it, and one for any other
cycle, and works both out for every outcome of the current cycle's
allocation and copy write, so those late outcomes and the due flag only
select. A write that finds a queued read
to its line that goes to the DRAM is marked held until that read's final
decode, and a read matched for forwarding holds nothing. A scrub read that
finds an open write finishes at once, with no RD and no write-back.

A scrub write-back waits in a one-line register from the decode of its read
until a cycle with no write insert, whose entry allocation it would share,
and no merge decode, which writes the old-data RAM that it needs too. It then
takes an entry of its own, but only when at least two are free, because the
arbiter decides its grants on its own count and a grant made in cycle *t*
only inserts in cycle *t + 1*. While it waits, an open write to its line in the queue or a host
write to its line at the insert port drops it (``m_swb_drop``), and so does a
full queue. A second write-back that arrives while one waits is dropped.

Pick pipeline
~~~~~~~~~~~~~

Picking takes two stages. In cycle *t* stage 1 prepares the commands of
cycle *t + 1*, and in cycle *t + 1* stage 2 issues them. The row command and
the column command are picked separately.

In stage 1 every entry computes its candidate command from its own registered
bank state and the ``sl_bank`` legality vectors, which in cycle *t* already
give the legality of a command in cycle *t + 1* (RD or WR on a row hit, ACT on
a closed bank, PRE on a conflict). The maintenance block and the queued-hit
flags are folded into the legality vectors bank by bank first, so an entry
selects one bit per command with its bank index.

Stage 1 then picks, for each slot, by the drain state that cycle *t + 1* will
have. In a drain the column slot takes WRs, then merge reads, then the reads
that hold writes and the retries. Outside a drain it takes urgent streaming
reads and retries, then best-effort reads past ``BE_CAP``, then streaming
reads, then best-effort reads, then merge reads. The
row slot takes the rows of writes first in a drain, and otherwise those of
the reads in the same class order and then writes. Each queue uses its age
matrix to find the winning candidate of every group of eight entries, and the
one candidate that no other candidate beats, whose group wins. The two
compares run side by side from the candidates. Because the pick order is
strict and total, the unbeaten candidate is always its own group's winner.
The fields of each group's winner and the one-hot winning group are
registered. The read queue has eight groups and the write queue four.

The read row pick registers only the bank, the exempt bit and the open bit of
each group winner, together with the one-hot winner inside each group, and
stage 2 selects the winner's row and index from the entries with that one-hot.
A read entry's row is written only at its insert, which takes an entry that
is not valid, and a candidate is always valid, so the row is the same in both
cycles. This keeps the wide row select off the row candidates, which come
late from their bank selects.

The read queue has no class select in front of its age pick. Choosing the
class first needs an OR over all 64 candidates, and each candidate is already
late from its bank select. Instead the class order is folded into the matrix
that the pick compares against: entry *j* beats entry *i* when its class is
higher, or when the classes are equal and *j* is older. Each entry keeps a
two-bit class from its flags (3 for an urgent streaming read or a retry, 2
for a best-effort read past its cap, 1 for streaming, 0 for best effort), so
every pair compares two bits. The class flags and the age
order are flops, so this matrix settles early and the candidates go straight
into the compare. The age order itself is kept as one flop per pair of
entries (2,016 flops), because it is antisymmetric for any two valid
entries. The write queue keeps its plain age matrix and its choice between
WR and merge read.

While a retry waits for its RD, both slots offer only the commands of
retried reads (ACT, PRE and RD), in or out of a drain, and the write queue
offers nothing. The exception is a retry that cannot move for a long time
anyway. The scheduler marks the banks of every REF, RFM, SRE and SRX it
issues until ``sl_bank`` first allows an ACT to them again, and the read
queue registers whether every waiting retry sits in a bank that is marked or
blocked by maintenance. In that case the other requests go on, so a forced
REFsb on a retry's bank no longer stops the reads of the whole subchannel for
tRFCsb. Shorter waits (tRCD, tRP, a column command of the other rank) keep
the hold, because a stream of other commands could otherwise keep the
retry's own command illegal, as a drain of WRs to the other rank would. The
pick field of a read carries its retried flag, so the retry count drops
exactly when a retry's RD issues.

The choice between the two queues depends on the OR of every write candidate,
and that OR comes late because each candidate first selects its bank's
legality bit. We therefore run both age picks of a slot on their own queue's
category and apply the queue choice to the winning groups just ahead of their
register, which keeps it off the age compare. A pick's enable only matters
when that pick has a winner, so it leaves out the OR over the pick's own
candidates, and the enables of the read picks wait for no candidate. At most
one of the twelve registered group winners of a slot is marked. Maintenance
requests are registered beside them and take the row slot whenever one is
offered.

Stage 2 is a one-hot AND-OR select over the twelve registered group winners,
so no priority chain lies between the pick and the bank timers or the DFI.
Neither the entry state nor the legality vectors that stage 1 used in cycle
*t* include the command issued in cycle *t*, so stage 2 covers that command by
dropping:

* a pick whose bank (rank, for a REF, RFM, SRE or SRX pick) was hit by a
  command issued in the previous cycle, where these rank-wide commands hit
  every bank of their rank;
* a column pick after any column command in the previous cycle;
* an ACT pick after an ACT to the same rank in the previous cycle;
* a row pick to the bank of the column command issued in the same cycle (to
  its rank, for a rank-wide command), compared with the column command that
  actually issues after its own drops.
* any pick to a rank in which the maintenance block covers a bank it did not
  cover in the cycle before. Stage 1 saw the old block, and comparing the
  rank alone keeps a per-bank select of the block out of stage 2, which
  feeds the bank timers. Such a pick costs one cycle, and only when a block
  grows.

The issued row command is registered before the queues see it. Each entry
keeps its open and hit flags as of the cycle before, and applies the
registered command in front of its candidate logic, so in cycle *t* its flags
cover every command up to *t - 1*, as the legality vectors do. The open-row
table and its lookup for a new entry work the same way. The issue decision
settles late in stage 2, and this keeps it off the flag updates of all 96
entries.

A REF, RFM, SRE or SRX offer, forced or not, also holds back the column pick
when it goes to the offer's rank. The command needs a cycle with no column command to its
rank, neither in that cycle nor in the one before, and a column stream to the
other banks of the rank at ``CCD_S`` would otherwise never leave one.

These checks run for every group winner in parallel with the select. Stage 2
also checks the current ``rh_act_hold`` and aggressor row for an ACT, while
stage 1 sees the hold one cycle late. A held ACT is therefore never issued,
and a hold that clears costs its bank one cycle. The row field of a read
carries an exempt bit, set for an urgent streaming read, which skips the
aggressor compare. The victim refreshes of a subchannel run one at a time,
and the streams can turn the same row of many banks into aggressors
together, so holding an urgent read for its own pair would put the pairs of
other banks in front of it too.

The bit is set for the first ACT to the aggressor row while its victim
refresh is pending (the pass), and after that while row-hammer control
presents the victim refresh of another bank. Each entry compares its bank
with the presented one, which comes straight from a register of row-hammer
control. The pass and count terms reach the entries through flops of their
own, a cycle late, which is safe because they change only through an ACT to
the bank, which then stays open for tRAS, or when the aggressor clears. A 7-bit count per bank, cleared with the aggressor, clears the bit
for good at 127 ACTs. It counts the registered issued ACTs to the aggressor
row, two cycles late, but ACTs to one bank are tRC apart, so the count
never falls behind an ACT that could pass.

The aggressor compare runs per group winner as well, each winner selecting the
aggressor row of its own bank, and so does the check of an urgent ACT against
a maintenance PRE to another bank. Each winner decodes its registered bank
into a one-hot bank, which selects the hold, the aggressor flag and the 18
bits of the aggressor row. Stage 2 has time for the decode, and carrying the
one-hot bank in the group fields would load every local winner of stage 1 with
16 more bits. At most one winner is marked, so every stage 2 condition is the
OR of its per-winner terms and none waits for the select. The choice between
the maintenance offer and the queue pick then waits only for those ORs and the
compare with the issued column command. An urgent ACT is exempt from the
aggressor compare, so the choice never waits for it, and a queue PRE does not
wait for it either. The bank and row of the row command are not cleared in a
cycle without one, which lets the bank timers decode the bank before the issue
decision settles. Every reader qualifies them with the valid and the command.

To use the row slot in every cycle, stage 1 leaves out of its row candidates
every entry in the bank of the row pick that stage 2 holds in the current
cycle, and every ACT candidate of that rank while that pick is an ACT. It
would otherwise register the same pick again, stage 2 would drop it, and the
row slot would stay empty every other cycle. The queues make this exclusion
from registered state alone, and a pick that stage 2 drops anyway only costs
those entries one cycle. The column drop costs nothing on a stream, because
``CCD_S`` is at least two cycles, and the ACT drop costs nothing because
``RRD_S`` is at least two cycles in any DDR5 timing set.

Batching, partial writes and retry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writes are sent in drains, with watermarks counted on issuable writes only
(not held, not waiting for a merge). ``sl_sched_wq`` registers beside the
issuable count one flag of drain work, which is set while some issuable
write, or some partial write whose merge read can issue, can go on. A write
cannot go on while its bank is blocked by maintenance, still within the
refresh time that the scheduler marks after a REF, RFM, SRE or SRX, holds
an urgent streaming read, or needs a PRE that the queued hits of the bank
forbid, or is held by an older request (see the cross-queue order below).
Waits for ordinary timings do not count. A drain whose writes all
wait on a REFsb therefore ends in a cycle or two, and the reads to the other
banks go on.

A drain with work starts at the high watermark, when no read is pending, or
when a write passes ``WR_CAP``, and only the last of these starts it while an
aged read waits. None starts while an urgent streaming read waits, and one
in progress ends as soon as the read queue's registered urgent flag is set,
whatever it has issued. A best-effort read past ``BE_CAP`` ends it after
``WR_MIN_BURST`` WRs, and the low watermark ends it only while a read is
pending and no write has passed ``WR_CAP``.

The read queue also registers a vector of the banks with a waiting urgent
streaming read. The write queue folds it into its legality vectors, so no
WR, merge read, ACT or PRE of a write goes to such a bank, and the read
queue folds it into those of every entry that is neither urgent nor a
retry. The vector is registered from the entries' aged flags, so the rules
act from the third cycle of urgency, and a WR picked before that can still
issue.

Three holds per entry keep the open row, the PRE and the column slot for the
requests that wait longest, and each comes only from requests that go first.
Both queues keep a pair matrix of bank equality beside their age order,
written at an insert from one row of bank compares, and each hold is an
AND-OR over the other entries of these two matrices and the entries'
registered state, registered a cycle ahead of the pick. The candidates
therefore see one flop per entry and no new bank select.

* The PRE hold of a retry or a read past its cap is set while an older
  retry, urgent read or read past its cap (the last only with no urgent
  read on the bank) hits the open row, and that of a write past ``WR_CAP``
  while an older drain write or merge-ready partial write hits it. With
  tRAS below tRCD two such requests to two rows of a bank would otherwise
  close each other's row before its column command, over and over. Younger
  hits do not count, because a stream of them would keep the PRE off for
  good. No PRE candidate is made for the bank of the previous cycle's ACT,
  whose new hits the holds do not show yet. Between the queues the holds
  come from the cross-queue order below: during a drain a read past its cap
  takes no PRE while an older drain write hits, and a write past
  ``WR_CAP`` none while an older retry, urgent read or read past its cap
  hits.
* The column hold keeps the RD of every younger read, and of every read that
  is neither urgent nor a retry, off a bank on which an older urgent read or
  retry waits for its PRE or ACT and is not held by its aggressor row. In
  the write queue it keeps the WR and merge read of a younger write off a
  bank on which an older write past ``WR_CAP`` needs the PRE and can go on,
  or on which an older read past its cap needs the PRE or the ACT (the ACT
  too, because a younger write's ACT after the read's PRE would take the row
  back). Each such command would restart tRTP or tWR. The read hold is worked out
  from the next value of the aged flag, so it is in place in the first cycle
  of urgency.
* The rank hold keeps the RDs of younger reads, and of reads that are
  neither urgent nor retries, off the other rank while an urgent read or a
  retry hits its open row outside maintenance and an RD there would push
  back its earliest RD. The bank timers give that as a vector
  (``bank_rd_near``) from a second set of counters per rank and bank group,
  loaded only by the rank's own commands, each load less ``RTR``. An RD to
  the other rank every tCCD_S would otherwise never leave the urgent read
  its tRTR, and a hold that ignored the timing would starve the other rank
  while the urgent read waits for its own tCCD_L. Writes need no such hold,
  because a drain ends at the third cycle of urgency and the write queue
  issues nothing outside a drain while an urgent read waits. The one
  exception is the first WR of a starved drain, and holding that WR would
  let the drain and the urgent read wait for each other.

``sl_sched_xq`` keeps the cross-queue order: for every pair of a read entry
and a write entry one flop says that the write is the older and in the same
bank and one that the read is. A pair is written only when one of its entries
is, from one row of bank compares against the other queue (a write that enters
in the cycle of a read insert, a scrub write-back or a copy write, is the
older). From these matrices and the other queue's per-entry state it registers
three flops per entry, a cycle ahead like the queues' own holds: the read's PRE
hold by older drain hits, the write's PRE hold by older aged reads' hits, and
the write's column and ACT hold behind an older aged read that needs its row.
A write held in any of these ways is no drain work, so a drain whose remaining
writes all wait for older requests ends. The read queue also marks the
best-effort reads past ``BE_CAP`` that wait when a drain ends, apart from the
streaming reads, and the next drain waits for their RDs unless a write is
starved or an older write past ``WR_CAP`` waits on the read's bank. The two
matrices are 4,096 flops per scheduler.

A retry is held only by older retries, so no retry waits for a read that the
retry hold stops.
Two more bank vectors tell the scheduler when a victim refresh may start on
such a bank. The first has the banks where an urgent read is held by its
aggressor row after the pass (its ACT was refused and the pass is used). In
the next cycle the queue marks the urgent reads of that bank that are older
than a held read and not held themselves, and it does the same for the bank
of the victim refresh that row-hammer control presents while any read is
held. Younger reads follow the held read in age order anyway. One flag per entry and
per bank keeps the mark until the read's RD, or until the bank's aggressor
is released. The second vector has the marked banks whose marked reads have
all issued their RDs, and the victim refresh of such a bank is offered
whatever urgent reads came after the mark. We keep the mark per entry
rather than counting reads, because a marked read that is later held by the
aggressor must leave the wait, or it would wait for itself.

When a drain ends, the read queue marks the streaming reads that wait, and
a write past ``WR_CAP`` starts no new drain until every
marked read has issued its RD. Under a saturating write load some write is
always past ``WR_CAP``, and without the mark a drain would start again a
cycle or two after the last one, so a group of streaming reads would be
served one or two per drain. A partial write first issues a merge RD with tag ``rmw = 1``, but only once
every older write to its line has issued its WR. The decoded line is merged
under the mask into the buffer, and an uncorrectable merge that takes bytes
from the DRAM sets the poison bit. A host read whose first decode is UE or
MISADDR is re-issued once, at top priority, with the same tag and return
slot, and every write held by it stays held until the retry decodes.

Write data and returns
~~~~~~~~~~~~~~~~~~~~~~

For a WR issued in cycle *t*, the buffer is read so that half *h* of the line
reaches ``m_wdata`` in cycle ``t + WL - 1 + h``. The encoder and ``sl_phy`` each
add a register, so the data leaves on the DFI exactly WL cycles after the WR.
Decoded lines for ports (and forwarded lines from the buffer) go out on
``m_rtn_*`` through a one-line skid, because DRAM data cannot wait when the
crossbar is busy. Forwards use only the cycles that decoded data leaves free.
The oldest read that is ready to forward is registered in one cycle and
launched in the next, when the buffer's read port is not taken by a WR, the
return stage will be empty and no other forward is in flight. Its line comes
out of the buffer RAM a cycle later. A launch clears the registered choice, so
at most one forward leaves every other cycle.
Decode events, scrub completions and write-back drops go to ``sl_ras``.

Maintenance requests from ``sl_ref`` and ``sl_rh`` arrive as valid and done
pairs. A forced request stops ACTs and column commands to its banks, closes
them and issues. A request that is not forced waits while a streaming read to
its banks is queued. Once it starts it closes its banks whatever their queued
row hits, because waiting for them would keep the one maintenance operation
busy while a forced request, perhaps one that a streaming read waits for,
queues behind it. If a streaming read to its banks is queued after it has
started, it gives up its banks and starts again once none is queued.

A victim refresh and a request that is not forced also give way to a waiting
retry. None of them starts while a retry waits for its RD. One that has
already started keeps its place but lifts its block and offers nothing until
the retry's RD has issued. If it had closed its banks or was about to issue,
it goes back to closing them, because the retry, or a read that issued while
the retry waited for its bank's timing, may have opened one.
A request remembers whether it was forced, and one that becomes forced while
it runs stops giving way.

A refresh request may be withdrawn until it issues. The operation then ends
without a done pulse and releases its banks. Its command is offered to stage 2
only in a cycle in which the request is valid, so it issues at most one cycle
after the last cycle of the request. A new operation is chosen in this
order: a forced refresh, a forced RFM, a victim refresh, and then a refresh or
RFM that is not forced and not held back by a streaming read. The victim
refresh goes ahead of postponable work because ACTs to its aggressor row,
which is often a streaming row, are held until it is done (except those of
urgent streaming reads). An RFM or a victim
refresh of a rank in self-refresh does not start until the rank has left it,
so it cannot hold the serialized maintenance while another rank waits for its
SRE. Nor does a victim refresh start on a bank whose ACTs row-hammer control
holds at ``RAA_MMT``, because its victim ACTs pass the hold and would raise
the count further while the forced RFMsb that releases it waits.

.. list-table:: Ports of ``sl_sched``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Controller clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``ctrl_enable``
     - in
     - 1
     - ``CTRL.ENABLE``
   * - ``s_ins_valid``
     - in
     - 1
     - Insert from the arbiter, always taken
   * - ``s_ins_write``
     - in
     - 1
     - Write line
   * - ``s_ins_port``
     - in
     - 3
     - Requester
   * - ``s_ins_stream``
     - in
     - 1
     - Streaming class
   * - ``s_ins_bank``
     - in
     - 6
     - Bank index
   * - ``s_ins_row``
     - in
     - 18
     - Row
   * - ``s_ins_col``
     - in
     - 7
     - Column
   * - ``s_ins_slot``
     - in
     - 6
     - Return slot
   * - ``s_ins_mask``
     - in
     - 64
     - Byte mask
   * - ``s_ins_data``
     - in
     - 512
     - Write data
   * - ``m_rq_free_valid``
     - out
     - 2
     - Read entry releases (decode or forward), up to two per cycle
   * - ``m_rq_free_port``
     - out
     - 2 x 3
     - Requester of each release
   * - ``m_wq_free_valid``
     - out
     - 1
     - Write entry release, or a write that coalesced
   * - ``m_wq_free_port``
     - out
     - 3
     - Requester of the release
   * - ``m_wq_alloc_valid``
     - out
     - 1
     - Scrub write-back inserted into an entry of its own
   * - ``m_wq_alloc_port``
     - out
     - 3
     - Requester (6)
   * - ``bank_act_ok``
     - in
     - 64
     - ACT legal next cycle, per bank
   * - ``bank_rd_ok``
     - in
     - 64
     - RD legal next cycle, per bank
   * - ``bank_wr_ok``
     - in
     - 64
     - WR legal next cycle, per bank
   * - ``bank_pre_ok``
     - in
     - 64
     - PRE legal next cycle, per bank
   * - ``group_ref_ok``
     - in
     - 8
     - REFsb or RFMsb legal next cycle, per {rank, ba}
   * - ``rank_ref_ok``
     - in
     - 2
     - REFab, RFMab or SRE legal next cycle, per rank (SRX while in
       self-refresh)
   * - ``m_row_valid``
     - out
     - 1
     - Row command issued
   * - ``m_row_cmd``
     - out
     - 4
     - ACT, PRE, REF, RFM, SRE or SRX
   * - ``m_row_rank``
     - out
     - 1
     - Rank
   * - ``m_row_bg``
     - out
     - 3
     - Bank group
   * - ``m_row_ba``
     - out
     - 2
     - Bank
   * - ``m_row_row``
     - out
     - 18
     - Row (ACT)
   * - ``m_row_ab``
     - out
     - 1
     - All banks
   * - ``m_col_valid``
     - out
     - 1
     - Column command issued
   * - ``m_col_cmd``
     - out
     - 4
     - RD or WR
   * - ``m_col_rank``
     - out
     - 1
     - Rank
   * - ``m_col_bg``
     - out
     - 3
     - Bank group
   * - ``m_col_ba``
     - out
     - 2
     - Bank
   * - ``m_col_col``
     - out
     - 7
     - Column
   * - ``m_col_tag``
     - out
     - 7
     - RD tag {rmw, entry}
   * - ``m_col_fold``
     - out
     - 31
     - Fold address of the line
   * - ``m_wdata_valid``
     - out
     - 1
     - Write half-line, cycle t + WL - 1 + half for a WR in cycle t
   * - ``m_wdata_half``
     - out
     - 1
     - Half (0: line bytes 0 to 31)
   * - ``m_wdata``
     - out
     - 256
     - Half-line data
   * - ``m_wdata_fold``
     - out
     - 31
     - Fold address for the encoder
   * - ``m_wdata_poison``
     - out
     - 1
     - Write the poison pattern
   * - ``s_dec_valid``
     - in
     - 1
     - Decoded read line
   * - ``s_dec_tag``
     - in
     - 7
     - Tag of its RD
   * - ``s_dec_data``
     - in
     - 512
     - Line data
   * - ``s_dec_result``
     - in
     - 2
     - OK, CE, UE or MISADDR
   * - ``s_dec_synd``
     - in
     - 32
     - Syndrome word
   * - ``s_dec_fold``
     - in
     - 31
     - Fold address
   * - ``m_rtn_valid``
     - out
     - 1
     - Line for a port, held in a one-line skid
   * - ``m_rtn_ready``
     - in
     - 1
     - Taken by the crossbar
   * - ``m_rtn_port``
     - out
     - 3
     - Port
   * - ``m_rtn_slot``
     - out
     - 6
     - Return slot
   * - ``m_rtn_data``
     - out
     - 512
     - Line data
   * - ``m_rtn_resp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``m_err_valid``
     - out
     - 1
     - Decode event (result not OK)
   * - ``m_err_type``
     - out
     - 2
     - CE, UE or MISADDR
   * - ``m_err_port``
     - out
     - 3
     - Requester
   * - ``m_err_retry``
     - out
     - 1
     - From a retry decode
   * - ``m_err_fold``
     - out
     - 31
     - Fold address
   * - ``m_err_synd``
     - out
     - 32
     - Syndrome word
   * - ``m_scrub_done``
     - out
     - 1
     - Pulse per finished scrub read
   * - ``m_swb_drop``
     - out
     - 1
     - Pulse per dropped scrub write-back
   * - ``s_ref_valid``
     - in
     - 1
     - Refresh or self-refresh request
   * - ``s_ref_cmd``
     - in
     - 4
     - REF, SRE or SRX
   * - ``s_ref_ab``
     - in
     - 1
     - All-bank refresh
   * - ``s_ref_rank``
     - in
     - 1
     - Rank
   * - ``s_ref_ba``
     - in
     - 2
     - Bank address of a REFsb
   * - ``s_ref_force``
     - in
     - 1
     - Forced
   * - ``s_ref_done``
     - out
     - 1
     - Pulse when the command issues
   * - ``s_rfm_valid``
     - in
     - 1
     - RFMsb request
   * - ``s_rfm_rank``
     - in
     - 1
     - Rank
   * - ``s_rfm_ba``
     - in
     - 2
     - Bank address
   * - ``s_rfm_force``
     - in
     - 1
     - Forced
   * - ``s_rfm_done``
     - out
     - 1
     - Pulse when the RFM issues
   * - ``s_vr_valid``
     - in
     - 1
     - Victim refresh request
   * - ``s_vr_bank``
     - in
     - 6
     - Bank index
   * - ``s_vr_hot``
     - in
     - 64
     - Bank one-hot, always the decode of ``s_vr_bank``
   * - ``s_vr_row``
     - in
     - 18
     - Victim row to activate
   * - ``s_vr_done``
     - out
     - 1
     - Pulse when the victim row is activated and precharged
   * - ``rh_act_hold``
     - in
     - 64
     - Hold ACTs to the bank
   * - ``rh_agg_valid``
     - in
     - 64
     - Bank has a held aggressor row
   * - ``rh_agg_row``
     - in
     - 64 x 18
     - Aggressor row per bank
   * - ``cfg_sched0``
     - in
     - 32
     - ``SCHED_CFG0``
   * - ``cfg_sched1``
     - in
     - 32
     - ``SCHED_CFG1``
   * - ``cfg_sched2``
     - in
     - 32
     - ``SCHED_CFG2``
   * - ``cfg_tim4``
     - in
     - 32
     - ``TIM4`` (write latency)
   * - ``cfg_ras``
     - in
     - 32
     - ``RAS_CFG``
   * - ``idle``
     - out
     - 1
     - Queues empty and no read in flight


Bank timers (sl_bank)
---------------------

``sl_bank`` watches the commands the scheduler issues and keeps, per bank, the
earliest cycle for the next ACT, RD, WR and PRE, and per rank the ACT spacing,
the four-ACT window, the column spacing by bank group and direction, the
rank-to-rank gap, and the refresh and self-refresh blocks. The outputs are
legality vectors. Those shown in cycle *t* give the legality of a command
issued in cycle *t + 1*, counting every command issued up to cycle *t - 1*.
The command of cycle *t* is left to the scheduler's stage-2 drops. The
commands arrive late in the cycle, so ``sl_bank`` registers them on entry and
applies them to the counters one cycle later. In its own cycle a command only
clears, through a direct term, the legality bits that it blocks two or more
cycles ahead, and a distance D is loaded into its counter as D - 2. The load
values are worked out from the timing registers and registered too, so a
write to the timing set takes effect here one cycle after the register file
holds it. This is safe because the timing set only changes while the
controller is disabled.

The issued row command leaves the scheduler's row slot late in the cycle,
once the slot has chosen between maintenance and the queue pick, so little
of the cycle is left for the bank timers. We therefore register the
legality in factors rather than as whole vectors: one bit per bank for
its own ACT, tRCD and PRE spacing, one per rank and bank group for the ACT
spacing and window and the column spacing in each direction (with the rank
blocks folded in), and two per refresh group for the same-bank refresh
blocks. Each output bit is the AND of its bank's, bank group's and group's
registered factors, so the command only has to reach the factor registers
in its cycle, and the scheduler sees the vectors one AND gate after the
clock. The vectors carry exactly the values that whole registered vectors
would.

The refresh vectors need every bank of a rank or group to be idle (closed,
past tRP and clear of same-bank refresh), which is a wide AND. We take that
AND over the counters and the open flags alone and register the summaries,
and in the next cycle the command, taken from its entry register, only
chooses which summary holds after it. An ACT makes its rank and group busy.
A PRE to all banks leaves them idle if tRP allows it, and a single PRE does
so only if its bank was the one open bank, found by comparing its address
with the registered index of the sole open bank. A refresh or SRX applies
its own block. The AND trees therefore never wait for the command, and the
command reaches no refresh logic in its own cycle. Only the maintenance unit
reads these vectors, on short paths into its own registers, so the choice
after the register costs it little.

The vectors are 0 in reset and valid from the second cycle after reset. "Closed
for tRP" before a refresh or SRE counts from the last PRE that covered the
bank, single or all-bank. An RD followed by a WR to another rank is held for
the larger of tRTW and tRTR. While a rank is in self-refresh, its
``rank_ref_ok`` means that SRX is allowed, and it is 1 from the cycle after
the SRE.

The unit also keeps a 32-bit ACT counter per bank, read by index with one
cycle of latency for ``BANK_ACT``. A read whose index is presented in cycle
*t* includes every ACT up to cycle *t - 2*.

.. list-table:: Ports of ``sl_bank``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Controller clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_row_valid``
     - in
     - 1
     - Issued row command
   * - ``s_row_cmd``
     - in
     - 4
     - Command
   * - ``s_row_rank``
     - in
     - 1
     - Rank
   * - ``s_row_bg``
     - in
     - 3
     - Bank group
   * - ``s_row_ba``
     - in
     - 2
     - Bank
   * - ``s_row_ab``
     - in
     - 1
     - All banks
   * - ``s_col_valid``
     - in
     - 1
     - Issued column command
   * - ``s_col_cmd``
     - in
     - 4
     - RD or WR
   * - ``s_col_rank``
     - in
     - 1
     - Rank
   * - ``s_col_bg``
     - in
     - 3
     - Bank group
   * - ``s_col_ba``
     - in
     - 2
     - Bank
   * - ``bank_act_ok``
     - out
     - 64
     - ACT legal next cycle
   * - ``bank_rd_ok``
     - out
     - 64
     - RD legal next cycle
   * - ``bank_wr_ok``
     - out
     - 64
     - WR legal next cycle
   * - ``bank_pre_ok``
     - out
     - 64
     - PRE legal next cycle
   * - ``group_ref_ok``
     - out
     - 8
     - REFsb or RFMsb legal next cycle, per {rank, ba}
   * - ``rank_ref_ok``
     - out
     - 2
     - REFab, RFMab or SRE legal next cycle, SRX while in self-refresh
   * - ``cfg_tim0``
     - in
     - 32
     - ``TIM0``
   * - ``cfg_tim1``
     - in
     - 32
     - ``TIM1``
   * - ``cfg_tim2``
     - in
     - 32
     - ``TIM2``
   * - ``cfg_tim3``
     - in
     - 32
     - ``TIM3``
   * - ``cfg_tim4``
     - in
     - 32
     - ``TIM4``
   * - ``cfg_tim5``
     - in
     - 32
     - ``TIM5``
   * - ``cnt_idx``
     - in
     - 6
     - Bank of the counter read
   * - ``cnt_act``
     - out
     - 32
     - ``BANK_ACT`` of that bank, one cycle later


Refresh (sl_ref)
----------------

``sl_ref`` decides when each rank of its subchannel is refreshed and hands
the scheduler one request at a time on ``m_ref_*``. Per rank it keeps a
signed debit, a 16-bit interval timer, the four done bits of the REFsb round
and a self-refresh state (running, in self-refresh, waiting for tXS after
SRX). The timer counts only the cycles in which the rank refreshes and adds
one to the debit when it reaches ``REFI - 1``. A REFab, or the REFsb that
completes a round, takes one back. The debit is compared with the cap and the
floor on its own 5 bits, and the thresholds that need an add (``REFI - 1``,
``REFI - RFMSB - 41``, ``RFC1 + 3``) are worked out from the registers one
cycle earlier, so no compare has an adder in front of it.

Every cycle each rank works out the one request it wants, in this order:
SRX when ``SR_REQ`` has cleared, SRE when it is set, a forced refresh at the
cap (a REFab with ``SB_MODE = 0`` or while the window still fits one, else
the next REFsb of the round),
a forced REFsb for an RFMsb that waits on a group that is due soon, a REFab
pulled into a window, and a postponable REFsb (REFab with ``SB_MODE = 0``)
while the debit is positive. The next REFsb of the round is the lowest bank
address not yet done, except that a group with a waiting RFMsb goes first.
The request register then takes the wanted request of one rank, forced ones
first and otherwise the rank that was not served last. A rank gets no
postponable request for ``RFC1`` cycles after its REFab. It could not take one
anyway, and the scheduler, which works on one maintenance request at a time,
would otherwise sit on it for tRFC1 while the other rank and row-hammer
control wait.

The scheduler latches a request and may take a while to close its banks, so
the request on the port must mean the same thing until it is done. We keep
the fields unchanged while ``m_ref_valid`` is high and drop valid for one
cycle, with the old fields, before anything else is offered. The force bit
may rise on the same request, for example when a postponable REFsb reaches
the cap. A postponable request is dropped when its rank no longer wants
exactly it or the other rank has a forced one. A forced request stays until
``m_ref_done``, with two exceptions. A forced REFab whose window no longer
fits it is dropped and replaced by the forced REFsb of the round, and a REFsb
forced below the cap in place of an RFMsb is dropped once that RFMsb no
longer waits (see below). The scheduler gives up
a request in any cycle in which valid is low and issues only in a cycle that
follows one with valid high, so ``m_ref_done`` always belongs to the fields on
the port. After a done, valid stays low for one cycle while the debit and the
round take the command in.

The window is a 16-bit down-counter loaded with ``REF_WINDOW.LEN`` on a
rising edge of the synchronized ``frame_sync``. An offer in cycle *c* allows
an issue on the scheduler's row output in cycle *c + 1*, and the offer of
cycle *c* is decided in cycle *c - 1*. The row command then passes the DFI
command register and is sampled by the PHY one edge after that, so a REFab
on the row output fits while the counter is above ``RFC1``, and the fit flag
asks for ``RFC1 + 3`` cycles left in the cycle of the decision. It is
registered from the counter (``left >= RFC1 + 4`` one cycle ahead), and in
the cycle of the edge itself it is taken from a registered ``LEN >= RFC1 +
2``, because the counter only loads at the end of that cycle. That is what
lets a debit that is at the cap as the window opens get its REFab.

``ref_soon`` and ``rfm_pend`` implement the rule that keeps an RFMsb and a
forced REFsb from stacking. ``ref_soon[g]`` is registered and high when the
REFsb of group ``g = {rank, ba}`` is still to do in this round, ``SB_MODE`` is
1, and the debit is at the cap or one below it with the next timer step at
most ``RFMSB + 40`` cycles away. The 40 cycles cover what an RFMsb offered
just before ``ref_soon`` rises still passes before it starts: our output
register, the one in ``sl_rh``, the scheduler's latch and offer registers and
the closing of its banks after a last WR (WL, tWR, tRP). When ``sl_rh`` has an RFMsb waiting for that group
(``rfm_pend[g]``), ``sl_ref`` offers the REFsb as forced instead, and
``sl_rh`` holds its RFMsb until the REFsb has lowered the activation counts.
``ref_soon`` lags the round and the debit by a cycle, so the forced REFsb
also needs the group's soon bit of the current cycle. In the cycle after a
round is paid the registered bit of its last group is still high, and without
that term a waiting RFMsb of the group would force a REFsb of the next round
with the debit below the cap.

The scheduler can take an RFMsb in the cycles before ``ref_soon`` of its
group rises, and it issues it once its banks are closed. The REFsb that
``sl_ref`` forces for the still waiting RFMsb is then no longer needed, and
issued after the RFMsb it would pay a refresh that the debit does not owe yet.
We mark a request forced for an RFMsb (``req_rfm_reg``) and withdraw it when
``rfm_pend`` of its group falls while the rank is below its cap. The flag
clears when the debit reaches the cap, because the REFsb is then owed anyway.
The withdrawal counts as the rank's turn in the request choice, so a forced
request of the other rank goes next.
``rfm_pend`` falls two cycles after the RFMsb issues, and the REFsb cannot
issue before tRFMsb has passed, so the withdrawal always comes first. For
example, with ``DEBIT_CAP`` 1 an RFMsb taken just before the group became due
soon issues, the forced REFsb is withdrawn three cycles later, and the group's
REFsb of the round follows the next timer step. If the RFMsb leaves a count
of the group at ``RAA_IMT`` or above, ``rfm_pend`` stays high and the REFsb
goes in place of the next RFMsb as before.

Self-refresh entry is a forced SRE per rank in use. The scheduler closes the
rank's banks before it issues it. SRX follows when ``SR_REQ`` clears, and the
rank waits ``XS`` cycles after the SRX reaches the DFI before its debit,
timer and round restart from zero. ``sr_active`` is registered and goes to
``STATUS.SR_ACTIVE`` of the subchannel.

The bound checker ``sl_ref_chk`` asserts the handshake (fields steady while
valid, force never falls, forced requests stay, one idle cycle after a done,
a done only after a valid cycle), the contents of a request against the
self-refresh state, ``sr_active`` against that state, that the debit moves
by one step at a time and a payment never takes it below the floor, that a
REFsb forced below the cap belongs to a group with a waiting RFMsb that was
due soon in the cycle of the decision (``a_refsb_for_rfm``), and that such a
REFsb is withdrawn in the cycle after its group's RFMsb stops waiting while
the debit is below the cap (``a_refsb_rfm_over``).

.. list-table:: Ports of ``sl_ref``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Controller clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``ctrl_enable``
     - in
     - 1
     - ``CTRL.ENABLE``
   * - ``ctrl_sr_req``
     - in
     - 1
     - ``CTRL.SR_REQ``
   * - ``frame_sync``
     - in
     - 1
     - Synchronized ``frame_sync``
   * - ``m_ref_valid``
     - out
     - 1
     - Request towards the scheduler (``s_ref_valid``)
   * - ``m_ref_cmd``
     - out
     - 4
     - REF, SRE or SRX
   * - ``m_ref_ab``
     - out
     - 1
     - REFab
   * - ``m_ref_rank``
     - out
     - 1
     - Rank
   * - ``m_ref_ba``
     - out
     - 2
     - Bank address of a REFsb
   * - ``m_ref_force``
     - out
     - 1
     - Forced
   * - ``m_ref_done``
     - in
     - 1
     - The command issued
   * - ``rfm_pend``
     - in
     - 8
     - An RFMsb is waiting for {rank, ba}
   * - ``ref_soon``
     - out
     - 8
     - The REFsb of {rank, ba} could become forced within tRFMsb
   * - ``cfg_ref_cfg``
     - in
     - 32
     - ``REF_CFG``
   * - ``cfg_ref_window``
     - in
     - 32
     - ``REF_WINDOW``
   * - ``cfg_tim4``
     - in
     - 32
     - ``TIM4`` (tRFMsb)
   * - ``cfg_tim5``
     - in
     - 32
     - ``TIM5`` (tRFC1, tXS)
   * - ``cfg_tim6``
     - in
     - 32
     - ``TIM6`` (tREFI)
   * - ``cfg_map_cfg``
     - in
     - 32
     - ``MAP_CFG`` (ranks in use)
   * - ``sr_active``
     - out
     - 1
     - Every rank in use is in self-refresh


Row-hammer control (sl_rh)
--------------------------

``sl_rh`` watches the issued row commands, which it registers on entry like
``sl_bank``. It has three parts: the activation counts (``sl_rh_raa``), the
frequent-row tracker (``sl_rh_mg``) and the victim refresh (``sl_rh_vr``).

``sl_rh_raa`` keeps a 10-bit count per bank in flops. In the cycle after the
command it adds 1 for an ACT or subtracts ``RAA_IMT`` for a REF or RFM that
covers the bank, and compares the new value with both thresholds, so the hold
(``rh_act_hold``) and the per-group request flags are registered two cycles
after the issue. That is early enough, since the next ACT to the bank needs a
PRE first. The thresholds and ``RH_CFG0.EN`` are registered inside the unit
before they reach the 64 compares, so a register write takes effect a cycle
later. The RFMsb request is picked from the flags, forced groups first,
and groups with ``ref_soon`` set are left out. We drop the request for the
two cycles after any REF or RFM, because the flags of those cycles do not yet
include the lowered counts and the scheduler could otherwise take a second
RFMsb for the same group.

``sl_rh_mg`` keeps a 16-entry Misra-Gries table per bank in the frequent-row
RAM, one 544-bit word per bank (entry i in bits ``34 i`` up, a 16-bit count
below an 18-bit row). An ACT passes four stages. In E the word is read. In A
the word is taken from the RAM or forwarded, every entry is compared with the
row and with the threshold, ``M - 1`` and ``M + 1``, and the lowest free entry
and the bank's busy flag are looked up, so that B only selects. In B all
sixteen entries are updated at once (the hit count rises, or the row takes
the lowest free entry, or every count falls), and the lowest entry at or
above M triggers if the bank has no victim refresh pending. In C the word is
written back. ACTs to one bank are at least two cycles apart, because a PRE
has to come in between, so a word is forwarded from C (the op two cycles
ahead) or from a copy of the last written word (three cycles ahead, whose
write the RAM read of the same cycle does not see).

The finish of a victim refresh goes down the same pipeline as an op of its
own, in the slot left by the victim's PRE. It clears the bank's busy flag and
triggers the next waiting entry, in order with the ACTs around it. When an ACT
to the bank follows it in the very next cycle, that ACT read the word before
the finish wrote it, so A zeroes the entry that the finish triggers. The
finish's own pick needs only its registered compares, so this costs A little.
A finish right behind an ACT to its own bank waits one cycle instead.

The tables are cleared once per interval by marking every bank stale, so the
clear takes one cycle and the next op of a stale bank starts from an empty
table. Ops still in the pipeline at the clear belong to the old interval. Each
op carries a two-bit epoch, a forwarded word counts only if its epoch matches,
and only a write of the current epoch takes a bank out of the stale state.

``sl_rh_vr`` holds the aggressor row of each bank (``rh_agg_valid``,
``rh_agg_row``) from the trigger until the last victim is done. It serves the
lowest bank with an aggressor and hands over one victim row per request on
``m_vr_*``, first the row below the aggressor and then the row above it. A
victim outside the ``2^ROW_BITS`` rows in use is skipped. After the last
``m_vr_done`` it releases the hold, pulses ``mit_charge`` and reports the
finish to the tracker. The done arrives late, after the scheduler's row pick,
so only the one-hot bank of the finish is registered in that cycle and the
aggressor flag is cleared from it a cycle later. The flags leave the unit
masked by that register, so the scheduler and the next pick see the release
in the cycle after the done, as they would see a cleared flag, and no ACT is
let through or held any longer. ``BANK_MIT`` counters sit in ``sl_rh`` and count every
finished victim refresh and every RFM covering the bank.

The request's bank also leaves the unit one-hot on ``m_vr_hot``, from the
register that selects the aggressor row. That register resets to bank 0, so it
always matches ``m_vr_bank``. The scheduler selects its per-bank flags and
compares its read-queue entries by the one-hot vector rather than by the
index, because the index would otherwise fan out to every read-queue entry and
to several 64-way selects on the maintenance path, which is short of setup
margin.

.. list-table:: Ports of ``sl_rh``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Controller clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``ctrl_enable``
     - in
     - 1
     - ``CTRL.ENABLE``
   * - ``s_row_valid``
     - in
     - 1
     - Issued row command (``m_row_*`` of the scheduler)
   * - ``s_row_cmd``
     - in
     - 4
     - Command
   * - ``s_row_rank``
     - in
     - 1
     - Rank
   * - ``s_row_bg``
     - in
     - 3
     - Bank group
   * - ``s_row_ba``
     - in
     - 2
     - Bank
   * - ``s_row_row``
     - in
     - 18
     - Row
   * - ``s_row_ab``
     - in
     - 1
     - All banks
   * - ``m_rfm_valid``
     - out
     - 1
     - RFMsb request (``s_rfm_valid``)
   * - ``m_rfm_rank``
     - out
     - 1
     - Rank
   * - ``m_rfm_ba``
     - out
     - 2
     - Bank address
   * - ``m_rfm_force``
     - out
     - 1
     - Forced (a count reached ``RAA_MMT``)
   * - ``m_rfm_done``
     - in
     - 1
     - The RFM issued
   * - ``m_vr_valid``
     - out
     - 1
     - Victim refresh request
   * - ``m_vr_bank``
     - out
     - 6
     - Bank index
   * - ``m_vr_hot``
     - out
     - 64
     - Bank one-hot, a register that always holds the decode of ``m_vr_bank``
   * - ``m_vr_row``
     - out
     - 18
     - Victim row to activate and precharge
   * - ``m_vr_done``
     - in
     - 1
     - That victim is done (with its PRE)
   * - ``rh_act_hold``
     - out
     - 64
     - Hold ACTs to the bank
   * - ``rh_agg_valid``
     - out
     - 64
     - Aggressor held in the bank
   * - ``rh_agg_row``
     - out
     - 64 x 18
     - Aggressor row per bank
   * - ``mit_charge``
     - out
     - 1
     - Pulse per finished victim refresh
   * - ``rfm_pend``
     - out
     - 8
     - An RFMsb is waiting for {rank, ba}
   * - ``ref_soon``
     - in
     - 8
     - From refresh, see ``sl_ref``
   * - ``cfg_rh``
     - in
     - 2 x 32
     - ``RH_CFG0``, ``RH_CFG1``
   * - ``cfg_tim6``
     - in
     - 32
     - ``TIM6`` (tREFI)
   * - ``cfg_map_cfg``
     - in
     - 32
     - ``MAP_CFG`` (row bits)
   * - ``cnt_idx``
     - in
     - 6
     - Bank of the counter read
   * - ``cnt_mit``
     - out
     - 32
     - ``BANK_MIT`` of that bank, one cycle later


ECC codec (sl_ecc)
------------------

The encoder takes one 256-bit half-line per cycle, which is four codewords.
For each codeword it adds the five virtual symbols of the fold address,
computes the two check symbols as a fixed GF(2^8) linear map (XOR trees of
constant multiplications), inverts them for a poisoned line, and lays the ten
stored symbols out as nibbles over two beats. It has one register, so
``m_wdata`` follows ``s_wdata`` by one cycle.

The decoder works on one half-line per cycle and decodes a line in three
stages. Stage 1 computes S1 and S2 of the four codewords of a half, using the
fold address that arrives with that half. Stage 2 compares ``S2`` against
``S1 alpha^i`` for the fifteen positions with constant multipliers, so no
division and no log table are needed, and parks the half in its own slot.
When the second half is parked, stage 3 checks that every non-zero codeword
of the line points at the same position, corrects the data symbols with ``S1
alpha^-i`` for a CE, and builds the syndrome word. ``m_dec_valid`` rises
exactly 3 cycles after the second half's ``s_rd_valid``, and the line carries
the tag and fold address of its second half. ``sl_phy`` presents the same
tag and fold address on both halves of a line, so this only matters to a
testbench that drives the decoder directly.

The position field of the syndrome word is 15 for OK and UE lines. Because the
fold address has 31 bits, the virtual symbol v4 is always 0 and a mismatch in
it cannot come from a real address.

.. list-table:: Ports of ``sl_ecc``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Controller clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_wdata_valid``
     - in
     - 1
     - Write half-line
   * - ``s_wdata_half``
     - in
     - 1
     - Half
   * - ``s_wdata``
     - in
     - 256
     - Half-line data
   * - ``s_wdata_fold``
     - in
     - 31
     - Fold address
   * - ``s_wdata_poison``
     - in
     - 1
     - Invert the check symbols
   * - ``m_wdata_valid``
     - out
     - 1
     - Encoded half, one cycle later
   * - ``m_wdata``
     - out
     - 320
     - Eight beats of 40 bits
   * - ``s_rd_valid``
     - in
     - 1
     - Read half from the PHY port
   * - ``s_rd_half``
     - in
     - 1
     - Half
   * - ``s_rd_data``
     - in
     - 320
     - Eight beats
   * - ``s_rd_tag``
     - in
     - 7
     - RD tag
   * - ``s_rd_fold``
     - in
     - 31
     - Fold address
   * - ``m_dec_valid``
     - out
     - 1
     - Decoded line, exactly 3 cycles after the second half
   * - ``m_dec_tag``
     - out
     - 7
     - RD tag of the second half
   * - ``m_dec_data``
     - out
     - 512
     - Line, corrected when CE
   * - ``m_dec_result``
     - out
     - 2
     - OK, CE, UE or MISADDR
   * - ``m_dec_synd``
     - out
     - 32
     - Syndrome word
   * - ``m_dec_fold``
     - out
     - 31
     - Fold address of the second half


Reliability (sl_ras)
--------------------

``sl_ras`` collects the decode events of both subchannels, turns them into
one event pulse per cycle for the register file and keeps the 8-record error
log. It also holds the patrol scrubber. The retry and the scrub write-back
happen in the scheduler, which owns the entries, and the unit only counts
what the scheduler reports.

Each scheduler reports a decode event at most every second cycle, because a
line takes two data cycles, but the two subchannels can report in the same
cycle. We put both into one four-entry queue, subchannel 0 first, and take
one event out per cycle. At most two entries are ever in use, and the bound
checker asserts that the queue never overflows. The event that leaves the
queue drives ``ev_ce``, ``ev_ue`` or ``ev_misaddr`` from a register and enters
the log at the same clock edge, so the pulse and the new ``log_count`` appear
in the same cycle, two or three cycles after ``m_err_valid``. Dropped
write-backs go through a small counter in the same way, because both
schedulers can drop one in the same cycle and ``ev_swb_drop`` carries one.

The log is a circular buffer of flops (8 bits of type, requester, subchannel
and retry, 31 bits of fold address and 32 bits of syndrome per record). The
head is read through an 8-to-1 multiplexer and forced to zero when the log is
empty. ``log_pop`` and ``log_ovf_clr`` come registered from the register file.
A pop is taken before a push in the same cycle, and a push that still finds no
room pulses ``ev_log_ovf`` and sets ``OVF``.

The scrubber keeps the line it offers in registers: the subchannel, column,
bank and bank group as one 13-bit counter, then a rank bit and an 18-bit row.
The rank bit is stepped only when ``RANK_EN`` is 1, and the row wraps under a
mask built from ``ROW_BITS``, so the pass length never needs a multiply or a
divide. ``SCRUB_INTERVAL`` minus one, the row mask and ``SCRUB_EN`` are
registered off the register file, and the unit acts on them one cycle late. A
grant loads a 24-bit down-counter with the interval, and the next offer rises
when it runs out. A second counter holds the scrub reads granted and not yet
completed (at most the two read queues, 128 entries). After the last line of
a pass is granted, the scrubber waits for that counter to reach zero and then
pulses ``ev_scrub_pass`` two cycles after the last ``s_scrub_done``. A rising
``SCRUB_EN`` restarts the walk at line 0 and raises the offer two cycles after
the register changes, and a low ``SCRUB_EN`` drops the offer.

The walk never enters the spare reserve. Its last row is registered from the
map, as the row below the reserve base, or the last row without a reserve. A
map written while the controller is disabled can leave the walk beyond that
row, and the walk then starts again at line 0, without a pass pulse. The
scrubber's line also carries its lender index and reserve row, computed from
its registers, for the redirect at the grant.

Every event that leaves the queue is also handed to ``sl_repair`` on
``m_event_*``, registered in the cycle of its pulse, with the subchannel, the
fold address, whether a retry follows (``final``) and the device of the
located position (bits 27:24 of the syndrome word). Positions 0 and 1 are the
check symbols on devices 8 and 9 and position p of 2 to 9 is device p - 2, so
a CE names its failing device. Other positions pass unchanged.
A POISON event pulses ``ev_poison`` instead of ``ev_ue`` and goes to the log
with its own type.

.. list-table:: Ports of ``sl_ras``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Controller clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_err_valid``
     - in
     - 2
     - Decode event of each subchannel
   * - ``s_err_type``
     - in
     - 2 x 2
     - CE, UE or MISADDR
   * - ``s_err_port``
     - in
     - 2 x 3
     - Requester
   * - ``s_err_retry``
     - in
     - 2
     - From a retry decode
   * - ``s_err_fold``
     - in
     - 2 x 31
     - Fold address
   * - ``s_err_synd``
     - in
     - 2 x 32
     - Syndrome word
   * - ``s_scrub_done``
     - in
     - 2
     - Scrub read finished
   * - ``s_swb_drop``
     - in
     - 2
     - Scrub write-back dropped
   * - ``m_scrub_valid``
     - out
     - 1
     - Scrub read request
   * - ``m_scrub_ready``
     - in
     - 1
     - Granted
   * - ``m_scrub_sc``
     - out
     - 1
     - Subchannel
   * - ``m_scrub_bank``
     - out
     - 6
     - Bank index
   * - ``m_scrub_row``
     - out
     - 18
     - Row
   * - ``m_scrub_col``
     - out
     - 7
     - Column
   * - ``ev_ce``
     - out
     - 1
     - Pulse per CE event
   * - ``ev_ue``
     - out
     - 1
     - Pulse per UE event
   * - ``ev_misaddr``
     - out
     - 1
     - Pulse per MISADDR event
   * - ``ev_log_ovf``
     - out
     - 1
     - Pulse per record dropped on a full log
   * - ``ev_scrub_pass``
     - out
     - 1
     - Pulse at the end of a pass
   * - ``ev_swb_drop``
     - out
     - 1
     - Pulse per dropped write-back
   * - ``log_count``
     - out
     - 4
     - ``ERRLOG_STATUS.COUNT``
   * - ``log_ovf``
     - out
     - 1
     - ``ERRLOG_STATUS.OVF``
   * - ``log_info``
     - out
     - 32
     - ``ERRLOG_INFO`` of the head
   * - ``log_addr``
     - out
     - 32
     - ``ERRLOG_ADDR`` of the head
   * - ``log_synd``
     - out
     - 32
     - ``ERRLOG_SYND`` of the head
   * - ``log_pop``
     - in
     - 1
     - Remove the head
   * - ``log_ovf_clr``
     - in
     - 1
     - Clear ``OVF``
   * - ``cfg_ras``
     - in
     - 32
     - ``RAS_CFG``
   * - ``cfg_scrub_interval``
     - in
     - 32
     - ``SCRUB_INTERVAL``
   * - ``cfg_map_cfg``
     - in
     - 32
     - ``MAP_CFG`` (space to scrub)


PHY port (sl_phy)
-----------------

``sl_phy`` registers the scheduler's row and column commands (or the init
commands, which only run while the controller is disabled) onto the two DFI
slots, and the encoded write data onto ``wrdata``. Each RD pushes its tag and
fold address into a FIFO of outstanding reads. The FIFO holds 32 RDs, which
covers the longest read latency the specification allows, because RDs are at
least two cycles apart. Read data is registered, counted in pairs of cycles
and passed to the decoder as half 0 and half 1 with the tag and fold address
of the oldest outstanding RD, two cycles after each DFI data cycle. Read data
with no RD outstanding is dropped, and ``ev_rd_unexp`` pulses once for every
dropped data cycle.

.. list-table:: Ports of ``sl_phy``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Controller clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``ctrl_enable``
     - in
     - 1
     - ``CTRL.ENABLE``
   * - ``s_row_valid``
     - in
     - 1
     - Row command from the scheduler
   * - ``s_row_cmd``
     - in
     - 4
     - Command
   * - ``s_row_rank``
     - in
     - 1
     - Rank
   * - ``s_row_bg``
     - in
     - 3
     - Bank group
   * - ``s_row_ba``
     - in
     - 2
     - Bank
   * - ``s_row_row``
     - in
     - 18
     - Row
   * - ``s_row_ab``
     - in
     - 1
     - All banks
   * - ``s_col_valid``
     - in
     - 1
     - Column command
   * - ``s_col_cmd``
     - in
     - 4
     - RD or WR
   * - ``s_col_rank``
     - in
     - 1
     - Rank
   * - ``s_col_bg``
     - in
     - 3
     - Bank group
   * - ``s_col_ba``
     - in
     - 2
     - Bank
   * - ``s_col_col``
     - in
     - 7
     - Column
   * - ``s_col_tag``
     - in
     - 7
     - RD tag
   * - ``s_col_fold``
     - in
     - 31
     - Fold address
   * - ``s_init_valid``
     - in
     - 1
     - Init command
   * - ``s_init_cmd``
     - in
     - 4
     - Command
   * - ``s_init_cs``
     - in
     - 2
     - Rank mask
   * - ``s_init_ab``
     - in
     - 1
     - All banks
   * - ``s_init_payload``
     - in
     - 16
     - Payload
   * - ``s_wdata_valid``
     - in
     - 1
     - Encoded write half
   * - ``s_wdata``
     - in
     - 320
     - Eight beats
   * - ``m_rd_valid``
     - out
     - 1
     - Read half towards the decoder
   * - ``m_rd_half``
     - out
     - 1
     - Half
   * - ``m_rd_data``
     - out
     - 320
     - Eight beats
   * - ``m_rd_tag``
     - out
     - 7
     - Tag of the RD
   * - ``m_rd_fold``
     - out
     - 31
     - Fold address of the RD
   * - ``ev_rd_unexp``
     - out
     - 1
     - Pulse per cycle of read data with no RD outstanding
   * - ``m_dfi_cmd0_valid``
     - out
     - 1
     - DFI slot 0, as at the top level
   * - ``m_dfi_cmd0_cmd``
     - out
     - 4
     - DFI slot 0, as at the top level
   * - ``m_dfi_cmd0_cs``
     - out
     - 2
     - DFI slot 0, as at the top level
   * - ``m_dfi_cmd0_bg``
     - out
     - 3
     - DFI slot 0, as at the top level
   * - ``m_dfi_cmd0_ba``
     - out
     - 2
     - DFI slot 0, as at the top level
   * - ``m_dfi_cmd0_addr``
     - out
     - 18
     - DFI slot 0, as at the top level
   * - ``m_dfi_cmd0_ab``
     - out
     - 1
     - DFI slot 0, as at the top level
   * - ``m_dfi_cmd0_payload``
     - out
     - 16
     - DFI slot 0, as at the top level
   * - ``m_dfi_cmd1_valid``
     - out
     - 1
     - DFI slot 1, as at the top level
   * - ``m_dfi_cmd1_cmd``
     - out
     - 4
     - DFI slot 1, as at the top level
   * - ``m_dfi_cmd1_cs``
     - out
     - 2
     - DFI slot 1, as at the top level
   * - ``m_dfi_cmd1_bg``
     - out
     - 3
     - DFI slot 1, as at the top level
   * - ``m_dfi_cmd1_ba``
     - out
     - 2
     - DFI slot 1, as at the top level
   * - ``m_dfi_cmd1_addr``
     - out
     - 18
     - DFI slot 1, as at the top level
   * - ``m_dfi_cmd1_ab``
     - out
     - 1
     - DFI slot 1, as at the top level
   * - ``m_dfi_cmd1_payload``
     - out
     - 16
     - DFI slot 1, as at the top level
   * - ``m_dfi_wrdata``
     - out
     - 320
     - DFI write data
   * - ``m_dfi_wrdata_en``
     - out
     - 1
     - DFI write data enable
   * - ``m_dfi_rddata``
     - in
     - 320
     - DFI read data
   * - ``m_dfi_rddata_valid``
     - in
     - 1
     - DFI read data valid


Init sequencer (sl_init)
------------------------

``sl_init`` is a small state machine that reads the step table from the
register file one step at a time (``step_idx``), drives the step's command on
slot 0 of both subchannels, counts its wait and moves on. The register file
answers ``step_word0`` and ``step_word1`` combinationally from ``step_idx``.
A step's command appears on ``m_init_*`` 2 cycles after the ``init_start``
pulse, and the next command follows
``WAIT + 1`` cycles later. ``init_done`` rises in the cycle in which the next
command would have appeared (2 cycles after the start with no steps), and
``STEPS`` above 32 counts as 32. ``sl_phy`` adds its register on the way to
the DFI. The register file refuses a start unless the controller is disabled,
the PHY is ready and the sequencer is idle, and the sequencer ignores a start
that arrives otherwise.

.. list-table:: Ports of ``sl_init``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Controller clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``ctrl_enable``
     - in
     - 1
     - ``CTRL.ENABLE``
   * - ``phy_ready``
     - in
     - 1
     - PHY ready
   * - ``init_start``
     - in
     - 1
     - Pulse, start the sequence
   * - ``cfg_init_cfg``
     - in
     - 32
     - ``INIT_CFG``
   * - ``step_idx``
     - out
     - 5
     - Step whose words are read
   * - ``step_word0``
     - in
     - 32
     - Word 0 of that step
   * - ``step_word1``
     - in
     - 32
     - Word 1 of that step
   * - ``init_busy``
     - out
     - 1
     - ``STATUS.INIT_BUSY``
   * - ``init_done``
     - out
     - 1
     - ``STATUS.INIT_DONE``
   * - ``m_init_valid``
     - out
     - 1
     - Command on slot 0 of both subchannels
   * - ``m_init_cmd``
     - out
     - 4
     - Command
   * - ``m_init_cs``
     - out
     - 2
     - Rank mask
   * - ``m_init_ab``
     - out
     - 1
     - All banks
   * - ``m_init_payload``
     - out
     - 16
     - Payload


Return crossbar (sl_rtn_xbar)
-----------------------------

The crossbar takes the two subchannel skids and writes at most one line per
port per cycle into the return buffers. Lines for different ports go through
together. When both subchannels hold a line for the same port, one of them
waits and a priority bit flips, so the two take turns. ``s_rtn_ready`` is
combinational from the valids and the priority, and the lines taken are
registered on their way to the ports.

.. list-table:: Ports of ``sl_rtn_xbar``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Controller clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_rtn_valid``
     - in
     - 2
     - Line from each subchannel skid
   * - ``s_rtn_ready``
     - out
     - 2
     - Taken, combinational from the valids and the priority
   * - ``s_rtn_port``
     - in
     - 2 x 3
     - Port of each line
   * - ``s_rtn_slot``
     - in
     - 2 x 6
     - Return slot
   * - ``s_rtn_data``
     - in
     - 2 x 512
     - Line data
   * - ``s_rtn_resp``
     - in
     - 2 x 2
     - OKAY or SLVERR
   * - ``m_rtn_valid``
     - out
     - 6
     - Line into the return buffer of each port
   * - ``m_rtn_slot``
     - out
     - 6 x 6
     - Return slot
   * - ``m_rtn_data``
     - out
     - 6 x 512
     - Line data
   * - ``m_rtn_resp``
     - out
     - 6 x 2
     - Response


Register file (sl_csr)
----------------------

``sl_csr`` is the APB4 slave. It registers ``paddr`` in the setup cycle and
decodes it from that register in the access cycle, so the decode and the read
multiplexer start from a flop rather than behind the APB input delay. It
completes writes in the first access cycle and reads in the second, and
applies the refusal rules before any register changes. An address with bits
1:0 set decodes as unmapped. It holds every configuration register (shadows
included), ``IRQ_STATUS`` and ``IRQ_MASK``, the commit flags, the init table
and the event counters (``RD_UNEXP_CNT``, ``ERR_CNT_*``, ``SCRUB_WB_DROPS``).
Each register stores only the bits of its defined fields, under a constant
mask per register, so every other bit reads 0. Port counters and bank
counters live in their units and are multiplexed in at read time. A bank
counter read sends its index to the units straight from ``paddr`` bits, so
``bank_cnt_idx`` is valid from the setup cycle, and the value of the selected
subchannel is taken in the first access cycle, which fits the one wait state.

The command outputs ``init_start``, ``log_pop``, ``log_ovf_clr`` and
``port_lat_clr`` are registered, so each pulses in the cycle after its write.
Until ``init_busy`` rises, the pending ``init_start`` pulse counts as busy for
the refusal rules. The commit flags are set by a write of 1 and cleared by the
unit's ack, and a write in the cycle of the ack leaves the flag set, so the
request is not lost. ``FW_COMMIT`` and ``QOS_COMMIT`` read back the flags.
``STATUS.IDLE`` is the AND of both ``sched_idle`` inputs. The ``INIT_DONE``
interrupt is raised on the rising edge of ``init_done``, and in every
``IRQ_STATUS`` bit an event wins over a write-1-to-clear in the same cycle.
Any write to ``PORT_WORST_LAT`` pulses ``port_lat_clr``, and writes to the
other port counters and to the bank counters are refused.

.. list-table:: Ports of ``sl_csr``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Controller clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_apb_psel``
     - in
     - 1
     - APB4, as at the top level
   * - ``s_apb_penable``
     - in
     - 1
     - APB4
   * - ``s_apb_pwrite``
     - in
     - 1
     - APB4
   * - ``s_apb_paddr``
     - in
     - 16
     - APB4
   * - ``s_apb_pwdata``
     - in
     - 32
     - APB4
   * - ``s_apb_pstrb``
     - in
     - 4
     - APB4
   * - ``s_apb_pprot``
     - in
     - 3
     - APB4, ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - APB4
   * - ``s_apb_pready``
     - out
     - 1
     - APB4
   * - ``s_apb_pslverr``
     - out
     - 1
     - APB4
   * - ``ctrl_enable``
     - out
     - 1
     - ``CTRL.ENABLE``
   * - ``ctrl_sr_req``
     - out
     - 1
     - ``CTRL.SR_REQ``
   * - ``init_start``
     - out
     - 1
     - Pulse after an accepted ``INIT_START``
   * - ``cfg_tim``
     - out
     - 7 x 32
     - ``TIM0`` to ``TIM6``
   * - ``cfg_map_cfg``
     - out
     - 32
     - ``MAP_CFG``
   * - ``cfg_map_sel``
     - out
     - 8 x 32
     - ``MAP_SEL0..7``
   * - ``cfg_hash``
     - out
     - 5 x 32
     - Hash masks
   * - ``cfg_fw_base``
     - out
     - 24 x 32
     - Shadow ``FW_BASE``, port-major
   * - ``cfg_fw_limit``
     - out
     - 24 x 32
     - Shadow ``FW_LIMIT``, port-major
   * - ``fw_commit_req``
     - out
     - 6
     - Commit flags
   * - ``fw_commit_ack``
     - in
     - 6
     - Commit done per port
   * - ``cfg_qos_cfg``
     - out
     - 32
     - Shadow ``QOS_CFG``
   * - ``cfg_qos_class``
     - out
     - 32
     - Shadow ``QOS_CLASS``
   * - ``cfg_qos_slot``
     - out
     - 8 x 32
     - Shadow slot table
   * - ``cfg_qos_port``
     - out
     - 6 x 32
     - Shadow ``QOS_PORT*``
   * - ``cfg_qos_bucket``
     - out
     - 6 x 32
     - Shadow ``QOS_BUCKET*``
   * - ``qos_commit_req``
     - out
     - 1
     - Commit flag
   * - ``qos_commit_ack``
     - in
     - 1
     - Commit done
   * - ``cfg_sched``
     - out
     - 3 x 32
     - ``SCHED_CFG0..2``
   * - ``cfg_ref_cfg``
     - out
     - 32
     - ``REF_CFG``
   * - ``cfg_ref_window``
     - out
     - 32
     - ``REF_WINDOW``
   * - ``cfg_rh``
     - out
     - 2 x 32
     - ``RH_CFG0..1``
   * - ``cfg_ras``
     - out
     - 32
     - ``RAS_CFG``
   * - ``cfg_scrub_interval``
     - out
     - 32
     - ``SCRUB_INTERVAL``
   * - ``cfg_init_cfg``
     - out
     - 32
     - ``INIT_CFG``
   * - ``init_step_idx``
     - in
     - 5
     - Step index from the sequencer
   * - ``init_step_word0``
     - out
     - 32
     - Word 0 of that step, combinational
   * - ``init_step_word1``
     - out
     - 32
     - Word 1 of that step, combinational
   * - ``phy_ready``
     - in
     - 1
     - For ``STATUS`` and the ``INIT_START`` check
   * - ``init_busy``
     - in
     - 1
     - Sequencer running
   * - ``init_done``
     - in
     - 1
     - Sequence finished
   * - ``sr_active``
     - in
     - 2
     - Self-refresh per subchannel
   * - ``sched_idle``
     - in
     - 2
     - Scheduler idle per subchannel
   * - ``ev_ce``
     - in
     - 1
     - Event pulses, counted and raised in ``IRQ_STATUS``
   * - ``ev_ue``
     - in
     - 1
     - Event pulse
   * - ``ev_misaddr``
     - in
     - 1
     - Event pulse
   * - ``ev_log_ovf``
     - in
     - 1
     - Event pulse
   * - ``ev_rd_unexp``
     - in
     - 2
     - Event pulse per subchannel
   * - ``ev_scrub_pass``
     - in
     - 1
     - Event pulse
   * - ``ev_swb_drop``
     - in
     - 1
     - Event pulse
   * - ``ev_decerr``
     - in
     - 6
     - Event pulse per port
   * - ``irq``
     - out
     - 1
     - Interrupt, registered
   * - ``log_count``
     - in
     - 4
     - Error log head
   * - ``log_ovf``
     - in
     - 1
     - Error log overflow
   * - ``log_info``
     - in
     - 32
     - Head record
   * - ``log_addr``
     - in
     - 32
     - Head record
   * - ``log_synd``
     - in
     - 32
     - Head record
   * - ``log_pop``
     - out
     - 1
     - Pulse after a write of 1 to ``ERRLOG_POP``
   * - ``log_ovf_clr``
     - out
     - 1
     - Pulse after a write of 1 to ``ERRLOG_STATUS.OVF``
   * - ``port_rd_bytes``
     - in
     - 6 x 32
     - Port counters
   * - ``port_wr_bytes``
     - in
     - 6 x 32
     - Port counters
   * - ``port_worst_lat``
     - in
     - 6 x 16
     - Port counters
   * - ``port_decerr``
     - in
     - 6 x 32
     - Port counters
   * - ``port_lat_clr``
     - out
     - 6
     - Pulse after any ``PORT_WORST_LAT`` write
   * - ``bank_cnt_idx``
     - out
     - 6
     - Bank of a counter read, from ``paddr`` bits 7:2
   * - ``bank_act_cnt``
     - in
     - 2 x 32
     - ``BANK_ACT`` of both subchannels
   * - ``bank_mit_cnt``
     - in
     - 2 x 32
     - ``BANK_MIT`` of both subchannels


Repair and sparing (sl_repair)
------------------------------

``sl_repair`` turns the decode events of ``sl_ras`` into post-package repairs
(PPR) of rows and sparing of whole banks, and runs them one at a time for the
channel. It holds the row table, the bank counts, the request FIFO, the copy
engine and the PPR control. The other units only carry out what it decides:
the arbiter applies its redirect and lock at the grant, the scheduler inserts
the copy writes and runs the PPR steps on a quiet rank, and ``sl_init`` walks
the step table. With ``REP_CFG`` at its reset value and no software request,
``sl_repair`` never offers a copy read and every redirect input of the arbiter
is 0, so the controller behaves as one without repair.

Tracking and policy
~~~~~~~~~~~~~~~~~~~

``sl_ras`` hands over every counted decode event on ``m_event_*``, in the
cycle in which its ``ev_*`` pulse is driven, at most one per cycle. The fold
address is the physical location, so an error in a reserve row counts
against that reserve row. POISON events and UE or MISADDR events that a retry
will follow (``final`` 0) are ignored. The row table has 16 entries in flops,
each with its location (subchannel, rank, bank group, bank, row), an 8-bit
saturating CE count, the device of its last CE, a UE flag and a candidate
flag. An event is compared with all 16 locations in the cycle after it
arrives. On a hit the entry is updated, and on a miss the event takes the
lowest free entry, or else the entry with the lowest count (the lowest index
among equals). A row
becomes a candidate when its count reaches ``REP_THRESH.PPR`` (0 counts as 1)
or on a final UE or MISADDR, once per entry. An event takes two cycles, the
compare and victim choice in the first and the update in the second, so the
event of the next cycle may meet an entry that is still being updated. The
first stage therefore sees the entry of the second with its new location and
count. It also works out, from the clears of its own cycle, whether the entry
it hit will still be valid in the second stage, and registers that flag, so
the second stage looks up no valid bit.

A new candidate row raises ``ev_row``, is written into ``REP_CAND_ROW`` and,
unless its request is dropped, adds one to the 4-bit saturating count of its
bank (128 banks, index ``{sc,
rank, bg, ba}``). When ``PPR_EN`` is 1, the row's bank group has a resource
in ``PPR_RES`` and the device of its CEs has not failed, a PPR request is
pushed. The bank becomes a candidate once its count reaches ``REP_THRESH.BANK``
(0 counts as 1), or when a candidate row finds no PPR resource in its bank
group. It then raises ``ev_bank``, is written into ``REP_CAND_BANK`` and,
with ``SPARE_EN`` 1, pushes a sparing request. A bank is a candidate at most
once until it is spared or reset.

For device failures we keep a 64-bit bank map per (subchannel, device), 20
in all, with a bit set by each CE located at that device, and a 7-bit count
of set bits beside it. When the count exceeds ``REP_THRESH.DEV`` (0 counts as 1),
the device is marked in ``REP_DEV_FAIL`` and ``ev_dev`` pulses. Chipkill
already covers such a device, so no automatic request is made for a row
whose last CE came from a failed device. Software requests are never
filtered.

Request FIFO
~~~~~~~~~~~~

Requests wait in a 4-entry FIFO, each with its kind (PPR or spare), its
location and whether the automatic policy made it. An automatic request
enters from a register in the cycle after the tracker decides it, because
that decision ends a long path, and its place is counted from the decision.
A ``REP_REQ`` write and an automatic request can enter in the same cycle. The
software request then goes first. A request that finds the FIFO full is
dropped, counted in ``REP_DROPS`` and reported by ``ev_drop``. The FIFO counts
as full when its entries at the start of the cycle, with an automatic request
waiting in its register and a software request of the same cycle, make four,
so a pop in that cycle does not make room. The next error of the row or bank
raises it again, because a row or bank whose request was dropped keeps its
candidate flag clear.

The head is checked when the unit is idle, and the request is refused in
that cycle, with its outcome in ``REP_RESULT`` and ``ev_refused``, when:

* ``MAP_CFG.RESERVE`` is 0, or ``ROW_BITS`` is below 5 (``NO_RESERVE``);
* its row is in the reserve or at or above ``2^ROW_BITS``, or its rank is 1
  with ``RANK_EN`` 0 (``RANGE``);
* a PPR on a rank that has a spared bank (``SPARED_RANK``);
* a PPR whose bank group has no resource in ``PPR_RES`` (``NO_RESOURCE``);
* a sparing request on a rank that has a spared bank already
  (``RANK_TAKEN``);
* a PPR whose ``PPR_LEN + PPR_SLACK`` is above ``REF_WINDOW.LEN``, when it is
  automatic (``WINDOW``), because it can never fit a window.

The debit room is checked later, when the rank is quiet.

Spare reserve and redirect
~~~~~~~~~~~~~~~~~~~~~~~~~~

``MAP_CFG.RESERVE`` = j (1 to 5, 6 and 7 count as 5) makes the top
``2^(ROW_BITS - j)`` rows of every bank the reserve, that is every row whose
top j bits are all 1. The reserve base is the lowest of them, and a
lender's share is ``2^(ROW_BITS - 5)`` rows. The redirect of a row r of
spared bank F of a rank goes to bank ``k + (k >= F)`` of the same rank, where
k is the top five bits of r, and to row ``base | (r & (2^(ROW_BITS-5) - 1))``.
Because F keeps only rows below the reserve, k is at most 30 and the lender
is never F. For example, with ``ROW_BITS`` 16 and ``RESERVE`` 5 the reserve is
rows ``0xF800`` to ``0xFFFF``. Row ``0x1234`` of spared bank ``{bg, ba}`` 3
has k 2 and goes to bank 2, row ``0xFA34``, and row ``0xF7FF`` (the last one
kept) has k 30 and goes to bank 31, row ``0xFFFF``. Banks are numbered
``{bg, ba}`` within the rank here. The same function gives the staging
row of a PPR. The combinational module ``sl_repair_spare`` computes k and
the reserve row from a row and ``MAP_CFG``. The map registers them with
each request (``m_req_spare_*``), ``sl_ras`` drives them for the scrubber's
line, and ``sl_repair`` uses it for its own copies.

The port answers a burst into the reserve with DECERR, like any other
out-of-range burst, so no line of it reaches the arbiter. With a non-zero
``RESERVE``, the top j row selects must name line bits 6 or above (byte
address bit 12 and up, the reset map does), so a burst, which never crosses
a 4 KB page, lies wholly inside or outside the reserve. The range check of
``sl_port_fw`` decodes those j address bits through their ``MAP_SEL``
selects at the address handshake and finds the burst in the reserve when
all of them are 1. ``sl_amap`` flags such a line in ``m_req_oor`` as a second
check, and the scrubber's pass ends below the reserve base.

The redirect state leaves ``sl_repair`` in registers, and the arbiter
applies it at the grant, to the logical location held by the map. For a
granted request in cycle t, the location inserted in cycle t + 1 is:

* the lender's reserve row, when ``m_spare_valid`` of its {sc, rank} is set,
  its bank is ``m_spare_bank``, and either the sparing copy is not running on
  that {sc, rank} or the line ``{row, col}`` is below ``{m_copy_next_row,
  m_copy_next_col}``;
* the staging row ``m_redir_dst_*``, when ``m_redir_valid`` is set, the line is
  in row ``m_redir_row`` of ``m_redir_bank`` of ``m_redir_sc``, and the phase is HELD,
  or IN with ``{row, col}`` below ``{m_copy_next_row, m_copy_next_col}``, or
  OUT with ``{row, col}`` at or above it;
* otherwise the logical location.

The column and subchannel are never changed. The next-line pointer moves in
the cycle after a copy read's grant, so a line below it has been copied or
is in the window, and a line in the window is locked. After the last grant
of a copy it points at column 0 of the row after the last one, so every
line of the copy is below it. A requester whose
line matches a ``m_lock_*`` entry (subchannel, bank, row and column) with
its valid bit set in cycle t is not eligible in cycle t. The arbiter may
instead register the lock per requester one cycle ahead, as long as it also
treats the line ``m_copy_valid`` offers as locked, because that line can be
granted in the same cycle and is locked from the next. A lock that clears
is then seen a cycle late, which only delays the request. Scrub reads are
redirected and locked like host requests, and copy reads are neither.

Copy engine
~~~~~~~~~~~

The copy engine walks the source lines in order, column by column and then
row by row, and offers one line at a time on ``m_copy_*`` with its
physical source. A copy of a spared bank covers rows 0 to ``base - 1``, and
one PPR half covers the 128 lines of one row. The engine keeps a window of
four entries, each with the line's logical location (for the lock), its
physical destination (``m_copy_dst_*``) and a valid bit. It offers a line
while an entry is free and its pace counter has run out. A grant takes the
lowest free entry, which travels with the read as ``m_copy_slot``, sets the
entry's lock and moves the next-line pointer, all at the edge after the
grant. The next line is offered ``PACE + 1`` cycles after a grant at the
earliest (``REP_PACE.PACE`` 0 counts as 1).

The arbiter treats the copy engine as requester 7, a best-effort reader with
the weight ``QOS_CFG.COPY_WEIGHT`` (0 counts as 1). A copy read is eligible
only when its subchannel has room for one read and one write, and its grant
takes one read entry and one write entry of requester 7 in that subchannel.
The write entry is the reservation for the line's copy write, so the copy
write never waits for room and is never dropped. The copy read is inserted
as a best-effort read with ``m_ins_port`` 7 and ``m_ins_slot = {4'b0,
slot}``. It counts towards the best-effort read cap like a scrub read.

In the scheduler a copy read is an ordinary read of the source line, with
the same-line rules of any read. Its data is known either at its decode, or
at its forward when a queued write to the line supplied it. At that point
the scheduler inserts the copy write of the destination
(``s_copy_dst_*`` of the read's slot) as a write of requester 7, in the
entry reserved for it, and
pulses ``m_copy_done`` with the slot in the cycle in which the write enters
the queue, combinational from the insert decision, so the write is visible
to the same-line compare of every later insert. A forwarded line that meets
a decode needing the old-line RAM in its cycle is inserted a cycle later,
and the lock simply stays on for that cycle. A copy write never coalesces.
It always takes its reserved entry, behind an open write to its line if
there is one, so the WR order is kept, and the reservation is released with
that entry through ``m_wq_free_port`` 7. The write queue picks that entry a
cycle ahead, in a register, and keeps it from the arbiter's inserts while a
copy write is due. It is the highest free entry, and after a copy write the
highest free entry beside the one just taken. The pick passes over the entry
that the arbiter's insert of the same cycle allocates, although the
reservations leave at least three entries free in a cycle with a copy write,
an insert and a further reservation. The open write that a copy write stays
behind is looked up for the destination of every window entry, and the
window slot, which comes late from the decode, only selects among the
results. From a decode the copy write takes
the decoded line, with a full copy mask when the decode is clean. From a
forward it takes the forwarding
entry as it stands, with its data, byte mask and poison bit, so a host
partial write that later coalesces into it keeps the poison rules of the
entry it was copied from. The copied line sits in the old-line RAM like a
scrub write-back, so the entry's byte mask stays empty and only selects the
bytes of host writes that coalesce into it. Beside it each write entry keeps
a copy mask, the bytes of its old-line data that are good: all of a clean
decode, none of a lost one, and the forwarding entry's byte mask for a
forward. A coalescing write
whose bytes fill the union of the two masks completes the line and clears
the poison bit, as in the entry it was copied from. A copy read inserted while a scrub read of its
source line is in flight, or while that line's scrub write-back waits, drops
the write-back (counted in ``SCRUB_WB_DROPS``) as a host write to the line
does, because the write-back still carries the source line as it was and
could land on a repaired row after its copy back. A copy read gives no
return to a port. A decode that is UE or MISADDR is retried under
``RETRY_EN`` like a host read, and a copy write whose final decode is UE,
MISADDR or POISON is written with the poison bit set and an empty mask. Its events go to
``sl_ras`` with requester 7 like any other.

At the edge after ``s_copy_done`` the entry's lock and valid bit clear. The
pointer already covers the line, so from then on a grant goes to the
destination. When the last line of a copy is done and the window is empty,
the copy ends.

Bank sparing
~~~~~~~~~~~~

A sparing request sets ``m_spare_valid`` and ``m_spare_bank`` of its {sc,
rank}, starts the copy of the bank from line 0 with ``m_spare_busy`` and
``m_spare_sel`` set, and clears ``m_spare_busy`` when the copy ends. The
bank's row table entries and its candidate flag are cleared at the end, the
outcome DONE is written to ``REP_RESULT`` and ``ev_done`` pulses. From then on
every line of the bank is served by the lenders.

``REP_SPARE`` can also be written while the controller is disabled. That
sets or clears the redirect directly, with no copy, and is how software
restores a spared bank after re-initializing the memory, since a reset
clears every redirect.

PPR
~~~

A PPR runs in five states, shown in ``REP_STATUS.STATE``:

#. COPY_IN. ``m_redir_*`` is set with phase IN and the staging row, and the
   copy moves the row's 128 lines to the staging row.
#. WAIT_WINDOW, for an automatic request only. The phase is HELD and the
   row is served from the staging row. The unit waits until
   ``s_win_left`` of the subchannel is at least ``PPR_LEN + PPR_SLACK``.
#. QUIESCE. ``m_ppr_hold`` asks ``sl_init`` to quiesce the rank. Once
   ``s_ppr_quiet`` is high, the unit checks ``PPR_LEN`` against
   ``s_ref_room`` of the rank, and for an automatic request also against
   ``s_win_left - PPR_SLACK``. If both fit, ``m_ppr_start`` pulses and the
   resource bit of the row's {sc, rank, bg} in ``PPR_RES`` clears. If the
   debit room does not fit, the hold drops and the request is refused with
   ``DEBIT`` after the row is copied back, whether or not the window fits.
   If only the window no longer fits, the hold drops and the unit goes back
   to WAIT_WINDOW.
#. SEQUENCE. The unit waits for ``s_ppr_done``. The hold drops with it.
#. COPY_OUT. The phase is OUT, and the copy moves the staging row back to
   the repaired row. At its end ``m_redir_valid`` clears and the outcome
   goes to ``REP_RESULT``. The row's table entry is cleared only with the
   outcome DONE, so a row refused with ``DEBIT`` stays a candidate.

The staging row is in the reserve of a lender in the same rank, so
quiescing the rank also holds the reads of the repaired row, which are
served from the staging row in the meantime.

``PPR_LEN`` is the sum of ``WAIT + 1`` over the first ``STEPS`` steps of the
table, saturating at ``0xFFFF_FFFF``. ``sl_repair`` recomputes it from the
table: the masked waits are registered, added in a three-stage tree and
saturated in a fifth register, so a table write reaches it five cycles later,
long before the first sequence could start, since COPY_IN alone takes 128
copy reads. The table and ``PPR_CFG`` are refused while
``REP_STATUS.BUSY`` is 1.

Sequence
~~~~~~~~

``sl_init`` runs the sequence for ``sl_repair`` while the controller is
enabled, with the same step walk as the init sequence but a table of its own
and commands that go to the scheduler instead of the PHY. ``m_ppr_hold`` of
the subchannel asks the scheduler to quiesce the rank the way it does before
an SRE. Every request queued to the rank when the hold rises (queued,
issued, waiting for its retry or its forward, read or write) is first let
through until it has left the queues, and only then are new ACT and column
commands to the rank stopped and its banks closed. A read of the repaired
row queued before its line was copied would otherwise find undefined data
after the sequence. No new request reaches the row, because the hold rises
only after COPY_IN, when every line of the row is redirected.
``m_ppr_quiet`` rises, registered, once every request queued to the rank
before the hold has left the queues, every bank of the rank is closed, no
maintenance operation is running and the rank is not in self-refresh, and it
stays high while the hold lasts. Maintenance of the held rank goes on
through the drain, and the drain also waits until the rank has no forced REF
waiting. From the closing of its banks the scheduler starts no maintenance
operation on the rank but an SRX, and the other rank goes on as before.

Two holds reach ``sl_ref``. ``m_quiesce_hold`` of ``sl_init`` is high from
the rise of the hold to the end of the sequence. While it is high, ``sl_ref``
offers the rank only forced refresh (at the cap, or a REFsb for a waiting
RFMsb) and SRX, and withdraws a postponable request of the rank, so that the
pulled-in REFab of a frame window or a REFab or REFsb while the debit is
positive waits to the end of the sequence with the SRE and does not lengthen
the drain. ``m_ref_hold`` of the scheduler is high while the rank's banks are
closed for the sequence (its CLOSE and QUIET phases). While it is high,
``sl_ref`` withdraws any request of the rank but an SRX, forced ones
included, offers none but an SRX, and offers the other rank's as usual. The
SRX must pass, because a rank held in self-refresh is never quiet. The
rank's timer and debit go on throughout. A forced request that comes up
during the closing waits for the room check, which refuses the sequence once
the debit is at the cap, so it waits no longer than the closing.

From ``s_ppr_start`` ``sl_init`` walks steps 0 to ``STEPS - 1``. A command step (MRW, ACT or
PRE in ``CMD``) drives ``m_ppr_cmd_valid`` of the subchannel with the
command, the repaired row's bank group, bank and row and the step's payload,
until ``m_ppr_cmd_done``. The scheduler takes the command as a rank
maintenance operation: it offers it on the row slot through the normal pick,
with the bank timers' legality, and pulses ``m_ppr_cmd_done`` in the cycle
in which it is on ``m_row_*``, with the payload on ``m_row_payload``. The
issued command loads the bank timers and the row-hammer counts like any
other. The step's wait then counts ``WAIT`` cycles from the cycle after the
done. Any other ``CMD`` value is a pure wait of ``WAIT + 1`` cycles. After
the last step's wait, ``m_ppr_done`` pulses and both holds drop.
``sl_phy`` puts ``m_row_payload`` on ``cmd0_payload`` for an MRW from the
scheduler, as it already does for one from the init sequence.

``sl_ref`` keeps, per rank, ``m_ref_room``, the cycles left before the
debit reaches the cap less a margin of 32,
``(DEBIT_CAP - debit) * REFI - t - 32``, where t is the count of the rank's
refresh timer (0 when this is not positive, ``DEBIT_CAP`` and ``REFI`` 0
counting as 1), and ``m_win_left``, the window counter, 0 outside a window.
The window counter is registered, and the room takes three stages: the
difference, whose stage counts the tick of its own cycle into the debit, the
multiply, and the subtraction. ``sl_repair`` registers the result of each
compare once more to keep the compares off its state machine, so the checks
use values a few cycles old, and the window compare asks for one cycle more
to make up for it. The 32 cycles cover the room's stages, that compare, the
start of the sequence and the release of the hold after its done, so a
sequence that fits the room is released before the debit reaches the cap,
and the device model's interval check allows the one extra interval that the
command latencies can add. ``PPR_SLACK`` (16 cycles) covers the issue path of
the first command and the return of the last done.

Poisoned lines
~~~~~~~~~~~~~~

The decoder reports a line whose eight codewords all have ``S1 = 0x1C`` and
``S2 = 0x24``, the syndromes of the poison pattern, as POISON (result 4),
with the syndrome word ``0x0FFF_241C``. A POISON host read is not retried and
returns SLVERR. ``sl_ras`` counts it in ``ERR_CNT_POISON``, logs it with
``TYPE`` 4 and raises ``IRQ_STATUS.POISON``, and ``sl_repair`` ignores it, so
a line that a copy has already written as poison never makes its row a
candidate again.

Reset
~~~~~

A reset clears the redirects, the window, the FIFO, the row table, the bank
counts, the device maps, the enables and the sequence together, because the
DRAM contents are undefined after it anyway. A copy or sequence in progress
is simply lost, and so is a rank hold, since ``sl_init`` and the schedulers
are reset in the same cycle.

Connections
~~~~~~~~~~~

``sl_ddrc`` holds one ``sl_repair``. It takes the ``m_event_*`` of ``sl_ras``,
offers its copy reads and its redirect and lock state to ``sl_qos``, gives the
window's destinations to both schedulers and takes their ``m_copy_done``, and
drives ``sl_init`` with the PPR hold and start. ``sl_init`` drives
``s_ppr_*`` of both schedulers and ``quiesce_hold`` of both ``sl_ref``, and
each scheduler drives ``ref_hold`` of its ``sl_ref``, whose ``m_ref_room``
and ``m_win_left`` go to ``sl_repair``. Each scheduler's
``m_row_payload`` goes to its ``sl_phy``. The register file connects as listed
below. ``sl_repair`` gets its own reset register like every other unit.

An RFMsb or a victim refresh that ``sl_rh`` offers for a held rank is not
started from the closing of its banks until the sequence ends, and ``sl_rh``
offers one request at a time, so those of the other rank wait behind it. Row-hammer safety holds, because
``rh_act_hold`` still stops the ACTs of a bank at its limit, but the other
rank can lose bandwidth during a long sequence.

Checks
~~~~~~

The bound checker ``sl_repair_chk`` asserts the copy handshake (an offer
stays with its fields until granted), that the window never holds more than
four lines, that a ``s_copy_done`` names a valid entry and that every
granted copy read reaches its done (so no copy write is dropped), the FIFO
count against pushes, pops and drops, and the PPR hold and start order.
``sl_repair_grant_chk``, bound to ``sl_qos`` through its ports, asserts
that no host or scrub request is granted to a locked line and that every
insert carries the location that the redirect rules above give.

Registers
~~~~~~~~~

The registers are listed in the interface specification. ``REP_CFG``,
``REP_THRESH``, ``REP_PACE``, ``PPR_CFG`` and the step table are held in
``sl_csr``. ``REP_SPARE`` and ``PPR_RES`` are held in ``sl_repair``, which
changes them itself, so ``sl_csr`` passes their writes on with the strobes.
The read-only values come from ``sl_repair`` as words. The bank counts and
the row table are read through ``tab_idx`` like the bank counters, with the
data one cycle after the index.

.. list-table:: Repair registers
   :header-rows: 1
   :widths: 12 18 8 14 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x0274``
     - ``ERR_CNT_POISON``
     - RO
     - 0
     - POISON events, 32 bits, wraps
   * - ``0x0280``
     - ``REP_CFG``
     - RW
     - 0
     - ``PPR_EN`` (0), ``SPARE_EN`` (1)
   * - ``0x0284``
     - ``REP_THRESH``
     - RW
     - ``0x0008_0410``
     - ``PPR`` (7:0), ``BANK`` (11:8), ``DEV`` (19:16)
   * - ``0x0288``
     - ``REP_PACE``
     - RW
     - ``0x0000_0010``
     - ``PACE`` (15:0), the next copy read is offered ``PACE + 1`` cycles after a grant at the earliest
   * - ``0x028C``
     - ``REP_REQ``
     - WO
     - 0
     - Location word with ``KIND``, pushes a software request
   * - ``0x0290``
     - ``REP_STATUS``
     - RO
     - 0
     - ``BUSY`` (0), ``STATE`` (6:4), ``FIFO`` (10:8)
   * - ``0x0294``
     - ``REP_CURRENT``
     - RO
     - 0
     - Location word of the repair in progress, ``VALID`` set while busy
   * - ``0x0298``
     - ``REP_RESULT``
     - RO
     - 0
     - Location word and ``OUTCOME`` of the last finished or refused request
   * - ``0x029C``
     - ``REP_CAND_ROW``
     - RO
     - 0
     - Location word of the last candidate row
   * - ``0x02A0``
     - ``REP_CAND_BANK``
     - RO
     - 0
     - Location word of the last candidate bank, row 0
   * - ``0x02A4``
     - ``REP_DEV_FAIL``
     - RO
     - 0
     - Failed devices, bit d (9:0) of subchannel 0, bit 16 + d of subchannel 1
   * - ``0x02A8``
     - ``REP_SPARE``
     - RWE
     - 0
     - Byte k for {sc, rank} k: ``BANK`` (4:0) {bg, ba}, ``VALID`` (7)
   * - ``0x02AC``
     - ``PPR_RES``
     - RW
     - 0
     - Bit ``16 sc + 8 rank + bg``: one PPR resource left
   * - ``0x02B0``
     - ``PPR_CFG``
     - RWR
     - 0
     - ``STEPS`` (3:0), 0 to 8, more counts as 8
   * - ``0x02B4``
     - ``PPR_LEN``
     - RO
     - 0
     - Sum of ``WAIT + 1`` over the steps in use, saturating
   * - ``0x02B8``
     - ``REP_DROPS``
     - RO
     - 0
     - Requests dropped with the FIFO full, 32 bits, wraps
   * - ``0x0500`` + 8s
     - ``PPR_STEP`` word 0
     - RWR
     - 0
     - ``CMD`` (3:0), ``PAYLOAD`` (31:16), s = 0 to 7
   * - ``0x0504`` + 8s
     - ``PPR_STEP`` word 1
     - RWR
     - 0
     - ``WAIT`` (31:0)
   * - ``0x0540`` + 4w
     - ``REP_BANK_CNT``
     - RO
     - 0
     - Candidate rows of bank ``8w + i`` in bits ``4i + 3 : 4i``, w = 0 to 15
   * - ``0x0580`` + 8e
     - ``REP_ROW`` word 0
     - RO
     - 0
     - Location word of entry e (``KIND`` 0), ``VALID`` (31)
   * - ``0x0584`` + 8e
     - ``REP_ROW`` word 1
     - RO
     - 0
     - ``COUNT`` (7:0), ``DEV`` (11:8), ``DEV_VALID`` (12), ``UE`` (13), ``CAND`` (14)

RWR is RW, refused while ``REP_STATUS.BUSY`` is 1. The location word has
``ROW`` (17:0), ``BA`` (19:18), ``BG`` (22:20), ``RANK`` (23), ``SC`` (24),
``KIND`` (25, 0 PPR and 1 spare), ``AUTO`` (26, read only), ``OUTCOME``
(30:27, in ``REP_RESULT`` only) and ``VALID`` (31, read only). The outcomes
are 0 DONE, 1 NO_RESERVE, 2 SPARED_RANK, 3 NO_RESOURCE, 4 DEBIT, 5 WINDOW, 6
RANK_TAKEN and 7 RANGE. Other fields that change are ``MAP_CFG.RESERVE``
(14:12, RWE, reset 0), ``QOS_CFG.COPY_WEIGHT`` (31:24, RWS, reset 0),
``ERRLOG_INFO.TYPE`` (2:0, with 4 for POISON) and the interrupt bits 8
``REP_ROW``, 9 ``REP_BANK``, 10 ``REP_DEV``, 11 ``REP_DONE``, 12
``REP_REFUSED``, 13 ``REP_DROP`` and 14 ``POISON``. ``PPR_RES`` bits cleared
by a sequence start in the cycle of a write to it stay cleared.

Ports
~~~~~

Every output of ``sl_repair`` is registered. The tables below also list the
new and changed ports of the other units. Widths not given are those of
the existing port.

.. list-table:: Ports of ``sl_repair``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Controller clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low. Clears every redirect, the copy, the sequence, the FIFO, the tables and the enables
   * - ``ctrl_enable``
     - in
     - 1
     - ``CTRL.ENABLE``, gates the direct writes of ``REP_SPARE``
   * - ``s_event_valid``
     - in
     - 1
     - Decode event from ``sl_ras``, in the cycle its ``ev_*`` pulse is driven
   * - ``s_event_type``
     - in
     - 3
     - OK is never sent. CE, UE, MISADDR or POISON
   * - ``s_event_port``
     - in
     - 3
     - Requester, 7 for the copy engine
   * - ``s_event_sc``
     - in
     - 1
     - Subchannel
   * - ``s_event_final``
     - in
     - 1
     - No retry follows this decode
   * - ``s_event_fold``
     - in
     - 31
     - Fold address ``{rank, bg, ba, row, col}`` of the physical line
   * - ``s_event_dev``
     - in
     - 4
     - Device of the located position (0 to 9 for a CE)
   * - ``m_copy_valid``
     - out
     - 1
     - Copy read offered, registered
   * - ``m_copy_ready``
     - in
     - 1
     - Copy read granted in this cycle
   * - ``m_copy_sc``
     - out
     - 1
     - Subchannel of source and destination
   * - ``m_copy_bank``
     - out
     - 6
     - Physical source bank
   * - ``m_copy_row``
     - out
     - 18
     - Physical source row
   * - ``m_copy_col``
     - out
     - 7
     - Physical source column
   * - ``m_copy_slot``
     - out
     - 2
     - Window entry of the line, carried in the read's return slot
   * - ``m_copy_dst_bank``
     - out
     - 4 x 6
     - Physical destination bank per window entry, steady from the grant of its read until its ``copy_done``
   * - ``m_copy_dst_row``
     - out
     - 4 x 18
     - Physical destination row per window entry
   * - ``m_copy_dst_col``
     - out
     - 4 x 7
     - Physical destination column per window entry
   * - ``s_copy_done``
     - in
     - 2
     - Copy write of a window entry placed in the write queue, per subchannel
   * - ``s_copy_done_slot``
     - in
     - 2 x 2
     - Window entry of each ``s_copy_done``
   * - ``m_spare_valid``
     - out
     - 4
     - A bank of {sc, rank} k is spared or being spared, registered
   * - ``m_spare_bank``
     - out
     - 4 x 5
     - Spared bank {bg, ba} of each {sc, rank}
   * - ``m_spare_busy``
     - out
     - 1
     - The sparing copy is running, on {sc, rank} ``m_spare_sel``
   * - ``m_spare_sel``
     - out
     - 2
     - {sc, rank} of the sparing copy
   * - ``m_copy_next_row``
     - out
     - 18
     - Logical row of the next line the copy will offer, the row after the last one once every line is granted
   * - ``m_copy_next_col``
     - out
     - 7
     - Logical column of that line
   * - ``m_redir_valid``
     - out
     - 1
     - A PPR row redirect is in force
   * - ``m_redir_sc``
     - out
     - 1
     - Subchannel of the repaired row
   * - ``m_redir_bank``
     - out
     - 6
     - Bank of the repaired row
   * - ``m_redir_row``
     - out
     - 18
     - Repaired row
   * - ``m_redir_phase``
     - out
     - 2
     - IN, HELD or OUT
   * - ``m_redir_dst_bank``
     - out
     - 6
     - Bank of the staging row
   * - ``m_redir_dst_row``
     - out
     - 18
     - Staging row
   * - ``m_lock_valid``
     - out
     - 4
     - Window entry locked, registered
   * - ``m_lock_sc``
     - out
     - 4
     - Subchannel of each locked line
   * - ``m_lock_bank``
     - out
     - 4 x 6
     - Logical bank of each locked line
   * - ``m_lock_row``
     - out
     - 4 x 18
     - Logical row of each locked line
   * - ``m_lock_col``
     - out
     - 4 x 7
     - Logical column of each locked line
   * - ``m_ppr_hold``
     - out
     - 1
     - Quiesce and hold rank ``m_ppr_rank`` of subchannel ``m_ppr_sc``
   * - ``m_ppr_start``
     - out
     - 1
     - Pulse, run the step table on the held rank
   * - ``m_ppr_sc``
     - out
     - 1
     - Subchannel, steady while ``m_ppr_hold``
   * - ``m_ppr_rank``
     - out
     - 1
     - Rank
   * - ``m_ppr_bg``
     - out
     - 3
     - Bank group of the repaired row
   * - ``m_ppr_ba``
     - out
     - 2
     - Bank of the repaired row
   * - ``m_ppr_row``
     - out
     - 18
     - Repaired row, the row of every ACT step
   * - ``s_ppr_quiet``
     - in
     - 1
     - The held rank is quiet
   * - ``s_ppr_done``
     - in
     - 1
     - Pulse, the last step's wait has ended
   * - ``s_ref_room``
     - in
     - 2 x 2 x 21
     - Refresh debit room in cycles of each rank, {sc, rank} order
   * - ``s_win_left``
     - in
     - 2 x 16
     - Cycles left in the frame window per subchannel, 0 outside a window
   * - ``cfg_map_cfg``
     - in
     - 32
     - ``MAP_CFG``, for ``ROW_BITS``, ``RANK_EN`` and ``RESERVE``
   * - ``cfg_ref_window``
     - in
     - 32
     - ``REF_WINDOW``, for the refusal of a sequence longer than any window
   * - ``cfg_rep_cfg``
     - in
     - 32
     - ``REP_CFG``
   * - ``cfg_rep_thresh``
     - in
     - 32
     - ``REP_THRESH``
   * - ``cfg_rep_pace``
     - in
     - 32
     - ``REP_PACE``
   * - ``cfg_ppr_cfg``
     - in
     - 32
     - ``PPR_CFG``
   * - ``cfg_ppr_step``
     - in
     - 16 x 32
     - ``PPR_STEP`` words in address order
   * - ``req_valid``
     - in
     - 1
     - Pulse, a write of ``REP_REQ``, in the cycle after its access cycle
   * - ``req_data``
     - in
     - 32
     - Written value
   * - ``spare_wr``
     - in
     - 1
     - Pulse, an accepted write of ``REP_SPARE``
   * - ``ppr_res_wr``
     - in
     - 1
     - Pulse, a write of ``PPR_RES``
   * - ``wr_data``
     - in
     - 32
     - Value of the ``REP_SPARE`` or ``PPR_RES`` write
   * - ``wr_strb``
     - in
     - 4
     - Its byte strobes
   * - ``rep_status``
     - out
     - 32
     - ``REP_STATUS``
   * - ``rep_current``
     - out
     - 32
     - ``REP_CURRENT``
   * - ``rep_result``
     - out
     - 32
     - ``REP_RESULT``
   * - ``rep_cand_row``
     - out
     - 32
     - ``REP_CAND_ROW``
   * - ``rep_cand_bank``
     - out
     - 32
     - ``REP_CAND_BANK``
   * - ``rep_dev_fail``
     - out
     - 32
     - ``REP_DEV_FAIL``
   * - ``rep_spare``
     - out
     - 32
     - ``REP_SPARE``
   * - ``ppr_res``
     - out
     - 32
     - ``PPR_RES``
   * - ``ppr_len``
     - out
     - 32
     - ``PPR_LEN``
   * - ``rep_drops``
     - out
     - 32
     - ``REP_DROPS``
   * - ``tab_idx``
     - in
     - 6
     - Word index of a read in 0x0500 to 0x05FC (``paddr[7:2]``), from the setup cycle
   * - ``tab_data``
     - out
     - 32
     - Bank count or row table word, one cycle after ``tab_idx`` (index 16 to 63)
   * - ``ev_row``
     - out
     - 1
     - Pulse, a row became a repair candidate
   * - ``ev_bank``
     - out
     - 1
     - Pulse, a bank became a sparing candidate
   * - ``ev_dev``
     - out
     - 1
     - Pulse, a device failure was detected
   * - ``ev_done``
     - out
     - 1
     - Pulse, a repair finished
   * - ``ev_refused``
     - out
     - 1
     - Pulse, a request was refused
   * - ``ev_drop``
     - out
     - 1
     - Pulse, a request was dropped because the FIFO was full


.. list-table:: Ports of ``sl_repair_spare`` (combinational)
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``row``
     - in
     - 18
     - Logical row
   * - ``cfg_map_cfg``
     - in
     - 32
     - ``MAP_CFG``
   * - ``reserve_on``
     - out
     - 1
     - ``RESERVE`` is not 0 and ``ROW_BITS`` is 5 to 18
   * - ``spare_idx``
     - out
     - 5
     - k, the top five of the ``ROW_BITS`` row bits
   * - ``spare_row``
     - out
     - 18
     - ``base | (row & (2^(ROW_BITS - 5) - 1))``
   * - ``in_reserve``
     - out
     - 1
     - The row is in the reserve
   * - ``base``
     - out
     - 18
     - Reserve base, 0 when ``reserve_on`` is 0

.. list-table:: New and changed ports of ``sl_amap``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``m_req_spare_idx``
     - out
     - 5
     - Top five row bits of the request, ``row >> (ROW_BITS - 5)``, registered with the request
   * - ``m_req_spare_row``
     - out
     - 18
     - Row the line takes in a reserve, ``reserve_base | (row & (2^(ROW_BITS - 5) - 1))``
   * - ``m_req_oor``
     - out
     - 1
     - Also set for a row in the reserve (never for a request the port sends)


.. list-table:: New and changed ports of ``sl_qos``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``s_req_spare_idx``
     - in
     - 6 x 5
     - ``m_req_spare_idx`` of each map
   * - ``s_req_spare_row``
     - in
     - 6 x 18
     - ``m_req_spare_row`` of each map
   * - ``s_scrub_spare_idx``
     - in
     - 5
     - The same for the scrubber's line
   * - ``s_scrub_spare_row``
     - in
     - 18
     - The same for the scrubber's line
   * - ``s_copy_valid``
     - in
     - 1
     - Copy read from ``sl_repair``
   * - ``s_copy_ready``
     - out
     - 1
     - Copy read granted
   * - ``s_copy_sc``
     - in
     - 1
     - Subchannel
   * - ``s_copy_bank``
     - in
     - 6
     - Physical bank
   * - ``s_copy_row``
     - in
     - 18
     - Physical row
   * - ``s_copy_col``
     - in
     - 7
     - Physical column
   * - ``s_copy_slot``
     - in
     - 2
     - Window entry, inserted as ``m_ins_slot``
   * - ``redirect and lock state``
     - in
     - 
     - ``m_spare_*``, ``m_copy_next_*``, ``m_redir_*`` and ``m_lock_*`` of ``sl_repair``, same names with the ``s_`` prefix
   * - ``m_ins_bank, m_ins_row``
     - out
     - 
     - Now the physical location after the redirect
   * - ``m_ins_port``
     - out
     - 2 x 3
     - 7 for a copy read
   * - ``cfg_qos_cfg``
     - in
     - 32
     - Also ``COPY_WEIGHT``


.. list-table:: New and changed ports of ``sl_sched``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``s_ins_port``
     - in
     - 3
     - 7 marks a copy read, whose slot field carries its window entry
   * - ``s_copy_dst_bank``
     - in
     - 4 x 6
     - ``m_copy_dst_bank`` of ``sl_repair``
   * - ``s_copy_dst_row``
     - in
     - 4 x 18
     - ``m_copy_dst_row``
   * - ``s_copy_dst_col``
     - in
     - 4 x 7
     - ``m_copy_dst_col``
   * - ``m_copy_done``
     - out
     - 1
     - Pulse in the cycle a copy write enters the write queue, combinational
   * - ``m_copy_done_slot``
     - out
     - 2
     - Its window entry
   * - ``m_wq_free_port``
     - out
     - 3
     - 7 when a copy write's entry is released
   * - ``m_rq_free_port``
     - out
     - 2 x 3
     - 7 when a copy read is released
   * - ``s_dec_result``
     - in
     - 3
     - Widened, with POISON
   * - ``m_err_type``
     - out
     - 3
     - Widened, with POISON
   * - ``m_err_final``
     - out
     - 1
     - No retry follows this decode
   * - ``s_ppr_hold``
     - in
     - 1
     - Quiesce and hold rank ``s_ppr_rank``
   * - ``s_ppr_rank``
     - in
     - 1
     - Rank
   * - ``m_ppr_quiet``
     - out
     - 1
     - Registered, every request queued to the rank before the hold has left, its banks are closed and no maintenance runs
   * - ``s_ppr_cmd_valid``
     - in
     - 1
     - PPR step command
   * - ``s_ppr_cmd``
     - in
     - 4
     - MRW, ACT or PRE
   * - ``s_ppr_bg``
     - in
     - 3
     - Bank group of the repaired row, steady while ``s_ppr_hold`` is high
   * - ``s_ppr_ba``
     - in
     - 2
     - Bank of the repaired row
   * - ``s_ppr_row``
     - in
     - 18
     - Repaired row, the row of an ACT step
   * - ``s_ppr_payload``
     - in
     - 16
     - Payload of an MRW
   * - ``m_ppr_cmd_done``
     - out
     - 1
     - Pulse in the cycle the step command is on ``m_row_*``
   * - ``m_ref_hold``
     - out
     - 2
     - Per rank, the banks of the held rank are closed for the sequence, to ``ref_hold`` of ``sl_ref``
   * - ``m_row_payload``
     - out
     - 16
     - Payload of an MRW on the row output, 0 otherwise


.. list-table:: New ports of ``sl_ref``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``quiesce_hold``
     - in
     - 2
     - Per rank, from the quiesce to the end of a sequence, no SRE and no postponable refresh for the rank while high
   * - ``ref_hold``
     - in
     - 2
     - Per rank, from the closing of the banks to the end of a sequence, no request but an SRX for the rank while high
   * - ``m_ref_room``
     - out
     - 2 x 21
     - Registered per rank, ``(DEBIT_CAP - debit) * REFI - t - 32`` cycles, 0 when not positive
   * - ``m_win_left``
     - out
     - 16
     - Registered, cycles left in the frame window, 0 outside a window


.. list-table:: New and changed ports of ``sl_ras``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``s_err_type``
     - in
     - 2 x 3
     - Widened, with POISON
   * - ``s_err_final``
     - in
     - 2
     - No retry follows the decode
   * - ``m_event_valid``
     - out
     - 1
     - Event towards ``sl_repair``, with the ``ev_*`` pulse
   * - ``m_event_type``
     - out
     - 3
     - CE, UE, MISADDR or POISON
   * - ``m_event_port``
     - out
     - 3
     - Requester
   * - ``m_event_sc``
     - out
     - 1
     - Subchannel
   * - ``m_event_final``
     - out
     - 1
     - No retry follows
   * - ``m_event_fold``
     - out
     - 31
     - Fold address
   * - ``m_event_dev``
     - out
     - 4
     - Device of the located position in syndrome word bits 27:24
   * - ``ev_poison``
     - out
     - 1
     - Pulse, a POISON event
   * - ``m_scrub_spare_idx``
     - out
     - 5
     - Spare fields of the scrubber's line, combinational from its registers
   * - ``m_scrub_spare_row``
     - out
     - 18
     - Spare fields of the scrubber's line


.. list-table:: Changed port of ``sl_ecc``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``m_dec_result``
     - out
     - 3
     - OK, CE, UE, MISADDR or POISON


.. list-table:: New ports of ``sl_init``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``s_ppr_hold``
     - in
     - 1
     - From ``sl_repair``
   * - ``s_ppr_start``
     - in
     - 1
     - From ``sl_repair``
   * - ``s_ppr_sc``
     - in
     - 1
     - From ``sl_repair``
   * - ``s_ppr_rank``
     - in
     - 1
     - From ``sl_repair``
   * - ``s_ppr_bg``
     - in
     - 3
     - From ``sl_repair``
   * - ``s_ppr_ba``
     - in
     - 2
     - From ``sl_repair``
   * - ``s_ppr_row``
     - in
     - 18
     - From ``sl_repair``
   * - ``m_ppr_quiet``
     - out
     - 1
     - Registered ``s_ppr_quiet`` of the held subchannel
   * - ``m_ppr_done``
     - out
     - 1
     - Pulse, the sequence has ended
   * - ``cfg_ppr_cfg``
     - in
     - 32
     - ``PPR_CFG``
   * - ``cfg_ppr_step``
     - in
     - 16 x 32
     - ``PPR_STEP`` words
   * - ``m_ppr_hold``
     - out
     - 2
     - Per subchannel, to the schedulers
   * - ``m_ppr_rank``
     - out
     - 1
     - Rank, to both schedulers
   * - ``m_ppr_cmd_valid``
     - out
     - 2
     - Per subchannel, step command
   * - ``m_ppr_cmd``
     - out
     - 4
     - MRW, ACT or PRE
   * - ``m_ppr_bg``
     - out
     - 3
     - Bank group of the repaired row, steady while a hold is high
   * - ``m_ppr_ba``
     - out
     - 2
     - Bank of the repaired row
   * - ``m_ppr_row``
     - out
     - 18
     - Repaired row
   * - ``m_ppr_payload``
     - out
     - 16
     - Payload of an MRW
   * - ``s_ppr_quiet``
     - in
     - 2
     - ``m_ppr_quiet`` of each scheduler
   * - ``s_ppr_cmd_done``
     - in
     - 2
     - ``m_ppr_cmd_done`` of each scheduler
   * - ``m_quiesce_hold``
     - out
     - 2 x 2
     - Per subchannel and rank, from the quiesce to the end of the sequence, to ``quiesce_hold`` of ``sl_ref``


.. list-table:: New port of ``sl_phy``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``s_row_payload``
     - in
     - 16
     - Payload of an MRW on the row slot, driven onto ``cmd0_payload``


.. list-table:: New ports of ``sl_csr``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``cfg_rep_cfg``
     - out
     - 32
     - ``REP_CFG``
   * - ``cfg_rep_thresh``
     - out
     - 32
     - ``REP_THRESH``
   * - ``cfg_rep_pace``
     - out
     - 32
     - ``REP_PACE``
   * - ``cfg_ppr_cfg``
     - out
     - 32
     - ``PPR_CFG``
   * - ``cfg_ppr_step``
     - out
     - 16 x 32
     - ``PPR_STEP`` words in address order
   * - ``rep_req_valid``
     - out
     - 1
     - Registered pulse, a ``REP_REQ`` write
   * - ``rep_spare_wr``
     - out
     - 1
     - Registered pulse, an accepted ``REP_SPARE`` write
   * - ``rep_ppr_res_wr``
     - out
     - 1
     - Registered pulse, a ``PPR_RES`` write
   * - ``rep_wr_data``
     - out
     - 32
     - Registered write data of those three
   * - ``rep_wr_strb``
     - out
     - 4
     - Registered strobes of those three
   * - ``rep_status ... rep_drops``
     - in
     - 10 x 32
     - Read values, see ``sl_repair``
   * - ``rep_tab_idx``
     - out
     - 6
     - ``paddr[7:2]`` of a read in 0x0500 to 0x05FC, from the setup cycle
   * - ``rep_tab_data``
     - in
     - 32
     - Word one cycle after the index
   * - ``ev_rep_row ... ev_rep_drop``
     - in
     - 6 x 1
     - Repair events
   * - ``ev_poison``
     - in
     - 1
     - POISON event
   * - ``cfg_map_cfg``
     - out
     - 32
     - Also ``RESERVE``
   * - ``cfg_qos_cfg``
     - out
     - 32
     - Also ``COPY_WEIGHT``


Top level (sl_ddrc)
-------------------

``sl_ddrc`` instantiates the units and wires them as in the overview. Its
ports are the top-level ports of the interface specification.

``rst_n`` drives one register per unit instance (``rst_port_reg``,
``rst_sched_reg`` and so on, 31 in all), and each of those drives the reset of
its own unit only. A tree of 130,000 synchronous resets from one input pin
cannot be buffered within a cycle once it is timed like data, while a tree per
unit can. The copies are kept apart in synthesis so that they are not merged
back into one net. The same registers gate every ready and valid output, the
DFI fields and ``irq`` to 0, so the ports close one edge after ``rst_n`` falls,
which is when the units' reset starts, and open once it has ended. The
interface specification gives the exact edges.

The maintenance and reliability units are connected like this:

* ``sl_ref`` of each subchannel drives ``s_ref_*`` of its scheduler and takes
  ``s_ref_done`` back. It gets the synchronized ``frame_sync``, and its
  ``sr_active`` goes to the register file.
* ``sl_rh`` of each subchannel watches the scheduler's ``m_row_*``, drives
  ``s_rfm_*``, ``s_vr_*``, ``rh_act_hold``, ``rh_agg_valid`` and ``rh_agg_row``
  of its scheduler, ``mit_charge[sc]`` of the arbiter and
  ``bank_mit_cnt[sc]`` of the register file (indexed by ``bank_cnt_idx``).
* ``sl_rh`` and ``sl_ref`` of one subchannel are joined by ``rfm_pend`` and
  ``ref_soon``.
* ``sl_ras`` takes ``m_err_*``, ``m_scrub_done`` and ``m_swb_drop`` of both
  schedulers, drives ``s_scrub_*`` of the arbiter, and drives the ``ev_*``
  pulses and the ``log_*`` head of the register file, taking ``log_pop`` and
  ``log_ovf_clr`` back.
* ``sl_repair`` takes ``m_event_*`` of ``sl_ras``, offers its copy reads and
  its redirect and lock state to the arbiter, gives the window's destinations
  to both schedulers and takes their ``m_copy_done`` back, and holds and
  starts the repair sequence through ``sl_init``, which drives ``s_ppr_*`` of
  the schedulers and ``quiesce_hold`` of both ``sl_ref``. Each scheduler
  drives ``ref_hold`` of its ``sl_ref``. The section Repair and
  sparing lists every signal.

Wrappers
--------

``sl_ram_1r1w`` is the only RAM in the design. Its read port is registered, a
read of an address written in the same cycle returns the old contents, and
writes have byte enables. The behavioural model serves simulation and small
arrays, and synthesis maps larger instances onto the kit's macros behind the
same ports.

.. list-table:: Ports of ``sl_ram_1r1w``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``wr_en``
     - in
     - 1
     - Write
   * - ``wr_addr``
     - in
     - ADDR_W
     - Write address
   * - ``wr_data``
     - in
     - DATA_W
     - Write data
   * - ``wr_be``
     - in
     - DATA_W/BYTE_W
     - Byte enables
   * - ``rd_en``
     - in
     - 1
     - Read
   * - ``rd_addr``
     - in
     - ADDR_W
     - Read address
   * - ``rd_data``
     - out
     - DATA_W
     - Read data, registered, old contents on a same-address write


``sl_sync`` is a chain of ``STAGES`` flops (2 by default) for single-bit
asynchronous inputs. It is reset with the rest of the block. Its only user is
``frame_sync``.

.. list-table:: Ports of ``sl_sync``
   :header-rows: 1
   :widths: 30 7 12 51

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Reset, clears the stages
   * - ``async_in``
     - in
     - 1
     - Asynchronous input
   * - ``sync_out``
     - out
     - 1
     - Synchronized output, ``STAGES`` cycles later

