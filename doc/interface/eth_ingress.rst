Ethernet ingress
================

Each Ethernet port has one Ethernet ingress unit (``kgw_eth_ingress``,
parameter ``PORT`` 0 for port A and 1 for port B). It receives the express
and the preemptable MAC client streams of its port at the same time, as two
receive contexts. Every frame is parsed, identified by destination MAC and
VID, written into buffer cells as it arrives, and checked against its
stream's filter, stream gate and flow meter. At the frame's end the unit
combines the MAC status and these checks into one verdict. A frame that
passes every check asks the FRER unit for recovery and waits for its answer.
An accepted container frame then goes to the unpacker as one fabric packet.
Every other frame is dropped, its cells are freed, and the drop is counted
with its reason.

The unit never back-pressures a MAC. A frame that cannot be stored is
dropped and counted instead.

Ports
-----

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset, active low
   * - ``operational``
     - in
     - High once every unit has finished its init sweep
   * - ``init_done``
     - out
     - High from the end of this unit's init sweep until the next reset
   * - ``csr``
     - ``kgw_csr_if.unit``
     - Register window 8 (port A, byte base 0x8000) or 9 (port B, 0x9000)
   * - ``tables``
     - ``kgw_table_if.unit``
     - Tables 9, 11 and 13 (port A) or 10, 12 and 14 (port B), and the
       commit pause handshake
   * - ``stat``
     - ``kgw_stat_if.reporter``
     - Statistics events
   * - ``time_bus``
     - ``kgw_time_if.sink``
     - ``linear_ns`` (receive time) and ``monotonic_ns`` (meter refills)
   * - ``fabric``
     - ``kgw_fabric_src_if.producer``
     - Source 1 (port A) or 2 (port B) of the cell fabric
   * - ``buffer``
     - ``kgw_buf_if.client``
     - Buffer manager client 1 (port A) or 2 (port B), allocate, write and
       free only
   * - ``frer_express``, ``frer_preempt``
     - ``kgw_frer_rec_if.context_side``
     - Recovery requests of the express and the preemptable context (FRER
       contexts 0 and 1 for port A, 2 and 3 for port B)
   * - ``gate_state``
     - in, ``NUM_TC`` bits
     - Operating gate state of the port's eight traffic classes, from the
       egress scheduler of the same port
   * - ``rx_express_*``
     - in, ``tready`` out
     - Express MAC client stream (32-bit AXI4-Stream)
   * - ``rx_preempt_*``
     - in, ``tready`` out
     - Preemptable MAC client stream (32-bit AXI4-Stream)

Receive streams
---------------

``tready`` of both streams equals ``operational``. Beat ``k`` of a frame
carries frame bytes ``4k`` to ``4k+3`` in lane order (byte ``4k+j`` in
``tdata[8j+7:8j]``). ``tkeep`` is read only on the ``tlast`` beat, where its
set bits must be the low lanes. Every other beat is taken as four bytes. The
frame length is the byte count from the destination MAC to the last byte
that the MAC delivers (the FCS is not part of it). ``tuser`` on the
``tlast`` beat marks a MAC error, and ``tuser`` on any other beat is
ignored.

After a reset each context discards every beat up to and including the
first ``tlast``, because the MAC may resume in the middle of a frame. The
discarded beats are not counted. The ``STATUS`` register shows when each
context has resynchronized.

The linear time (``linear_ns[31:0]``) is sampled at the first beat of every
frame, and so are ``gate_state`` and the PTP view (``seconds`` and
``nanos``) for the host's ingress timestamp.

Parsing and stream identification
---------------------------------

The parser reads the first 24 bytes of a frame.

* Bytes 0 to 5 are the destination MAC, byte 0 in ``destination[47:40]``.
* If bytes 12 and 13 hold 0x8100, the frame is tagged. The PCP and the VID
  come from bytes 14 and 15, and the next EtherType is read at byte 16.
  Otherwise the frame is untagged, its VID is 0, and the EtherType is read
  at byte 12.
* If that EtherType is 0xF1C1, the frame carries an R-TAG. The sequence
  number is in the R-TAG's bytes 4 and 5 (bytes 20 and 21 of a tagged frame,
  16 and 17 of an untagged one), and the frame's EtherType follows it.

The header length is 14 bytes, plus 4 for the VLAN tag, plus 6 for the
R-TAG (24 bytes for a container). A frame without an R-TAG is sent to
recovery with ``req_tagged`` low and sequence number 0.

Identification looks up the key ``{4'b0, destination[47:0], vid[11:0]}`` in
the identification table, four ways of 128 entries, at the way slots of the
Hash functions section of this specification. A frame hits way ``w`` when
entry ``w * 128 + slot`` is valid and its destination and VID equal the
frame's. If one key is placed in several ways, the lowest way wins. Each
port has its own identification, filter and meter tables.

Verdict
-------

The checks are made in the order below, and the first one that fails gives
the frame's one drop reason.

.. list-table:: Verdict order
   :header-rows: 1

   * - Step
     - Frame
     - Outcome
   * - 1
     - The context has no room to track the frame (see Buffering)
     - ``DROP_NO_BUFFER``
   * - 2
     - ``tuser`` on the ``tlast`` beat
     - ``DROP_MAC_ERROR``
   * - 3
     - Shorter than its header length, or longer than 1,536 bytes
     - ``DROP_LENGTH``
   * - 4
     - EtherType 0x88F7 (PTP), or no identification hit while
       ``UNMATCHED_TO_HOST`` is set
     - Host frame, dropped with ``DROP_NO_BUFFER`` if a cell was refused and
       otherwise sent to the host
   * - 5
     - No identification hit
     - ``DROP_FILTERED``
   * - 6
     - The stream's ``ENABLE`` is clear
     - ``DROP_FILTERED``
   * - 7
     - Longer than the stream's ``MAX_SDU``
     - ``DROP_LENGTH``
   * - 8
     - Stream gate closed (below)
     - ``DROP_GATE_CLOSED``
   * - 9
     - Meter enabled and the frame is red (below)
     - ``DROP_METER_RED``
   * - 10
     - A cell was refused, or the frame could not be stored
     - ``DROP_NO_BUFFER``
   * - 11
     - Recovery answers ``FRER_DISCARD`` or ``FRER_ROGUE``
     - ``DROP_FRER_DISCARD``
   * - 12
     - The stream's ``CONTAINER`` is clear
     - Host frame, sent to the host
   * - 13
     - Otherwise
     - Sent to the unpacker

Only a frame that reaches step 11 sends a recovery request, so a frame
dropped by its gate, meter or buffer never marks a sequence number as seen.
Its verdict waits for the reply. The FRER unit never counts
``DROP_FRER_DISCARD``, and this unit counts it once per frame.

A host frame (steps 4 and 12) that finds the port's best-effort pending
list full when it retires is dropped with ``DROP_CONGESTED`` (see Fabric
packets).

Stream gate
~~~~~~~~~~~

``GATE_MODE`` 0 keeps the gate open, 1 keeps it closed, and 2 makes it
follow bit ``GATE_TC`` of ``gate_state`` as sampled at the frame's first
beat. The gate is also closed while the stream's sticky bit is set. When
``STICKY_ENABLE`` is set, a frame dropped at step 8 sets the sticky bit, so
every later frame of the stream is dropped until you clear the bit by
writing the filter entry with ``STICKY_CLOSED`` clear. Two frames of one
stream that reach step 8 in the same clock on the two contexts are judged
against the same sticky bit, so which of them closes the gate first is
free.

Flow meter
~~~~~~~~~~

The meter is a two-rate three-color meter in color-blind mode without
coupling. It has a committed bucket (rate ``CIR``, size ``CBS``) and an
excess bucket (rate ``EIR``, size ``EBS``). Tokens are counted in units of
1/65,536,000 byte, so a bucket of ``B`` bytes holds ``B * 65,536,000``
tokens and a frame of ``L`` bytes costs ``L * 65,536,000``. Over ``d``
nanoseconds a bucket gains ``rate * d`` tokens, where the rate is in bytes
per microsecond with 16 fraction bits.

A frame is metered at the time ``t`` of ``monotonic_ns`` in the meter's
read stage, about eleven clocks after the frame's last beat. Let ``T`` be the
last update time. If ``t`` is at or after ``T`` (32-bit wrap-safe), both
buckets gain the refill of ``t - T`` and ``T`` becomes ``t``. Otherwise no
refill is added. Each bucket is then capped at its size. The frame is green
if the committed bucket holds at least its cost, and the cost is taken from
that bucket. Otherwise it is yellow if the excess bucket holds its cost,
which is taken from the excess bucket. Otherwise it is red and no tokens are
taken. A yellow frame is passed and counted with ``STAT_METER_YELLOW``.

Writing a meter entry fills both buckets to their new sizes. A walker
refreshes one meter every 16 clocks through the same pipeline, so every
meter is updated at least every 4,096 clocks and an elapsed time never
wraps. All updates of a meter go through one read-modify-write pipeline,
and a frame always sees the effect of every earlier frame and refresh on
its meter. Frames of the two contexts that use one meter are charged in the
order in which they reach the meter, which is free for frames that end
within a few clocks of each other.

Buffering
---------

A frame is written into cells of 32 bytes as it arrives, and cell ``n``
holds frame bytes ``32n`` to ``32n+31`` in the byte order given under
Streams and byte order. Bytes of the last cell past the frame end are zero.
The cells are charged to account ``stream`` when the frame hit a stream whose
``CONTAINER`` is set, and to account 257 (port to host) otherwise. A frame
holds at most 48 cells (1,536 bytes).

Each context tracks two frames at a time, from the first beat of a frame
until its verdict takes it. It can hold four frames with cells and four
complete cells that wait for their allocation. A frame holds its place from
its first beat until the handle of its last cell has been read out for the
port's output queue of four cells (or for the best-effort pending list), and
a frame without cells holds it until its verdict. Both places are free again
for a first beat in the next clock. A frame is dropped with
``DROP_NO_BUFFER`` when:

* a cell allocation is refused,
* its first beat arrives while the context already holds four frames,
* a cell is complete while four cells wait for allocation (only when the
  buffer manager holds off allocations for a long time, or a commit holds
  the lookups while a MAC delivers faster than the line rate of the port,
  see Commit pause), or
* its first beat arrives while the context tracks two frames, in which case
  its header is not read and it is counted as in step 1.

After a refusal no further cell of the frame is requested. Every cell that
the frame was granted is freed after its verdict.

Fabric packets
--------------

Accepted frames and frames to be freed leave in the order of their verdicts,
through one queue of four entries per port. An accepted container frame is
sent on the scheduled lane (0) to ``SINK_UNPACKER`` as one packet of one flit
per cell, head flit first. Only the head flit carries a descriptor, and every
other flit's descriptor is zero.

A host frame is moved from the context into the port's best-effort pending
list, which holds up to 4 frames and 64 cells, and is sent from there on the
best-effort lane (1) to ``SINK_HOST_EGRESS`` with ``desc_host_egress_t``
(host port chapter). Its cells stay charged to account 257. A host frame that
retires while the list lacks room for its cells or for one more frame is
freed and counted with ``DROP_CONGESTED``. Because the list holds the cell
handles itself, a stalled host never holds a context's frame slots, and
container frames keep leaving on the scheduled lane.

.. list-table:: ``desc_unpacker_t`` of the head flit
   :header-rows: 1

   * - Field
     - Value
   * - ``port``
     - ``PORT``
   * - ``stream``
     - Stream handle from identification
   * - ``length``
     - Frame length in bytes
   * - ``sequence_number``
     - R-TAG sequence number, 0 without an R-TAG
   * - ``rx_time``
     - ``linear_ns[31:0]`` at the frame's first beat
   * - ``reserved``
     - 0

Statistics
----------

Every frame that a context receives after its resynchronization produces the
events below, in this order, one per clock. The events of one frame wait in
an eight-entry queue, and a full queue holds the verdicts back but never
loses an event.

.. list-table:: Events per frame
   :header-rows: 1

   * - Event
     - Set and index
     - When
   * - ``STAT_FRAMES_IN`` (32)
     - ``STAT_SET_PORT``, ``PORT``
     - Every frame
   * - Drop reason
     - ``STAT_SET_PORT``, ``PORT``
     - Every dropped frame
   * - Drop reason
     - ``STAT_SET_STREAM``, stream
     - A dropped frame that reached step 6
   * - ``STAT_METER_YELLOW`` (41)
     - ``STAT_SET_STREAM``, stream
     - A frame marked yellow, whatever its verdict

Tables
------

Tables are reached through ``kgw_table_if`` with 128-bit entries. Bits not
listed are reserved. Write them as zero, they read as zero.

.. list-table:: Tables of the unit
   :header-rows: 1

   * - Id (port A, port B)
     - Table
     - Index
     - After init
   * - 9, 10
     - ``TABLE_STREAM_ID_A/B``
     - ``way * 128 + slot``, 0 to 511
     - All zero (invalid)
   * - 11, 12
     - ``TABLE_STREAM_FILTER_A/B``
     - stream, 0 to 255
     - All zero (disabled, sticky bit clear)
   * - 13, 14
     - ``TABLE_METER_A/B``
     - meter, 0 to 255
     - All zero (every metered frame is red)

.. list-table:: Identification entry
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - VID
   * - 59:12
     - Destination MAC
   * - 63
     - Valid
   * - 71:64
     - Stream handle

.. list-table:: Filter entry
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``ENABLE``
     - Frames of the stream are accepted
   * - 1
     - ``CONTAINER``
     - Frames go to the unpacker and are charged to the stream's account
   * - 27:16
     - ``MAX_SDU``
     - Largest frame length in bytes
   * - 33:32
     - ``GATE_MODE``
     - 0 open, 1 closed, 2 follow ``GATE_TC``. A write of 3 is refused.
   * - 38:36
     - ``GATE_TC``
     - Traffic class followed in mode 2
   * - 40
     - ``STICKY_ENABLE``
     - A frame dropped by the gate closes it until the sticky bit is cleared
   * - 41
     - ``STICKY_CLOSED``
     - The sticky bit. A read returns its current value, and a write sets it
       to the written value.
   * - 48
     - ``METER_ENABLE``
     - The frame is metered
   * - 63:56
     - ``METER``
     - Meter index

.. list-table:: Meter entry
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 23:0
     - ``CIR``
     - Committed rate, bytes per microsecond with 16 fraction bits
   * - 47:32
     - ``CBS``
     - Committed bucket size in bytes
   * - 87:64
     - ``EIR``
     - Excess rate, bytes per microsecond with 16 fraction bits
   * - 111:96
     - ``EBS``
     - Excess bucket size in bytes

A meter read returns the rates and sizes, not the bucket levels. A write
answers with zero data.

The unit accepts table requests once ``operational`` is high. A write is
answered in the clock after it is accepted, and it is then applied from a
two-entry queue, in the order the requests were accepted. An index out of
range, a filter write with ``GATE_MODE`` 3, or a table id that the unit does
not own is answered with ``resp_error`` in the clock after acceptance and
changes nothing. A read waits in the same queue behind the writes accepted
before it, so it returns their values. Identification and filter reads are
answered four clocks after acceptance at the earliest and meter reads seven,
later while frames use the pipelines. ``req_ready`` is low while a read waits
for its answer and while the queue is full. A queued request waits while a
frame's filter read is due, so it never changes an entry that a lookup in
flight is reading.

While the queue holds a request, no frame is admitted to identification or
to the meter. A write is therefore applied before any lookup that starts
after its answer, and a lookup accepted before the write is applied uses the
old entry. A write that meets no lookup in flight enters the identification
RAMs, the filter RAM or the meter pipeline in the clock of its answer.

Commit pause
~~~~~~~~~~~~

While ``pause_request`` is high, and until the table queue is empty after it
falls, no frame is admitted to identification or to the meter. ``paused``
rises once no frame is left in either pipeline, at most 12 clocks after
``pause_request`` (measured at most 5 in the
``commit`` test at seeds 1 to 8), and stays high until ``pause_request``
falls. The MAC streams are still accepted during the pause, and frames wait
in the contexts. The meter walker keeps running.

Because every write is taken in the clock it is offered and answered in the
next clock, a commit of 16 writes to the unit's tables pauses it for no more
than the 114 clocks of the register chapter (Tables, Commit). A pause of up
to 114 clocks drops no frame as long as each MAC client stream delivers
no faster than the line rate of the port (1 Gb/s, one beat per 32 ns). A
frame then takes at least 224 clocks from its first beat to the first beat
of the next frame on the same stream, so no frame both starts and ends
within a pause. A context holds at most one ended frame that waits for its
lookup and one frame in reception, and the bytes that arrive before the
lookups catch up fill at most three of the four staged cells. A MAC that
delivers faster, for example a whole frame at one beat per clock, can fill
the staged cells or the two tracked frames during a pause, and the frame
that finds no room is dropped with ``DROP_NO_BUFFER`` (see Buffering).

Registers
---------

Offsets are 32-bit word offsets. Every access is answered one clock after
acceptance. An unmapped offset or a write to ``STATUS`` answers
``resp_error``.

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Bits
   * - 0x000
     - ``STATUS``
     - RO
     - 0
     - 0 init done, 1 paused, 3:2 express and preemptable context
       resynchronized, 5:4 express and preemptable frame in the verdict,
       8:6 fabric and free queue level, 19:16 statistics events waiting
   * - 0x001
     - ``CONTROL``
     - RW
     - 0
     - Bit 0 ``UNMATCHED_TO_HOST``. Frames without an identification hit go
       to the host instead of ``DROP_FILTERED``

Reset and init
--------------

``rst_n`` empties every queue, drops every frame in progress without a
count, clears the sticky bits and sets ``CONTROL`` to 0. Cells held at the
reset are not freed, since the buffer manager is reset with the unit. After
reset the init sweep of 256 clocks clears every identification, filter and
meter entry, and ``init_done`` rises at its end. Until ``operational`` is
high, ``tready`` is low and the fabric, buffer, recovery and statistics
outputs are idle.

Verification
------------

The unit testbench (``dv/unit/eth_ingress``) drives both MAC streams, plays
the buffer manager (allocation six clocks after the handshake, refusal per
account, a cell store), the fabric sink, the recovery unit (a pass unless
the same stream and sequence number was seen before) and the statistics
port, all with random back-pressure. A model written from this chapter
predicts every delivered packet with its descriptor and bytes, every
statistics counter and the number of recovery requests. At the end of each
test every cell must be back in the buffer model. The bound checker
``kgw_eth_ingress_chk`` asserts handshake stability on the fabric, buffer,
recovery and statistics ports, idle outputs before ``operational``, the
staging and queue limits and the commit pause rules.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it covers
   * - ``identify``
     - Streams in all four ways, tagged and untagged frames, unmatched,
       PTP, disabled and host streams, ``UNMATCHED_TO_HOST``, table read
       back and refused accesses
   * - ``drops``
     - MAC error, short header, ``MAX_SDU``, frames over 1,536 bytes,
       refused cells, recovery discards on both contexts
   * - ``gate_meter``
     - Gate modes, sticky close and its clearing, green, yellow and red
       frames. A copy dropped by its gate, meter or buffer sends no request,
       and the other context's copy of the same number is then delivered.
   * - ``line_rate``
     - 400 frames on both contexts at one beat per clock, MAC errors, 30 %
       fabric and statistics back-pressure. Frames that find their context
       full are dropped with ``DROP_NO_BUFFER`` (below).
   * - ``reset_resync``
     - Reset while both contexts are in mid-frame, a table and a register
       read in the first clock after init, discard up to ``tlast``, then
       traffic
   * - ``commit``
     - 120 frames at 1 Gb/s on both contexts and a commit every 50 to 1,500
       clocks until they end, each pause 40 to 114 clocks long (a third of
       them 114). ``paused`` must rise within 12 clocks, and every frame must
       be delivered.
   * - ``commit_writes``
     - 120 frames at 1 Gb/s on both contexts and commits of 16 writes to the
       identification, filter and meter tables every 20 to 600 clocks until
       they end, issued as the registers unit does. Every write must be taken
       when offered and answered in the next clock, every pause must last no
       more than 114 clocks, every frame must be delivered, and the last
       commit's entries must read back (three seeds)
   * - ``meter_shared``
     - 60 frames on one meter from both contexts at one beat per clock.
       Exactly 20 green, 15 yellow and 25 red frames in any order
   * - ``meter_refill``
     - A committed rate of 10 bytes per microsecond. A burst drains the
       bucket, 24 us refill it to its size, and 6 us are not enough for a
       frame
   * - ``random``
     - Random filters, gates, meters, refusals, PTP and MAC errors with
       back-pressure on every port (two seeds)
   * - ``host_stall``
     - The best-effort lane held while seven PTP frames and seven
       containers arrive. Every container is delivered during the stall,
       four PTP frames fill the pending list and three are dropped with
       ``DROP_CONGESTED``, and the four are delivered after the release.

Host frames are checked on the best-effort lane with their bytes, port,
context and length. Only ``host_stall`` stalls that lane, and the testbench
drives the PTP view as zero, so the ingress timestamp is not covered here.

In ``line_rate`` the fabric back-pressure fills the slots of a context, and
sometimes its two tracked frames. Which frames are then dropped depends on
the clocks of the verdict and of the slot release, which are not seen at the
ports. The model bounds each of them from port events, and decides each
frame from the bounds of the frames ahead of it on its context. A verdict
comes after the last beat and the last cell write of the frame and at least
three clocks after the recovery request of the previous frame, and before
the recovery request or the first leaving cell of the frame itself or of a
later frame of the context. A slot is released after the last cell write of
its frame, at least three clocks after its recovery request and after the
cell four places ahead of its last cell has left the output queue, and
before its last cell leaves. A frame that must have found room must be
stored, a frame that must have found its context full must be dropped, and
one between the bounds is taken as seen. A dropped frame that either limit
may have dropped is counted as in step 1, and the drop count of its stream
decides how many such frames the full slots dropped instead. The test prints
these numbers, and at seeds 1 to 10 up to 8 frames per seed fall between the
bounds. At seed 8 one dropped frame falls in that last case. The bounds were
compared, outside the test suite, with the verdict and release clocks inside
the unit at seeds 1 to 16, and all 12,770 of those clocks lay within them.

Apart from ``meter_refill``, the meter tests use zero rates, so colors
follow from the bucket sizes alone. ``meter_refill`` checks the refill only
with margins of tens of bytes, not to the token. No test covers the walker
over an idle time near 2\ :sup:`31` ns or the excess rate, and the overrun
drop of step 1 is not predicted exactly.

Every entry of ``tests.txt`` passes with assertions on, ``line_rate`` at
seeds 1 to 10, ``commit`` at seeds 1 to 8 and ``commit_writes`` at seeds 1
to 3. In ``commit_writes`` the longest pause of a seed was 50 to 53 clocks
(``make test``).

The model of the testbench was written together with the RTL of this unit,
so it is not an independent check.

The unit's timing after layout is given in the synthesis guide (Synthesis,
Layout results).
