Buffer manager
==============

The buffer manager (``kgw_buf_mgr``) owns the shared frame buffer of 2,048
cells of 32 bytes. It hands out free cells, stores whole cells written by
producers and returns them to consumers, keeps one next-cell pointer per cell
for the clients' own lists, and takes cells back when they are freed. Every
allocation is charged to one of 264 accounts, and admission follows a
reservation per account plus a shared pool with a dynamic threshold.

Ten clients reach the unit, each through its own ``kgw_buf_if`` port. Every
operation on every port is a valid/ready handshake, and every answer comes a
fixed number of clocks after its handshake, so answers to one client always
come back in request order.

Clients
-------

.. list-table:: Client numbering
   :header-rows: 1

   * - Index
     - Name
     - Client
   * - 0
     - ``BUF_CLIENT_CAN_INGRESS``
     - CAN ingress
   * - 1
     - ``BUF_CLIENT_ETH_INGRESS_A``
     - Ethernet ingress A
   * - 2
     - ``BUF_CLIENT_ETH_INGRESS_B``
     - Ethernet ingress B
   * - 3
     - ``BUF_CLIENT_HOST_INGRESS``
     - Host ingress
   * - 4
     - ``BUF_CLIENT_PACKER``
     - Packer
   * - 5
     - ``BUF_CLIENT_UNPACKER``
     - Unpacker
   * - 6
     - ``BUF_CLIENT_CAN_EGRESS``
     - CAN egress
   * - 7
     - ``BUF_CLIENT_ETH_EGRESS_A``
     - Ethernet egress A
   * - 8
     - ``BUF_CLIENT_ETH_EGRESS_B``
     - Ethernet egress B
   * - 9
     - ``BUF_CLIENT_HOST_EGRESS``
     - Host egress

Operations
----------

.. list-table:: Operations of one client port
   :header-rows: 1

   * - Operation
     - Request
     - Answer
     - Latency
   * - Allocate
     - ``alloc_valid``, ``alloc_account``
     - ``alloc_resp_valid`` with ``alloc_resp_ok`` and ``alloc_resp_handle``
     - 6 clocks
   * - Write cell
     - ``write_valid``, ``write_handle``, ``write_data`` (256 bits)
     - none
     - visible to reads from the next clock
   * - Read cell
     - ``read_valid``, ``read_handle``
     - ``read_resp_valid`` with ``read_resp_data``
     - 3 clocks
   * - Write link
     - ``link_write_valid``, ``link_write_handle``, ``link_write_next``
     - none
     - visible to link reads from the next clock
   * - Read link
     - ``link_read_valid``, ``link_read_handle``
     - ``link_resp_valid`` with ``link_resp_next``
     - 3 clocks
   * - Free
     - ``free_valid``, ``free_handle``
     - none
     - counted for admission from the next clock

Latency is counted from the clock of the handshake, so an allocation accepted
in clock *t* is answered in clock *t* + 6. Answers cannot be held off, and you
must take them in the clock they are presented. Because latency is fixed, a
client may have any number of operations outstanding, and the unit never
lowers ``read_ready`` or ``link_read_ready`` to protect an answer queue. By
construction at most six allocations and three reads and three link reads per
client are in flight at once.

A write always covers the whole cell, so assemble all 32 bytes before you write.
Byte *k* of a frame sits at bits [8k+7:8k] of the cell. The unit does not
check a handle. The following rules bind every client:

* Once ``valid`` is high it stays high, with its payload unchanged, until
  ``ready`` is high.
* A handle may be used from the clock after its allocation answer until the
  clock in which its free is accepted.
* Only the current owner of a cell writes, reads, links or frees it. Ownership
  passes between clients through the cell fabric.
* A cell is freed exactly once.

``alloc_resp_ok`` and ``alloc_resp_handle`` are shared by all ports and are
meaningful only while the port's own ``alloc_resp_valid`` is high.
``alloc_resp_handle`` is meaningful only when ``alloc_resp_ok`` is high. Which
free cell an allocation receives is not specified.

Arbitration
-----------

All arbiters are round-robin and grant in the same clock that a request is
presented, so every ``ready`` depends on the same clock's ``valid`` and handle.
Drive ``valid`` and the request fields from registers to keep that path short.

.. list-table:: Shared resources
   :header-rows: 1

   * - Resource
     - Requests
     - Capacity per clock
   * - Allocation
     - ``alloc_valid`` of all ports
     - one allocation
   * - Free
     - ``free_valid`` of all ports
     - one free
   * - Cell RAM bank *b* (cells with ``handle[2:0]`` = *b*)
     - writes and reads of all ports to that bank
     - one access per bank, eight banks
   * - Link RAM
     - link writes and link reads of all ports
     - one access

One allocation and one free can be accepted in every clock, sustained, while no
table write is in progress.

Where requests meet
-------------------

* A write and a read of the same cell are never accepted in the same clock,
  because they use the same bank. A read accepted in a later clock than a write
  returns the written data, and a read accepted earlier returns the old data.
  The same holds for link writes and link reads.
* Within one clock an allocation is applied before a free. A cell freed in the
  clock of an allocation does not count for that allocation.
* A read of ``TABLE_ACCOUNT`` takes the allocation place of the clock in which
  it is accepted, so no allocation is accepted in that clock. It reports the
  state after every allocation and free accepted in earlier clocks.
* A write of ``TABLE_ACCOUNT`` is accepted only when no allocation or free is in
  flight, which takes up to five clocks. From the clock it is presented until
  two clocks after it is accepted, no allocation or free is accepted. Every
  allocation and free accepted after the write sees its result.
* A new ``ALPHA_SHIFT`` applies to every allocation accepted after the register
  write is accepted. An allocation accepted in the five clocks before may use
  either value, so change ``ALPHA_SHIFT`` while allocations are idle if you
  need an exact result.

Admission
---------

Every account has a reservation and two usage counts, reserved usage and shared
usage. Accounts 0 to 255 are the streams, 256 is host-to-port, 257 is
port-to-host and 258 + *c* is local forwarding to CAN channel *c* (0 to 5).

The shared pool is the free cells that no reservation holds::

   free_shared = free_cells - sum over accounts of max(0, reservation - reserved_usage)

``free_shared`` is signed. It can be negative when reservations are raised while
shared usage is high, and it recovers as cells are freed.

An allocation for account *a* is decided as follows:

#. If ``free_cells`` is 0 or *a* is 264 or above, the allocation is refused.
#. If reserved usage of *a* is below its reservation, a reserved cell is
   granted and reserved usage of *a* rises by one.
#. Otherwise, if shared usage of *a* is below the threshold, a shared cell is
   granted and shared usage of *a* rises by one.
#. Otherwise the allocation is refused.

The threshold is ``free_shared`` multiplied by 2\ :sup:`ALPHA_SHIFT` and
rounded down, which is the dynamic threshold of Choudhury and Hahne with a
power-of-two alpha. It is 0 when ``free_shared`` is 0 or negative. As an
example, a single account with no reservation in an empty buffer is granted
1,024 cells with ``ALPHA_SHIFT`` = 0, 683 with -1 and 1,366 with +1. Even at +7
it stops at 2,033 cells, so only several accounts together can take the last
free cells.

A refused allocation answers ``alloc_resp_ok`` = 0 and increments ``REFUSED``.
The producer then drops the frame with reason ``DROP_NO_BUFFER`` and reports it
to statistics. The buffer manager reports no statistics events itself.

Each cell records its account and its class (reserved or shared) when it is
granted. A free returns the cell to that class of that account, whatever the
account's reservation is at the time of the free:

* A shared cell lowers shared usage by one.
* A reserved cell lowers reserved usage by one. If reserved usage was above the
  reservation, which happens after the reservation was lowered, the cell joins
  the shared pool. Otherwise it returns to the account's unused reservation.

Reservations
------------

The sum of all reservations must not exceed 1,792 cells (2,048 minus a headroom
of 256). A ``TABLE_ACCOUNT`` write that would take the sum above 1,792 is
answered with ``resp_error`` and changes nothing. Any other reservation from 0
to 1,792 is accepted, including one below the account's current reserved usage.
A lowered reservation does not move cells, and the excess shrinks as the
account's reserved cells are freed.

.. list-table:: ``TABLE_ACCOUNT`` entry, index = account (0 to 263)
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - [11:0]
     - ``RESERVATION``
     - RW
     - 0
     - Reserved cells of the account
   * - [27:16]
     - ``RESERVED_USAGE``
     - RO
     - 0
     - Cells held from the reservation
   * - [43:32]
     - ``SHARED_USAGE``
     - RO
     - 0
     - Cells held from the shared pool

All other bits read as zero and are ignored on a write, as are the read-only
fields. A write answers with zero data.

Table access
------------

``kgw_regs`` stages ``TABLE_ACCOUNT`` writes and sends them inside a commit, and
the unit applies each write when it is accepted. ``paused`` follows
``pause_request`` one clock later. The unit has no lookup to hold, so
allocations and frees continue during a commit.

.. list-table:: Table answers
   :header-rows: 1

   * - Request
     - Answer
     - Latency from acceptance
   * - Read of ``TABLE_ACCOUNT``, index below 264
     - entry above
     - 6 clocks
   * - Write of ``TABLE_ACCOUNT``, index below 264
     - ``resp_error`` when refused
     - 6 clocks
   * - Index of 264 or above, or any other table
     - ``resp_error``, data zero
     - 1 clock

The unit takes one table request at a time and holds ``req_ready`` low until
the answer has been given. Table requests are accepted once ``init_done`` is
high.

Registers
---------

The window is 3 (``paddr[15:12]``). Offsets are in 32-bit words
(``paddr[11:2]``). An unmapped offset, or a write to a read-only register,
is answered with ``resp_error``, and a write is then ignored. Every request is
answered one clock after it is accepted, and register requests are accepted
from the first clock after reset, during the init sweep as well.

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``STATUS``
     - RO
     - 0
     - Bit 0 ``INIT_DONE``, set when the init sweep has finished
   * - 0x001
     - ``FREE_CELLS``
     - RO
     - 2048
     - Bits [11:0]: cells not allocated
   * - 0x002
     - ``FREE_SHARED``
     - RO
     - 2048
     - ``free_shared`` as a 32-bit two's complement number
   * - 0x003
     - ``RESERVED_SUM``
     - RO
     - 0
     - Bits [11:0]: sum of all reservations
   * - 0x004
     - ``ALPHA_SHIFT``
     - RW
     - 0
     - Bits [3:0]: signed shift, -8 to +7, alpha = 2\ :sup:`ALPHA_SHIFT`
   * - 0x005
     - ``REFUSED``
     - RO
     - 0
     - Refused allocations, wraps at 2\ :sup:`32`

``FREE_CELLS`` and ``FREE_SHARED`` include every allocation and free accepted at
least six clocks before the register read is accepted, and ``REFUSED`` every
allocation accepted at least seven clocks before. All three match the rules
above exactly once allocations and frees have been idle for seven clocks.

Reset and init
--------------

A reset clears every account's reservation and usage, sets ``ALPHA_SHIFT`` to 0
and ``REFUSED`` to 0, and returns every cell to the free list. Operations in
flight are lost, and cell contents and link pointers are left undefined. After
``rst_n`` rises the unit builds its free list and clears its accounts, then
raises ``init_done``. The sweep takes 2,055 clocks, within the 2,112-clock limit
of the block. Until ``operational`` is high every client ``ready`` is low and
no answer is given. An allocation presented during the sweep is accepted in the
first clock in which ``operational`` is high.

Limits
------

.. list-table:: Limits
   :header-rows: 1

   * - Quantity
     - Value
   * - Cells
     - 2,048 of 256 bits
   * - Accounts
     - 264
   * - Sum of reservations
     - 1,792 cells
   * - ``ALPHA_SHIFT``
     - -8 to +7
   * - Allocations, frees
     - one of each per clock over all clients
   * - Cell accesses
     - one per bank per clock, eight banks
   * - Link accesses
     - one per clock over all clients
   * - Init sweep
     - 2,055 clocks

Verification
------------

A checker, ``kgw_buf_mgr_chk``, is bound into every instance. It keeps its own
bitmap of allocated cells and reports an allocation of an allocated cell, a free
of a free cell, and a write, read or link access to a free cell. It checks that
requests hold until accepted, that every answer comes at its fixed latency, that
at most one allocation and one free are accepted per clock, that nothing is
accepted before ``operational``, and that the free-list caches never overflow or
underflow. In every clock where the account pipeline is empty and no answer is
being given, it recounts ``free_cells``, the reservation sum and ``free_shared``
from the class and account recorded for each allocated cell, and compares them
with the unit's counters. In every clock after the init sweep it also counts
where each cell is held in the free list (ring, caches, the ring read in
flight, the free and the answer in flight) and requires exactly one place for
every cell that no client owns. It judges every allocation answer against the
admission rules above, from the accounts as they stood when the allocation was
accepted, and allows either ``ALPHA_SHIFT`` value for an allocation accepted in
the five clocks before a write of it.

The free list, admission and cell ownership are also proved at a small size
(``make formal``), as described in the Formal proofs chapter.

The unit testbench (``dv/unit/buf_mgr``) predicts every allocation answer and
every ``TABLE_ACCOUNT`` read from a model of the admission rules above, and
checks every cell and link read against the data written. It compares the
status registers with the model whenever traffic is idle.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - Content
   * - ``smoke``
     - All ten clients allocate, write, read back, link and free. Register and
       table errors, and a reservation refused at the limit.
   * - ``random``
     - Random traffic on all ports with random back-pressure from the
       arbiters, cells handed between clients, random reservations and shift.
   * - ``pressure``
     - As ``random``, with few frees, so that allocations are refused.
   * - ``threshold``
     - One account filled to refusal at shifts 0, -1, +1, -3, +3 and -8, with
       the counts 1,024, 683 and 1,366 checked directly, then ten clients on
       ten accounts at shifts -2 and +2.
   * - ``reservation_change``
     - Reservations lowered below and raised above their usage, and changes
       refused at the limit, inside commits under traffic, with idle recounts.
   * - ``forwarding``
     - An allocation and a free in every clock on two accounts across their
       reservation boundary, with table reads and reservation changes.
   * - ``sustained_rate``
     - One allocation and one free accepted in every clock for 4,000 clocks.
   * - ``exhaustion``
     - All 2,048 cells allocated, a reserved account refused with no free cell
       and granted after one free, recovery and a second exhaustion.
   * - ``reset_traffic``
     - Reset in mid-traffic three times, an allocation accepted in the first
       clock after the sweep, then traffic.
   * - ``commit``
     - Commits with reservation writes and reads under traffic, with the pause
       handshake.

``make test`` runs them, and ``python3 dv/run_tests.py --only buf_mgr`` runs
this unit alone. The sweep length of 2,055 clocks and the sustained rate of one
allocation and one free per clock were measured by the ``reset_traffic`` and
``sustained_rate`` tests of ``make test``. The unit's timing after layout is
given in the synthesis guide (Synthesis, Layout results).
