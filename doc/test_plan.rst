Top-level test plan
===================

The top-level testbench in ``dv/top`` drives every port of ``kgw_top`` with
behavioural models of the CAN buses, the Ethernet links, the host and the
register port, and it predicts what the block sends with reference models
written from the Interface specification. Each test is a task in
``dv/top/tests`` that sets the block up, makes its traffic and ends in the
testbench's common finish. There the testbench adds up every error that the
checkers, models and the test itself have counted. A test passes only when
that total is zero, and the finish then prints ``TEST PASSED``. The test
runner also fails a log that holds a line with ``ERROR``, which the checks
below print as they fail.

Running the tests
-----------------

You run every top-level test with its seed from ``dv/top/tests.txt``:

.. code-block:: sh

   python3 dv/run_tests.py --coverage --only top/

A line of ``tests.txt`` that ends in ``known:`` and a reason names a test
that is expected to fail until the reason is resolved. It runs like any
other test and is reported as a known issue instead of failing the run.

Checks that fail a test
-----------------------

Every check in this table is an error in every test that runs the model or
checker it belongs to.

.. list-table:: Checkers and models
   :header-rows: 1

   * - Checker or model
     - What it checks
   * - Scoreboard, transmit path
     - Every container on an express interface byte for byte against the
       packer model, the slot it belongs to (the next one due for its
       stream, inside its port mask, never twice), its gate window, its
       guard band, the 8-clock offer rule of the Egress scheduler chapter
       (section Transmit) and that it is not offered before its container
       time (section Selection). A record handed over at or before its
       slot's container time less the packing lead must be in that slot's
       container whenever the selection has room for it (Slot calendar and
       packer, Calendars and cycle counters). ``check_slots_until`` also
       requires every slot due before a deadline to have been seen on every
       port of its stream. A step no longer than the cycle time drops
       nothing (Egress scheduler, Time steps), so a container queued across
       it is checked like any other, and one whose time a forward step
       passed is checked against the opening it waits for. A slot that
       fires late at such a step is held to the 8-clock rule from 3 us
       after the step, the latest time its copy can reach the egress, when
       its gate is already open then. A copy of a slot fired before a step
       that restarts the schedule must never be offered unless it started
       before the step's clock. The scoreboard counts each such copy as
       dropped, and ``check_counters`` compares the count with the port's
       ``DROP_TIME_STEP`` counter. A container offered after the window
       that holds its container time is an error when the express
       interface stood idle in that window for more than 8 clocks while the
       frame could still have ended before the close.
   * - Receive model (``rx_model.sv``)
     - Every container the ports pass or discard, the FRER verdicts, the
       stream filters and meters, and every CAN egress handover with its
       beats, tag, ID order, launch and the bound on its offer time. The
       model places each frame in the queue or in its key's backlog chain
       by the CAN egress chapter (Backlog, Refill and exchange), drops a
       frame only at the backlog limit, and bounds each refill and exchange
       by the clock figures given there and under Limits. Where the chapter
       leaves the order of equal launch times free, the frames of that
       launch time form a pool that holds a known number of queue entries,
       and the model accepts any of them. A channel that stays idle while a
       frame or a pool's entry is surely queued and due is an error. A
       stimulus whose outcome the specification leaves open counts as an
       error too, because the test then checks nothing.
   * - Host model (``ref_host.sv``)
     - Every host frame copy at each port with its class and interface,
       every frame and report on ``host_out``, and the drop counters.
   * - Ethernet port models (``mac_link.sv``)
     - The AXI-Stream rules of the transmit interfaces and the reassembly of
       preemptable fragments.
   * - CAN controllers (``can_bus.sv``)
     - The transmit handover rules, the frames built from it, and that no
       frame is lost in the controller's receive FIFO. The block holds
       ``can_rx_ready`` high whenever it is operational (CAN ingress
       chapter), so a full FIFO means the block did not take its frames.
   * - Register port (``host_bfm.sv``)
     - Every ``PSLVERR`` that the test did not ask for, and ``pready`` held
       low past its time-out.
   * - Bound checkers (``*_chk.sv``)
     - The concurrent assertions of every unit, which stop the simulator
       with an error.
   * - Testbench
     - The test's own checks, the counter and register comparisons of the
       wrap-up tasks, and the cycle watchdog.

The receive model's errors are folded in by the receive wrap-up. A test that
ends without it still fails on them, because the finish adds the errors of a
receive model that is still active.

Counts that stay informational
------------------------------

The scoreboard and the models keep further counts. The ones below fail no
test by themselves, for the reason given. Where a count is a prediction, the
test compares it with the block's own counter or register, and that
comparison is the check.

.. list-table:: Informational counts
   :header-rows: 1

   * - Count
     - Kept by
     - Reason
   * - ``ambiguous_taken``, records placed by the container
     - Scoreboard
     - A record handed over after its slot's container time less the
       packing lead, and no later than 3 us after the slot fires, may or may
       not be taken, and both are correct. A record handed over after that
       window must not be taken. ``queue_race`` requires some, to show that
       its case was reached.
   * - ``certain_taken``
     - Scoreboard
     - Records that were due by their slot's container time less the packing
       lead. Each one that the model takes and the container lacks is an
       error of the transmit path check.
   * - ``frames_accepted``, ``frames_dropped``, ``records_seen``,
       ``containers_seen``, ``empty_seen``
     - Scoreboard
     - Volume of the test. The drops are predicted per reason and compared
       with the statistics counters where a test reads them.
   * - ``latency_max_ns``, ``container_latency_max_ns``,
       ``offer_clocks_max``, ``offer_clocks_max_shared``
     - Scoreboard
     - Worst cases for the log, from the handover of a frame's last beat to
       the offer of its container and to its container time. The 8-clock
       bound itself is checked at every offer, and ``isolation`` checks its
       conforming streams against one cycle plus the packing lead.
   * - ``review_*``
     - Scoreboard, receive model
     - Cases of the design review, which feed the cover points of
       ``review_cover``.
   * - ``stale_dropped``, ``stale_started``, ``stale_offered``
     - Scoreboard
     - Copies of slots fired before a restart, settled as dropped, as
       started before the step, or as offered against the drop. Each offer
       against the drop is already an error, and the drops are compared
       with the counters.
   * - ``late_offered_early``
     - Scoreboard
     - Copies of slots fired late at a forward step that were offered
       before the latest time they can have reached the egress. The
       8-clock rule runs from that time, so an earlier offer meets it.
   * - ``steps`` of the time output
     - Time tracker
     - Every step comes from a register write of the test, and the tests
       that step the time check the step they made.
   * - ``containers_passed``, ``containers_discarded``,
       ``copies_queued``, ``copies_refused``, ``late_count``,
       ``tx_queue_full``, ``aborts_seen``, ``backlog_entered``,
       ``given_back``
     - Receive model
     - Predictions. The receive wrap-up compares them with the statistics
       counters and the unpacker and CAN egress registers.
   * - ``pools_formed``
     - Receive model
     - Launch times at which the backlog may give queue entries to any of
       several keys. The ID order and idle channel checks cover their frames.
   * - ``unmapped``
     - Receive model
     - Events that name no counter of the statistics map. Compared with
       ``UNMAPPED_EVENTS`` in ``can_late_launch``, the only test that makes
       launch-range drops.
   * - Late offers of ``acceptance``
     - Receive model
     - Each late offer is already an error when it is made. The count
       summarizes them for the acceptance tests.
   * - ``frer_verdicts``
     - Receive model
     - The verdicts follow from the losses and duplicates the test makes.
       The counters of each verdict are compared at the wrap-up.
   * - ``rx_discarded``
     - Testbench
     - The first message on each receive interface after a reset is
       discarded by rule.
   * - ``lost``, ``outage_lost``, ``duplicated``, ``errored``
     - Link models
     - Faults that the link model injects as stimulus.
   * - ``error_frames``, ``collisions``, ``statuses_aborted``
     - CAN buses and controllers
     - Bus events and aborts made by the stimulus or asked for by the
       block, whose handling the receive model checks.
   * - ``frames_cut_by_reset``, ``host_out_cut``
     - CAN controllers, host
     - A reset of the block may cut a frame in progress. ``host_reset``
       requires exactly two cut messages and ``host_bulk`` none.
   * - ``delivered``, ``dropped`` of local forwards
     - CAN egress model
     - Predictions compared with the counters by the local forwarding
       tests.
   * - ``drops``, ``timestamp_oversize``
     - Host model
     - Predictions. ``host_check_counters`` compares the drops with the
       port set and ``timestamp_oversize`` with ``TIMESTAMP_OVERSIZE``.
   * - ``last_refused``
     - Register port
     - Writes refused during a commit, which only the commit tests expect.

``TIMESTAMP_LOST`` is a register of the block rather than a model count.
``host_bulk`` and ``host_oversize_reports`` require it to stay 0, and
``irq_sources`` requires the exact number it loses with ``host_out``
stalled. Other tests leave it unread, because a test that holds
``host_out`` may lose reports by rule.

Known failures
--------------

``dv/top/tests.txt`` lists each known failure with its reason. A failure
that comes from the design is written up as a case for the design with its
stimulus, the expected result and its section of the specification, and the
test stays in the list until the design is fixed.
