Khondalite-GW design description
================================

Khondalite-GW joins six CAN FD buses to a redundant TSN backbone of two
1 Gb/s Ethernet ports. CAN frames are classified on arrival, written once
into a shared buffer of 2,048 cells of 32 bytes, and packed at each stream's
slot into one container frame that leaves on the express interface of every
port in the stream's port mask. Containers received on either port pass
IEEE 802.1CB vector recovery, are unpacked, and their frames are released to
the CAN controllers at container time plus a per-stream latency, in ID order.

Clock, reset and time
---------------------

One clock at 333 MHz drives every register and interface, so the block has
no clock crossing. One synchronous reset clears the control state, and an
init sweep of at most 2,112 clocks then builds the free list and clears the
tables and counters. Every input refuses transfers until the sweep ends, and
every receive input then waits for a frame boundary.

The time base keeps a PTP view (48-bit seconds, 30-bit nanoseconds and a
32-bit fraction) and a 64-bit linear nanosecond view. The host's gPTP servo
sets the increment added each clock. You arm a step with a target time and a signed
offset, and it is applied to both views in the clock where the time reaches
the target. A third count advances with the same increment but is never
stepped. Ages, timeouts and token refills are measured on it, so a step can
neither expire fresh frames nor reset an FRER stream. Units compare times as
32-bit wrap-safe differences, and only the cycle timers use the full 64
bits.

Data movement
-------------

A frame is written into cells once by the unit that produces it and read
once by the unit that consumes it. Between them only the ownership of cells
moves, through the cell fabric. A cell has one owner at any moment. The
producer owns it from allocation until the sink accepts the flit that
carries it, and the sink owns it from then until it frees the cell. Where a
frame goes to several places the producer writes several copies. No
reference count is needed, because a CAN record is at most three cells and a
container goes to at most two ports.

.. list-table:: Producers and sinks
   :header-rows: 1

   * - Producer
     - Writes
     - Sends to (virtual channel)
   * - CAN ingress
     - one CAN record per destination
     - packer (scheduled), CAN egress for local forwarding (best effort)
   * - Ethernet ingress A and B
     - received frames
     - unpacker (scheduled) for container streams, host (best effort)
   * - Host ingress
     - frames from the host
     - Ethernet egress A or B (best effort)
   * - Packer
     - one container per port in the stream's mask
     - Ethernet egress A and B (scheduled)
   * - Unpacker
     - one CAN record per destination channel
     - CAN egress (scheduled)

Producers store and forward. A frame is written into cells as it arrives and
sent into the fabric only once it is complete and its verdict is known, so a
virtual channel is held for one flit per cell, never for a frame's time on
the wire. Each producer keeps one pending list per virtual channel and serves
the scheduled one first. When its best-effort list is full the next
best-effort frame is dropped as congested rather than stalling the producer.

Shared state
------------

Each piece of state that more than one agent updates (a queue's head and
tail, an account, a token bucket, an FRER stream, a counter) has a single
read-modify-write pipeline. Traffic, background walkers and register
accesses all enter it, and a read that meets an update in flight to the same
index takes the forwarded value.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Function
   * - Time base
     - ``kgw_time_base``
     - time views, increment, armed step, time and pulse outputs
   * - Registers
     - ``kgw_regs``
     - APB4 slave, table access with staging and commit, interrupt
   * - CAN ingress
     - ``kgw_can_ingress``
     - intake FIFOs, classification, policers, record writer
   * - Buffer manager
     - ``kgw_buf_mgr``
     - cell RAM, link RAM, free list, admission per account
   * - Cell fabric
     - ``kgw_cell_fabric``
     - six sources, six sinks, two virtual channels, credits, wormhole
   * - Packer
     - ``kgw_packer``
     - slot calendars, per-stream queues, deficit round robin, container
       build
   * - FRER
     - ``kgw_frer``
     - sequence generation, vector recovery for both ports
   * - Ethernet ingress
     - ``kgw_eth_ingress`` (two)
     - parser, stream identification, filter, gate, meter, recovery request
   * - Unpacker and CAN egress
     - ``kgw_unpacker``, ``kgw_can_egress``
     - container checks and fan-out, launch time, ID-ordered transmit queues
   * - Egress scheduler
     - ``kgw_egress_sched`` (two)
     - cycle timer, gate list, traffic class queues, guard band, hold,
       transmit engines
   * - Statistics
     - ``kgw_stats``
     - event intake and counter RAM
   * - Host port
     - ``kgw_host_port``
     - host messages in and out

Units are joined by SystemVerilog interfaces with modports, defined with the
shared package ``kgw_pkg``. The top ``kgw_top`` has flat ports only. Every
RAM sits behind ``kgw_ram_sp`` or ``kgw_ram_1r1w``, which place arrays over
4,096 bits on ASAP7 memory macros and smaller ones in flops. For a depth that
is not a power of two, the macro row select is one-hot over the rows that
exist and a flop array decodes each word, so no address reads past the end
of an array. Addresses must still be below the depth, which the wrappers'
bound checker asserts.

Buffer manager
--------------

The cell RAM is eight banks of 256 cells, the bank taken from the low three
bits of the cell index, each bank with one access per clock and a
round-robin arbiter over the clients. Cells are written whole because the
macros have no write mask. The link RAM holds each cell's next pointer, and
the free list is a FIFO of cell indices. Prefetch caches on both sides of
the free list let one allocation and one free complete in every clock.

Admission is per account. Each account has a reserved cell count and two
usage counts, reserved and shared. A cell is granted from the reservation
first, and beyond it from the shared pool only while the account's shared
usage is below the pool's free count shifted by a programmed amount (a
dynamic threshold with a power-of-two factor). Each cell records which of
the two it came from and returns there when freed. The pool's free count is
the free cells less the unused reservations, so lowering a reservation never
lets the pool over-count.

Cell fabric
-----------

The fabric follows the wormhole virtual-channel router of the reference
document on a hardware multicore communications API (its router section). A
flit is one cell handle with head and tail marks, and each sink has a
four-flit buffer per virtual channel for which the sources hold credits. A
round-robin arbiter per sink virtual channel grants a head flit, and the
granted source owns that virtual channel until its tail passes. Each sink takes one flit
per clock with the scheduled channel first, so best-effort traffic never
blocks scheduled traffic. The head flit carries a 96-bit descriptor with
everything the sink needs to queue the frame without reading its cells.

CAN ingress
-----------

Each channel has an intake FIFO of two maximum frames. A round-robin pick
feeds one classification pipeline. The key (channel, IDE, ID) is hashed four
ways into a 2,048-entry exact table whose four ways are read in parallel,
while 64 masked rules in flops are matched and priority-encoded in two
stages. An exact hit wins over a masked match, and with neither the
channel's default action applies. The result names a stream, a local-forward
channel mask and a policer profile. Every rule has its own token bucket,
updated by one pipeline with forwarding and refreshed by a walker. A passing
frame is written as a CAN record once per destination.

Slot calendar and packer
------------------------

Each port has a double-buffered calendar of up to 512 slots, sorted by
offset. You list a stream only in the calendar of the lowest port in its
mask. The packer runs its own cycle counter shifted ahead by the packing
lead, so slot ``i`` of cycle ``n`` fires a lead before its time
``start(n) + offset(i)``, which becomes the container time. Records wait in
one queue per stream and source channel, with queue state in one pipeline
shared by enqueue and dequeue and a descriptor RAM with each queue's head
prefetched. At a slot the packer drops records over the stream's maximum
age, takes records over the aging threshold first, fills the rest by
byte-deficit round robin across the channels, leaves what does not fit for
the next slot, and sends an empty container when nothing is pending. The
container is built once, one word per clock, and written once per port with
the same sequence number.

FRER
----

Sequence generation is a 16-bit counter per stream, read and incremented
once per container. Recovery follows the vector recovery algorithm of IEEE
802.1CB and is shared by both ports. Each stream keeps a recovery sequence
number, a history of up to 32 bits, a take-any flag and a last-accepted time
for the reset timeout. A receive context asks for a verdict only for a frame that
passed every other check, and its verdict waits for the reply. An arbiter
admits one request per clock from the four receive contexts into one
read-modify-write pipeline, and a duplicate pair arriving in adjacent clocks
is resolved by forwarding. A walker applies the reset timeout through the
same pipeline.

Ethernet ingress
----------------

Each port runs express and preemptable receive contexts at once, never
back-pressured in operation. The parser reads the destination MAC, VLAN tag,
R-TAG and EtherType, and stream identification looks up (destination MAC,
VID) in a four-way hashed table of 512 entries. Per stream there is a
maximum SDU, a stream gate and a two-rate three-color meter. Container
streams go to the unpacker, and PTP and other frames go to the host with
their ingress timestamp.

Unpacker and CAN egress
-----------------------

The unpacker reads each container twice. The first pass checks the header
and every record length, and any fault discards the whole container with one
reason. The second pass writes one CAN record per destination channel of the
stream's receive map. Every copy carries one launch time, container time
plus the stream's latency, converted once in the first pass to the count
that is never stepped, so a time step leaves the wait of every copy
unchanged wherever the copy is. CAN egress keeps a 32-entry queue per
channel sorted by ID in flops and compares launch times with the
free-running count. Frames that do not fit wait in a backlog of up to 255
frames per channel, each in a slot of its own with its descriptor, chained
per ID in arrival order. A key table in flops finds a frame's chain, and a
winner tree over the chains' first frames, kept in one RAM, gives the
earliest one for a refill. A queued entry not yet due goes back to the
backlog as soon as an earlier backlog frame needs its place, and the first
eligible entry in ID order is offered to the controller within one clock of
its launch time.

Egress scheduler
----------------

Per port a cycle timer starts cycles at base time plus a multiple of the
cycle time. A configuration change is armed with a base time that is
adjusted to the first cycle boundary far enough ahead for the packer's
calendar to swap a lead earlier. The gate list has two banks of 256 entries,
each an interval, eight gate states and an operation (set, set and hold, set
and release). Eight traffic class queues feed an express and a preemptable
transmit engine. A frame starts only if it ends before its class's gate
closes, a container never leaves before its container time, and the hold
request rises the hold advance before each set-and-hold entry. A step that
restarts the schedule drops the containers of slots fired before it, which
carry the count of restarts seen when they fired. The head
frame of each class has its first cell staged, so the first word follows a
gate opening within eight clocks.

Registers and statistics
------------------------

The APB4 slave decodes sixteen 4 KiB windows, one per unit. You reach the
tables indirectly. Writes to lookup tables are staged and applied by a
commit that pauses every lookup pipeline at a frame boundary. Every unit
reports drops and events to the statistics unit through small FIFOs that
back-pressure. The counters are 32 bits in RAM, updated by one pipeline with
forwarding that also serves register reads and read-and-clear.
