Slamet-DDRC interface specification
===================================

Slamet-DDRC connects six AXI4 masters to one DDR5-3200 RDIMM channel made of
two independent 40-bit subchannels. Every AXI burst is checked against the
port's own firewall windows, cut into 64-byte line requests and mapped to a
subchannel, rank, bank group, bank, row and column. One arbiter admits at most
one line per cycle into the read or write queue of a subchannel. Each
subchannel has its own scheduler, bank timers, chipkill ECC codec and
DFI-style port, and read lines come back to the port that asked for them in
the order of that port's AR handshakes. Software programs and observes the
block through one APB4 register port.

This document gives everything seen at the ports and registers. A testbench
and a reference model can be written from it without reading the RTL. Where
two requests can meet on one line, one bank or one resource, the outcome is
given, or the document says that the order is free. The refresh, row-hammer
and reliability units (error log, scrub) are specified here as they will be
in the first release, because software and tests rely on them.

Widths, encodings, register addresses and reset values are those of the shared
definitions file ``rtl/sl_defs.vh``. A register field is written
``REGISTER.FIELD`` and a command timing value is written with its register
field (``TIM0.RCD`` is tRCD).

Clock, reset and enable
-----------------------

The block has one clock, ``clk`` (400 MHz, 2.5 ns), and one synchronous
active-low reset, ``rst_n``. This is the only clock domain, so a reset always
resets the whole block. ``frame_sync`` is the only asynchronous input and
passes through a two-flop synchronizer. Every other input is sampled at the
rising edge of ``clk``, and every output changes only after that edge.

A DRAM clock is a quarter of a controller cycle (1600 MHz), so every DRAM
timing value is programmed in controller cycles and a 64-byte BL16 line
occupies the data bus of its subchannel for exactly two cycles.

Reset
~~~~~

``rst_n`` is sampled at the rising edge of ``clk`` and is timed like any other
input. One cycle low is enough. Inside the block it drives only one register
for each unit, each of which drives the reset of that unit alone, so the logic
enters and leaves reset one cycle after ``rst_n``. The ready and valid outputs,
``irq`` and the DFI fields are held at 0 by the same registers, so the ports
close one edge after ``rst_n`` is sampled low and stay closed until the logic
has left reset. No output depends on ``rst_n`` without a register in between.

In the table, edge 0 is the first rising edge that samples ``rst_n`` low, and
edge *L* the last one before ``rst_n`` is sampled high again (*L* = 0 for a
single low cycle).

.. list-table:: Reset timing
   :header-rows: 1
   :widths: 30 70

   * - Edge
     - Effect
   * - before edge 0
     - Normal operation. The outputs of the cycle before edge 0 are those of
       normal operation (a DFI command issued then can still be seen at edge
       0).
   * - edge 0
     - The logic still runs at this edge, but nothing of it reaches the ports.
       After edge 0 every ready output is 0 (``awready``, ``wready``,
       ``arready`` of every AXI port and the APB ``pready``), every valid
       output is 0 (``bvalid``, ``rvalid``, every DFI command valid and
       ``wrdata_en``), every DFI field and ``wrdata`` are 0 and ``irq`` is 0,
       so no port accepts a transfer from edge 1 on until the last row of this
       table.
   * - edges 1 to *L* + 1
     - The logic is in reset: every queue and buffer is emptied, every
       counter and state machine returns to idle, and every register returns
       to its reset value. The other outputs show their reset values after
       edge 1, so no output of the block is unknown from then on. The B and R
       payloads (``bid``, ``bresp``, ``rid``, ``rdata``, ``rresp``,
       ``rlast``) are 0 in every cycle in which their valid is 0.
   * - after edge *L* + 1
     - The ready outputs can be 1 again. Edge *L* + 2, the second edge that
       samples ``rst_n`` high, is the first at which a port can accept a
       transfer (an AXI handshake or the end of an APB access).

For example, with ``rst_n`` low at edges 0 to 9, the logic is reset at edges 1
to 10 and the first transfer can be accepted at edge 11, one edge later than
the first edge that samples ``rst_n`` high. At power-up no output is defined
before edge 0, and every ready and valid output is 0 from the cycle after it.

Reset drops whatever was in flight. AXI transfers that were accepted before
reset get no response, and the DRAM contents are undefined afterwards because
refresh stopped. The testbench must not expect any response or data from
before the reset.

After reset the AXI ports accept bursts, but the arbiter grants nothing and
the schedulers issue no DRAM command until ``CTRL.ENABLE`` is 1. An access
presented in the first cycle after ``rst_n`` rises therefore waits one cycle
for its ready, is accepted (as far as the port has room), waits, and is served
once software sets ``CTRL.ENABLE``. APB accesses are served from edge *L* + 2
on.

Enable
~~~~~~

``CTRL.ENABLE`` starts and stops traffic. While it is 0 the arbiter grants no
line, the schedulers issue no command and refresh stops. Clearing it after it
was 1 stops new grants and new DRAM commands from the next cycle. Commands
already issued complete (their write data is sent, their read data is
decoded and returned), and queued requests stay queued and are served when
``ENABLE`` is set again. The timing, map and init registers can only be
written while ``ENABLE`` is 0.

The usual start sequence is as follows:

1. Wait for ``phy_ready``.
2. Write the timing set (``TIM0`` to ``TIM6``), the address map, the firewall
   windows and the QoS registers, then commit the firewall and QoS shadows.
3. Fill the init table, write ``CTRL.INIT_START`` and wait for
   ``STATUS.INIT_DONE``.
4. Write ``CTRL.ENABLE = 1``.

Top-level ports
---------------

The top level is ``sl_ddrc`` with one parameter, ``ID_W`` (AXI ID width of
all six ports, default 8).

.. list-table:: Clock, reset, status and interrupt
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Function and timing
   * - ``clk``
     - in
     - 1
     - Controller clock, 400 MHz.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low, sampled at the rising edge of ``clk``.
   * - ``phy_ready``
     - in
     - 1
     - The PHY is trained and can take commands. Synchronous to ``clk``. It is
       shown in ``STATUS.PHY_READY`` and gates ``CTRL.INIT_START``. It has no
       other effect, and traffic is not stopped when it falls.
   * - ``frame_sync``
     - in
     - 1
     - Image frame boundary, asynchronous. A rising edge opens a refresh
       window. It must stay high for at least two ``clk`` cycles and low for
       at least two cycles between pulses. The edge is seen by the refresh
       unit two to three cycles after it occurs.
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``OR`` of ``IRQ_STATUS & IRQ_MASK``, registered.

AXI4 slave ports
~~~~~~~~~~~~~~~~

There are six identical AXI4 slave ports. Port *n* has the prefix
``s_axi``\ *n*\ ``_`` (for example ``s_axi3_arvalid``). Ports 0 to 3 serve the
four backprojection engines, port 4 the write-back engine and port 5 the host
bridge. These roles only set reset values (ports 0 to 3 are streaming class
after reset). Every signal follows the AXI4 handshake rules, and a transfer
takes place in a cycle in which both valid and ready are high at the rising
edge of ``clk``.

.. list-table:: Signals of AXI port n (prefix ``s_axin_``)
   :header-rows: 1
   :widths: 16 8 8 68

   * - Signal
     - Dir
     - Width
     - Function
   * - ``awid``
     - in
     - ID_W
     - Write burst ID, returned on ``bid``.
   * - ``awaddr``
     - in
     - 40
     - Byte address of the first beat.
   * - ``awlen``
     - in
     - 8
     - Beats minus one (1 to 256 beats).
   * - ``awsize``
     - in
     - 3
     - Bytes per beat, 2^\ ``awsize``, 0 to 5 (1 to 32 bytes).
   * - ``awburst``
     - in
     - 2
     - 0 FIXED, 1 INCR, 2 WRAP.
   * - ``awlock``
     - in
     - 1
     - Exclusive access. Handled as a normal access.
   * - ``awcache``, ``awprot``, ``awqos``
     - in
     - 4, 3, 4
     - Accepted and ignored.
   * - ``awvalid``, ``awready``
     - in, out
     - 1, 1
     - Write address handshake.
   * - ``wdata``
     - in
     - 256
     - Write data. Byte lane *k* carries the byte at address ``32m + k``.
   * - ``wstrb``
     - in
     - 32
     - Byte strobes, one per byte lane.
   * - ``wlast``
     - in
     - 1
     - Last beat of the burst.
   * - ``wvalid``, ``wready``
     - in, out
     - 1, 1
     - Write data handshake.
   * - ``bid``
     - out
     - ID_W
     - ``awid`` of the burst.
   * - ``bresp``
     - out
     - 2
     - 0 OKAY or 3 DECERR.
   * - ``bvalid``, ``bready``
     - out, in
     - 1, 1
     - Write response handshake.
   * - ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``
     - in
     - ID_W, 40, 8, 3, 2
     - Read burst, as for the write address channel.
   * - ``arlock``, ``arcache``, ``arprot``, ``arqos``
     - in
     - 1, 4, 3, 4
     - As for the write address channel.
   * - ``arvalid``, ``arready``
     - in, out
     - 1, 1
     - Read address handshake.
   * - ``rid``
     - out
     - ID_W
     - ``arid`` of the burst.
   * - ``rdata``
     - out
     - 256
     - Read data, same lane order as ``wdata``.
   * - ``rresp``
     - out
     - 2
     - 0 OKAY, 2 SLVERR or 3 DECERR, per beat.
   * - ``rlast``
     - out
     - 1
     - Last beat of the burst.
   * - ``rvalid``, ``rready``
     - out, in
     - 1, 1
     - Read data handshake.

APB4 slave port
~~~~~~~~~~~~~~~

.. list-table:: APB4 register port
   :header-rows: 1
   :widths: 18 8 8 66

   * - Signal
     - Dir
     - Width
     - Function
   * - ``s_apb_psel``
     - in
     - 1
     - Select.
   * - ``s_apb_penable``
     - in
     - 1
     - Access phase.
   * - ``s_apb_pwrite``
     - in
     - 1
     - 1 write, 0 read.
   * - ``s_apb_paddr``
     - in
     - 16
     - Byte address, word aligned (see `Access rules`_).
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``s_apb_pstrb``
     - in
     - 4
     - Write byte strobes. A byte whose strobe is 0 is not written.
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored.
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data, valid with ``pready`` on a read.
   * - ``s_apb_pready``
     - out
     - 1
     - High in the first access cycle of a write and in the second access
       cycle of a read.
   * - ``s_apb_pslverr``
     - out
     - 1
     - Error, valid with ``pready``. See `Access rules`_.

DFI-style master ports
~~~~~~~~~~~~~~~~~~~~~~

Each subchannel *s* (0 or 1) has its own port with the prefix ``m_dfi``\
*s*\ ``_``. Slot 0 (``cmd0``) and slot 1 (``cmd1``) each carry one command
per cycle. The encodings and the use of each field are given in
`DFI-style interface`_.

.. list-table:: Signals of DFI-style port s (prefix ``m_dfis_``)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Function
   * - ``cmd0_valid``, ``cmd1_valid``
     - out
     - 1
     - The slot carries a command in this cycle.
   * - ``cmd0_cmd``, ``cmd1_cmd``
     - out
     - 4
     - Command code.
   * - ``cmd0_cs``, ``cmd1_cs``
     - out
     - 2
     - Rank select, one bit per rank, active high.
   * - ``cmd0_bg``, ``cmd1_bg``
     - out
     - 3
     - Bank group.
   * - ``cmd0_ba``, ``cmd1_ba``
     - out
     - 2
     - Bank address.
   * - ``cmd0_addr``, ``cmd1_addr``
     - out
     - 18
     - Row (ACT) or line column (RD, WR).
   * - ``cmd0_ab``, ``cmd1_ab``
     - out
     - 1
     - All banks of the rank (PRE, REF, RFM).
   * - ``cmd0_payload``, ``cmd1_payload``
     - out
     - 16
     - Opaque mode-register payload (MRW, MPC).
   * - ``wrdata``
     - out
     - 320
     - Write data, eight beats of 40 bits.
   * - ``wrdata_en``
     - out
     - 1
     - ``wrdata`` is valid.
   * - ``rddata``
     - in
     - 320
     - Read data, eight beats of 40 bits.
   * - ``rddata_valid``
     - in
     - 1
     - ``rddata`` is valid.

AXI behaviour
-------------

Bursts and line requests
~~~~~~~~~~~~~~~~~~~~~~~~

Every port accepts INCR, WRAP and FIXED bursts of 1 to 256 beats with
``AxSIZE`` from 0 to 5 (1 to 32 bytes per beat), narrow transfers and
unaligned start addresses. The address of each beat and the byte lanes it
uses follow AXI4: the first beat of an INCR or FIXED burst uses the lanes from
its start address to the end of its ``2^AxSIZE`` container, and every later
INCR beat starts at the next aligned container. WRAP bursts must have 2, 4, 8
or 16 beats and a start address aligned to ``2^AxSIZE``. They wrap at a
boundary of ``beats x 2^AxSIZE`` bytes (the container).

The port cuts each burst into requests for 64-byte lines (line address =
byte address bits 39:6), one per line touched, in burst order:

* INCR: one request per line, in increasing address order. All beats that
  fall into one line form one request with the union of their byte masks.
* WRAP: the line of the first beat, then the following lines of the
  container, wrapping at the container's end. Beats that fall into one line
  (including a last beat that wraps back into the first line) form one
  request with the union byte mask, so every line of the container is read or
  written once. A write whose first beat is not at the start of its line
  sends that first line last instead, because its final beats complete it.
  The order inside one WRAP write can only be seen through same-line
  ordering against another port, where the order is free anyway.
* FIXED: one request per beat, because every beat addresses the same bytes.

A burst that crosses a 4 KB boundary violates AXI, but it is still checked and
split as above.

Two examples with 32-byte beats and 16-byte beats show the splitting:

* INCR, ``araddr = 0x1030``, ``arsize = 5``, ``arlen = 3``. The beats cover
  ``0x1030`` to ``0x103F``, ``0x1040`` to ``0x105F``, ``0x1060`` to ``0x107F``
  and ``0x1080`` to ``0x109F``. There are three line requests: ``0x1000``
  (beat 0), ``0x1040`` (beats 1 and 2) and ``0x1080`` (beat 3).
* WRAP, ``araddr = 0x1050``, ``arsize = 4``, ``arlen = 7``. The container is
  ``0x1000`` to ``0x107F`` and the beats are ``0x1050``, ``0x1060``,
  ``0x1070``, ``0x1000``, ``0x1010``, ``0x1020``, ``0x1030`` and ``0x1040``.
  There are two line requests: ``0x1040`` (beats 0, 1, 2 and 7) and
  ``0x1000`` (beats 3 to 6). The same burst as a write sends ``0x1000``
  first and ``0x1040`` last.

A line request carries the line address, a 64-bit byte mask (bit *j* for line
byte *j*, which is byte address ``64L + j``), and for writes the 512-bit line
data. A read line request carries an all-ones mask and zero data. A write line
whose byte mask is all ones is a full-line write, and any other non-zero mask
is a partial write. A write line whose mask is zero (all strobes of its beats
low) is not sent to the DRAM at all and has no effect.

A burst passes two stages of address checks before it is split. Each
direction has its own two stages, and ``arready`` (``awready``) is low in
every cycle in which both stages of its direction hold a burst, so a port
accepts at most two bursts of one direction in any three consecutive cycles.
Both are also low while a firewall commit of the port is pending (see
`Firewall and address range`_).

Reads
~~~~~

Each port has a return buffer of 64 lines. A read line request is released to
the arbiter only after it holds a slot in that buffer. Slots are allocated in
AR order, filled in any order as lines come back from either subchannel, and
drained in allocation order. A narrow read serves all of its beats in one line
from one slot.

Behind its two check stages, a port queues up to 64 read bursts in AR order
for their R beats, as many as the buffer has slots. A master whose bursts are
single lines can therefore fill the buffer, and a port reaches an
``RQ_LIMIT`` of up to 64 (see `Bandwidth shares`_) whatever the length of its
bursts. A DECERR burst takes a place in that queue but no slot. With R
stalled, a port accepts up to 71 single-line bursts and fetches up to 68
lines, four of them held in its R output queue beyond the buffer.

R order: the R beats of every burst come out in the order of the AR
handshakes of the port, whatever the IDs. This is stronger than the per-ID
rule of AXI. Bursts are not interleaved, ``rid`` is the burst's ``arid`` and
``rlast`` marks its last beat. A port whose master holds ``rready`` low only
fills its own buffer and stops releasing its own reads, and no other port is
slowed by it.

On a beat with ``rresp`` OKAY, the byte lanes of that beat carry the memory
contents. Lanes outside the beat's active bytes are not specified, and the
testbench does not check them. ``rresp`` is per line: every beat served from a
line that decoded uncorrectable or misaddressed (after the retry), or that was
forwarded from a poisoned write entry, has SLVERR, and the other beats of the
burst are OKAY. The data of a SLVERR beat is not specified. A DECERR burst has
DECERR on every beat and ``rdata`` zero. It takes no slot in the return
buffer, but its beats still come out in their place in AR order.

Writes
~~~~~~

W beats may be presented before their AW. Each port has a W queue of four
beats, and ``wready`` is high whenever that queue has room, whatever the state
of the AW channel. A master must not make an AW wait for the acceptance of
its W beats, because after four beats the queue stays full until their AW
arrives.

Writes are posted. ``bvalid`` for a burst rises once all of its W beats have
been received and every line request of the burst with a non-zero mask has
been admitted into a write queue. B responses come out in AW order for the
whole port. A DECERR write burst sends no line request, so its B waits only
for its W beats and for the B of earlier bursts.

The byte mask of a write line is the union of the ``wstrb`` bits of its beats.
Strobes outside a beat's active lanes must be 0, as AXI requires, and the
result is not specified otherwise. A FIXED write burst writes its line once
per beat, in beat order, so each byte ends with the value of the last beat
whose strobe covered it.

Exclusive accesses (``AxLOCK = 1``) are done as normal accesses. The read and
the write are performed and answered OKAY, never EXOKAY, so a master that
relies on exclusive monitors sees its exclusive write fail.

Firewall and address range
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every port has four firewall windows. A window has a base and a limit page
(4 KB pages, address bits 39:12, both inclusive), a read enable ``RE`` and a
write enable ``WE``. A burst is legal only if one window that is enabled for
its direction contains both the page of its lowest byte address and the page
of its highest byte address. The lowest byte of an INCR or FIXED burst is the
start address, and the lowest byte of a WRAP burst is the container start. The
highest byte is ``aligned_start + beats x 2^AxSIZE - 1`` for INCR, the last
byte of the container for WRAP, and ``aligned_start + 2^AxSIZE - 1`` for
FIXED, where ``aligned_start`` is the start address aligned down to
``2^AxSIZE``.

A burst is out of range when its highest byte address is at or above
``2^RANGE_BITS``, with ``RANGE_BITS = 6 + 1 + MAP_CFG.RANK_EN + 3 + 2 + 7 +
MAP_CFG.ROW_BITS``. After reset ``RANGE_BITS`` is 36, so every address at or
above ``0x10_0000_0000`` (64 GB) is out of range.

The port makes both checks two cycles after the AR or AW handshake. The
verdict is still the one of the handshake cycle: it uses the working windows
in force in that cycle and the ``MAP_CFG`` value that includes every write
whose access cycle is the handshake cycle or earlier. An illegal or
out-of-range burst never reaches the DRAM:

* a write has all of its W beats accepted and dropped, and B is DECERR;
* a read gets DECERR on every beat, ``rdata`` zero, in its place in R order.

Each DECERR burst increments ``PORT_DECERR`` of its port and sets
``IRQ_STATUS.DECERR`` when it is judged, not when its response goes out. For a
handshake in cycle h, the event is in cycle h + 3, the status bit is set in
h + 4 and ``irq`` rises in h + 5. A read and a write judged DECERR in the same
cycle count 2.

The windows are written into shadow registers, which can be written at any
time and read back what was written. Writing 1 to bit *p* of ``FW_COMMIT``
sets the commit flag of port *p* (``STATUS.FW_PENDING[p]``) from the next
cycle. While the flag is set, the port accepts no AR and no AW. It copies all
four shadow windows into its working set in the first cycle of the flag that
does not directly follow one of its own AR or AW handshakes, and the flag
clears in the next cycle. A commit therefore keeps ``arready`` and ``awready``
low for one or two cycles. A burst is always checked against one complete set.
Every burst whose address handshake completes before the ``FW_COMMIT`` write
is checked against the old set, and every burst whose address handshake
completes after software reads the flag as 0 is checked against the new one.

Responses
~~~~~~~~~

.. list-table:: AXI responses
   :header-rows: 1
   :widths: 40 20 40

   * - Case
     - Response
     - Data
   * - Normal read or write
     - OKAY
     - Memory contents (read).
   * - Read of a line with a corrected error
     - OKAY
     - Corrected data.
   * - Firewall miss, out of range
     - DECERR on B, or on every R beat
     - Read data zero, write data dropped.
   * - Read line uncorrectable or misaddressed after the retry (or on the
       first decode when ``RAS_CFG.RETRY_EN = 0``)
     - SLVERR on every beat of that line
     - Not specified.
   * - Read line stored with the poison pattern
     - SLVERR on every beat of that line
     - Not specified.
   * - Read forwarded from a poisoned write entry
     - SLVERR on every beat of that line
     - Not specified.
   * - Exclusive read or write
     - OKAY
     - As a normal access.

Ordering seen by the masters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A line lives in exactly one subchannel, and the arbiter admits at most one
line per cycle, so the admission order of lines into the queues (the grant
order) is a total order. It is the point of coherence: every read returns, for
every byte, the value of the last write admitted before it, or SLVERR. A
testbench cannot see grant order, but it can rely on these rules:

* A read or write whose address handshake completes after the B of a write
  (on any port) is admitted after every line of that write.
* The line requests of one port are admitted in the order the port produces
  them. Reads of one port are admitted in AR order and writes in AW order.
* A read and a write of one port that are both in flight may be admitted in
  either order, as may requests of different ports that are in flight
  together. The reference model must accept either order, but whichever
  order the data shows must then hold for every later access.

Port counters
~~~~~~~~~~~~~

Each port keeps four counters, read through the register file. They are
32 bits wide and wrap, except ``WORST_LAT``.

* ``RD_BYTES`` adds ``2^ARSIZE`` for every R beat handshake of a burst that is
  not DECERR (SLVERR beats count).
* ``WR_BYTES`` adds ``2^AWSIZE`` for every W beat handshake of a legal burst,
  whatever its strobes.
* ``WORST_LAT`` is the largest number of cycles from an AR handshake (cycle
  *a*) to the first cycle in which ``rvalid`` is high for that burst (cycle
  *r*), as ``r - a``, over every read burst including DECERR bursts. It is
  16 bits and saturates at ``0xFFFF``. The register takes a burst into
  account at the end of cycle *r + 2*, so a read whose first access cycle is
  *r + 3* or later sees it. Any write to it clears it, whatever the data and
  the strobes. A clear that acts in cycle *r + 2* keeps that burst's value.
* ``DECERR`` counts bursts (read and write) answered DECERR.

Address map
-----------

Mapping
~~~~~~~

The map turns a line address (byte address bits 39:6, called line bits 33:0)
into a subchannel, rank, bank group, bank, row and column. Each mapped bit has
a 6-bit select in ``MAP_SEL0`` to ``MAP_SEL7`` that names the line bit feeding
it (select value 0 is line bit 0, which is byte address bit 6). The 32 selects
are in the order SC, RANK, BG0, BG1, BG2, BA0, BA1, COL0 to COL6, ROW0 to
ROW17, four per register. Select *i* is in ``MAP_SEL[i/4]`` at bits
``[8(i%4)+5 : 8(i%4)]``.

Row bits at or above ``MAP_CFG.ROW_BITS`` are 0, and with ``MAP_CFG.RANK_EN =
0`` the rank is 0 and the RANK select is unused. Software must program the
used selects as a permutation of line bits 0 to ``RANGE_BITS - 7``. Any other
setting gives an undefined map. ``ROW_BITS`` must be at most 18.

The bank-group and bank bits are then hashed with row bits:

* ``BG[i] = line[SEL_BGi] ^ parity(row & HASH_BGi[17:0])`` for i = 0 to 2;
* ``BA[j] = line[SEL_BAj] ^ parity(row & HASH_BAj[17:0])`` for j = 0 and 1.

The bank index used by the counters and the scheduler is ``{rank, bg, ba}``
(6 bits). The map and hash registers can be written only while
``CTRL.ENABLE`` is 0. A line is mapped with the map in force at its grant, so
a map written while ``ENABLE`` is 0 also applies to the bursts waiting for it.
Requests already queued keep their mapping.

Reset map
~~~~~~~~~

After reset ``ROW_BITS`` is 16, ``RANK_EN`` is 1 and the hash masks are 0. The
map puts the subchannel and bank-group bits lowest, so a sequential stream
alternates between the subchannels and walks all eight bank groups.

.. list-table:: Reset address map
   :header-rows: 1
   :widths: 30 30 40

   * - Byte address bits
     - Line bits
     - Mapped to
   * - 5:0
     - none
     - Byte within the line
   * - 6
     - 0
     - Subchannel
   * - 9:7
     - 3:1
     - BG2:BG0
   * - 11:10
     - 5:4
     - BA1:BA0
   * - 18:12
     - 12:6
     - COL6:COL0
   * - 19
     - 13
     - Rank
   * - 35:20
     - 29:14
     - ROW15:ROW0
   * - 39:36
     - 33:30
     - Must be 0 (out of range otherwise)

For example, byte address ``0x0_1234_5678`` has line bits ``0x48D159``. It maps
to subchannel 1, bank group 4, bank 1, column ``0x45``, rank 0 and row
``0x0123``, and the byte is line byte ``0x38`` (byte 24 of the upper half).

Register map
------------

Access rules
~~~~~~~~~~~~

The APB port follows APB4. The block registers ``paddr`` in the setup cycle
(``psel`` high, ``penable`` low) and decodes it in the access cycle, so every
transfer must start with a setup cycle that carries its address, as APB4
requires. A write completes with zero wait states (``pready`` is high in the
first access cycle) and takes effect at the end of that cycle. A read
completes with one wait state (``pready`` is low in the first access cycle and
high in the second), and ``prdata`` is valid with ``pready``. ``pprot`` is
ignored, and only the bytes whose ``pstrb`` bit is set are written. Only the
bits of defined fields are stored. Every other bit ignores writes and reads 0.

A refused access has ``pslverr`` high with ``pready``. A refused write has no
effect at all, not even on the bytes of other fields. The following accesses
are refused:

* any access to an address that is not in the map, including every address
  whose bits 1:0 are not 0 (a read returns 0);
* a write to a read-only register (RO below);
* a write to ``TIM0`` to ``TIM6``, ``MAP_CFG``, ``MAP_SEL*`` or ``HASH_*``
  while ``CTRL.ENABLE`` is 1;
* a write to ``INIT_CFG`` or an ``INIT_STEP`` word while ``CTRL.ENABLE`` is 1
  or the sequencer is busy;
* a write to ``CTRL`` that sets ``INIT_START`` while ``ENABLE`` is 1, or while
  the write itself sets ``ENABLE``, or while ``phy_ready`` is 0, or while the
  sequencer is busy;
* a write to ``CTRL`` that would make ``ENABLE`` 1 while the sequencer is
  busy;
* a write to ``REP_SPARE`` while ``CTRL.ENABLE`` is 1;
* a write to ``PPR_CFG`` or a ``PPR_STEP`` word while ``REP_STATUS.BUSY`` is
  1.

The sequencer counts as busy while ``STATUS.INIT_BUSY`` is 1 and also in the
cycle after an accepted ``INIT_START`` write, before ``INIT_BUSY`` has risen.
These conditions are evaluated on the register value the write would
produce, so a write whose strobes leave ``ENABLE`` unchanged is judged on its
current value. Reads never have side effects.

A write that starts an action (``INIT_START``, ``ERRLOG_POP``, clearing
``ERRLOG_STATUS.OVF`` or ``PORT_WORST_LAT``) acts in the cycle after its
access cycle. So do writes to ``REP_REQ``, ``REP_SPARE`` and ``PPR_RES``,
which reach the repair unit in that cycle.

The access types used in the tables are these:

.. list-table:: Access types
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Meaning
   * - RW
     - Read and write, takes effect in the next cycle.
   * - RWE
     - As RW, but refused while ``CTRL.ENABLE`` is 1.
   * - RWI
     - As RW, but refused while ``CTRL.ENABLE`` is 1 or the sequencer is
       busy.
   * - RWS
     - Shadow register. Read and write at any time, reads return the shadow,
       and the value takes effect at the next commit.
   * - RO
     - Read only. A write is refused.
   * - W1C
     - Read, and writing 1 clears the bit.
   * - W1S
     - Commit request. Writing 1 to a bit sets its pending flag, writing 0
       has no effect, and a read returns the pending flags.
   * - WO
     - Command. A write acts on the bits written as 1, and a read returns 0.
   * - WC
     - Read, and any write clears the whole register (the written value and
       the strobes are ignored).
   * - RWR
     - As RW, but refused while ``REP_STATUS.BUSY`` is 1.

Summary
~~~~~~~

.. list-table:: Register summary
   :header-rows: 1
   :widths: 20 22 10 16 32

   * - Offset
     - Name
     - Access
     - Reset
     - Function
   * - ``0x0000``
     - ``CTRL``
     - RW
     - ``0x0000_0000``
     - Enable, init start, self-refresh
   * - ``0x0004``
     - ``STATUS``
     - RO
     - see fields
     - Init, PHY, self-refresh, idle, commit flags
   * - ``0x0008``
     - ``ID``
     - RO
     - ``0x534C_0100``
     - Block identifier
   * - ``0x000C``
     - ``IRQ_STATUS``
     - W1C
     - ``0x0000_0000``
     - Interrupt sources
   * - ``0x0010``
     - ``IRQ_MASK``
     - RW
     - ``0x0000_0000``
     - Interrupt enables
   * - ``0x0014``
     - ``FW_COMMIT``
     - W1S
     - ``0x0000_0000``
     - Firewall commit per port
   * - ``0x0018``
     - ``QOS_COMMIT``
     - W1S
     - ``0x0000_0000``
     - QoS commit
   * - ``0x0040`` to ``0x0058``
     - ``TIM0`` to ``TIM6``
     - RWE
     - see `Timing set`_
     - DRAM timing set
   * - ``0x0080``
     - ``MAP_CFG``
     - RWE
     - ``0x0000_0110``
     - Row bits, rank enable, spare reserve
   * - ``0x0084`` to ``0x00A0``
     - ``MAP_SEL0`` to ``MAP_SEL7``
     - RWE
     - see fields
     - Map selects
   * - ``0x00A4`` to ``0x00AC``
     - ``HASH_BG0`` to ``HASH_BG2``
     - RWE
     - ``0x0000_0000``
     - Bank-group hash masks
   * - ``0x00B0``, ``0x00B4``
     - ``HASH_BA0``, ``HASH_BA1``
     - RWE
     - ``0x0000_0000``
     - Bank hash masks
   * - ``0x0100``
     - ``QOS_CFG``
     - RWS
     - ``0x0001_3040``
     - Frame length, best-effort read cap, scrub and copy weights
   * - ``0x0104``
     - ``QOS_CLASS``
     - RWS
     - ``0x0000_000F``
     - Class of each port
   * - ``0x0110`` + 4k, k = 0 to 7
     - ``QOS_SLOTk``
     - RWS
     - ``0x0070_4321``
     - Slot table, slots 8k to 8k+7
   * - ``0x0130`` + 4p, p = 0 to 5
     - ``QOS_PORTp``
     - RWS
     - ``0x2220_4001``
     - Weight, queue limits and guarantees
   * - ``0x0150`` + 4p, p = 0 to 5
     - ``QOS_BUCKETp``
     - RWS
     - ``0x0010_0100``
     - Token bucket
   * - ``0x0180``
     - ``SCHED_CFG0``
     - RW
     - ``0x0004_0818``
     - Write watermarks and minimum burst
   * - ``0x0184``
     - ``SCHED_CFG1``
     - RW
     - ``0x0190_000F``
     - Read age caps
   * - ``0x0188``
     - ``SCHED_CFG2``
     - RW
     - ``0x0000_03E8``
     - Write age cap
   * - ``0x01C0``
     - ``REF_CFG``
     - RW
     - ``0x0000_0443``
     - Refresh control
   * - ``0x01C4``
     - ``REF_WINDOW``
     - RW
     - ``0x0000_07D0``
     - Frame refresh window
   * - ``0x0200``
     - ``RH_CFG0``
     - RW
     - ``0x0060_0201``
     - Row-hammer enable, RFM thresholds
   * - ``0x0204``
     - ``RH_CFG1``
     - RW
     - ``0x2000_0400``
     - Tracker threshold, refresh window
   * - ``0x0240``
     - ``RAS_CFG``
     - RW
     - ``0x0000_0005``
     - Retry, scrub, scrub write-back
   * - ``0x0244``
     - ``SCRUB_INTERVAL``
     - RW
     - ``0x0001_0000``
     - Scrub pacing
   * - ``0x0248``
     - ``SCRUB_WB_DROPS``
     - RO
     - ``0x0000_0000``
     - Dropped scrub write-backs
   * - ``0x0250``
     - ``ERR_CNT_CE``
     - RO
     - ``0x0000_0000``
     - Correctable decodes
   * - ``0x0254``
     - ``ERR_CNT_UE``
     - RO
     - ``0x0000_0000``
     - Uncorrectable decodes
   * - ``0x0258``
     - ``ERR_CNT_MISADDR``
     - RO
     - ``0x0000_0000``
     - Misaddressed decodes
   * - ``0x025C``
     - ``RD_UNEXP_CNT``
     - RO
     - ``0x0000_0000``
     - Read data with no RD outstanding
   * - ``0x0260``
     - ``ERRLOG_STATUS``
     - W1C
     - ``0x0000_0000``
     - Error log count and overflow
   * - ``0x0264``
     - ``ERRLOG_INFO``
     - RO
     - ``0x0000_0000``
     - Head record, type and source
   * - ``0x0268``
     - ``ERRLOG_ADDR``
     - RO
     - ``0x0000_0000``
     - Head record, fold address
   * - ``0x026C``
     - ``ERRLOG_SYND``
     - RO
     - ``0x0000_0000``
     - Head record, syndrome word
   * - ``0x0270``
     - ``ERRLOG_POP``
     - WO
     - ``0x0000_0000``
     - Remove the head record
   * - ``0x0274``
     - ``ERR_CNT_POISON``
     - RO
     - ``0x0000_0000``
     - POISON decodes
   * - ``0x0280``
     - ``REP_CFG``
     - RW
     - ``0x0000_0000``
     - Automatic PPR and sparing
   * - ``0x0284``
     - ``REP_THRESH``
     - RW
     - ``0x0008_0410``
     - Row, bank and device thresholds
   * - ``0x0288``
     - ``REP_PACE``
     - RW
     - ``0x0000_0010``
     - Copy pace
   * - ``0x028C``
     - ``REP_REQ``
     - WO
     - ``0x0000_0000``
     - Software repair request
   * - ``0x0290``
     - ``REP_STATUS``
     - RO
     - ``0x0000_0000``
     - Busy, state, FIFO count
   * - ``0x0294``
     - ``REP_CURRENT``
     - RO
     - ``0x0000_0000``
     - Repair in progress
   * - ``0x0298``
     - ``REP_RESULT``
     - RO
     - ``0x0000_0000``
     - Last finished or refused request
   * - ``0x029C``
     - ``REP_CAND_ROW``
     - RO
     - ``0x0000_0000``
     - Last candidate row
   * - ``0x02A0``
     - ``REP_CAND_BANK``
     - RO
     - ``0x0000_0000``
     - Last candidate bank
   * - ``0x02A4``
     - ``REP_DEV_FAIL``
     - RO
     - ``0x0000_0000``
     - Failed devices
   * - ``0x02A8``
     - ``REP_SPARE``
     - RWE
     - ``0x0000_0000``
     - Spared bank of each rank
   * - ``0x02AC``
     - ``PPR_RES``
     - RW
     - ``0x0000_0000``
     - PPR resources per bank group
   * - ``0x02B0``
     - ``PPR_CFG``
     - RWR
     - ``0x0000_0000``
     - Number of PPR steps
   * - ``0x02B4``
     - ``PPR_LEN``
     - RO
     - ``0x0000_0000``
     - Length of the PPR sequence
   * - ``0x02B8``
     - ``REP_DROPS``
     - RO
     - ``0x0000_0000``
     - Dropped repair requests
   * - ``0x0300``
     - ``INIT_CFG``
     - RWI
     - ``0x0000_0000``
     - Number of init steps
   * - ``0x0400`` + 8s, s = 0 to 31
     - ``INIT_STEPs`` word 0
     - RWI
     - ``0x0000_0000``
     - Command, ranks, payload
   * - ``0x0404`` + 8s
     - ``INIT_STEPs`` word 1
     - RWI
     - ``0x0000_0000``
     - Wait cycles
   * - ``0x0500`` + 8s, s = 0 to 7
     - ``PPR_STEPs`` word 0
     - RWR
     - ``0x0000_0000``
     - Command and payload
   * - ``0x0504`` + 8s
     - ``PPR_STEPs`` word 1
     - RWR
     - ``0x0000_0000``
     - Wait cycles
   * - ``0x0540`` + 4w, w = 0 to 15
     - ``REP_BANK_CNT[w]``
     - RO
     - ``0x0000_0000``
     - Candidate rows of banks 8w to 8w + 7
   * - ``0x0580`` + 8e, e = 0 to 15
     - ``REP_ROW[e]`` word 0
     - RO
     - ``0x0000_0000``
     - Row table entry, location
   * - ``0x0584`` + 8e
     - ``REP_ROW[e]`` word 1
     - RO
     - ``0x0000_0000``
     - Row table entry, counts and flags
   * - ``0x0600`` + 32p + 8w
     - ``FW_BASE`` port p, window w
     - RWS
     - w = 0: ``0xC000_0000``, else 0
     - Base page and enables
   * - ``0x0604`` + 32p + 8w
     - ``FW_LIMIT`` port p, window w
     - RWS
     - w = 0: ``0x0FFF_FFFF``, else 0
     - Limit page
   * - ``0x0800`` + 16p
     - ``PORT_RD_BYTES`` port p
     - RO
     - ``0x0000_0000``
     - Bytes read
   * - ``0x0804`` + 16p
     - ``PORT_WR_BYTES`` port p
     - RO
     - ``0x0000_0000``
     - Bytes written
   * - ``0x0808`` + 16p
     - ``PORT_WORST_LAT`` port p
     - WC
     - ``0x0000_0000``
     - Worst AR to first R latency
   * - ``0x080C`` + 16p
     - ``PORT_DECERR`` port p
     - RO
     - ``0x0000_0000``
     - DECERR bursts
   * - ``0x1000`` + 4i, i = 0 to 127
     - ``BANK_ACT[i]``
     - RO
     - ``0x0000_0000``
     - Activates of bank i = {sc, rank, bg, ba}
   * - ``0x1200`` + 4i, i = 0 to 127
     - ``BANK_MIT[i]``
     - RO
     - ``0x0000_0000``
     - Mitigations of bank i

Every address not listed is unmapped. The unmapped ranges are ``0x001C`` to
``0x003C``, ``0x005C`` to ``0x007C``, ``0x00B8`` to ``0x00FC``, ``0x0108``,
``0x010C``, ``0x0148``, ``0x014C``, ``0x0168`` to ``0x017C``, ``0x018C`` to
``0x01BC``, ``0x01C8`` to ``0x01FC``, ``0x0208`` to ``0x023C``, ``0x024C``,
``0x0278``, ``0x027C``, ``0x02BC`` to ``0x02FC``, ``0x0304`` to ``0x03FC``,
``0x06C0`` to ``0x07FC``, ``0x0860`` to ``0x0FFC`` and ``0x1400`` to
``0xFFFC``.

Control, status and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``CTRL`` (0x0000, RW)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 0
     - ``ENABLE``
     - 0
     - 1 lets the arbiter grant and the schedulers issue commands.
   * - 1
     - ``INIT_START``
     - 0
     - Writing 1 starts the init sequencer. Reads 0.
   * - 2
     - ``SR_REQ``
     - 0
     - 1 requests self-refresh of every rank in use, 0 requests exit.

.. list-table:: ``STATUS`` (0x0004, RO)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 0
     - ``INIT_DONE``
     - 0
     - The init sequence has finished. Cleared by the next ``INIT_START``.
   * - 1
     - ``INIT_BUSY``
     - 0
     - The init sequencer is running.
   * - 2
     - ``PHY_READY``
     - pin
     - Value of ``phy_ready``.
   * - 3
     - ``SR_ACTIVE0``
     - 0
     - Every rank in use of subchannel 0 is in self-refresh.
   * - 4
     - ``SR_ACTIVE1``
     - 0
     - The same for subchannel 1.
   * - 5
     - ``IDLE``
     - 1
     - Both subchannels are idle: their schedulers have empty queues and no
       DRAM read in flight.
   * - 6
     - ``QOS_PENDING``
     - 0
     - A QoS commit is waiting for the next frame wrap.
   * - 13:8
     - ``FW_PENDING``
     - 0
     - Bit p: a firewall commit of port p is waiting.

``ID`` (0x0008, RO) reads ``0x534C_0100``.

``IRQ_STATUS`` (0x000C, W1C) and ``IRQ_MASK`` (0x0010, RW) share one layout.
A status bit is set by its event and cleared by writing 1 to it. If an event
and the clearing write fall in the same cycle, the bit stays set. A mask bit
of 1 enables the source. ``irq`` is ``OR(IRQ_STATUS & IRQ_MASK)`` registered,
so an event in cycle *t* sets the status bit in cycle *t+1* and raises
``irq`` in cycle *t+2*.

.. list-table:: ``IRQ_STATUS`` and ``IRQ_MASK`` bits (reset 0)
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Source
     - Set by
   * - 0
     - ``CE``
     - A correctable decode event
   * - 1
     - ``UE``
     - An uncorrectable decode event
   * - 2
     - ``MISADDR``
     - A misaddressed decode event
   * - 3
     - ``LOG_OVF``
     - An error record dropped because the log was full
   * - 4
     - ``INIT_DONE``
     - The rising edge of ``STATUS.INIT_DONE``
   * - 5
     - ``RD_UNEXP``
     - Read data with no RD outstanding, either subchannel
   * - 6
     - ``SCRUB_PASS``
     - The end of a scrub pass
   * - 7
     - ``DECERR``
     - A burst answered DECERR, any port
   * - 8
     - ``REP_ROW``
     - A row became a repair candidate
   * - 9
     - ``REP_BANK``
     - A bank became a sparing candidate
   * - 10
     - ``REP_DEV``
     - A device was marked failed in ``REP_DEV_FAIL``
   * - 11
     - ``REP_DONE``
     - A repair finished
   * - 12
     - ``REP_REFUSED``
     - A repair request was refused
   * - 13
     - ``REP_DROP``
     - A repair request was dropped with the FIFO full
   * - 14
     - ``POISON``
     - A POISON decode event

``FW_COMMIT`` (0x0014, W1S): writing 1 to bit p (p = 0 to 5) requests a
firewall commit of port p. ``QOS_COMMIT`` (0x0018, W1S): writing 1 to bit 0
requests a QoS commit. Reads return the pending flags, the same bits as
``STATUS.FW_PENDING`` and ``STATUS.QOS_PENDING``. A second request while one
is pending is merged with it, but a request written in the cycle in which the
pending commit is taken stays pending and causes one more commit.

Timing set
~~~~~~~~~~

All fields are in controller cycles (2.5 ns). The reset values are those of
a DDR5-3200 16 Gb x4 part. The meaning of each value is given in `DRAM timing
rules`_.

.. list-table:: ``TIM0`` to ``TIM6`` (0x0040 to 0x0058, RWE)
   :header-rows: 1
   :widths: 14 10 16 12 48

   * - Register
     - Bits
     - Field
     - Reset
     - Constraint
   * - ``TIM0``
     - 7:0
     - ``RCD``
     - 6
     - tRCD
   * -
     - 15:8
     - ``RP``
     - 6
     - tRP
   * -
     - 23:16
     - ``RAS``
     - 13
     - tRAS
   * -
     - 31:24
     - ``RC``
     - 19
     - tRC
   * - ``TIM1``
     - 7:0
     - ``RRD_S``
     - 2
     - tRRD_S
   * -
     - 15:8
     - ``RRD_L``
     - 2
     - tRRD_L
   * -
     - 23:16
     - ``CCD_S``
     - 2
     - tCCD_S (at least 2)
   * -
     - 31:24
     - ``CCD_L``
     - 2
     - tCCD_L
   * - ``TIM2``
     - 7:0
     - ``CCD_L_WR``
     - 8
     - tCCD_L_WR
   * -
     - 15:8
     - ``WTR_S``
     - 10
     - WR to RD, other bank group
   * -
     - 23:16
     - ``WTR_L``
     - 12
     - WR to RD, same bank group
   * -
     - 31:24
     - ``RTP``
     - 3
     - RD to PRE
   * - ``TIM3``
     - 7:0
     - ``WR``
     - 19
     - WR to PRE
   * -
     - 15:8
     - ``FAW``
     - 10
     - tFAW
   * -
     - 23:16
     - ``RTW``
     - 8
     - RD to WR
   * -
     - 31:24
     - ``RTR``
     - 3
     - Column commands to different ranks (at least 2)
   * - ``TIM4``
     - 7:0
     - ``WL``
     - 6
     - Write latency, DFI WR to first ``wrdata_en`` (at least 3)
   * -
     - 15:8
     - reserved
     - 0
     -
   * -
     - 23:16
     - ``RFCSB``
     - 52
     - tRFCsb
   * -
     - 31:24
     - ``RFMSB``
     - 52
     - tRFMsb
   * - ``TIM5``
     - 15:0
     - ``RFC1``
     - 118
     - tRFC1 (REFab, RFMab)
   * -
     - 31:16
     - ``XS``
     - 122
     - tXS
   * - ``TIM6``
     - 15:0
     - ``REFI``
     - 1560
     - tREFI (3.9 us)

Reset words: ``TIM0 = 0x130D_0606``, ``TIM1 = 0x0202_0202``, ``TIM2 =
0x030C_0A08``, ``TIM3 = 0x0308_0A13``, ``TIM4 = 0x3434_0006``, ``TIM5 =
0x007A_0076``, ``TIM6 = 0x0000_0618``.

The bank timers keep a registered copy of the timing set, which takes a
written value one cycle after the register does, in the second cycle after
the write's access cycle. No command can see the difference, because the
timing set can only be written while ``CTRL.ENABLE`` is 0, and a following
``CTRL`` write sets ``ENABLE`` from the third cycle after that access cycle at
the earliest.

Address map registers
~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``MAP_CFG`` (0x0080, RWE)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 4:0
     - ``ROW_BITS``
     - 16
     - Number of row bits in use, 0 to 18.
   * - 8
     - ``RANK_EN``
     - 1
     - 1: two ranks, 0: one rank (rank 0 only).
   * - 14:12
     - ``RESERVE``
     - 0
     - Spare reserve, the top ``2^(ROW_BITS - RESERVE)`` rows of every bank,
       1 to 5 (6 and 7 count as 5). 0: no reserve (see `Spare reserve`_).

``MAP_SEL0`` to ``MAP_SEL7`` (0x0084 to 0x00A0, RWE) hold four selects each,
in bits 5:0, 13:8, 21:16 and 29:24.

.. list-table:: Map selects
   :header-rows: 1
   :widths: 16 16 42 26

   * - Register
     - Offset
     - Selects (bits 5:0, 13:8, 21:16, 29:24)
     - Reset
   * - ``MAP_SEL0``
     - ``0x0084``
     - SC, RANK, BG0, BG1
     - ``0x0201_0D00``
   * - ``MAP_SEL1``
     - ``0x0088``
     - BG2, BA0, BA1, COL0
     - ``0x0605_0403``
   * - ``MAP_SEL2``
     - ``0x008C``
     - COL1, COL2, COL3, COL4
     - ``0x0A09_0807``
   * - ``MAP_SEL3``
     - ``0x0090``
     - COL5, COL6, ROW0, ROW1
     - ``0x0F0E_0C0B``
   * - ``MAP_SEL4``
     - ``0x0094``
     - ROW2 to ROW5
     - ``0x1312_1110``
   * - ``MAP_SEL5``
     - ``0x0098``
     - ROW6 to ROW9
     - ``0x1716_1514``
   * - ``MAP_SEL6``
     - ``0x009C``
     - ROW10 to ROW13
     - ``0x1B1A_1918``
   * - ``MAP_SEL7``
     - ``0x00A0``
     - ROW14 to ROW17
     - ``0x1F1E_1D1C``

``HASH_BG0`` to ``HASH_BG2`` (0x00A4 to 0x00AC) and ``HASH_BA0``, ``HASH_BA1``
(0x00B0, 0x00B4) are RWE with one field, ``MASK`` in bits 17:0 (a mask of row
bits), reset 0.

QoS registers
~~~~~~~~~~~~~

All QoS registers are shadows (RWS). They take effect together at the frame
wrap that follows a QoS commit (see `Arbitration and QoS`_).

.. list-table:: ``QOS_CFG`` (0x0100, RWS)
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bits
     - Field
     - Reset
     - Function
   * - 6:0
     - ``FRAME_LEN``
     - 64
     - Slots in the frame, 1 to 64. 0 and values above 64 count as 64.
   * - 14:8
     - ``BE_RD_CAP``
     - 48
     - Largest number of best-effort reads (best-effort ports and the
       scrubber) in one read queue.
   * - 23:16
     - ``SCRUB_WEIGHT``
     - 1
     - Round-robin weight of the scrubber.
   * - 31:24
     - ``COPY_WEIGHT``
     - 0
     - Round-robin weight of the copy engine (0 counts as 1).

``QOS_CLASS`` (0x0104, RWS) has one field, ``STREAM`` in bits 5:0. Bit p = 1
makes port p streaming class, 0 best-effort. Reset ``0x0F`` (ports 0 to 3
streaming).

``QOS_SLOT0`` to ``QOS_SLOT7`` (0x0110 to 0x012C, RWS) hold the 64 slot owners,
4 bits each. Slot *s* is in ``QOS_SLOT[s/8]`` bits ``[4(s%8)+3 : 4(s%8)]``.
Owner codes are 0 free, 1 to 6 port 0 to 5 (a streaming slot), and 7
mitigation. Codes 8 to 15 are stored and act as free slots. Every slot
register resets to ``0x0070_4321``, so the reset frame repeats the pattern
port 0, port 1, port 2, port 3, free, mitigation, free, free eight times.

.. list-table:: ``QOS_PORT0`` to ``QOS_PORT5`` (0x0130 + 4p, RWS)
   :header-rows: 1
   :widths: 10 16 10 64

   * - Bits
     - Field
     - Reset
     - Function
   * - 7:0
     - ``WEIGHT``
     - 1
     - Round-robin weight. 0 means served only when no eligible requester has
       a non-zero weight.
   * - 14:8
     - ``RQ_LIMIT``
     - 64
     - Largest number of this port's entries in the read queues of both
       subchannels together. See `Bandwidth shares`_ for how to choose it.
   * - 21:16
     - ``WQ_LIMIT``
     - 32
     - Largest number of this port's entries in the write queues of both
       subchannels together. See `Bandwidth shares`_.
   * - 26:24
     - ``RQ_GUAR``
     - 2
     - Read queue entries kept for this port in each subchannel.
   * - 30:28
     - ``WQ_GUAR``
     - 2
     - Write queue entries kept for this port in each subchannel.

.. list-table:: ``QOS_BUCKET0`` to ``QOS_BUCKET5`` (0x0150 + 4p, RWS)
   :header-rows: 1
   :widths: 10 16 10 64

   * - Bits
     - Field
     - Reset
     - Function
   * - 8:0
     - ``RATE``
     - 256
     - Tokens added per cycle, in 1/256 line. 256 never limits, 0 stops the
       port.
   * - 23:16
     - ``BURST``
     - 16
     - Bucket size in lines. 0 counts as 1.

Scheduler registers
~~~~~~~~~~~~~~~~~~~

All three are RW and act from the next cycle in both subchannels. Ages count
cycles since the entry was inserted into its queue. An age cap is compared
with the ages from the next cycle, so an entry already at or past a newly
written cap is past it (urgent, for a streaming read) from the second cycle
after the write, and an entry that is past its cap stays so when the cap is
raised.

.. list-table:: ``SCHED_CFG0`` to ``SCHED_CFG2`` (0x0180 to 0x0188, RW)
   :header-rows: 1
   :widths: 14 10 18 10 48

   * - Register
     - Bits
     - Field
     - Reset
     - Function
   * - ``SCHED_CFG0``
     - 5:0
     - ``WR_HIGH``
     - 24
     - Issuable writes that start a drain
   * -
     - 13:8
     - ``WR_LOW``
     - 8
     - Issuable writes at or below which a drain ends
   * -
     - 21:16
     - ``WR_MIN_BURST``
     - 4
     - WRs a drain issues before a best-effort read past ``BE_CAP`` can end it
   * - ``SCHED_CFG1``
     - 11:0
     - ``STREAM_CAP``
     - 15
     - Age cap of streaming-class reads (see `Streaming latency`_)
   * -
     - 27:16
     - ``BE_CAP``
     - 400
     - Age cap of best-effort reads
   * - ``SCHED_CFG2``
     - 11:0
     - ``WR_CAP``
     - 1000
     - Age cap of writes, which starts a drain

Refresh and row-hammer registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``REF_CFG`` (0x01C0, RW) and ``REF_WINDOW`` (0x01C4, RW)
   :header-rows: 1
   :widths: 16 10 16 10 48

   * - Register
     - Bits
     - Field
     - Reset
     - Function
   * - ``REF_CFG``
     - 0
     - ``EN``
     - 1
     - Refresh enable
   * -
     - 1
     - ``SB_MODE``
     - 1
     - 1: same-bank refresh inside frames, 0: all-bank refresh only
   * -
     - 7:4
     - ``DEBIT_CAP``
     - 4
     - Debit at which refresh is forced
   * -
     - 11:8
     - ``PULLIN``
     - 4
     - Refreshes that may be pulled in (debit floor is ``-PULLIN``)
   * - ``REF_WINDOW``
     - 15:0
     - ``LEN``
     - 2000
     - Length of the refresh window after a ``frame_sync`` edge, cycles

.. list-table:: ``RH_CFG0`` (0x0200, RW) and ``RH_CFG1`` (0x0204, RW)
   :header-rows: 1
   :widths: 14 10 18 10 48

   * - Register
     - Bits
     - Field
     - Reset
     - Function
   * - ``RH_CFG0``
     - 0
     - ``EN``
     - 1
     - Row-hammer control enable
   * -
     - 13:4
     - ``RAA_IMT``
     - 32
     - Activation count that requests an RFMsb. The request follows a new
       value three cycles after the register does.
   * -
     - 25:16
     - ``RAA_MMT``
     - 96
     - Activation count that holds ACTs and forces the RFMsb. The hold
       follows a new value two cycles and the request three cycles after the
       register does.
   * - ``RH_CFG1``
     - 15:0
     - ``MG_THRESH``
     - 1024
     - Tracker count that triggers a victim refresh (M)
   * -
     - 31:16
     - ``REFW_MULT``
     - 8192
     - Tracker clear interval in units of ``TIM6.REFI`` (tREFW)

Reliability registers
~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``RAS_CFG`` (0x0240, RW)
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bits
     - Field
     - Reset
     - Function
   * - 0
     - ``RETRY_EN``
     - 1
     - Re-read once on an uncorrectable or misaddressed host read.
   * - 1
     - ``SCRUB_EN``
     - 0
     - Patrol scrubber on. Setting it starts a pass at the first line.
   * - 2
     - ``SCRUB_WB_EN``
     - 1
     - Write corrected scrub lines back.

``SCRUB_INTERVAL`` (0x0244, RW): bits 23:0, reset ``0x01_0000`` (65536). The
scrubber offers its next read this many cycles after its previous read was
granted (0 counts as 1).

``SCRUB_WB_DROPS``, ``ERR_CNT_CE``, ``ERR_CNT_UE``, ``ERR_CNT_MISADDR``,
``RD_UNEXP_CNT`` (0x0248 to 0x025C, RO) and ``ERR_CNT_POISON`` (0x0274, RO)
are 32-bit event counters that wrap. They count dropped scrub write-backs,
decode events of each type, and cycles of read data with no RD outstanding.

.. list-table:: Error log registers
   :header-rows: 1
   :widths: 22 10 16 10 42

   * - Register
     - Bits
     - Field
     - Access
     - Function
   * - ``ERRLOG_STATUS``
     - 3:0
     - ``COUNT``
     - read
     - Records in the log, 0 to 8. Writes are accepted and ignored.
   * -
     - 8
     - ``OVF``
     - W1C
     - A record was dropped because the log was full
   * - ``ERRLOG_INFO``
     - 2:0
     - ``TYPE``
     - RO
     - 1 CE, 2 UE, 3 MISADDR, 4 POISON
   * -
     - 6:4
     - ``PORT``
     - RO
     - Requester, 0 to 5 for a port, 6 for the scrubber, 7 for the copy
       engine
   * -
     - 8
     - ``SC``
     - RO
     - Subchannel
   * -
     - 9
     - ``RETRY``
     - RO
     - The event came from the retry decode
   * - ``ERRLOG_ADDR``
     - 30:0
     - ``FOLD``
     - RO
     - Fold address ``{rank, bg, ba, row, col}`` of the line
   * - ``ERRLOG_SYND``
     - 31:0
     - ``SYND``
     - RO
     - Syndrome word (see `Syndrome word`_)
   * - ``ERRLOG_POP``
     - 0
     - ``POP``
     - WO
     - Writing 1 removes the head record (no effect when empty)

Repair registers
~~~~~~~~~~~~~~~~

The repair requests, candidates, results and the row table use one
location word.

.. list-table:: Location word
   :header-rows: 1
   :widths: 10 14 76

   * - Bits
     - Field
     - Function
   * - 17:0
     - ``ROW``
     - Row (0 for a bank)
   * - 19:18
     - ``BA``
     - Bank
   * - 22:20
     - ``BG``
     - Bank group
   * - 23
     - ``RANK``
     - Rank
   * - 24
     - ``SC``
     - Subchannel
   * - 25
     - ``KIND``
     - 0 PPR of the row, 1 sparing of the bank
   * - 26
     - ``AUTO``
     - Read only. The automatic policy made the request.
   * - 30:27
     - ``OUTCOME``
     - Read only, in ``REP_RESULT``. The outcome code (see `Requests`_).
   * - 31
     - ``VALID``
     - Read only. The word holds a location.

.. list-table:: ``REP_CFG`` (0x0280, RW)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 0
     - ``PPR_EN``
     - 0
     - Candidate rows make PPR requests.
   * - 1
     - ``SPARE_EN``
     - 0
     - Candidate banks make sparing requests.

.. list-table:: ``REP_THRESH`` (0x0284, RW)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 7:0
     - ``PPR``
     - 16
     - CEs that make a row a candidate (0 counts as 1).
   * - 11:8
     - ``BANK``
     - 4
     - Candidate rows that make a bank a candidate (0 counts as 1).
   * - 19:16
     - ``DEV``
     - 8
     - A device with CEs in more banks than this has failed (0 counts as 1).

``REP_PACE`` (0x0288, RW) has one field, ``PACE`` in bits 15:0, reset 16. The
next copy read is offered ``PACE + 1`` cycles after the grant of the previous
one at the earliest (0 counts as 1).

``REP_REQ`` (0x028C, WO): a write pushes a request with the written location
word and ``KIND`` (bytes whose strobe is 0 count as 0), whatever the value.

.. list-table:: ``REP_STATUS`` (0x0290, RO)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 0
     - ``BUSY``
     - 0
     - A repair is in progress.
   * - 6:4
     - ``STATE``
     - 0
     - 0 idle, 1 ``COPY_IN``, 2 ``WAIT_WINDOW``, 3 ``QUIESCE``, 4
       ``SEQUENCE``, 5 ``COPY_OUT``, 6 bank copy.
   * - 10:8
     - ``FIFO``
     - 0
     - Requests in the FIFO, 0 to 4.

``REP_CURRENT`` (0x0294, RO) holds the location word of the repair in
progress, with ``VALID`` set while ``BUSY`` is 1, and reads 0 while ``BUSY``
is 0. ``REP_RESULT`` (0x0298, RO) holds that of the last request that
finished or was refused, with its ``OUTCOME``. ``REP_CAND_ROW`` (0x029C, RO)
and ``REP_CAND_BANK`` (0x02A0, RO)
hold the last candidate row and bank, with ``VALID`` 1 and ``AUTO`` 0 in both,
``KIND`` 0 in ``REP_CAND_ROW``, and ``KIND`` 1 with ``ROW`` 0 in
``REP_CAND_BANK``. All four reset to 0.

``REP_DEV_FAIL`` (0x02A4, RO, reset 0): bit d (d = 0 to 9) is device d of
subchannel 0, and bit 16 + d device d of subchannel 1.

``REP_SPARE`` (0x02A8, RWE, reset 0) has one byte per (subchannel, rank),
byte ``2 sc + rank``, with ``BANK`` (bits 4:0, the bank ``4 bg + ba``) and
``VALID`` (bit 7, the bank is spared). A bank sparing sets its byte. A write,
while ``CTRL.ENABLE`` is 0, sets the bytes written at once, with no copy. It is
meant for the restore after a reset, and a write while ``REP_STATUS.BUSY`` is
1 gives undefined results, because the repair in progress relies on the
redirects that it found.

``PPR_RES`` (0x02AC, RW, reset 0): bit ``16 sc + 8 rank + bg`` is 1 while the
bank group has a PPR resource left. Software writes it from the device's
data, and each PPR sequence clears the bit it uses when it starts. A bit that
a sequence clears in the cycle of a write to ``PPR_RES`` stays cleared.

``PPR_CFG`` (0x02B0) has one field, ``STEPS`` in bits 3:0, reset 0: the
number of table steps, 0 to 8 (more counts as 8). ``PPR_CFG`` and the PPR
table are refused while ``REP_STATUS.BUSY`` is 1.

.. list-table:: PPR table, step s at 0x0500 + 8s (s = 0 to 7, reset 0)
   :header-rows: 1
   :widths: 14 10 14 62

   * - Word
     - Bits
     - Field
     - Function
   * - 0
     - 3:0
     - ``CMD``
     - Command code as in the init table: 1 ACT, 4 PRE, 7 MRW. Any other
       code is a wait.
   * - 0
     - 31:16
     - ``PAYLOAD``
     - MRW payload.
   * - 1
     - 31:0
     - ``WAIT``
     - Cycles after the command (``WAIT + 1`` for a wait step).

``PPR_LEN`` (0x02B4, RO, reset 0) is the sum of ``WAIT + 1`` over the steps
in use, saturating at ``0xFFFF_FFFF`` (see `PPR`_ for when it follows a
write). ``REP_DROPS`` (0x02B8, RO, reset 0) counts the requests dropped with
the FIFO full, 32 bits, and wraps.

``REP_BANK_CNT`` (0x0540 + 4w, w = 0 to 15, RO, reset 0) holds the candidate
row counts of banks ``8w`` to ``8w + 7``, bank ``8w + i`` in bits ``4i + 3``
to ``4i``, where the bank index is ``{sc, rank, bg, ba}``.

``REP_ROW`` (0x0580 + 8e, e = 0 to 15, RO, reset 0) shows entry e of the row
table. Word 0 is its location word (``KIND`` 0, ``VALID`` while the entry is
in use). Word 1 has ``COUNT`` (7:0, the CEs), ``DEV`` (11:8, the device of
the last CE), ``DEV_VALID`` (12, a CE was seen), ``UE`` (13, a final UE or
MISADDR was seen) and ``CAND`` (14, the row is a candidate).

Init sequencer registers
~~~~~~~~~~~~~~~~~~~~~~~~

``INIT_CFG`` (0x0300, RWI): ``STEPS`` in bits 5:0, reset 0, the number of
table steps to run, 0 to 32. Values above 32 count as 32.

.. list-table:: ``INIT_STEPs`` (0x0400 + 8s word 0, 0x0404 + 8s word 1, RWI)
   :header-rows: 1
   :widths: 12 10 18 10 50

   * - Word
     - Bits
     - Field
     - Reset
     - Function
   * - 0
     - 3:0
     - ``CMD``
     - 0
     - Command code (0 NOP drives nothing)
   * - 0
     - 5:4
     - ``RANK_MASK``
     - 0
     - Driven on ``cs``, both bits may be set
   * - 0
     - 8
     - ``AB``
     - 0
     - Driven on ``ab`` of a PRE, REF or RFM
   * - 0
     - 31:16
     - ``PAYLOAD``
     - 0
     - Driven on ``payload`` of an MRW or MPC
   * - 1
     - 15:0
     - ``WAIT``
     - 0
     - Cycles to wait after the command

Firewall registers
~~~~~~~~~~~~~~~~~~

Window w (0 to 3) of port p (0 to 5) has ``FW_BASE`` at ``0x0600 + 0x20 p +
8 w`` and ``FW_LIMIT`` 4 bytes above it. Both are shadows (RWS) committed
through ``FW_COMMIT``.

.. list-table:: ``FW_BASE`` and ``FW_LIMIT``
   :header-rows: 1
   :widths: 16 10 14 60

   * - Register
     - Bits
     - Field
     - Function
   * - ``FW_BASE``
     - 27:0
     - ``PAGE``
     - First page of the window (address bits 39:12)
   * -
     - 30
     - ``WE``
     - Window admits writes
   * -
     - 31
     - ``RE``
     - Window admits reads
   * - ``FW_LIMIT``
     - 27:0
     - ``PAGE``
     - Last page of the window, inclusive

Window 0 of every port resets to the whole 40-bit space with both enables set
(``FW_BASE = 0xC000_0000``, ``FW_LIMIT = 0x0FFF_FFFF``), and windows 1 to 3
reset to 0 (disabled). The working sets reset to the same values, so after
reset every in-range address is legal on every port.

Counter registers
~~~~~~~~~~~~~~~~~

Port p has ``PORT_RD_BYTES`` at ``0x0800 + 16 p``, ``PORT_WR_BYTES`` at
``+4``, ``PORT_WORST_LAT`` at ``+8`` (bits 15:0, WC) and ``PORT_DECERR`` at
``+12``. Their meaning is given in `Port counters`_.

``BANK_ACT[i]`` at ``0x1000 + 4 i`` and ``BANK_MIT[i]`` at ``0x1200 + 4 i``
(RO, 32 bits, wrap) belong to bank i, where ``i = {sc, rank, bg, ba}`` (bit 6
is the subchannel). ``BANK_ACT`` counts every ACT issued to the bank, victim
ACTs included, and a read returns the count of every ACT that appeared on the
DFI before the read's setup cycle. ACTs of init steps are not counted.
``BANK_MIT`` counts every RFM command that covers the bank and every victim
refresh whose aggressor row is in the bank.

Arbitration and QoS
-------------------

Requesters and grants
~~~~~~~~~~~~~~~~~~~~~

The arbiter has eight requesters: the six ports (each offers one mapped line
request at a time, in its own order), the patrol scrubber (requester 6) and
the copy engine of `Repair and sparing`_ (requester 7).
It grants at most one line per cycle for the whole channel, and only while
``CTRL.ENABLE`` is 1. A grant decided in cycle *t* inserts the line into the
read or write queue of its subchannel in cycle *t+1*. A granted write line
moves its whole 512-bit data into the write-data buffer in that cycle.

Slot frame
~~~~~~~~~~

The arbiter walks a frame of ``FRAME_LEN`` slots from the slot table. At the
current slot:

1. if the owner is a streaming port (codes 1 to 6) and it is eligible, it is
   granted (a slot owned by a port of best-effort class counts as free);
2. if the owner is mitigation (code 7) and a mitigation charge is pending, the
   charge consumes the slot and nothing is granted in that cycle (pending
   charges are counted up to 255, and further charges are lost);
3. otherwise the grant goes by weighted round robin over the eligible
   best-effort requesters. These are the best-effort ports, the streaming
   ports with their own weights, the scrubber with ``SCRUB_WEIGHT`` and the
   copy engine with ``COPY_WEIGHT``.

A slot is consumed by one grant or one charge, and the slot pointer then
advances and wraps after slot ``FRAME_LEN - 1``. With no eligible requester
and no charge the pointer stays where it is, except while a QoS commit is
pending. Then it advances every cycle, so the frame always wraps and the
commit lands. The frame therefore advances per admitted line, not per cycle.
It also advances in a cycle in which the round robin holds its round (see
`Weighted round robin`_).

Weighted round robin
~~~~~~~~~~~~~~~~~~~~

Each requester has a credit that is loaded with its weight. A round-robin
grant spends one credit of the requester granted. The grant goes round robin
among the eligible requesters that have credit. When no eligible requester
has credit, the round ends and every credit is reloaded with its weight plus
what is left of it, at most two weights more, so a credit never exceeds three
times its weight. A requester that could not use its credit in one round, for
example because it had no request up when the round ended, gets it back in the
next. A QoS commit loads every credit with the new weight. A requester with
weight 0 is served only when no eligible requester has a non-zero weight.

A round is held open while a port that still has credit and a bucket level of
at least 256 waits for its own requests. That is the case in either of these:

* its entries in the read queues of both subchannels are at ``RQ_LIMIT``, or
  those in the write queues at ``WQ_LIMIT``, with at least one entry
  outstanding, whether or not the port has a request up;
* the port was eligible in one of the last 8 cycles, which covers the short
  gaps between the requests of a port whose bursts are single lines.

While the round is held, the round robin grants nothing, so the ports that
have spent their credit wait. Slot owners and mitigation charges still take
their slots, and a slot that the round robin would have granted goes by
unused, so that the slot pointer keeps moving and the streaming slots keep
their pace. The round goes on as soon as the port is eligible again, and it
ends after at most 1023 cycles of waiting in a row, so that a port that never
gets its entries back cannot stop the others. A port that waits only for room
in a queue holds a round for no longer than those 8 cycles, and one that
waits for its bucket holds none. No round is held while a port of streaming class is eligible, so that
a streaming read never waits for a held round. The hold has no effect on
refresh or on any other maintenance, which the arbiter does not see.

A requester that is eligible and has credit is never held. It is granted
within 7 successive cycles in which the round robin decides (one for each
requester), because every other grant in between goes to a requester that
lies between it and the last one granted in round-robin order.

Token buckets
~~~~~~~~~~~~~

Each port has a bucket level in 1/256 line. Every cycle it gains ``RATE``, up
to ``BURST x 256`` (``BURST`` 0 counts as 1). A grant needs a level of at least
256 and takes 256 from it. ``RATE = 256`` never limits, and ``RATE = 0`` stops
the port once its level is below 256. Every bucket is full after reset. The
scrubber has no bucket.

Eligibility
~~~~~~~~~~~

A port is eligible in a cycle when all of these hold:

* its request is valid (the subchannel is the one its line maps to);
* its bucket level is at least 256;
* for a read, its entries in the read queues of both subchannels together
  are below its ``RQ_LIMIT``, and for a write, its entries in both write
  queues are below its ``WQ_LIMIT``;
* the target queue (read or write queue of that subchannel) has room for it.
  Room means that the free entries exceed the sum, over the other ports, of
  ``max(0, guarantee - occupancy)``, or that the port is below its own
  guarantee and there is at least one free entry;
* for a read of a best-effort port, the best-effort reads in that read queue
  are below ``BE_RD_CAP``.

The scrubber is eligible when its request is valid, the read queue has room
(free entries exceed the unused guarantees of all ports) and the best-effort
reads in that queue are below ``BE_RD_CAP``. It has no limit and no guarantee.
The copy engine is eligible under the same conditions, and it also needs
room in the write queue of the same subchannel (free entries exceed the
unused guarantees of all ports) for the entry that its grant reserves (see
`Copy engine`_).

Occupancy counts rise by one at each grant and fall by one at each entry
release reported by the scheduler. A grant or release of cycle *t* counts in
the eligibility of cycle *t + 1*. A write that coalesces into an older entry
is released at once. The scrub write-back, which the scheduler inserts on its
own, counts as a scrubber write entry.

Bandwidth shares
~~~~~~~~~~~~~~~~

When every requester is saturated and the arbiter is the bottleneck, the slot
table and the weights set each requester's share of the grants. Take a frame
of ``len`` slots (``FRAME_LEN``) with M mitigation slots that charges consume
and :math:`S_r` streaming slots of requester r. The other
:math:`F = \mathit{len} - M - \sum_r S_r` slots are granted by weighted round
robin. A slot that names a best-effort port counts as free, and so does a
mitigation slot with no charge pending. With W the sum of the weights
:math:`w_r` of the saturated requesters, requester r gets this share of the
grants:

.. math::

   \mathrm{share}_r = \frac{S_r + F\,w_r / W}{\mathit{len} - M}

When W is 0, every weight counts as 1. For example, the reset settings with
all six ports saturated, the scrubber off and no mitigation charges give
``len = 64``, M = 0, :math:`S_r = 8` for ports 0 to 3, F = 32 and W = 6. Each
streaming port then gets ``(8 + 32/6) / 64 = 0.208`` and ports 4 and 5 get
0.083 each.

When the DRAM rather than the arbiter is the bottleneck, the queues fill and
only the ports with room are eligible. A port's delivered bandwidth is then
the number of lines it keeps outstanding divided by their latency. Because a
port that waits at its limit holds each round of the round robin open (see
`Weighted round robin`_), a saturated port still gets its weight's worth of
every round when its lines take longer than those of the others, for example
a reader beside a writer whose entries leave the write queue sooner. The
others then wait, and the channel delivers less in total. The delivered
shares follow the weights and slots only if all of these hold:

* each port's ``RQ_LIMIT`` (``WQ_LIMIT`` for writers) is proportional to its
  share from the formula above;
* the ``RQ_LIMIT`` values of the best-effort ports sum to at most
  ``BE_RD_CAP``, and those of all ports to at most the read queue depth of 64
  when streaming ports read too (the ``WQ_LIMIT`` values to at most the write
  queue depth of 32);
* every guarantee is at most its port's limit;
* with writing ports, ``SCHED_CFG0.WR_HIGH`` is at most a quarter of the sum
  of their ``WQ_LIMIT`` values, such as 8 with ``WR_LOW`` 2.

Because a limit counts the port's entries in both subchannels, each saturated
port then holds its limit, and these sums keep every limit reachable even when
all of the entries fall into one queue. A port whose lines all map to one
subchannel therefore holds as many entries as a port spread over both. For
example, six best-effort ports with every slot free, weights 8, 8, 4, 4, 4, 4
and ``RQ_LIMIT`` 12, 12, 6, 6, 6, 6 (sum 48, which is ``BE_RD_CAP``) that
saturate the channel with random reads get shares of 0.25 for ports 0 and 1
and 0.125 for each of ports 2 to 5. Every delivered share must then be within
5% of its value over every window of 20,000 cycles.

When the DRAM limits both subchannels and one port's lines all map to one of
them, that subchannel holds more entries and serves each of them later. In
the example above with port 0's lines all on subchannel 0, subchannel 0 holds
12 + 18 = 30 entries and subchannel 1 holds 18. The held rounds and the
carried credit make up for this: port 0 holds each round while it waits at
its limit or between its requests, and takes back at the next round what it
missed at the end of one. The other ports then wait, and the channel delivers
less than it could.

The token buckets also give the shares, with the channel at a known load.
Software keeps the limits above, sets each
port's ``RATE`` in proportion to its share and sets ``BURST`` to 2. The sum of
the rates, divided by 256, is the channel bandwidth in lines per cycle that
the ports then get, and the subchannel of the confined port must be able to
carry its part of it. When the confined port has share s and the other ports
are spread over both subchannels, that subchannel carries (1 + s)/2 of the
total. A subchannel carries at most half a line per cycle (128 in ``RATE``
units), less the time taken by refresh and row switches, so the rates must
sum to less than 256/(1 + s) by that margin. The arbiter is then the
bottleneck and every port gets its rate. ``BURST`` 1 loses the tokens of a
cycle in which another port is granted and lowers the total, and a large
``BURST`` lets a port run ahead after an idle spell.

In the example above s = 0.25, so the rates must sum to at most 204. Random
reads that nearly all miss the open row keep the data bus of subchannel 0
busy in 98% of the cycles, which lowers the bound to about 200. ``RATE`` 48,
48, 24, 24, 24, 24 (sum 192) then gives shares within 0.5% of their values
and 0.75 lines per cycle for the channel, against 0.83 without buckets. A sum
of 200 brings port 0 down to 0.243 and a sum of 208 to 0.228. Refresh takes a
further part of each subchannel, and the sum must be lowered by that
fraction.

QoS commit
~~~~~~~~~~

Writing 1 to ``QOS_COMMIT`` bit 0 sets ``STATUS.QOS_PENDING`` from the next
cycle. The commit lands in the first cycle in which the flag is set and the
slot pointer is at the last slot of the frame. In that cycle the arbiter
copies ``QOS_CFG``, ``QOS_CLASS``, the slot table, the port registers and the
buckets from the shadows, and the flag clears. A grant in that cycle still
uses the old settings. From the next cycle the new settings apply, the
pointer is at slot 0 of the new frame, and every round-robin credit is
reloaded from the new weights. Bucket levels are kept (and cut to the new
``BURST x 256``), and queue occupancy counts are kept. Because the pointer
advances every cycle while a commit is pending, the commit lands at most
``FRAME_LEN`` cycles (of the old frame) after the write, even when no
requester is eligible or ``CTRL.ENABLE`` is 0.

Scheduling
----------

Queues
~~~~~~

Each subchannel has a 64-entry read queue, a 32-entry write queue and a
32-line write-data buffer. The scheduler issues at most one row command
(ACT, PRE, REF, RFM, SRE, SRX) and one column command (RD, WR) per cycle, on
DFI slots 0 and 1. It never issues a command that breaks the timing set.

Read entries are released when their data has been decoded (or forwarded),
so a read in flight still holds its entry. Write entries are released when
their WR has issued and no forward still needs their data.

Command choice
~~~~~~~~~~~~~~

The order in which the scheduler serves the requests of one subchannel is
free within these rules, and a testbench must not depend on more:

* Forced refresh and forced RFM go first. Maintenance runs one operation at a
  time in each subchannel, and a forced REF or RFM becomes that operation as
  soon as the one in progress has ended. From then on no column command and
  no ACT is issued to its banks, and each of them that is open is precharged
  whatever its row hits. The REF or RFM issues once
  they are closed. A read retry to one of those banks waits for it too, its
  ACT included. While the forced REF or RFM is ready to issue, no column
  command goes to any bank of its rank.
* Victim rows go after forced work, with one exception. While an urgent
  read on bank X is held by its aggressor row after the pass (see below), a
  victim row of X goes ahead of a forced REF or RFM that does not
  cover X, at most two victim rows for each forced request. A forced REFsb
  or RFMsb of other banks would otherwise take maintenance between the two
  victim rows of X and stand in front of the held read. The forced request
  waits at most for the operation in progress and two victim rows (see
  `Refresh`_ and `Refresh management`_ for its own bound).
* Among requests the priority is, from highest: a read retry, victim refresh,
  urgent reads (streaming-class reads past ``STREAM_CAP``, see below),
  best-effort reads past ``BE_CAP``, WRs during a drain, other reads, then the
  merge reads of partial writes. Within a class the oldest goes first, and
  row commands (ACT, PRE) follow the same order as column commands. A victim
  refresh, or a refresh or RFM that is not forced, issues no command while a
  retry waits for its RD, even if it has already closed some of its banks.
  There are two exceptions, because a retry can itself wait for maintenance.
  A victim row that a victim refresh has activated is always precharged. And
  while a waiting retry needs an ACT that row-hammer control holds (to an
  aggressor row until the victim refresh of its bank is done, or to a bank at
  ``RAA_MMT`` until a REF or RFM covers it), every victim refresh, refresh and
  RFM runs as if forced: it starts, blocks its banks and issues its commands,
  and the retry's RD follows.
* A retry that waits for its RD holds every other read and every write,
  except while every waiting retry is in a bank that maintenance blocks (a
  forced REF or RFM that has started, an operation that runs as if forced,
  or self-refresh) or in a bank that has
  not been ready for an ACT since a REF, RFM, SRE or SRX covering it issued
  (tRFCsb, tRFC1, tRFMsb or tXS). In those cycles the other requests are
  served by the rules of this list. The hold starts again at most two cycles
  after the retry's bank is released, and a pick made before that can still
  issue. For
  example, a retry to a bank whose forced REFsb has just been requested waits
  about ``RFCSB + RCD`` cycles after the REFsb, and reads to the banks that
  the REFsb does not cover keep issuing meanwhile. Waits for the other
  timings (``RCD``, ``RP``, a command of another rank) do not lift the hold,
  because the other requests could then delay the retry without bound.
* A PRE for a queued request is not issued to a bank that still has a queued
  row hit, unless the request that needs the PRE is a retry or is past its age
  cap. Even then it waits while an older request of its own queue hits the
  open row. For a read these are older retries, older urgent reads and older
  reads past their age cap while no urgent read waits on the bank. A retry
  waits only for older retries, and a read that its aggressor row holds
  waits for such hits whatever their age. For a write past ``WR_CAP`` they
  are older issuable writes and older partial writes ready for their merge
  read, and also older retries, older urgent reads and older reads past their
  age cap that hit the open row and can issue their RD. During a drain a read
  past its age cap also waits while an older issuable write, or an older
  partial write ready for its merge read, hits the open row, unless
  maintenance, an urgent read on the bank or a waiting retry holds that
  write. A read and a write are ordered by the cycle in which each entered
  its queue, and a write that enters in the cycle of a read's insert (a
  scrub write-back or a copy write) is the older. The hold counts the hits of two cycles before the PRE, and no
  PRE goes to a bank in the cycle after its ACT. With ``RAS`` below ``RCD``
  the PRE would otherwise close the row before the column command of the
  request that opened it, and the two requests could take turns on the bank
  for good. Of two such requests the younger always yields. Younger hits do
  not hold the PRE, because a stream of them could keep it off for as long as
  it lasts.
* While an urgent read or a retry waits for the PRE or the ACT of bank X and
  its aggressor row does not hold it, no RD is issued to X for a younger read
  or for a read that is neither urgent nor a retry. A retry is held only by
  older retries. The rule applies from the second cycle of urgency, from the
  third cycle after a read becomes a retry and from the third cycle after the
  PRE or ACT that changes the open row of X. In the same way, while a write
  past ``WR_CAP`` needs the PRE of X and can go on (no maintenance block or
  refresh wait on X, no urgent read on X, no aggressor hold of its ACT and no
  waiting retry), no WR and no merge read of a younger write is issued to X,
  from the third cycle in which the write needs the PRE. Likewise, while a
  read past its age cap needs the PRE or the ACT of X and can go on (no
  maintenance block or refresh wait on X, no urgent read on X, no aggressor
  hold of its ACT and no waiting retry), no WR, no merge read and no ACT of a
  write younger than the read is issued to X, from the third cycle in which
  the read needs the PRE or the ACT. Each such WR or merge read would restart
  tRTP or tWR and push the PRE back, and such an ACT would take the bank back
  to the write's row before the read's ACT. A command picked before the rule
  applies can still issue.
* A streaming-class read that waits for its RD becomes urgent in the cycle
  after its age reaches ``STREAM_CAP`` and stays urgent until its RD issues.
  A read matched to an open write (forwarded, or waiting for a partial
  write's merge) issues no RD and is never urgent. While an urgent read
  waits on bank X, no WR, merge RD, ACT or PRE is issued to X for a write, and
  no RD, ACT or PRE is issued to X for a read that is neither urgent nor a
  retry. A row-missing write therefore opens no row on X, and a stream of row
  hits to X cannot keep the urgent read's PRE off. These bank rules apply
  from the third cycle of urgency, so a command picked before can still
  issue in the first two. While the victim refresh of X is pending, ACTs to
  the aggressor row of X go only to urgent reads, within the count given
  under `Frequent-row tracker`_. The first of them is the pass, and each
  later one passes only while row-hammer control has handed over the victim
  refresh of another bank. No victim row of X starts while an urgent read
  waits on X, unless a retry waits or the wait of X is marked as below. Each
  victim row is a request of its own, so the second row of a pair whose
  first row was done before the urgency waits as well. Once the pass is
  used, an urgent read to the aggressor row is held again whenever no other
  bank's victim refresh is handed over, and the victim refresh of X is then
  handed over before those of other banks. In the
  cycle after the first such read is held on X (at its refused ACT, or at
  its urgency if the ACT was refused earlier), the urgent reads on X that
  are older than a held read and not held themselves are marked, and from
  then on the victim rows of X wait only for the RDs of the marked reads. A
  marked read that is later held drops its mark. The read that took the
  pass, if it still waits for its RD on the open row, and older urgent reads
  to other rows of X are marked in this way and issue their RDs before the
  victim rows close the bank. Reads that turn urgent later, and younger
  reads, do not extend the wait, because a stream of them could otherwise
  keep the held read waiting without limit. Younger urgent reads follow the
  held read in age order, and they can find both victim rows in front of
  them (see `Streaming latency`_). A victim refresh
  of another bank that row-hammer control has handed over while an urgent
  read is held after its pass is marked the same way, in the first cycle in
  which both are true, so the held read's own pair, which follows it, does
  not wait for a stream of urgent reads on that bank either. The marks of a
  bank are cleared when its victim refresh is done. The ACT of an urgent
  read goes ahead of a maintenance PRE to another bank, except while an
  urgent read waits in the banks of that maintenance operation, whose REF or
  victim row each such ACT would push back a cycle.
* While an urgent read or a retry R hits its open row outside maintenance,
  is not held by the rule above, and an RD to another rank would push back
  the earliest RD of R, no RD is issued to another rank for a read younger
  than R or for a read that is neither urgent nor a retry. A retry is held
  only by older retries. The earliest RD of R counts only the timing of its
  own rank: ``RCD``, the column spacing after the rank's own column commands
  (``CCD_S``, ``CCD_L``, ``WTR_S``, ``WTR_L``) and the ``RFCSB``, ``RFMSB``,
  ``RFC1`` or ``XS`` of a refresh or self-refresh exit covering its bank. An
  RD of another rank in cycle t holds the rank of R to cycle t + ``RTR`` - 1
  (``RTR`` taken as at least 2), so the rule applies while that earliest RD
  is no later than t + ``RTR`` - 1. It applies from the second cycle of
  urgency and from the third cycle after the ACT of R, so an RD picked
  before can still issue. Of two urgent reads on different ranks the older
  goes first. An RD that cannot delay the RD of R, for example while R
  waits for ``CCD_L``, is not held. A stream of RDs to the other rank, one
  every tCCD_S, would otherwise never leave R the ``RTR`` it needs.
* While an urgent read waits, the write queue issues nothing outside a
  drain: no merge read and no ACT or PRE for a write, to any bank. Their
  commands to other banks would otherwise fill the cycles in which the
  two-stage pick has no command of the urgent read ready (the cycle after
  each of its own commands) and push its ACT and RD back. Reads that are
  neither urgent nor retries may still use those cycles on other banks.
  ``STREAM_CAP`` 0 acts as 1, because the age counts from the cycle before
  the insert.
* A refresh or RFM that is not forced does not wait for queued row hits. Its
  only wait is for queued streaming reads to its banks (see below). Once it
  has started, no ACT and no column command is issued to its banks, and each
  of them that is open is precharged as soon as PRE is legal, whatever its
  queued row hits. Those hits then need a new ACT after the REF or RFM. While
  it is ready to issue, no column command goes to any bank of its rank, as for
  a forced one, so a column stream to the other banks of the rank cannot hold
  it off. If a streaming read to one of its banks is queued after it started,
  it releases its banks and starts again once none is queued. A refresh
  waiting this way is forced when the debit reaches ``DEBIT_CAP``, and an
  RFMsb when the bank's count reaches ``RAA_MMT``, so neither is postponed
  without bound. Waiting for row hits would keep the single maintenance
  operation of the subchannel busy, and a forced REFsb or RFMsb in front of a
  streaming read could then queue behind it, which the worst case under
  `Streaming latency`_ does not count.
* Writes are batched into drains. A write is issuable unless it is held by an
  older read to its line or is a partial write still waiting for its merge,
  and a read is pending while it has an RD still to issue, a retry included.
  A drain has work when some issuable write, or some partial write that can
  issue its merge read (its own merge read is not in flight and every older
  write to its line has issued its WR), can go on. Such a write cannot go on
  while its bank is blocked by maintenance (a REF, RFM or victim refresh that
  has started, or self-refresh), while the bank is within tRFCsb, tRFC1,
  tRFMsb or tXS of a REF, RFM, SRE or SRX covering it, while an urgent read
  waits on the bank, while it needs a PRE of a bank with a queued read hit
  and is not older than ``WR_CAP``, or while an older request holds it by the
  rules above: an older write past ``WR_CAP`` or an older read past its age
  cap that needs the PRE (or, for the read, the ACT) of its bank, or, for a
  write past ``WR_CAP`` that needs the PRE, an older read's hit. A drain whose
  remaining writes are all held this way therefore ends. A write that waits on an ACT, WR or PRE
  timing can go on.
* A drain starts only when it has work. With no urgent read waiting it
  starts when no read is pending, or when the issuable writes reach
  ``WR_HIGH`` and no read past its age cap is pending. It also starts when a
  write is older than ``WR_CAP``, but not while a streaming-class read that
  was waiting when the previous drain ended still has its RD to issue, not
  while a best-effort read past ``BE_CAP`` that was waiting when the previous
  drain ended still has its RD to issue, and not while an urgent read waits.
  A starved write lifts the last two conditions, and a write past ``WR_CAP``
  that is older than such a best-effort read and on its bank lifts the one of
  that read, because the older write goes first. A write is
  starved when some write has been older than ``WR_CAP`` and no WR has issued
  for a further ``WR_CAP`` cycles. Under a steady write load writes pass ``WR_CAP`` all
  the time, and drains would otherwise follow each other with only a read or
  two between them.
* During a drain the scheduler issues WRs, retries, maintenance, the reads
  that hold queued writes and the merge reads of partial writes (with their
  row commands), and other reads wait. A drain ends at the third cycle of
  urgency of a waiting urgent read, whatever number of WRs it has issued, and
  a WR picked before can still issue in the first two. While a write is
  starved, the drain ends on an urgent read only once it has issued a WR. It also ends in the cycle after
  it has no work left, when a best-effort read past ``BE_CAP`` is waiting and
  the drain has issued at least ``WR_MIN_BURST`` WRs, or when the issuable
  writes fall to ``WR_LOW`` or below while a read is pending and no write is
  older than ``WR_CAP``.

These rules bound an urgent read as shown under `Streaming latency`_. Within
a class, and between urgent reads and retries, a request is held only by
requests that go before it, so none waits for a younger one. A best-effort
read past ``BE_CAP`` outranks everything but retries, maintenance and urgent
reads, and every drain issues at least ``WR_MIN_BURST`` WRs (or all it can)
before such a read ends it. Urgent reads hold a best-effort read in two ways
only: on their own bank for as long as one of them waits there, and on
another rank in the cycles in which its RD would push back the earliest RD
of an urgent read. A best-effort read therefore has no bound while urgent
reads wait on its bank without a break, or while urgent RDs on the other
rank follow each other closer than ``RTR`` apart, and streams of urgent
reads that a bank cannot serve as fast as they arrive build both. The same
holds for a write to the bank of such a stream, whose commands wait for the
urgent reads as well. A best-effort read to an aggressor row has no bound
either. It waits for its victim refresh, and row-hammer control hands the
victim refreshes over one at a time, so one whose victim row waits for an
urgent stream on its own bank keeps the others waiting.

A steady stream of writes to the open row of a best-effort read's bank holds
the read only by the writes older than it, of which there are at most the 32
entries of the write queue. Once the read is past ``BE_CAP``, a drain in
progress ends after ``WR_MIN_BURST`` WRs, and a drain starts again before the
read's RD only for a starved write or for an older write past ``WR_CAP`` on
its bank. Inside a drain, the older writes' hits hold its PRE, and younger
writes give no WR and no ACT to its bank from the third cycle in which it
needs its PRE or ACT. For example, with ``BE_CAP`` 100, ``WR_CAP`` 64 and a
port keeping 16 writes to one row of bank X outstanding, a read of another
row of X passes its cap, the writes queued before it are written one every
``CCD_L_WR``, the PRE follows once the last one's write recovery has passed,
and the read is answered while the writes go on, with no write accepted
after it written before it.

A
write older than ``WR_CAP`` starts a drain as soon as no urgent read waits and
the streaming reads left over from the previous drain have issued, and the low
watermark does not end that drain. If urgent reads keep cutting drains before
their first WR, the write becomes starved after another ``WR_CAP`` cycles and
the next drain issues a WR whatever the urgent reads. While writes are past
``WR_CAP``, a WR therefore issues at least once in every ``WR_CAP`` cycles
plus one drain start. A partial write waiting for its merge counts
as work, so the drain issues its merge read first and then its WR. Without
that, an aged partial write with no issuable write beside it would start no
drain, and a steady stream of reads to another row of its bank could keep its
merge read waiting for good.

A drain whose writes cannot go on ends at once instead of holding the reads.
For example, with every issuable write in the banks of a started REFsb, the
drain ends in the cycle after the REFsb blocks them, the reads to the other
banks issue, and a drain starts again once the REFsb has issued and tRFCsb
has passed.

Partial writes
~~~~~~~~~~~~~~

A partial write is completed by a read-modify-write. The scheduler issues an
RD of the line (never while an older write to the same line has not yet issued
its WR), merges the decoded line under the write's byte mask, and writes the
full line back with fresh check symbols. A merge read is not retried, and it
produces one decode event like any read. If it decodes uncorrectable or
misaddressed and the merge takes at least one byte from the DRAM, the entry is
poisoned. It is then written with the poison pattern, and every read of the
line answers SLVERR until a full line is written over it. An entry whose
coalesced masks cover the whole line by the time the merge read decodes takes
nothing from the DRAM and is not poisoned.

Same-line outcomes
~~~~~~~~~~~~~~~~~~

The table gives the outcome for every pair of requests that can meet on one
line. A line always maps to one subchannel, and "older" means admitted
earlier. A write "open" is a write entry whose WR has not yet issued. Only
open writes are matched by a new read, take a coalescing write or make a scrub
write-back drop. An entry whose WR has issued stays only for the forwards
already matched to it. Only reads that go to the DRAM hold younger writes,
scrub reads included.

.. list-table:: Requests that meet on one line
   :header-rows: 1
   :widths: 22 22 56

   * - Older request
     - Younger request
     - Outcome
   * - Read
     - Read
     - Both are served, each from the DRAM or by forwarding as below. The
       order between them is free, and both return the same data because no
       write lies between them.
   * - Full-line write, open
     - Read
     - The read is forwarded from the youngest open write to the line, from
       the write-data buffer. It is never sent to the DRAM, returns that
       write's data with OKAY, and its entry is released at the forward.
   * - Write whose WR has issued
     - Read
     - The read is sent to the DRAM. The WR is ahead of the RD on the DFI, so
       the read returns the write's data.
   * - Partial write, open
     - Read
     - The read waits until the write has merged, then is forwarded the
       merged line. If the merge was uncorrectable the read gets SLVERR.
   * - Read to the DRAM
     - Full or partial write
     - The write's WR is held until the read's final decode (the retry's
       decode, if it is retried), so the read gets the old data. A partial
       write's merge read may issue meanwhile and reads the same old line.
   * - Read forwarded from write W
     - Write
     - The read does not hold the write. The write cannot coalesce into W,
       because a read is matched to W, so it takes a new entry behind W.
   * - Write, open, no read matched to it
     - Write
     - Coalesced. The younger write's bytes are merged into the older entry
       (its bytes win) and the union mask is kept. The younger write takes no
       entry. If the union mask is full, the entry becomes a full-line write,
       a merge read in flight is ignored, and the poison bit clears.
   * - Write, WR issued or a read matched to it
     - Write
     - Not coalesced. The younger write takes a new entry, and WRs to one line
       issue in admission order.
   * - Partial write
     - Partial write
     - Coalesced as above when allowed. Otherwise the younger write's merge
       read waits until the older write's WR has issued, so it merges over the
       older write's data and no write is lost.
   * - Full-line write with a matched read
     - Partial write
     - The same rule. The partial write's merge read waits for the older WR,
       then merges over it.
   * - Scrub read
     - Host write
     - The write is held until the scrub read has decoded. If the scrub
       decode is correctable, its write-back is dropped because an open write
       to the line is queued, and ``SCRUB_WB_DROPS`` counts it. The line ends
       with the host data.
   * - Scrub write-back
     - Host write
     - The write-back waits for a cycle without a write insert (see `Patrol
       scrubber`_). A host write to the line inserted while it waits drops it,
       and one inserted after it coalesces into it or lands behind it. Either
       way the line ends with the host data.
   * - Host write, open
     - Scrub read
     - The scrub read completes without reading the DRAM and causes no
       write-back. The host write rewrites the line with fresh check symbols.
   * - Read with a bad first decode
     - Write
     - The retry has top priority (see `Command choice`_) and returns into
       the same return slot. The write stays held until the retry has
       decoded, so the retry reads the same old data. The read returns that data (corrected if
       needed) or SLVERR, and the write lands afterwards.
   * - Poisoned write entry
     - Read
     - The read is forwarded and gets SLVERR on every beat of the line. No
       decode takes place, so there is no error event or log record.
   * - Requests of two ports in one cycle
     - (same line)
     - The arbiter grants one per cycle, so one of them is admitted first. Which
       one is decided by the slot table and the round-robin state and is free
       for the testbench. The rows above then apply in that order.

Outcomes on one bank or resource
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Requests that meet on one bank or resource
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Outcome
   * - Requests of two ports to one bank
     - The order is free, subject to the priority rules and the age caps.
       Each port still gets its R beats in its own AR order.
   * - Postponable refresh against a queued streaming read
     - A refresh that is not forced waits while a streaming read to one of its
       banks is queued. Once it starts, it closes its banks whatever their
       queued row hits, which then need a new ACT after it.
   * - Forced refresh against a queued streaming read
     - The refresh goes first. From the cycle it becomes the maintenance
       operation, no ACT and no column command is issued to its banks. They
       are precharged as soon as PRE is legal and the REF issues. The read
       then waits for tRFCsb (or tRFC1), then for its ACT. This holds for an
       urgent read whose ACT issued before the refresh started, too: its row
       is closed and it needs a new ACT.
   * - RFM against row hits
     - An RFMsb that is not forced waits while a streaming read to one of its
       banks is queued. Once it starts, it closes its banks whatever their
       queued row hits. When a bank's activation count reaches ``RAA_MMT``, ACTs to
       it are held and the RFMsb is forced, which stops column commands to its
       banks as for a forced refresh. The remaining hits then need a new ACT
       after tRFMsb.
   * - RFMsb against a REFsb of the same banks
     - They are serialized. A REFsb that is due is issued before a pending
       RFMsb, and the activation counts are checked again after it, because a
       REFsb lowers them. Before an RFMsb starts, if the REFsb of that bank
       group could become forced before the RFMsb ends, the REFsb is issued
       first in its place.
   * - Forced refresh of one rank against a postponable refresh of the other
     - The forced refresh goes first. The postponable one is asked for again
       after it.
   * - ``CTRL.SR_REQ`` set while a refresh of the rank is pending
     - A refresh that is already forced issues first, then the SRE. A
       postponable refresh is dropped, because self-refresh refreshes the
       rank.
   * - Victim refresh against requests to the aggressor row
     - ACTs to the aggressor row are held until both victim rows have been
       activated and precharged, except those given to urgent streaming
       reads: the pass, then one whenever another bank's victim refresh is
       handed over, up to E = 127 in all. The read that takes the pass
       issues its RD before a victim row of its bank starts. An urgent read
       held after the pass is used asks for its bank's victim refresh, whose
       rows then go ahead of other banks' victim refreshes and of forced
       work on other banks. Requests to other rows of the bank are not
       held.
   * - Firewall commit against an arriving burst
     - The port copies its windows in a cycle in which ``arready`` and
       ``awready`` are low. A burst accepted before that cycle uses the old
       set and a burst accepted after it uses the new set. No burst is checked
       against a mixture.
   * - QoS commit against saturation
     - Under saturation a slot is consumed every cycle and the commit lands
       at the next wrap. With no eligible requester (for example ``RATE`` 0
       on the only active port) the pointer still advances every cycle while
       the commit is pending, so the commit lands within ``FRAME_LEN`` cycles.
   * - Two subchannels returning lines for one port in one cycle
     - The return crossbar takes one line per port per cycle and alternates
       priority between the subchannels. The other line waits one cycle in
       its subchannel's skid register. No line is lost.
   * - Shadow write in the cycle of a commit
     - The commit copies the values of the cycle before, so the write is not
       part of that commit. It takes effect at the next commit.
   * - Two decode events in one cycle (both subchannels)
     - Both are counted and both are logged, subchannel 0 first.
   * - Host or scrub request against a copy of its line
     - See `Copy window`_. The request waits during the lock and is
       otherwise served at the source before the copy read and at the
       destination after the copy write's insertion.
   * - Two repairs of one rank or one bank group
     - One repair runs at a time, in FIFO order, and a request waits in the
       FIFO until the one before it has finished or was refused. A PPR clears
       its bank group's ``PPR_RES`` bit when its sequence starts, so a later
       PPR of that bank group is refused with ``NO_RESOURCE`` unless software
       has set the bit again. A PPR that ends with ``DEBIT`` or is refused
       leaves the bit set. After a sparing of the rank, a PPR on it is
       refused with ``SPARED_RANK`` and a second sparing with
       ``RANK_TAKEN``.
   * - PPR against refresh, RFM and victim refresh of its rank
     - See `Refresh during repair`_. While the requests queued to the rank
       drain, its forced refresh, RFM and victim refresh go on as usual and
       its postponable refresh waits, with its SRE, to the end of the
       sequence. From the closing of its banks to the end of the sequence all
       of them wait, and they catch up by the normal rules afterwards.
   * - PPR against self-refresh of its rank
     - The PPR waits in ``QUIESCE`` while ``CTRL.SR_REQ`` holds the rank in
       self-refresh (see `Refresh during repair`_). When ``SR_REQ`` is set
       while a PPR holds the rank (from the quiesce to the end of its
       sequence), the rank's SRE is withheld until the hold ends, together
       with its postponable refresh, so the sequence goes first. The rank
       gets forced refresh meanwhile as the hold allows. The copy back then
       waits while
       the rank is in self-refresh, and ``STATUS.SR_ACTIVE`` rises only after
       that SRE.
   * - Software and automatic repair requests in one cycle
     - The software request enters the FIFO first (see `Requests`_).

DRAM timing rules
-----------------

Every constraint is a minimum distance, in cycles, between the issue cycles
of two commands on the DFI of one subchannel. Commands of the two
subchannels never constrain each other. In the table, "same bank group" means
same rank and same bank group.

.. list-table:: Command spacing
   :header-rows: 1
   :widths: 14 14 36 18

   * - First
     - Second
     - Scope
     - Minimum distance
   * - ACT
     - ACT
     - Same bank
     - ``RC``
   * - ACT
     - ACT
     - Same bank group, other bank
     - ``RRD_L``
   * - ACT
     - ACT
     - Same rank, other bank group
     - ``RRD_S``
   * - ACT
     - ACT
     - Same rank, a fifth ACT after the fourth-last
     - ``FAW``
   * - ACT
     - RD or WR
     - Same bank
     - ``RCD``
   * - ACT
     - PRE
     - Same bank
     - ``RAS``
   * - PRE
     - ACT
     - Same bank (PRE all-bank: every bank of the rank)
     - ``RP``
   * - RD
     - PRE
     - Same bank
     - ``RTP``
   * - WR
     - PRE
     - Same bank
     - ``WR``
   * - RD
     - RD
     - Same bank group
     - ``CCD_L``
   * - RD
     - RD
     - Same rank, other bank group
     - ``CCD_S``
   * - WR
     - WR
     - Same bank group
     - ``CCD_L_WR``
   * - WR
     - WR
     - Same rank, other bank group
     - ``CCD_S``
   * - WR
     - RD
     - Same bank group
     - ``WTR_L``
   * - WR
     - RD
     - Same rank, other bank group
     - ``WTR_S``
   * - RD
     - WR
     - Any bank of the subchannel
     - ``RTW``
   * - RD or WR
     - RD or WR
     - Different ranks
     - ``RTR``
   * - RD or WR
     - RD or WR
     - Any
     - 2 (data bus)
   * - PRE (last bank closed)
     - REFab, RFMab
     - Every bank of the rank must be closed
     - ``RP``
   * - REFab, RFMab
     - Any command
     - Same rank
     - ``RFC1``
   * - PRE (last bank closed)
     - REFsb, RFMsb
     - The eight banks ``{rank, ba}`` of every bank group must be closed
     - ``RP``
   * - REFsb
     - Any command
     - The same eight banks
     - ``RFCSB``
   * - RFMsb
     - Any command
     - The same eight banks
     - ``RFMSB``
   * - PRE (last bank closed)
     - SRE
     - Every bank of the rank must be closed
     - ``RP``
   * - SRE
     - SRX
     - Same rank, no other command in between
     - 1
   * - SRX
     - Any command
     - Same rank
     - ``XS``

When several rows apply to one pair of commands, the largest distance holds,
so an RD followed by a WR to another rank needs the larger of ``RTW`` and
``RTR``. The ``RP`` before a REF, RFM or SRE counts from the last PRE (single
or all-bank) that covered each bank concerned.

``CCD_S`` and ``RTR`` must be programmed at least 2 and ``WL`` at least 3. The
block checks no other value. A row command and a column command in one cycle
never go to the same bank, and a REF, RFM or SRE never shares its cycle with a
column command to its rank.

Refresh
-------

Refresh runs in each subchannel for every rank in use (rank 0, and rank 1 when
``MAP_CFG.RANK_EN`` is 1) while ``REF_CFG.EN`` and ``CTRL.ENABLE`` are 1 and the
rank is not in self-refresh. One request is handed to the scheduler at a time,
so refreshes of the two ranks of a subchannel follow each other. Which rank
goes first when both have one pending is free.

Debit
~~~~~

Each rank has a signed refresh debit (5 bits, -16 to 15), 0 after reset, and
its own interval timer. The timer counts the cycles in which the rank
refreshes and adds 1 to the debit in every ``TIM6.REFI``-th of them (``REFI``
0 counts as 1), saturating at 15. While refresh stops, the timer holds its
count and the debit holds its value. One unit of refresh is either one REFab
of the rank or one round of four REFsb, one to each bank address 0 to 3 in
any order. A REFab, and the fourth REFsb of a round, take 1 from the debit. A
REFab leaves the round in progress as it is.

The debit never goes below ``-PULLIN``. A payment that finds the debit at or
below that floor is lost. When a payment and a timer step fall in the same
cycle, the payment is taken first, so the debit stays where it was unless it
sat at the floor, in which case it rises by 1. ``DEBIT_CAP`` 0 counts as 1.
``REF_CFG`` and ``REF_WINDOW`` can be written at any time. A new value acts
from the second cycle after the write's access cycle at the latest, and a new
``LEN`` from the next ``frame_sync`` edge.

Inside a frame
~~~~~~~~~~~~~~

With ``SB_MODE = 1``, while a rank's debit is 1 or more, the REFsb commands of
its round that are still to do are requested as postponable refreshes. Each
issues when its eight banks can be closed and no streaming read to any of
them is queued. When the debit reaches ``DEBIT_CAP``, the rest of the round is
forced. A forced REFsb stops ACTs and column commands to its banks, closes
them and issues at top priority. Every REFsb blocks only one bank in four of
the rank, for tRFCsb.

A forced REFsb can still wait for the operation in progress and for two
victim rows of a bank outside its set whose urgent read is held after its
pass (see `Command choice`_). At reset values a victim row takes at most
``WR + RP + RC + 2 = 46`` cycles (closing its bank after a WR, the victim
ACT, tRAS, PRE and tRP, and the hand-over). The longest operation in
progress is a REFab that a frame window has pulled in, because it closes
the 32 banks of its rank one PRE at a time, two cycles apart, in
``2 x 32 + RP + 2 = 72`` cycles. The REFsb then closes its own eight banks
in at most ``WR + 2 x 8 + RP + 2 = 43`` cycles. It therefore issues within
``72 + 2 x 46 + 43 = 207`` cycles of being forced, and a forced round of at
most four REFsb within ``4 x 207 = 828`` cycles. That is well inside the
1,560 cycles (``REFI``) before the next step of the debit, so the debit
does not pass ``DEBIT_CAP``.

That argument holds for a debit that reaches the cap by a step of its timer.
A debit above the cap, after an overload or after ``DEBIT_CAP`` was lowered,
comes down to it by a payment at any phase of the timer, so the next step can
come before the forced round has ended and take the debit one above the cap
until that round ends. This happens at most once after each such change.
From the time the debit of a rank is below the cap, it never passes it.

With ``SB_MODE = 0`` the same rules apply with one REFab per unit in place of
a round.

Clearing ``REF_CFG.EN`` (or ``CTRL.ENABLE``) stops new refresh requests, but a
refresh that is already forced still issues once the scheduler runs.

Frame window
~~~~~~~~~~~~

A rising edge of ``frame_sync`` (after synchronization) opens a refresh window
of ``REF_WINDOW.LEN`` cycles. An edge inside a window restarts it. Inside the
window, each rank whose debit is above ``-PULLIN`` requests a REFab, which is
pulled in ahead of time. It issues only in a cycle *t* with ``t + RFC1`` at or
before the end of the window, and like any non-forced refresh it waits while a
streaming read to the rank is queued. A REFab is never issued outside a window
unless ``SB_MODE`` is 0.

Cycles here are numbered by rising edges of ``clk``. Let *k* be the first edge
that samples ``frame_sync`` high, and say that a DFI command is in cycle *d*
when the PHY samples it at edge *d*, so the controller drives it from edge
*d* - 1. The window then covers DFI cycles ``k + 3`` to ``k + LEN + 2``, and a
REFab is in a DFI cycle *d* only with ``d + RFC1 <= k + LEN + 3``, so that its
tRFC1 ends inside the window. With the reset values (``LEN`` 2000, ``RFC1``
118) the last REFab of a window can be in cycle ``k + 1885``.

The rule holds for every latency of the issue path. The window counter holds
``LEN`` from edge ``k + 2`` (two synchronizer stages and the counter) and
counts down by one per cycle. A REFab request decided in cycle *x* reaches the
scheduler from edge ``x + 1``. The scheduler puts it on its row output from
edge *c* only if the request was still there from edge ``c - 1``, and the DFI
samples it at ``d = c + 2``. A REFab on the row output is therefore in time
exactly while the counter is above ``RFC1``. The refresh unit asks for a
REFab in cycle *x* only while one on the row output from ``x + 2`` would
still fit, that is while the counter holds at least ``RFC1 + 3``, or in the
cycle of the synchronized edge while ``LEN`` is at least ``RFC1 + 2``. It
withdraws the request as soon as this no longer holds, so the last request
is decided in cycle ``k + LEN - RFC1 - 1`` and the REFab is in DFI cycle
``k + LEN + 3 - RFC1`` at the latest. A REFab that waits for banks to close,
for a streaming read or for a read retry falls under the same rule, since
the scheduler never issues a request that was withdrawn in the cycle before.

With every bank of the rank closed and nothing else in the way, the REFab is
on the row output four cycles after the decision. The shortest window that
gets one is then ``RFC1 + 4`` cycles, with the REFab decided in the cycle of
the synchronized edge and ending in the last cycle of the window. A window of
``RFC1 + 3`` cycles gets none, and one shorter than ``RFC1 + 2`` cycles never
gets one whatever the latency. A REFab that misses its window this way is not
issued. The rank's debit then decides what follows: a forced REFab gives way
to the forced REFsb round, a rank with a debit of 1 or more requests its
postponable REFsb round, and one at 0 or below waits for the next window.

When an edge restarts a window, a REFab requested for the old one may still
be in the first two DFI cycles of the new one. It ends inside the new window
as long as ``LEN`` is at least ``RFC1 + 1``.

If a rank's debit is at the cap while a window is open and a REFab still fits,
its forced refresh is made as a REFab, and otherwise as the forced REFsb of
its round. This covers a debit that is at the cap when the window opens, and
one that reaches the cap later in the window. A forced REFsb that was already
requested when the window opened issues first. A forced REFab that has not
issued by the time it no longer fits is dropped, and the forced REFsb of the
round takes its place.

The testbench's device model can check refresh this way. Let *T* be the
cycles during which refresh has been running for a rank. Counting a REFab of
the rank and a REFsb of the bank's ``{rank, ba}`` as one refresh of a bank,
every bank of the rank has received at least ``floor(T / REFI) - DEBIT_CAP -
1`` refreshes at any time.

Self-refresh
~~~~~~~~~~~~

When ``CTRL.SR_REQ`` is set, each subchannel stops issuing ACTs (queued
requests wait), closes every bank of each rank in use and issues SRE to the
rank. ``STATUS.SR_ACTIVE[sc]`` is 1 while every rank in use of the subchannel
is in self-refresh. When ``SR_REQ`` is cleared, SRX is issued to each rank in
self-refresh and ``SR_ACTIVE`` clears. After tXS the rank accepts commands,
its debit restarts at 0 and its REFsb round starts afresh. Self-refresh needs
``CTRL.ENABLE`` = 1, because no command is issued while it is 0.

SRE and SRX are forced requests. A forced refresh already requested for the
rank issues before the SRE, and postponable ones are dropped. An SRE that was
requested before ``SR_REQ`` cleared still issues, and the SRX follows it.
Self-refresh does not depend on ``REF_CFG.EN``. In cycles seen on the DFI:

* ``SR_ACTIVE`` rises in the cycle after the last SRE of the subchannel and
  clears in the cycle after its first SRX.
* The rank's timer and debit restart from 0, with an empty round, ``XS``
  cycles after its SRX (``XS`` 0 counts as 1). *T* of the device model
  restarts there too.

Row-hammer control
------------------

Row-hammer control runs in each subchannel while ``RH_CFG0.EN`` is 1. It has
two parts, a rolling activation count per bank that asks for refresh
management, and a frequent-row tracker per bank that refreshes the neighbours
of a heavily activated row.

Refresh management
~~~~~~~~~~~~~~~~~~

Each bank has an activation count (10 bits, saturating). Every ACT to the bank
adds 1, victim ACTs included. ACTs of init steps are not counted. A REFsb
or RFMsb covering the bank, or a REFab of its rank, takes ``RAA_IMT`` from it
(not below 0).

When a bank's count reaches ``RAA_IMT``, an RFMsb for its ``{rank, ba}`` is
requested. It is not forced, so it follows the rules of `Outcomes on one bank
or resource`_. When a count reaches ``RAA_MMT``, ACTs to that bank are held
and the RFMsb is forced. One RFM request is presented at a time, forced ones
first and then the lowest ``{rank, ba}``. The choice is made again in every
cycle, so a request that the scheduler has not yet taken can be replaced by
that of another group.

The hold is in place two cycles after the ACT that brings the count to
``RAA_MMT``, which is before the next ACT to the bank can issue, because a PRE
must come in between. A forced RFMsb can wait behind two victim rows of a
bank outside its set, as a forced REFsb can (see `Inside a frame`_). Their
victim ACTs go to that other bank, and the ACTs of its own banks stay held,
so no count of its banks rises while it waits. The hold covers the ACTs of
queued requests only. A victim refresh that has started still issues its
victim ACT, which is counted, because the RFMsb that releases the hold waits
behind it in the scheduler. No victim refresh starts on a bank whose ACTs
are held, so a count passes ``RAA_MMT`` by at most one, through a victim row
that started in the cycles before the hold. Without that rule the victim
rows of a held bank whose urgent read is held after its pass would go ahead
of the forced RFMsb shown, which can be that of a lower group, and take the
count two past ``RAA_MMT``.

The refresh unit tells row-hammer control, per ``{rank, ba}``, when the REFsb
of that group could become forced before an RFMsb would end. The RFMsb of that
group, forced or not, is then not presented, and the refresh unit issues the
REFsb as forced in its place. The RFMsb is requested again after the REFsb if
a count of the group is still at ``RAA_IMT`` or above. An RFMsb that the
scheduler has already taken when this happens still issues, and the REFsb of
its group is then issued before the debit calls for it only in place of a
further RFMsb of the group.

An RFMsb or a victim refresh of a rank in self-refresh waits until the rank
has left it. No ACT issues meanwhile, so the counts do not change.

Frequent-row tracker
~~~~~~~~~~~~~~~~~~~~

Each bank has a 16-entry Misra-Gries table of (row, count). ACTs of init steps
are not counted. On every ACT to the bank (victim ACTs included):

* if the row is in the table, its count rises by 1;
* otherwise, if an entry has count 0, the row takes it with count 1;
* otherwise every count falls by 1.

When a count is at or above ``MG_THRESH`` (M) at an ACT to its bank, the row
is an aggressor. With several such entries, the lowest-numbered one is
taken. Its count is set to 0, and a victim refresh is handed to the
scheduler at mitigation priority: ACT and PRE of row - 1, then ACT and PRE of
row + 1, skipping a victim outside rows 0 to ``2^ROW_BITS - 1``. It needs no queue entry and waits
for no QoS slot. ACTs to the aggressor row are held until both victims have
been activated and precharged, except ACTs that the scheduler gives to
urgent streaming reads (see `Command choice`_). Victim refreshes of
different banks run one at a time, and the stream of the requirements' load
brings the same row of every bank to M at about the same rate, so a held
streaming read would wait for the victim refreshes of many other banks. The
first ACT to the row while its victim refresh is pending therefore passes
(the pass), and so does each later one while the victim refresh of another
bank is handed over. The row takes at most E = 127 ACTs in all while one
victim refresh is pending, and further ACTs to it are held. We chose E as
the pass plus two ACTs for each of the other 63 banks of the subchannel,
because a pair of victim rows takes about ``2 x RC`` and ACTs to one bank
are tRC apart. Once a bank's pass is used, a streaming read held again by
its aggressor asks for that bank's victim refresh, which is then handed over
before those of the other banks. One victim refresh per bank is pending at a
time. Another entry of the bank that reaches M meanwhile keeps its count and
triggers when the first one is done. When a victim refresh is done, one
mitigation charge is posted to the arbiter and consumes the next mitigation
slot of the frame, and ``BANK_MIT`` of the bank counts it. With ``ROW_BITS`` 0
both victims of row 0 are outside the rows. That victim refresh issues no
command but is done at once, so it releases the aggressor row, posts its
mitigation charge and is counted in ``BANK_MIT``.

The entries of a table are numbered 0 to 15. An entry with count 0 is empty,
whatever row it held before, so a row is in the table only with a count of 1
or more. A new row takes the lowest entry with count 0, and when several
entries are at or above M, the lowest of them triggers first. Counts saturate at 65,535. A waiting entry triggers in the
cycle in which the last victim of the first one is precharged, before any later
ACT to the bank is counted. Victim refreshes of different banks are handed to
the scheduler one at a time, lowest bank first, and each victim row is a
request of its own. The hold of an aggressor row starts four cycles after the
ACT that made it an aggressor, so with ``TIM0.RC`` below 4 one more ACT to the
row can issue before it.

All tables are cleared every ``REFW_MULT x TIM6.REFI`` cycles (tREFW, 32 ms at
reset). The interval counts the cycles in which ``CTRL.ENABLE`` is 1. In the
cycle that completes it every table is emptied, and ACTs from that cycle on
are counted in the empty tables. The activation counts and a pending victim
refresh are not affected.

A threshold field of 0 turns its part off. With ``RAA_IMT`` at 0 no RFMsb is
requested and no ACT is held, with ``RAA_MMT`` at 0 no ACT is held and no RFMsb
is forced, with ``MG_THRESH`` at 0 no row becomes an aggressor, and with
``REFW_MULT`` or ``TIM6.REFI`` at 0 the tables are never cleared. While
``RH_CFG0.EN`` is 0 nothing is counted, no RFMsb or victim refresh is
requested and no ACT is held. A victim refresh already requested finishes,
with its charge and its count in ``BANK_MIT``.

Guarantee
~~~~~~~~~

A 16-entry table undercounts a row by at most N/17, where N is the number of
ACTs to the bank in one tREFW. A victim row is disturbed by its two
neighbours, and each of them can reach ``M + N/17`` activations before its
victim refresh. The tracker therefore keeps every row below an activation
threshold T of its neighbours between refreshes only when

.. math::

   \frac{2N}{17} + 2M \le T

An aggressor row can take up to E = 127 more ACTs while its victim refresh
is pending, given to urgent streaming reads (see `Frequent-row tracker`_), so
each neighbour reaches at most M + E + N/17 activations before its victim
refresh. The relation is

.. math::

   \frac{2N}{17} + 2(M + E) \le T

The testbench
programs values that meet this relation.

A worked example at DDR5-3200 rates with the reset values follows. The refresh
window is ``8192 x 1560 = 12,779,520`` cycles. In each tREFI a bank is blocked
for tRFCsb (52 cycles), and ACTs to one bank are at least tRC (19 cycles)
apart, so a bank takes at most ``(1560 - 52) / 19 = 79`` ACTs per tREFI, and N
is at most ``8192 x 79 = 647,168``. Then 2N/17 is about 76,137, and with
``M = 1024`` the tracker protects parts with T of at least 78,440. The other
way round, a threshold T is protected at full rate only for
``N <= 17 (T - 2M - 2E) / 2``.

.. list-table:: Protection of a 16-entry tracker (M = 1024)
   :header-rows: 1
   :widths: 28 36 36

   * - Threshold T
     - Largest N per bank per tREFW
     - Share of the full ACT rate
   * - 78,440
     - 647,168
     - 100%
   * - 50,000
     - 405,433
     - 63%
   * - 20,000
     - 150,433
     - 23%
   * - 10,000
     - 65,433
     - 10%
   * - 4,800
     - 21,233
     - 3%

Below ``T = 2N/17`` no choice of M helps, so at the full ACT rate the table
cannot protect a part whose threshold is below about 76,000 activations. We
take the thresholds of real DDR4 and DDR5 parts to be in the range of a few
thousand to a few tens of thousands of activations. That range is an
assumption of this document, not a figure from any data sheet. Parts in that
range are not protected by the tracker alone at full rate, and rely on the
refresh management (``RAA_IMT`` and ``RAA_MMT``, whose values come from the
DIMM's own data) or on a lower ACT rate to the bank.

ECC
---

Code
~~~~

Each line is protected by eight Reed-Solomon codewords over GF(2^8), one per
pair of DRAM beats. The field polynomial is ``p(x) = x^8 + x^4 + x^3 + x^2 +
1`` (``0x11D``) and the primitive element is ``alpha = 0x02``. The generator
has the roots alpha and alpha^2:

.. math::

   g(x) = (x + \alpha)(x + \alpha^2) = x^2 + \mathtt{06}\,x + \mathtt{08}

The code is the systematic RS(255, 253) code shortened to n = 15, k = 13. A
codeword is ``c(x) = c_0 + c_1 x + ... + c_14 x^14`` with these positions:

.. list-table:: Codeword positions
   :header-rows: 1
   :widths: 22 28 50

   * - Position i
     - Symbol
     - Stored on
   * - 0, 1
     - Check symbols c0, c1
     - Devices 8 and 9
   * - 2 to 9
     - Data symbol d = i - 2
     - Device d (0 to 7)
   * - 10 to 14
     - Virtual symbol j = i - 10
     - Not stored

With ``m(x) = c_2 + c_3 x + ... + c_14 x^12`` (data and virtual symbols), the
encoder computes ``c(x) = m(x) x^2 + (m(x) x^2 mod g(x))``, so the check
symbols are the remainder. The syndromes are ``S1 = c(alpha)`` and ``S2 =
c(alpha^2)``.

Lanes
~~~~~

A DFI cycle carries eight beats of 40 bits. Beat *b* of a line is in DFI
cycle ``b / 8`` at bits ``[40 (b % 8) + 39 : 40 (b % 8)]``, and device *d* of
a beat is its bits ``[4d + 3 : 4d]``. Codeword *k* (0 to 7) uses beats 2k and
2k+1. Beat 2k holds the low nibble of each of its symbols and beat 2k+1 the
high nibble. Line byte ``8k + d`` is data symbol d of codeword k.

So the first DFI cycle of a line (write or read) carries codewords 0 to 3,
which are line bytes 0 to 31 (line bits 255:0, AXI bytes ``64L`` to ``64L +
31``), and the second cycle carries codewords 4 to 7 (line bytes 32 to 63).

Virtual symbols
~~~~~~~~~~~~~~~

The virtual symbols carry the fold address of the access, ``A = {rank, bg, ba,
row, col}`` (31 bits: col in bits 6:0, row in 24:7, ba in 26:25, bg in 29:27,
rank in bit 30). A is zero-extended to 40 bits and ``v_j = A[8j+7 : 8j]``:

.. list-table:: Virtual symbols
   :header-rows: 1
   :widths: 16 84

   * - Symbol
     - Content, most significant bit first
   * - v0
     - row[0], col[6:0]
   * - v1
     - row[8:1]
   * - v2
     - row[16:9]
   * - v3
     - 0, rank, bg[2:0], ba[1:0], row[17]
   * - v4
     - 0

The same fold address is used by the write (at encode) and by every read of
the line (at decode). A read whose DRAM access went to another location sees
the wrong virtual symbols. Because A has 31 bits, v4 and the top bit of v3
are always 0.

Poison
~~~~~~

A poisoned line is written with both check symbols of every codeword inverted
(XOR ``0xFF``). The error pattern ``0xFF + 0xFF x`` gives ``S2 = S1 (1 +
alpha) = S1 alpha^25``, which is not a single error at any position 0 to 14,
so a poisoned line with no other error never decodes OK or CE. With
``S1 = 0x1C`` and ``S2 = 0x24`` in every codeword it decodes as POISON. A
poisoned line with another error decodes UE.

Decode
~~~~~~

For each codeword the decoder computes S1 and S2:

* ``S1 = S2 = 0``: clean;
* ``S1 != 0`` and ``S2 = S1 alpha^i`` for one i in 0 to 14: a single error
  located at i, with value ``S1 alpha^-i``;
* anything else: uncorrectable.

The line result is then:

.. list-table:: Line decode outcomes
   :header-rows: 1
   :widths: 46 14 40

   * - Codewords
     - Result
     - Action
   * - All clean
     - OK
     - Data returned.
   * - Every codeword with a non-zero syndrome located at the same i, i < 10
     - CE
     - Symbol i corrected in each of them, corrected data returned, event
       logged.
   * - Every codeword with ``S1 = 0x1C`` and ``S2 = 0x24`` (the poison
       pattern)
     - POISON
     - Nothing corrected, no retry, SLVERR, event logged (see `Poisoned
       lines`_).
   * - Every codeword with a non-zero syndrome located at the same i, i >= 10
     - MISADDR
     - Nothing corrected, handled as uncorrectable (retry, then SLVERR),
       event logged.
   * - Any other case
     - UE
     - Retry, then SLVERR, event logged.

A failed device corrupts the same position in every codeword, so any single
device fault is corrected. An address that differs from the written one in a
single virtual symbol is located at that symbol in every codeword, so it is
always reported as MISADDR. Such a difference can only fall in v0 to v3, so a
real address never gives a MISADDR located at position 14. Because the code is
linear, the syndrome of an address error does not depend on the data. We
checked all 360 pairs of fold address bits that fall into two different
virtual symbols, and each pair decodes MISADDR (10 pairs) or UE (350 pairs),
never CE.

Syndrome word
~~~~~~~~~~~~~

Every decode produces a 32-bit syndrome word, which the error log keeps. A
clean line gives ``0x0F00_0000``.

.. list-table:: Syndrome word
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Content
   * - 7:0
     - S1 of the lowest codeword with a non-zero syndrome
   * - 15:8
     - S2 of that codeword
   * - 23:16
     - Mask of the codewords with a non-zero syndrome (bit k for codeword k)
   * - 27:24
     - Located position (0 to 14) of a CE or MISADDR line, 15 for an OK or UE
       line
   * - 31:28
     - 0

Worked example
~~~~~~~~~~~~~~

The figures below were computed with the Python package galois and checked
against a separate GF(2^8) implementation. Take the line at rank 1, bank group
5, bank 2, row ``0x12345``, column ``0x3A``, whose first eight bytes are ``01
23 45 67 89 AB CD EF``. The fold address is ``A = 0x6C91_A2BA``, so the
virtual symbols are ``v0..v4 = BA A2 91 6C 00``. Codeword 0 is:

.. list-table:: Codeword 0 of the example
   :header-rows: 1
   :widths: 20 10 10 10 10 10 10 10 10

   * - Positions
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - Symbols
     - ``D0``
     - ``A8``
     - ``01``
     - ``23``
     - ``45``
     - ``67``
     - ``89``
     - ``AB``
   * - Positions
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     -
   * - Symbols
     - ``CD``
     - ``EF``
     - ``BA``
     - ``A2``
     - ``91``
     - ``6C``
     - ``00``
     -

Device 8 stores ``D0`` and device 9 stores ``A8``. On the DFI, beat 0 holds the
low nibbles ``{8, 0, F, D, B, 9, 7, 5, 3, 1}`` from device 9 down to device 0
and beat 1 the high nibbles, so bits 79:0 of the first write data cycle are
``0xADECA86420_80FDB97531``.

Three reads of this codeword show the decode:

* Device 3 returns its symbol XOR ``0x5A``: ``S1 = 0x8F``, ``S2 = 0x30 = S1
  alpha^5``, located at position 5 (device 3) and corrected.
* The read goes to row ``0x12344`` (row bit 0 wrong), so v0 is ``3A``: ``S1 =
  0x98``, ``S2 = 0x0C = S1 alpha^10``, located at position 10, MISADDR.
* The line was written poisoned: ``S1 = 0x1C``, ``S2 = 0x24``, not located,
  UE.

Reliability
-----------

Decode events
~~~~~~~~~~~~~

Every decode of a DRAM read whose result is not OK produces one event. This
covers host reads (first decode and retry decode), the merge reads of partial
writes, scrub reads and copy reads. An event carries its type (CE, UE,
MISADDR or POISON), the requester (port 0 to 5, 6 for the scrubber or 7 for
the copy engine), the subchannel, whether it
came from a retry decode, the fold address and the syndrome word. Each event
increments ``ERR_CNT_CE``, ``ERR_CNT_UE``, ``ERR_CNT_MISADDR`` or
``ERR_CNT_POISON``, sets the
matching ``IRQ_STATUS`` bit and is pushed into the error log. A forwarded read
has no decode and no event.

Events are counted and logged in the order of their decodes. When both
subchannels decode in the same cycle, both events are counted and logged,
subchannel 0 first. An event reaches the counters, ``IRQ_STATUS`` and the log
at most six cycles after its decode.

Retry
~~~~~

A host read whose first decode is UE or MISADDR is read once more when
``RAS_CFG.RETRY_EN`` is 1. The retry is issued into the same return slot, at
top priority among the requests (only forced maintenance on its bank goes
first), and it holds the other requests only while it can issue (see
`Command choice`_).
If the retry decodes OK or CE, the (corrected) data is returned with OKAY, and
otherwise every beat of the line gets SLVERR. With ``RETRY_EN = 0`` the first
bad decode gives SLVERR. A CE on the first decode is returned corrected
without a retry. Misaddressed data is never returned with OKAY. Merge reads
and scrub reads are never retried. A copy read is retried like a host read,
and a bad final decode poisons its copy write (see `Copy engine`_).

For example, a read of a line that holds an intermittent fault produces a UE
event (``RETRY = 0``) and, if the retry decodes clean, no further event. The
read returns OKAY. If the retry is also uncorrectable there is a second UE
event (``RETRY = 1``) and the read gets SLVERR.

Error log
~~~~~~~~~

The error log is a FIFO of 8 records. ``ERRLOG_STATUS.COUNT`` gives the number
of records, and ``ERRLOG_INFO``, ``ERRLOG_ADDR`` and ``ERRLOG_SYND`` show the
oldest one (all 0 when the log is empty). Writing 1 to ``ERRLOG_POP`` removes
it. An event that finds the log full is dropped from the log (it is still
counted), sets ``ERRLOG_STATUS.OVF`` and sets ``IRQ_STATUS.LOG_OVF``. ``OVF``
is cleared by writing 1 to it.

A pop and an event that reach the log in the same cycle are both taken, the
pop first. An event that meets a pop of a full log is therefore kept, and a
pop of an empty log removes nothing, not even the record that arrives with it.
If a record is dropped in the cycle in which ``OVF`` is cleared, ``OVF`` stays
set.

Patrol scrubber
~~~~~~~~~~~~~~~

While ``RAS_CFG.SCRUB_EN`` is 1, the scrubber reads every line of the mapped
space in turn, as requester 6 of the arbiter. It offers a read, waits for its
grant, and offers the next read ``SCRUB_INTERVAL`` cycles after that grant. A
pass walks a counter whose fields are, from the most significant, the row
(``ROW_BITS`` bits), the rank (when ``RANK_EN`` is 1), the bank group, the
bank, the column and the subchannel. A pass therefore has
``2^(RANGE_BITS - 6)`` reads, alternating between the subchannels. With a
spare reserve the pass ends with the last row below the reserve base, so it
has ``base x 2^(RANGE_BITS - 6 - ROW_BITS)`` reads (see `Spare reserve`_).

Read *i* of a pass (counting from 0) goes to subchannel ``i[0]``, column
``i[7:1]``, bank ``i[9:8]``, bank group ``i[12:10]``, and then rank ``i[13]``
and row ``i >> 14`` with ``RANK_EN`` 1, or rank 0 and row ``i >> 13`` with
``RANK_EN`` 0. With the reset map, read 1 is subchannel 1 column 0 of bank 0
in bank group 0 of rank 0, read 2 is subchannel 0 column 1, and read 8192 is
the first read of rank 1. A read granted in cycle *t* is followed by the next
offer in cycle ``t + SCRUB_INTERVAL``. The scrubber keeps its offer until it
is granted, so while ``CTRL.ENABLE`` is 0 it waits at its current line.

A scrub read returns no data to any port. Its decode has these results:

* OK: nothing more happens.
* CE: an event is logged, and with ``SCRUB_WB_EN`` the corrected line is
  written back as a full-line write. The scheduler holds it from the decode
  and inserts it into the write queue in the first cycle with no write insert
  from the arbiter. The write-back is dropped, and ``SCRUB_WB_DROPS`` counts
  it, when an open write to the line is queued, when a host write to the line
  is inserted while it waits, or when fewer than three write-queue entries are
  free. Two entries are kept because the arbiter counts the write-back one
  cycle late, so two of its grants can still be inserted after it. A write-back that arrives while another one still waits is
  dropped and counted the same way.
  The write-back waits because the write queue takes one insert per cycle, and
  an insert beside the arbiter's would need a second entry allocation and a
  second line compare in the same cycle. A host write to the line always wins,
  so no later read returns the corrected old line over host data.
* UE or MISADDR: an event is logged, and nothing is written.

When the read of the last line of a pass has completed,
``IRQ_STATUS.SCRUB_PASS`` is set and the next pass starts at the first line.
The scrubber offers nothing after the last line is granted until every scrub
read granted so far has completed (decoded, or finished against an open host
write). ``SCRUB_PASS`` is set then, and the first line of the next pass is
offered at once, or ``SCRUB_INTERVAL`` cycles after the last grant if that is
later.

Clearing ``SCRUB_EN`` stops new reads, and setting it starts a new pass at the
first line. A read that was offered but not yet granted is withdrawn, though
it can still be granted up to the cycle after the register changes. Reads
already granted complete and report their events as usual. The abandoned pass
sets no ``SCRUB_PASS``. After ``SCRUB_EN`` is set, the first read is offered two
cycles after the register changes, without waiting for ``SCRUB_INTERVAL``. The
pass that follows a restart ends only when the reads of the abandoned pass
have completed too. The scrubber reads ``MAP_CFG`` as it walks, so after a
change of the map software clears and sets ``SCRUB_EN`` to scrub the new map
from its first line.

Repair and sparing
------------------

The controller can take a failing row out of use with a post-package repair
(PPR) of the DRAM, and a failing bank with bank sparing, which moves the
bank's lines into spare rows of the other banks of its rank. Both are driven
by the decode events of `Reliability`_ and run one at a time for the whole
channel. A repair moves data with a copy engine that reads each line of the
source and writes it to its destination, while host traffic goes on. Every
read still returns the last write admitted before it, or SLVERR, across every
copy. With ``REP_CFG`` and ``MAP_CFG.RESERVE`` at their reset values and no
write to ``REP_REQ`` or ``REP_SPARE``, nothing of this chapter but error
tracking acts (the row table, the bank counts, ``REP_DEV_FAIL``,
``REP_CAND_*`` and their status bits), and the controller behaves as without
it.

Error tracking
~~~~~~~~~~~~~~

The repair unit sees every decode event that is counted, with the physical
location of its line (subchannel, rank, bank group, bank, row, column) and,
for a CE, the device that the syndrome word locates. A UE or MISADDR that a
retry follows is ignored, only the final decode of a read counts. POISON
events (see `Poisoned lines`_) are ignored. Events of copy reads count like
any other. The location is the one after redirection, so an error in a spare
row counts against that spare row.

A table of 16 rows keeps, for each row, its location, an 8-bit saturating
count of CEs, the device of its last CE, a UE flag and a candidate flag. An
event of a row in the table updates its entry. An event of another row takes
the lowest free entry, or else replaces the entry with the lowest count (the
lowest index among equals). A row becomes a repair candidate when its count
reaches ``REP_THRESH.PPR`` (0 counts as 1), or at a final UE or MISADDR. An
entry becomes a candidate once.

Each of the 128 banks ``{sc, rank, bg, ba}`` has a 4-bit saturating count of
its candidate rows. A bank becomes a sparing candidate when its count reaches
``REP_THRESH.BANK`` (0 counts as 1), or when one of its rows becomes a
candidate while its bank group has no PPR resource left in ``PPR_RES``. A
bank becomes a candidate at most once until it is spared or the block is
reset.

A device of a subchannel that has had CEs in more than ``REP_THRESH.DEV``
different banks of that subchannel (0 counts as 1) is marked failed in
``REP_DEV_FAIL`` and sets ``IRQ_STATUS.REP_DEV``. Chipkill already corrects
such a device, so no automatic request is made for a row whose last CE came
from a failed device. Software requests are never filtered.

Every new candidate row sets ``IRQ_STATUS.REP_ROW`` and is shown in
``REP_CAND_ROW``, and every new candidate bank sets ``IRQ_STATUS.REP_BANK``
and is shown in ``REP_CAND_BANK``. The row table and the bank counts can be
read in ``REP_ROW`` and ``REP_BANK_CNT``.

Requests
~~~~~~~~

With ``REP_CFG.PPR_EN`` 1, a new candidate row whose bank group has a PPR
resource and whose last CE did not come from a failed device makes a PPR
request. With ``REP_CFG.SPARE_EN`` 1, a new candidate bank makes a sparing
request. Software makes the same requests by writing a location word with its
``KIND`` to ``REP_REQ``. When one event makes both a new candidate row and a
new candidate bank, only the sparing request is made if ``SPARE_EN`` is 1.
Requests wait in a FIFO of four. A software request and an automatic one
that reach the FIFO in the same cycle enter software first, and with one
place left the software request takes it. A request that finds the FIFO full
is dropped, counted in ``REP_DROPS`` and sets ``IRQ_STATUS.REP_DROP``. The
FIFO is full when the requests in it at the start of the cycle fill it, so
the request taken from the head in that cycle makes no room. The row or bank
of a dropped automatic request is not marked as a candidate, so its next
error raises the request again, and sets ``IRQ_STATUS.REP_ROW`` or
``REP_BANK`` and ``REP_CAND_ROW`` or ``REP_CAND_BANK`` again. An automatic
request that is refused, or ends with ``DEBIT``, leaves its row or bank
marked as a candidate, so the policy does not ask for it again (for a row,
while its entry stays in the table). Software can still request it.

The request at the head of the FIFO is taken when no repair runs. It is
refused at once, with its outcome in ``REP_RESULT`` and
``IRQ_STATUS.REP_REFUSED`` set, in the cases of the table. When several
apply, the first of ``NO_RESERVE``, ``RANGE``, then ``RANK_TAKEN`` for a
sparing request, or ``SPARED_RANK``, ``NO_RESOURCE`` and ``WINDOW`` for a
PPR, is given. Requests are taken and refused whether or not
``CTRL.ENABLE`` is 1. A repair taken while ``ENABLE`` is 0 enters its first
state (a sparing marks its bank in ``REP_SPARE`` at once), and its copy waits
for ``ENABLE`` because the arbiter grants nothing.

.. list-table:: Outcomes of a request
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Outcome
     - Meaning
   * - 0
     - ``DONE``
     - The repair finished.
   * - 1
     - ``NO_RESERVE``
     - ``MAP_CFG.RESERVE`` is 0, or ``MAP_CFG.ROW_BITS`` is below 5.
   * - 2
     - ``SPARED_RANK``
     - A PPR on a rank that has a spared bank.
   * - 3
     - ``NO_RESOURCE``
     - A PPR whose bank group has no resource in ``PPR_RES``.
   * - 4
     - ``DEBIT``
     - A PPR sequence that does not fit the rank's refresh debit room (see
       `PPR`_). The row is copied back first, so this outcome comes at the end.
   * - 5
     - ``WINDOW``
     - An automatic PPR whose ``PPR_LEN + 16`` is above
       ``REF_WINDOW.LEN``, so that it can never fit a frame window.
   * - 6
     - ``RANK_TAKEN``
     - A sparing request on a rank that already has a spared bank.
   * - 7
     - ``RANGE``
     - The row of a PPR is in the reserve or at or above ``2^ROW_BITS``, or
       the rank is 1 while ``MAP_CFG.RANK_EN`` is 0. The ``ROW`` field of a
       sparing request is not checked.

A repair that finishes writes ``DONE`` to ``REP_RESULT`` and sets
``IRQ_STATUS.REP_DONE``. A PPR refused for its debit room writes ``DEBIT``
when its copy back ends and sets ``IRQ_STATUS.REP_REFUSED``. ``REP_CURRENT``
shows the repair in progress, and ``REP_STATUS`` its state and the FIFO count.

Spare reserve
~~~~~~~~~~~~~

``MAP_CFG.RESERVE`` = *j* (1 to 5, where 6 and 7 count as 5) sets aside the
top ``2^(ROW_BITS - j)`` rows of every bank, the rows whose top *j* row bits
are all 1, as the spare reserve. Its lowest row is the base, ``2^ROW_BITS -
2^(ROW_BITS - j)``. With ``RESERVE`` 0 there is no reserve and every repair is
refused. ``RESERVE`` is written like the rest of the map, only while
``CTRL.ENABLE`` is 0. The reset map has no reserve.

A line in the reserve is out of range. With a non-zero ``RESERVE`` the top
*j* row selects (``ROW_BITS - 1`` down to ``ROW_BITS - j``) must name line
bits 6 or above, that is byte address bit 12 or above, so that a burst, which
never crosses a 4 KB page, lies wholly inside or outside the reserve. The
reset map meets this rule. The port answers a burst whose address has all of
these *j* bits set with DECERR, like any other out-of-range burst, at the
same point as the range check. The patrol scrubber's pass ends below the
base, so it never reads the reserve directly. Any other setting of these
selects gives undefined results, and so does a write to ``MAP_CFG``,
``MAP_SEL*`` or ``HASH_*`` while ``REP_STATUS.BUSY`` is 1, because the copy in
progress and its redirect were computed with the old map.

Redirect function
~~~~~~~~~~~~~~~~~

Banks are numbered ``b = 4 bg + ba`` within a rank (0 to 31). A spared bank F
of a (subchannel, rank) keeps its rows below the base. Each other bank lends
a share of ``2^(ROW_BITS - 5)`` rows from the bottom of its reserve. Row r of
F goes to bank L and row R of the same subchannel and rank, where

* ``k = r >> (ROW_BITS - 5)``, the top five row bits of r,
* ``L = k`` if ``k < F``, else ``L = k + 1``,
* ``R = base + (r mod 2^(ROW_BITS - 5))``.

The column is unchanged. Rows below the base have ``k`` at most 30 with
``RESERVE`` 5 (at most 15 with ``RESERVE`` 1), so L is never F and never
above 31. Only rows below
the base are redirected, because the rows in the reserve are out of range. A
rank has at most one spared bank.

A PPR of row r of bank B borrows the location that the same function gives
with ``F = B`` as its staging row, for the time of the repair. That location
can only be free while the rank has no spared bank, so a PPR on such a rank
is refused (``SPARED_RANK``), and a sparing request on a rank with a PPR in
progress waits for it in the FIFO.

The examples use ``ROW_BITS`` 16, so a share is 2048 rows (``0x800``), and
``RESERVE`` 5, so the base is ``0xF800`` unless given otherwise. Bank numbers
are ``4 bg + ba``.

.. list-table:: Redirect examples
   :header-rows: 1
   :widths: 30 12 12 10 36

   * - Line
     - F
     - k
     - L
     - Location after redirection
   * - sc 0, rank 0, row ``0x0000`` (first row)
     - 3
     - 0
     - 0
     - bank 0 (bg 0, ba 0), row ``0xF800``
   * - sc 0, rank 0, row ``0x07FF``
     - 3
     - 0
     - 0
     - bank 0, row ``0xFFFF``
   * - sc 0, rank 0, row ``0x1234``
     - 3
     - 2
     - 2
     - bank 2 (bg 0, ba 2), row ``0xFA34``
   * - sc 0, rank 0, row ``0x1800`` (k equal to F)
     - 3
     - 3
     - 4
     - bank 4 (bg 1, ba 0), row ``0xF800``
   * - sc 0, rank 0, row ``0xF7FF`` (last row kept)
     - 3
     - 30
     - 31
     - bank 31 (bg 7, ba 3), row ``0xFFFF``
   * - sc 0, rank 1, row ``0x0000``
     - 0
     - 0
     - 1
     - bank 1 (bg 0, ba 1) of rank 1, row ``0xF800``
   * - sc 1, rank 0, row ``0xF7FF``
     - 31
     - 30
     - 30
     - bank 30 (bg 7, ba 2) of subchannel 1, row ``0xFFFF``
   * - sc 1, rank 1, row ``0x7FFF``, ``RESERVE`` 1 (base ``0x8000``)
     - 3
     - 15
     - 16
     - bank 16 (bg 4, ba 0), row ``0x87FF``
   * - sc 1, rank 1, row ``0x2A00`` of bank 5, PPR staging row
     - 5
     - 5
     - 6
     - bank 6 (bg 1, ba 2), row ``0xFA00``

Each (subchannel, rank) has its own spared bank, so the four redirects of
``REP_SPARE`` are independent. With two ranks and both subchannels in use,
four banks can be spared at once.

Redirection is applied at the grant, to the location that the map gives,
from the redirect state of that cycle. Everything after the grant sees only
the physical location: the same-line rules of the scheduler, the bank timers
and refresh, the row-hammer counts, ``BANK_ACT`` and ``BANK_MIT``, and the
fold address of the ECC, which the error log and the events carry. A line of
a spared bank is therefore logged with the lender's bank and row.

Copy engine
~~~~~~~~~~~

A bank sparing copies every line of the bank below the base, and a PPR
copies the 128 lines of one row to its staging row and later back. The copy
engine walks the source lines in order, column by column and then row by
row. It is requester 7 of the arbiter, a best-effort reader of weight
``QOS_CFG.COPY_WEIGHT`` (0 counts as 1) that takes no slot of the frame. It
offers its next line ``REP_PACE.PACE + 1`` cycles (``PACE`` 0 counts as 1)
after the grant of the previous one at the earliest, and keeps at most four
lines in flight, its window.

A copy read is offered only when its subchannel has room for one read and one
write. Its grant takes a read-queue entry, counted towards
``QOS_CFG.BE_RD_CAP`` like a scrub read, and reserves a write-queue entry for
the line's copy write, so the copy write never waits for room and is never
dropped. The copy read is an ordinary read of the source line and follows
the same-line rules of any read. The copy write is a full-line write of the
destination line, inserted into the write queue in the cycle in which the
copy read's data is known:

* at the copy read's final decode, with the decoded (corrected) line, or
* at its forward, when a write to the source line that was queued before the
  copy read supplies the line. The copy write then carries that entry as it
  stands, data, byte mask and poison.

The bytes of a copy write that hold good data are every byte of a clean
decode, none of a UE, MISADDR or POISON decode, and the byte mask of the
entry it was forwarded from. A host write that coalesces into a poisoned copy
write clears its poison when its bytes, those of earlier coalesced writes and
these good bytes together fill the line, as in the entry it was copied from.

The insertion can come one cycle after that cycle when the decode path is
busy, which only delays the copy. A copy write always takes its reserved
entry and never coalesces into an older entry of its line. It stays behind
any open write to the destination line, and WRs to the line keep their
order.

A copy read whose first decode is UE or MISADDR is retried like a host read
while ``RAS_CFG.RETRY_EN`` is 1. When its final decode is UE, MISADDR or
POISON, the copy write is written with the poison pattern, and the decode
event is logged with requester 7. With ``RETRY_EN`` 0 the first bad decode
is final. The copy goes on, and every later read of that line returns SLVERR
(see `Poisoned lines`_), so the loss stays visible.

Copy window
~~~~~~~~~~~

A line of the window is locked from the grant of its copy read until the
insertion of its copy write. Neither a port nor the scrubber is granted a
request to a locked line. In the cycle in which the copy write is inserted,
the line's redirect switches to the destination, and from then on a grant to
the line goes to the destination. The lock is released with it, and a waiting
request to the line is eligible again at the latest in the second cycle after
the insertion. Lines of the window do not meet in the queues, because each
has its own source and destination.

The table gives the outcome when a request to a line X meets X's copy. The
source S and the destination D are physical lines, and "before", "during"
and "after" refer to the grant of the request.

.. list-table:: Requests to a line that is copied
   :header-rows: 1
   :widths: 16 28 14 42

   * - Request
     - Granted before X's copy read
     - During the lock
     - Granted after X's copy write was inserted
   * - Read
     - Read of S. It forwards from a queued write to S, or reads S, which the
       copy does not change. Its retry reads S again.
     - Waits
     - Read of D. It forwards from the copy write while that is queued, and
       otherwise reads D.
   * - Full write
     - Write of S. If its entry is still open when the copy read is granted,
       the copy read forwards from it, so D gets its data.
     - Waits
     - Write of D. It coalesces into the copy write while that entry is open
       and no read is matched to it, otherwise it takes an entry behind it.
   * - Partial write
     - Write of S with its merge read of S. A copy read granted while it is
       queued waits for the merge and forwards the merged line.
     - Waits
     - Write of D. It coalesces into the copy write as above (the entry is
       full, so no merge read is needed), or takes an entry and merges with D
       after the copy write's WR.
   * - Scrub read
     - Read of S. If the copy read is granted while the scrub read is in
       flight or its write-back waits, the write-back is dropped and counted
       in ``SCRUB_WB_DROPS``.
     - Waits
     - Read of D, with the usual write-back rules at D.

No write to S is granted after the copy read, because the lock and then the
redirect keep every request away from S. A write to S that is still open at
the copy read's grant was granted before it, and the copy read forwards from
it. The copy write therefore carries exactly the line as it stood at the copy
read's grant, and every request granted after the lock goes to D. A host
request is never sent to a line that a copy has moved or is moving.

Bank sparing
~~~~~~~~~~~~

A sparing request for bank F of a (subchannel, rank) marks F spared in
``REP_SPARE`` and copies every line of rows 0 to ``base - 1`` of F to the
locations of the redirect function (``REP_STATUS.STATE`` 6). While the copy
runs, the lines below the copy's next line and outside the window are served
from the lenders, the lines of the window are locked, and the lines above are
served from F. When the last copy write is inserted, F is served from the
lenders for good, the row table entries and the candidate flag of F are
cleared, and the outcome is ``DONE``.

``REP_SPARE`` can also be written, only while ``CTRL.ENABLE`` is 0. A write
sets or clears the redirect of each byte written at once, with no copy. After
a reset, which clears every redirect, software restores a spared bank this
way once it has initialized the memory, before it sets ``ENABLE``.

PPR
~~~

A PPR of row r of bank B runs through these states of ``REP_STATUS.STATE``:

#. ``COPY_IN`` (1). The 128 lines of r are copied to the staging row, line
   by line as above, and each line is served from the staging row once it
   is copied.
#. ``WAIT_WINDOW`` (2), for an automatic request only. Row r is served from
   the staging row. The repair waits until the frame window of the
   subchannel has at least ``PPR_LEN + 16`` cycles left.
#. ``QUIESCE`` (3). The scheduler quiesces the rank of r as for self-refresh
   entry: every request that was queued to the rank before the quiesce
   leaves the queues first (reads including their retries, merge reads and
   writes), then no new ACT or column command is issued to the rank and
   every bank of the rank is closed. No new request can reach row r, because
   all its lines are redirected by then. Once the rank is quiet the
   sequence's room is checked. It must fit the refresh debit room of the
   rank, the cycles left before its debit reaches the cap less 32,
   ``PPR_LEN <= (REF_CFG.DEBIT_CAP - debit) x TIM6.REFI - t - 32``, where t
   is the count of the rank's refresh timer, the cycles since its last step
   (``DEBIT_CAP`` or ``REFI`` 0 count as 1, and the room is 0 when this is
   not positive). The check uses values up to four cycles old, and the
   32 cycles cover them, the start of the sequence and the release after it,
   so a sequence that fits is released before the debit reaches the cap.
   For an automatic request the sequence must also end
   in the frame window, ``PPR_LEN + 16 <=`` the window's cycles left. If the
   room is too small the rank is released, an automatic request that misses
   only the window goes back to ``WAIT_WINDOW``, and one that misses the
   debit room is refused with ``DEBIT`` after the row is copied back.
   Note that the quiesce itself takes cycles of the window, so a window
   only a little longer than ``PPR_LEN + 16`` can pass the check of
   ``WAIT_WINDOW`` and miss this one in every frame. Such a request is not
   refused. It waits, and the requests behind it in the FIFO wait too,
   until ``REF_WINDOW.LEN`` is raised. The same holds for a window of
   exactly ``PPR_LEN + 16`` cycles: it is not refused with ``WINDOW``, and
   its cycles left never reach ``PPR_LEN + 16`` at the ``WAIT_WINDOW``
   check.
#. ``SEQUENCE`` (4). The bit of the rank and bank group of r in ``PPR_RES``
   clears, and steps 0 to ``PPR_CFG.STEPS - 1`` of the PPR table run on the
   rank. A step whose ``CMD`` is ACT, PRE or MRW issues that command to the
   rank, with the bank group, bank and row of r for ACT and PRE and the
   step's ``PAYLOAD`` for MRW, and then waits ``WAIT`` cycles. Any other
   ``CMD`` waits ``WAIT + 1`` cycles. Commands take the row command slot
   through the scheduler's normal pick, so every DRAM timing rule holds
   between them and the commands before and after, and the table's waits
   need to cover only the PPR timings of the device. The table decides
   whether the repair is soft or hard.
#. ``COPY_OUT`` (5). The rank is released, and the staging row is copied
   back to row r. Each copied line is served from row r again. At the end
   the redirect of r is cleared, the row's table entry is cleared, and the
   outcome is ``DONE``.

``PPR_LEN`` is the sum of ``WAIT + 1`` over the steps in use, saturating at
``0xFFFF_FFFF``. It follows a write of the table or ``PPR_CFG`` within six
cycles of the write, and the ``WINDOW`` check of a request taken from the
FIFO follows it one cycle later. The table and ``PPR_CFG`` are refused while
``REP_STATUS.BUSY`` is 1. The 16 cycles added to ``PPR_LEN`` cover the issue
of the first command and the end of the last wait.

Refresh during repair
~~~~~~~~~~~~~~~~~~~~~

Copies are ordinary reads and writes, so refresh, RFM and victim refresh go
on as usual while they run. A PPR holds its rank from the start of
``QUIESCE`` to the end of ``SEQUENCE``, or to its release when the room check
refuses it, and refresh of the rank is treated differently in the two parts
of that hold.

While the requests queued to the rank drain, the rank gets only forced
refresh: a REFab or REFsb forced at ``DEBIT_CAP`` (REFsb when no REFab fits
the window) and a REFsb forced by a waiting RFMsb. RFM and victim refresh
issue to it as usual. New requests to the rank still enter the queues and
can issue while the drain goes on, but the drain does not wait for them, and
from its end they get no ACT or column command until the hold ends. Its
postponable refresh (a REFab pulled into a frame window while the
debit is above the floor, or a REFab or REFsb while the debit is positive)
waits to the end of the sequence, as its SRE does, so that optional
refreshes do not lengthen the drain. A postponable request that is offered
when the quiesce starts is withdrawn unless it issues in that cycle. The debit can therefore climb during the
drain, and the room check at the quiet point sees the higher debit, but a
forced refresh still issues when the debit reaches the cap. The drain ends
once the last request that was queued at the start of the quiesce has left
its queue and the rank has no forced REF waiting, so a forced REF that comes
up during the drain always issues before the closing.

For example, an automatic PPR's quiesce starts when its frame window opens,
which is also when a REFab of the rank is pulled into the window. That REFab
is postponable, so it waits to the end of the sequence instead of adding
tRFC1 and the row misses after it to the drain.

From the closing of the rank's banks (the end of the drain) to the end of the
sequence, the rank gets no REFab, REFsb, RFM or victim refresh, while its
refresh timer and debit go on. A REF that the scheduler had already begun on
the rank is withdrawn when the closing starts, and an RFM or victim refresh
that had already begun finishes in it. The other rank is refreshed as usual.
Because the row-hammer unit offers one request at a time, those of the other
rank of the subchannel wait behind one of the held rank. ACTs to a bank at
its row-hammer limit stay held. After the sequence, or after the release of a
refused one, refresh of the rank catches up by the normal rules.

The closing ends in the first cycle in which every bank of the rank is
closed, a rank-wide command to the rank is legal again and no maintenance
operation runs, so that the sequence's first command does not wait for the
tRFC of a refresh late in the drain. With no read retry waiting, the closing
takes at most the larger of ``WR + 4 x 32 + RP + 2`` and
``RFC1 + 2 x 32 + RP + 2`` cycles from the end of the drain. The 32 banks of
the rank close one PRE at a time, two cycles apart, the first at most ``WR``
after the last WR of the drain, or the rank waits out the tRFC1 of a REFab
issued at the end of the drain. One operation of the other rank can finish
after that, at worst a REFab that closes its own 32 banks in
``2 x 32 + RP + 2`` cycles (see `Inside a frame`_). At reset values the bound
is ``118 + 64 + 6 + 2 = 190`` cycles, well below tREFI (``REFI`` 1,560), so
at most one step of the debit falls into the closing. A rank in
self-refresh closes only after its SRX and tXS, and its debit does not move
while it is in self-refresh.

The debit of the rank never passes ``DEBIT_CAP``, a hold included. When the
closing starts, the rank has no forced REF offered to the scheduler. Its debit
can still be at the cap, if the step that brought it there came in the last
cycles of the drain or while the refresh unit was serving a forced request
of the other rank, and otherwise at most one step falls into the closing.
Either way the room is 0 at the check once the debit is at the cap, so the
sequence is refused with ``DEBIT``, the rank is released and its forced
refresh follows the release. Counted from the step, that refresh issues
within the latency of a forced refresh of the other rank, the closing bound,
a few cycles of check and release, and its own latency (see `Inside a
frame`_), about ``207 + 190 + 207`` cycles at reset values, well inside the
tREFI before the next step. A sequence that fits the room is released before
the debit reaches the cap (see `PPR`_), and the normal rules take over from
there.

Self-refresh and a PPR of the same rank do not overlap. A rank in
self-refresh is not quiet, so a PPR on it waits in ``QUIESCE`` while
``CTRL.SR_REQ`` keeps the rank in self-refresh. The SRX that follows the
clearing of ``SR_REQ`` is still issued to a quiesced rank, and the sequence
starts once the rank has left self-refresh and is quiet.

Poisoned lines
~~~~~~~~~~~~~~

The poison pattern gives ``S1 = 0x1C`` and ``S2 = 0x24`` in every codeword,
whatever the data. The decoder reports a line with these syndromes in all
eight codewords as POISON (see `Decode`_), with the syndrome word
``0x0FFF_241C``. A host read that decodes POISON is not retried and returns
SLVERR. The event is counted in ``ERR_CNT_POISON``, logged with ``TYPE`` 4
and raises ``IRQ_STATUS.POISON``, and the repair unit does not count it, so a
line that a copy wrote as poison never makes its row a candidate again. A
merge read that decodes POISON poisons its write entry, as a UE does. A
scrub read that decodes POISON is only logged.

Latency
~~~~~~~

Two waits are added by repair, and neither is part of the conditions of the
streaming latency requirement (see `Streaming latency`_).

A request to a locked line waits at the arbiter for the line's copy, and the
later requests of its port wait behind it, because a port offers one line at a
time. The wait ends at most two cycles after the copy write's insertion, so it
is at most the time from the copy read's grant to that insertion, plus 2
cycles. That time is the latency of a best-effort read, which becomes urgent
only at ``SCHED_CFG1.BE_CAP``, from its grant to its decode (13 cycles from
the RD on the DFI with the values of the unloaded table), plus a retry when
the first decode is bad, plus one cycle when the insertion slips.

A request to a rank in its PPR sequence waits for the sequence. From the
start of the quiesce it waits for the requests queued to the rank before it,
the closing of the banks (``RP`` after the last PRE), ``PPR_LEN`` and up to
16 more cycles, and then for its own path.

The copy engine's own traffic is limited by ``REP_PACE`` and
``COPY_WEIGHT``. The streaming latency test is also run with a bank copy in
progress at the reset pace (see the test plan, Repair and sparing tests).

Reset during repair
~~~~~~~~~~~~~~~~~~~

A reset clears every redirect, the copy and its window, the PPR state and
the rank's quiesce, the FIFO, the row table, the bank counts, the failed
devices and the repair registers, ``REP_CFG`` included, together. The DRAM
contents are undefined after a reset in any case, so nothing of a copy in
progress is kept. After a reset in mid-copy every line maps to its logical
location again, and after a reset in mid-sequence the device may hold a PPR
mode that the sequence entered, so software initializes the memory (with a
device reset in the init table) before it uses it. An access presented in the
first cycle after a reset is accepted and waits for ``CTRL.ENABLE`` as
described in `Reset`_, and it is served at its logical location. To keep a
bank that was spared before the reset out of use, software writes its
redirect to ``REP_SPARE`` before it sets ``ENABLE``.

DFI-style interface
-------------------

Commands
~~~~~~~~

Slot 0 carries row commands and init commands. Slot 1 carries RD and WR. A
command leaves the scheduler in one cycle and appears on the DFI in the next
(the PHY port registers it). ``cs`` selects ranks with one bit per rank,
active high. The scheduler always sets exactly one bit, and init commands may
set both. Every field that a command does not use is 0, and every field is 0
while its slot's valid is 0.

.. list-table:: Command codes and field use
   :header-rows: 1
   :widths: 8 8 6 14 10 10 20 8 16

   * - Code
     - Cmd
     - Slot
     - ``cs``
     - ``bg``
     - ``ba``
     - ``addr``
     - ``ab``
     - ``payload``
   * - 0
     - NOP
     - none
     - (never driven)
     -
     -
     -
     -
     -
   * - 1
     - ACT
     - 0
     - rank
     - bg
     - ba
     - row
     - 0
     - 0
   * - 2
     - RD
     - 1
     - rank
     - bg
     - ba
     - column in 6:0
     - 0
     - 0
   * - 3
     - WR
     - 1
     - rank
     - bg
     - ba
     - column in 6:0
     - 0
     - 0
   * - 4
     - PRE
     - 0
     - rank
     - bg, or 0 if ab
     - ba, or 0 if ab
     - 0
     - 1 all banks
     - 0
   * - 5
     - REF
     - 0
     - rank
     - 0
     - ba (sb), 0 (ab)
     - 0
     - 1 REFab, 0 REFsb
     - 0
   * - 6
     - RFM
     - 0
     - rank
     - 0
     - ba (sb), 0 (ab)
     - 0
     - 1 RFMab, 0 RFMsb
     - 0
   * - 7
     - MRW
     - 0
     - rank mask
     - 0
     - 0
     - 0
     - 0
     - from the step
   * - 8
     - SRE
     - 0
     - rank
     - 0
     - 0
     - 0
     - 0
     - 0
   * - 9
     - SRX
     - 0
     - rank
     - 0
     - 0
     - 0
     - 0
     - 0
   * - 10
     - MPC
     - 0
     - rank mask
     - 0
     - 0
     - 0
     - 0
     - from the step

Codes 11 to 15 are not used by the scheduler. An init step drives whatever code
it holds. A REFsb or RFMsb acts on bank ``ba`` of every bank group of the
rank. The column of RD and WR is the line index within the row (128 lines of
64 bytes per row and subchannel). The scheduler issues RFM only as RFMsb and
REFab only inside a frame window (or with ``SB_MODE = 0``).

Write data
~~~~~~~~~~

The order of beats, devices and codeword symbols within ``wrdata`` and
``rddata`` is given in `Lanes`_. For a WR on the DFI in cycle *t*,
``wrdata_en`` is high in cycles ``t + WL`` and ``t + WL + 1`` exactly
(``WL = TIM4.WL``). Cycle ``t + WL`` carries beats 0 to 7 (line bytes 0 to 31)
and the next cycle beats 8 to 15. Write data of successive WRs can follow each other
with no gap. ``wrdata`` is 0 while ``wrdata_en`` is 0.

Read data
~~~~~~~~~

The PHY must return ``rddata_valid`` high for exactly two consecutive cycles
per RD, in RD order. The first data cycle comes 1 to 60 cycles after the RD's
DFI cycle. The first cycle carries beats 0 to 7 and the second beats 8 to 15.
Data of successive RDs can follow each other with no gap. The block takes
read data every cycle and never stalls it.

An RD is outstanding from the cycle after its DFI cycle until its second data
cycle. A cycle with ``rddata_valid`` high and no RD outstanding is dropped. It
adds 1 to ``RD_UNEXP_CNT`` and sets ``IRQ_STATUS.RD_UNEXP``, and the block
carries on. Every dropped cycle counts, so a stray two-cycle burst adds 2, and
dropped cycles of both subchannels in one cycle add 2.

``phy_ready`` does not gate commands or data. Software must not set
``CTRL.ENABLE`` before the PHY is ready.

Init sequencer
~~~~~~~~~~~~~~

Writing ``CTRL.INIT_START`` (with ``ENABLE`` 0, ``phy_ready`` 1 and the
sequencer idle) runs steps 0 to ``INIT_CFG.STEPS - 1`` of the table. Each step
drives its command on slot 0 of both subchannels in the same cycle, with
``cs = RANK_MASK``, ``ab = AB`` for PRE, REF and RFM, ``payload = PAYLOAD``
for MRW and MPC, and every other field 0. A NOP step drives nothing but
still takes its time.

For a ``CTRL`` write whose access cycle is *w*, the timing is as follows:

* ``STATUS.INIT_BUSY`` rises and ``STATUS.INIT_DONE`` clears in cycle
  *w + 2*;
* step 0 appears on the DFI in cycle *d0 = w + 4*, and step *k + 1* in cycle
  *d(k+1) = dk + WAIT_k + 1*, so steps with ``WAIT`` 0 are in consecutive
  cycles;
* ``INIT_BUSY`` falls and ``INIT_DONE`` rises in cycle *dS - 1*, one cycle
  before a step S (S = ``STEPS``) would have appeared, which is *w + 3* with
  ``STEPS = 0``.

The sequencer checks no DRAM timing, so the waits in the table must cover
them.

Errors
------

.. list-table:: Error cases
   :header-rows: 1
   :widths: 34 66

   * - Case
     - What the block does
   * - AXI burst outside every enabled window of its direction
     - DECERR (B, or every R beat with ``rdata`` 0), no DRAM access,
       ``PORT_DECERR`` + 1, ``IRQ_STATUS.DECERR``.
   * - AXI burst whose highest byte is at or above ``2^RANGE_BITS``
     - The same as a firewall miss.
   * - AXI burst crossing a 4 KB boundary
     - Checked and split as any burst.
   * - Other AXI protocol violations (a WRAP length other than 2, 4, 8 or 16,
       an unaligned WRAP, ``AxSIZE`` above 5, a wrong ``wlast``, strobes
       outside the active lanes)
     - Not specified.
   * - Exclusive access
     - Performed as a normal access, OKAY.
   * - Correctable read
     - Corrected data, OKAY, CE event.
   * - Uncorrectable or misaddressed read
     - UE or MISADDR event, one retry (``RETRY_EN`` 1). Retry OK or CE gives
       data with OKAY, otherwise SLVERR on every beat of the line and a second
       event.
   * - Read of a poisoned line in the DRAM
     - Decodes POISON, which gives SLVERR on every beat of the line with no
       retry and a POISON event. With a further error in the line it decodes
       UE, so the same as an uncorrectable read.
   * - Read forwarded from a poisoned write entry
     - SLVERR on every beat of the line, no event.
   * - Uncorrectable merge read of a partial write
     - UE or MISADDR event. Unless the merge takes nothing from the DRAM, the
       entry is poisoned and written with the poison pattern, and later reads
       of the line get SLVERR until a full line is written.
   * - Scrub read uncorrectable or misaddressed
     - Event, no write-back.
   * - Scrub write-back with an open write to the line queued, a host write
       to the line inserted while it waits, fewer than three free write-queue
       entries, or another write-back still waiting
     - Dropped, ``SCRUB_WB_DROPS`` + 1.
   * - Error log full
     - Record dropped, event still counted, ``ERRLOG_STATUS.OVF`` and
       ``IRQ_STATUS.LOG_OVF`` set.
   * - ``rddata_valid`` with no RD outstanding
     - Data dropped, ``RD_UNEXP_CNT`` + 1, ``IRQ_STATUS.RD_UNEXP``.
   * - APB access to an unmapped or unaligned address
     - ``pslverr``, read data 0, no effect.
   * - APB write to a read-only register
     - ``pslverr``, no effect.
   * - APB write to timing, map or hash registers while enabled
     - ``pslverr``, no effect.
   * - APB write to init registers while enabled or while init runs
     - ``pslverr``, no effect.
   * - ``INIT_START`` with ``ENABLE`` 1 (or set by the same write),
       ``phy_ready`` 0, or the sequencer busy
     - ``pslverr``, the whole ``CTRL`` write has no effect.
   * - ``ENABLE`` 1 while the sequencer is busy
     - ``pslverr``, the whole ``CTRL`` write has no effect.
   * - Reset in mid-traffic
     - Everything in flight is dropped, no response is given for it, and the
       DRAM contents are undefined. Ports are not ready from the first edge
       that samples ``rst_n`` low until the logic has left reset (Reset).
   * - ``CTRL.ENABLE`` cleared in mid-traffic
     - No new grants or commands. Commands already issued complete, and queued
       requests wait for ``ENABLE``.

Streaming latency
-----------------

The streaming class must see at most 192 cycles from AR acceptance to the first
R beat on every request, under the load of the requirements (four streaming
ports at 60% of peak, host and write-back ports saturating with random traffic
at 50% row misses, refresh and row-hammer mitigation active). This section
adds up where the cycles go, with the reset values of the DDR5-3200 timing set.

Unloaded path
~~~~~~~~~~~~~

A read that hits an open row in an idle controller takes 27 cycles. The device
read latency is an assumption of the budget: the first data cycle comes 7
cycles after the DFI RD (CL = 26 DRAM clocks is 6.5 cycles, rounded up). A
real PHY adds its own delay, and every further cycle of read latency adds one
cycle to every sum in this section.

.. list-table:: Unloaded row-hit read
   :header-rows: 1
   :widths: 70 30

   * - Stage
     - Cycles
   * - Port: AR acceptance, firewall and range check, split
     - 3
   * - Map register
     - 1
   * - Arbiter grant (registered insert)
     - 1
   * - Queue insert
     - 1
   * - Pick, two stages
     - 2
   * - PHY command register (RD on the DFI)
     - 1
   * - Device read latency to the first data cycle (assumption)
     - 7
   * - Second data cycle
     - 1
   * - PHY read registers (DFI to decoder)
     - 2
   * - Decode
     - 3
   * - Skid, return crossbar and return buffer write
     - 3
   * - Return buffer read and R output register
     - 2
   * - Total
     - 27

Events in front of a streaming read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A streaming read waits among the other reads until it becomes urgent, one
cycle after its age reaches ``STREAM_CAP``. From then on the rules of
`Command choice`_ leave it only these events in front, on its bank X:

* one column command to X that was picked before the urgency reached the
  pick (a drain WR or a merge read), and the write recovery of X that
  follows it, because a drain ends at once and no write issues a command to
  X while the read waits;
* one victim row of X that maintenance took before the urgency. No other
  victim row of X starts until the read's RD, so the second row of its pair
  waits, unless the wait of X was marked before the read turned urgent (see
  the cases below);
* one forced REFsb or forced RFMsb covering X. When it becomes the
  maintenance operation after that victim row, it first closes the other
  seven banks of its set;
* at the column slot, older urgent reads and retries, one REF offer of the
  rank, and one column command of another request to another bank, picked
  before the rank hold applies.

Maintenance cannot stack beyond that for these reasons:

* all-bank refresh is issued only inside a frame window and only if its tRFC1
  ends before the window closes, so inside a frame refresh is REFsb;
* a refresh or RFMsb that is not forced waits while a streaming read to its
  banks is queued;
* maintenance is serialized, a due REFsb goes before a pending RFMsb and the
  activation count is checked again after it;
* before an RFMsb starts, if the REFsb of that bank group could become forced
  before the RFMsb ends, the REFsb is issued first in its place;
* a forced RFMsb cannot follow a forced REFsb closely, because the REFsb
  takes ``RAA_IMT`` from the count and ACTs to the bank are at least tRC
  apart;
* the read's own ACT passes the aggressor hold of X once per pending victim
  refresh, so the victim refreshes of other banks do not stand in front of
  it, and no victim row of X starts between that ACT and the read's RD;
* once an earlier read has used that pass, no victim row of X starts while
  the read waits for its ACT to another row of X, if the read was urgent
  when the wait of X was marked.

Maintenance of other banks can run while the read waits, but it does not
delay it. A victim refresh of another bank in progress when the forced REFsb
of X is requested delays the REFsb, but the REFsb blocks X only once it has
become the maintenance operation, so the read issues its own PRE, ACT and RD
meanwhile. The PREs with which a forced operation closes other banks do not
hold the read's ACT either, unless another urgent read waits in that
operation's banks. The ACT then yields to a PRE, which costs it at most one
cycle because the operation offers a PRE only every other cycle, and the
read is not behind forced work of its own while that operation runs.

.. list-table:: Worst case at reset values
   :header-rows: 1
   :widths: 46 10 44

   * - Term
     - Cycles
     - Bound
   * - AR to queue entry (port, map, grant, insert)
     - 6
     - Unloaded path
   * - Wait for the port's own slot
     - 7
     - Reset slot table, one slot in eight per port, and a slot is used every
       cycle while any requester is eligible
   * - Line of the port's previous burst still waiting for its grant
     - 5
     - The port offers its lines in order. At 4 lines per 27 cycles against
       4 own slots per 32, the first line of a burst can wait for the last
       line of the one before (round-robin slots not counted)
   * - Wait for a read-queue entry
     - 0
     - The port is below ``RQ_GUAR``, or best-effort reads leave it room under
       ``BE_RD_CAP``
   * - Wait in the queue until urgent
     - 16
     - ``STREAM_CAP + 1``
   * - WR or merge read to X picked before the urgency
     - 1
     - It issues in the second cycle of urgency at the latest
   * - Write recovery and precharge of X
     - 25
     - ``WR + RP``. The drain has ended and no write opens or closes X, so
       whether the drain's writes hit their rows does not matter
   * - Victim row on X
     - 19
     - ``RC``, from the victim ACT to the next ACT of X. The row started
       before the urgency, and the second row of its pair waits for the RD,
       because the wait of X was not marked before the urgency
   * - Forced REFsb closing the rest of its set
     - 16
     - Seven maintenance PREs two cycles apart and the hand-over, after the
       victim row's PRE. Their tRP overlaps the ``RP`` counted in ``RC``.
       ACTs of other urgent reads do not take the row slot from them, because
       the read waits in the set
   * - One forced REFsb or RFMsb
     - 52
     - ``RFCSB`` or ``RFMSB``
   * - Hand-over of the maintenance commands
     - 2
     - The victim requests and offers are registered. Most of it overlaps
       with tRFCsb and tRP
   * - ACT window
     - 4
     - ``FAW - 3 x RRD_S``, four ACTs of other requests just before the
       read's ACT is legal
   * - ACT to RD of the read
     - 6
     - ``RCD``
   * - Column slot
     - 10
     - Two older urgent reads, on the other rank at worst (``2 x RTR``), one
       column command of another request on the other rank issued in the
       read's first cycle of urgency, before its RD is legal (``RTR - 1``),
       and one REF offer of the rank holding the column pick (2). An RD of
       the other rank picked in the two cycles after the read's ACT costs
       nothing while ``RCD`` is at least ``RTR + 3``, as at reset
   * - RD to first R beat
     - 20
     - Unloaded path, from the PHY command register on, and one cycle of the
       return crossbar, which alternates between the subchannels
   * - Total
     - 189
     -

The terms after the urgency add up to 135 cycles, the bound that the
scheduler checker puts on the wait of the oldest urgent read. The total
stays at or under 192 cycles for every mix of the requirement's load: drain
writes at 50% row misses, the host port's random reads and writes, refresh,
RFM and victim refresh. The host's reads cannot pass the urgent read, its
row hits cannot hold X open, and its writes are stopped before they open a
row on X. Without row-hammer control (no victim row, and the forced REFsb
then closes its set while X recovers from the WR) the total is 154 cycles.

The worst case is built on one bank X from the ports and registers as
follows, all times counted from the cycle in which the read R turns urgent
(``STREAM_CAP + 1`` after its queue entry):

1. A drain of writes to rows of X other than R's row is at work, so that a
   WR to X issues in the cycle before R turns urgent or in its first two
   cycles of urgency.
2. An aggressor row of X (not R's row) reaches ``MG_THRESH`` early enough
   that the first victim row of its pair is handed over and started by the
   scheduler in the same cycle as that WR or right after it, before the
   urgency. The victim row waits for the WR's recovery, is activated and
   precharged, and the second victim row waits for R.
3. The REFsb round of X's rank is forced (debit at ``DEBIT_CAP``) with X's
   bank address next, and it is requested after the victim row has started,
   so that it becomes the maintenance operation when the victim row ends.
   The other seven banks of X's set (same rank and bank address, every bank
   group) have rows open at that time.
4. Four ACTs of other requests to R's rank issue just before R's ACT is
   legal, after tRFCsb.
5. Two older streaming reads to other banks on the other rank are urgent
   when R's RD becomes legal, and a REF offer of R's rank holds the column
   pick for two cycles. The column command of another request that the
   table counts needs R's RD to be legal in its first cycle of urgency,
   which steps 1 to 3 rule out, so in this build that term is an upper
   bound.

Steps 1 to 3 make 121 of the 135 cycles after the urgency at reset values,
and steps 4 and 5 the other 14.

A port returns R beats in AR order, so the first beat of a burst can also wait
for the last line of the port's previous burst. At the load of the
requirement each streaming port sends a burst of four lines every 27 cycles.
The last line of a burst takes its port slot at most ``3 x 8`` cycles after
the first, so it enters its queue at most ``6 + 7 + 24 - 27 = 10`` cycles
after the AR of the next burst, earlier than the 18 cycles the table allows
for the next burst's first line. The table bounds that line the same way
from its own entry, and only its two beats are then in front of the next
burst's first beat.

The bound is therefore a condition on software and on the traffic. The sum
exceeds 192 cycles in these cases:

* ``STREAM_CAP`` above 18 while victim refreshes can run. With row-hammer
  control off (``RH_CFG0.EN`` 0), ``STREAM_CAP`` may be up to 53.
* Urgent reads to different rows of bank X. Each older one to another row
  adds about ``RC`` (19 cycles), because the rows are opened in age order,
  and an older urgent read that hits the open row issues its RD before the
  read's PRE. Younger reads take no RD on X from the read's second cycle of
  urgency until its RD, so they add nothing. The streams of the
  requirement's load read the same rows at the same time, so they meet this
  case only at row boundaries.
* An urgent read on X that is younger than a read held by its aggressor row
  after the pass. The victim refresh of X waits only for the reads older
  than the held read, so both victim rows and the held read's row cycle can
  stand in front of the younger read, about ``2 x RC`` over the table (about
  227 cycles).
* A forced REFsb of the read's set that becomes the maintenance operation
  between its ACT and its RD. It closes the row, and the read needs
  ``RFCSB``, ``RP`` and a second ACT (about 196 cycles). If that ACT was the
  read's aggressor pass, the pass is used, and both victim rows of X can
  stand in front of the second ACT as well.
* A forced REFab (tRFC1, 118 cycles) in front of the read. All-bank refresh
  is made only inside a frame window, so this needs streaming reads queued
  while a window is open.
* A starved write (see `Command choice`_), whose drain issues one WR ahead of
  the urgent read. This adds up to ``RTW + RP + RCD + WTR_L`` (32 cycles) and
  needs urgent reads to cut every drain for ``WR_CAP`` cycles.
* A streaming read to a line with an open partial write. It is forwarded
  after the merge read of that write, which has no urgency.
* A second urgent read to the aggressor row of X while the same victim
  refresh is still pending, after the first has used the pass, in a cycle in
  which no victim refresh of another bank is handed over (row-hammer control
  has that of X or none). It is held until both victim rows of X are done.
  Its pair is handed over before other
  banks' victim refreshes and its two rows go ahead of forced work on other
  banks. In front of the first row stand the maintenance operation in
  progress (up to 46 cycles, a victim row of another bank after a WR) and
  the RDs of the reads marked when the read was held. A forced REFsb of X
  still goes before the pair or follows it, with the closing of its set.
  With X closed when the pair starts and no marked read the sum is
  ``34 + 2 x 19 + 52 + 16 + 2 + 4 + 6 + 10 + 20 + 46 = 228`` cycles. The
  held read is not urgent before its cap, so a drain WR to X can issue just
  before the first victim row and add up to ``WR + RP`` (25), 253 cycles in
  all. Each marked read to a row of X other than the open one adds about
  ``RC`` (19) in front of the first victim row. Reads that turn urgent after
  the marking add nothing. At the requirement's load the other three
  streaming ports have at most one row of X each outside row boundaries, so
  the held read waits at most about ``253 + 3 x 19 = 310`` cycles. A REFab
  in progress (72 cycles) needs a frame window, like the forced REFab above.
  If row-hammer control hands over another bank's victim refresh while the
  read is held, the read's ACT passes again, unless the aggressor row has
  already taken E ACTs. In that case the other pair comes first. It waits
  only for the urgent reads of its own bank that were marked in the cycle
  after the read was held, and forced work may go ahead of it.
* An urgent read on a bank whose wait was marked before the read turned
  urgent, while that bank's victim refresh is still pending. The victim
  rows do not wait for it, so both rows of the pair can stand in front of it
  where the table counts one, which adds ``RC`` (19), 208 cycles in all.
  The held read's own ACT follows the pair, and when the held read is the
  older, a read to another row of the bank also waits for that row, as in
  the case of urgent reads to different rows above. The case needs a read held after the pass on that
  bank, or on another bank while this bank's victim refresh is handed over.
* A forced REFsb of X that becomes the maintenance operation between the
  read's ACT and its RD, behind the victim row of the table. It closes the
  read's row once tRAS has passed, so the read takes a second ACT after
  tRFCsb. The REFsb then follows the read's ACT instead of the victim row's
  PRE, which adds ``RAS + RP + FAW - 3 x RRD_S`` and loses the 16 cycles of
  closing its set to the overlap with tRAS, for about 196 cycles in all.
  The rule that a forced refresh stops column commands to its banks from
  the cycle it is forced leaves no room for the read's RD.
* An aggressor row that has taken E ACTs while its victim refresh is
  pending. Row-hammer control hands over one pair at a time, the lowest
  bank first, and a pair takes about ``2 x RC`` (38 cycles). An urgent read
  to the row is then held while the pairs of other banks run, so a read
  held on the k-th bank of that order also waits for ``k - 1`` pairs. With
  a low ``MG_THRESH`` the streams bring the rows of many banks to M
  together, but their reads stay far below E. For example, four streaming
  ports at about 60% of peak with ``MG_THRESH`` 16 keep victim refreshes
  pending on many banks of a subchannel at once.
* Timing values, a slot table with longer gaps between the port's own slots,
  or a device and PHY read latency above the values used in the table. Each
  adds its increase to the sum.
* ``RAA_IMT`` and ``RAA_MMT`` well below their reset values. The table counts
  one forced RFMsb in front of the read, which holds because an RFMsb lowers
  the count by ``RAA_IMT`` and the next one needs that many ACTs again. With
  small thresholds RFMsb commands on the read's bank group follow each other
  closely enough to stack with the other terms.
* A streaming port that sends its bursts closer than the load of the
  requirement, so that the lines of its earlier bursts still wait in front
  of the first beat.
* A read retried after an uncorrectable or misaddressed decode. A retry holds
  every other read while it waits for its RD, up to ``WR + RP + RCD`` (31
  cycles) when its bank has just taken a WR to another row, and a host read
  with a bad first decode adds one such hold each time. A streaming read's
  own retry issues at the earliest 16 cycles after its first RD.
* A streaming read to a line that the copy engine has locked, or to a rank
  in its PPR sequence. Both waits are given in `Repair and sparing`_.

The streaming latency test reports the maximum it measures over every
request.
