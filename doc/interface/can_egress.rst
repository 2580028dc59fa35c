CAN egress
==========

CAN egress (``kgw_can_egress``) takes CAN records from the fabric and hands
them to the six CAN FD controllers at their launch times. Records from the
unpacker arrive on the scheduled virtual channel with a launch time. Local
forwards from CAN ingress arrive on the best-effort virtual channel with
``local_forward`` set. Each channel keeps a queue of 32 entries sorted by ID
in flops and offers its controller the first eligible entry in ID order.
Frames that do not fit in the queue wait in the channel's backlog, which is
kept in the frames' own buffer cells and chained through the link RAM of the
buffer manager.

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
     - Cell reads, link writes, link reads and frees. The unit allocates and
       writes no cell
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

The backlog is a set of up to eight lists per channel, one per launch time,
ordered by launch time. A frame in a list keeps its cells, and its first
cell's link points to its second cell, its second to its third, and its last
cell's link to the first cell of the next frame of the list. A frame joins a
list as follows, where *L* is its launch time after the hash rule below:

#. If *L* has been reached and some list's launch time has been reached, the
   frame goes to the tail of the list with the latest launch time that has
   been reached, and takes that list's launch time.
#. Otherwise, if a list has launch time *L*, the frame goes to its tail.
#. Otherwise, if fewer than eight lists are in use, a new list with launch
   time *L* is opened.
#. Otherwise the frame finds no list.

A frame that finds no list, or finds the backlog already holding
``BACKLOG_LIMIT`` frames, enters the queue instead if the queue holds fewer
than 32 entries and the hash rule below did not apply to it. Otherwise it is
dropped, counted with ``DROP_TX_QUEUE_FULL``, and its cells are freed. A late
frame that is dropped is counted late as well.

Each channel keeps a filter of 16 entries indexed by a hash of the key::

   hash = key[3:0] ^ key[7:4] ^ key[11:8] ^ key[15:12] ^ key[19:16]
          ^ key[23:20] ^ key[27:24] ^ {2'b00, key[29:28]}

An entry counts the frames of its hash in the backlog. Since the count was
last zero, it also keeps the key of the first frame that joined, a mark that
is set when a frame with another key joins, and the latest time *L* of a
joining frame. A frame that joins the backlog while the entry of its
hash has a count above zero, and either the mark is set or the kept key is
its own, takes the later of its launch time (after the queue rule above) and
the entry's launch time. An entry given back counts like a joining frame,
and a frame that leaves the backlog lowers the count. Frames with one key
therefore never pass each other between queue and backlog. A frame is
delayed by a frame of another key only when their hashes are equal and the
mark is set, which happens more often the more keys the backlog holds.

Refill and exchange
-------------------

The backlog gives up its frames from the list with the earliest launch time,
from the head of that list. The unit reads the head frame's first cell and
its links ahead of need, so the frame is ready to enter the queue. Whenever
the queue holds fewer than 32 entries and the backlog holds a frame, the
ready head frame enters the queue by the queue rules, with the list's launch
time as its own, and leaves the backlog. The offer in the clock after a
"done" status is chosen among the entries already queued. The backlog frame
that refills the freed entry competes from the following offer.

A frame not yet due must not hold a queue entry that a due frame needs. When
the queue holds 32 entries and the earliest list's launch time is at most
4,096 ns ahead of the count of the previous clock, one entry is given back to
the backlog if the channel has fewer than eight lists in use and fewer than
255 backlog frames, and an entry qualifies. A qualifying entry:

* is not due,
* has a launch time strictly after that of the earliest list,
* is the last queued entry with its key, and
* is not offered to or held by the controller.

Of the qualifying entries, the one with the highest key is given back. It
goes to the head of the list with its launch time, or opens a new list, and
it counts for the filter of its hash like a joining frame. The head of the
earliest list then enters the queue in its place. An entry that is due, or
sits in the controller, is never given back, and an exchange never takes
back the frame it just placed.

An exchange changes the backlog count in neither of its two steps, because
it moves frames that the channel already holds and the frames of queue and
backlog together do not grow. The entry given back takes over the count of
the head frame from the clock it is placed in its list, and the head frame
is no longer counted when it enters the queue. The count therefore stays at
or below ``BACKLOG_LIMIT`` in every clock of an exchange. Between the two
steps the lists hold one frame more than the count, and the channel takes no
operation other than the removal of an entry whose "done" status was taken.

ID order holds among the 32 queued entries only. When more than 32 frames of
one channel are due at once, the queue offers its lowest key each time the
controller is free, and backlog frames enter the queue as entries free, in
launch-time order and, within one launch time, in the order in which they
joined their list. An entry given back joins its list ahead of the frames
already in it.

Intake
------

Each channel serves one operation at a time in a pipeline of four clocks:
an arriving frame, a refill, an exchange, or the removal of an entry whose
"done" status was taken. Removal goes first, then the exchange, then the
refill, then an arriving frame, so a channel takes a new frame at most once
every four clocks. One shared intake stage takes complete frames from the
two virtual channels in the order in which their tail flits were accepted
(the scheduled one first when both came in one clock), and hands each frame
to its channel's pipeline. Arrival order in this chapter is that order. The
intake stage waits while that channel is busy, so one busy channel can delay
frames for the others by a few clocks. On an idle channel whose backlog is
empty, a frame is in the queue, and eligible if due, seven clocks after its
tail flit is accepted. A frame that finds no list and takes a queue entry
instead needs one clock more.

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
       bits 15:12 next tag, bits 23:16 backlog frames, bits 27:24 lists in
       use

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

A reset clears every queue, list, filter count, tag counter and register.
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
     - Frame over ``BACKLOG_LIMIT``, or no list for its launch time
   * - ``DROP_MALFORMED``
     - Frame for channel 6 or 7 (index 6 or 7)

Events wait in a counter of 255 per channel and kind and leave one per clock.
The intake stalls rather than overflow a counter. A status event cannot be
stalled, so a counter that is full when a status arrives loses that event.

Limits
------

* A packet with more than three flits keeps only its first three cells.
* A channel's backlog holds frames of at most eight launch times. A due frame
  that joins shares the latest list already reached, so the limit applies to
  launch times still ahead, and a frame of a ninth launch time is dropped
  when the queue is full or the hash rule applied to it.
* An exchange needs fewer than eight lists in use. With eight lists in use
  and a full queue, a due backlog frame waits until an entry frees.
* An exchange also needs fewer than 255 backlog frames, because until its
  refill is applied the lists hold one frame more than the count, and a
  filter entry counts to at most 255. With ``BACKLOG_LIMIT`` at 255, a full
  backlog and a full queue, a due backlog frame waits until an entry frees.
* With many keys in the backlog most filter entries carry the mark, so a
  frame that arrives for an earlier launch than a large waiting container
  is often delayed to that container's launch time.
* Backlog lists and filter entries keep no due state, and their launch times
  are compared only as wrap-safe differences. A list counts as reached only
  while the count is less than 2\ :sup:`31` ns past its launch, and a frame
  that joins 2\ :sup:`31` ns or more after the launch of a list still held
  can be placed ahead of that list. Frames held in the backlog for longer
  than about 2.1 s, by a disabled channel or a bus that is held, can
  therefore leave out of launch order.

Verification
------------

A checker, ``kgw_can_egress_chk``, is bound into every instance. It keeps its
own bitmap of the cells that the unit holds, from the flits it accepts to the
frees, and reports a cell that arrives twice, a free, read or link access of a
cell that the unit does not hold, and a request that changes before it is
taken. It checks that each queue stays sorted by key with non-decreasing
launch times among equal keys, that each channel's lists are packed, counted
and sorted by launch time, that no header beat is offered while a frame sits
in the controller, and that each accepted header beat carries the next tag.
It also checks that the backlog count exceeds ``BACKLOG_LIMIT`` only after
the limit was lowered below it, and never rises while it does.

The unit testbench (``dv/unit/can_egress``) predicts every handover from its
own model of this chapter. It checks payloads and cell frees against the
frames it sent, same-key order, launch times as a lower bound, ID order on a
channel that has held no more than 32 frames for 3,000 clocks, and every
statistics count and ``LATE_COUNT``.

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
     - A limit of 3 reached before the exchange lead, three exchanges in a
       row with the status read in every other clock, the backlog never
       over its limit, and a frame arriving at the limit with the queue
       full dropped
   * - ``exchange_lead``
     - A full queue and one backlog frame. The give-back comes in the first
       clock in which the earliest list is at most 4,096 ns ahead of the
       count of the previous clock
   * - ``backlog_same_id``
     - A frame of one ID arriving while the queue has room and an earlier
       frame of its ID waits in the backlog, with buffer reads held off so
       no refill takes place. The frame joins the backlog and leaves second
   * - ``backlog_limit_full``
     - A limit of 255 with 255 frames in the backlog behind a full queue of
       later frames. The backlog count never moves by more than one in a
       clock, and every frame is delivered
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
