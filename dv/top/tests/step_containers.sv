// Containers across steps that keep or restart the schedule

localparam longint STEP_WRAP_NS = 64'd1 << 32;

// Phase corrections while the container of 91 us waits at the egress, one per cycle from cycle 2 on. Each
// keeps the schedule, so that container must leave within 8 clocks of its time and the next container, with
// the next sequence number, within 8 clocks of its own time inside its window.
task automatic test_step_phase_kept();
  int streams[$] = '{QUEUED_STREAM};
  longint offsets[5] = '{-40, 40, -20000, 1000, -90000};
  longint step_at[5] = '{89130, 89130, 89130, 89130, 86021};
  longint base;
  longint start;
  longint old_ns;
  longint new_ns;
  longint step_clock;
  $display("step_phase_kept: steps of -40 ns, +40 ns, -20 us and +1 us at 89.13 us into a cycle, and -90 us 3.5 us after the slot of 91 us fired");
  queued_setup("step_phase_kept", base);
  start = base + 2 * QUEUED_CYCLE;

  foreach (offsets[v]) begin
    string label = $sformatf("step_phase_kept, step of %0d ns", offsets[v]);
    longint kept_ns = start + 91000;
    longint next_ns = start + QUEUED_CYCLE + 30500;
    kgw_tx_frame kept;
    kgw_tx_frame next;
    bit [15:0] kept_number;
    bit [15:0] next_number;
    longint open_ns;
    longint close_ns;

    // Step once the container of 91 us is built
    queued_built(label, base, kept_ns, start + step_at[v] - 2000);
    step_time(start + step_at[v], offsets[v], old_ns, new_ns);
    step_clock = time_track.step_clock;
    $display("%s: stepped from %s to %s", label, from_base(old_ns, base), from_base(new_ns, base));

    // Check both containers once the next one has had its time
    wait_until_ns(next_ns + 5000);
    kept = queued_on_time(label, base, step_clock, time_track.clock, kept_ns, kept_ns, "its container time",
                          kept_number);
    next = queued_on_time(label, base, step_clock, time_track.clock, next_ns, next_ns, "its container time",
                          next_number);
    if (kept != null && next != null && next_number != kept_number + 16'd1) begin
      error($sformatf("%s: sequence number %0d after %0d", label, next_number, kept_number));
    end
    if (next != null && (!sb.window_at(0, 7, next_ns, open_ns, close_ns) || next.offer_ns >= close_ns)) begin
      error($sformatf("%s: the container of %s was offered at %s, outside its own window", label,
                      from_base(next_ns, base), from_base(next.offer_ns, base)));
    end
    queued_dropped(label, 0);
    start += QUEUED_CYCLE;
  end

  hold_flush(0);
  sb.check_slots_until(start + 35000);
  check_counters(streams);
  $display("step_phase_kept: hold compared in %0d clocks, %0d differ from the model", hold_compared[0],
           hold_mismatches[0]);
endtask

// A step of +40 ns at 11 us into cycle 2 with no container waiting, with a packing lead of 20 us. The slot of
// B + 280.5 us fires about 340 clocks later, 18,479 ns ahead, and PACKING_LEAD is lowered to 8,000 ns right
// after that, before the container reaches the egress. The container must leave within 8 clocks of its time.
task automatic test_step_lead_lowered();
  int streams[$] = '{QUEUED_STREAM};
  longint lead = 20000;
  longint target;
  longint fire_ns;
  longint base;
  longint start;
  longint old_ns;
  longint new_ns;
  longint step_clock;
  longint fire_clock;
  int steps_before;
  bit [15:0] number;
  bit [31:0] restarts_before[PORTS];
  $display("step_lead_lowered: step of +40 ns at 11 us into a cycle, then PACKING_LEAD lowered from 20,000 to 8,000 ns just after a slot fired");
  queued_setup("step_lead_lowered", base, lead);
  start = base + 2 * QUEUED_CYCLE;
  target = start + 11000;
  fire_ns = start + 30500 - firing_lead(lead);

  // Arm the step, then write the lead as soon as the slot has fired in the stepped time
  wait_until_ns(start + 5000);
  for (int p = 0; p < PORTS; p++) reg_read(WINDOW_EGRESS[p], EGRESS_RESTART_COUNT, restarts_before[p]);
  steps_before = time_track.steps;
  step_registers(target, 40);
  reg_write(WINDOW_TIME, TIME_COMMAND / 4, TIME_COMMAND_ARM);
  step_seen(target, 40, steps_before, old_ns, new_ns);
  step_clock = time_track.step_clock;
  wait_until_ns(fire_ns);
  fire_clock = time_track.clock;
  reg_write(WINDOW_EGRESS[0], EGRESS_PACKING_LEAD, 32'd8000);
  sb.lead_change(0, start + 30500 + 1, 8000);
  $display("step_lead_lowered: stepped from %s to %s, slot fired at %s, %0d clocks after the step, PACKING_LEAD written in the %0d clocks after it",
           from_base(old_ns, base), from_base(new_ns, base), from_base(fire_ns, base), fire_clock - step_clock,
           time_track.clock - fire_clock);
  repeat (200) @(posedge clk);
  check_restarts(restarts_before, 40);

  // The slot of B + 341 us fires 6,479 ns ahead, still after the frames fed at B + 310 us
  wait_until_ns(start + QUEUED_CYCLE + 40000);
  hold_flush(0);
  void'(queued_on_time("step_lead_lowered", base, step_clock, time_track.clock, start + 30500, start + 30500,
                       "its container time", number));
  void'(queued_on_time("step_lead_lowered", base, step_clock, time_track.clock, start + 91000, start + 91000,
                       "its container time", number));
  queued_dropped("step_lead_lowered", 0);
  sb.check_slots_until(start + QUEUED_CYCLE + 35000);
  check_counters(streams);
  $display("step_lead_lowered: hold compared in %0d clocks, %0d differ from the model", hold_compared[0],
           hold_mismatches[0]);
endtask

// A step of +2^32 ns applied 3 clocks after the slot of B + 341 us fired, so that its container is built after
// the step. The 32-bit time output shows no change, so the step clock follows from the target, and the step is
// confirmed by STEP_APPLIED and by the linear time read back. The restart drops that container, counted once as
// DROP_TIME_STEP, and the slots of the new time come in their windows.
task automatic test_step_wrap_restart();
  int streams[$] = '{QUEUED_STREAM};
  longint base;
  longint start;
  longint fire_ns;
  longint target;
  longint old_ns;
  longint new_ns;
  longint step_clock;
  longint hidden;
  longint first_start;
  longint read_back;
  int steps_before;
  bit [15:0] number;
  bit [31:0] status;
  bit [31:0] nanos;
  bit [31:0] low;
  bit [31:0] high;
  bit [31:0] restarts_before[PORTS];
  $display("step_wrap_restart: step of +2^32 ns 3 clocks after the slot of 91 us fired, before its container is built");
  queued_setup("step_wrap_restart", base);
  start = base + 2 * QUEUED_CYCLE;
  fire_ns = start + 91000 - firing_lead(QUEUED_LEAD);

  // The step shows in the first clock whose time without it reaches the target, 3 clocks after the firing
  target = fire_ns + 9;
  wait_until_ns(start + 75000);
  for (int p = 0; p < PORTS; p++) reg_read(WINDOW_EGRESS[p], EGRESS_RESTART_COUNT, restarts_before[p]);
  steps_before = time_track.steps;
  step_registers(target, STEP_WRAP_NS);
  reg_write(WINDOW_TIME, TIME_COMMAND / 4, TIME_COMMAND_ARM);
  repeat (40) @(posedge clk);
  reg_read(WINDOW_TIME, TIME_STATUS / 4, status);
  if (!status[2]) error($sformatf("step_wrap_restart: time step not armed, status 0x%0h", status));
  wait_until_ns(target);
  step_clock = time_track.first_clock_at(target);
  reg_read(WINDOW_TIME, TIME_STATUS / 4, status);
  if (!status[3] || time_track.steps != steps_before) begin
    error($sformatf("step_wrap_restart: status 0x%0h and %0d steps on the time output after the target",
                    status, time_track.steps - steps_before));
    return;
  end

  // Follow the step in the models from its clock on
  time_track.hidden_step(step_clock);
  hidden = time_track.fold_step(time_track.ring[step_clock % TIME_RING] + STEP_WRAP_NS);
  if (hidden != STEP_WRAP_NS) error($sformatf("step_wrap_restart: %0d ns folded into the time", hidden));
  follow_step(STEP_WRAP_NS, old_ns, new_ns);
  $display("step_wrap_restart: slot fired at %s, stepped from %s to %s in clock %0d, %0d clocks after the firing",
           from_base(fire_ns, base), from_base(old_ns, base), from_base(new_ns, base), step_clock,
           step_clock - time_track.first_clock_at(fire_ns));
  if (old_ns >= target || old_ns + 3 < target) error($sformatf("step_wrap_restart: step applied after %s, target %s",
                                                               from_base(old_ns, base), from_base(target, base)));

  // Read the linear time back, the atomic read of the nanoseconds first
  reg_read(WINDOW_TIME, 'h00 / 4, nanos);
  reg_read(WINDOW_TIME, 'h10 / 4, low);
  reg_read(WINDOW_TIME, 'h14 / 4, high);
  read_back = longint'({high, low});
  $display("step_wrap_restart: linear time read back as %0d ns at %0d ns", read_back, time_track.linear_ns);
  if (read_back > time_track.linear_ns || read_back < time_track.linear_ns - 1000) begin
    error($sformatf("step_wrap_restart: linear time read back as %0d ns, tracked as %0d ns", read_back,
                    time_track.linear_ns));
  end
  repeat (200) @(posedge clk);
  check_restarts(restarts_before, STEP_WRAP_NS);

  // The counter starts again with the first cycle at or after the new time plus the firing lead
  first_start = cycle_floor(base, QUEUED_CYCLE, new_ns + firing_lead(QUEUED_LEAD));
  if (first_start < new_ns + firing_lead(QUEUED_LEAD)) first_start += QUEUED_CYCLE;
  $display("step_wrap_restart: the new time is %0d ns into a cycle, the next cycle starts at %s", new_ns -
           cycle_floor(base, QUEUED_CYCLE, new_ns), from_base(first_start, base));
  wait_until_ns(first_start + QUEUED_CYCLE + 40000);
  hold_flush(0);
  queued_offers("step_wrap_restart", base, step_clock, time_track.clock, start + 91000, first_start + 30500);
  void'(queued_on_time("step_wrap_restart", base, step_clock, time_track.clock, first_start + 91000,
                       first_start + 91000, "its container time", number));
  void'(queued_on_time("step_wrap_restart", base, step_clock, time_track.clock, first_start + QUEUED_CYCLE + 30500,
                       first_start + QUEUED_CYCLE + 30500, "its container time", number));
  queued_dropped("step_wrap_restart", 1);
  sb.check_slots_until(first_start + QUEUED_CYCLE + 35000);
  check_counters(streams);
  $display("step_wrap_restart: hold compared in %0d clocks, %0d differ from the model", hold_compared[0],
           hold_mismatches[0]);
endtask
