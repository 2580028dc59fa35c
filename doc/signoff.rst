Release sign-off
================

The first release of Khondalite-GW is the whole block of the Interface
specification, built from ``rtl/kgw.f`` with every unit wired into
``kgw_top``. It is signed off against the verification demands of the
requirements, and each table below names the tests, checkers, proofs and
runs in this repository that carry one group of them. The figures
themselves stand in the README (Measured results), and what they leave open
stands in its Known issues.

Every test and checker named here was opened and its checks were read for
this record. The proofs were read through their job files and the Formal
proofs document, and no figure was measured again. A row says so where its
evidence falls short. You can rerun a test with ``python3 dv/run_tests.py
--test BUILD/NAME`` and any other row with its make target.

Use cases
---------

The acceptance tests fail when their target is missed. Most of their checks
are made by the scoreboard and the receive model of the top-level testbench,
which check every container offer and every CAN handover in every top-level
test (Top-level test plan, Checks that fail a test).

.. list-table::
   :header-rows: 1
   :widths: 14 46 20 20

   * - Use case
     - Tests
     - Figure (README, Measured results)
     - Notes
   * - 1, periodic packing
     - ``top/packing_bulk``. The scoreboard holds every offer to the 8-clock
       rule and compares every container byte for byte with the packer
       model. ``top/packing`` runs the same load without host traffic.
     - First container word after its gate opens
     - The bus loads are printed, not checked, and the host traffic is
       kept at about 24 frame copies in flight without a check of its rate.
   * - 2, isolation
     - ``top/isolation`` checks that the five conforming streams drop nothing
       and miss no slot, and it bounds their latency. ``top/latency_bound`` and
       ``packer/intake_allowance`` test the latency bound near the slot.
     - Conforming streams while channel 3 babbles, and CAN-to-container
       latency
     - ``top/isolation_intake`` and ``top/isolation_commit_wait``, known
       failures, show frames that meet a commit pause at the slot edge
       missing the bound by up to 3 ns (README, Known issues). The babbling
       channel's load is printed, not checked.
   * - 3, redundant delivery
     - ``frer/acceptance`` seeds 1 and 2 send 20,000 numbers on each of four
       streams with 2 % loss and 1 % duplication per link. They fail on a
       number passed twice and on a lost number that a link delivered.
       ``top/frer_links`` repeats the check through the block.
     - Redundant delivery
     -
   * - 4, deterministic CAN egress
     - ``top/can_egress_acceptance``, ``can_early_behind_large`` (seeds 1 to
       4), ``can_eight_lists``, ``can_ninth_launch``, ``can_keys_255`` and
       ``can_steady_latency``. The receive model allows each offer at most one
       clock after its launch, or after the status that freed the controller,
       and it checks the order of frames with the same ID. Unit tests
       ``can_egress/idle_latency`` and ``same_id_order``.
     - CAN offer after the launch time
     - The bound has stated exceptions behind a full queue (Interface
       specification, CAN egress chapter, Limits).
   * - 5, scheduled backbone
     - ``top/preempt_bulk`` checks the guard band at every offer, with host
       bulk traffic on both ports. ``top/hold_advance`` compares
       ``hold_request`` with the model in every clock. ``top/swap_phases``,
       ``gate_swap`` and ``swap_held`` require every slot around a swap.
     - Express frames past a gate close, rise of ``hold_request``, and slots
       lost at a gate-list swap
     -
   * - 6, time and live change
     - ``time_base/increment_rate`` and ``random`` compare the time base with
       its model in every clock. ``top/ptp_timestamps`` tests the timestamps,
       and ``top/live_change`` makes table commits and gate-list swaps under
       80 % load.
     - Time base against its model, and table commits and gate-list swaps
       under traffic
     - The requirements give no acceptance figure. Rate, step and set writes
       stand in for the host's servo, and no closed servo loop is simulated.

Invariants
----------

The bound checkers of ``rtl/kgw_chk.f`` are compiled into every top-level test
and into each unit testbench of their unit, with assertions on. A failed
assertion fails its test.

.. list-table::
   :header-rows: 1
   :widths: 20 40 18 22

   * - Invariant
     - Checkers and scoreboards
     - Proofs and models
     - Tests that run them
   * - Every accepted CAN frame reaches each destination exactly once, or is
       counted as dropped with its reason
     - The scoreboard requires each container to equal the packer model's
       and each slot once per port. The testbench requires every frame
       handed over to be packed and compares the drop counters by reason
       with the model. The
       receive model matches every CAN handover with a frame it holds, and it
       requires every held frame to leave. The channel checker of CAN egress
       asserts ``a_frame_fresh``, ``a_release_once``, ``a_drop_once`` and
       ``a_frames_counted``, and the cell fabric checker asserts
       ``a_sink_one_packet`` and the sink balance.
     - ``cell_fabric.tracking`` (unbounded), ``can_egress.backlog`` (bounded)
     - Every top-level test, and the CAN egress and cell fabric unit tests
   * - No sequence number passes recovery twice within the history
     - ``a_pass_once`` of the FRER checker. The FRER testbench counts passes
       per number against its model, the receive model predicts every
       verdict, and ``top/frer_links`` fails on a number that reaches a
       channel twice.
     - ``frer.once`` (unbounded), FRER pipeline model
     - FRER unit tests, also in the four-state simulator (``make
       properties``), and the top-level tests that receive containers
   * - A buffer cell or virtual channel has one owner until it is released
     - ``a_alloc_owned``, ``a_free_unowned`` and ``a_free_list_exact`` of the
       buffer manager checker. The cell fabric checker asserts
       ``a_one_source``, ``a_owner_only``, ``a_head_opens`` and
       ``a_sink_one_packet``. The unpacker testbench tracks the owner of
       every cell.
     - ``cell_fabric.ownership``, ``buf_mgr.free_list`` (unbounded),
       ``buf_mgr.ownership`` (bounded), cell fabric model
     - Buffer manager and cell fabric unit tests, every top-level test, and
       the buffer manager tests in the four-state simulator

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 26 28 26 20

   * - Corner case
     - Unit tests
     - Top-level tests
     - Cover point
   * - A backward time step inside a cycle
     - ``egress_sched/step_backward``
     - ``time_backward`` (within an entry, across entries and longer than a
       cycle)
     - ``c_backward_step_in_cycle``
   * - R-TAG sequence wrap during a link outage longer than the reset timeout
     - ``frer/wrap_outage``
     - ``frer_links`` (a 250 us outage, beyond the 123 us timeout, across the
       wrap)
     - ``c_wrap_during_outage``, which is also reached without a wrap
       (README, Known issues)
   * - A gate-list swap while a preemptable frame is held
     - None
     - ``swap_held``
     - ``c_swap_preempt_held``
   * - A launch time already past on arrival
     - ``can_egress/late_local``, ``late_busy_idle``
     - ``can_late_launch``, ``time_step``
     - ``c_launch_past_on_arrival``
   * - A truncated last record discards the whole container with no partial
       CAN output
     - ``unpacker/malformed`` (seeds 5 and 6) and ``precedence``, which fail
       on any copy that the model does not expect
     - ``malformed``, with the ``truncated`` case of ``dv/tests/cases``
     - ``c_drop_truncated``

Resets
------

The block has one clock and one reset, ``rst_n`` (Interface specification,
Reset and the init sweep), so each unit testbench resets its unit alone and
the top-level tests reset the whole block. Every test starts from random
register values drawn from its seed.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Case
     - Unit tests
     - Top-level tests and runs
   * - Reset alone
     - ``time_base/reset_values``, ``can_egress/reset_idle_outputs``,
       ``can_egress_tree/tree_reset``, ``free_reset`` and ``tree_power_up``,
       ``regs/irq_reset``
     - ``make gate``, the reset check from unknown state on the netlist (and
       ``make rtl-reset-x`` on the RTL)
   * - Reset in mid-traffic
     - ``buf_mgr/reset_traffic``, ``cell_fabric/reset``,
       ``can_ingress/reset_resync`` and ``reset_after_pause``,
       ``can_egress/stale_after_reset`` and ``reset_backlog``,
       ``egress_sched/reset_mid_frame``, ``eth_ingress/reset_resync``,
       ``frer/reset_traffic``, ``frer_gen/reset_traffic``,
       ``host_port/reset_resync``, ``packer/reset_mid``, ``regs/reset_mid``,
       ``stats/reset_mid``, ``time_base/reset_mid``, ``unpacker/reset_mid``
     - ``reset_traffic`` (three resets with a container on the express
       interface), ``rx_reset`` (inside a container on both ports),
       ``host_reset`` (inside transfers on ``host_in`` and ``host_out``),
       ``can_backlog_reset`` (a full queue and 90 backlog frames)
   * - An access in the first clock after the reset ends
     - The mid-traffic tests above, except ``eth_ingress/reset_resync``, which
       accesses its registers after the sweep without timing the access to
       its first clock. ``regs/not_operational`` does the same after a reset
       at rest.
     - ``host_reset`` requires the register access phase and a ``host_in``
       beat in exactly the first operational clock. ``reset_traffic`` holds
       an APB access and a CAN frame through the reset, and ``rx_reset`` a
       register read and a container on each receive interface. These two
       allow the access to end up to 6 and 8 clocks after the ports become
       ready.

Review, models and reference model
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Demand
     - Evidence
     - Open points
   * - Design review of the plan and of each later change of architecture
     - The Design review document holds 40 cases from four reviews, each
       with its severity, fix and covering test. Every test it names is in
       a test list.
     - Case 31 has no test that measures its bound (README, Known issues),
       and case 16 is covered
       by the run time of the test command, which misses its half hour. The
       independence of the reviewers and the review's place before design
       work cannot be shown from the repository.
   * - Protocol models (``make model``, outside CI)
     - Protocol models: the cell fabric and the FRER recovery pipeline, four
       design configurations and six counterexample configurations. The
       counterexamples are the unit tests ``cell_fabric/source_credit`` and
       ``one_packet_per_source``, and ``frer/murphi_cex``, ``pairs`` and
       ``walker_pairs``.
     - The FRER model's time in a later run, and the models' place after
       the first RTL of their units (README, Known issues).
   * - One reference model written from the specification, and expected
       values never taken from the design
     - The top-level testbench predicts from its own models of the packer
       and transmit path, the receive path with CAN egress, and the host.
       The README states that they are independent of the RTL.
       ``top/model_check`` checks them against hand-worked hashes and
       container bytes, and the common unit testbench checks the CRCs
       against a software reference.
     - The README states that several unit testbench models were written by
       the author of their unit's RTL, without naming them. Every unit has
       a testbench of its own, where the requirements give one only to the
       hardest units. That no expected value comes from the design was not
       checked in every testbench.

CI targets
----------

The Result column holds the figures of the last whole run of the test command
(README, Measured results).

.. list-table::
   :header-rows: 1
   :widths: 11 30 29 30

   * - Target
     - Pass criterion of the requirements
     - How the target judges it
     - Result
   * - ``make lint``
     - Verilator ``-Wall`` and slang on each shipped build, every waiver with
       a reason
     - ``kgw_top`` alone and with its checkers bound, slang with ``-Werror``
     - Passed
   * - ``make test``
     - Self-checking unit and top-level tests, directed and random on fixed
       seeds, with backpressure, errors and reset under traffic, from random
       initial state, with assertions on, measuring the stated targets
     - 434 tests (93 top-level, 341 unit). A test passes on ``TEST PASSED``
       with no ``ERROR`` line
     - 432 passed, and the 2 known failures of the intake allowance
   * - ``make elab``
     - No unintended latch, combinational loop, undriven or multiply driven
       net
     - The synthesis tool's elaboration check of ``kgw_top``
     - Passed
   * - ``make coverage``
     - 90 % of lines and branches, every exclusion with a reason, and the
       test plan's cover points
     - Per unit and for the block, failing on any unreached cover point that
       is not listed
     - 99.0 % of lines and 98.8 % of branches, every unit at 92 % or more,
       every cover point reached
   * - ``make formal``
     - SymbiYosys at small sizes, a bounded proof stating its depth, and each
       property also an assertion run in the four-state simulator
     - 24 tasks, then ``make properties`` on the FRER, buffer manager,
       egress scheduler, CAN egress and packer testbenches
     - Passed, the 24 tasks and 144 property runs
   * - ``make mutants``
     - 30 one-line faults drawn with ``shuf``, half in control logic, each
       killed by its test or proved equivalent by eqy or mcy, at most two
       waived
     - 34 rows of ``dv/mutants/mutants.tsv`` (16 control, 18 data) in 10
       units, each run against its test on a copy of the RTL
     - 32 killed, 1 proved equivalent, 1 waived
   * - Whole test command
     - About half an hour
     - ``bash .ci/run``
     - 65 minutes on eight cores

Release targets
---------------

.. list-table::
   :header-rows: 1
   :widths: 11 34 25 30

   * - Target
     - Pass criterion of the requirements
     - How the target judges it
     - Result
   * - ``make synth``
     - The full-size design synthesized and timed, failing paths fixed in the
       RTL, every timing exception with a reason
     - Slow corner at 3,000 ps, failing on negative setup slack
     - Passed, +99.4 ps worst setup slack, which is not a bound (Synthesis,
       Known issues)
   * - ``make pnr``
     - Whole, or past 40,000 cells reduced or unit by unit from one config
       and SDC. Every net routed, no router DRC violation, no negative setup
       or hold slack at the slow and fast corners, separate minimum and
       maximum delays on all ports, and each routed netlist proved equal to
       its RTL
     - 13 units from ``syn/pnr/config.mk`` and ``syn/pnr/constraints.sdc``,
       with the synthesized and routed netlists each checked for equivalence
     - All 13 units passed
   * - ``make gate``
     - The synthesized netlist passes one top-level test, and from unknown
       state leaves reset with every control output known
     - ``gate_paths`` on the netlist, and 19 control outputs sampled for
       2,612 clocks after reset
     - Passed
   * - ``make model``
     - Outside CI, each model within five minutes
     - Ten configurations, each stopped after 300 s
     - Every configuration gave its expected result (Protocol models,
       Results). A later run of the FRER model took longer (README, Known
       issues)

Exceptions, waivers and exclusions
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - List
     - Count
     - Where it lives, with its reasons
   * - Timing exceptions
     - 1, the reset left untimed before placement
     - Synthesis, Constraints, and the comment above it in both constraint
       files
   * - Lint waivers
     - 3 in ``rtl/lint_waivers.vlt``, and 57 inline Verilator waivers in 32
       RTL files (7 of them in checkers). slang has none
     - The comment above each waiver
   * - Coverage exclusions
     - 3 file groups and 4 constant functions. No cover point is listed as
       unreached
     - Coverage, Exclusions, with ``dv/coverage.vlt``,
       ``dv/coverage_exclusions.tsv`` and ``dv/coverage_known.tsv``
   * - Waived or proved drawn faults
     - 1 waived (row 21), 1 proved equivalent (row 22)
     - The status column of ``dv/mutants/mutants.tsv``, and Drawn RTL
       faults, Rows 21, 22 and 27
   * - Bounded proofs
     - 10, at depths of 12 to 36. The other proof tasks are 6 unbounded
       proofs and 8 cover tasks
     - Formal proofs, Proofs and Limits, and each task's job file
   * - Known issues
     - 39
     - README, Known issues

Not run or not met
------------------

The demands below have no evidence, or evidence that falls short, in the
repository as it stands.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Demand
     - Status
   * - Layout of the block
     - The block is laid out unit by unit, never whole, so the hold budget of
       the ports between units is assumed (Synthesis, Known issues).
   * - Equivalence
     - For nine units, an x in the reference may take any value in both
       checks (Synthesis, Layout results).
   * - Time of the test command
     - 65 minutes against the half hour aimed at (README, Known issues).
   * - Proof depth
     - The hold proofs are bounded short of a whole cycle, and the CAN egress
       channel proof stops before the refill that ends an exchange (Formal
       proofs, Limits). Under heavy load a proof can time out (README, Known
       issues).
   * - Proved properties in the four-state simulator
     - Not run for the cell fabric (README, Known issues).
   * - Every emitted Ethernet frame decoded by tshark
     - Only in eight top-level tests (README, Known issues).
   * - Ingress traffic built by scapy
     - Only the twelve cases of ``dv/tests/cases`` (README, Known issues).
   * - Drawn faults across the units
     - None in Ethernet ingress, the unpacker or the cell fabric, row 22
       proved by SymbiYosys and row 27 killed only at some seeds (README,
       Known issues).
   * - Protocol models
     - The FRER model's time and the models' order against the RTL (README,
       Known issues).
   * - Only the hardest units with a testbench of their own
     - Every unit has one (README, Known issues).
   * - An access in the first clock after each reset ends
     - Timed to that clock at the top level only by ``host_reset`` (README,
       Known issues).
   * - Independent checks
     - The unit testbench models written by the RTL's author are not named.
   * - Design review case 31
     - No test measures the bound (README, Known issues).
   * - Loads of use cases 1 and 2
     - Printed, not checked (README, Known issues).
   * - Use case 6
     - No closed servo loop with the host is simulated (README, Known
       issues).
