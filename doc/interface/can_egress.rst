CAN egress
==========

CAN egress (``kgw_can_egress``) takes CAN records from the fabric and hands
them to the six CAN FD controllers. Records from the unpacker arrive on the
scheduled virtual channel with a launch time. Local forwards from CAN ingress
arrive on the best-effort virtual channel with ``local_forward`` set. Each
channel keeps its frames in an ID-ordered store in flops and offers the
controller the first eligible frame in ID order.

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
     - Block out of init. Before it, ``fabric_in.ready``, ``csr.req_ready``
       and every ``can_tx_valid`` are low and statuses are ignored
       without a count
   * - ``init_done``
     - out
     - High from the clock after ``rst_n`` is released (the unit has no sweep)
   * - ``csr``
     - ``kgw_csr_if.unit``
     - Register window 11
   * - ``stat``
     - ``kgw_stat_if.reporter``
     - Statistics events, all on the channel set
   * - ``time_bus``
     - ``kgw_time_if.sink``
     - ``linear_ns`` (low 32 bits), ``step_valid`` and ``step_offset``
       (low 32 bits) are used
   * - ``fabric_in``
     - ``kgw_fabric_sink_if.consumer``
     - One packet per record, head descriptor ``desc_can_egress_t``
   * - ``buffer``
     - ``kgw_buf_if.client``
     - Cell reads and frees only
   * - ``can_tx_*``
     - out/in
     - One transmit handover per channel, described below

Queueing
--------

A packet is taken as one frame when its tail flit is accepted. It carries one
to three cells, and the record layout in the cells follows the block
conventions. The descriptor gives the channel, the header and the launch time.
A local forward gets the value of ``linear_ns`` in the clock it enters the
queue pipeline as its launch time, so the descriptor's ``launch_time`` is
ignored for it.

The ID order compares the 30-bit key ``{base, IDE, extension}``, lowest first.
For an extended frame (IDE high) the base is ``id[28:18]`` and the extension is
``id[17:0]``. For a base frame the base is ``id[10:0]`` and the extension is 0,
and ``id[28:11]`` is not used. A base frame therefore goes ahead of an extended
frame with the same base ID.

A frame is placed behind every held frame with the same key on its channel,
and its launch time becomes the later of its own and that of the last held
frame with the same key (compared with ``time_reached``). Frames with one ID
therefore leave in arrival order whatever their launch times. A frame is
eligible from the clock after ``linear_ns`` reaches its launch time. It is
counted late (``STAT_LATE`` and ``LATE_COUNT``) when ``linear_ns`` has already
reached its own descriptor launch time in the clock it enters the queue
pipeline. A local forward is never counted late.

Each channel holds at most 64 frames, which is also the upper limit of its
backlog cap. A frame that would make its channel hold more than
``BACKLOG_CAP`` frames is dropped with ``DROP_TX_QUEUE_FULL`` and its cells
are freed. A frame for channel 6 or 7 is dropped with ``DROP_MALFORMED``,
counted at that index. A frame counts against the cap from the clock it enters
the store until it leaves the store a few clocks after its "done" status.

The intake takes one frame every two clocks at most, and one frame per
virtual channel waits while the other is served. The two virtual channels are
served alternately when both hold a complete frame.

Transmit handover
-----------------

.. list-table:: Transmit signals (one of each per channel)
   :header-rows: 1

   * - Signal
     - Dir
     - Description
   * - ``can_tx_valid``, ``can_tx_ready``
     - out, in
     - Beat handshake
   * - ``can_tx_first``
     - out
     - Header beat
   * - ``can_tx_last``
     - out
     - Last beat of the frame (on the header beat for a frame without data)
   * - ``can_tx_data``
     - out
     - Payload word, byte ``k`` of the data at bits ``[8j+7:8j]`` of word
       ``k / 4``, ``j = k mod 4``. Zero on the header beat
   * - ``can_tx_id``, ``can_tx_ide``, ``can_tx_fdf``, ``can_tx_brs``,
       ``can_tx_esi``, ``can_tx_dlc``
     - out
     - Header fields, valid on the header beat
   * - ``can_tx_tag``
     - out
     - Tag of the handover, valid on every beat
   * - ``can_tx_status_valid``, ``can_tx_status_tag``, ``can_tx_status_done``
     - in
     - Status of a handed-over frame: done (1) or abort (0)
   * - ``can_tx_abort_request``
     - out
     - Asks the controller to abort the frame it holds

When no frame is offered, the header beat of the first eligible frame in ID
order is driven in the first clock of its eligibility, so it reaches the
controller within one clock of its launch time. Once ``can_tx_valid`` is high
the beat is held unchanged until it is taken, even if a lower ID becomes
eligible meanwhile. The payload words follow, ``ceil(n / 4)`` of them for
``n`` data bytes (``dlc_to_bytes``). The unit starts reading the frame's cells
when the header beat is first offered, so the first payload word can come a
few clocks after the header beat. Later words follow without gaps while
``can_tx_ready`` stays high and the buffer read port is not taken by other
channels.

A frame sits in the controller from the clock its header beat is accepted
until its status is taken. Only one frame per channel is offered or sits at a
time. The status is taken only in the clocks after the last beat was accepted,
and only if ``can_tx_status_tag`` equals the frame's tag. On "done" the frame
leaves the store, its cells are freed and ``STAT_FRAMES_OUT`` is counted. On
"abort" the frame stays and competes again, and ``STAT_ABORTS`` is counted.
Every other status is ignored and counted as ``STAT_STALE_STATUS``, including
a status that arrives while the frame's payload is still being transferred.

Tags come from a 4-bit counter per channel that is cleared by reset and
advances at each accepted header beat. Note that a status left over from
before a reset is taken for a new frame if it arrives after that frame's last
beat and carries the same tag.

While a frame sits in the controller, ``can_tx_abort_request`` is high from
the clock after an eligible frame with a lower key is held on the channel
until the clock after the status is taken.

Time steps
----------

In the clock of ``step_valid`` the low 32 bits of ``step_offset`` are added to
the launch time of every frame held by the unit whose tail flit was accepted
before that clock, so each frame keeps its distance to the time. A frame that
is already eligible stays eligible. No frame enters a channel store in the
clock of ``step_valid``, so a frame waiting at the intake in that clock enters
one clock later with its launch time stepped.

Registers
---------

Offsets are 32-bit word offsets in window 11. A write to a read-only register
or an unmapped offset is answered with ``resp_error``. Every access is
answered in the clock after it is accepted.

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``CONTROL``
     - RW
     - 0x3F
     - Bits 5:0 enable channels 0 to 5. A disabled channel starts no new
       handover. Its frames still queue, and a handover already started runs
       to its status
   * - 0x001
     - ``LATE_COUNT``
     - RO
     - 0
     - Late frames of all channels, saturating at 2\ :sup:`32` - 1
   * - 0x008 + c
     - ``BACKLOG_CAP`` (channel c, 0 to 5)
     - RW
     - 64
     - Bits 6:0, most frames held for the channel. A write of 0 or above 64
       is refused with ``resp_error`` and leaves the value unchanged
   * - 0x010 + c
     - ``CHANNEL_STATUS`` (channel c, 0 to 5)
     - RO
     - 0
     - Bits 6:0 frames held, bits 9:8 handover state (0 idle, 1 header
       offered, 2 payload, 3 waiting for status), bit 11 abort request,
       bits 15:12 next tag

A write to ``BACKLOG_CAP`` applies to frames that enter the queue pipeline in
later clocks. Lowering it below the frames already held drops none of them.

Statistics
----------

.. list-table:: Events (channel set, index = channel)
   :header-rows: 1

   * - Counter
     - Event
   * - ``STAT_FRAMES_OUT``
     - "done" taken for a frame
   * - ``STAT_ABORTS``
     - "abort" taken for a frame
   * - ``STAT_STALE_STATUS``
     - Status ignored
   * - ``STAT_LATE``
     - Frame queued after its launch time
   * - ``DROP_TX_QUEUE_FULL``
     - Frame over the backlog cap
   * - ``DROP_MALFORMED``
     - Frame for channel 6 or 7 (index 6 or 7)

Events wait in a counter of 255 per channel and kind and leave one per clock.
The intake stalls rather than overflow a counter. A status event cannot be
stalled, so a counter that is full when a status arrives loses that event.

Limits
------

* The plan describes a 32-entry ID-ordered queue per channel with a separate
  launch-ordered pending list and displacement. The unit instead keeps one
  64-entry ID-ordered store per channel, in which a frame not yet due is
  simply not eligible. A due frame therefore never waits for room behind
  frames that are not yet due, and no displacement is needed. The cost is
  about 64 entries of about 110 flops per channel.
* A packet with more than three flits keeps only its first three cells.
