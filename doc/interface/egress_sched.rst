Egress scheduler
================

Each Ethernet port has its own egress scheduler (``kgw_egress_sched``, with
``PORT`` 0 for port A and 1 for port B). It queues the frames that the cell
fabric delivers for the port in eight traffic classes, runs the port's
IEEE 802.1Qbv gate list against linear time, and sends each frame on the
express or the preemptable MAC client interface when its class's gate is
open and the frame can end before the gate closes. It also drives the hold
request toward the MAC merge sublayer, publishes the operating gate states
for Ethernet ingress, and gives the packer the port's cycle parameters.

Containers arrive on the scheduled virtual channel and host frames on the
best-effort one. The head frame of every class has its first cell read in
advance, so a frame starts within a few clocks of its gate opening.

Ports
-----

The common unit ports come first in the usual order (``clk``, ``rst_n``,
``operational``, ``init_done``, ``csr``, ``tables``, ``stat``,
``time_bus``).

.. list-table:: Unit ports
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``fabric_in``
     - ``kgw_fabric_sink_if.consumer``
     - Frames for the port, one flit per cell, head flit with
       ``desc_eth_egress_t``
   * - ``buffer``
     - ``kgw_buf_if.client``
     - Cell reads and frees only. The allocation, write and link ports are
       tied off
   * - ``cycle``
     - ``kgw_cycle_if.timer``
     - Cycle parameters for the packer
   * - ``tx_express_t*``
     - out (``tready`` in)
     - Express MAC client, 32-bit AXI4-Stream
   * - ``tx_preempt_t*``
     - out (``tready`` in)
     - Preemptable MAC client, 32-bit AXI4-Stream
   * - ``hold_request``
     - out
     - High holds preemptable traffic in the MAC merge sublayer
   * - ``gate_state[7:0]``
     - out
     - Operating gate state of each class, bit ``t`` high when class
       ``t`` is open
   * - ``timestamp_valid[1:0]``, ``timestamp_tag[1:0]``
     - out
     - Bit 0 express, bit 1 preemptable. High in the clock of the
       first-word handshake of a frame with ``timestamp_request``, with its
       ``timestamp_tag``, for the host port's reports
   * - ``timestamp_drop_valid``, ``timestamp_drop_tag[7:0]``
     - out
     - High for one clock for each frame with ``timestamp_request`` that is
       dropped as oversize, with its ``timestamp_tag``, for the host port's
       drop reports

.. list-table:: Cycle interface outputs
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``running``
     - A schedule is in operation (from the first configuration change on)
   * - ``cycle_time``, ``base_time``
     - Operating cycle time (ns) and base time (64-bit linear ns)
   * - ``packing_lead``
     - ``PACKING_LEAD`` register
   * - ``change_armed``
     - A configuration change waits for its adjusted base time
   * - ``next_cycle_time``, ``next_base_time``
     - Cycle time and adjusted base time of the armed change
   * - ``restart``
     - One-clock pulse in the clock after a time step longer than one
       cycle, with ``base_time`` and ``cycle_time`` already final

Registers
---------

The unit answers every register request one clock after accepting it, and
``req_ready`` is low while a response is pending. Offsets are word offsets
inside the unit's window (0x6000 for port A, 0x7000 for port B). An offset
that is not listed and a write to a read-only register return
``resp_error``. A refused write changes nothing.

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - ``STATUS``
     - RO
     - 0x1
     - Bit 0 init done, 1 running, 2 change armed, 3 arming in progress,
       4 restart in progress, 5 admin bank, 15:8 index of the entry in force,
       16 bank of the entry in force
   * - 0x01
     - ``CYCLE_TIME``
     - RW
     - 1,000,000
     - Admin cycle time in ns, 125,000 to 4,000,000. Other values are
       refused
   * - 0x02, 0x03
     - ``BASE_TIME_LOW``, ``BASE_TIME_HIGH``
     - RW
     - 0
     - Admin base time, 64-bit linear ns
   * - 0x04, 0x05
     - ``ENTRY_COUNT_0``, ``ENTRY_COUNT_1``
     - RW
     - 0
     - Number of entries of gate list bank 0 or 1 (0 to 256). Only the
       admin bank's count is writable
   * - 0x06
     - ``HOLD_ADVANCE``
     - RW
     - 0
     - Admin hold advance in ns
   * - 0x07
     - ``RELEASE_ADVANCE``
     - RW
     - 0
     - Admin release advance in ns
   * - 0x08
     - ``PACKING_LEAD``
     - RW
     - 10,000
     - Packing lead in ns, given to the packer and used when a change is
       armed
   * - 0x09
     - ``BYTE_TIME``
     - RW
     - 8
     - Wire time of one byte in ns (8 at 1 Gb/s), 1 to 255
   * - 0x0A
     - ``TIMESTAMP_CORRECTION``
     - RW
     - 0
     - Signed ns added to every egress timestamp
   * - 0x0B
     - ``CONFIG_CHANGE``
     - RW
     - 0
     - Write bit 0 = 1 to arm a configuration change. Reads 1 from the arm
       until the swap
   * - 0x0C
     - ``OPER_CYCLE_TIME``
     - RO
     - 1,000,000
     - Operating cycle time
   * - 0x0D, 0x0E
     - ``OPER_BASE_LOW``, ``OPER_BASE_HIGH``
     - RO
     - 0
     - Operating base time
   * - 0x0F, 0x10
     - ``NEXT_BASE_LOW``, ``NEXT_BASE_HIGH``
     - RO
     - 0
     - Adjusted base time of the last armed change
   * - 0x11
     - ``TIMESTAMP_STATUS``
     - RO
     - 0
     - Number of egress timestamps queued (0 to 8)
   * - 0x12
     - ``TIMESTAMP_TAG``
     - RO
     - none
     - Bits 7:0 tag of the oldest queued timestamp
   * - 0x13, 0x14
     - ``TIMESTAMP_LOW``, ``TIMESTAMP_HIGH``
     - RO
     - none
     - Oldest queued timestamp, 64-bit linear ns
   * - 0x15
     - ``TIMESTAMP_POP``
     - WO
     - 0
     - Any write removes the oldest queued timestamp. Reads return 0
   * - 0x16
     - ``TIMESTAMP_LOST``
     - RO
     - 0
     - Timestamps lost because the queue was full
   * - 0x17
     - ``RESTART_COUNT``
     - RO
     - 0
     - Schedule restarts after long time steps
   * - 0x18
     - ``SLOTS_IN_USE``
     - RO
     - 0
     - Frame descriptor slots in use (0 to 256)

``TIMESTAMP_TAG``, ``TIMESTAMP_LOW`` and ``TIMESTAMP_HIGH`` are undefined
while ``TIMESTAMP_STATUS`` is 0.

Tables
------

Gate list writes go directly into the admin bank, like the packer's
calendars, and need no commit. Class configuration writes are staged and
applied by a commit, and take effect together in the clock after
``pause_request`` falls (a write that arrives with ``pause_request`` low
takes effect two clocks after it is accepted). The unit raises ``paused``
in the clock after ``pause_request`` rises, because none of its pipelines
depend on a staged table.

.. list-table:: Gate list entry (``TABLE_GATE_LIST_A`` or ``_B``,
   index = bank x 256 + entry)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``interval``
     - Entry length in ns
   * - 39:32
     - ``gates``
     - Bit ``t`` high opens class ``t``
   * - 41:40
     - ``operation``
     - 0 set, 1 set and hold, 2 set and release. 3 is refused
   * - 127:42
     - reserved
     - Written as zero, read as zero

A gate list write is refused for an index of 512 or more, for an index in
the operating bank, for operation 3, and while a change is armed. Reads of
either bank are always accepted and answered three clocks or more after
they are accepted.

.. list-table:: Class configuration (``TABLE_TC_CONFIG_A`` or ``_B``,
   index = class 0 to 7)
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 15:0
     - ``quantum``
     - 1,536
     - Deficit round robin quantum in bytes
   * - 27:16
     - ``max_length``
     - 1,522
     - Longest frame of the class in bytes (without FCS)
   * - 32
     - ``express``
     - 1 for classes 6 and 7
     - 1 sends the class on the express interface
   * - 33
     - ``strict``
     - 1 for classes 6 and 7
     - 1 for strict priority, 0 for deficit round robin

Any other table id, and an index above 7, returns ``resp_error``.

Schedule
--------

A cycle of the operating schedule starts at every ``base + n x cycle_time``.
Within a cycle that starts at ``C``, entry ``i`` starts where entry
``i - 1`` ended (entry 0 at ``C``) and ends at ``start + interval`` or at
``C + cycle_time``, whichever comes first. The last entry always ends at
``C + cycle_time``, so a list that is shorter than the cycle has its last
entry stretched, and entries that would start at or after the cycle end do
not run. Entries of zero length are skipped. The gate states of the entry
in force appear on ``gate_state`` in the second clock after the first clock
whose ``linear_ns`` has reached the entry's start.

Until the first configuration change takes effect, no schedule runs, every
gate is open and ``hold_request`` is low. Once the first change is armed,
the guard band and the hold request already look ahead to its first
entries, as they do for every later change.

Configuration change
~~~~~~~~~~~~~~~~~~~~

You write the admin bank's entries and count, then ``CYCLE_TIME``,
``BASE_TIME_*``, ``HOLD_ADVANCE`` and ``RELEASE_ADVANCE``, then 1 to
``CONFIG_CHANGE``. The admin bank is shown in ``STATUS`` bit 5 and is bank 0
after reset. The arm is refused while a change is armed or being armed,
during a restart, while the last event of the list in force is still being
found (Time steps), and when the admin bank's count is zero.

The arm time ``t_arm`` is ``linear_ns`` in the clock after the clock in
which the write to ``CONFIG_CHANGE`` is accepted. With
``T = t_arm + PACKING_LEAD + 4,096 ns``, the adjusted base time is

- ``BASE_TIME`` if ``BASE_TIME`` is at or after ``T``
- otherwise the first ``BASE_TIME + n x CYCLE_TIME`` at or after ``T``

The margin of 4,096 ns covers the arming itself (at most 75 clocks, or 225
ns, with the divider free) and leaves the packer a full container build
beyond its lead. ``change_armed`` rises and ``next_base_time`` shows the
adjusted base time when the arming ends. From the arm until the swap, the
admin bank's entries and count, ``CYCLE_TIME``, ``BASE_TIME_*``,
``HOLD_ADVANCE`` and ``RELEASE_ADVANCE`` are frozen and writes to them are
refused.

At the adjusted base time the entry in force is cut and the new schedule
starts with its entry 0. In the clock in which entry 0 appears on
``gate_state`` (two clocks late, as every entry does), the banks change
roles, the admin values become the operating ones, ``running`` rises (if it
was low) and ``change_armed`` falls. Nothing of the old schedule runs after the adjusted
base time, and nothing of the new one before it.

Hold and release
~~~~~~~~~~~~~~~~

Each set-and-hold entry that starts at ``S`` raises ``hold_request`` at
``S - HOLD_ADVANCE``, and each set-and-release entry that starts at ``S``
lowers it at ``S - RELEASE_ADVANCE``. A set entry leaves it as it is. The
advances are those of the schedule the entry belongs to, so the first
entries of an armed list use the admin values. The output follows the
latest event that is due, two clocks late in the same way as
``gate_state``. It changes in the second clock after the first clock whose
``linear_ns`` has reached the event time.

An event comes on time as long as its entry is one of the seven entries
after the entry in force when the event time comes. It is enough that each
advance is shorter than the interval of the entry before the hold or
release entry, less 16 ns. The entry that a swap cuts short is no problem,
because the lookahead reaches past the swap into the new list.

Frames
------

Intake
~~~~~~

The unit accepts one flit per clock, from the scheduled lane when that lane
can move, otherwise from the best-effort lane. A frame joins its class's
queue when its tail flit is accepted, so the frames of one class leave in
the order of their tail flits. The unit keeps 256 frame descriptor slots.
A class's head frame, whose first cell is read ahead, and a frame being sent
hold no slot, so ``SLOTS_IN_USE`` counts the frames queued behind the heads.
A head flit waits (``ready`` low) while no slot is free, and a head flit on
the best-effort lane also waits while 192 slots are taken by best-effort
frames, so host traffic cannot hold back containers.

A frame whose ``length`` is above its class's ``max_length`` when its head
flit arrives is dropped. Each of its cells is freed as its flit arrives, and
one ``DROP_OVERSIZE`` event is sent.

Selection
~~~~~~~~~

The class configuration decides the engine of each class. Each engine
starts one frame at a time, and at most one frame starts per clock (express
first). A class's head frame may start when all of these hold:

- its class's gate is open
- it is a host frame (``from_host`` = 1), or ``linear_ns[31:0]`` has
  reached its ``container_time`` (wrap-safe comparison)
- its wire time ends before the class's gate closes (guard band below)
- its length is within the class's current ``max_length``, and its wire
  time fits the class's window (see below).

Among the classes of an engine whose head frames may start, the strict
class with the highest number goes first. When no strict class can start,
deficit round robin runs among the others. A class whose deficit is at
least its head frame's length may start, the classes taking turns from the
one after the last one served, and the frame's length is taken from its
deficit. Each engine keeps its own turn. It starts at class 0 after reset
and moves only when a deficit round robin class is served. When none of the
waiting classes has enough deficit, each of them gets its quantum added. A
class whose queue is empty has its deficit set to zero. Lengths and quanta
count the frame bytes without FCS. A new ``quantum`` is added from the
second clock after its write takes effect.

A head frame's length and container time are known only once it has been
read ahead, which takes 12 clocks after the class's previous frame starts
when the buffer manager takes every read at once and answers it in the third
clock. Until then, a class that holds a frame and whose gate is open keeps
its place as if its head frame may start. The classes after it in the order
above wait for it on its engine, and no quantum is added there, until the
frame has been read and the rules above decide.

A head frame whose length is above its class's current ``max_length`` is
dropped at the head, whatever its gate, with one ``DROP_OVERSIZE`` event.
This catches frames queued before a commit lowered the limit and frames
that wait across a gate-list swap.

Guard band
~~~~~~~~~~

The wire time of a frame is ``(length + 24) x BYTE_TIME`` ns, which covers
preamble (8), frame, FCS (4) and inter-frame gap (12). A frame is offered (first
``tvalid``) at time ``t`` only if ``t + wire time`` is at or before the
time the class's gate next closes. The unit finds the close in a lookahead
of the seven entries after the entry in force. Where the gate stays open
through all of them, it takes the end of the last as the close, which can
hold back a frame that would have fitted. While a change is armed, the
lookahead ends the entry in force at the adjusted base time and continues
with entry 0 of the new list, so a gate that the new list closes is seen in
time. After a change is armed, no frame starts for four clocks while the
lookahead is rebuilt.

Frames longer than every window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame that the guard band can never let through is dropped at the head
instead of blocking its class. The window of a class is the longest time
covered by a run of at most eight consecutive entries that all open the
class, taken over the list in force as it runs (the last entry stretched or
clipped to the cycle end, entries of zero length and entries past the cycle
end left out, and a run allowed to continue from the last entry into entry
0). A run is counted over eight entries at most because that is what the
lookahead sees. A class that no entry opens is not judged, and its frames
wait for a list that opens it.

A head frame whose wire time is more than its class's window less 64 ns is
dropped at the head, whatever its gate, with one ``DROP_OVERSIZE`` event, in
the same way as a frame above ``max_length``. The classes behind the dropped
frame go on as usual.

The margin is not cut to the 32 ns start allowance of the guard band, because
the earliest start after a gate opens is not fixed. A frame starts only in a
clock, and the guard band judges it by ``linear_ns`` of that clock, so the
start trails the opening by the phase of the clock against the opening (up
to one time increment). For a run of eight entries it trails by a few clocks
more, because the lookahead sees the end of such a run only once the run has
begun. When the cycle time is a whole number of time increments (a cycle
of 126 us at 3 ns per clock, for example), the phase is the same in every
cycle. With a margin of 32 ns, a frame that fits only at a smaller phase
would then wait at the head for good and block its class, which is what this
rule is there to prevent. The unit keeps the fixed 64 ns, and a frame whose
wire time lies within the last 64 ns of the window is dropped, even where a
more favorable phase would have let it through.

The ``window_boundary`` test of the unit testbench (``make test``) queues
frames exactly at the limit and 1 ns over it, at one byte per ns, for a class opened by one entry of 1,200 ns and a
class opened by eight entries of 150 ns. At the reset time increment of 3 ns
per clock, the frame at the limit was offered 11 ns after its gate opened in
the first case and 25 ns after it in the second, and it ended 53 ns and 39 ns
before the gate closed. The frames over the limit were dropped.

The windows of a list are worked out when its change is armed, by a walk of
the admin bank that reads one entry every 3 clocks while the lookahead and
table reads leave the gate RAM free. The walk reads one cycle of the list
and then on to the seventh entry of nonzero length past the cycle end. That
takes about 2.4 us for 256 entries, within the margin of the arming, but up
to eight times as long for a list whose entries are nearly all of zero
length. The windows come into force in the clock after ``change_armed``
falls, and frames waiting at the head across the swap are then judged
against the new list. Should the swap come before the walk ends (after a
forward time step, or for a list of that kind), no frame is dropped by this
rule until the walk ends, or until the next change if that is armed first.
A restart waits only for the part of the walk that finds the last hold or
release event (Time steps), so this holds after a restart too. Until the
first change takes effect every gate is open, and no frame is dropped by
this rule.

Transmit
~~~~~~~~

Byte ``k`` of a frame is in beat ``k / 4`` at ``tdata[8j+7:8j]``,
``j = k mod 4``. Every beat but the last has ``tkeep`` = 0xF, and the last
has ``tlast`` and the valid bytes from lane 0 up. Once a frame's first word
is offered, the words follow without a gap as long as the buffer manager
answers each read in the third clock after its handshake, holds
``read_ready`` low for at most two clocks in a row and takes each free
within 24 clocks. A frame's first word is offered from the clock after the
frame is chosen, and its second cell is requested in that clock, with later
cells up to two ahead. A longer read stall can
leave a gap inside a frame, with ``tvalid`` low between two words. A cell
is freed after the handshake of its last word.

A container whose gate opens while it waits in its class's queue is offered
within 8 clocks of the first clock whose ``linear_ns`` has reached the gate
opening (or its ``container_time``, if later). A container that shares a
window with earlier ones is offered within 8 clocks of the previous
container's last word.

Egress timestamps
~~~~~~~~~~~~~~~~~

A frame with ``timestamp_request`` gets the 64-bit ``linear_ns`` of the
clock of its first-word handshake plus ``TIMESTAMP_CORRECTION``, queued
with its ``timestamp_tag``. The queue holds 8 entries in handshake order,
express first when both interfaces hand over a first word in one clock. A
timestamp that finds the queue full is lost and counted in
``TIMESTAMP_LOST``. Reading the queue and adding to it in the same clock
are both applied. The same handshakes are signaled on ``timestamp_valid``
in the clock they happen, whether or not the queue has room.

A tagged frame that is dropped as oversize (at entry or at the head, by its
length or by its window) never has a first-word handshake. It gets no
timestamp, raises no ``timestamp_valid`` and does not count in
``TIMESTAMP_LOST``. It raises ``timestamp_drop_valid`` instead, with its
``timestamp_tag``, in the first clock in which its ``DROP_OVERSIZE`` event
is offered on ``stat`` (``stat.valid`` high with that event). The signal
therefore waits with the event while the statistics unit holds ``ready``
low, and at most one drop is signaled per clock. A reset loses the drops
whose events have not yet been offered.

Time steps
----------

A step arrives as ``time_bus.step_valid`` with ``step_offset``, in the clock
in which ``linear_ns`` first shows the stepped time. The unit measures the
step in that clock, and no entry advances and no frame starts in it.

A step no longer than the cycle time leaves every container where it is.
The gate list keeps its cycles (below), so a container whose time the step
leaves to come is sent at its container time, in its window of the new time,
as without the step. A forward step that passes a container's time makes it
late. It starts as soon as its gate is open and the rest of the window takes
its wire time. If the step passed its window, or left too little of it for
the frame, it waits at the head of its class for the next opening, where it
goes ahead of the containers of that opening.

A step that restarts the schedule ends the wait of every container
(``from_host`` = 0) of a slot that the packer fired before the restart,
wherever the container is. The packer writes into each copy's descriptor the
number of ``cycle.restart`` pulses of that copy's port, modulo 8, that it had
seen when the slot fired (packer chapter, Calendars and cycle counters), and
the unit counts its own pulses in the same way. A container whose count
differs from the unit's when its head flit is accepted (the unit's count
includes a pulse in the clock of acceptance), and every container whose head
flit was accepted before the clock of the pulse and that has not started by
then, is dropped when it reaches the head of its class, whatever
its gate and container time, with one ``DROP_TIME_STEP`` event. Its cells are
freed as for a frame dropped as oversize at the head, and the classes behind
it go on as usual. Such a container was built for the schedule of the old
time, so it could neither keep a window nor be sent without delaying the
containers of the new time. The rule holds for every restart, forward or
backward, whatever the size of the step, and it does not depend on the
container time or on ``PACKING_LEAD``. Host frames are not affected. A
container that is also over its class's length or window limit is counted as
oversize instead. The packer never sets ``timestamp_request`` in a container
(packer chapter, Building a container). Should a container carry it all the
same, the drop raises no ``timestamp_drop_valid``, because the host port
reports that signal as an oversize drop, and the container gets no timestamp
either.

The gate list takes a step as follows.

- A forward step no longer than the cycle time skips the entries that are
  now over. Their hold and release events take effect in order, and the
  outputs show the entry in force once the walk has caught up (at most 3
  clocks per skipped entry).
- A backward step no longer than the cycle time lengthens the entry in
  force, which now ends at its original end time. Events that already
  happened are not repeated.
- A step longer than the cycle time of the operating schedule (or of the
  armed one, before the first change) restarts the schedule. The cycle in
  force is found again as ``base + n x cycle_time`` in the new time with the
  restoring divider and the gate list restarts there. A new time before the
  operating base time gives a negative ``n``, as in the packer's calendar
  (packer chapter), and the list runs there with its gates, guard band and
  holds. ``cycle.restart`` pulses in the clock after ``step_valid`` and
  ``RESTART_COUNT`` counts it. If an armed change's adjusted base time is at
  or before the new time, the change takes effect at once, so ``base_time``
  and ``cycle_time`` already hold their new values in the clock of the
  pulse, and ``change_armed`` falls in that clock. The packer then swaps its
  calendar bank without waiting for its own swap time (packer chapter).
  During the restart ``gate_state`` and ``hold_request`` keep their values
  and no frame starts. The restart takes about 70 clocks, and longer when a
  change is being armed at the same time, because the two share the
  divider. Once it ends, ``hold_request`` shows the latest event due. Before
  the first event of the restarted cycle, that is the last hold or release
  event of the previous cycle of the same list. The outputs follow the entry
  in force once the walk from the cycle start has caught up (3 clocks per
  entry passed).
- A step that arrives during a restart, whatever its size, makes the
  restart measure the cycle in force again from the new time. A step longer
  than the cycle time also pulses ``cycle.restart`` and counts in
  ``RESTART_COUNT``.

The last hold or release event of a cycle is found by the walk that works
out the class windows (Frames longer than every window). The walk starts
when the change is armed, and it knows the last event once it has passed the
first cycle end of the list. A list can be taken before that, by a restart
soon after the arm or by a shorter forward step past the adjusted base time.
A restart of such a list lasts until the walk has passed the cycle end, and
the arm of the next change is refused until then. The walk reads an entry
every 3 clocks, and every 4 clocks at most while table reads share the gate
RAM's read port with it (the lookahead does not read during a restart). Such
a restart therefore lasts at most 4 clocks for each entry that the walk has
still to read, and at most 1,030 clocks (3.1 us at 3 ns per clock) from the
step for a list of 256 entries. A restart of the operating list while a new
list is armed, or while it is being armed, does not wait for the new list's
walk and starts from the operating list's own last event.

Statistics
----------

.. list-table:: Events
   :header-rows: 1

   * - Event
     - Counter id
     - Counter set and index
   * - Container dropped as oversize (entry or head, length or window)
     - 19 (``DROP_OVERSIZE``)
     - Stream set, the frame's ``stream``
   * - Host frame dropped as oversize (entry or head, length or window)
     - 19 (``DROP_OVERSIZE``)
     - Port set, ``PORT``
   * - Container dropped at a time step (Time steps)
     - 23 (``DROP_TIME_STEP``)
     - Port set, ``PORT``
   * - Frame started on either interface
     - 33 (``STAT_FRAMES_OUT``)
     - Port set, ``PORT``

Events wait while the statistics unit holds ``ready`` low. Frame starts
wait only when four events are already waiting.

Reset and init
--------------

``rst_n`` resets every control register, the class configuration and the
entry counts, so you must write and arm the schedule again after a reset.
Gate list contents are not reset. ``init_done`` rises one clock after reset
because the descriptor slots are handed out fresh before any is reused.
Until ``operational`` is high, ``fabric_in.ready``, ``csr.req_ready`` and
``tables.req_ready`` are low, and both transmit interfaces are idle. A reset
in the middle of a frame drops ``tvalid`` without ``tlast``, and the MAC
must discard the partial frame. A register or table request in the first
clock after ``operational`` rises is accepted.

Limits
------

- Cycle time 125 us to 4 ms. The adjusted base time must lie within about
  one second of the current time for the lookahead to cut at it. A base
  time further ahead is cut once it comes within 1.07 s.
- A backward step to more than 1 s before the operating base time is not
  supported.
- A step that arrives while a change is being armed (75 clocks) can leave
  the adjusted base time closer than the margin.
- Entries shorter than about 10 ns per entry on average cannot be walked in
  real time, and the gate states of such entries may be shown late.
- The delay from a gate opening to the start of a frame is counted in
  clocks, so it grows with the time increment. The 64 ns margin of the window
  rule was checked only at the reset increment of 3 ns per clock. With a much
  larger increment, a frame just inside the limit can miss every opening and
  wait at the head of its class.
- A container whose slot fired before a restart is recognised by a count of
  restarts modulo 8. Eight restarts of a port, or a multiple of eight, while
  such a container is on its way from the firing of its slot to the acceptance
  of its head flit let it pass as a container of the new time.
- A forward step that passes a container's whole window, without a restart,
  leaves the container to wait for its class's next opening, where it delays
  the containers of that opening by its own wire time.

Verification
------------

The unit testbench (``dv/unit/egress_sched``) checks the unit against a
model written from this chapter. The results below are from the tests and
seeds listed in its ``tests.txt``, run with the simulator as the unit test
runner does.

.. list-table:: Measured results
   :header-rows: 1

   * - Figure
     - Requirement
     - Measured
     - Test
   * - First container of a window, clocks after the gate opens
     - 8
     - 3
     - ``eight_clock``
   * - Container sharing a window, clocks after the previous last word
     - 8
     - 2
     - ``eight_clock``
   * - ``hold_request`` against the model, every clock
     - exact
     - exact on every clock checked
     - ``hold``, ``past_base``, ``swap_close``
   * - Byte shares of classes with quanta 500, 1,000 and 2,000
     - 1 : 2 : 4
     - within 5 %
     - ``dwrr``
   * - Gaps inside frames with read stalls of up to 2 clocks
     - none
     - none
     - every test but ``read_stall``
   * - ``gate_state`` and ``hold_request`` with 256 entries of 300 to 500 ns
     - exact
     - exact on every clock checked
     - ``long_list``
   * - ``gate_state`` and ``hold_request`` after restarts to before the base
       time and into entry 0 of a later cycle
     - exact
     - exact on every clock checked
     - ``restart_before_base``, ``restart_before_base_far``,
       ``restart_divide``, ``restart_hold``
   * - ``hold_request`` from the end of a restart that takes a change 11 to
       300 clocks after its arm, after a second step in such a restart, after
       a swap brought early by a shorter step, and in restarts of the
       operating list during the arming and the walk of a new list
     - latest event due
     - latest event due in every clock checked
     - ``restart_after_arm``, ``restart_step_reset``, ``restart_early_swap``,
       ``restart_during_walk``, ``restart_long_walk``
   * - Clocks from the step to the end of a restart that takes a list of 256
       entries 11 clocks after its arm, with table reads back to back
     - 1,030 at most
     - 1,016
     - ``restart_long_walk``
   * - Frames over the window limit dropped and counted, classes behind them
       sent
     - every such frame
     - every such frame
     - ``window_oversize``
   * - Frames exactly at the window limit sent, 1 ns over it dropped
     - every such frame
     - every such frame
     - ``window_boundary``
   * - Order of frames queued behind a stalled preemptable interface, then
       sent with ``tready`` high in every clock, against the model's strict
       priority and deficit round robin
     - exact
     - exact
     - ``staging_strict``, ``staging_drr``, ``staging_drr_random``
   * - Containers of slots fired before a restart by a step of -200 us,
       +300 us, 2^32 ns or a time set of +3 s, queued at the restart or
       delivered after it with the old count, one of them with its head
       taken in the clock of the pulse
     - dropped
     - every such container, one ``DROP_TIME_STEP`` event each
     - ``container_step_back``, ``container_time_set``,
       ``container_step_forward``, ``restart_count_drop``
   * - Containers with the new count after those restarts and after nine
       restarts (count wrapped), clocks after their container time
     - 8
     - 2
     - ``container_step_back``, ``container_time_set``,
       ``container_step_forward``, ``restart_count_drop``
   * - Containers waiting across steps of -40 ns, +40 ns, -20 us, +1 us and
       -90 us, and one delivered after a step of +40 ns with
       ``PACKING_LEAD`` lowered from 20,000 to 8,000 ns, clocks after their
       container time
     - 8, none dropped
     - 2, none dropped
     - ``step_small_kept``, ``lead_lowered_after_step``
   * - Containers whose time a forward step of 5 or 10 us passed inside
       their window, clocks after the step
     - at once (8 checked)
     - 2 after the step of 10 us, 3 after the step of 5 us
     - ``container_step_forward``, ``step_passes_time``
   * - Container whose window a forward step of 10 us passed, clocks after
       its class's next opening, ahead of that opening's container
     - at the opening (8 checked)
     - 3
     - ``step_passes_time``
   * - Clocks between the starts of back-to-back frames of one class of 20,
       64 and 200 bytes (5, 16 and 50 words), ``tready`` high in every clock
     - none stated
     - 12, 17 and 51 (53 at most for a shared class, whose refill takes 2
       clocks)
     - ``staging_rate``

The model also checks, for every frame, its bytes, its class order, its
engine, its gate, its guard band and its container time, and that no class
ranking above it had a frame ready when it started. It checks every cell
read and free against the cells the unit owns, and at the end of each test
that every cell came back, every drop was counted and every timestamp
matches. It counts the ``cycle.restart`` pulses as the unit does and marks the
containers that each restart drops by the rules of Time steps, from the clocks
in which head flits were accepted and first words offered and from the
``restart_count`` that each container carries. It requires that none of them
is sent and that each is counted once as ``DROP_TIME_STEP`` on the port set.
Host frames carry a ``restart_count`` of 0, as the host port sends them, and
must never be dropped at a restart. In every clock it compares
``timestamp_valid`` and ``timestamp_tag`` of both interfaces with the
first-word handshakes of tagged frames, and ``timestamp_drop_valid`` with
the first clock of each ``DROP_OVERSIZE`` event of a tagged frame. At the end of each test it
requires, for every tagged frame, exactly one timestamp and no drop signal
if it was sent, exactly one drop signal with its tag and no timestamp if it
was dropped as oversize, and neither if it was dropped at a time step (the
tagged containers of ``container_step_back`` and ``restart_count_drop``). The
``oversize`` and ``window_oversize`` tests send tagged frames that are dropped at entry, at
the head by a lowered ``max_length`` and at the head by the window rule, with the statistics port stalled part
of the time. The ``link_bypass`` test sends short frames about as fast as they leave, so
that a class's next frame is popped in the clock after a frame was queued
behind it, while that queue link is still on its way into the RAM, and it
requires that this was seen at least once. The checker
``kgw_egress_sched_chk`` keeps the end of the
last express frame of each class and reports it when the class's gate state
falls at a time that frame had not yet reached. It also times each rise of
``hold_request`` against the set-and-hold entry that comes into force next
(see the Formal proofs chapter), and it asserts that ``timestamp_drop_valid``
is high only in the first clock of a ``DROP_OVERSIZE`` event on ``stat``, that
no container marked by a restart starts, and that nothing starts in the clock
of a restart pulse, whose marks take effect a clock later.
The Formal proofs chapter also gives a
bounded proof of the express rule on the gate list and selection. No make
target measures this unit's coverage yet, and a top-level run has not been
done for it.
