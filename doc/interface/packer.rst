Slot calendar and packer
========================

The packer (``kgw_packer``) collects CAN records from CAN ingress, keeps them in
one queue per stream and source channel, and at each slot of a stream builds
one container frame and hands one copy of it to the Ethernet egress of every
port in the stream's port mask. Each port has its own slot calendar and its own
cycle counter, which runs ahead of the port's gate list, so a container is built
and queued at the egress before its gate opens.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``clk``, ``rst_n``
     - in
     - Block clock and synchronous reset.
   * - ``operational``
     - in
     - Every unit has finished its init sweep. Until it is high the packer
       takes no flit, sends nothing and its counters stay idle.
   * - ``init_done``
     - out
     - The packer's own init sweep has finished (1,537 clocks after reset).
   * - ``csr``
     - unit
     - Register window 4.
   * - ``tables``
     - unit
     - ``TABLE_PACKER_STREAM``, ``TABLE_CALENDAR_A`` and ``TABLE_CALENDAR_B``,
       and the commit pause.
   * - ``stat``
     - reporter
     - Drop and container events.
   * - ``time_bus``
     - sink
     - ``linear_ns`` for the calendars, ``monotonic_ns`` for record ages.
   * - ``fabric_in``
     - consumer
     - Records from CAN ingress on the scheduled virtual channel.
   * - ``fabric_out``
     - producer
     - Container copies to ``SINK_ETH_EGRESS_A`` and ``SINK_ETH_EGRESS_B`` on
       the scheduled virtual channel.
   * - ``buffer``
     - client
     - Allocation on the stream's account, cell writes and reads, frees. The
       link port of the buffer manager is not used.
   * - ``cycle[0]``, ``cycle[1]``
     - follower
     - Cycle parameters of port A and port B.
   * - ``frer``
     - requester
     - One sequence number per container.

Records and queues
------------------

CAN ingress sends each record as one packet on the scheduled virtual channel,
head flit first with a ``desc_packer_t`` descriptor, one flit per cell and at
most three cells. The record occupies the cells from byte 0 of the first cell,
in the CAN record layout given under Container format. The packer reads
``stream``, ``channel``, ``length`` and ``intake_age`` from the descriptor and
does not look at the record bytes. ``sof_time`` is not used, because the record
carries its own timestamp. The best-effort lane of ``fabric_in`` is held not
ready, so a packet sent there is never taken.

At the tail flit the record is appended to queue (``stream``, ``channel``). Each
queue is first in, first out. Queue state (head, tail and count) for all
1,536 queues is kept in one RAM behind a single read-modify-write pipeline that
serves, in order, record arrivals, slot snapshots and record removals, with
forwarding between operations on one queue. The packer also keeps its own
frame descriptor for each queued record (next record, cell handles, length and
intake stamp), so a slot never waits for the buffer manager's link RAM.

A record is eligible for a slot when its tail flit was accepted before the
clock in which the slot's sequence request (``frer.req_valid``) is first
raised. A record whose tail flit is accepted later waits for the stream's next
slot. To make this exact, tail flits are held off for the seven clocks in
which the slot takes its snapshot of the six queues. While the slot removes
records, a tail flit is also held off in any clock where a removal uses the
queue pipeline. Other flits are not held.

Calendars and cycle counters
----------------------------

Each port has two calendar banks of 512 entries. One bank is operating and the
other is the admin bank. Table writes and reads of ``TABLE_CALENDAR_A`` (port
A) and ``TABLE_CALENDAR_B`` (port B) always address the admin bank of that port,
so the table index is the entry number 0 to 511 and never selects a bank. Each
bank has its own length (0 to 512 entries). After reset both lengths are 0 and
bank 0 is operating, so the first calendar is also written into the admin bank
and brought in by an armed change, exactly as later calendars are.

.. list-table:: Calendar entry (``TABLE_CALENDAR_A`` and ``TABLE_CALENDAR_B``, index 0 to 511)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``offset``
     - Slot time in nanoseconds from the start of the cycle.
   * - 39:32
     - ``stream``
     - Stream handle.
   * - 127:40
     - reserved
     - Write 0. Reads return 0.

You must sort the entries by offset and keep every offset below the cycle
time. List a stream only in the calendar of the lowest port in its port mask. The packer builds the copies that the stream's port mask asks for,
whatever calendar the slot comes from, so a stream listed in both calendars is
built twice per cycle.

The counter of a port uses the port's ``cycle_time``, ``base_time`` and
``packing_lead``. It runs ahead of ``linear_ns`` by the firing lead, which is
``packing_lead`` less the intake allowance of 1,521 ns, or 0 when
``packing_lead`` is below 1,521 ns. Cycle *n* starts at start(*n*) =
``base_time`` + *n* x ``cycle_time``. Slot *i* of cycle *n* fires when
``linear_ns`` plus the firing lead reaches start(*n*) + offset(*i*), and the
container time of the slot is start(*n*) + offset(*i*), in 64-bit linear
nanoseconds. Slots fire in entry order. Every comparison in the counter uses
the full 64 bits.

The intake allowance is the longest time from the handover of a CAN frame's last
beat to its record being eligible, without a commit pause or back-pressure. It
is 507 clocks: the worst-case intake time of 501 clocks to the head flit (CAN
ingress, Timing and throughput), two more flits of a three-cell record, 3 clocks
through the fabric and the clock after the tail flit is accepted. With
``packing_lead`` at or above the allowance, a frame whose last beat is handed
over at or before a slot's container time less ``packing_lead`` is eligible for
that slot. A stream with a slot in every cycle and room in its containers
therefore takes each frame within one cycle plus ``packing_lead`` of its
handover. A commit pause that holds the frame, a stall of the buffer manager
during the intake and tail flits held off by another slot's snapshot or removals
add their time and are not covered.

When ``running`` rises, and on every ``restart`` pulse, the counter begins with
the first cycle whose start is at or after ``linear_ns`` plus the firing lead. A
base time in the past is rounded up this way by a 64-step restoring divider, so
the first slot can fire up to 80 clocks after the restart. Slots of a cycle that
was already under way are not fired. Assert ``restart`` no earlier than the
clock in which the stepped time is first seen on ``time_bus``, and no later
than the next clock, or slots due in the skipped time can fire first. The
counter stops while ``running`` and ``change_armed`` are both low, or while
``running`` is high and ``cycle_time`` is 0, and slots that have already fired
are still built. ``next_cycle_time`` must not be 0.

A slot that was built a lead early is not built again. After a ``restart``,
every slot whose container time is after ``linear_ns`` of the clock before
the step and at or before the container time of the last slot fired before
the restart is passed over without firing. Their containers were built for
the old time, and the egress scheduler drops them (egress scheduler chapter,
Time steps), so these slots send nothing in the new time. Slots whose time had
already passed before such a step come round again in the new time and fire
as usual. A forward step passes over nothing, because every slot after it lies
later. A restart leaves the queue of fired slots and the container being
built as they are, so containers of slots fired before a step can reach the
egress after it. Each copy therefore carries, in the ``restart_count`` field
of its descriptor, the number of ``restart`` pulses of its port, modulo 8,
that the calendar had seen when its slot fired, and the egress scheduler drops
it if its port has restarted since (egress scheduler chapter, Time steps).

When ``change_armed`` is high, the counter swaps banks at ``next_base_time``.
Every slot of the old bank whose time is before ``next_base_time`` fires, then,
when ``linear_ns`` plus the firing lead reaches ``next_base_time``, the admin
bank becomes the operating bank, the counter takes ``next_cycle_time`` and the
new bank's cycle 0 starts at ``next_base_time``. Old slots at or after
``next_base_time`` never fire. The swap happens once per arming, and the counter
ignores ``change_armed`` from the swap until ``change_armed`` falls. The
calendar swap therefore comes the firing lead before the gate list swap. If
``change_armed`` falls while ``running`` is high and the counter has not swapped
yet, the timer has taken the change early, as it does on a forward step past the
adjusted base time. The counter then keeps the change, with the
``next_base_time`` and ``next_cycle_time`` of that clock, as if ``change_armed``
were still high. It fires the old slots due before that base time and swaps
there as described above. If a ``restart`` comes in that clock or before the
swap, as it does after a step longer than a cycle, the counter swaps banks with
the restart instead, and the restart starts the new bank's cycles from
``base_time``.

While ``change_armed`` is high, table writes to that port's calendar and
writes to its admin length are refused with ``resp_error``. A calendar or
admin length write accepted before ``change_armed`` rises (at most 75 clocks
after the arm) is taken into the admin bank and is part of the armed
calendar.

The first change after reset is armed while ``running`` is still low, because
the timer raises ``running`` only when its gate list swaps. The counter runs on
the armed change all the same. It waits until ``linear_ns`` plus the firing lead
reaches ``next_base_time``, then swaps banks and starts the new bank's cycle 0
at ``next_base_time`` as described above, so slots below the firing lead fire
before ``running`` rises. When ``running`` then rises together with the fall of
``change_armed``, the counter carries on without a restart. A forward step past
``next_base_time`` can make the timer take the first change before the counter
has swapped. The counter then keeps the change as described above, from the
clock in which ``change_armed`` falls, and its cycle 0 starts at that
``next_base_time``.

A fired slot waits in a four-entry queue per port. When the queue is full the
counter waits, so a slot can fire late but is never lost or repeated.

Streams
-------

.. list-table:: Stream entry (``TABLE_PACKER_STREAM``, index = stream handle 0 to 255)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 47:0
     - ``destination``
     - Destination MAC of the container. Bits 47:40 are sent first.
   * - 59:48
     - ``vid``
     - VLAN ID of the 802.1Q tag.
   * - 62:60
     - ``pcp``
     - Priority of the 802.1Q tag.
   * - 63
     - reserved
     -
   * - 65:64
     - ``port_mask``
     - Bit 64 port A, bit 65 port B. A slot of a stream with mask 0 is
       skipped, and nothing is removed, counted or sent.
   * - 67:66
     - reserved
     -
   * - 70:68
     - ``tc``
     - Traffic class in the egress descriptor.
   * - 71
     - reserved
     -
   * - 99:72
     - ``max_age``
     - Nanoseconds. A record older than this is dropped. 0 turns expiry off.
   * - 127:100
     - ``aging_threshold``
     - Nanoseconds. A record older than this is sent first. 0 turns aging off.

Reserved bits are not stored and read as 0. The init sweep clears every stream
entry. Stream entries are lookup state, so write them inside a commit. While
``pause_request`` is high the packer starts no new slot, and it raises
``paused`` at most two clocks after the request. A slot that started before
the pause keeps the entry it read. Fired slots wait in their queues during the
pause and are built afterwards. A write outside a commit is applied at once.

Building a container
--------------------

Slots are built one at a time. When both ports have a fired slot waiting, the
one with the earlier container time is built first, and port A's on a tie. A
new slot starts when the previous one has been built, even if its copies are
still being sent. The age of a record is ``monotonic_ns`` in the clock before
the sequence request minus the record's ``intake_age``, taken as 0 when
negative, and it is the same for the whole slot. "Older than" means strictly
greater.

The selection of stream *s* takes records from the heads of its six queues as
follows. A record *fits* when fewer than 123 records have been taken and the
record bytes taken so far plus its length are at most 1,476. Whenever a record
is at the head of its queue and older than ``max_age``, it is dropped with
``DROP_EXPIRED``, before any other step. A channel whose head record does not
fit is *blocked* for the rest of the slot, and nothing behind that record is
taken either.

#. Aging. While some channel that is not blocked has a head record older than
   ``aging_threshold``, the oldest such head is taken (the lowest channel on
   equal ages), or its channel is blocked when it does not fit. Records taken
   here leave the deficits unchanged.
#. Deficit round robin. The round starts at the stream's stored pointer and
   visits the channels in order 0 to 5 and around. A visit to a channel that
   is empty or blocked moves on at once. Otherwise, if the head does not fit,
   the channel is blocked. If it fits, the channel's deficit grows by its
   quantum, and head records are taken while their length is at most the
   deficit and they fit, each lowering the deficit by its length. The visit
   ends when the next head is longer than the deficit, does not fit (the
   channel is then blocked) or the channel is empty. The phase ends when
   every channel is empty or blocked.
#. At the end, the deficit of every channel that has no eligible record left
   is set to 0, and the pointer moves to the channel after the last one that a
   record was taken from in the round robin. Deficits and the pointer are kept
   per stream for the stream's next slot. The init sweep sets them to 0.

Records are placed in the container in the order they are taken. A slot that
takes nothing still sends an empty container of 60 bytes. Each taken record's
cells are read once, copied into the container and freed. An expired record's
cells are freed without being read. Records that were not taken stay at the
heads of their queues.

The container has the layout given under Container format. The packer fills
the source MAC from the port's ``SOURCE_MAC`` registers, the tag from the stream
entry, the sequence number from FRER, and the record count and record bytes from
the selection. The frame length is 40 plus the record bytes, or 60 if that is
less, and padding bytes are 0. One sequence number is requested per container,
on ``frer.req_stream`` = *s*, and every copy carries it. The cells of each copy
are allocated on account *s* and written in full before the copy is sent,
port A's copy first. Each copy goes out as one packet on the scheduled virtual
channel, with ``flit.endpoint`` ``SINK_ETH_EGRESS_A`` or ``SINK_ETH_EGRESS_B``
and this ``desc_eth_egress_t`` in the head flit (other flits carry a zero
descriptor):

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``tc``
     - ``tc`` of the stream entry
   * - ``stream``
     - *s*
   * - ``length``
     - Frame length in bytes, without FCS
   * - ``container_time``
     - Low 32 bits of the container time
   * - ``restart_count``
     - ``restart`` pulses of the copy's port when the slot fired, modulo 8
   * - ``from_host``, ``timestamp_request``, ``timestamp_tag``, reserved
     - 0

If the buffer manager refuses a cell of a copy, that copy is abandoned. Its
cells are freed, nothing of it is sent, and ``DROP_NO_BUFFER`` is counted once.
The other copy is not affected, and the records of the slot are consumed as if
the copy had been sent.

Statistics
----------

.. list-table::
   :header-rows: 1

   * - Event
     - Set and index
     - Counter
   * - Record dropped because of its age
     - stream *s* and channel *c*, one event each
     - ``DROP_EXPIRED``
   * - Container built (once per slot, whatever the number of copies)
     - stream *s*
     - ``STAT_CONTAINERS``
   * - Container built with no record
     - stream *s*
     - ``STAT_EMPTY_CONTAINERS``, in addition to ``STAT_CONTAINERS``
   * - Copy abandoned for lack of cells
     - stream *s*
     - ``DROP_NO_BUFFER``

Events wait in a four-entry queue when the statistics unit holds them off, and
the packer stalls rather than lose one.

Registers
---------

Register window 4. Offsets are word offsets (``paddr[11:2]``). Writes to
read-only registers, writes outside the stated range and unmapped offsets are
answered with ``resp_error`` and change nothing. The answer comes one clock
after the request is accepted.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``STATUS``
     - RO
     - 0
     - Bit 0 init done, bits 1 and 2 counter of port A and B running (also
       while it waits for the swap of the first change), bits 3 and 4
       operating calendar bank of port A and B, bit 5 a slot is being built.
   * - 0x001
     - ``SOURCE_MAC_A_LOW``
     - RW
     - 0
     - Bits 31:0 of port A's source MAC.
   * - 0x002
     - ``SOURCE_MAC_A_HIGH``
     - RW
     - 0
     - Bits 15:0 are bits 47:32 of port A's source MAC. Bits 31:16 read 0.
   * - 0x003
     - ``SOURCE_MAC_B_LOW``
     - RW
     - 0
     - Bits 31:0 of port B's source MAC.
   * - 0x004
     - ``SOURCE_MAC_B_HIGH``
     - RW
     - 0
     - Bits 15:0 are bits 47:32 of port B's source MAC. Bits 31:16 read 0.
   * - 0x008 to 0x00D
     - ``QUANTUM_0`` to ``QUANTUM_5``
     - RW
     - 128
     - Deficit round robin quantum of channel 0 to 5 in bytes, 76 to 2,047.
       Other values are refused, so that every visit takes at least one
       record.
   * - 0x010
     - ``CALENDAR_A_ADMIN_LENGTH``
     - RW
     - 0
     - Entries in port A's admin bank, 0 to 512. Refused while port A's change
       is armed.
   * - 0x011
     - ``CALENDAR_A_OPERATING_LENGTH``
     - RO
     - 0
     - Entries in port A's operating bank.
   * - 0x012
     - ``CALENDAR_B_ADMIN_LENGTH``
     - RW
     - 0
     - As 0x010, for port B.
   * - 0x013
     - ``CALENDAR_B_OPERATING_LENGTH``
     - RO
     - 0
     - As 0x011, for port B.

A quantum written while a slot is being built may already apply to that slot's
later visits. A source MAC written while a slot is being built may appear in
that slot's header.

Table access
------------

The packer takes one table request at a time. A write is answered one clock
after it is accepted and a read three or more clocks after. ``resp_error``
answers a stream index above 255, a calendar index above 511, a calendar write
while the port's change is armed, and any other table. A table read of a stream
entry waits while a slot looks up its stream entry, which uses the same RAM
port, and it never delays the slot.

Build time and packing lead
---------------------------

The builder streams one 32-bit container word per clock, the smallest records
included, and reads, writes and allocates ahead so that none of these waits on
another. The table gives the time from the clock in which a slot fires to the
clock in which the fabric accepts the tail flit of a copy, for full containers
of 123 records of 12 bytes. It was measured by the ``build_time`` test of the
packer unit testbench (``make test``), with a buffer manager answering
allocations after six clocks and reads after three, and with no stall at the
fabric, the buffer manager or FRER. Every allocation, cell write, cell read and
free waits one clock in a two-entry queue of flops before it reaches the buffer
manager, and a copy is handed to the sender only once its cell writes have
left that queue. The figures include both.

.. list-table::
   :header-rows: 1

   * - Case
     - Clocks
     - Time
   * - One full container, one copy
     - 458
     - 1.37 us
   * - One full container, second copy
     - 507
     - 1.52 us
   * - Two full containers firing together (one per port), last copy
     - 873
     - 2.62 us

A container is built about 380 clocks after its slot fires plus the selection
and header overhead, and each copy then takes one clock per cell (up to 48) to
send. The firing lead must be at least 3.5 us, to cover two builds that fire
together, the fabric transfer and the egress prefetch, so set ``packing_lead``
to at least 5,021 ns (3.5 us plus the intake allowance). Stalls of the fabric or
the buffer manager, a commit pause and more than two slots firing within one
build time add to this and must be covered by the lead as well.

The slot count of a cycle is also bounded by wire time. The sum over a cycle's
slots of each container's largest wire time (its frame with preamble, FCS and
interframe gap, at most 12.3 us for a full container and 672 ns for an empty
one at 1 Gb/s) must not exceed the cycle time, so 512 slots of empty containers
need a cycle of at least 344 us. The packer does not check this bound.

Where requests meet
-------------------

* When a record arrival and a slot meet on the same queue, the arrival is
  eligible only if its tail flit was accepted before the sequence request was raised, as
  stated above. The queue pipeline orders all operations on one queue and
  forwards the newest state, so no record is lost or taken twice.
* When slots of both ports fire in the same clock, the earlier container time
  is built first, port A's on a tie.
* When a table read of a stream entry meets a slot's lookup, the slot goes
  first.
* A calendar write or an admin length write to a port with an armed change
  is refused.
* Frees from copied records, abandoned copies and expired records share the
  buffer manager's free port in that order of priority. A free that has been
  presented stays until it is taken.

Reset and init
--------------

After reset the init sweep clears all 1,536 queue counts, every stream entry,
every deficit and round pointer, and the calendar lengths. It takes 1,537
clocks, after which ``init_done`` rises. Calendar entries, frame descriptors and
the RAM contents of records are not cleared. A reset drops every queued record
and every container in progress without freeing their cells, since the buffer
manager is reset at the same time.

Verification
------------

The bound checker ``kgw_packer_chk`` asserts that a removal never meets an
empty queue and always takes the queue head, that a queue of one record has
head equal to tail, that every record is queued once and removed once, that
every cell is held by the packer at most once between its arrival or
allocation and its send or free, that the packer writes and reads only cells
it holds, that every valid/ready output holds until taken, that records
arrive well formed, and that container packets start with a head flit, end with
a tail flit and are at most 48 cells long.

The cell words, the staged cell and the header cell handles of the container
builder have no reset. The checker keeps a flag for each of them that is set
at its first write after reset, and asserts at each read that the flag is
set. It also asserts that a staged cell takes only words written since the
cell began and that a header cell is written with a handle granted to the
current container.

The unit testbench (``dv/unit/packer``) checks every container against a model
of the queues, the calendar counters and the selection written from this
document, and the ``restart_count`` of every copy against the pulses that the
model counted on the copy's port up to the firing of its slot. Its tests cover
enqueues in every clock around a slot's snapshot and removals, slots at offset 0 and below the firing lead (fire time and container time),
records that reach the packer after a slot's container time less the lead,
inside and after the intake allowance (``intake_allowance``),
a stream on both ports, full-container build time with both ports firing
together, a calendar swap inside a cycle, the first change after reset with
its slots below the firing lead firing before ``running`` rises, aging and expiry,
deficit carry-over, records that do not fit, empty containers, a restart after
forward and backward steps, a backward step of 1.5 cycles after a slot was
built a lead early (``restart_back_cycle``, that slot not built again and the
slots whose time had passed built again), a
forward step past an armed base time, longer than a cycle
(``forward_armed``) and shorter than a cycle with the timer swapping first
(``forward_armed_short``), after which the new bank fires and the old one
stops, the first change taken by the timer at a step shorter than a cycle,
with ``change_armed`` falling in each of the six clocks from the one in which
the step shows (``first_change_step``), restart pulses alternating between
the ports, nine on each, with a stream copied to both ports, so that each copy
carries its own port's count and both counts wrap past 7 (``restart_count``,
each pulse at least 2 us away from every firing, because the model fires a few
clocks ahead of the unit), refused cells, register and table access with a
commit pause, reset in mid-traffic followed by a record and a register access
in the first clock after init, and random traffic with back-pressure on every handshake.
``make test`` runs every test from random register values, and
``make properties`` runs every test again in the four-state simulator with the
packer started from random two-state values and the checkers bound.
The unit's timing after layout is given in the synthesis guide (Synthesis,
Layout results).
