Statistics
==========

The statistics unit (``kgw_stats``) counts the events that the other units
report: every dropped frame with its reason, frames in and out, the
IEEE 802.1CB recovery counters, meter marks and the CAN transmit events. Each
event names a counter set (stream, CAN channel or Ethernet port), an index in
the set and a counter id, and adds one to that counter. Counters are 32 bits,
kept in RAM, and stop at 2^32-1.

Every reporter port has its own four-entry intake FIFO. The unit takes one
event per clock from the FIFOs in round-robin order into a single
read-modify-write pipeline over the counter RAM. Register reads and
read-and-clears enter the same pipeline, so an event is never lost or counted
twice by a clear. A reporter that finds its FIFO full is held with ``ready``
low, and no event is ever dropped.

Ports
-----

.. list-table:: Unit ports
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``, ``operational``
     - in
     - Core clock, synchronous reset, block out of its init sweep
   * - ``init_done``
     - out
     - Counter RAM cleared
   * - ``csr``
     - ``kgw_csr_if.unit``
     - Register window 12
   * - ``reporters[0:9]``
     - ``kgw_stat_if.collector``
     - One port per reporting unit (``NUM_REPORTERS``, 10). An event moves
       when ``valid`` and ``ready`` are both high

``ready`` is low while ``operational`` or ``init_done`` is low, and otherwise
high whenever the port's FIFO has room. Any port may report to any set.

Counters
--------

``stat_event_t.counter`` is the counter id. It holds a drop reason's value
(1 to 23) for a drop, or a value of ``stat_counter_e`` (32 to 47) for the other events.
A stream needs only the drop reasons that can happen to a known stream and the
events, so the stream set keeps 33 counters per stream. The channel and port
sets keep every id.

.. list-table:: Counter map
   :header-rows: 1

   * - Set
     - Indexes
     - Counter ids kept
   * - ``STAT_SET_STREAM`` (0)
     - 0 to 255
     - 32 to 47 (all events) and the drop reasons 3 to 7, 9 to 19 and 22
   * - ``STAT_SET_CHANNEL`` (1)
     - 0 to 5
     - 0 to 63
   * - ``STAT_SET_PORT`` (2)
     - 0 to 1
     - 0 to 63

An event that names no counter of this map (set 3, a channel index above 5, a
port index above 1, or a stream event with id 0 to 2, 8, 20, 21, 23 to 31 or
48 to 63) changes no counter and adds one to ``UNMAPPED_EVENTS``.

Inside the RAM the counters sit at these addresses, two to a 64-bit word (the
even address in bits 31:0):

.. list-table:: Counter addresses
   :header-rows: 1

   * - Set
     - Address
   * - Stream *s*, id 32 to 47
     - 32 *s* + (id - 32)
   * - Stream *s*, id 3 to 7
     - 32 *s* + 16 + (id - 3)
   * - Stream *s*, id 9 to 19
     - 32 *s* + 21 + (id - 9)
   * - Channel *c*
     - 8,192 + 64 *c* + id
   * - Port *p*
     - 8,576 + 64 *p* + id
   * - Stream *s*, id 22
     - 8,704 + *s*

The 8,960 counters fill 4,480 words in four banks of 1,120 words, the bank
taken from bits 1:0 of the word address. Only the counter map matters to you
through the register interface, and the addresses are given so that a model
can keep the same layout.

The launch-range counters (id 22) of the stream set do not fit in the 32
addresses of a stream, so they follow the port set. They make each bank 32
words deeper than the 1,088 words it would need without them. A bank of
either depth is built from nine 128-word register-file macros behind the RAM
wrapper, so the unit holds 36 macros in both cases.

An increment of a counter that holds 2^32-1 leaves it at 2^32-1.

Registers
---------

The window is at 0xC000. Offsets are byte offsets inside the window.

.. list-table:: Statistics registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``COUNTER_SELECT``
     - RW
     - 0
     - Bits 5:0 counter id, bits 13:6 index, bits 15:14 set. Bits 31:16 are
       ignored and read 0
   * - 0x004
     - ``COUNTER_READ``
     - RO
     - n/a
     - Value of the selected counter
   * - 0x008
     - ``COUNTER_READ_CLEAR``
     - RO
     - n/a
     - Value of the selected counter, which is set to 0 in the same operation
   * - 0x00C
     - ``UNMAPPED_EVENTS``
     - RO
     - 0
     - Events that named no counter, stops at 2^32-1

A read of ``COUNTER_READ`` or ``COUNTER_READ_CLEAR`` while ``COUNTER_SELECT``
names no counter is refused (``resp_error``, so ``PSLVERR``) and changes
nothing. Writes to the three read-only registers and any access to another
offset are refused.

``COUNTER_SELECT`` and ``UNMAPPED_EVENTS`` are answered in the clock after the
request. A counter read accepted in clock *k* takes the selection of clock *k*
and is answered in clock *k*\ +5. The unit takes one request at a time, so
``req_ready`` is low from the clock after a counter read is accepted until its
answer.

Order of operations
-------------------

Increments, reads and read-and-clears of the counters are applied one at a time
in the order they enter the pipeline, and each sees the effect of every
operation that entered before it, including the ones still in flight.

An event accepted at a port in clock *t* can leave its FIFO from clock *t*\ +1.
In every clock one operation enters. A counter read enters in the clock after
it is accepted, ahead of every event waiting in that clock. Otherwise the
round-robin takes the head of the first non-empty FIFO at or after its pointer
(ports in order 0 to 9, wrapping) and then moves the pointer to the port after
the one it took. The pointer is 0 after reset.

This gives the outcome when an event and a read-and-clear of the same counter
meet. Each event is counted exactly once, either in the value the read-and-clear
returns or in the counter after it, never in both and never in neither. An
event accepted at a reporter port in the same clock as the read-and-clear
request, or later, is always counted after the clear and shows in the next
read. An event accepted earlier shows in the cleared value if it left its FIFO
before the read-and-clear entered, and in the next read otherwise.

Two events for the same counter, or for the two counters of one word, in
adjacent clocks are both counted. Two reporters may report the same counter in
the same clock, and both events are counted.

Reset and init sweep
--------------------

A reset empties the FIFOs and the pipeline and clears ``UNMAPPED_EVENTS``.
Events in flight are lost with the rest of the block's state. The unit then
writes zero to every counter, one word in each bank per clock, for 1,120
clocks. ``init_done`` is high from the 1,121st clock after ``rst_n`` rises,
well inside the block's sweep budget of 2,112 clocks. The register port takes
requests from that clock, and the reporter ports once the block is
operational.

Verification
------------

The unit testbench (``dv/unit/stats``, run by ``make test``) counts every
event accepted at the ten reporter ports in a model of the map above and
compares every counter it touched, through the register port, after the
traffic drains. Its tests cover ten reporters at random and at full rate with
the unit back-pressuring them, all reporters hammering the two counters of one
word, a counter read and cleared while it increments every clock (the sum of
the cleared values plus the final value must equal the events, and no clear
may return an event accepted after its request), saturation from values loaded
into the counter RAM, unmapped events and register refusals, the launch-range
counters of every stream beside the ids next to them, and a reset in the
middle of traffic with a register access and events in the first clock after
the sweep.
