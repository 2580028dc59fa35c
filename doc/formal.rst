Formal proofs
=============

The proofs in ``formal/`` check, at small sizes, the properties that
simulation reaches least easily: exclusive ownership, nothing lost or
duplicated, admission by the rules and bounded waits. Each unit has a proof
harness that instantiates the unit, drives it from free inputs kept to the
port rules of its chapter and follows the property with a small model of its
own. The harness applies reset in the first clock only. A SymbiYosys job file
per unit (``formal/UNIT/UNIT.sby``) holds one task per group of properties.

The same properties are also written as concurrent assertions in the units'
bound checkers (``rtl/*/kgw_*_chk.sv``), so that they are checked at full size
in every unit and top-level test.

Running the proofs
------------------

You need SymbiYosys with Yosys's ``read_slang`` reader and the solvers
Bitwuzla and ABC. ``make formal`` runs every task of every unit and then the
unit testbenches of the proved units in the four-state simulator with their
checkers bound (``make properties``). Both parts always run, and the target
fails if either fails.

.. code-block:: sh

   make formal                  # every proof, then the assertions in simulation
   make -C formal frer          # the proofs of one unit
   make -C formal buf_mgr.admission
   make properties              # the assertions in simulation alone

A task passes only when SymbiYosys ends with ``DONE (PASS, rc=0)``. A failed
property, an undecided induction, a time-out, an elaboration error or a
missing tool all fail the task. Each task leaves its log in
``build/UNIT/formal/TASK.log`` and its work folder beside it, with a trace
(``engine_0/trace*.vcd``) for a failure. A cover task writes its witnesses
only as ``engine_0/trace*.yw``, because writing them as VCD took most of its
time (``buf_mgr.reach`` took 78 s with VCD and 15 s without). ``make
properties`` leaves one log per test in ``build/properties/`` and ends with a
line that counts the passed and failed tests. The simulator and its options
are set in ``tools/``.

``make formal`` runs 24 proof tasks. In a four-core run of the test command,
before the three winner tree tasks of CAN egress were added, the other 21
took 513 s of processor time together. The longest tasks
(``egress_sched.hold``, ``egress_sched.express`` and
``can_egress.backlog``) each take two minutes
or more of processor time, and their wall times depend strongly on the load
of the machine. Run alone on one shared core, ``make -C formal
can_egress.tree16`` took 514 s of wall time (228 s of processor time),
close to the job's time-out of 600 s, and ``make -C formal
can_egress.tree8`` took 81 s (36 s).

Sizes
-----

The buffer manager, FRER recovery and CAN egress take their sizes from a
package, not from parameters, and so does the time width of the egress
scheduler's hold tasks. Their job files therefore read a copy of the
package (``kgw_pkg`` or ``kgw_can_egress_pkg``) with a few sizes changed, written by ``formal/common/small_pkg.sh`` into the task's
work folder. The script stops the task if a size is not found as one plain
``localparam`` line, so a changed package cannot silently leave the full size
in place.

.. list-table:: Proof sizes
   :header-rows: 1

   * - Unit
     - Size in the proofs
     - Full size
   * - Cell fabric
     - 2 sources, 2 sinks, two-flit buffers, packets of at most 3 flits
     - 6 sources, 6 sinks
   * - Buffer manager
     - 16 cells, 3 accounts, 2 clients, reservations of 0 to 3 (the free
       list alone: 8 cells)
     - 2,048 cells, 264 accounts, 10 clients
   * - FRER recovery
     - 4 streams, 4 receive contexts, history of up to 32
     - 256 streams
   * - Egress scheduler (gate list and selection)
     - Gate list of 1 to 4 entries, frames in classes 0 and 1, a time
       increment of 3 ns
     - 256 entries per bank, 8 classes
   * - Egress scheduler (gate list, hold tasks)
     - Gate list of 1 to 3 entries of 16 to 63 ns, cycles of 16 to 64 ns,
       12-bit times, an increment of 3 or 4 ns
     - 256 entries per bank, 32-bit times
   * - CAN egress (one channel's queue)
     - Queue of 2 entries, IDs drawn from their three low bits
     - 32 entries, 6 channels
   * - CAN egress (one channel with its backlog)
     - Queue of 2 entries, 4 slots, 8 key entries and tree leaves, backlog
       count of 3 bits with a limit of 0 to 3, 8-bit times, a give-back
       margin of 8 ns, 4-bit cell handles, up to 4 frames of one or two
       cells on four IDs
     - 32 entries, 256 slots, 256 key entries, 8-bit count, 32-bit times,
       a margin of 256 ns, 11-bit handles, 6 channels
   * - CAN egress (winner tree)
     - 8 or 16 leaves, 8-bit times
     - 256 leaves, 32-bit times

In the buffer manager's copies the cell count width is one bit more than the
cell count needs (6 bits for 16 cells). Yosys's ``read_slang`` takes a
part-select of a signed vector as signed, so at the narrower width it reads a
shared pool of all 16 cells as negative and gives a threshold that the
simulator and the specification do not. With the extra bit the top bit of a
non-negative pool is always clear, so the difference cannot arise. The full
size has no such bit (12 bits for 2,048 cells), so the proofs say nothing
about how this reader takes an empty buffer there.

Proofs
------

.. list-table:: Proofs (``make -C formal``)
   :header-rows: 1

   * - Unit and task
     - Properties
     - Method
     - Result
   * - ``cell_fabric.ownership``
     - One packet per sink VC between head and tail, owner-only transfers,
       credits equal to the free buffer space, grant bound
     - Unbounded (PDR)
     - Proved
   * - ``cell_fabric.tracking``
     - A marked flit is held in exactly one place until it is popped once, at
       its own sink and VC, unchanged
     - Unbounded (k-induction, depth 8)
     - Proved
   * - ``cell_fabric.bound``
     - Grant bound (3 counted clocks)
     - Bounded, depth 16
     - No failure
   * - ``cell_fabric.reach``
     - The marked flit arrives, a credit reaches 0, a head waits the full
       bound
     - Cover, depth 24
     - All reached
   * - ``frer.once``
     - No sequence number passes twice on a stream short of a reset by table
       write, a timeout or a wrap of the sequence numbers; every verdict
       comes back to its context
     - Unbounded (k-induction, depth 6)
     - Proved
   * - ``frer.reach``
     - A pass of the stream just after the followed number, a discarded
       duplicate of the followed number, a second pass of it after a
       timeout
     - Cover, depth 40
     - All reached
   * - ``buf_mgr.free_list``
     - The free list never hands out a cell that is out, never pops from an
       empty cache, and holds every cell that is not out exactly once
     - Unbounded (k-induction, depth 4)
     - Proved
   * - ``buf_mgr.admission``
     - Every allocation is answered in its sixth clock to its own client, and
       granted exactly when the admission rules grant it
     - Bounded, depth 36
     - No failure
   * - ``buf_mgr.ownership``
     - No allocation hands out an allocated cell, and every cell that no
       client owns is held once by the free list
     - Bounded, depth 36
     - No failure
   * - ``buf_mgr.reach``
     - Every cell allocated, a shared grant beside a reservation, a refusal
       over the threshold
     - Cover, depth 48
     - All reached
   * - ``egress_sched.express``
     - No express frame starts whose wire time meets a time at which its
       class's gate is closed
     - Bounded, depth 12
     - No failure
   * - ``egress_sched.reach``
     - An express start under a finite close with a gate closed
     - Cover, depth 12
     - Reached
   * - ``egress_sched.hold``
     - ``hold_request`` rises exactly two clocks after the time reaches a
       set-and-hold entry's start less the hold advance, is high after
       every such event, and shows the latest event due in the first clock
       checked after a restart (advances of 6 ns or more)
     - Bounded, depth 16
     - No failure
   * - ``egress_sched.hold_short``
     - The same with advances under 6 ns
     - Bounded, depth 16
     - No failure
   * - ``egress_sched.hold_reach``
     - A checked rise on a hold event, a checked fall on a release event,
       and a first level checked after a restart both high and low
     - Cover, depth 16
     - Both reached
   * - ``can_egress.order``
     - A later frame of a key is never offered while an earlier one is
       queued, and an entry is never given back ahead of a later frame of
       its key
     - Bounded, depth 20
     - No failure
   * - ``can_egress.offer``
     - With the controller idle and the channel enabled, a due entry is
       offered in the same clock, or a frame no later in ID order is
     - Bounded, depth 18
     - No failure
   * - ``can_egress.giveback``
     - A give-back takes an entry that is not due, launches more than the
       give-back margin after the count and strictly after the backlog's
       first frame, and is neither offered to nor held by the controller
     - Bounded, depth 20
     - No failure
   * - ``can_egress.reach``
     - The later frame offered after the earlier is done, a give-back, a
       frame with data done
     - Cover, depth 24
     - All reached
   * - ``can_egress.backlog``
     - On one channel with its backlog: every frame taken leaves once, by a
       release after its done status or by a counted drop, and the channel
       holds exactly the frames not yet left; a frame of a key is never
       offered or released while an earlier frame of its key with no later
       launch waits; a frame joins only below the backlog limit, every drop
       is a frame for the backlog at the limit, the backlog count never
       exceeds the limit, and a give-back leaves it unchanged; between
       backlog jobs the slots in use equal the backlog's frames, and keys
       are held exactly while frames are
     - Bounded, depth 27
     - No failure
   * - ``can_egress.backlog_reach``
     - A frame that joined the backlog enters the queue again, a give-back
       with the backlog at its limit, a drop at the limit
     - Cover, depth 32
     - All reached
   * - ``can_egress.tree8``
     - A winner tree of 8 leaves, settled, offers as its root the earliest
       active leaf (the lowest leaf on a tie) and holds in every node the
       winner of its two children. A taken root is not offered again until
       the walk of its leaf ends.
     - Unbounded (k-induction, depth 12)
     - Proved
   * - ``can_egress.tree16``
     - The same with 16 leaves
     - Unbounded (k-induction, depth 9)
     - Proved
   * - ``can_egress.tree_reach``
     - A root that ties with another of at least three active leaves, a
       root after a take, the last leaf as the root
     - Cover, depth 24
     - All reached

FRER recovery
~~~~~~~~~~~~~

The harness picks one stream and one sequence number freely in the first
clock. It keeps the stream's enable and timeout from the accepted stream
table writes, and counts, from the pass of the number, the passes of the
stream and the ticks of the monotonic time. A second pass of the number is a
failure unless a table write came between, the timeout could have expired
(as many ticks as ``TIMEOUT`` went by), or 2,047 passes came between, which
is fewer than a sequence wrap needs with a history of 32. The contexts, the
stream table, the register port and the statistics port are all free, so
requests of one stream meet in every order and in adjacent clocks, and meet
walker visits, state reads and table writes. Monotonic time may advance by
any amount below half its range in a clock.

The induction rests on checked invariants: the requests in each pipeline
stage match the harness's delayed copies, every stage that a later request
may read holds the newest state of the stream, and the stored state of the
followed stream agrees with the harness (enable, timeout, no take-any, the
number in the history or behind it, the stamp no older than the pass).

Buffer manager
~~~~~~~~~~~~~~

``buf_mgr.free_list`` drives the free list alone. A cell is popped only while
the count that the account pipeline keeps is above zero (a free reaches that
count four clocks after it reaches the list), and a cell is pushed only while
it is out and the list had room in the clock before, as the unit does. The
induction rests on checked invariants: the pointers and counts of the ring
and both caches agree, the cells in the list and the cells out add up to the
cell count, that count is never exceeded by the cells out and the recent
frees together, and once allocation has started a ring that holds cells keeps
at least three cells in or on their way to the cache.

The other tasks drive the whole unit with two clients that allocate on any
account, free only cells they own and never free one cell twice. The table
port writes reservations of 0 to 3, so the sum stays below the limit, and
``ALPHA_SHIFT`` is written only with no allocation requested or accepted in
the six clocks before. The cell and link ports are idle, because they take no
part in admission or ownership. The admission model decides every allocation
in the clock of its handshake from its own counts of reserved and shared
usage per account, the free cells, the reservations and ``ALPHA_SHIFT``, and
compares the answer six clocks later.

A bounded task checks every state within its depth from reset. At 16 cells
the first allocation is accepted in clock 23 at the earliest and answered in
clock 29, so a depth of 36 checks every request sequence of the first eight
clocks of traffic together with its answers. These tasks have no induction.
PDR gives no result within 17 minutes for admission and within 5 minutes for
ownership, and an induction would need the relation between the account
pipeline's counters and the model written out as invariants. Ownership of
the free list itself is proved without bound, under the counting rule that
the admission task checks to its depth.

Egress scheduler
~~~~~~~~~~~~~~~~

The harness drives the gate list and the selection of one port, without
the queues, the timer and the registers. It writes a gate list of one to
four entries into the operating bank in its first clocks and restarts the
schedule in the clock after reset, as the timer does after a long time step,
with a cycle start up to one cycle time before the present time. The cycle
time (125 us to 4 ms), the intervals (32 to 1,023 ns), the gates, the
operations, the advances and the class configuration are free and fixed from
the first clock. Each advance is shorter than the entry before its entry,
less 16 ns, as the chapter requires. Time advances by 3 ns a clock with no
step and no configuration change. Classes 0 and 1 receive frames with free
descriptors and wire times of 84 to 16,384 ns, each fresh from its fourth
clock as the staging stage delivers them. The engines, the drop engine and
the statistics port are free.

The property takes the schedule from the written entries, not from the
unit. At every express start it requires that the frame, from the present
time to the present time plus its wire time, meets no entry that closes its
class, in the cycle of the restart and the next. A frame that starts while
its gate is already closed, but still shown open, fails the check as well.

The gate RAM is modelled in ``formal/egress_sched/kgw_ram_1r1w_small.sv``
by the 16 words that the harness writes and the walk reads (entries 0 to 7
of each bank). The RAM wrapper and its macros are not part of the proof.

At depth 12 the restart is in clock 1, the first entry reaches the
lookahead in clock 4 and an express frame can start from clock 8 on, so
the check covers the first starts after a restart, about 12 ns of time. It
says nothing about a cycle end, a configuration change or a time step. A
depth of 14 takes just over 4 minutes.

The hold request has a harness of its own
(``kgw_egress_sched_hold_formal``), cut to what the rule needs: the gate
list alone, with every gate open and no swap, step or table read. The job
file reads a copy of ``kgw_pkg`` with 12-bit times, so the wrap-safe
compares cover differences of up to 2,047 ns, and ``pick_now`` is free, so
the time wraps within the proof. The harness writes one to three entries
into bank 0, with intervals of 16 to 63 ns and the operations free, and
restarts the schedule in the clock after reset at a cycle start up to one
cycle before the present time. The cycle time is 16 to 64 ns, far below
the chapter's minimum of 125 us, so that a cycle end can fall within the
depth. Every entry
that runs lasts 16 ns or more (the chapter's limit on the walk is about
10 ns per entry), and each advance is shorter than the entry before its
entry, less 16 ns. ``hold`` takes advances of 6 to 63 ns and ``hold_short``
advances under 6 ns. The time advances by a free 3 or 4 ns each clock, as it
does at the reset increment with a fraction.

The gate RAM of this task is modelled in
``formal/egress_sched/kgw_ram_1r1w_hold.sv`` by the first four words of
bank 0, each holding only the operation and the six low interval bits. The
harness writes nothing else, so every read returns the word as written.

The harness follows the cycle that holds the time of three clocks back and
takes the hold and release events of that cycle and the next from the
written entries. A rise of ``hold_request`` must come exactly in the second
clock after the first clock whose time reached a set-and-hold entry's start
less the hold advance, and such an event must leave it high unless a release
event falls in the same clock. The check starts in the second clock after
the outputs first follow the walk, because the first update after a restart
shows the hold level of the entries passed. In that first clock checked,
``hold_request`` must show the level of the latest event reached, taken over
the events of the previous cycle, the restarted cycle and the next. The
harness gives the gate list the operation of the last hold or release entry
that runs, as the class window walk does in the unit. The cover task
``hold_reach`` shows a checked rise on a hold event, a checked fall on a
release event and a first level checked after the restart both high and
low, all first in step 10.

Both tasks are bounded at depth 16, so they check steps 10 to 15 at least,
about 18 to 24 ns of time after the outputs follow the restart. That covers
the hold and release events of the first one or two entries after a
restart, with the time wrapping or not, but not one whole cycle of every
schedule. The proof time grows by about 50 s per step from step 13 on, so a
whole cycle of 64 ns (about 37 steps) is out of reach. An unbounded proof
by PDR (``abc pdr``) on this harness, then with increments of 1 to 4 ns and
cycles up to 255 ns, gave no result in 600 s, and a bounded check with
``abc bmc3`` took 87 s for step 15 alone, against 49 s with Bitwuzla.

CAN egress
~~~~~~~~~~

The sizes of CAN egress are package constants, so the proof drives
one channel's queue (``kgw_can_egress_queue``) with a queue of 2 entries,
written into a copy of the package by ``formal/common/small_pkg.sh``. The
harness plays the channel's side of the queue ports by the rules of the
chapter:

* One operation at a time runs through four stages. An arrival or a refill
  probes its key in the first stage, and its launch time in the second, and
  enters the queue in the fourth with the merged launch time, unless it goes
  to the backlog. A frame enters the queue only while it is not full.
* A removal starts as soon as one is pending with no operation in flight.
* A give-back starts only with no operation in flight, no removal pending,
  a full queue, a victim offered and no operation applied in the clock
  before. The launch time of the backlog's first frame and whether there
  is one are free.
* Time advances by less than 2^16 ns a clock and never steps. The
  look-ahead count is at least the give-back margin, and less than 2^16 ns
  more, ahead of the count of the next clock. Launch times lie within
  2^30 ns of the time of their entry into the queue. IDs are drawn from
  their three low bits, as base or extended frames.
* The controller's ready, statuses and tags, the buffer reads and the
  release port are free. ``operational`` stays high once it has risen, and
  the channel enable is free.

Two frames of one key are followed, marked by their ESI and BRS bits, which
the queue carries without looking at them: the first queued frame with ESI
set and BRS clear, and a later one with both set. The harness follows the
handover from the ports (offered, accepted, last beat, status with the
sitting tag) to learn when each marked frame is done or given back. An
entry stays due from its launch until it leaves the queue, however long it
waits, and the harness keeps the marked frames' due flags in the same way.

The give-back task changes the launch time of the backlog's first frame
only through a clock without a first frame, as the backlog does, because
the queue compares its candidate with it a clock ahead. It checks every
entry given back against the time of the clock before, the give-back margin
from the count, and the backlog's first frame, and the two marked frames
against the controller side. An entry is offered only while it is due, and
due stays set, so an entry with the controller is always due and the
not-due rule already keeps it from being given back. The deliberate bug
that leaves the chosen flag out therefore changes no give-back, by this
argument, and the task does not catch it.

A depth of 20 lets the harness fill the queue and then give back, remove or
re-enter entries (each operation takes five clocks), which is about four
operations after reset. The queue harness alone proves the order across the
backlog only for the queue's side of it, so a frame given back is never
ahead of a later frame of its key still queued. The depth is set by the run
time. In the offer task the step from depth 19 to depth 20 doubles the time,
to 155 s, and with a queue of 3 entries an induction of the order task by PDR
gives no result in 10 minutes.

Channel with its backlog
^^^^^^^^^^^^^^^^^^^^^^^^

The tasks ``backlog`` and ``backlog_reach`` drive one whole channel
(``kgw_can_egress_channel``, with its queue, key table, winner tree and
slot stores) from the harness
``formal/can_egress/kgw_can_egress_channel_formal.sv``. The job file writes
copies of both packages with the sizes of the table above. Some sizes cannot
be reduced:

* The key stays 30 bits and a frame keeps room for three cells, because
  ``id_key`` and the cell selects are written for those widths.
* The winner tree needs at least 8 leaves, so the key table keeps 8
  entries, and the tree has a leaf for each.
* One channel is instantiated directly, so the channel count does not enter.

The harness plays the unit around the channel:

* Frames are numbered 1 to 4 in arrival order. The number is placed in the
  unused upper bits of a base ID and is the handle of the frame's first
  cell, and a second cell takes the handle 8 above. The key (IDs 0x000,
  0x002, 0x020 and 0x022), the DLC (0 or 1), the cell count and the arrival
  are free. The launch time is the count less 4 ns plus a free multiple of
  16 ns up to 112 ns, so frames arrive late, due or up to 108 clocks early.
* The count starts at 0 and advances by 1 ns a clock, and the look-ahead
  count is the count of the next clock plus the margin.
* The buffer takes a payload read when a free input allows, one a clock,
  and answers in order one to three clocks later. Drops and releases are
  acknowledged freely. The backlog reads no cell and uses no link.
* The controller's ready, statuses, tags and done bits are free, so statuses
  with stale or wrong tags and aborts all occur. ``operational`` stays high
  once it has risen, the channel enable is free, and the backlog limit is
  free from 0 to 3 and fixed.
* Registers without reset start at zero (``setundef -init -zero`` after
  ``prep``), because with free start values the proof runs about twice as
  slowly. The proof therefore says nothing about a register without reset
  that the channel reads before it writes it, and the RAMs of the key
  chains, slots and tree start at zero rather than from unknown contents.

The harness follows each frame from its table: taken, dropped (in the clock
of ``event_queue_full``, by the frame being applied), done (in the clock of
``event_frame_out``, by the frame whose header beat was taken last) and
left (when its release or drop is acknowledged). It counts the frames taken
and not yet left and compares them with those the channel holds: the
queued entries, the backlog count, the entry given back while its exchange
is open, the operations in flight and a release or drop still waiting. A
frame counts as waiting until its done status or its drop. The order
property compares arrival numbers and the launch times the frames arrived
with.

Up to four frames arrive within the depth. A new key's join runs through the
four stages, the key table's lookup and the tree's walk. The cover task
reaches a drop at the limit in step 16, a give-back with the backlog at its
limit in step 25, and a frame that joined the backlog entering the queue
again in step 28. ``can_egress.backlog`` runs to depth 27, so it checks the
clock that starts a give-back and the two after it, but not the refill that
ends the exchange or the order of a frame that comes back from the backlog,
which lie beyond it. Each step from step 25 on about doubles the time. At
depth 27 ``can_egress.backlog`` took 275 s of processor time on a shared
machine, and ``can_egress.backlog_reach`` 148 s.

Winner tree
^^^^^^^^^^^

The tasks ``tree8`` and ``tree16`` drive one winner tree
(``kgw_can_egress_tree``) alone from the harness
``formal/can_egress/kgw_can_egress_tree_formal.sv``, with 8 and 16 leaves
and a copy of ``kgw_pkg`` with 8-bit times. The harness applies reset in the
first clock and at any later clock it chooses. The tree's three RAMs start
from any contents, because their words are not reset and the job file sets
no initial value. An update is made only while the tree is ready for one,
and a root is taken only while it is offered. Every active leaf's value
lies at or after a free base and less than half the time range past it,
which the wrap-safe compare needs and the launch times of one channel
meet.

The harness reads the heap from the RAMs and works out the earliest active
leaf itself. The checks that each node holds the winner of its children and
that the harness's record of a taken root agrees with the tree's registers
are what make the induction hold.

Assertions in simulation
------------------------

.. list-table:: Concurrent assertions of the proved properties
   :header-rows: 1

   * - Checker
     - Assertion
     - Property
   * - ``kgw_frer_chk``
     - ``a_pass_once``
     - A tagged frame of an enabled stream passes with no number among the
       last 64 passes of its stream since the stream's last table write,
       unless the timeout could have expired since that pass
   * - ``kgw_buf_mgr_chk``
     - ``a_alloc_owned``, ``a_free_unowned``
     - No allocation of an owned cell, no free of a free cell
   * - ``kgw_buf_mgr_chk``
     - ``a_free_list_exact``
     - Every cell that no client owns is held exactly once by the free list
       (ring, caches, the read in flight, the free and the answer in flight)
   * - ``kgw_buf_mgr_chk``
     - ``a_admission``
     - Every allocation answer follows the admission rules, judged from the
       accounts as they stood when the allocation was accepted, with either
       value of ``ALPHA_SHIFT`` for an allocation accepted in the five clocks
       before a write of it
   * - ``kgw_egress_sched_chk``
     - ``a_express_close``
     - When a class's gate state falls, the last express frame of the class
       ends no later than the time of two clocks before, where the close lies
       at the latest (a time step rests the check for three clocks)
   * - ``kgw_egress_sched_chk``
     - ``a_hold_advance``
     - When a set-and-hold entry comes into force after a rise of
       ``hold_request``, the two lie the operating or the admin hold advance
       apart, within the times of the clocks that showed them (each advance
       of the walk starts an entry, and after a time step or a restart the
       check rests until the gate list has caught up)
   * - ``kgw_can_egress_chk``
     - ``a_same_key_order``
     - A chosen entry has no entry of its key ahead of it in the queue that
       is not retired
   * - ``kgw_can_egress_chk``
     - ``a_giveback_last``
     - An entry given back has no later entry of its key in the queue that
       is not retired
   * - ``kgw_can_egress_chk``
     - ``a_giveback_one``, ``a_giveback_not_due``, ``a_giveback_idle``,
       ``a_giveback_not_near``, ``a_giveback_after_root``,
       ``a_giveback_latest``
     - A give-back takes one queued entry that is not retired, not due, not
       within the give-back margin of its launch and not offered to or held
       by the controller, whose launch time is strictly after that of the
       backlog's first frame, and that no other such entry, last of its key,
       passes in launch time or, at an equal launch, in key
   * - ``kgw_can_egress_chk``
     - ``a_offer_due``
     - With the unit operational, the channel enabled and the handover
       idle, any eligible entry means a header beat is offered in that clock
       with the lowest eligible key
   * - ``kgw_can_egress_channel_chk``
     - ``a_frame_fresh``, ``a_release_once``, ``a_drop_once``,
       ``a_frames_counted``
     - Each frame, known by its first cell, is taken while no frame holds
       that cell and leaves once, by a release or by a drop that was
       counted, and the channel holds exactly the frames taken and not yet
       left (queue, backlog, the entry given back in an open exchange,
       operations in flight, and a waiting release or drop)
   * - ``kgw_can_egress_channel_chk``
     - ``a_key_order_backlog``
     - No frame is released while an earlier frame of its key, whose launch
       time at arrival was no later, is held and not dropped
   * - ``kgw_can_egress_channel_chk``
     - ``a_join_limit``, ``a_drop_limit``, ``a_backlog_rise``,
       ``a_backlog_limit``
     - A frame joins the backlog only below its limit, every
       ``event_queue_full`` is a frame for the backlog at the limit, the
       backlog count rises only to at most the limit of the clock before,
       and it exceeds the limit only after the limit was lowered below it and
       without rising since
   * - ``kgw_can_egress_channel_chk``
     - ``a_slots_counted``, ``a_keys_counted``, ``a_chain_order``,
       ``a_refill_room``, ``a_giveback_full``
     - Between backlog jobs the slots in use equal the backlog's frames and
       its keys are no more than its frames and held exactly while frames
       are, a chain's next frame launches no earlier than the first, a
       refill finds a free queue entry and an exchange a full queue

``kgw_can_egress_channel_chk`` is bound into every channel. It keeps, per
first cell, the key, the launch time and the arrival number of each frame
taken, and searches all 2,048 cells for an earlier frame of the key only in
a clock that releases a frame.

``make properties`` runs every test of ``tests.txt`` of the FRER, buffer
manager, egress scheduler and CAN egress testbenches in the four-state
simulator. It skips a test marked as a known issue and names it. The cell fabric's
checker runs in every test that contains the fabric, and its chapter lists
what it checks.

Deliberate test bugs
--------------------

Each new property was shown to fail on a copy of the RTL with one of the
deliberate test bugs below. The copies were made outside the repository, and
no switch in the product selects them. For the FRER bugs the proof ran as a
bounded check of depth 16 without its induction invariants, so that the
property itself, not an invariant, is what fails. In the unmodified proof the
same bugs break the induction, which also fails the task.

.. list-table:: Deliberate test bugs and the checks that caught them
   :header-rows: 1

   * - File and change
     - Check
     - Result
   * - ``kgw_frer.sv``: the compute stage is never forwarded
     - ``frer.once``; ``a_pass_once`` in ``pairs``
     - Second pass at step 10; assertion fired
   * - ``kgw_frer.sv``: the retired result is never forwarded
     - ``frer.once``; ``a_pass_once`` in ``pairs`` and ``murphi_cex``
     - Second pass at step 12; assertion fired
   * - ``kgw_buf_mgr_free_list.sv``: the bypass writes the cache at the
       ring data's place
     - ``buf_mgr.free_list`` (bounded, depth 24); ``buf_mgr.ownership``;
       ``a_free_list_exact`` in ``sustained_rate``
     - Cell held twice or never at step 17 and step 33; assertion fired
   * - ``kgw_buf_mgr_account.sv``: a shared cell is granted at the threshold
       (``<=`` for ``<``)
     - ``buf_mgr.admission`` (depth 30); ``a_admission`` in ``threshold``
     - Wrong answer at step 29; assertion fired
   * - ``kgw_egress_sched_select.sv``: the deadline leaves out the wire time
     - ``a_express_close`` in ``window_boundary``
     - Assertion fired
   * - ``kgw_egress_sched_gate_list.sv``: the hold event 20 ns early
     - ``a_hold_advance`` in ``hold``
     - Assertion fired
   * - ``kgw_egress_sched_gate_list.sv``: both hold events one time
       increment early (``- 32'd3`` on ``admin_hold_event`` and
       ``oper_hold_event``)
     - ``a_hold_advance`` in ``hold_first_list``, ``hold`` and
       ``restart_hold``
     - Assertion fired in each
   * - ``kgw_egress_sched_select.sv``: the deadline leaves out the wire time
     - ``egress_sched.express``
     - Frame into a closed gate at step 8
   * - ``kgw_egress_sched_gate_list.sv``: the operating hold event 1 ns late
       (``+ 32'd1`` on ``oper_hold_event``)
     - ``egress_sched.hold``
     - Hold low after a hold event at step 10
   * - ``kgw_egress_sched_gate_list.sv``: hold follows the outputs only, not
       through an advance (``hold_follow = outputs_follow``)
     - ``egress_sched.hold_short``
     - Hold low after a hold event at step 10
   * - ``kgw_egress_sched_gate_list.sv``: a rebuild leaves ``hold_level`` as
       it was (the start from the last event of the previous cycle left out)
     - ``egress_sched.hold``
     - Wrong level in the first clock checked, at step 10
   * - ``kgw_can_egress_queue.sv``: a new entry is placed ahead of the
       entries of its key (``<`` for ``<=`` in the probe compare)
     - ``can_egress.order``; ``a_same_key_order`` in ``idle_latency``,
       ``random`` (seeds 10, 11)
     - Later frame offered at step 11; assertion fired
   * - ``kgw_can_egress_queue.sv``: a give-back candidate is not checked
       against the earliest list's launch time
     - ``can_egress.giveback``; ``a_giveback_after_earliest`` in
       ``same_id_order``, ``backlog_limit``, ``random`` (seed 11),
       ``burst_123``, ``burst_123_abort``, ``same_id_forward``
     - Entry launching no later than the earliest list given back at step
       12; assertion fired
   * - ``kgw_can_egress_queue.sv``: a due entry may be given back (the due
       flag left out of the candidate and victim terms)
     - ``can_egress.giveback``
     - Due entry given back at step 12
   * - ``kgw_can_egress_queue.sv``: an entry with the controller may be
       given back (the chosen flag left out of both terms)
     - ``can_egress.giveback``
     - Not caught at depth 20, see below
   * - ``kgw_can_egress_queue.sv``: the last eligible entry is chosen
       instead of the first
     - ``can_egress.offer``; ``a_offer_due`` in ``burst_123``,
       ``burst_123_abort``, ``random`` (seeds 10, 11) and five other tests
     - Later key offered at step 11; assertion fired

The channel task was shown to fail on a copy of the RTL with each of the
deliberate test bugs below, one for each group of its properties. Unit tests
were run on the same copies with the channel checker bound. The second bug
passed all of them, because no unit test lets a frame of a key arrive while
an earlier frame of that key waits in the backlog and the queue has room.

.. list-table:: Deliberate test bugs of the channel task
   :header-rows: 1

   * - File and change
     - Check
     - Result
   * - ``kgw_can_egress_channel.sv``: a give-back starts no operation, so
       the entry taken from the queue never reaches the backlog
       (``giveback_go`` left out of ``s1_valid_q``)
     - ``can_egress.backlog``; ``a_frames_counted`` in ``case5``
     - Frame count differs at step 20; assertion fired
   * - ``kgw_can_egress_channel.sv``: an arrival enters the queue while the
       backlog holds frames (the ``backlog_count`` term left out of
       ``to_backlog``)
     - ``can_egress.backlog``; all 19 unit tests
     - Later frame of a key offered at step 20; every unit test passed
   * - ``kgw_can_egress_backlog.sv``: a join is accepted with the backlog at
       its limit (``<=`` for ``<`` in ``join_accept``)
     - ``can_egress.backlog``; ``a_join_limit_full`` in ``backlog_limit``
       and ``giveback_limit``, in Verilator
     - Join accepted at the limit at step 13; assertion fired
   * - ``kgw_can_egress_backlog.sv``: a give-back counts at once and its
       refill lowers the count (the exchange never opened)
     - ``can_egress.backlog``; ``a_backlog_rise`` in ``giveback_limit``, in
       Verilator
     - Count over the limit at step 24 (the same copy passed at depth 24);
       assertion fired

Limits
------

* The proofs hold at the sizes above only. The assertions in simulation check
  the same properties at full size, but only on the stimulus of the tests.
* The egress scheduler's express rule is checked for 12 clocks after a
  restart only, with at most four entries, a 3 ns increment and no
  configuration change or time step. Its hold timing is checked for steps
  10 to 15 after a restart, with at most three entries, cycles of at most
  64 ns and no swap or time step, so the events of a whole cycle and of a
  swap are not covered. In simulation it is checked by ``a_hold_advance``,
  which misses an error smaller than one time increment and checks only a
  set-and-hold entry that follows a rise, not one that comes with
  ``hold_request`` still low.
* The CAN egress proofs cover one channel's queue with 2 entries for 20 and
  18 clocks, and one channel with its backlog, at the sizes above, for 27
  clocks (32 in its cover task). The intake, the six channels, the 32-entry
  queue and the eight lists are checked only by the assertions and the unit testbench. In the
  channel proof no frame that passed through the backlog is offered within
  the depth, so the order of such a frame against the frames it passed is
  checked only in simulation (``a_key_order_backlog``).
* ``can_egress.backlog`` checks that the backlog count never exceeds
  ``BACKLOG_LIMIT``, and ``can_egress.backlog_reach`` reaches a give-back
  applied with the backlog at its limit. The refill that completes such an
  exchange lies beyond the depth, so the count in it is checked only in
  simulation (``a_backlog_rise``, ``a_backlog_limit`` and
  ``a_frames_counted``, in ``giveback_limit`` among others). The limit is
  fixed in the harness, so a lowered limit is also checked only in
  simulation.
* Launch times in the CAN egress proofs lie within 2^30 ns of the time a
  frame enters the queue. A frame that arrives later than that past its
  launch is not covered.
* The FRER harness accepts a repeat once as many ticks as ``TIMEOUT`` went by
  since the first pass, without checking that a timeout reset really came.
