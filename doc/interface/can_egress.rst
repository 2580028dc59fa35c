CAN egress
==========

CAN egress (``kgw_can_egress``) takes CAN records from the fabric and hands
them to the six CAN FD controllers at their launch times. Records from the
unpacker arrive on the scheduled virtual channel with a launch time. Local
forwards from CAN ingress arrive on the best-effort virtual channel with
``local_forward`` set. Each channel keeps a queue of 32 entries sorted by ID
in flops and offers its controller the first eligible entry in ID order.
Frames that do not fit in the queue wait in the channel's backlog, which
keeps each frame's descriptor in a slot of its own and the frames of each key
in arrival order.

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
     - Only ``monotonic_ns`` is used
   * - ``fabric_in``
     - ``kgw_fabric_sink_if.consumer``
     - One packet per record, head descriptor ``desc_can_egress_t``
   * - ``buffer``
     - ``kgw_buf_if.client``
     - Cell reads and frees. The unit allocates and writes no cell, and its
       link requests are tied low
   * - ``can_tx_*``
     - out/in
     - One transmit handover per channel, described below

Launch times
------------

Every time in this unit is a value of the free-running count
``time_bus.monotonic_ns``, which the time base advances by the programmed
increment and never steps. The descriptor's ``launch_time`` of a record from
the unpacker is already in that count. Times are compared as wrap-safe 32-bit
differences, so a time *a* has reached *b* when ``a - b`` modulo 2\
:sup:`32` is below 2\ :sup:`31`.

A frame is taken when its tail flit is accepted. It carries one to three
cells, and the record in the cells has the layout given under Container
format. In the
clock that the shared intake stage takes the frame (see "Intake"), the unit
samples the count as the frame's arrival time and decides two things:

* A local forward takes its arrival time as its launch time, so it is
  eligible at once. Its descriptor ``launch_time`` is ignored and it is never
  counted late.
* Any other frame whose ``launch_time`` has been reached by its arrival time
  is late. It is counted with ``STAT_LATE`` and ``LATE_COUNT`` and is
  eligible at once.

A time step of the time base, forward or backward, changes no launch time and
no wait, because the count it is compared with is never stepped. The unit
takes no action in the clock of a step.

Queue order
-----------

The queue order compares the 30-bit key ``{base, IDE, extension}``, lowest
first. For an extended frame (IDE high) the base is ``id[28:18]`` and the
extension is ``id[17:0]``. For a base frame the base is ``id[10:0]`` and the
extension is 0, and ``id[28:11]`` is not used. A base frame therefore goes
ahead of an extended frame with the same base ID.

A frame entering the queue is placed behind every queued entry with the same
key. Its launch time becomes the later of its own and that of the last queued
entry with the same key. Together with the backlog rules below, this keeps
frames with one key on one channel in arrival order, whatever their launch
times.

An entry is due from the clock after the count reaches its launch time, and
it stays due until it leaves the queue, however long it waits. It is eligible
while it is due and is not in the controller.

Backlog
-------

An arriving frame joins the channel's backlog instead of the queue when the
queue holds 32 entries or the backlog holds any frame. Otherwise it enters
the queue.

The backlog keeps the frames of each key in a chain in the order in which
they joined, the first frame of a chain being the oldest. A frame that joins
takes the later of its own launch time and that of the last frame of its key
that the channel holds, in the queue or in the backlog, and goes to the end of
its key's chain. Launch times therefore never fall along a chain, and frames
of one key leave the channel in arrival order whatever their launch times.
Frames of different keys never change each other's launch times.

A frame that would join while the backlog holds ``BACKLOG_LIMIT`` frames or
more is dropped, counted with ``DROP_TX_QUEUE_FULL``, and its cells are
freed. A late frame that is dropped
is counted late as well. No frame is dropped for any other reason while the
backlog is below its limit, whatever the number of keys and launch times it
holds.

Refill and exchange
-------------------

The backlog gives up its frames from the first frames of the chains, the one
with the earliest launch time first. Whenever the queue holds fewer than 32
entries and the backlog holds a frame, that frame enters the queue by the
queue rules and leaves the backlog. The order among first frames with equal
launch times and different keys is free. The offer in the clock after a
"done" status is chosen among the entries already queued. The backlog frame
that refills the freed entry competes from a later offer.

A frame not yet due must not hold a queue entry that an earlier frame in the
backlog needs. When the queue holds 32 entries and the earliest first frame of
the backlog has a launch time strictly before that of a qualifying entry, the
qualifying entry with the latest launch time is given back to the backlog
(of several with that launch time, the one with the highest key) and the
backlog frame enters the queue in its place. A qualifying entry:

* is not due, and its launch time is more than 256 ns after the count,
* has a launch time strictly after that of the backlog frame,
* is the last queued entry with its key, and
* is not offered to or held by the controller.

The exchange takes place as soon as these hold, however far ahead the launch
times lie. The entry given back becomes the first frame of its key's chain,
ahead of the frames of its key that joined after it, and keeps its launch
time. From the clock in which it is chosen it is no longer offered. An entry
that is due, or sits in the controller, is never given back, and an exchange
never takes back the frame it just placed.

An exchange changes the backlog count in neither of its two steps, because
it moves frames that the channel already holds. The entry given back takes
over the count of the backlog frame, and the backlog frame is no longer
counted when it enters the queue. The count therefore stays at or below
``BACKLOG_LIMIT`` in every clock of an exchange. The queued count of
``CHANNEL_STATUS`` follows the queue entries, so during an exchange it shows
one entry fewer from the clock after the entry is given back until the
backlog frame enters the queue, at most 40 clocks.

ID order holds among the 32 queued entries only. When more than 32 frames of
one channel are due at once, the queue offers its lowest key each time the
controller is free, and backlog frames enter the queue as entries free, in
launch-time order.

The first frame of the backlog is read ahead, so a refill queues it, and
makes it eligible if due, at most 6 clocks after the clock in which a "done"
status frees a queue entry, or after the end of an operation already under
way. The next first frame is then ready at most 16 clocks after the entry
freed, so frames leave the backlog in a row at one every 16 clocks. A first
frame that a join or a give-back has just changed is ready when that
operation ends. An exchange queues the backlog frame at most 40 clocks after
the clock in which its condition first holds, and a frame that joins the
backlog takes at most 15 clocks (7 when its key already has frames in the
backlog), both counted from the end of an operation already under way (at
most 40 clocks). Exchanges in a row each take up to 40 clocks from the end of
the one before. An entry counts as within 256 ns of its launch from the
first clock in which it is, and stays so. Because the queue holds the earliest frames of the channel
once these operations are done, a due frame waits in the backlog only while
32 due entries are queued, that is while the controller is busy, and for the
refills after "done" statuses that leave fewer than 32.

Intake
------

Each channel serves one operation at a time: an arriving frame, a refill, an
exchange, or the removal of an entry whose "done" status was taken. Removal
goes first, then the exchange, then the refill, then an arriving frame. A
frame that enters the queue takes four clocks, so a channel takes a new frame
at most once every four clocks, and a frame that joins the backlog takes up
to 15. An arriving frame waits for the refills and exchanges that the channel
has to do, and the backlog count in the clock in which the channel serves it
decides whether it is dropped.
One shared intake stage takes complete frames from the two virtual channels in
the order in which their tail flits were accepted (the scheduled one first
when both came in one clock), and hands each frame to its channel's pipeline.
Arrival order in this chapter is that order. The intake stage waits while that
channel is busy, so one busy channel can delay frames for the others (Limits).
On an idle channel whose backlog is empty, a frame is in the queue, and
eligible if due, seven clocks after its tail flit is accepted.

A frame for channel 6 or 7 is dropped with ``DROP_MALFORMED``, counted at
that index, and its cells are freed.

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
     - Status of a handed-over frame, done (1) or abort (0)
   * - ``can_tx_abort_request``
     - out
     - Asks the controller to abort the frame it holds

When no frame is offered or held, the header beat of the first eligible
entry in ID order is driven in the first clock of its eligibility, so it
reaches the controller within one clock of its launch time. This holds for a
frame that came through the backlog as well, when it entered the queue before
its launch time. Once ``can_tx_valid`` is high the beat is held unchanged
until it is taken, even if a lower key becomes eligible meanwhile. The
payload words follow, ``ceil(n / 4)`` of them for ``n`` data bytes
(``dlc_to_bytes``). The unit starts reading the frame's cells when the header
beat is first offered, so the first payload word can come a few clocks after
the header beat. Later words follow without gaps while ``can_tx_ready``
stays high and the buffer read port is not taken by other channels.

A frame sits in the controller from the clock its header beat is accepted
until its status is taken. Only one frame per channel is offered or sits at a
time. The status is taken only in the clocks after the last beat was
accepted, and only if ``can_tx_status_tag`` equals the frame's tag. On "done"
the entry leaves the queue, its cells are freed and ``STAT_FRAMES_OUT`` is
counted. On "abort" the entry stays and competes again, and ``STAT_ABORTS``
is counted. Every other status is ignored and counted as
``STAT_STALE_STATUS``, including a status that arrives while the frame's
payload is still being transferred.

Tags come from a 4-bit counter per channel that is cleared by reset and
advances at each accepted header beat. Note that a status left over from
before a reset is taken for a new frame if it arrives after that frame's last
beat and carries the same tag.

While a frame sits in the controller, ``can_tx_abort_request`` is high from
the clock after an eligible entry with a lower key is queued on the channel
until the clock after the status is taken.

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
     - ``BACKLOG_LIMIT`` (channel c, 0 to 5)
     - RW
     - 96
     - Bits 7:0, most frames in the channel's backlog. A write with any of
       bits 31:8 set is refused with ``resp_error`` and leaves the value
       unchanged. 0 drops every frame that would join the backlog
   * - 0x010 + c
     - ``CHANNEL_STATUS`` (channel c, 0 to 5)
     - RO
     - 0
     - Bits 5:0 queued entries, bits 9:8 handover state (0 idle, 1 header
       offered, 2 payload, 3 waiting for status), bit 11 abort request,
       bits 15:12 next tag, bits 23:16 backlog frames, bits 31:24 keys
       with frames in the backlog (256 shows as 255 during an exchange)

A write to ``CONTROL`` or ``BACKLOG_LIMIT`` takes effect in the clock after
the unit accepts it, which is the clock of its ``resp_valid`` and one clock
before ``PREADY``. If the unit accepts a write in clock *k*, a channel that
it enables can offer a due frame from clock *k*\ +1.

The reset value of ``BACKLOG_LIMIT`` lets a container of 123 records for one
channel be held whole (32 in the queue, 91 in the backlog). A frame counts
against the limit from the clock it joins the backlog until the clock it
enters the queue, and an exchange leaves the count unchanged (see "Refill and
exchange"). A frame that arrives with the backlog at its limit is refused
during an exchange as at any other time. A new limit applies to frames that
join in later clocks. Lowering it below the frames already in the backlog
drops none of them, and the count then does not rise until it is below the
new limit. The limit bounds the cells that a channel
whose bus is held (a babbling node that always wins arbitration) can keep,
at three cells a frame.

Reset
-----

A reset clears every queue, backlog, key count, tag counter and register.
Cells held at the reset are not freed by the unit, because the buffer
manager's init sweep returns every cell to the free list. After the sweep,
in the first clock that ``operational`` is high, the unit accepts a flit and
a register request.

The handover outputs ``can_tx_valid``, ``can_tx_last`` and
``can_tx_abort_request`` are low from the first clock after reset until a
frame is offered. Until then they depend only on registers that the reset
clears, never on the frame fields of a queue entry, so they are known even in
a netlist that starts from unknown state.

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
     - Frame arrived at or after its launch time
   * - ``DROP_TX_QUEUE_FULL``
     - Frame that would join a backlog at ``BACKLOG_LIMIT`` (Backlog)
   * - ``DROP_MALFORMED``
     - Frame for channel 6 or 7 (index 6 or 7)

Events wait in a counter of 255 per channel and kind and leave one per clock.
The intake stalls rather than overflow a counter. A status event cannot be
stalled, so a counter that is full when a status arrives loses that event.

Limits
------

* A packet with more than three flits keeps only its first three cells.
* A frame that joins the backlog behind a full queue less than 95 clocks
  (285 ns) before its launch time, the longest wait for an operation under
  way, its join and its exchange, can be offered after its launch. A burst of
  such frames needs up to 55 clocks of lead for each.
* Frames leave the backlog at one every 16 clocks at most. When more than 32
  frames of a channel are due and the controller answers each frame faster
  than that, the queue runs out of due entries, and after a "done" the idle
  controller waits up to 16 clocks for the next backlog frame.
* The intake stage waits while a channel is busy, so a channel whose frames
  join the backlog or are exchanged delays the frames of the other channels
  by up to 15 clocks for each join, 16 for each refill and 40 for each
  exchange (a container of 123 records of different keys for one idle
  channel delays them by up to about 1,500 clocks, 4.5 us).
* The give-back margin of 256 ns is judged against a count looked ahead
  from registers by three steps of the count. With a fraction in the
  increment, an entry up to 262 ns before its launch can count as within
  the margin and is not given back.
* Among backlog frames with equal launch times, the order of different keys
  is not the key order, and ID order holds among the 32 queued entries only.
* Backlog frames keep no due state, and their launch times are compared
  only as wrap-safe differences. Frames held in the backlog for longer than
  about 2.1 s, by a disabled channel or a bus that is held, can therefore
  leave out of launch order.

Verification
------------

A checker, ``kgw_can_egress_chk``, is bound into every instance. It keeps its
own bitmap of the cells that the unit holds, from the flits it accepts to the
frees, and reports a cell that arrives twice, a free or read of a cell that
the unit does not hold, any link request, and a request that changes before
it is taken. It checks that each queue stays sorted by key with
non-decreasing launch times among equal keys, that no header beat is offered
while a frame sits in the controller, and that each accepted header beat
carries the next tag. An entry given back must be the last queued entry of
its key, neither due, within 256 ns of its launch nor offered or held, must
launch after the backlog's first frame, and must have the latest launch of the
qualifying entries.

A second checker is bound into every channel. It follows each frame from its
arrival to its release or drop and checks that frames of one key leave in
arrival order. Between backlog operations, the slots in use must equal the
backlog's frames and the keys in the backlog must be no more than its frames.
Launch times must not fall from a chain's first frame to the next, a refill
must find a free queue entry, an exchange must find a full one, and a frame
must join only below ``BACKLOG_LIMIT`` and be dropped only at it. The backlog
count may exceed ``BACKLOG_LIMIT`` only after the limit was lowered below it,
and it never rises while it does.

The unit testbench (``dv/unit/can_egress``) predicts every handover from its
own model of this chapter. It checks payloads and cell frees against the
frames it sent, same-key order, launch times as a lower bound, ID order
among the entries it knows to be queued, and every statistics count. A frame
whose launch falls between the acceptance of its tail and the latest clock
in which the intake can have taken it may be counted late or not, so late
counts and ``LATE_COUNT`` are checked to lie between the frames surely late
and those together with such frames (up to 3 per seed in ``random``, none in
the other tests).

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - Content
   * - ``idle_latency``
     - 40 frames per channel with spaced launches, each offered within one
       clock of its launch, including those refilled from the backlog
   * - ``same_id_order``
     - 64 frames of one ID on one channel and falling launches on one ID
   * - ``burst_123``
     - 123 frames of one channel due at once, handover order compared with
       the order rule above
   * - ``burst_123_abort``
     - The same with a quarter of the handovers aborted, each frame sent
       once and no stale status
   * - ``case5``
     - 40 frames at 4 ms and one at 0.6 ms, which is exchanged into the
       queue and offered within one clock of its launch
   * - ``backlog_limit``
     - A limit of 4 with a full queue, three frames dropped and counted
   * - ``giveback_limit``
     - A limit of 3 reached through exchanges in a row with the status read
       in every other clock, the backlog never over its limit, and a frame
       arriving at the limit with the queue full dropped
   * - ``exchange_no_lead``
     - A full queue and one earlier backlog frame, exchanged whatever its
       lead. The entry given back goes ahead of a later frame of its key
       in the backlog
   * - ``backlog_same_id``
     - A frame of one ID arriving after an earlier frame of its ID was
       refilled with buffer reads held off. The refill needs no read, and
       the frames leave in arrival order
   * - ``backlog_limit_full``
     - A limit of 255 filled by 255 keys behind a full queue of later
       frames. The backlog count never moves by more than one in a clock,
       256 keys show as 255, and every frame is delivered
   * - ``early_behind_large``
     - A container of 40 to 123 frames, then 1 to 19 frames launching
       494 us earlier, each exchanged into the queue and offered within one
       clock of its launch (two seeds)
   * - ``many_launch_lists``, ``ninth_launch``
     - Ten and nine launch times behind a full queue, every frame offered
       within one clock of its launch or of the previous status
   * - ``keys_255``, ``launch_times_255``
     - A limit of 255 filled by 255 keys, and by eight keys with 255
       launch times, behind a full queue, with an exchange at 256 keys
   * - ``limit_drop``
     - A backlog at its limit drops every frame that would join, and none
       below it
   * - ``giveback_to_chain``
     - An entry given back to a key with frames in the backlog leaves
       ahead of them
   * - ``equal_launches``
     - Many keys with one launch time, in any order among keys and in
       arrival order within each key
   * - ``late_local``, ``late_busy_idle``
     - Late frames and local forwards, late arrival on an idle channel and
       under a busy controller with the abort request
   * - ``same_id_forward``
     - One ID from two launch times and a local forward behind a full
       container in the backlog
   * - ``step_keeps_wait``, ``step_at_tail``
     - Steps of +30 us and -50 us, and of ±20 us in every clock around a
       tail, leave every offer within one clock of its launch
   * - ``abort_request``, ``stale_after_reset``, ``registers``
     - Abort request, stale statuses after a reset, registers and refusals
   * - ``reset_backlog``
     - Reset with 28 frames in the backlog, a flit and a register access in
       the first clock after it, then traffic
   * - ``long_wait_order``
     - Two frames of one ID held on a disabled channel until the count is
       2\ :sup:`31` ns past the first launch but not the second, then
       handed over in arrival order
   * - ``reset_idle_outputs``
     - Reset with 32 frames without data queued on every channel, then
       ``can_tx_valid``, ``can_tx_last`` and ``can_tx_abort_request`` low
       for 500 clocks, then traffic
   * - ``random``
     - Random traffic with back-pressure, aborts and stale statuses (two
       seeds)

``python3 dv/run_tests.py --only can_egress/`` runs them.

A channel timing testbench (``dv/unit/can_egress_timing``) drives one channel
with frames without data at 3 ns a clock and measures the figures of "Refill
and exchange" against their bounds. ``python3 dv/run_tests.py --only
can_egress_timing/`` runs it.

.. list-table:: Channel clock figures
   :header-rows: 1

   * - Test
     - Figure
     - Measured
     - Bound
   * - ``join``
     - Frame taken to the end of its join, new key / key in the backlog
     - 15 / 7 clocks
     - 15
   * - ``refill``
     - Queue entry freed to the read-ahead frame queued
     - 6 clocks
     - 6
   * - ``refill``
     - Queue entry freed to the next first frame ready, and refills in a row
     - 14 clocks
     - 16
   * - ``exchange``
     - Condition first holding to the backlog frame queued
     - 26 clocks
     - 40
