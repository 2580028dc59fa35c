Time base
=========

The time base (``kgw_time_base``) keeps the block's time in two views that
move together. The PTP view is seconds (48 bits), nanoseconds (30 bits, always
below 1,000,000,000) and a 32-bit fraction of a nanosecond. The linear view is
a 64-bit nanosecond count with the same fraction. A third count,
``monotonic_ns`` (32 bits, with a fraction of its own), advances at the same
rate but is never set or stepped, so units measure ages, timeouts and refills
on it.

Every clock the programmed increment (whole nanoseconds plus a 32-bit
fraction) is added to all three counts. The host's gPTP servo adjusts the rate
by changing the increment, and corrects the phase with a time set or with a
step armed for a given linear time. The unit also drives the CAN controllers'
time input and a programmable pulse output.

The reset increment is 3 ns with a zero fraction. The core clock period is
exactly 3.0 ns (333.33 MHz), so the reset value counts real time without a
servo. A clock of another frequency needs another increment.

Ports
-----

.. list-table:: Unit ports
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Core clock and synchronous reset
   * - ``operational``
     - in
     - Block out of its init sweep. The pulse output stays low while it is
       low
   * - ``init_done``
     - out
     - High from the first clock after reset (the unit has no sweep)
   * - ``csr``
     - ``kgw_csr_if.unit``
     - Register window 1
   * - ``time_bus``
     - ``kgw_time_if.source``
     - Time to every unit, all fields registered
   * - ``time_ns``
     - out
     - Bits 31:0 of ``time_bus.linear_ns``, to the CAN controllers
   * - ``pulse_out``
     - out
     - Programmable pulse

.. list-table:: Fields of ``time_bus``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``seconds``, ``nanos``
     - 48, 30
     - PTP view
   * - ``linear_ns``
     - 64
     - Linear view
   * - ``fraction``
     - 32
     - Fraction shared by both views, in units of 2^-32 ns
   * - ``monotonic_ns``
     - 32
     - Monotonic count, wraps at 2^32
   * - ``step_valid``
     - 1
     - High for the one clock in which a step or a time set first shows
   * - ``step_offset``
     - 64
     - In that clock, the signed change of ``linear_ns`` beyond the normal
       increment

Counting
--------

Call the increment ``I`` nanoseconds plus ``F`` fraction. From one clock to the
next the unit computes, with ``c`` the carry out of the fraction sum:

.. code-block:: text

   fraction' = (fraction + F) mod 2^32,      c = (fraction + F) >= 2^32
   linear'   = (linear + I + c) mod 2^64
   n         = nanos + I + c
   nanos'    = n - 10^9 and seconds' = (seconds + 1) mod 2^48   if n >= 10^9
   nanos'    = n and seconds unchanged                          otherwise
   monotonic' = (monotonic + I + m) mod 2^32

Here ``m`` is the carry of the monotonic count's own fraction, which also adds
``F`` every clock. The two fractions are equal until a time set clears the
time fraction. After reset every count and fraction is zero.

``INCREMENT_FRACTION`` only stages a value. A write of ``INCREMENT_NS`` takes
both together, so the increment never passes through a mix of an old and a new
half. If the ``INCREMENT_NS`` write is accepted in clock *k*, the update from
clock *k*\ +1 to *k*\ +2 is the first that uses the new increment.

Register accesses
-----------------

The unit accepts a request in any clock after reset (``req_ready`` stays high)
and answers in the next clock. A refused access (``resp_error``) changes
nothing. Reads of an unmapped offset and writes of an unmapped offset or of a
read-only register are refused. The other refusals are listed with the
registers they concern.

Atomic read
~~~~~~~~~~~

A read of ``TIME_NANOS`` returns the nanoseconds of the clock in which it is
accepted and captures the seconds, fraction, linear time and monotonic count
of that same clock. ``TIME_SECONDS_LOW`` to ``TIME_MONOTONIC`` return the
captured values until the next ``TIME_NANOS`` read, so read ``TIME_NANOS``
first and the other words after it. They read 0 after reset.

Time set
--------

Write ``SET_SECONDS_LOW``, ``SET_SECONDS_HIGH`` and ``SET_NANOS``, then write
``TIME_COMMAND`` with the ``SET`` code. The unit computes the linear value
(seconds x 10^9 + nanoseconds, modulo 2^64) with a shift-and-add over 30 clocks
and then loads both views at once.

If the command is accepted in clock *k*, ``SET_BUSY`` reads 1 in clocks
*k*\ +1 to *k*\ +33 and the new time shows in clock *k*\ +34: ``seconds`` and
``nanos`` hold the programmed values, ``fraction`` is 0 and ``linear_ns`` holds
the computed value. In the same clock ``step_valid`` is high, and
``step_offset`` is the new linear time minus the value the normal update would
have given. The monotonic count is not touched.

Armed step
----------

A step changes both views by a signed offset in the clock where the linear
time reaches a target. Write ``STEP_TARGET_LOW`` and ``STEP_TARGET_HIGH``
(linear nanoseconds), ``STEP_SECONDS`` (magnitude) and ``STEP_NANOS``
(magnitude in bits 29:0, below 10^9, and the sign in bit 31, 1 for a backward
step), then write ``TIME_COMMAND`` with the ``ARM`` code. The offset is

.. code-block:: text

   O = +/- (STEP_SECONDS x 10^9 + STEP_NANOS)

The linear offset is computed at arming with the same shift-and-add. If the
command is accepted in clock *k*, ``STEP_ARMING`` reads 1 in clocks *k*\ +1 to
*k*\ +32, ``STEP_OFFSET`` holds ``O`` (two's complement, 64 bits) from clock
*k*\ +32, and ``STEP_ARMED`` reads 1 from clock *k*\ +33.

In every clock *m* in which the step is armed, the unit compares the value the
normal update would produce, ``linear(m) + I + c``, with the target. In the
first clock where it is at or past the target, the update applies the step
instead:

- ``linear(m+1) = linear(m) + I + c + O``
- the PTP view takes ``nanos + I + c`` plus or minus ``STEP_NANOS`` and
  ``seconds`` plus or minus ``STEP_SECONDS``, and the nanoseconds are brought
  back into [0, 10^9) by adding or taking 10^9 with a borrow from or a carry
  into the seconds (seconds wrap modulo 2^48)
- the fraction advances as usual
- in clock *m*\ +1 ``step_valid`` is high with ``step_offset`` = ``O``,
  ``STEP_ARMED`` reads 0 and ``STEP_APPLIED`` reads 1

A target that has already passed when arming ends is applied by the update at
the end of clock *k*\ +33. ``STEP_APPLIED`` clears at the next ``ARM``.

The monotonic count is never stepped, so a forward step does not make ages or
timeouts expire and a backward step does not make them restart.

Commands that meet
~~~~~~~~~~~~~~~~~~

One shift-and-add serves both commands, so a set and an arming never run
together.

.. list-table:: Command outcomes
   :header-rows: 1

   * - Request
     - State
     - Outcome
   * - ``SET``
     - a set or an arming in progress
     - Refused
   * - ``SET``
     - a step armed
     - Accepted. The step is not applied in clock *k*\ +33 of the set, and
       from the next clock it is compared with the new time
   * - ``ARM``
     - a set or an arming in progress, or a step armed
     - Refused
   * - ``CANCEL``
     - arming
     - Arming stops, nothing is armed. ``STEP_OFFSET`` keeps its old value
       if the ``CANCEL`` is taken by clock *k*\ +30 of the ``ARM`` and holds
       ``O`` if it is taken in *k*\ +31 or later
   * - ``CANCEL``
     - armed, in the clock the step is applied
     - The step is applied and ``STEP_APPLIED`` is set. The cancel has no
       effect
   * - ``CANCEL``
     - armed, any other clock
     - The step is dropped
   * - ``CANCEL``
     - idle
     - Accepted, no effect
   * - ``SET_*`` writes
     - a set in progress
     - Refused
   * - ``STEP_TARGET_*``, ``STEP_SECONDS``, ``STEP_NANOS`` writes
     - arming or armed
     - Refused

Pulse output
------------

``pulse_out`` marks edges at ``PULSE_START`` + *n* x ``PULSE_PERIOD`` in linear
time, each held high for ``PULSE_WIDTH`` nanoseconds. The generator keeps the
next edge time ``E`` and the fall time ``G``. While ``PULSE_CONTROL.ENABLE`` is
0 or the block is not operational, ``pulse_out`` is low and ``E`` is reloaded
from ``PULSE_START`` every clock. While it is enabled, for every clock *m* with
``L = linear(m)``:

.. list-table:: Pulse rule, evaluated in clock *m*, result in clock *m*\ +1
   :header-rows: 1

   * - Condition
     - Result
   * - ``L >= E`` and ``L - E < PULSE_PERIOD``
     - ``pulse_out`` = 1, ``G = E + PULSE_WIDTH``, ``E = E + PULSE_PERIOD``
   * - ``L - E >= PULSE_PERIOD`` (an edge was jumped over)
     - ``E = E + PULSE_PERIOD``, and ``pulse_out`` = 0 if ``L >= G``
   * - ``L < E`` and ``L >= G``
     - ``pulse_out`` = 0
   * - otherwise
     - no change

After a forward step the generator skips the missed edges, one period per
clock, without raising the output. After a backward step the next edge comes
later by the size of the step. A period of 0 keeps the output low, and a width
of at least the period keeps it high. ``PULSE_PERIOD`` and ``PULSE_WIDTH``
written while the pulse runs are used from the next edge. A new
``PULSE_START`` is loaded when you disable and enable the pulse.

The unit has no capture registers of its own. Ingress and egress timestamps
of frames are taken from ``seconds`` and ``nanos`` of ``time_bus`` by the
Ethernet units and reported to the host by the host port (host port
chapter).

Registers
---------

The window is at 0x1000. Offsets are byte offsets inside the window. Reserved
bits read as 0 and writes to them are ignored.

.. list-table:: Time base registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``TIME_NANOS``
     - RO
     - 0
     - Bits 29:0 nanoseconds now. The read captures the other time words
   * - 0x004
     - ``TIME_SECONDS_LOW``
     - RO
     - 0
     - Captured seconds, bits 31:0
   * - 0x008
     - ``TIME_SECONDS_HIGH``
     - RO
     - 0
     - Captured seconds, bits 47:32 in bits 15:0
   * - 0x00C
     - ``TIME_FRACTION``
     - RO
     - 0
     - Captured fraction
   * - 0x010
     - ``TIME_LINEAR_LOW``
     - RO
     - 0
     - Captured linear time, bits 31:0
   * - 0x014
     - ``TIME_LINEAR_HIGH``
     - RO
     - 0
     - Captured linear time, bits 63:32
   * - 0x018
     - ``TIME_MONOTONIC``
     - RO
     - 0
     - Captured monotonic count
   * - 0x020
     - ``INCREMENT_NS``
     - RW
     - 3
     - Bits 7:0 whole nanoseconds per clock. A write also takes the staged
       fraction
   * - 0x024
     - ``INCREMENT_FRACTION``
     - RW
     - 0
     - Staged fraction per clock, read back as staged
   * - 0x030
     - ``SET_SECONDS_LOW``
     - RW
     - 0
     - Seconds for a time set, bits 31:0
   * - 0x034
     - ``SET_SECONDS_HIGH``
     - RW
     - 0
     - Seconds for a time set, bits 47:32 in bits 15:0
   * - 0x038
     - ``SET_NANOS``
     - RW
     - 0
     - Bits 29:0 nanoseconds for a time set. A value of 10^9 or more is
       refused
   * - 0x040
     - ``STEP_TARGET_LOW``
     - RW
     - 0
     - Linear target time, bits 31:0
   * - 0x044
     - ``STEP_TARGET_HIGH``
     - RW
     - 0
     - Linear target time, bits 63:32
   * - 0x048
     - ``STEP_SECONDS``
     - RW
     - 0
     - Magnitude of the step's seconds
   * - 0x04C
     - ``STEP_NANOS``
     - RW
     - 0
     - Bits 29:0 magnitude of the step's nanoseconds (10^9 or more is
       refused), bit 31 backward step
   * - 0x050
     - ``STEP_OFFSET_LOW``
     - RO
     - 0
     - Linear offset of the last arming, bits 31:0
   * - 0x054
     - ``STEP_OFFSET_HIGH``
     - RO
     - 0
     - Linear offset of the last arming, bits 63:32
   * - 0x060
     - ``TIME_COMMAND``
     - WO
     - 0
     - Write one code (1 ``SET``, 2 ``ARM``, 4 ``CANCEL``). Any other value
       is refused. Reads 0
   * - 0x064
     - ``TIME_STATUS``
     - RO
     - 0
     - Bit 0 ``SET_BUSY``, bit 1 ``STEP_ARMING``, bit 2 ``STEP_ARMED``, bit 3
       ``STEP_APPLIED``
   * - 0x080
     - ``PULSE_START_LOW``
     - RW
     - 0
     - First edge, linear time bits 31:0
   * - 0x084
     - ``PULSE_START_HIGH``
     - RW
     - 0
     - First edge, linear time bits 63:32
   * - 0x088
     - ``PULSE_PERIOD``
     - RW
     - 0
     - Period in nanoseconds
   * - 0x08C
     - ``PULSE_WIDTH``
     - RW
     - 0
     - High time in nanoseconds
   * - 0x090
     - ``PULSE_CONTROL``
     - RW
     - 0
     - Bit 0 ``ENABLE``

Reset
-----

A reset returns every register and count to its reset value, drops an armed
step or a set in progress, and lowers ``pulse_out``. Time counts from zero
again from the first clock after reset, and the register port takes requests
from that clock.

Verification
------------

The unit testbench (``dv/unit/time_base``, run by ``make test``) runs a
clock-by-clock model of the rules above and compares every ``time_bus`` field,
``time_ns``, ``pulse_out`` and every register answer in every clock. Its tests
cover rate changes, the carry into the seconds and the 2^48 wrap, the atomic
read, forward and backward steps with every kind of nanosecond normalization,
steps whose sum lands exactly on each edge of the nanosecond range (with
increments of 1, 137, 254 and 255 ns, with and without a fraction carry), a target
already passed, cancels, a set while a step is armed, sets, pulse
timing across steps, every refusal, random sequences, and a reset with a step
armed followed by an access in the first clock after reset.
