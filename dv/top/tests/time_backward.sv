// Backward time steps

// Gate list with class 7 at 20 to 40 us and 115 us to the cycle end, held, and three slots in it
function automatic void step_list(ref ref_gate_entry entries[$]);
  entries.push_back(gate(20000, 8'h7F));
  entries.push_back(gate(20000, 8'h80, GATE_SET_AND_HOLD));
  entries.push_back(gate(75000, 8'h7F, GATE_SET_AND_RELEASE));
  entries.push_back(gate(10000, 8'h80, GATE_SET_AND_HOLD));
endfunction

// Cycle start at or before a time of a running schedule
function automatic longint cycle_start_at(longint base, longint cycle, longint time_ns);
  return base + ((time_ns - base) / cycle) * cycle;
endfunction

task automatic test_time_backward();
  ref_gate_entry entries[$];
  longint cycle = 125000;
  longint lead = 10000;
  longint offsets[$] = '{20000, 25000, 115000};
  int streams[$] = '{90, 91, 92};
  longint base;
  longint start;
  longint old_ns;
  longint new_ns;
  int seen_before;
  $display("time_backward: steps back within an entry, across entries, and by more than a cycle");
  bring_up();
  watchdog_clocks = 8_000_000;
  sched_traffic(90, 3, 2'b01, 30.0);
  step_list(entries);
  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  sched_start(0, entries, cycle, lead, 2000, 1000, offsets, streams, base);
  start_can();

  // Step back 30 us from 80 us into a cycle, staying inside the entry in force
  start = cycle_start_at(base, cycle, time_track.linear_ns) + cycle;
  step_time(start + 80000, -30000, old_ns, new_ns);
  wait_until_ns(start + 2 * cycle + 50000);
  sb.check_slots_until(start + cycle + 40000);
  $display("time_backward: step 1 done, %0d containers", sb.containers_seen[0]);

  // Step back 35 us from 45 us into a cycle, to before the class 7 window that has just run
  start = cycle_start_at(base, cycle, time_track.linear_ns) + cycle;
  step_time(start + 45000, -35000, old_ns, new_ns);
  seen_before = containers_at_step;
  wait_until_ns(old_ns);
  if (sb.containers_seen[0] != seen_before) begin
    error($sformatf("time_backward: %0d containers sent while the time ran again up to %0d ns",
                    sb.containers_seen[0] - seen_before, old_ns));
  end
  wait_until_ns(start + 2 * cycle + 50000);
  sb.check_slots_until(start + cycle + 40000);
  $display("time_backward: step 2 done, %0d containers", sb.containers_seen[0]);

  // Step back two cycles and 10 us from 70 us into a cycle, which restarts the schedule
  start = cycle_start_at(base, cycle, time_track.linear_ns) + cycle;
  step_time(start + 70000, -(2 * cycle + 10000), old_ns, new_ns);
  wait_until_ns(cycle_start_at(base, cycle, new_ns) + 3 * cycle + 50000);
  hold_flush(0);
  sb.check_slots_until(cycle_start_at(base, cycle, new_ns) + 2 * cycle + 40000);
  $display("time_backward: step 3 done, %0d containers, %0d offers checked, hold compared in %0d clocks",
           sb.containers_seen[0], sb.offers_checked, hold_compared[0]);
  check_counters(streams);
endtask
