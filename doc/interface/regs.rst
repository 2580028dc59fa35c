Register unit
=============

The register unit (``kgw_regs``) is the block's APB4 slave. It serves the
global registers of window 0 itself and forwards every access to windows 1 to
13 to the owning unit over that unit's ``kgw_csr_if``. It also runs the table
access of the whole block. A table read or a direct write goes straight to the
unit that owns the table, while writes to lookup tables are staged, up to 16,
and applied together by a commit during which every unit's lookups are paused.
Finally it collects interrupt sources into one ``irq`` line.

The unit serves one APB access at a time and completes it with ``PREADY`` only
when the work behind it is done, so the result of a forwarded access or a
table command is known before the access ends.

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
   * - ``apb_*``
     - APB4 slave
     - 16-bit byte address, 32-bit data, ``pstrb``, ``pprot``
   * - ``windows[0:13]``
     - ``kgw_csr_if.master``
     - ``windows[w]`` reaches the unit of register window *w*, and
       ``windows[0]`` is tied off
   * - ``table_units[0:8]``
     - ``kgw_table_if.master``
     - Table access bus and commit pause, one port per table owner
   * - ``irq_sources[15:0]``
     - in
     - Interrupt events, one per bit, each clock with the bit high is one
       event
   * - ``irq``
     - out
     - Interrupt, active high, level

Parameters ``NUM_WINDOWS`` (14), ``NUM_TABLE_UNITS`` (9) and ``NUM_IRQ`` (16,
at most 16) size the port arrays.

APB access
----------

``paddr[15:12]`` selects the window and ``paddr[11:2]`` the register. Bits 1:0
of the address and ``pprot`` are ignored. A write must have all four
``pstrb`` bits set. ``pstrb`` is not looked at on a read.

``PREADY`` is low in reset and for as long as ``operational`` is low. An access
that starts while the block is not operational waits, and an access phase that
starts in the first clock in which ``operational`` is high completes normally.

.. list-table:: When an access completes
   :header-rows: 1

   * - Access
     - ``PREADY`` high in
   * - Global register, refused access, unmapped window
     - The second clock of the access phase
   * - Window 1 to 13
     - The clock after the unit's ``resp_valid``
   * - ``TABLE_COMMAND`` refused for its code or table
     - The third clock of the access phase
   * - ``TABLE_COMMAND`` stage
     - The fourth clock of the access phase, or, after a running commit, the
       second clock after the first clock with ``COMMIT_STATUS.BUSY`` low
   * - ``TABLE_COMMAND`` read or direct write
     - The second clock after the owning unit's ``resp_valid``

``PSLVERR`` is high with ``PREADY`` for each of these, and the access then
changes nothing:

- a write whose ``pstrb`` is not 0xF, in any window
- an address in window 14 or 15
- an unmapped offset in window 0, or a write to a read-only global register
- an access that the unit of window 1 to 13 answers with ``resp_error``
  (an unmapped offset, a read-only register or a value the unit refuses)
- a refused table command (see below), a commit while a commit runs, and a
  stage clear while a commit runs

``PRDATA`` is 0 on a refused read of window 0. For windows 1 to 13 it is the
unit's ``resp_rdata``.

Forwarding
~~~~~~~~~~

A forwarded access raises ``req_valid`` on ``windows[w]`` in the clock after
its access phase starts and holds ``req_write``, ``req_addr`` (``paddr[11:2]``)
and ``req_wdata`` until ``req_ready``. It then waits for ``resp_valid``,
which must come at least one clock after the request was taken. The register
unit has no time-out, so a unit that never answers holds the APB.

Global registers
----------------

The window is at 0x0000. Reserved bits read as 0 and writes to them are
ignored.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x4B475700
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - Major version in bits 31:16, minor in 15:0
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - Bit 0 ``INIT_DONE`` (the block is operational), bit 1 ``COMMIT_BUSY``
   * - 0x00C
     - ``CONTROL``
     - WO
     - 0
     - Bit 0 ``STAGE_CLEAR``. Writing 1 discards every staged write, and is
       refused while a commit runs. Reads 0
   * - 0x010
     - ``SCRATCH``
     - RW
     - 0
     - Free for software
   * - 0x020
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - Bits 18:0, one per interrupt event (see Interrupts). Writing 1 clears
       the bit
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Bits 18:0, one enable per status bit
   * - 0x040
     - ``TABLE_SELECT``
     - RW
     - 0
     - Bits 5:0 table id
   * - 0x044
     - ``TABLE_INDEX``
     - RW
     - 0
     - Bits 11:0 entry index
   * - 0x048 to 0x054
     - ``TABLE_DATA0`` to ``TABLE_DATA3``
     - RW
     - 0
     - The 128-bit entry, ``TABLE_DATA0`` holding bits 31:0
   * - 0x058
     - ``TABLE_COMMAND``
     - WO
     - 0
     - Bits 1:0 (1 read, 2 stage a write, 3 direct write). Reads 0
   * - 0x05C
     - ``TABLE_STATUS``
     - RO
     - 0
     - Bit 0 ``BUSY`` (a commit runs, table commands wait), bit 1 ``ERROR``
       (the last table command was refused), bits 12:8 ``STAGED`` (0 to 16)
   * - 0x060
     - ``COMMIT``
     - WO
     - 0
     - Writing 1 to bit 0 starts a commit. Reads 0
   * - 0x064
     - ``COMMIT_STATUS``
     - RO
     - 0
     - Bit 0 ``BUSY``, bit 1 ``DONE``, bit 2 ``ERROR`` (some writes of the
       last commit were refused), bits 12:8 ``REFUSED`` (their number)
   * - 0x068
     - ``COMMIT_PAUSE``
     - RO
     - 0
     - Clocks for which ``pause_request`` was high in the last commit

Interrupts
----------

``IRQ_STATUS`` holds one bit for each interrupt event of the block. A bit is
set by its event and stays set until you write a 1 to it. Writing a 0 leaves
it alone, and a write to ``IRQ_STATUS`` or ``IRQ_ENABLE`` takes effect in its
``PREADY`` clock. ``IRQ_ENABLE`` has one enable for each status bit. ``irq``
is high in every clock in which ``IRQ_STATUS & IRQ_ENABLE`` is not zero and
the block was operational in the previous clock, so it rises in the clock in
which an enabled bit is set, or in the ``PREADY`` clock of an ``IRQ_ENABLE``
write that enables a bit that is already set. The bits count nothing. Read the
statistics counters or the unit registers named below to learn how many
events there were.

Bits 0 to 15 are wired to unit events in the top (``irq_sources[b]`` of this
unit is bit *b*). A source is high for one clock per event, and an event in
clock *t* sets its bit in clock *t*\ +1 when the block is operational in
clock *t*.

Most unit events are taken where the unit hands its statistics event to the
statistics unit. In the table, *S* is the clock in which that event is taken
(``valid`` and ``ready`` high at the unit's reporter port). *S* is not seen at
a port, but a counter read always follows it: a ``COUNTER_READ`` or
``COUNTER_READ_CLEAR`` that returns a count including the event is accepted
by the statistics unit in clock *S*\ +1 or later (statistics chapter, Order
of operations). An ``IRQ_STATUS`` read that starts after such a counter read
has ended therefore returns the bit set, unless you cleared it in between. A
unit that reports one drop in two counter sets sets the bit with the first of
the two events.

.. list-table:: Interrupt status bits
   :header-rows: 1

   * - Bit
     - Name
     - Unit
     - Event
     - Bit set in
   * - 0
     - ``TIME_STEP``
     - Time base
     - An armed step is applied, or a ``SET`` command loads the time
       (``step_valid`` on the time bus)
     - The clock after the first clock in which ``time_ns`` shows the stepped
       or set time (clock *m*\ +2 of an armed step in the time base
       chapter, clock *k*\ +35 of a ``SET`` accepted in clock *k*)
   * - 1
     - ``CAN_POLICED``
     - CAN ingress
     - A frame dropped by its rule's token bucket (``DROP_POLICED``)
     - *S*\ +1
   * - 2
     - ``BUFFER_REFUSED``
     - Buffer manager
     - An allocation refused to any producer, because no cell is free, the
       account is above 263, or the account has used its reservation and
       its shared usage has reached the shared pool's threshold
     - The clock in which the buffer manager's ``REFUSED`` counter takes
       the refusal, so the bit is set before any ``REFUSED`` read that
       shows it is answered
   * - 3
     - ``RECORD_EXPIRED``
     - Packer
     - A CAN record dropped for its age (``DROP_EXPIRED``)
     - *S*\ +1
   * - 4
     - ``FRER_TIMEOUT``
     - FRER
     - A stream's recovery reset by the reset timeout, whether a frame, the
       walker or a register or table read of the stream applies it. The
       reset that a ``TABLE_FRER_STREAM`` write makes does not set the bit.
     - No later than the clock *S* of the reset's ``STAT_FRER_RESETS`` event
   * - 5
     - ``FRER_ROGUE``
     - FRER
     - A frame with a rogue verdict (``STAT_FRER_ROGUE``)
     - *S*\ +1
   * - 6
     - ``METER_RED``
     - Ethernet ingress, port A or B
     - A frame dropped by its stream's flow meter (``DROP_METER_RED``)
     - *S*\ +1
   * - 7
     - ``HOST_FRAME_DROP``
     - Ethernet ingress, port A or B
     - A frame for the host dropped because the port's best-effort pending
       list is full (``DROP_CONGESTED``). A frame for the host that is
       refused a cell sets ``BUFFER_REFUSED`` instead.
     - *S*\ +1
   * - 8
     - ``OVERSIZE``
     - Egress scheduler, port A or B
     - A container or host frame dropped as longer than its class allows
       (``DROP_OVERSIZE``)
     - *S*\ +1
   * - 9
     - ``CONTAINER_DISCARD``
     - Unpacker
     - A received container discarded whole (``DROP_BAD_VERSION`` to
       ``DROP_TRUNCATED``, or ``DROP_LAUNCH_RANGE``)
     - *S*\ +1
   * - 10
     - ``CAN_LATE``
     - CAN egress
     - A frame queued after its launch time (``STAT_LATE``)
     - *S*\ +1
   * - 11
     - ``CAN_STALE_STATUS``
     - CAN egress
     - A controller status that matches no frame, ignored
       (``STAT_STALE_STATUS``)
     - *S*\ +1
   * - 12
     - ``CAN_QUEUE_FULL``
     - CAN egress
     - A frame dropped over its channel's backlog cap
       (``DROP_TX_QUEUE_FULL``)
     - *S*\ +1
   * - 13
     - ``TIMESTAMP_REPORT``
     - Host port
     - A type 3 message (egress timestamp or drop report) starts on
       ``host_out``
     - The clock after its header beat is taken (``host_out_tvalid`` and
       ``host_out_tready`` high)
   * - 14
     - ``TIMESTAMP_LOST``
     - Host port
     - A timestamp or drop report lost because the report queue is full
     - The clock in which the host port's ``TIMESTAMP_LOST`` counter takes
       the loss, so the bit is set before any ``TIMESTAMP_LOST`` read that
       shows it is answered
   * - 15
     - ``HOST_IN_DROP``
     - Host port
     - A frame from the host dropped (malformed, MAC error, length or no
       buffer)
     - *S*\ +1
   * - 16
     - ``COMMIT_DONE``
     - Registers
     - The end of every commit
     - The first clock in which ``pause_request`` is low again
   * - 17
     - ``COMMIT_ERROR``
     - Registers
     - The end of a commit with refused writes
     - As bit 16
   * - 18
     - ``STAGE_OVERFLOW``
     - Registers
     - A staged write refused because 16 are staged
     - The ``PREADY`` clock of that ``TABLE_COMMAND`` write

An event whose bit is set in the ``PREADY`` clock of a write that clears the
bit keeps the bit set. Events in clocks in which the block is not operational
set nothing, so ``IRQ_STATUS`` reads 0 at the end of the init sweep. A reset
clears ``IRQ_STATUS`` and ``IRQ_ENABLE``, and ``irq`` is low in reset and
during the sweep.

Tables
------

Each table has one owner, reached through one port of ``table_units``. An
unknown table id (20 to 63) is refused.

.. list-table:: Table owners
   :header-rows: 1

   * - Port
     - Owner
     - Table ids
   * - 0
     - CAN ingress
     - 0 ``TABLE_CAN_EXACT``, 1 ``TABLE_CAN_MASKED``, 2 ``TABLE_CAN_POLICER``,
       3 ``TABLE_CAN_DEFAULT``
   * - 1
     - Buffer manager
     - 4 ``TABLE_ACCOUNT``
   * - 2
     - Packer
     - 5 ``TABLE_PACKER_STREAM``, 6 ``TABLE_CALENDAR_A``, 7 ``TABLE_CALENDAR_B``
   * - 3
     - FRER
     - 8 ``TABLE_FRER_STREAM``
   * - 4
     - Ethernet ingress A
     - 9 ``TABLE_STREAM_ID_A``, 11 ``TABLE_STREAM_FILTER_A``, 13 ``TABLE_METER_A``
   * - 5
     - Ethernet ingress B
     - 10 ``TABLE_STREAM_ID_B``, 12 ``TABLE_STREAM_FILTER_B``, 14 ``TABLE_METER_B``
   * - 6
     - Unpacker
     - 15 ``TABLE_RX_MAP``
   * - 7
     - Egress scheduler A
     - 16 ``TABLE_GATE_LIST_A``, 18 ``TABLE_TC_CONFIG_A``
   * - 8
     - Egress scheduler B
     - 17 ``TABLE_GATE_LIST_B``, 19 ``TABLE_TC_CONFIG_B``

Calendars (6, 7) and gate lists (16, 17) are written directly into their admin
bank. Every other table is a lookup table and is written only through the
staging buffer and a commit.

Table commands
~~~~~~~~~~~~~~

Set ``TABLE_SELECT`` and ``TABLE_INDEX``, load ``TABLE_DATA0`` to
``TABLE_DATA3`` for a write, and write the command code to ``TABLE_COMMAND``.
Every command waits while a commit runs and starts when it ends.

.. list-table:: Table commands
   :header-rows: 1

   * - Code
     - Command
     - Effect
     - Refused (``PSLVERR``, ``TABLE_STATUS.ERROR``)
   * - 1
     - Read
     - The owner reads the entry, and ``TABLE_DATA0`` to ``TABLE_DATA3`` take
       it when the access completes
     - Unknown table, or the owner answers ``resp_error`` (index out of
       range). The data registers keep their value
   * - 2
     - Stage a write
     - The table, index and data are appended to the staging buffer, and no
       unit sees them yet
     - Unknown table, a calendar or gate list, or 16 writes already staged
       (this also sets ``STAGE_OVERFLOW``)
   * - 3
     - Direct write
     - The owner writes the entry at once
     - Unknown table, a lookup table, or the owner answers ``resp_error``
   * - 0
     - none
     - none
     - Always

A staged write is not checked against the table's size when it is staged. The
owner checks it in the commit and refuses it there.

Commit
~~~~~~

A write of 1 to ``COMMIT`` starts a commit when none runs. ``COMMIT_STATUS``
then reads ``BUSY`` with ``DONE``, ``ERROR`` and ``REFUSED`` cleared. The
commit:

1. Raises ``pause_request`` on every port of ``table_units`` in the clock
   after the ``COMMIT`` write's access phase starts (the ``PREADY`` clock).
2. Waits until every port shows ``paused``.
3. Issues the staged writes one at a time in the order they were staged, each
   to its table's owner, and counts every ``resp_error`` as a refused write.
4. Drops ``pause_request`` after the answer to the last write, empties the
   staging buffer, sets ``DONE`` (and ``ERROR`` if any write was refused),
   loads ``REFUSED`` and ``COMMIT_PAUSE``, and sets the interrupt bits.
5. Stays ``BUSY`` until every port has dropped ``paused``.

No staged write reaches a unit before every unit shows ``paused``, and
``pause_request`` stays high until the last one is answered, so no lookup sees
part of a commit. A refused write does not stop the commit. A commit with
nothing staged still pauses every unit once.

Each write costs three clocks when its owner takes it in the clock it is
offered and answers in the next clock. ``pause_request`` is then high for
*W* + 3 *N* + 2 clocks, where *N* is the number of staged writes and *W* the
number of clocks from the first clock of ``pause_request`` to the first clock in
which every unit shows ``paused``. Because every unit must show ``paused``
within 64 clocks (Table port protocol), the longest pause is 114 clocks
(0.34 us) for 16 writes. Slower answers lengthen it clock for clock.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table:: Outcomes
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``COMMIT`` while a commit runs
     - Refused with ``PSLVERR``. The running commit is not affected
   * - ``TABLE_COMMAND`` (any code) while a commit runs
     - Waits, then runs. A read returns the committed entry
   * - ``CONTROL.STAGE_CLEAR`` while a commit runs
     - Refused with ``PSLVERR``
   * - Status event and a ``IRQ_STATUS`` clear of the same bit
     - The bit stays set
   * - Any other two accesses
     - Never meet, because the unit takes one APB access at a time

Table port protocol
~~~~~~~~~~~~~~~~~~~

The unit sends one request at a time on the whole table bus. It holds
``req_valid`` and the request fields until ``req_ready`` and then waits for
``resp_valid``, which must come at least one clock after the request was
taken. ``req_data`` carries the entry for a write, and ``resp_data`` the entry
for a read. The answer to a write carries ``resp_data`` 0. A unit must raise
``paused`` within 64 clocks of the first clock of ``pause_request``, keep it
high for as long as ``pause_request`` is high, and drop it after
``pause_request`` falls. The registers unit sets no time limit on
``paused``, and a slower unit lengthens the pause by its extra clocks.

Reset
-----

A reset ends an access and a commit at once. ``PREADY`` and ``pause_request``
fall, the staging buffer is emptied, and every register returns to its reset
value. What the owning units keep of a commit cut by a reset is given in their
own chapters.

Verification
------------

The unit testbench (``dv/unit/regs``, run by ``make test``) drives APB with
random gaps and models 13 register windows and the nine table owners, with
random ``req_ready``, random answer delays, random pause delays up to 63
clocks and refused writes. A monitor predicts every ``PREADY``, ``PSLVERR``
and ``PRDATA`` and the ``irq`` line in every clock. The owner models check
that each staged write arrives only while every unit is paused and in staged
order. The tests cover every ``PSLVERR`` case, ``PREADY`` before
``operational`` and an access in the first clock of ``operational``,
forwarding with slow units, table reads and direct writes, commits of 0 to 16
writes, a 17th staged write, commands during a commit, the pause length
formula (``commit_timing``), interrupts, random sequences and a reset in the
middle of a commit and of a forwarded access.

The interrupt tests drive ``irq_sources`` directly, so they check this unit's
status, enable and ``irq`` rules and not the unit events of the top.

.. list-table:: Interrupt tests
   :header-rows: 1

   * - Test
     - What it covers
   * - ``irq``
     - Random events, enables and clears, the three commit bits, and clears
       with events a few clocks around them
   * - ``irq_w1c``
     - Each source sets only its own bit, a written 0 clears nothing, random
       clear masks, a bit that stays set for 500 clocks, writes to bits 31:19
   * - ``irq_enable``
     - Each enable alone against events on every other bit, ``COMMIT_DONE``
       enabled alone, ``irq`` in the ``PREADY`` clock of an enable and a
       disable of a bit that is already set
   * - ``irq_clear_event``
     - Events in the clock before, the clock of and the clock after the
       access phase of a clear on every bit, events lasting two clocks
       across a clear, and a clear of other bits in the clock of an event
   * - ``irq_not_operational``
     - 100 clocks of random events with ``operational`` low, ``irq`` falling
       and rising with ``operational`` while the status is kept, and events
       in the clock before and the first clock of ``operational``
   * - ``irq_reset``
     - A reset with every bit set and enabled, events during reset and the
       sweep, ``IRQ_STATUS`` read in the first clock after the sweep, and
       events after the reset
