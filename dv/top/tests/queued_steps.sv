// Containers queued at the egress across a time step

localparam longint QUEUED_CYCLE = 125000;
localparam longint QUEUED_LEAD = 10000;
localparam int QUEUED_STREAM = 60;

// Hand one classic frame of 8 bytes to every channel at 10 us and 60 us into each cycle. Both times lie well
// away from the firing of the slots at 30.5 us and 91 us, so every record is certainly eligible or not.
task automatic queued_feed(longint base);
  longint points[3] = '{10000, 60000, QUEUED_CYCLE + 10000};
  forever begin
    longint now = time_track.linear_ns;
    longint start = cycle_floor(base, QUEUED_CYCLE, now);
    longint next = start + points[2];
    foreach (points[i]) begin
      if (start + points[i] > now) begin
        next = start + points[i];
        break;
      end
    end
    wait_until_ns(next);

    // Skip a feed that a forward step jumped over
    if (time_track.linear_ns > next + 2000) continue;
    for (int c = 0; c < CHANNELS; c++) begin
      can_frame frame = make_can_frame(c, 29'($urandom_range(1, 2047)), 1'b0, 1'b0, 4'd8);
      u_can.bus[c].controller.on_receive(frame);
    end
    wait_ns(1000);
  end
endtask

// Port A running the list of restart_before_base from base B, with one class 7 stream, express and strict as
// after reset, whose slots at 30.5 us and 91 us are fed from every channel
task automatic queued_setup(string label, output longint base, input longint lead = QUEUED_LEAD);
  ref_gate_entry entries[$];
  ref_stream entry;
  longint offsets[$] = '{30500, 91000};
  int streams[$] = '{QUEUED_STREAM, QUEUED_STREAM};
  bring_up();
  restart_list(entries);
  entry = make_stream(QUEUED_STREAM, 2'b01);
  set_stream(QUEUED_STREAM, entry);
  for (int c = 0; c < CHANNELS; c++) begin
    add_masked_rule(c, c, 1'b0, 29'h0, {3'b111, 1'b1, 29'h0}, stream_action(QUEUED_STREAM));
  end
  table_commit();
  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  sched_start(0, entries, QUEUED_CYCLE, lead, 2000, 500, offsets, streams, base);
  fork
    queued_feed(base);
  join_none
  $display("%s: base B = %0d ns, class 7 slots at 30.5 us and 91 us on port A, packing lead %0d ns", label, base,
           lead);
endtask

// The container of a slot must be built before the step, so the stream's container counter must already
// count it beside those seen on the port
task automatic queued_built(string label, longint base, longint container_time, longint check_ns = -1);
  bit [31:0] built;
  wait_until_ns((check_ns < 0) ? container_time - 3500 : check_ns);
  read_counter(STAT_SET_STREAM, QUEUED_STREAM, STAT_CONTAINERS, built);
  $display("%s: at %s, %0d containers built and %0d seen", label, from_base(time_track.linear_ns, base), built,
           sb.containers_built[QUEUED_STREAM]);
  if (built != 32'(sb.containers_built[QUEUED_STREAM] + 1)) begin
    error($sformatf("%s: the container of %s is not waiting at the egress before the step (%0d built, %0d seen)",
                    label, from_base(container_time, base), built, sb.containers_built[QUEUED_STREAM]));
  end
endtask

// List the stream's containers offered between two clocks with their delay from the container time, which is
// also the reference of the 8-clock rule for both slots because each lies inside its window. The container of
// expected_ns must be there within 8 clocks, and the one built before the step, of stale_ns, must not. The
// clocks are counted from the times, 3 ns each, because the time ring no longer holds the earlier offers.
function automatic void queued_offers(string label, longint base, longint after_clock, longint until_clock,
                                      longint stale_ns, longint expected_ns);
  bit found = 1'b0;
  foreach (tx_frames[0][0][i]) begin
    kgw_tx_frame frame = tx_frames[0][0][i];
    ref_container seen = new();
    longint clocks;
    if (frame.offer_clock <= after_clock || frame.offer_clock > until_clock || !seen.parse(frame.data)) continue;
    if (seen.stream != QUEUED_STREAM) continue;
    clocks = (frame.offer_ns >= seen.container_time) ? (frame.offer_ns - seen.container_time) / 3 : -1;
    $display("%s: container of %s offered at %s, %0d clocks after its container time", label,
             from_base(seen.container_time, base), from_base(frame.offer_ns, base), clocks);
    if (seen.container_time == stale_ns) begin
      error($sformatf("%s: the container of %s, built before the step, was offered after it at %s", label,
                      from_base(stale_ns, base), from_base(frame.offer_ns, base)));
    end
    if (seen.container_time == expected_ns) begin
      found = 1'b1;
      if (clocks < 0 || clocks > 8) begin
        error($sformatf("%s: the container of %s was offered at %s, %0d clocks after its container time (limit 8)",
                        label, from_base(expected_ns, base), from_base(frame.offer_ns, base), clocks));
      end
    end
  end
  if (!found) error($sformatf("%s: no container of %s was offered after the step", label, from_base(expected_ns, base)));
endfunction

// Offer of the stream's container of a time on port A between two clocks, or null
function automatic kgw_tx_frame queued_offer(longint after_clock, longint until_clock, longint container_ns,
                                             output bit [15:0] number);
  number = 0;
  foreach (tx_frames[0][0][i]) begin
    kgw_tx_frame frame = tx_frames[0][0][i];
    ref_container seen = new();
    if (frame.offer_clock <= after_clock || frame.offer_clock > until_clock || !seen.parse(frame.data)) continue;
    if (seen.stream != QUEUED_STREAM || seen.container_time != container_ns) continue;
    number = seen.sequence_number;
    return frame;
  end
  return null;
endfunction

// The stream's container of a time must be offered within 8 clocks of a reference time in the same time line,
// the clocks counted from the times, 3 ns each. Returns the offer, or null.
function automatic kgw_tx_frame queued_on_time(string label, longint base, longint after_clock, longint until_clock,
                                               longint container_ns, longint reference_ns, string reference,
                                               output bit [15:0] number);
  kgw_tx_frame frame = queued_offer(after_clock, until_clock, container_ns, number);
  longint clocks;
  if (frame == null) begin
    error($sformatf("%s: no container of %s was offered", label, from_base(container_ns, base)));
    return null;
  end
  clocks = (frame.offer_ns >= reference_ns) ? (frame.offer_ns - reference_ns) / 3 : -1;
  $display("%s: container of %s, sequence number %0d, offered at %s, %0d clocks after %s", label,
           from_base(container_ns, base), number, from_base(frame.offer_ns, base), clocks, reference);
  if (clocks < 0 || clocks > 8) begin
    error($sformatf("%s: the container of %s was offered at %s, %0d clocks after %s at %s (limit 8)", label,
                    from_base(container_ns, base), from_base(frame.offer_ns, base), clocks, reference,
                    from_base(reference_ns, base)));
  end
  return frame;
endfunction

// Port A's count of containers dropped at a time step
task automatic queued_dropped(string label, int expected);
  bit [31:0] dropped;
  read_counter(STAT_SET_PORT, 0, DROP_TIME_STEP, dropped);
  $display("%s: port A counted %0d containers dropped at a time step, %0d expected", label, dropped, expected);
  if (dropped != 32'(expected)) begin
    error($sformatf("%s: port A counted %0d containers dropped at a time step, expected %0d", label, dropped,
                    expected));
  end
endtask

// Set the time of day to at_ns plus an offset of 2^31 ns or more in the clock after at_ns. Such a set looks
// like another step on the 32-bit time output, so the tracker is given the time that was set, and the full
// linear time is read back to confirm it.
task automatic set_time_far(longint at_ns, longint offset_ns, output longint old_ns, output longint new_ns);
  longint target = at_ns + offset_ns;
  int steps_before = time_track.steps;
  bit [31:0] restarts_before[PORTS];
  bit [31:0] nanos;
  bit [31:0] low;
  bit [31:0] high;
  longint hidden;
  longint read_back;
  for (int p = 0; p < PORTS; p++) reg_read(WINDOW_EGRESS[p], EGRESS_RESTART_COUNT, restarts_before[p]);
  reg_write(WINDOW_TIME, 'h30 / 4, 32'(target / 1_000_000_000));
  reg_write(WINDOW_TIME, 'h34 / 4, 32'(target / 1_000_000_000 >> 32));
  reg_write(WINDOW_TIME, 'h38 / 4, 32'(target % 1_000_000_000));

  // The set shows 34 clocks after its command is taken, and the write takes about two clocks
  wait_until_ns(at_ns - 3 * 36);
  reg_write(WINDOW_TIME, TIME_COMMAND / 4, 32'h1);
  for (int i = 0; i < 200 && time_track.steps == steps_before; i++) @(posedge clk);
  if (time_track.steps == steps_before) begin
    error($sformatf("no time set seen for %0d ns", target));
    return;
  end
  hidden = time_track.fold_step(target);
  $display("tb: time set to %0d ns, shown as a step of %0d ns on the 32-bit time output", target,
           time_track.step_offset - hidden);
  if (hidden % (64'd1 << 32) != 0) error($sformatf("time set to %0d ns lands %0d ns away from it", target, hidden));
  follow_step(time_track.step_offset, old_ns, new_ns);
  if (old_ns < at_ns - 60 || old_ns > at_ns + 60) error($sformatf("time set applied after %0d ns, wanted %0d ns",
                                                                  old_ns, at_ns));

  // Read the linear time back, the atomic read of the nanoseconds first
  reg_read(WINDOW_TIME, 'h00 / 4, nanos);
  reg_read(WINDOW_TIME, 'h10 / 4, low);
  reg_read(WINDOW_TIME, 'h14 / 4, high);
  read_back = longint'({high, low});
  $display("tb: linear time read back as %0d ns at %0d ns", read_back, time_track.linear_ns);
  if (read_back > time_track.linear_ns || read_back < time_track.linear_ns - 1000) begin
    error($sformatf("linear time read back as %0d ns, tracked as %0d ns", read_back, time_track.linear_ns));
  end
  repeat (200) @(posedge clk);
  check_restarts(restarts_before, offset_ns);
endtask

// Input a: an armed step of -200 us at B + 339.2 us while the container of B + 341 us waits
task automatic test_step_back_queued();
  int streams[$] = '{QUEUED_STREAM};
  longint base;
  longint old_ns;
  longint new_ns;
  longint step_clock;
  $display("step_back_queued: step of -200 us at B + 339.2 us while the container of B + 341 us waits at the egress");
  queued_setup("step_back_queued", base);
  queued_built("step_back_queued", base, base + 341000);
  step_time(base + 339200, -200000, old_ns, new_ns);
  step_clock = time_track.step_clock;
  $display("step_back_queued: stepped from %s to %s", from_base(old_ns, base), from_base(new_ns, base));

  // Cycle 2 runs again with its slot of B + 280.5 us, then the slot of B + 341 us is passed over
  wait_until_ns(base + 5 * QUEUED_CYCLE);
  hold_flush(0);
  queued_offers("step_back_queued", base, step_clock, time_track.clock, base + 341000, base + 280500);
  queued_dropped("step_back_queued", 1);
  sb.check_slots_until(base + 5 * QUEUED_CYCLE - 20000);
  check_counters(streams);
  $display("step_back_queued: hold compared in %0d clocks, %0d differ from the model", hold_compared[0],
           hold_mismatches[0]);
endtask

// Input b: a time set to the current time plus 3 s at B + 339.2 us while the container of B + 341 us waits
task automatic test_set_ahead_queued();
  int streams[$] = '{QUEUED_STREAM};
  longint offset = 64'd3_000_000_000;
  longint base;
  longint old_ns;
  longint new_ns;
  longint step_clock;
  $display("set_ahead_queued: time set 3 s ahead at B + 339.2 us while the container of B + 341 us waits at the egress");
  queued_setup("set_ahead_queued", base);
  queued_built("set_ahead_queued", base, base + 341000);
  set_time_far(base + 339200, offset, old_ns, new_ns);
  step_clock = time_track.step_clock;
  $display("set_ahead_queued: set from %s to %s", from_base(old_ns, base), from_base(new_ns, base));

  // 3 s is a whole number of cycles, so the slots keep their phase, and the first new one is B + 3 s + 405.5 us
  wait_until_ns(base + offset + 6 * QUEUED_CYCLE);
  hold_flush(0);
  queued_offers("set_ahead_queued", base, step_clock, time_track.clock, base + 341000, base + offset + 405500);
  queued_dropped("set_ahead_queued", 1);
  sb.check_slots_until(base + offset + 6 * QUEUED_CYCLE - 20000);
  check_counters(streams);
  $display("set_ahead_queued: hold compared in %0d clocks, %0d differ from the model", hold_compared[0],
           hold_mismatches[0]);
endtask

// Forward steps while a container waits: +20 us inside cycle 2, then +200 us, which restarts, inside cycle 3
task automatic test_step_ahead_queued();
  int streams[$] = '{QUEUED_STREAM};
  longint base;
  longint old_ns;
  longint new_ns;
  longint first_clock;
  longint first_new_ns;
  longint second_clock;
  kgw_tx_frame late;
  bit [15:0] late_number;
  bit [15:0] number;
  $display("step_ahead_queued: steps of +20 us and +200 us at 89.2 us into a cycle while the container of 91 us waits");
  queued_setup("step_ahead_queued", base);

  // The first step passes the time of B + 341 us into B + 359.2 us. Class 7 stays open until B + 375 us, because
  // the set-and-release entry after its window opens every class, so the late container starts at once.
  queued_built("step_ahead_queued", base, base + 341000);
  step_time(base + 339200, 20000, old_ns, new_ns);
  first_clock = time_track.step_clock;
  first_new_ns = new_ns;
  $display("step_ahead_queued: stepped from %s to %s", from_base(old_ns, base), from_base(new_ns, base));

  // The container of B + 466 us is dropped, and the restart goes on with the cycle of B + 750 us
  queued_built("step_ahead_queued", base, base + 466000);
  step_time(base + 464200, 200000, old_ns, new_ns);
  second_clock = time_track.step_clock;
  $display("step_ahead_queued: stepped from %s to %s", from_base(old_ns, base), from_base(new_ns, base));

  wait_until_ns(base + 9 * QUEUED_CYCLE);
  hold_flush(0);
  late = queued_on_time("step_ahead_queued", base, first_clock, second_clock, base + 341000, first_new_ns,
                        "the first step", late_number);
  if (late != null) begin
    void'(queued_on_time("step_ahead_queued", base, first_clock, second_clock, base + 405500, base + 405500,
                         "its own time", number));
    if (number != late_number + 16'd1) begin
      error($sformatf("step_ahead_queued: sequence number %0d after the late container's %0d", number, late_number));
    end
  end
  queued_offers("step_ahead_queued", base, second_clock, time_track.clock, base + 466000, base + 780500);
  queued_dropped("step_ahead_queued", 1);
  sb.check_slots_until(base + 9 * QUEUED_CYCLE - 20000);
  check_counters(streams);
  $display("step_ahead_queued: hold compared in %0d clocks, %0d differ from the model", hold_compared[0],
           hold_mismatches[0]);
endtask
