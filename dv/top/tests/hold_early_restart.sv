// Hold level after a restart soon after a change is armed

// List of 200 entries: 10 us of classes 0 to 5, then 198 entries of 500 ns of classes 0 to 5, the 100th entry
// of the list releasing, and 16 us of classes 6 and 7 held. Its release is due at 58.5 us into a cycle and
// its hold at 107 us.
function automatic void early_list(ref ref_gate_entry entries[$]);
  entries.push_back(gate(10000, 8'h3F));
  for (int i = 1; i <= 198; i++) entries.push_back(gate(500, 8'h3F, (i == 99) ? GATE_SET_AND_RELEASE : GATE_SET));
  entries.push_back(gate(16000, 8'hC0, GATE_SET_AND_HOLD));
endfunction

task automatic test_hold_early_restart();
  ref_gate_entry running[$];
  ref_gate_entry next_list[$];
  longint none[$];
  int no_streams[$];
  longint cycle = 125000;
  longint lead = 10000;
  longint base;
  longint adjusted;
  longint start;
  longint landing;
  longint release_ns;
  longint release_clock;
  longint arm_clock;
  longint old_ns;
  longint new_ns;
  longint step_clock;
  longint busy_clock;
  longint end_clock;
  longint first_low = -1;
  int steps_before;
  int low_clocks = 0;
  int changed = 0;
  bit level_before;
  bit [31:0] status;
  bit [31:0] restarts_before[PORTS];
  $display("hold_early_restart: step of +375 us armed 1 us into a cycle for 1 us later, then a change to 200 entries");
  bring_up();
  restart_list(running);
  early_list(next_list);
  sched_start(0, running, cycle, lead, 2000, 500, none, no_streams, base);

  // Write the new list and the step once the list runs, well ahead of the cycle in which both are armed
  wait_until_ns(base + 1000);
  start = cycle_start_at(base, cycle, time_track.linear_ns) + 2 * cycle;
  set_calendar(0, none, no_streams);
  step_registers(start + 2000, 375000);
  for (int p = 0; p < PORTS; p++) reg_read(WINDOW_EGRESS[p], EGRESS_RESTART_COUNT, restarts_before[p]);
  steps_before = time_track.steps;
  arm_schedule(0, next_list, cycle, base, lead, 2000, 500, adjusted, start + 1000, 1'b1);
  arm_clock = time_track.first_clock_at(start + 1000);
  if (adjusted != start + cycle) error($sformatf("hold_early_restart: change armed for %0d ns, expected the next cycle at %0d ns",
                                                 adjusted, start + cycle));

  // The step lands 2 us into a cycle of the new list, past its adjusted base time
  step_seen(start + 2000, 375000, steps_before, old_ns, new_ns);
  step_clock = time_track.step_clock;
  landing = start + 3 * cycle;
  level_before = hold_seen_at(0, step_clock - 1);
  $display("hold_early_restart: stepped from %0d ns to %0d ns, %0d clocks after the arm, hold %0d before the step",
           old_ns, new_ns, step_clock - arm_clock, level_before);
  if (new_ns < landing + 2000 || new_ns > landing + 2006) begin
    error($sformatf("hold_early_restart: landed at %0d ns, expected %0d ns", new_ns, landing + 2000));
  end
  if (step_clock - arm_clock >= 3 * next_list.size()) begin
    error($sformatf("hold_early_restart: the step came %0d clocks after the arm, when the walk of %0d entries may have ended",
                    step_clock - arm_clock, next_list.size()));
  end

  // Find the end of the restart from STATUS bit 4. A read shows the state of the clock it was taken in, a few
  // clocks before it returns.
  busy_clock = step_clock;
  do begin
    reg_read(WINDOW_EGRESS[0], EGRESS_STATUS, status);
    if (status[4]) busy_clock = time_track.clock;
  end while (status[4] && time_track.clock < step_clock + 100000);
  end_clock = time_track.clock;
  $display("hold_early_restart: restart ended between clocks %0d and %0d after the step, status 0x%0h", busy_clock - step_clock,
           end_clock - step_clock, status);
  if (status[4]) error("hold_early_restart: the restart did not end within 100,000 clocks");

  // A restart that waits for the walk of a list lasts at most 1,030 clocks for 256 entries
  if (end_clock - step_clock > 1030) begin
    error($sformatf("hold_early_restart: the restart lasted up to %0d clocks, more than the 1,030 of a list of 256 entries",
                    end_clock - step_clock));
  end
  if (status[2]) error("hold_early_restart: the change is still armed after the restart");

  release_ns = landing + 58500;
  wait_until_ns(release_ns + 20000);
  release_clock = time_track.first_clock_at(release_ns);

  // During the restart hold_request keeps its level
  for (longint k = step_clock; k < busy_clock - 8; k++) if (hold_seen_at(0, k) != level_before) changed++;
  if (changed > 0) error($sformatf("hold_early_restart: hold_request left %0d during %0d clocks of the restart", level_before,
                                   changed));

  // From the end of the restart the latest event due is the new list's hold at 107 us into the previous cycle
  for (longint k = end_clock + 3; k < release_clock + 2; k++) begin
    if (hold_seen_at(0, k) == 1'b1) continue;
    low_clocks++;
    if (first_low < 0) first_low = k;
  end
  $display("hold_early_restart: hold_request 1 in %0d of %0d clocks from the end of the restart to the release at 58.5 us",
           release_clock + 2 - end_clock - 3 - low_clocks, release_clock + 2 - end_clock - 3);
  if (low_clocks > 0) begin
    error($sformatf("hold_early_restart: hold_request is 0 in %0d clocks from clock %0d (%0d ns) on, between the end of the restart and the release at %0d ns, where the hold at 107 us into the previous cycle is due",
                    low_clocks, first_low - step_clock, time_track.ring[first_low % TIME_RING], release_ns));
  end

  // Compare the rest with the model, the release included
  hold_high_water[0] = -1;
  check_hold_clocks(0, end_clock + 3, time_track.clock - 1);
  $display("hold_early_restart: hold compared in %0d clocks after the restart, %0d differ from the model",
           hold_compared[0], hold_mismatches[0]);
  check_restarts(restarts_before, 375000);
endtask
