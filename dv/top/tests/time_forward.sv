// Forward time steps during traffic, with record expiry on

task automatic test_time_forward();
  ref_gate_entry entries[$];
  ref_stream entry;
  longint cycle = 125000;
  longint lead = 10000;
  longint offsets[$] = '{20000, 25000, 115000};
  int streams[$] = '{90, 91, 92};
  longint base;
  longint start;
  longint old_ns;
  longint new_ns;
  $display("time_forward: steps forward within a cycle and by more than a cycle, records expire after 215 us");
  bring_up();
  watchdog_clocks = 8_000_000;
  sched_traffic(90, 3, 2'b01, 30.0);

  // A record waits at most 200 us of monotonic time, when the restart skips a slot of stream 92, so none of
  // them expires. Ages taken from the linear time would pass 215 us in the second and third steps.
  foreach (streams[i]) begin
    entry = make_stream(streams[i], 2'b01);
    entry.max_age = 215000;
    set_stream(streams[i], entry);
  end
  table_commit();
  step_list(entries);
  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  sched_start(0, entries, cycle, lead, 2000, 1000, offsets, streams, base);
  start_can();

  // Step 6 us forward over the firing time of the slot at 115 us, which fires late but in time
  start = cycle_start_at(base, cycle, time_track.linear_ns) + cycle;
  step_time(start + 100000, 6000, old_ns, new_ns);
  wait_until_ns(start + 2 * cycle + 50000);
  sb.check_slots_until(start + cycle + 40000);
  $display("time_forward: step 1 done, %0d containers", sb.containers_seen[0]);

  // Step 100 us forward from 5 us into a cycle, over a hold, a release and two slots of the window. Those slots
  // fire at the step and their containers wait for the next opening of class 7 at 115 us, ahead of its own.
  start = cycle_start_at(base, cycle, time_track.linear_ns) + cycle;
  step_time(start + 5000, 100000, old_ns, new_ns);
  wait_until_ns(start + 3 * cycle + 50000);
  sb.check_slots_until(start + 2 * cycle + 40000);
  $display("time_forward: step 2 done, %0d containers", sb.containers_seen[0]);

  // Step two cycles and 50 us forward from 60 us into a cycle, which restarts the schedule
  start = cycle_start_at(base, cycle, time_track.linear_ns) + cycle;
  step_time(start + 60000, 2 * cycle + 50000, old_ns, new_ns);
  wait_until_ns(cycle_start_at(base, cycle, new_ns) + 3 * cycle + 50000);
  hold_flush(0);
  sb.check_slots_until(cycle_start_at(base, cycle, new_ns) + 2 * cycle + 40000);
  $display("time_forward: step 3 done, %0d containers, %0d offers checked, hold compared in %0d clocks",
           sb.containers_seen[0], sb.offers_checked, hold_compared[0]);
  check_counters(streams);
  queued_dropped("time_forward", 0);
  foreach (streams[i]) check_stream_drops(streams[i], DROP_EXPIRED, 0);
endtask
