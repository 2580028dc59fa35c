// Hold level after a restart

// Set the time of day to a linear time and follow the step in the models
task automatic set_time_to(longint target_ns, output longint old_ns, output longint new_ns);
  int steps_before = time_track.steps;
  bit [31:0] restarts_before[PORTS];
  longint magnitude;
  for (int p = 0; p < PORTS; p++) reg_read(WINDOW_EGRESS[p], EGRESS_RESTART_COUNT, restarts_before[p]);
  reg_write(WINDOW_TIME, 'h30 / 4, 32'(target_ns / 1_000_000_000));
  reg_write(WINDOW_TIME, 'h34 / 4, 32'(target_ns / 1_000_000_000 >> 32));
  reg_write(WINDOW_TIME, 'h38 / 4, 32'(target_ns % 1_000_000_000));
  reg_write(WINDOW_TIME, 'h60 / 4, 32'h1);
  for (int i = 0; i < 2000 && time_track.steps == steps_before; i++) @(posedge clk);
  if (time_track.steps == steps_before) begin
    error($sformatf("no time set seen for %0d ns", target_ns));
    return;
  end
  follow_step(time_track.step_offset, old_ns, new_ns);
  if (new_ns != target_ns) error($sformatf("time set to %0d ns, expected %0d ns", new_ns, target_ns));
  magnitude = (time_track.step_offset < 0) ? -time_track.step_offset : time_track.step_offset;
  repeat (200) @(posedge clk);
  check_restarts(restarts_before, magnitude);
endtask

// Restart from a point of one cycle into entry 0 of a later cycle, by an armed step or by a time set, and show
// hold_request before the step and after the restart against the model
task automatic restart_into_entry_zero(longint base, longint cycle, longint from_offset, int k, bit by_set,
                                       ref int restarts);
  longint start = cycle_start_at(base, cycle, time_track.linear_ns) + cycle;
  longint landing = start + (k + 1) * cycle + 5000;
  longint old_ns;
  longint new_ns;
  longint step_clock;
  int differ_before = hold_mismatches[0];
  string how = by_set ? "set" : "step";
  if (by_set) begin
    wait_until_ns(start + from_offset - 1000);
    set_time_to(landing, old_ns, new_ns);
  end else begin
    step_time(start + from_offset, landing - start - from_offset, old_ns, new_ns);
  end
  step_clock = time_track.step_clock;
  wait_until_ns(new_ns + 40000);
  hold_flush(0);
  restarts++;
  $display("hold_after_restart: %s from %0d us into a cycle to 5 us into entry 0, %0d cycles on: hold %0d before, %0d, %0d and %0d at 151, 250 and 300 clocks after, model %0d, %0d clocks differ",
           how, from_offset / 1000, k + 1, hold_seen_at(0, step_clock - 1),
           hold_seen_at(0, step_clock + 151), hold_seen_at(0, step_clock + 250), hold_seen_at(0, step_clock + 300),
           hold_model_at(0, new_ns), hold_mismatches[0] - differ_before);
endtask

task automatic test_hold_after_restart();
  ref_gate_entry entries[$];
  ref_gate_entry opposite[$];
  longint none[$];
  int no_streams[$];
  longint cycle = 125000;
  longint lead = 10000;
  longint base;
  int steps[$] = '{2, 13, 40};
  int sets[$] = '{2, 40};
  int restarts = 0;
  $display("hold_after_restart: restarts from inside a held window, and from a released one, into entry 0");
  bring_up();
  watchdog_clocks = 6_000_000;
  restart_list(entries);
  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  sched_start(0, entries, cycle, lead, 2000, 500, none, no_streams, base);

  // From 100 us into a cycle, inside entry 3 with hold high, where the release of entry 4 is the latest event due
  foreach (steps[i]) restart_into_entry_zero(base, cycle, 100000, steps[i], 1'b0, restarts);
  foreach (sets[i]) restart_into_entry_zero(base, cycle, 100000, sets[i], 1'b1, restarts);

  // A list whose last event is the hold of entry 3, so that the hold is due at the landing, from 60 us into a
  // cycle with hold low
  opposite.push_back(gate(30000, 8'h3F));
  opposite.push_back(gate(20000, 8'hC0, GATE_SET_AND_HOLD));
  opposite.push_back(gate(40000, 8'h3F, GATE_SET_AND_RELEASE));
  opposite.push_back(gate(20000, 8'hC0, GATE_SET_AND_HOLD));
  opposite.push_back(gate(15000, 8'hFF));
  set_calendar(0, none, no_streams);
  arm_schedule(0, opposite, cycle, base, lead, 2000, 500, base);
  wait_until_ns(base + 1000);
  restart_into_entry_zero(base, cycle, 60000, 2, 1'b0, restarts);
  restart_into_entry_zero(base, cycle, 60000, 40, 1'b0, restarts);
  restart_into_entry_zero(base, cycle, 60000, 5, 1'b1, restarts);
  hold_flush(0);
  $display("hold_after_restart: %0d restarts, hold compared in %0d clocks, %0d differ from the model", restarts,
           hold_compared[0], hold_mismatches[0]);
endtask
