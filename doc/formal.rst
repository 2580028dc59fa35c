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
(``engine_0/trace*.vcd``) for a failure. ``make properties`` leaves one log
per test in ``build/properties/`` and ends with a line that counts the passed
and failed tests. The simulator and its options are set in ``tools/``.

On three cores, ``make formal`` took 7 minutes 54 seconds: the ten proof
tasks one after the other, then the 55 tests of ``make properties`` (1 minute
43 seconds when run alone). The longest tasks were ``cell_fabric.ownership``
(96 s), ``buf_mgr.reach`` (87 s, most of it writing the traces) and
``frer.once`` (66 s).

Sizes
-----

The buffer manager and FRER recovery take their sizes from the package, not
from parameters. Their job files therefore read a copy of ``kgw_pkg`` with a
few sizes changed, written by ``formal/common/small_pkg.sh`` into the task's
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
clocks of traffic together with its answers. An induction for these
tasks was not found: PDR gave no result within 17 minutes for admission and
within 5 minutes for ownership, and the relation between the account
pipeline's counters and the model would have to be written out as invariants.
Ownership is still covered without bound for the free list itself, under the
counting rule that the admission task checks to its depth.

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
       apart, within the times of the clocks that showed them (after a time
       step or a restart the check rests until the gate list has caught up)

``make properties`` runs every test of ``tests.txt`` of the FRER, buffer
manager and egress scheduler testbenches in the four-state simulator. It
skips a test marked as a known issue and names it. The cell fabric's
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

Limits
------

* The proofs hold at the sizes above only. The assertions in simulation check
  the same properties at full size, but only on the stimulus of the tests.
* The egress scheduler and CAN egress have no proofs yet. The egress
  scheduler's two properties are checked in simulation only, by the
  assertions above, which miss an error smaller than one time increment, and
  ``a_hold_advance`` checks only a set-and-hold entry that follows a rise,
  not one that comes with ``hold_request`` still low. The same-ID order and
  offer bound of CAN egress are checked only by its unit testbench against
  its model.
* The FRER harness accepts a repeat once as many ticks as ``TIMEOUT`` went by
  since the first pass, without checking that a timeout reset really came.
