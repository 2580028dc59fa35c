Host port
=========

The host port (``kgw_host_port``) joins the host's two 32-bit AXI4-Stream
interfaces to the block. In the ingress direction the host sends Ethernet
frames for port A, port B or both, each behind a one-word header that names
the ports, the traffic class and an optional timestamp tag. The unit stores a
frame whole in buffer cells and only then hands it to the egress schedulers,
so a frame that is dropped never reaches a port in part. In the egress
direction the unit delivers the frames that Ethernet ingress sends to the host,
each behind a header with its port, receive context and ingress timestamp, and
it reports the egress timestamps of tagged frames.

Timestamps are taken in the PTP view of the time base (seconds and
nanoseconds) and are corrected by per-port latency registers.

Ports
-----

The common unit ports come first in the usual order (``clk``, ``rst_n``,
``operational``, ``init_done``, ``csr``, ``stat``, ``time_bus``). The unit
owns no table.

.. list-table:: Unit ports
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``csr``
     - ``kgw_csr_if.unit``
     - Register window 13 (byte base 0xD000)
   * - ``stat``
     - ``kgw_stat_if.reporter``
     - Reporter 9
   * - ``fabric_out``
     - ``kgw_fabric_src_if.producer``
     - Source 3 (``SRC_HOST_INGRESS``), best-effort lane only
   * - ``fabric_in``
     - ``kgw_fabric_sink_if.consumer``
     - Sink 3 (``SINK_HOST_EGRESS``)
   * - ``ingress_buffer``
     - ``kgw_buf_if.client``
     - Buffer client 3, allocate, write and free only
   * - ``egress_buffer``
     - ``kgw_buf_if.client``
     - Buffer client 9, read and free only
   * - ``timestamp_valid[1:0][1:0]``, ``timestamp_tag[1:0][1:0]``
     - in
     - First-word handshake of a tagged frame, indexed by port and by
       interface (0 express, 1 preemptable), from the egress schedulers
   * - ``timestamp_drop_valid[1:0]``, ``timestamp_drop_tag[1:0]``
     - in
     - Oversize drop of a tagged frame, indexed by port, from the egress
       schedulers
   * - ``report_lost``
     - out
     - High in each clock before one in which ``TIMESTAMP_LOST`` increases,
       for the ``TIMESTAMP_LOST`` interrupt bit
   * - ``host_in_t*``
     - in (``tready`` out)
     - Messages from the host
   * - ``host_out_t*``
     - out (``tready`` in)
     - Messages to the host

Messages
--------

A message is one AXI4-Stream packet, from its first beat to the beat with
``tlast``. A frame to send has one header word, and its frame bytes follow
from beat 1. A received frame has four header words, and its frame bytes
follow from beat 4. The bytes are in the byte order of the block's streams
(byte ``k`` of the frame in beat ``h + k / 4`` at ``tdata[8j+7:8j]``,
``j = k mod 4``, where ``h`` is the number of header words). ``tkeep`` is
read only on the ``tlast`` beat. Every other beat carries four bytes, and the block
drives ``tkeep`` 0xF on every beat it sends except the last beat of a
received frame. Header fields are given as bit ranges of ``tdata``.

.. list-table:: Message types
   :header-rows: 1

   * - Type
     - Direction
     - Message
   * - 1
     - host to block
     - Ethernet frame to send
   * - 2
     - block to host
     - Received Ethernet frame
   * - 3
     - block to host
     - Egress timestamp report

Frames from the host
~~~~~~~~~~~~~~~~~~~~

.. list-table:: Header of a frame to send (type 1)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``TYPE``
     - 1
   * - 5:4
     - ``PORTS``
     - Bit 4 port A, bit 5 port B. Both bits send the frame on both ports.
   * - 10:8
     - ``TC``
     - Traffic class of the frame on its ports
   * - 15
     - ``TIMESTAMP``
     - The frame asks for an egress timestamp report
   * - 23:16
     - ``TAG``
     - Tag returned with the report
   * - 31:24, 14:11, 7:6
     - reserved
     - Written as 0, not checked

The frame runs from the destination MAC address to the end of the payload,
without FCS, and must be 14 to 1,522 bytes long. The MAC adds padding and
FCS. A frame for both ports is stored twice, once for each port, and each
copy is charged to account 256.

The ``tlast`` beat marks the valid bytes with ``tkeep`` 0x1, 0x3, 0x7 or 0xF.
A ``tlast`` beat with ``tkeep`` 0 flags a frame that the host's own MAC or
driver found bad, and carries no bytes. The frame is then dropped with
reason "MAC error".

Received frames
~~~~~~~~~~~~~~~

.. list-table:: Header words of a received frame (type 2)
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 3:0
     - ``TYPE``, 2
   * - 0
     - 4
     - ``PORT``, 0 for port A, 1 for port B
   * - 0
     - 5
     - ``CONTEXT``, 0 express, 1 preemptable receive stream
   * - 0
     - 27:16
     - ``LENGTH``, frame bytes that follow
   * - 1
     - 29:0
     - Ingress timestamp, nanoseconds
   * - 2
     - 31:0
     - Ingress timestamp, seconds bits 31:0
   * - 3
     - 15:0
     - Ingress timestamp, seconds bits 47:32

The frame follows from beat 4, ``LENGTH`` bytes with ``tkeep`` marking the
last beat's bytes from lane 0 up. Reserved bits are 0.

Egress timestamp reports
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Egress timestamp report (type 3), four beats
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 3:0
     - ``TYPE``, 3
   * - 0
     - 4
     - ``PORT``, 0 for port A, 1 for port B
   * - 0
     - 5
     - ``INTERFACE``, 0 express, 1 preemptable (0 in a drop report)
   * - 0
     - 15:8
     - ``TAG`` from the frame's header
   * - 0
     - 20:16
     - ``STATUS``, 0 when the frame was sent, otherwise the drop reason
       (2, 4, 8 or 9 from host ingress, 19 from the egress scheduler)
   * - 1
     - 29:0
     - Egress timestamp, nanoseconds (0 in a drop report)
   * - 2
     - 31:0
     - Egress timestamp, seconds bits 31:0 (0 in a drop report)
   * - 3
     - 15:0
     - Egress timestamp, seconds bits 47:32 (0 in a drop report)

A frame sent to both ports gives one report per port, with the same tag.
A report with ``STATUS`` other than 0 is a drop report.

Host ingress
------------

``host_in_tready`` is high while the unit can take a beat, and the unit takes
one beat per clock for as long as the buffer and the fabric keep up. It goes
low only for back-pressure, which is while the cells of earlier frames wait
for their allocation or write, while four stored frames wait to be sent, or
while a port's 64-entry cell list is full. The host is never dropped for a full
queue.

The header is checked on beat 0, the length and the error flag at the
``tlast`` beat, and the checks below give the frame's one drop reason, in
this order:

.. list-table:: Host ingress drops
   :header-rows: 1

   * - Step
     - Frame
     - Reason
   * - 1
     - ``TYPE`` other than 1, ``PORTS`` 0, or ``tlast`` on beat 0
     - Malformed (2)
   * - 2
     - ``tkeep`` on the ``tlast`` beat other than 0x0, 0x1, 0x3, 0x7 or 0xF
     - Malformed (2)
   * - 3
     - ``tkeep`` 0 on the ``tlast`` beat
     - MAC error (8)
   * - 4
     - Shorter than 14 bytes or longer than 1,522 bytes
     - Length (9)
   * - 5
     - Account 256 refused a cell for a copy
     - No buffer (4)

A refusal of a cell for either copy drops the frame on both ports. Every
drop is counted in the port set of each port in ``PORTS``, so a frame for
both ports counts twice. A malformed header counts once, on port A
(index 0). Cells already granted to a dropped frame are freed. After a
refusal the remaining cells of the frame are still requested and, if
granted, freed, because the request stream runs ahead of the answers. A
dropped frame with ``TIMESTAMP`` set gives a drop report for each port in
``PORTS`` with the drop reason in ``STATUS``. A malformed header gives no
report because its fields cannot be trusted.

A frame that passes every check leaves as one fabric packet per port on the
best-effort lane, one flit per cell, head flit first. Port A's copy is sent
first. The head flit carries ``desc_eth_egress_t``:

.. list-table:: Descriptor of a host frame
   :header-rows: 1

   * - Field
     - Value
   * - ``from_host``
     - 1
   * - ``timestamp_request``, ``timestamp_tag``
     - ``TIMESTAMP`` and ``TAG`` of the header
   * - ``tc``
     - ``TC`` of the header
   * - ``length``
     - Frame length in bytes
   * - ``stream``, ``container_time``, ``restart_count``, reserved fields
     - 0

Frames from the host leave in the order they were received, for each port.
The egress scheduler then queues them by class, and its best-effort limit of
192 descriptor slots keeps host traffic from holding back containers.

Host egress
-----------

Ethernet ingress sends every frame for the host (PTP frames and frames of no
container stream, see the Ethernet ingress chapter) to ``SINK_HOST_EGRESS``
on the best-effort lane, charged to account 257, with
``desc_host_egress_t`` in its head flit:

.. list-table:: ``desc_host_egress_t``
   :header-rows: 1

   * - Field
     - Width
     - Value
   * - ``reserved``
     - 4
     - 0
   * - ``rx_context``
     - 1
     - 0 express, 1 preemptable
   * - ``port``
     - 1
     - Receiving port
   * - ``length``
     - 12
     - Frame length in bytes
   * - ``rx_seconds``
     - 48
     - ``time_bus.seconds`` in the clock of the frame's first beat
   * - ``rx_nanos``
     - 30
     - ``time_bus.nanos`` in the same clock

The unit reads each frame's cells, sends the type 2 header and the frame on
``host_out``, and frees each cell after its last word has been taken. A
stalled ``host_out`` holds back only the host's own best-effort sink lane.
The frames then wait in the Ethernet ingress pending lists and in account
257, and further frames for the host are dropped there with "congested" or
"no buffer". Scheduled traffic, CAN delivery and the other port do not wait
for the host.

Messages to the host are whole. Once the first beat of a message is
offered, the unit sends the rest before it starts another message. Between
messages, a waiting timestamp report goes ahead of a waiting frame. Frames
are sent in the order they reach the sink.

Timestamps
----------

Both timestamps come from the ``seconds`` and ``nanos`` fields of
``time_bus``, which the time base moves together with the linear time. A
step or a time set therefore applies between two clocks, and every
timestamp is either wholly before or wholly after it. Timestamps taken in one
clock are equal on both ports before their latency corrections.

.. list-table:: Timestamp points
   :header-rows: 1

   * - Timestamp
     - Taken in the clock of
     - Correction
   * - Ingress
     - The frame's first beat at the receive interface (``tvalid`` and
       ``tready`` high)
     - ``INGRESS_LATENCY`` of the port is subtracted
   * - Egress
     - The first-word handshake of the tagged frame at the express or
       preemptable interface
     - ``EGRESS_LATENCY`` of the port is added

A correction keeps the nanoseconds in [0, 10^9) by a borrow from or a carry
into the seconds. Preemption of a frame after its first word does not
change its timestamp, because only the first word's handshake counts.

Egress timestamps from both ports and both interfaces enter one report queue
of eight entries, together with the drop reports. When several come in one
clock, they enter in this order: port A express, port A preemptable, port B
express, port B preemptable, the oversize drop of port A, the oversize drop
of port B, and the drop report from host ingress. A report that finds the
queue full is lost and counted in ``TIMESTAMP_LOST``. The egress scheduler's
own timestamp queue (``TIMESTAMP_*`` registers of the egress scheduler)
keeps working and is independent of these reports.

Oversize drops
~~~~~~~~~~~~~~

The egress scheduler of a port drops a frame as oversize at entry or at the
head of its class, by its class's ``max_length`` or by its class's window
(see the Egress scheduler chapter). Such a frame never has a first-word
handshake. When it carries ``timestamp_request``, the scheduler raises
``timestamp_drop_valid`` of its port for one clock with the frame's
``timestamp_tag`` instead. The unit then queues a drop report for that port
with the tag, ``INTERFACE`` 0, ``STATUS`` 19 (oversize) and a timestamp of 0,
and it counts the drop in ``TIMESTAMP_OVERSIZE``. The drop passes the same
capture stages as an egress timestamp, so the drops and timestamps of one
clock enter the queue together in the order above. A frame for both ports
that is dropped as oversize on one port gives a drop report for that port
and an egress timestamp report for the other. ``TIMESTAMP_OVERSIZE`` counts every such
drop, including one whose report is then lost in a full queue.

Two kinds of tagged frame get no report: a frame lost to a reset of the
block (a drop that the egress scheduler has not yet signaled included), and
a frame whose report is lost in a full queue. Your host software must time
out a tag that gets no report.

Registers
---------

Offsets are byte offsets inside window 13. Every access is answered one
clock after it is accepted. An unmapped offset, a write to a read-only
register, or a latency of 1,000,000 ns or more answers ``resp_error`` and
changes nothing.

.. list-table:: Host port registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``STATUS``
     - RO
     - 0
     - Bit 0 init done, 1 ``host_in`` resynchronized, 2 ``host_out``
       message in progress, 11:8 timestamp reports queued
   * - 0x004
     - ``INGRESS_LATENCY_A``
     - RW
     - 0
     - Bits 19:0, ns subtracted from port A's ingress timestamps
   * - 0x008
     - ``INGRESS_LATENCY_B``
     - RW
     - 0
     - Same for port B
   * - 0x00C
     - ``EGRESS_LATENCY_A``
     - RW
     - 0
     - Bits 19:0, ns added to port A's egress timestamps
   * - 0x010
     - ``EGRESS_LATENCY_B``
     - RW
     - 0
     - Same for port B
   * - 0x014
     - ``TIMESTAMP_LOST``
     - RO
     - 0
     - Reports lost in a full queue, timestamps and drop reports alike,
       wraps at 2^32
   * - 0x018
     - ``TIMESTAMP_OVERSIZE``
     - RO
     - 0
     - Oversize drops of tagged frames signaled by the egress schedulers of
       both ports, wraps at 2^32

A latency register written while frames flow applies to every timestamp
corrected from the clock after the write is accepted. The ingress timestamp
of a received frame is corrected before the first beat of its message is
offered and is held until the message's header beats are taken, so a write
while the header waits on ``host_out`` applies from the next frame and never
splits the words of one timestamp.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Timestamps of several ports or interfaces in one clock
     - All enter the report queue, in the order of the Timestamps section,
       as far as it has room
   * - A timestamp report and a received frame wait for ``host_out``
     - The report goes first, at the next message boundary
   * - A drop report and egress timestamps in one clock
     - The egress timestamps enter the queue first, then the oversize
       drops of port A and port B, then the drop report from host ingress
   * - A frame for both ports
     - Port A's packet is sent before port B's, and each copy is
       scheduled by its own port
   * - Host frames and containers in one class queue
     - Egress scheduler rules apply. Containers travel on the scheduled lane
       and are never held by host frames in the fabric.

Reset and init
--------------

``rst_n`` empties every queue, including the timestamp reports not yet sent,
drops the frame in progress in each direction, and sets the latency
registers, ``TIMESTAMP_LOST`` and ``TIMESTAMP_OVERSIZE`` to 0. Cells held at the reset are not freed,
since the buffer manager is reset with the unit. The unit has no sweep of its own and raises ``init_done`` one clock
after reset.

Until ``operational`` is high, ``host_in_tready`` is low, ``host_out_tvalid``
is low, and the fabric, buffer and statistics ports are idle. From the first
clock in which ``operational`` is high, ``host_in_tready`` is high and the
unit discards every beat up to and including the first ``tlast``, because the
host may resume in the middle of a message. The discarded beats are not
counted. ``STATUS`` bit 1 rises after that ``tlast``. On ``host_out`` the
first message after reset starts with its header beat, so your host must
discard a message that a reset cut short (``tvalid`` falls without
``tlast``). A register access in the first clock after ``operational`` rises
is accepted.

Verification
------------

The unit testbench (``dv/unit/host_port``) drives ``host_in`` and takes
``host_out`` with random gaps and back-pressure, plays the buffer manager
(allocation six clocks and reads three clocks after the handshake, refusal
on request), both port sinks of the fabric, Ethernet ingress as the producer
of frames for the host, the egress schedulers' timestamp handshakes, the
statistics port and a PTP view that starts 6 us before a second boundary. It
also drives the egress schedulers' oversize drop signals. A
model written from this chapter predicts every frame at each port with its
class and tag, every message to the host with its header and corrected
timestamp, every report, every drop count, ``TIMESTAMP_LOST`` and
``TIMESTAMP_OVERSIZE``.
``report_lost`` must be high in some clock if and only if reports were lost,
and in no more clocks than there were lost reports. At the end
of each test every cell must be back in the buffer model. The bound checker
``kgw_host_port_chk`` asserts handshake stability on every port, idle ports
before ``operational``, best-effort lanes only, no overflow of the answer and
read queues, and that a frame's last word comes from its tail cell.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it covers
   * - ``formats``
     - Registers and refusals, frames to port A, port B and both with every
       length class from 14 to 1,522 bytes, frames for the host with
       timestamps that borrow from and carry into the seconds, and
       timestamps of one and of all four interfaces in one clock
   * - ``drops``
     - Malformed headers, a header with ``tlast``, bad ``tkeep``, the error
       flag, frames of 13, 1,523 and 2,100 bytes, refused cells and one
       refused copy of a frame for both ports, with drop reports for tagged
       frames and recovery afterwards
   * - ``reset_resync``
     - Reset while both directions are in mid-message and four timestamp
       reports wait behind the message on ``host_out`` (they are never
       sent), a register read and a ``host_in`` beat in the first clock
       after ``operational`` rises, the cut message discarded up to its
       ``tlast``, then traffic
   * - ``out_stall``
     - ``host_out`` held low while 30 frames from the host reach the ports
       and 12 timestamps arrive. Every port frame arrives during the stall,
       exactly 4 reports are lost and counted, and all else follows after
       the release.
   * - ``latency_write``
     - ``INGRESS_LATENCY_A`` and ``_B`` written while ``host_out`` holds a
       received frame's header after its first one or two beats, with a
       borrow from the seconds at the new value. The held timestamp keeps
       the old correction, and the next frames take the new one.
   * - ``line_rate``
     - 300 frames of 60 to 300 bytes to one port and 100 to both ports with
       no gaps and no back-pressure, then 60 frames of 60 to 300 bytes for
       the host with ``host_out`` always ready
   * - ``oversize_reports``
     - Oversize drops of one port, of the other and of both in one clock,
       then all four timestamps and both oversize drops in one clock twice
       while ``host_out`` is held, so that the queue order is seen and the
       last four of the second clock are lost and counted
   * - ``random``
     - Random frames, drops, frames for the host, timestamps and oversize
       drops with back-pressure on every port (two seeds). Reports lost in
       a full queue are allowed there and must match ``TIMESTAMP_LOST``.

.. list-table:: Measured results
   :header-rows: 1

   * - Figure
     - Requirement
     - Measured
     - Test
   * - ``host_in`` beats taken per clock with ``tvalid`` high, frames to
       one port
     - one per clock
     - 14,063 of 14,063
     - ``line_rate``
   * - Same, frames to both ports
     - one per clock
     - 4,528 of 4,528
     - ``line_rate``
   * - ``host_out`` beats per clock from the first beat of a message to its
       ``tlast``, 60 frames for the host with ``tready`` always high
     - one per clock
     - 2,957 of 2,957
     - ``line_rate``

Every entry of ``tests.txt`` passes with assertions on. The unit is
synthesized and timed on its own as the Synthesis guide describes in its
section Units synthesized alone. No test steps the time base while timestamps are
taken, because the unit only samples ``time_bus``, and the time base chapter
covers the step itself.

This testbench has no scheduler. The egress scheduler's unit tests
``oversize`` and ``window_oversize`` check that a tagged frame dropped as
oversize raises ``timestamp_drop_valid`` once with its tag and no
``timestamp_valid``.
