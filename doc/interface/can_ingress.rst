CAN ingress
===========

CAN ingress takes received frames from the six CAN FD controllers, decides
where each frame goes, and writes one CAN record per destination into the
shared buffer. Each channel has its own intake buffer. A round-robin pick
feeds complete frames, one per clock at most, into a single classification
pipeline that looks the frame up in a hashed exact table, a set of masked
rules and the channel's default action, and then charges the matching rule's
token bucket. A passing frame is written as a CAN record, once for its stream
(to the packer on the scheduled virtual channel) and once for every
local-forward channel (to CAN egress on the best-effort virtual channel).
Every drop is reported to statistics with its reason.

Ports
-----

The unit has the common unit ports followed by the receive handover of the
six controllers. Index ``c`` is the channel.

.. list-table::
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
     - Register window 2 (byte base 0x2000)
   * - ``tables``
     - ``kgw_table_if.unit``
     - Tables 0 to 3 and the commit pause handshake
   * - ``stat``
     - ``kgw_stat_if.reporter``
     - Statistics events
   * - ``time_bus``
     - ``kgw_time_if.sink``
     - Only ``monotonic_ns`` is used
   * - ``fabric``
     - ``kgw_fabric_src_if.producer``
     - Source 0 of the cell fabric, lane 0 scheduled, lane 1 best effort
   * - ``buffer``
     - ``kgw_buf_if.client``
     - Buffer manager client 0 (allocate, write and free only)
   * - ``can_rx_*[c]``
     - in, ``can_rx_ready`` out
     - Receive handover, see below

``can_rx_ready[c]`` is high whenever ``operational`` is high and the unit is
out of reset, and low otherwise. It does not depend on ``can_rx_valid`` or on
how full the unit is.

Receive handover
----------------

A frame is a header beat (``can_rx_first`` high) followed by its payload
words, with ``can_rx_last`` on the final beat. The header beat carries
``can_rx_id``, ``can_rx_ide``, ``can_rx_fdf``, ``can_rx_brs``,
``can_rx_esi``, ``can_rx_dlc`` and ``can_rx_timestamp``, the controller's
start-of-frame time. A frame with ``n`` data bytes has ``ceil(n / 4)``
payload words, where ``n`` follows the DLC (CAN FD lengths for FDF frames,
at most 8 bytes for classic frames). Payload byte ``k`` is carried in word
``k / 4`` at bits ``[8j+7:8j]``, ``j = k mod 4``. A frame without data has
``can_rx_last`` on its header beat. Data bits past the last data byte of the
last word are ignored. For a base-format frame (IDE low) bits 28:11 of
``can_rx_id`` are ignored and taken as zero everywhere below.

The unit samples ``time_bus.monotonic_ns`` in the clock of the header beat.
This intake stamp is used by the policer and sent to the packer.

A frame is malformed, and dropped with ``DROP_MALFORMED``, in these cases:

.. list-table::
   :header-rows: 1

   * - Case
     - What follows
   * - ``can_rx_last`` comes before the word the DLC makes last, or on a
       header beat whose DLC calls for data
     - The frame ends there and the next beat should be a header beat
   * - ``can_rx_last`` is missing on the word the DLC makes last, or on a
       header beat whose DLC calls for no data
     - Every beat up to the next header beat is discarded without a report
   * - A header beat arrives before the open frame's last beat
     - The open frame is dropped and the header beat starts a new frame
   * - A payload beat arrives while no frame is open
     - One drop is reported, and every beat up to the next header beat is
       discarded without a report

One header beat can therefore close one malformed frame and open another,
and two ``DROP_MALFORMED`` reports can come from one clock. After reset each
channel discards every beat up to the next header beat without a report.

Channel enable
~~~~~~~~~~~~~~

Bit ``c`` of ``CONTROL`` enables channel ``c``. A disabled channel still
accepts every beat. A frame whose header beat arrives while its channel is
disabled is neither stored nor reported, even if it is malformed, and a
payload beat with no open frame on a disabled channel is not reported. A
write to ``CONTROL`` applies to beats in the clocks after the clock in which
the write is accepted.

Intake buffer
~~~~~~~~~~~~~

Each channel holds up to 4 complete frames waiting for the pick and up to 32
payload words (two maximum frames). The decision to store a frame is made at
its header beat. The frame is stored only if fewer than 4 frames wait for the
pick and the payload words held plus its own words are at most 32. A frame
leaves the 4-frame count when it is picked, and its payload words are freed
when the record writer has copied them, or when the frame is dropped by the
classification. A frame that was not stored is dropped with
``DROP_CONGESTED`` at its last beat, unless it turns out malformed, in which
case it counts as malformed only. At CAN FD rates the buffer never fills (see
Timing), so this drop only shows when a controller delivers frames faster
than the bus can, or during a long commit pause.

Classification
--------------

The lookup key is ``{31'b0, channel[2:0], ide, id[28:0]}``. The exact table
has four ways of 512 entries, hashed with the CRC functions given under Hash
functions. Way 0 is at slot ``crc32[8:0]``, way 1 at ``crc32[20:12]``, way 2
at ``crc32c[8:0]`` and way 3 at ``crc32c[20:12]``. A frame hits way
``w`` when entry ``w * 512 + slot`` is valid and its stored key equals the
frame's key. If you place one key in several ways, the lowest way wins.
An entry stored at a slot other than its key's hash slot never matches.

At the same time the 64 masked rules are compared. Rule ``r`` matches when it
is valid and ``((key ^ value) & mask) == 0`` over the 33 key bits (channel,
IDE, ID). The lowest-numbered matching rule wins.

An exact hit wins over a masked match, and with neither the channel's default
action applies. The chosen action gives a stream (valid bit and 8-bit
handle), a local-forward channel mask and a policer profile. Bit ``c`` of the
forward mask for the frame's own channel is ignored. A frame whose action has
no valid stream and no other forward channel has no destination and is
dropped with ``DROP_NO_RULE``, whether the action came from a rule or from
the default. Such a frame does not touch any token bucket.

Policing
--------

Every rule has its own token bucket. Exact entry ``i`` owns bucket ``i``,
masked rule ``r`` owns bucket ``2048 + r`` and the default of channel ``c``
owns bucket ``2112 + c``. The profile named in the action gives the rate and
the burst. Tokens count record bytes, in units of 1/65,536,000 byte so that
the arithmetic below is exact.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value in tokens
   * - Cap ``C``
     - ``burst * 65,536,000``
   * - Cost of a frame
     - ``record_length * 65,536,000`` (record length 12 to 76 bytes)
   * - Refill over ``d`` ns
     - ``rate * d`` (rate in bytes per us with 16 fraction bits)

A frame with a destination and a profile that is not unlimited is policed at
its intake stamp ``t``. Let ``L`` be the bucket's last update time and ``T``
its tokens. If ``t`` is at or after ``L`` (32-bit wrap-safe), then
``T = min(C, T + rate * (t - L))`` and ``L = t``. Otherwise only
``T = min(C, T)`` applies, because a negative elapsed time counts as zero. The
frame passes if ``T >= cost``, and then ``T = T - cost``. Otherwise it is
dropped with ``DROP_POLICED`` and ``T`` keeps the refill. A frame whose
profile is unlimited always passes and leaves its bucket alone.

Writing any entry of tables 0, 1 or 3, valid or not, fills the entry's bucket
to the cap of the profile the written action names, as that profile stands at
the write. Within a commit, write a profile before the rules that use it. The
init sweep empties
the masked and default buckets, and an exact bucket is undefined until its
entry is written, which is also what makes the entry valid.

A background walker passes every rule once per 2,118 walker slots and applies
the same refill at a time no later than the intake stamp of any frame still
waiting to be policed. The walker takes every pipeline slot that no frame or
table access uses, and at least one slot in 16, so each bucket is updated at
least every 33,888 clocks (about 102 us). Because the refill is exact and is
capped only at ``C``, these updates change no outcome. They keep ``t - L``
below 2^31 ns as long as no frame waits in an intake buffer for more than
about two seconds. Two cases are order dependent:

- When a profile's rate or burst is written, elapsed time up to each bucket's
  next update (at most 102 us later) may be credited at the old rate. Write
  the rules that use a changed profile in the same commit to get a defined
  state.
- Frames from several channels that share one masked rule's bucket are
  policed in the order the pick gives them, which is free with respect to
  their handover times. Frames of one channel are always policed in handover
  order.

Records and packets
-------------------

A passing frame counts ``STAT_FRAMES_IN`` and becomes one CAN record in the
layout given under Container format. Byte 0 holds the record length, byte 1
the source channel, IDE, FDF, BRS and ESI, byte 2 the DLC, bytes 4 to 7 the
ID and bytes 8 to 11 ``can_rx_timestamp``, both big-endian. The data bytes
and zero padding to the record length follow. Record byte ``k`` sits in cell
``k / 32`` at bits ``[8(k mod 32)+7 : 8(k mod 32)]``. Bytes of the last cell past the
record are zero. A record of up to 32 bytes takes one cell, up to 64 bytes
two cells and up to 76 bytes three cells.

The record is written once per destination. The stream copy comes first if
the stream is valid, then one copy per forward channel from channel 0
upwards. Every copy has its own cells and its own packet of one flit per
cell, head flit first. Only the head flit carries a descriptor, and the
descriptor of every other flit is zero.

.. list-table::
   :header-rows: 1

   * - Copy
     - Account
     - Lane and sink
     - Descriptor
   * - Stream
     - the stream handle
     - 0 (scheduled), ``SINK_PACKER``
     - ``desc_packer_t``: stream, source channel, record length,
       ``sof_time`` = ``can_rx_timestamp``, ``intake_age`` = intake stamp
   * - Local forward to ``c``
     - ``ACCOUNT_LOCAL_FWD_BASE + c``
     - 1 (best effort), ``SINK_CAN_EGRESS``
     - ``desc_can_egress_t``: ``local_forward`` 1, stream handle (0 without
       a stream), channel ``c``, record length, header fields of the frame,
       ``launch_time`` 0

For each copy the unit requests every cell the copy needs. If any request is
refused, the cells granted to that copy are freed again (they may have been
written first) and the copy is dropped with ``DROP_NO_BUFFER``. A local copy
that finds the best-effort pending list full is dropped with
``DROP_CONGESTED`` before any cell is requested. The stream copy is never
dropped for a full scheduled pending list. It waits for room, which holds up
the frames behind it. Other copies of a frame are not affected by the drop of
one copy. Each pending list holds 4 packets. The two lanes are independent,
so a stalled best-effort sink never holds a scheduled packet. On each lane
the packets of one source channel leave in handover order.

Statistics
----------

Every event goes to the channel set with index = source channel. Where the
frame's action has a valid stream, the drops marked below also go to the
stream set with index = stream handle. Events are not lost while the
statistics port is busy. Reports of the record writer wait in a queue of 4
that holds the writer up, and malformed and intake-full drops are counted per
channel, up to 65,535 of each waiting. The order of events is free.

.. list-table::
   :header-rows: 1

   * - Case
     - Counter
     - Stream set
     - Count
   * - Frame passed classification and policing
     - ``STAT_FRAMES_IN`` (32)
     - no
     - once per frame
   * - Malformed handover
     - ``DROP_MALFORMED`` (2)
     - no
     - once per malformed frame or orphan run
   * - Frame not stored by the intake buffer
     - ``DROP_CONGESTED`` (5)
     - no
     - once per frame
   * - No destination
     - ``DROP_NO_RULE`` (1)
     - no
     - once per frame
   * - Token bucket short
     - ``DROP_POLICED`` (3)
     - yes
     - once per frame
   * - A cell request of a copy refused
     - ``DROP_NO_BUFFER`` (4)
     - yes
     - once per dropped copy
   * - Best-effort pending list full
     - ``DROP_CONGESTED`` (5)
     - yes
     - once per dropped local copy

Tables
------

Tables are reached through ``kgw_table_if`` with 128-bit entries. Bits not
listed are reserved. Write them as zero, and they read as zero. A read returns
only the fields the table stores, so an exact entry reads its mask field as
zero and a default entry reads everything but its action as zero.

.. list-table:: Tables of the unit
   :header-rows: 1

   * - Id
     - Table
     - Index
     - Reset value
   * - 0
     - ``TABLE_CAN_EXACT``
     - ``way * 512 + slot``, 0 to 2,047
     - All zero (invalid)
   * - 1
     - ``TABLE_CAN_MASKED``
     - rule, 0 to 63
     - All zero (invalid)
   * - 2
     - ``TABLE_CAN_POLICER``
     - profile, 0 to 63
     - Profile 0 unlimited, profiles 1 to 63 zero (every frame policed)
   * - 3
     - ``TABLE_CAN_DEFAULT``
     - channel, 0 to 5
     - All zero (no destination, so ``DROP_NO_RULE``)

.. list-table:: Rule entry (tables 0, 1 and 3)
   :header-rows: 1

   * - Bits
     - Field
     - Tables
   * - 28:0
     - ID (key bits 28:0, or the value for masked rules)
     - 0, 1
   * - 29
     - IDE (key bit 29)
     - 0, 1
   * - 32:30
     - Channel (key bits 32:30)
     - 0, 1
   * - 63
     - Valid
     - 0, 1
   * - 92:64
     - ID mask, 1 compares the bit
     - 1
   * - 93
     - IDE mask
     - 1
   * - 96:94
     - Channel mask
     - 1
   * - 104
     - Stream valid
     - 0, 1, 3
   * - 110:105
     - Policer profile
     - 0, 1, 3
   * - 119:112
     - Stream handle
     - 0, 1, 3
   * - 125:120
     - Local-forward mask, bit ``c`` for channel ``c``
     - 0, 1, 3

.. list-table:: Policer profile (table 2)
   :header-rows: 1

   * - Bits
     - Field
   * - 23:0
     - Rate in bytes per microsecond, unsigned with 16 fraction bits
       (bits 23:16 integer part)
   * - 47:32
     - Burst in bytes
   * - 63
     - Unlimited

The unit serves one table request at a time, so ``req_ready`` stays low from
acceptance until the response. An index out of range or a table id other than
0 to 3 is answered with ``resp_error`` in the clock after acceptance and
changes nothing. Every other request is answered 10 clocks after acceptance,
or later when it waits for a slot. Reads may come at any time. A read takes
one pipeline slot and delays the pick by at most one clock.

Commit pause
~~~~~~~~~~~~

When ``pause_request`` rises the unit stops picking frames and raises
``paused`` once no frame is left in the first three pipeline stages, at most
4 clocks later. It holds lookups while ``pause_request`` stays high and drops
``paused`` in the clock after ``pause_request`` falls. Frames picked before
the pause finish with the old tables and every frame picked after it uses
the new ones. The intake keeps accepting beats during the pause, and the
walker keeps running. A write that arrives outside a pause is also applied
between two lookups. The unit stops picking until the rule stages hold no
frame, so every lookup sees an entry either whole before or whole after the
write. Writes are applied in the order they are accepted.

Registers
---------

The window is 2 (byte base 0x2000). Offsets are 32-bit word offsets
(``paddr[11:2]``). Every access is answered one clock after acceptance.
``resp_error`` is returned for an unmapped offset and for a write to a
read-only register.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Bits
   * - 0x000
     - ``CONTROL``
     - RW
     - 5:0 channel enable, reset 0x3F. Other bits read zero and are ignored.
   * - 0x001
     - ``STATUS``
     - RO
     - 0 init done, 1 paused, 7:4 verdicts waiting for the record writer,
       10:8 scheduled pending packets, 14:12 best-effort pending packets,
       18:16 statistics reports waiting
   * - 0x002 + ``c``
     - ``LEVEL[c]``
     - RO
     - 5:0 payload words held by channel ``c``, 10:8 frames of channel ``c``
       waiting for the pick

Reset
-----

``rst_n`` resets every control register, empties every queue and drops every
frame and copy in progress. RAM contents are kept. After reset the unit runs
its init sweep of 512 clocks, which clears every exact entry, sets the policer
profiles to their reset values and empties the masked and default buckets.
``init_done`` rises at the end. Table requests are accepted from that clock
on, and register requests from the first clock after reset. Until
``operational`` rises ``can_rx_ready`` is low and the fabric, buffer and
statistics outputs are idle. A header beat in the first clock with
``operational`` high is taken.

Timing and throughput
---------------------

The pick issues at most one frame per clock. A frame reaches the record
writer 10 clocks after its last beat when the pipeline is idle. Up to 8
frames can be between the pick and the record writer, and the pick waits
while that many are.

The record writer handles one frame at a time and its copies one after the
other. Let ``A`` be the buffer manager's allocation latency, 6 clocks. With
every request accepted at once, a frame with ``w`` payload words, ``n`` cells
per copy and ``k`` copies takes ``T_frame = 4 + w + k(n + 3 + A)`` clocks,
92 clocks for the largest frame (64 data bytes, 3 cells, 6 copies). When the
unit is idle the fabric takes the head flit of the frame's first copy
``16 + w + n + A`` clocks after its last beat, 41 clocks for the largest
frame. Each clock in which the buffer manager holds ``alloc_ready`` or
``write_ready`` low, and each clock the statistics port keeps the 4-entry
report queue full, adds one clock.

At 1 Mbit/s arbitration and 8 Mbit/s data rate the shortest CAN FD frame
occupies the bus for about 34 us, so a channel hands over at most about
29,400 frames per second and the six channels about 176,500. Even if every
one of them were a largest frame with six copies, the record writer would be
busy 16.2 million clocks per second, 4.9 % of the clock. A channel therefore
never has more than one frame in the unit at a time, and the intake buffer
never fills.

Worst-case intake time, from the handover of a frame's last beat to the
fabric accepting the head flit of its stream copy, at CAN FD rates:

``T_intake = P + 16 + w + n + A + 5 * 92 <= P + 501 clocks``

``P`` is the part of a commit pause that holds the frame, counted from its
last beat to the clock in which ``pause_request`` falls, so at most the
pause's length. The ``5 * 92`` term is the round-robin wait behind one
largest frame of each of the other five channels. Without a pause this is
501 clocks, or 1.50 us. A scheduled sink that does not take the head flit in
the clock it is offered adds its delay, and so does back-pressure as above.
The unit test ``intake_latency`` hands over a largest frame on all six
channels in one clock during a commit pause, with an allocation latency of 6
clocks, and checks every measured intake time against this figure. The
packer's intake allowance is built on it (Slot calendar and packer, Calendars
and cycle counters), so that a frame handed over by a slot's container time
less the packing lead is eligible for that slot.

Verification
------------

The unit testbench (``dv/unit/can_ingress``) drives the six controllers,
plays the buffer manager (allocation with refusals under test control, a
cell store), the fabric sinks and the statistics port with random
back-pressure, and checks every packet, record, descriptor and statistics
event against its own model of this chapter. The bound checker asserts
handshake stability on every port, that no intake, verdict, pending or report
queue overflows, one packet per destination copy, one owner per cell, the
packet structure on both lanes, and that every bucket update starts from the
newest value of its bucket. The tests and their seeds are listed in
``tests.txt``:

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``exact_ids``
     - 11- and 29-bit IDs in all four ways, a shared slot, one key in two
       ways, base frames with stray upper ID bits
   * - ``exact_over_masked``
     - exact hit over a masked match, removal of an exact entry
   * - ``masked_priority``
     - lowest masked rule wins, channel and IDE masks, disabled rules
   * - ``default_actions``
     - reset defaults, per-channel defaults, own channel ignored, a rule
       without destination
   * - ``local_forward``
     - forward to every other channel, with and without a stream
   * - ``malformed``
     - every malformed kind followed by a good frame, DLC lengths, a
       disabled channel
   * - ``policer``
     - burst, refill, the cap after a long idle, back-to-back hits on one
       bucket
   * - ``walker_refresh``
     - idle buckets across 32-bit time wrap and over 2^31 ns
   * - ``no_buffer``
     - refused copies counted while other copies arrive, freeing of the
       cells a refused copy held
   * - ``congested``
     - full best-effort list with the stream copies unaffected
   * - ``commit_pause``
     - six commits under traffic on all channels
   * - ``intake_overflow``
     - intake buffer limits during a held pause
   * - ``intake_latency``
     - the worst-case intake time above
   * - ``reset_resync``
     - reset in the middle of a frame, resynchronization, a frame, a table
       read and a register read in the first clock after the sweep
   * - ``reset_after_pause``
     - a one-clock reset zero to five clocks after a commit pause ends,
       with a frame waiting on every channel, then traffic after the sweep
   * - ``table_access``
     - registers, reserved bits, range errors, reads under traffic
   * - ``random``, ``random_refuse``
     - random rules, profiles and traffic on all six channels, malformed
       handovers, with and without random allocation refusals

The testbench does not cover a rate change of a profile while its buckets
are in use, frames of several channels policed on one shared bucket, or an
intake stamp older than the walker's reach.
