// Gate-list swaps at several phases

task automatic test_swap_phases();
  ref_gate_entry list_one[$];
  ref_gate_entry list_two[$];
  longint cycle = 125000;
  longint lead = 10000;
  longint offsets_one[$] = '{20000, 25000, 115000};
  longint offsets_two[$] = '{0, 50000, 60000};
  int streams[$] = '{70, 71, 72};
  longint base;
  longint adjusted;
  longint boundary;
  $display("swap_phases: four swaps between two lists, each armed at another phase of the running cycle");
  bring_up();
  watchdog_clocks = 8_000_000;
  sched_traffic(70, 3, 2'b01, 30.0);

  // List one: class 7 at 20 to 40 us and 115 us to the cycle end, held, released in between
  list_one.push_back(gate(20000, 8'h7F));
  list_one.push_back(gate(20000, 8'h80, GATE_SET_AND_HOLD));
  list_one.push_back(gate(75000, 8'h7F, GATE_SET_AND_RELEASE));
  list_one.push_back(gate(10000, 8'h80, GATE_SET_AND_HOLD));

  // List two: class 7 at 0 to 15 us, held, and at 50 to 80 us without hold
  list_two.push_back(gate(15000, 8'h80, GATE_SET_AND_HOLD));
  list_two.push_back(gate(35000, 8'h7F, GATE_SET_AND_RELEASE));
  list_two.push_back(gate(30000, 8'h80));
  list_two.push_back(gate(45000, 8'h7F));

  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  sched_start(0, list_one, cycle, lead, 2000, 1000, offsets_one, streams, base);
  start_can();

  // A base time four cycles in the past, on a cycle boundary of the running list
  wait_until_ns(base + cycle + 50000);
  $display("swap_phases: swap 1, base time in the past");
  set_calendar(0, offsets_two, streams);
  arm_schedule(0, list_two, cycle, base - 4 * cycle, lead, 2500, 1500, adjusted);
  base = adjusted;

  // A boundary 12 us ahead of the arm, inside the lead and margin, so the next one is taken
  boundary = base + 2 * cycle;
  wait_until_ns(base + cycle + 50000);
  $display("swap_phases: swap 2, base time 12 us after the arm");
  set_calendar(0, offsets_one, streams);
  arm_schedule(0, list_one, cycle, boundary, lead, 2000, 1000, adjusted, boundary - 12000);
  if (adjusted != boundary + cycle) error($sformatf("swap_phases: swap 2 adjusted to %0d ns, expected %0d ns",
                                                     adjusted, boundary + cycle));
  base = adjusted;

  // A boundary 15.5 us ahead of the arm, just beyond the lead and margin, taken as it is
  boundary = base + 2 * cycle;
  wait_until_ns(base + cycle + 50000);
  $display("swap_phases: swap 3, base time 15.5 us after the arm");
  set_calendar(0, offsets_two, streams);
  arm_schedule(0, list_two, cycle, boundary, lead, 2500, 1500, adjusted, boundary - 15500);
  if (adjusted != boundary) error($sformatf("swap_phases: swap 3 adjusted to %0d ns, expected %0d ns", adjusted,
                                            boundary));
  base = adjusted;

  // A base time 65 us into a cycle, inside the class 7 window of the running list
  boundary = base + 2 * cycle + 65000;
  wait_until_ns(base + cycle + 50000);
  $display("swap_phases: swap 4, base time inside the running window");
  set_calendar(0, offsets_one, streams);
  arm_schedule(0, list_one, cycle, boundary, lead, 2000, 1000, adjusted);
  if (adjusted != boundary) error($sformatf("swap_phases: swap 4 adjusted to %0d ns, expected %0d ns", adjusted,
                                            boundary));
  base = adjusted;

  wait_until_ns(base + 3 * cycle);
  hold_flush(0);
  sb.check_slots_until(base + 2 * cycle + 30000);
  $display("swap_phases: %0d containers, %0d offers and %0d guard bands checked, hold compared in %0d clocks",
           sb.containers_seen[0], sb.offers_checked, sb.guard_checked, hold_compared[0]);
  if (sb.containers_seen[0] < 30) error($sformatf("swap_phases: only %0d containers", sb.containers_seen[0]));
endtask
