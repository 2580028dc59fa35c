Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who had only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second review of the
plan added cases 17 to 22, a review of the change that puts launch times
in the free-running count and adds the CAN egress backlog added cases 23 to
27, and a review of the exact CAN egress backlog, with per-key chains and a
winner tree in place of launch-time lists and a hash filter, added cases 28
to 40. Each fault below was fixed in the plan and the specification, except
cases 26, 34, 35 and 39, where the plan already held or a limit is stated
instead, as each row says. The last column names the test or run
that covers it, or says that none does yet.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A stream sent on both ports sits in both calendars, so each slot
       builds two containers with consecutive sequence numbers.
     - High
     - A stream is listed only in the calendar of the lowest port in its
       port mask, and both ports share cycle time and base time.
     - ``packer/replicated``, top ``replication`` and ``replicated_once``
   * - 2
     - A slot at offset 0 with a 3 us lead fires a lead late, because the
       packer hears of cycle starts only as they happen.
     - High
     - The packer runs its own lead-shifted cycle counter from each port's
       cycle time and base time.
     - ``packer/slot_timing``, top ``slot_lead``
   * - 3
     - An enqueue and a dequeue of one packer queue in adjacent clocks lose
       a frame or pack it twice.
     - High
     - One queue-state pipeline with forwarding serves both.
     - ``packer/enqueue_race``, top ``queue_race``
   * - 4
     - FRER marks a number as seen for a copy that a later check drops, so
       the good copy from the other port is discarded.
     - High
     - The recovery request is sent only for a frame that passed every
       other check, and the verdict waits for the reply.
     - Top ``frer_gate_meter`` (gate and meter), ``frer_drop_order`` (gate,
       meter and buffer)
   * - 5
     - A host-bound packet stalled on credit keeps a container waiting at
       the same source.
     - Medium
     - One pending list per virtual channel at each producer, scheduled
       first, and a full best-effort list drops with "congested".
     - ``cell_fabric/be_stall``, ``can_ingress/congested``, ``eth_ingress/host_stall`` and
       ``host_port/out_stall``, and top ``host_stall``.
   * - 6
     - The head flit carries too little for the sink to queue a frame, so
       each dequeue or insert needs a dependent cell read, and local
       forwards have no launch time.
     - Medium
     - The head flit carries a sink-specific descriptor of 96 bits. A local
       forward is eligible on arrival and never late.
     - ``can_egress/late_local``
   * - 7
     - The guard band and hold lookaheads cannot see a gate-list swap, so a
       frame runs past the new list's close and hold rises late.
     - High
     - While a swap is armed the lookaheads end the current entry at the
       adjusted base time and continue at the new bank's entry 0.
     - ``egress_sched/swap_close``, top ``swap_close``
   * - 8
     - A base time in the past is rounded to a boundary within the lead,
       so the calendar swap is already past and early slots are lost.
     - High
     - The base time is adjusted to the first boundary at or after the
       arming's end plus the lead plus a stated margin, and the same time
       goes to the gate list and the calendar.
     - ``egress_sched/past_base``, top ``swap_phases``
   * - 9
     - A walker or a register clear reads state outside the update pipeline
       and writes back a stale value.
     - High
     - Walkers and register accesses enter the same read-modify-write
       pipeline as traffic.
     - ``frer/walker_pairs``, ``frer/register``, ``stats/read_clear_race``, ``can_ingress/walker_refresh``
   * - 10
     - After reset a MAC resumes mid-frame, or a controller returns a status
       for a frame handed over before reset.
     - High
     - Every receive input resynchronizes on a frame boundary, and CAN
       transmit handovers carry a tag that is checked.
     - ``can_ingress/reset_resync``, ``can_egress/stale_after_reset``, ``egress_sched/reset_mid_frame``, top ``reset_traffic``, ``rx_reset`` and ``host_reset``
   * - 11
     - A lowered reservation returns reserved cells to the shared pool,
       which then over-counts.
     - High
     - Each cell records its class, a free returns it to that class, and the
       pool counts free cells less unused reservations.
     - ``buf_mgr/reservation_change``, top ``reservation_change``
   * - 12
     - 512 slots do not fit a 125 us cycle on the wire.
     - High
     - Slot count is bounded by wire time as well as by 512 entries, and
       the eight-clock rule is defined for a shared window.
     - ``egress_sched/eight_clock``, top ``shared_window`` and ``slots_512``
   * - 13
     - Building a container walks the link RAM and takes longer than the
       lead.
     - High
     - The packer keeps its own descriptor RAM with head prefetch and
       streams one word per clock. The lead covers two builds.
     - ``packer/build_time``
   * - 14
     - The latency bound cannot hold when measured from the start of frame.
     - High
     - Latency is measured from the controller's handover. Slots fire the
       worst-case intake time (the packer's intake allowance) later than the
       packing lead alone gives, so a frame handed over by the container time
       less the lead is in that container.
     - Top ``isolation``, ``latency_bound``, ``packer/intake_allowance``
   * - 15
     - One container carries more frames for a channel than its 32-entry
       transmit queue holds.
     - Medium
     - A per-channel backlog in the buffer feeds the sorted queue in
       arrival order.
     - ``can_egress/burst_123`` and ``burst_123_abort`` (123 frames), top ``can_backlog_order`` and ``malformed`` (a 123-record container for one channel delivers every record)
   * - 16
     - The stated test runs need hours of simulation.
     - Medium
     - Top-level tests share one build and run in parallel, and the mutant
       units get their own testbenches.
     - The run times of the test command (README, Measured results)
   * - 17
     - A blocked CAN bus fills the one local-forwarding account, so
       forwarding between two healthy buses stops.
     - High
     - One local-forwarding account per destination channel, and a cap on
       each channel's transmit backlog.
     - ``can_egress/backlog_limit``, top ``local_forward``, ``babble_forward`` and ``can_babble_backlog``
   * - 18
     - A frame longer than its class's gate window never starts and blocks
       the class.
     - High
     - A maximum frame length per traffic class, checked at enqueue and at
       the queue head after a gate-list swap.
     - ``egress_sched/oversize``, top ``oversize`` (by maximum length) and ``oversize_window`` (a frame within it but longer than every window of its class)
   * - 19
     - A forward time step makes FRER reset a stream and accept a duplicate,
       and makes fresh CAN records look expired.
     - High
     - Timeouts, refills and ages use a free-running count that is never
       stepped.
     - ``packer/aging_expiry`` and ``frer/wrap_outage`` (on the never-stepped count), top ``time_forward`` and ``time_step`` (a forward step during traffic)
   * - 20
     - A container built a lead early leaves in the previous window of its
       class.
     - High
     - The egress descriptor carries the container time, and the scheduler
       does not select a container before it.
     - ``egress_sched/container_time``, top ``built_early``
   * - 21
     - Frames waiting for a late launch fill the CAN transmit queue and
       delay an earlier launch behind them.
     - High
     - Frames that do not fit wait in a backlog of launch-time lists, and a
       full queue gives back an entry that is not yet due when a backlog
       frame is about to launch.
     - ``can_egress/case5``, top ``can_due_first``
   * - 22
     - A backward step of one second stops every gate and slot for a second.
     - High
     - After a step longer than one cycle the cycle position is recomputed
       and the gate list and the calendar follow. Launch times are held in
       the free-running count, so a step leaves every wait unchanged.
     - ``egress_sched/step_large``, ``packer/restart``, ``can_egress/step_keeps_wait``, top ``time_backward``
   * - 23
     - A babbling node holds a channel's bus, its queue fills and its backlog
       grows until the stream's account and the shared pool refuse cells
       for healthy channels.
     - High
     - Each channel's backlog has a frame limit (``BACKLOG_LIMIT``), and a
       frame above it is dropped as "tx queue full".
     - ``can_egress/backlog_limit``, top ``can_babble_backlog`` (a channel held by a babbling node drops above its limit while the same stream's healthy channel drops nothing) and ``can_backlog_limit_max`` (at the largest limit of 255 the frames above it are dropped and counted, and every held frame leaves once)
   * - 24
     - An ID waiting in the backlog is passed by a later frame of the same
       ID from a local forward or a shorter-latency stream that is due
       earlier.
     - High
     - A frame takes the later of its own launch and that of the last frame
       of its ID that the channel holds, and joins its ID's chain in the
       backlog (the hash filter of the first fix was replaced after case 28).
     - ``can_egress/same_id_forward``, top ``can_same_id_mix``
   * - 25
     - With a 123-record container due at once, the give-back rule returns
       entries that are due, or the one in the controller, which is then
       sent twice.
     - High
     - Only an entry that is not due, launches strictly after the backlog
       frame, is the last of its ID and is not in the controller is given
       back.
     - ``can_egress/burst_123_abort``, top ``can_backlog_abort`` (each frame sent once, no stale status)
   * - 26
     - A launch in the free-running count is released the step's offset away
       from the time base's reading of it.
     - High
     - None. A pending launch keeps its distance to the time across a step,
       as the specification states.
     - ``can_egress/step_keeps_wait`` and ``step_at_tail``, ``unpacker/step_fanout``, top ``time_step_fanout``
   * - 27
     - With more than 32 frames of one channel due at once, the lowest ID
       can wait in the backlog while higher IDs are sent.
     - Medium
     - The CAN egress chapter states that ID order holds among the 32 queued
       entries and that backlog frames enter in launch and arrival order.
     - ``can_egress/burst_123``, top ``can_backlog_order``
   * - 28
     - An early frame behind a large container in the backlog gives back the
       queued entry of the highest key, which can be one due soon, so that
       entry needs a second exchange and is offered after its launch.
     - High
     - The entry given back is the qualifying one with the latest launch time,
       ties to the highest key.
     - ``can_egress/early_behind_large``, ``exchange_no_lead``, top
       ``can_early_behind_large``
   * - 29
     - The winner tree's RAM is not initialised, so after power-up a node can
       name a leaf outside its subtree or a value no frame has, and an exchange
       repeats without end while the shared intake stalls all channels.
     - High
     - A node's stored winner counts only while its subtree holds an active
       leaf, its leaf is active and lies in that subtree. The tree proof starts
       from any RAM contents.
     - ``can_egress_tree/tree_power_up``, proofs ``tree8`` and ``tree16``
   * - 30
     - A frame that joins behind a full queue shortly before its launch waits
       for an operation under way, its join and its exchange, and a registered
       give-back candidate can fall due before it is given back.
     - Medium
     - An entry within 256 ns of its launch never qualifies, and the CAN egress
       chapter's Limits give the lead a frame needs (95 clocks, 55 for each in
       a burst).
     - ``can_egress_timing/exchange``, ``can_egress/exchange_no_lead``
   * - 31
     - One channel's joins and exchanges hold the shared intake and delay the
       frames of the other channels by thousands of clocks.
     - Medium
     - The bound is stated in the chapter's Limits, because launch times lie
       far beyond it in every use case.
     - No test measures the bound. Top ``can_egress_acceptance`` runs a
       123-record container for one channel beside the traffic of the others
   * - 32
     - A done that removes an entry in the clock the registered give-back
       choice is made shifts the sorted queue, so the wrong entry, perhaps the
       one in the controller, is given back.
     - Medium
     - The choice starts again after any insert or removal and is checked again
       in the give-back clock. The checker asserts that an entry given back is
       not due, not in the controller and the last of its key.
     - ``can_egress/burst_123_abort``, ``random``, top ``can_backlog_abort``
   * - 33
     - With 255 keys in the backlog a give-back of a new key makes 256 keys,
       and an 8-bit saturating count drifts.
     - Medium
     - A 9-bit key count, shown saturated at 255.
     - ``can_egress/keys_255``
   * - 34
     - A due entry read by a wrap-safe compare becomes not due again after 2.1
       s.
     - Medium
     - None. Queue entries keep a due bit that stays set until they leave.
     - ``can_egress/long_wait_order``
   * - 35
     - Backlog frames of equal launch leave in key-table order, so a low ID
       that arrived last can go out after higher ones.
     - Medium
     - None. The chapter states that ID order holds among the 32 queued entries
       only and that the order of equal launches of different keys is free.
     - ``can_egress/equal_launches``, top ``can_equal_launches``
   * - 36
     - A frame over the limit may take a free queue entry, which happens only
       when a done lands in the clock of the decision.
     - Low
     - The exception is removed. A frame that would join a backlog at its limit
       is dropped.
     - ``can_egress/limit_drop``, top ``can_backlog_limit_max``
   * - 37
     - The plan's clock budgets leave out the wait for an operation under way
       and misstate a join and an exchange.
     - Low
     - The chapter gives bounds for a refill, the next first frame, a join, an
       exchange and the wait before each.
     - ``can_egress_timing/join``, ``refill``, ``exchange``
   * - 38
     - The two-stage free finder can offer the index it has just handed out.
     - Low
     - The finder offers no index in the clock after a take, and its checker
       asserts that it never offers one in use.
     - ``can_egress_tree/free_random``, ``free_full``
   * - 39
     - The plan does not say what an abort does to a queued entry.
     - Low
     - None. The chapter already keeps an aborted entry queued, due, so it
       never qualifies for a give-back.
     - ``can_egress/burst_123_abort``
   * - 40
     - The tree's proof property is false for wrap-safe compares unless the
       active values lie within half the range.
     - Low
     - The proof assumes that window, as the launch times of one channel meet
       it.
     - proofs ``tree8`` and ``tree16``
