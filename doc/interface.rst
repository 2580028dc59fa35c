Khondalite-GW interface specification
=====================================

Khondalite-GW moves CAN FD traffic between six CAN FD channels and a
redundant TSN backbone of two 1 Gb/s Ethernet ports. CAN frames are packed
into containers that leave at scheduled slots, replicated on both ports with
one IEEE 802.1CB sequence number, and containers received on either port are
deduplicated, unpacked and released to the CAN controllers at a set launch
time. What you see at the block's ports and registers is specified here,
and each unit's registers, tables and rules are given in its own chapter.

Every interface is synchronous to the one clock ``clk`` (333 MHz, 3.0 ns).
All ports are sampled on its rising edge.

Ports
-----

Per-channel and per-port signals are packed arrays. Index ``c`` is the CAN
channel (0 to 5) and index ``p`` is the Ethernet port (0 for port A, 1 for
port B).

.. list-table:: Clock, reset, time and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 333 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``time_ns``
     - out
     - 32
     - Low 32 bits of linear nanoseconds, for the CAN controllers'
       start-of-frame timestamps
   * - ``pulse_out``
     - out
     - 1
     - Programmable pulse (time base chapter)
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level

.. list-table:: CAN receive handover (controller to block), per channel
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``can_rx_valid[c]``
     - in
     - 1
     - Beat valid
   * - ``can_rx_ready[c]``
     - out
     - 1
     - Beat accepted when high with valid
   * - ``can_rx_first[c]``
     - in
     - 1
     - Header beat
   * - ``can_rx_last[c]``
     - in
     - 1
     - Last beat of the frame
   * - ``can_rx_data[c]``
     - in
     - 32
     - Payload word on the beats after the header beat
   * - ``can_rx_id[c]``
     - in
     - 29
     - Identifier, an 11-bit ID in bits 10:0 (header beat)
   * - ``can_rx_ide[c]``, ``can_rx_fdf[c]``, ``can_rx_brs[c]``,
       ``can_rx_esi[c]``
     - in
     - 1 each
     - Frame flags (header beat)
   * - ``can_rx_dlc[c]``
     - in
     - 4
     - Data length code (header beat)
   * - ``can_rx_timestamp[c]``
     - in
     - 32
     - Start-of-frame time read from ``time_ns`` (header beat)

.. list-table:: CAN transmit handover (block to controller), per channel
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``can_tx_valid[c]``, ``can_tx_ready[c]``
     - out, in
     - 1
     - Beat handshake
   * - ``can_tx_first[c]``, ``can_tx_last[c]``
     - out
     - 1
     - Header beat, last beat
   * - ``can_tx_data[c]``
     - out
     - 32
     - Payload word on the beats after the header beat
   * - ``can_tx_id[c]``, ``can_tx_ide[c]``, ``can_tx_fdf[c]``,
       ``can_tx_brs[c]``, ``can_tx_esi[c]``, ``can_tx_dlc[c]``
     - out
     - 29, 1, 1, 1, 1, 4
     - Frame header (header beat)
   * - ``can_tx_tag[c]``
     - out
     - 4
     - Handover tag (header beat)
   * - ``can_tx_status_valid[c]``
     - in
     - 1
     - Status of a handed-over frame, one clock
   * - ``can_tx_status_tag[c]``
     - in
     - 4
     - Tag of the frame the status belongs to
   * - ``can_tx_status_done[c]``
     - in
     - 1
     - 1 for sent, 0 for aborted
   * - ``can_tx_abort_request[c]``
     - out
     - 1
     - Asks the controller to abort the frame it holds

.. list-table:: Ethernet, per port
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``eth_tx_express_t*[p]``
     - out (``tready`` in)
     - 32-bit AXI4-Stream
     - Express MAC client transmit: ``tdata``, ``tkeep``, ``tlast``,
       ``tvalid``, ``tready``
   * - ``eth_tx_preempt_t*[p]``
     - out (``tready`` in)
     - 32-bit AXI4-Stream
     - Preemptable MAC client transmit, same signals
   * - ``eth_rx_express_t*[p]``
     - in (``tready`` out)
     - 32-bit AXI4-Stream
     - Express MAC client receive: ``tdata``, ``tkeep``, ``tlast``,
       ``tuser``, ``tvalid``, ``tready``
   * - ``eth_rx_preempt_t*[p]``
     - in (``tready`` out)
     - 32-bit AXI4-Stream
     - Preemptable MAC client receive, same signals
   * - ``eth_hold_request[p]``
     - out
     - 1
     - Hold request to the MAC merge sublayer (high holds preemptable
       traffic)

.. list-table:: Host stream and registers
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``host_in_t*``
     - in (``tready`` out)
     - 32-bit AXI4-Stream
     - Messages from the host: ``tdata``, ``tkeep``, ``tlast``, ``tvalid``,
       ``tready``
   * - ``host_out_t*``
     - out (``tready`` in)
     - 32-bit AXI4-Stream
     - Messages to the host, same signals
   * - ``apb_*``
     - APB4 slave
     - 16-bit address, 32-bit data
     - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``,
       ``pprot``, ``prdata``, ``pready``, ``pslverr``

Streams and byte order
~~~~~~~~~~~~~~~~~~~~~~

On every 32-bit stream, byte ``k`` of a frame is carried in beat ``k / 4``
on ``tdata[8j+7:8j]`` with ``j = k mod 4``. Every beat is full except the
last, whose valid bytes are marked by ``tkeep``. The MAC client interfaces
carry frames from the destination MAC address to the end of the payload.
The MAC adds preamble and FCS on transmit and removes them on receive. On
receive, ``tuser`` on the last beat marks a frame that the MAC found bad
(FCS or symbol error). Multi-byte protocol fields are big-endian in the byte
sequence.

On transmit, a frame is driven without gaps once its first beat is
accepted, as long as ``tready`` stays high. The preemptable interface can be
paused between beats by the MAC merge sublayer holding ``tready`` low.

CAN handover
~~~~~~~~~~~~

A CAN frame is a header beat (``*_first`` high) that carries the header
fields, followed by ``ceil(n / 4)`` payload words, where ``n`` is the data
length of the DLC (CAN FD lengths for FDF frames, at most 8 bytes for
classic frames). Payload byte ``k`` is in word ``k / 4`` at bits
``[8j+7:8j]`` with ``j = k mod 4``. ``*_last`` marks the final beat, which
is the header beat itself for a frame without data. A beat moves when valid
and ready are both high.

On transmit, the block holds the header fields and ``can_tx_tag`` stable on
the header beat. The controller returns the tag with
``can_tx_status_valid`` once the frame was sent (``done`` high) or aborted
(``done`` low). A status whose tag matches no frame held by the controller
is ignored and counted. The block raises ``can_tx_abort_request`` when a
frame with a lower ID becomes eligible while another frame sits in the
controller, and holds it high until the status of that frame returns.

Container format
----------------

A container is an Ethernet II frame with an IEEE 802.1Q tag and an IEEE
802.1CB R-TAG, under the IEEE local experimental EtherType 0x88B5. Byte
offsets count from the first byte of the destination MAC address.

.. list-table:: Container frame
   :header-rows: 1

   * - Bytes
     - Field
     - Value
   * - 0 to 5
     - Destination MAC
     - The stream's destination address
   * - 6 to 11
     - Source MAC
     - The port's address register
   * - 12, 13
     - TPID
     - 0x8100
   * - 14, 15
     - TCI
     - PCP (bits 15:13), DEI 0, VID (bits 11:0) of the stream
   * - 16, 17
     - R-TAG EtherType
     - 0xF1C1
   * - 18, 19
     - Reserved
     - 0
   * - 20, 21
     - Sequence number
     - The stream's sequence number, the same on both ports
   * - 22, 23
     - EtherType
     - 0x88B5
   * - 24
     - Version
     - 1
   * - 25
     - Flags
     - 0
   * - 26
     - Stream handle
     - 0 to 255
   * - 27
     - Record count
     - 0 to 123
   * - 28, 29
     - Record bytes
     - Sum of the record lengths, 0 to 1,476
   * - 30, 31
     - Reserved
     - 0
   * - 32 to 39
     - Container time
     - Linear nanoseconds of the slot (cycle start plus slot offset)
   * - 40 onwards
     - Records
     - Back to back, each a multiple of 4 bytes
   * - to the end
     - Padding
     - Zero bytes up to a 60-byte frame

A container carries at most 123 records and 1,476 record bytes after its
40 header bytes, so the longest container frame is 1,516 bytes without FCS.
A container without records is 60 bytes (84 bytes on the wire with preamble,
FCS and gap).

.. list-table:: CAN record
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - Record length in bytes: 12 plus the data length rounded up to a
       multiple of 4 (12 to 76)
   * - 1
     - Channel (bits 7:5), IDE (4), FDF (3), BRS (2), ESI (1), zero (0)
   * - 2
     - DLC (bits 7:4), zero (3:0)
   * - 3
     - Zero
   * - 4 to 7
     - Identifier, 29 bits, top three bits zero
   * - 8 to 11
     - Start-of-frame timestamp
   * - 12 onwards
     - Data bytes, then zero padding to the record length

The same record layout holds a CAN frame inside the block's buffer cells.
In a container received by the block, the channel field is the source
channel. It is not used for delivery, because the stream's receive map
chooses the destination channels.

Hash functions
--------------

The CAN exact table and the stream identification tables are four-way
hashed. You place an entry in one of the four ways, at the slot that the
way's hash selects. Both hashes run over a 64-bit key, from bit 63 down to
bit 0, one bit per step, as in this C code:

.. code-block:: c

   uint32_t crc_step(uint32_t crc, uint64_t key, uint32_t poly)
   {
       for (int bit = 63; bit >= 0; bit--) {
           uint32_t feedback = (crc >> 31) ^ ((key >> bit) & 1);
           crc = (crc << 1) ^ (feedback ? poly : 0);
       }
       return crc;
   }

   crc32  = crc_step(0xFFFFFFFF, key, 0x04C11DB7);
   crc32c = crc_step(0xFFFFFFFF, key, 0x1EDC6F41);

No final XOR and no bit reflection are applied.

.. list-table:: Way slots
   :header-rows: 1

   * - Way
     - 512-entry way (CAN exact table)
     - 128-entry way (stream identification)
   * - 0
     - ``crc32[8:0]``
     - ``crc32[6:0]``
   * - 1
     - ``crc32[20:12]``
     - ``crc32[18:12]``
   * - 2
     - ``crc32c[8:0]``
     - ``crc32c[6:0]``
   * - 3
     - ``crc32c[20:12]``
     - ``crc32c[18:12]``

The CAN key is ``{31'b0, channel[2:0], ide, id[28:0]}`` with an 11-bit ID
zero-extended. The stream identification key is
``{4'b0, destination_mac[47:0], vid[11:0]}`` with the first byte on the wire
in ``destination_mac[47:40]``.

Registers
---------

The APB address is a byte address of 16 bits. Bits 15:12 select a register
window of 4 KiB, and every register is one aligned 32-bit word. Writes must
have every ``pstrb`` bit set. ``pslverr`` is returned for an address in no
window or at no register, for a write to a read-only register, for a table
index out of range, and for a write that a unit refuses.

.. list-table:: Register windows
   :header-rows: 1

   * - Base
     - Unit
   * - 0x0000
     - Global registers and table access
   * - 0x1000
     - Time base
   * - 0x2000
     - CAN ingress
   * - 0x3000
     - Buffer manager
   * - 0x4000
     - Packer
   * - 0x5000
     - FRER
   * - 0x6000
     - Egress scheduler, port A
   * - 0x7000
     - Egress scheduler, port B
   * - 0x8000
     - Ethernet ingress, port A
   * - 0x9000
     - Ethernet ingress, port B
   * - 0xA000
     - Unpacker
   * - 0xB000
     - CAN egress
   * - 0xC000
     - Statistics
   * - 0xD000
     - Host port
   * - 0xE000, 0xF000
     - Unmapped

Tables
~~~~~~

You read and write tables indirectly through the global window. Select a
table and an index, then read or write a 128-bit entry held in four data
registers. The layout of each table's entry is given in its unit's chapter.

Writes to lookup tables are staged, up to 16 at a time, and applied together
by a commit. During a commit every lookup pipeline stops at a frame
boundary, every staged write is applied in the order it was staged, and the
pipelines resume. A lookup therefore sees either none or all of a commit.
Frames that arrive during the pause at no more than the line rate of their
port wait in the intake buffers and are not dropped. Gate lists and
calendars are written directly into their admin bank and take effect at a
configuration change (see the egress scheduler chapter).

.. list-table:: Tables
   :header-rows: 1

   * - Id
     - Table
     - Entries
     - Owner
   * - 0
     - CAN exact rules
     - 2,048 (way x 512 + slot)
     - CAN ingress
   * - 1
     - CAN masked rules
     - 64
     - CAN ingress
   * - 2
     - Policer profiles
     - 64
     - CAN ingress
   * - 3
     - Channel default actions
     - 6
     - CAN ingress
   * - 4
     - Accounts
     - 264
     - Buffer manager
   * - 5
     - Packer streams
     - 256
     - Packer
   * - 6, 7
     - Slot calendars, port A and B
     - 512 each, in the admin bank (entry)
     - Packer
   * - 8
     - FRER streams
     - 256
     - FRER
   * - 9, 10
     - Stream identification, port A and B
     - 512 (way x 128 + slot)
     - Ethernet ingress
   * - 11, 12
     - Stream filters, port A and B
     - 256
     - Ethernet ingress
   * - 13, 14
     - Flow meters, port A and B
     - 256
     - Ethernet ingress
   * - 15
     - Stream receive map
     - 256
     - Unpacker
   * - 16, 17
     - Gate lists, port A and B
     - 2 x 256 (bank x 256 + entry)
     - Egress scheduler
   * - 18, 19
     - Traffic class configuration, port A and B
     - 8
     - Egress scheduler

Accounts
--------

Every frame in the buffer is charged to one account. Accounts 0 to 255 are
the streams. Account 256 holds frames from the host to a port, account 257
frames from a port to the host, and accounts 258 to 263 hold locally
forwarded CAN frames for channels 0 to 5, one account per destination
channel so that a blocked bus cannot take the buffer from the others.

Drop reasons and counters
-------------------------

Every dropped frame is counted once with one reason. Counters are 32 bits
and are kept in three sets: per stream, per CAN channel and per Ethernet
port. The statistics chapter gives how a counter is selected and read.

.. list-table:: Drop reasons
   :header-rows: 1

   * - Id
     - Reason
     - Unit
     - Cause
   * - 1
     - No rule
     - CAN ingress
     - No exact or masked match and the channel drops by default, or the
       matching rule names no destination
   * - 2
     - Malformed
     - CAN ingress
     - Payload beats disagree with the DLC, or the header beat is missing
   * - 3
     - Policed
     - CAN ingress
     - The rule's token bucket is empty
   * - 4
     - No buffer
     - Any producer
     - The account refused a cell
   * - 5
     - Congested
     - Any producer
     - Its best-effort pending list is full, or a CAN intake buffer overflowed
   * - 6
     - Expired
     - Packer
     - A record is older than the stream's maximum age
   * - 7
     - Transmit queue full
     - CAN egress
     - The channel's backlog is at its cap
   * - 8
     - MAC error
     - Ethernet ingress
     - ``tuser`` on the last beat
   * - 9
     - Length
     - Ethernet ingress
     - The frame is shorter than its headers or over the stream's maximum SDU
   * - 10
     - Filtered
     - Ethernet ingress
     - No stream matched, or the stream is disabled
   * - 11
     - Gate closed
     - Ethernet ingress
     - The stream gate is closed
   * - 12
     - Meter red
     - Ethernet ingress
     - The flow meter marked the frame red
   * - 13
     - FRER discard
     - FRER recovery
     - A duplicate or a rogue sequence number
   * - 14 to 18
     - Bad version, bad length, bad count, bad DLC, truncated
     - Unpacker
     - The whole container is discarded
   * - 19
     - Oversize
     - Egress scheduler
     - The frame is longer than the traffic class's maximum frame
   * - 20
     - No host
     - Reserved
     -
   * - 21
     - Late
     - Reserved
     -
   * - 22
     - Launch out of range
     - Unpacker
     - The container time plus the stream's latency is more than
       2\ :sup:`31` - 1 ns after the time or more than 2\ :sup:`30` ns before
       it, so the whole container is discarded
   * - 23
     - Time step
     - Egress scheduler
     - A container that a time step takes out of its wait (egress scheduler
       chapter, Time steps)

Besides the drops, the counter sets hold frames in and out, the IEEE 802.1CB
recovery counters, meter yellow marks, late launches, stale transmit
statuses, aborts, containers sent and empty containers sent.

Shared resources
----------------

Where two requests meet on one piece of state, the unit that owns it
serializes them in one read-modify-write pipeline, and a request sees every
update of a request that entered before it. The unit chapters give the
outcome for each case that a test can observe. The cases that concern the
whole block are these:

- A lookup that started before the pause of a commit finishes with the old
  tables, and every later lookup uses the new ones.
- A table read during a commit waits until the commit ends.
- A direct write into an admin bank that is armed for a configuration change
  is refused. A gate list is armed from the write to ``CONFIG_CHANGE`` and a
  calendar from the rise of ``change_armed`` (at most 75 clocks later), both
  until ``change_armed`` falls.
- The order in which two producers' packets reach one sink is free, except
  that a scheduled packet is never kept waiting by a best-effort one.

Reset and the init sweep
------------------------

``rst_n`` resets every control register of the block. RAM contents are not
reset. After ``rst_n`` rises the block runs an init sweep of at most 2,112
clocks that builds the free cell list and clears every table's valid bits
and every counter. The global ``STATUS`` register shows its end. The
block has one clock domain, so the reset of a clock domain is the reset of
the whole block.

.. list-table:: Ports during reset and the init sweep
   :header-rows: 1

   * - Interface
     - In reset and during the sweep
     - After the sweep
   * - CAN receive
     - ``can_rx_ready`` low
     - Beats are discarded up to the next header beat
   * - CAN transmit
     - ``can_tx_valid`` and ``can_tx_abort_request`` low
     - A status with a tag of a frame handed over before reset is ignored
       and counted
   * - Ethernet receive
     - ``tready`` low
     - Data is discarded up to and including the first ``tlast``, and
       ``tready`` then stays high
   * - Ethernet transmit
     - ``tvalid`` low, ``eth_hold_request`` low
     - Frames start at their schedule
   * - Host stream in
     - ``tready`` low
     - Data is discarded up to and including the first ``tlast``
   * - Host stream out
     - ``tvalid`` low
     - Normal
   * - APB
     - ``pready`` low
     - An access in the first clock after the sweep completes normally
   * - ``irq``, ``pulse_out``
     - Low
     - Normal

Unit chapters
-------------

.. toctree::
   :maxdepth: 1

   interface/time_base
   interface/regs
   interface/can_ingress
   interface/buf_mgr
   interface/cell_fabric
   interface/packer
   interface/frer_gen
   interface/frer
   interface/egress_sched
   interface/eth_ingress
   interface/unpacker
   interface/can_egress
   interface/stats
   interface/host_port
