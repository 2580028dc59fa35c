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
second run, because coverage made no difference to the tests' CPU time beyond
the spread between runs (within 5 % for ``top/rx_path``), while a second run
would repeat every build and every test. A build with coverage takes about a
fifth more CPU time than one without (the README's results table gives the
figures). Only the RTL is instrumented, which keeps that cost down.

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
     - Drop reasons 1 to 19 and 22 (reasons 20 and 21 are reserved), and
       review findings 17 (``c_drop_tx_queue_full``) and 18
       (``c_drop_oversize``)

The other review findings have no cover point. Findings 13, 14 and 16 are
budgets that a test or the CI run measures. Findings 6, 15 and 21 are decided
inside CAN egress, and findings 1, 2, 4, 7, 8, 11, 12, 19 and 20 are left to
the tests named in the design review table.
