Coverage
========

Every simulator build of ``make test`` is compiled with line, branch and
user coverage, and each test writes its own database to
``build/sim/coverage/``. ``make coverage`` merges the databases of every test
that ``make test`` lists, writes the merged database and an lcov file to
``build/coverage/``, and reports the RTL's lines and branches per unit and for
the whole block, followed by every cover point with its count. The report is
also kept in ``build/coverage/report.txt``, and the lines and branches that no
test reached are listed in ``build/coverage/missed.txt``.

The target is 90 % of the lines and 90 % of the branches, for every unit and
for the block, and every cover point reached at least once. A unit is a
folder of ``rtl/``. A line or branch counts as reached when any test of any
build reached it, so a unit's own testbench and the top-level tests add up.

``make coverage`` fails when:

* a test of ``make test`` has no database, unless it is a listed known
  failure (a test that stops on an assertion or its watchdog writes none),
* a database is older than the build it came from,
* the merge or the lcov conversion fails, or a line of either output cannot
  be read,
* a unit or the block is below either target,
* a cover point has a count of zero, or no cover point is found,
* an exclusion matches no line.

The report names each test whose database was counted, with the outcome of
its last run.

The counts are taken from the builds that run the tests rather than from a
second run, which would repeat every build and every test. Coverage changes
a test's CPU time by no more than the spread between runs (``top/rx_path``
took 241.3 s without coverage and 254.0 s with it), and a build with coverage
takes about a fifth more CPU time than one without (the FRER testbench 55.2 s
against 67.6 s). Only the RTL is instrumented, which keeps that cost down.

Exclusions
----------

The builds leave the testbench, the bound checkers and the memory macro
models uninstrumented (``dv/coverage.vlt``), with the reason above each
pattern, and ``make coverage`` also excludes those files from any database
that has them. Every other exclusion is a line of
``dv/coverage_exclusions.tsv``, with a file pattern, the text of the excluded
line (or ``*`` for the whole file) and the reason. Lines are matched by their
text, so an exclusion stays on its line when the code around it moves. The
report gives the number of lines and branches that each exclusion took.

.. list-table::
   :header-rows: 1

   * - Excluded
     - Reason
   * - Testbench (``dv/``)
     - Not part of the RTL
   * - Bound checkers (``rtl/*/*_chk.sv``)
     - Verification code that is not taped out
   * - Memory macro models (``rtl/macros/``)
     - Simulation models of macros that layout replaces with the macros

Cover points
------------

The cover points are ``cover property`` statements in the bound checkers and
in the top-level testbench. The simulator counts each one in the coverage
database, and ``make coverage`` reads the counts from there, because the
simulator's ``get_coverage()`` returns 0. The drop reasons and the two
outcomes that only CAN egress or the unpacker report are covered at the
statistics collector's intake in the top-level testbench
(``dv/top/stat_cover.sv``), so each counts a drop that the block itself made
in a top-level test. The checker cover points also count in the unit's own
testbench.

Most review findings describe a case that only shows across several
interfaces, such as two copies of one frame on two links, or a frame that
waits in the CAN egress backlog. These are counted where the testbench sees
them whole. The scoreboard, the receive model, the local forwarding model and
the tests raise a count for each case as they check it, and
``dv/top/review_cover.sv`` holds one cover point per count. A point counts
each clock in which its count rose, so cases that rise in the same clock count
once.

Note that a count from a model is taken from the model's own state, such as
its CAN egress queue and backlog, and not from the block's. The model follows
the block and is compared with it at every transmit handover, status and
counter read, and a difference fails the test. A point reached in a passing
test therefore stands for a case that the block went through as far as its
ports show, but it does not prove that the block's internal state matched the
model in that clock.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
     - Reached when
     - For
   * - ``c_backward_step_in_cycle``
     - Egress scheduler checker
     - A backward time step shorter than the cycle time is applied while the
       gate list runs
     - Corner case: backward step inside a cycle
   * - ``c_wrap_during_outage``
     - FRER checker
     - A frame passes recovery after the stream's reset timeout, with a
       sequence number below the last one that passed before it
     - Corner case: R-TAG wrap during an outage longer than the reset timeout
   * - ``c_swap_preempt_held``
     - Egress scheduler checker
     - The gate list swaps while hold is asserted and a preemptable frame is
       in progress or offered
     - Corner case: gate-list swap while a preemptable frame is held
   * - ``c_launch_past_on_arrival``
     - Statistics intake, top level
     - CAN egress counts a frame late (``STAT_LATE``)
     - Corner case: launch time already past on arrival
   * - ``c_drop_truncated``
     - Statistics intake, top level
     - The unpacker discards a container as ``DROP_TRUNCATED``
     - Corner case: truncated last record, and drop reason 18
   * - ``c_enqueue_pop_adjacent``
     - Packer checker
     - An enqueue and a pop of one queue are in adjacent stages of the queue
       pipeline
     - Review finding 3
   * - ``c_scheduled_passes_best_effort``
     - Cell fabric checker
     - A source's scheduled flit is taken while its best-effort flit waits
     - Review finding 5
   * - ``c_walker_meets_frame``
     - FRER checker
     - A frame and a walker visit of the same stream are in adjacent
       pipeline stages
     - Review finding 9
   * - ``c_stale_status``
     - Statistics intake, top level
     - CAN egress ignores a transmit status (``STAT_STALE_STATUS``)
     - Review finding 10
   * - ``c_step_over_cycle``
     - Egress scheduler checker
     - A time step longer than the cycle time is applied while the gate list
       runs
     - Review finding 22
   * - ``c_drop_<reason>``
     - Statistics intake, top level
     - An event with that drop reason is taken
     - Drop reasons 1 to 19 and 22 (reasons 20 and 21 are reserved)
   * - ``c_replicated_once``
     - Scoreboard
     - A slot of a stream on both ports has been seen once on each port,
       with one sequence number
     - Review finding 1
   * - ``c_offset_zero_on_time``
     - Scoreboard
     - A container whose time is a cycle start of its port's calendar is
       offered within the eight-clock limit of its container time
     - Review finding 2
   * - ``c_other_link_passed``
     - Receive model
     - A copy passes recovery after the other link's copy of its sequence
       number was dropped by the stream gate, the meter or the buffer
     - Review finding 4
   * - ``c_local_on_arrival``
     - Receive model
     - A local forward is offered no later than its arrival and the channel
       allow, and is not counted late
     - Review finding 6
   * - ``c_fits_before_swap_close``
     - Scoreboard
     - A container ends on the wire before its window closes, where the close
       is the start of a new gate list
     - Review finding 7
   * - ``c_early_slot_after_past_base``
     - Scoreboard
     - After a swap armed with a base time in the past, a slot within the
       firing lead (the packing lead less the intake allowance) of the
       adjusted base time is offered in time
     - Review finding 8
   * - ``c_reservation_below_usage``
     - Test ``reservation_change``
     - A reservation is committed below the reserved cells that its account
       holds, as read from the account table just before
     - Review finding 11
   * - ``c_shared_window_offer``
     - Scoreboard
     - A container that shares its window with the one before it is offered
       within the eight-clock limit of that container's last word
     - Review finding 12
   * - ``c_long_container_sent``
     - Receive model
     - Every copy for one channel of a container with more than 32 records
       for that channel has been sent
     - Review finding 15
   * - ``c_forward_beside_blocked``
     - Local forwarding model
     - A local forward is handed to a controller while another channel holds
       frames and has dropped one above its backlog limit
     - Review finding 17
   * - ``c_class_flows_after_oversize``
     - Scoreboard
     - A container of a class is offered within one cycle after a container
       of another stream of that class was dropped as oversize
     - Review finding 18
   * - ``c_built_in_earlier_window``
     - Scoreboard
     - A container whose firing time (its container time less the firing
       lead) falls in an earlier window of its class is offered at or after
       its container time
     - Review finding 20
   * - ``c_duplicate_after_step``
     - Receive model
     - Recovery discards a duplicate after a forward time step
     - Review finding 19
   * - ``c_given_back``
     - Receive model
     - A queue entry that is not due is given back for a backlog frame that
       is about to launch
     - Review finding 21
   * - ``c_limit_drop_beside_delivery``
     - Receive model
     - One channel drops a copy above its backlog limit, and another channel
       sends its copy of the same container
     - Review finding 23
   * - ``c_same_id_held``
     - Receive model
     - A frame of an ID that waits in the backlog, due earlier than a backlog
       frame of that ID, joins the backlog behind it with the later launch
       time
     - Review finding 24
   * - ``c_give_back_while_held``
     - Receive model
     - A queue entry is given back while the controller holds another frame
       of the channel
     - Review finding 25
   * - ``c_launch_kept_over_step``
     - Receive model
     - A frame that was held, not yet due, across a time step is offered at
       its launch
     - Review finding 26
   * - ``c_due_over_queue``
     - Receive model
     - More than 32 frames of one channel are due in the same clock
     - Review finding 27

Findings 13, 14 and 16 have no cover point, because each is a budget (the
container build time, the latency bound and the simulation time) that a test
or the CI run measures rather than a case that a condition at the ports can
show.

A container offered before its container time is a scoreboard error in
every transmit test, and ``c_built_in_earlier_window`` counts one that was
built in an earlier window of its class and still waited. The test
``built_early`` makes that case in each of its 4 cycles (class 7 open from
40 to 55 us and from 60 to 80 us, a slot at 60 us, a lead of 10 us).

Two points need a test of their own. ``can_same_id_mix`` reaches
``c_same_id_held`` by placing frames of ID 0x123 only past the 32 queued
records, so that the queue's same-ID rule has not already raised their
launch times, and the condition looks for a backlog frame of the frame's own
ID that launches later. ``can_backlog_abort`` reaches
``c_give_back_while_held`` by putting a frame due in 30 us into the
controller behind a node that holds the bus, and then three frames launching
300 us after the container into the queue, which are given back while the
frame waits.

``dv/coverage_known.tsv`` lists the cover points that no test reaches yet,
each with its reason. ``make coverage`` reports a listed point with a count of
zero as a known issue and does not fail on it, and it fails on a listed point
that a test has reached, or that no database holds, so that the list stays
true.
