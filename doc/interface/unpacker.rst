Unpacker
========

The unpacker (``kgw_unpacker``) turns received containers into CAN records
for CAN egress. Ethernet ingress A and B deliver each container that passed
FRER recovery as one packet on the scheduled virtual channel. The unpacker
reads the container's cells twice. The first pass checks the header and walks
the record lengths. A container with a fault is discarded whole with one drop
reason and produces no CAN output. The second pass writes one CAN record per
destination channel, as given by the stream's receive map, into newly
allocated cells and sends each one to CAN egress. The container's cells are
freed after the second pass.

Ports
-----

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset
   * - ``operational``
     - in
     - Block out of init. Before it, ``fabric_in.ready`` and
       ``csr.req_ready`` are low
   * - ``init_done``
     - out
     - High once the receive map has been cleared, 256 clocks after reset
   * - ``csr``
     - ``kgw_csr_if.unit``
     - Register window 10
   * - ``tables``
     - ``kgw_table_if.unit``
     - Receive map (``TABLE_RX_MAP``) and the commit pause
   * - ``stat``
     - ``kgw_stat_if.reporter``
     - Statistics events
   * - ``time_bus``
     - ``kgw_time_if.sink``
     - ``linear_ns`` and ``monotonic_ns``, sampled once per container for
       its launch time. ``step_valid`` and ``step_offset`` are not used
   * - ``fabric_in``
     - ``kgw_fabric_sink_if.consumer``
     - Containers, head descriptor ``desc_unpacker_t``. Only the
       scheduled lane is taken, and the best-effort lane's ``ready`` is
       always low
   * - ``fabric_out``
     - ``kgw_fabric_src_if.producer``
     - CAN records to ``SINK_CAN_EGRESS`` on the scheduled lane, head
       descriptor ``desc_can_egress_t``. The best-effort lane is never used
   * - ``buffer``
     - ``kgw_buf_if.client``
     - Allocations, cell writes and reads, and frees. The link RAM is not
       used

Intake
------

A container is taken as one packet. The descriptor of the head flit gives the
frame length in bytes without FCS (``length``), the stream, the receiving
port and the sequence number. The frame bytes sit in the cells in flit order,
byte *k* at bits [8k+7:8k] of cell *k* / 32, with the layout given under
Container format. The unpacker takes one container at a time. It lowers
``fabric_in.ready`` from the tail flit until the container's cells are freed.

The stream that selects the receive map entry and the counters is the
descriptor's ``stream``. The stream handle byte of the header is not read.

First pass, checks
------------------

The checks below run in this order, and the first one that fails gives the
drop reason. *L* is the descriptor's frame length and *R* is the record bytes
field (bytes 28 and 29, big-endian).

#. The version byte (byte 24) must be 1. Otherwise the reason is
   ``DROP_BAD_VERSION``.
#. *R* must be at most 1,476 and a multiple of 4, and the frame must end
   where the records end. This means *L* = 40 + *R*, or *L* = 60 when
   40 + *R* is below 60 (the frame was padded to the 60-byte minimum).
   Otherwise the reason is ``DROP_BAD_LENGTH``. For example, with
   *R* = 12 the frame must be exactly 60 bytes, and a 64-byte frame is
   refused.
#. The records are walked from byte 40. For the record at offset *p*
   (0 to *R* - 1) with length byte *n*:

   * if *n* is larger than *R* - *p*, the reason is ``DROP_TRUNCATED``,
   * otherwise, if *n* differs from ``record_bytes(DLC, FDF)`` of the
     record's own DLC and FDF bits, the reason is ``DROP_BAD_DLC``,
   * otherwise the walk goes on at *p* + *n*.

   The walk stops at the first record with a fault, so a record later in
   the container is not looked at.
#. The number of records found by the walk must equal the record count
   (byte 27). Otherwise the reason is ``DROP_BAD_COUNT``. A container with
   *R* = 0 must have a count of 0.
#. The launch time must be in range (section "Launch time"). Otherwise the
   reason is ``DROP_LAUNCH_RANGE``.

The reason of the first four checks is therefore that of the first fault met
when the container is read from the front, as a receiver that parses the
records in order would report it. A DLC fault in an earlier record wins over a truncated last record,
and a truncated last record wins over the count mismatch it causes. The walk
cannot go on past a faulty record, because only a record that passed gives a
trustworthy offset for the next one.

A frame shorter than 40 bytes is always discarded, with
``DROP_BAD_VERSION`` or ``DROP_BAD_LENGTH`` depending on the cell bytes after
the frame. Nothing else is checked. The addresses, the tags, the EtherTypes, the flags,
the reserved bytes, the channel field and the reserved bits of a record, and
the padding are passed over. The first pass takes about one clock per record
plus the read latency of each cell, and three more clocks for the launch time.

Second pass, fan-out
--------------------

The receive map entry of the stream is read once per container, before the
first pass. If the container passed the checks, the entry is enabled, its
channel mask is not zero and *R* is not zero, the second pass runs. Otherwise
no copy is made and the cells are freed at once.

For every record in container order, one copy is made for every channel set
in the mask, lowest channel first. A copy is the record's *n* bytes placed
from byte 0 of ``ceil(n / 32)`` new cells (one to three). Byte 1 bits 7 to 5
are replaced by the destination channel, and every other byte of the record
is copied unchanged. The bytes of the last cell after the record are not
specified. Cells are allocated on account = stream. Each cell is written
before the flit that carries it is offered, and a copy travels as one packet
with one flit per cell.

.. list-table:: Descriptor of a copy (``desc_can_egress_t``)
   :header-rows: 1

   * - Field
     - Value
   * - ``launch_time``
     - The container's launch time in ``monotonic_ns`` (section "Launch
       time"), the same for every copy
   * - ``header.id``
     - Record bytes 4 to 7, big-endian, low 29 bits
   * - ``header.ide``, ``fdf``, ``brs``, ``esi``
     - Record byte 1 bits 4, 3, 2 and 1
   * - ``header.dlc``
     - Record byte 2 bits 7 to 4
   * - ``length``
     - Record length *n* in bytes
   * - ``channel``
     - Destination channel
   * - ``stream``
     - Descriptor stream of the container
   * - ``local_forward``
     - 0
   * - ``reserved``
     - 0

When an allocation for a copy is refused, that copy is dropped with
``DROP_NO_BUFFER``. Its cells that were granted are written and then freed,
and nothing of it is sent. The other copies of the record and the rest of the
container proceed as usual.

One cell is requested per clock while the buffer accepts. A container of 123
twelve-byte records for six channels (738 copies) is requested in 738
consecutive clocks when nothing is back-pressured. This was measured by the
``max_fanout`` unit test. When a copy spans more than one cell, the walk needs
one extra clock at each cell boundary of the container, so with a single
channel copies of more than 32 bytes are requested at about one cell every
two clocks.

Receive map
-----------

The receive map (``TABLE_RX_MAP``) has 256 entries, indexed by stream. The
init sweep clears every entry, so every stream starts disabled.

.. list-table:: Receive map entry
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 5:0
     - ``channel_mask``
     - Bit *c* sends a copy of every record to CAN channel *c*
   * - 8
     - ``enable``
     - 0 discards the records of the stream's valid containers
   * - 63:32
     - ``latency_ns``
     - Added to the container time to give the launch time
   * - others
     - reserved
     - Ignored on write, read as 0

A table request for another table or an index above 255 is answered with
``resp_error`` and changes nothing. Requests are answered one clock after
they are accepted, and one request is taken at a time.

The map lookup and table requests share one RAM port. In a clock where a
lookup is made, ``tables.req_ready`` is low. A write changes the entry for
containers whose lookup comes later. During a commit the unit raises
``paused`` in the clock after ``pause_request`` unless a lookup is being
completed, in which case it follows one clock later. No lookup starts while
``pause_request`` is high, and a container that finished its intake waits
for the commit to end.

Statistics
----------

.. list-table:: Events
   :header-rows: 1

   * - Counter
     - Set and index
     - Event
   * - ``STAT_FRAMES_IN``
     - Stream set (stream), then port set (port)
     - Container passed the checks
   * - ``DROP_BAD_VERSION`` to ``DROP_TRUNCATED``, ``DROP_LAUNCH_RANGE``
     - Stream set (stream), then port set (port)
     - Container discarded, with its one reason
   * - ``DROP_NO_BUFFER``
     - Stream set (stream), then channel set (channel)
     - Copy dropped for a refused allocation

You can read the count of containers discarded with ``DROP_LAUNCH_RANGE``
for each stream and for each port (statistics chapter, Counters).

Events wait in a four-entry queue. A source of events stalls while the queue
is full, so no event is lost.

Registers
---------

Offsets are 32-bit word offsets in window 10. Every register is read-only. A
write, or an access to an unmapped offset, is answered with ``resp_error``.
Every access is answered in the clock after it is accepted. The counters wrap
at 2\ :sup:`32`.

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Description
   * - 0x000
     - ``STATUS``
     - 0
     - Bit 0 a container is being checked, fanned out or freed, bit 1
       copies are still being written or sent
   * - 0x001
     - ``CONTAINERS``
     - 0
     - Containers that passed the checks
   * - 0x002
     - ``DISCARDED``
     - 0
     - Containers discarded by the checks
   * - 0x003
     - ``COPIES``
     - 0
     - Copies queued for sending
   * - 0x004
     - ``NO_BUFFER``
     - 0
     - Copies dropped for a refused allocation

``STATUS`` bit 0 is 0 while the unpacker waits for a container and while it
takes one in, and it rises in the clock after the container's tail flit is
accepted. Bit 1 shows only copies of earlier containers in that time. A
container whose last beat has just entered Ethernet ingress is therefore not
yet seen in ``STATUS``, because it first passes Ethernet ingress, FRER
recovery and the cell fabric.

Launch time
-----------

Every copy carries its launch time in the free-running count
(``monotonic_ns``), which the time base advances like the time but never
steps, and CAN egress compares it with that count only. The unpacker
converts the container time to this count once per container, in the first
pass. In the clock in which the first pass starts, it samples ``linear_ns``
as *N* and ``monotonic_ns`` as *M*. With *C* the container time (bytes 32 to
39, big-endian) and *D* the difference

.. code-block:: none

   D = (C + latency_ns - N) mod 2^64, read as a signed 64-bit number

the launch time of every copy is (*M* + *D*) mod 2\ :sup:`32`. ``latency_ns``
is that of the receive map entry read for the container.

*D* must lie in [-2\ :sup:`30`, 2\ :sup:`31` - 1] ns. A container whose *D*
is outside that range fails the fifth check and is discarded with
``DROP_LAUNCH_RANGE``, so it produces no CAN output. The check is made for
every container that passed the other four checks, whatever its receive map
entry holds. The late side of the range is half the wrap-safe range of a
32-bit difference. This leaves a late copy 2\ :sup:`30` ns (about 1.07 s) to
reach and wait in CAN egress before its distance to ``monotonic_ns`` would
wrap and make it look far in the future.

A negative *D* means that the container arrived after its launch time. Its
copies are made as usual, and their launch time has already been reached by
``monotonic_ns``, so they are eligible as soon as CAN egress takes them and
CAN egress counts them late.

The first pass starts in the clock after the container's tail flit is
accepted, or later in the first clock in which ``pause_request`` is low. A
time step shows in ``linear_ns`` in the clock of ``step_valid`` (time base
chapter), so a step whose ``step_valid`` comes in or before the sampling clock
is part of *N*. A step that comes later, in the first pass or after it,
changes nothing for the container and takes effect from the next container.
No unit adds a step to a launch time once it is converted. A step, forward
or backward, therefore leaves the wait of every copy unchanged, whether the
copy is in the unpacker, in the cell fabric or in CAN egress.

The unit test ``step_fanout`` steps the time by 5,000 ns, -7,000 ns and
2\ :sup:`33` ns while containers of 738 one-cell copies are fanned out, by
3,000 ns in the clock after a first pass starts and by -2,000 ns in the clock
it starts. It also steps the time in the clock in which the launch time is
converted at the end of the first pass, in the clock before it and in the two
clocks after it. Every copy must carry the launch time computed from the time
of the clock in which its first pass started, and the next container must
carry the step. The unit test ``launch_range`` sends
containers whose *D* is at both ends of the range and just outside them,
containers 2\ :sup:`32` ns and more away from the time, and a container that
is late on arrival.

Reset and shared resources
--------------------------

A reset drops the container and the copies in progress without freeing their
cells, because the buffer manager is reset with the block. The free port is
shared by the frees of a dropped copy and the frees of the container. A
dropped copy's frees go first, except that a container free already offered is
held until it is accepted.

Limits
------

* A container is kept to its first 64 cells. Further flits of the packet are
  accepted and their cells are never freed. The longest container, 1,516
  bytes, uses 48 cells.
* Containers are processed one at a time. A container's intake waits until
  the previous container's cells are freed, but its copies may still be in
  the send queue.
