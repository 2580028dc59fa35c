// Forward steps past an armed base time

// Bank of the gate-list entry in force and the packer's operating calendar bank, port A
task automatic read_banks(output bit gate_bank, output bit calendar_bank, output bit armed);
  bit [31:0] egress_status;
  bit [31:0] packer_status;
  reg_read(WINDOW_EGRESS[0], EGRESS_STATUS, egress_status);
  reg_read(WINDOW_PACKER, PACKER_STATUS, packer_status);
  gate_bank = egress_status[16];
  calendar_bank = packer_status[3];
  armed = egress_status[2];
endtask

// Both banks must have changed once the step has passed the base time, and neither before it
task automatic check_banks(bit gate_before, bit calendar_before, bit swapped, string label);
  bit gate_bank;
  bit calendar_bank;
  bit armed;
  read_banks(gate_bank, calendar_bank, armed);
  $display("time_forward_armed: %s: gate-list bank %0d, calendar bank %0d, change armed %0d", label, gate_bank,
           calendar_bank, armed);
  if (gate_bank != (gate_before ^ swapped) || calendar_bank != (calendar_before ^ swapped)) begin
    error($sformatf("time_forward_armed: %s: gate-list bank %0d and calendar bank %0d, expected %0d and %0d", label,
                    gate_bank, calendar_bank, gate_before ^ swapped, calendar_before ^ swapped));
  end
  if (armed == swapped) error($sformatf("time_forward_armed: %s: change armed is %0d", label, armed));
endtask

task automatic test_time_forward_armed();
  ref_gate_entry list_one[$];
  ref_gate_entry list_two[$];
  longint cycle = 125000;
  longint lead = 10000;
  longint offsets_one[$] = '{20000, 25000, 115000};
  int streams_one[$] = '{90, 91, 92};
  longint offsets_two[$] = '{0, 50000, 60000};
  int streams_two[$] = '{91, 92, 90};
  longint base;
  longint swap_base;
  longint adjusted;
  longint start;
  longint old_ns;
  longint new_ns;
  bit gate_bank;
  bit calendar_bank;
  bit armed;
  $display("time_forward_armed: forward steps of 40 us and of two cycles and 30 us past an armed base time");
  bring_up();
  watchdog_clocks = 8_000_000;
  sched_traffic(90, 3, 2'b01, 30.0);
  step_list(list_one);

  // List two: class 7 at 0 to 15 us, held, and at 50 to 80 us without hold
  list_two.push_back(gate(15000, 8'h80, GATE_SET_AND_HOLD));
  list_two.push_back(gate(35000, 8'h7F, GATE_SET_AND_RELEASE));
  list_two.push_back(gate(30000, 8'h80));
  list_two.push_back(gate(45000, 8'h7F));
  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  sched_start(0, list_one, cycle, lead, 2000, 1000, offsets_one, streams_one, base);
  start_can();

  // Step 1: arm list two two cycles ahead, then step 40 us from 25 us before its base time. The old list's slot
  // at 115 us and the new list's slot at 0 fire at the step, and their containers wait for the opening of
  // class 7 at 50 us.
  start = cycle_start_at(base, cycle, time_track.linear_ns) + cycle;
  wait_until_ns(start + 50000);
  swap_base = start + 2 * cycle;
  set_calendar(0, offsets_two, streams_two);
  arm_schedule(0, list_two, cycle, swap_base, lead, 2500, 1500, adjusted);
  if (adjusted != swap_base) error($sformatf("time_forward_armed: base %0d ns adjusted to %0d ns", swap_base,
                                             adjusted));
  read_banks(gate_bank, calendar_bank, armed);
  step_time(swap_base - 25000, 40000, old_ns, new_ns);
  check_banks(gate_bank, calendar_bank, 1'b1, "after the step of 40 us");
  wait_until_ns(swap_base + 2 * cycle + 50000);
  sb.check_slots_until(swap_base + 2 * cycle);
  $display("time_forward_armed: step 1 done, %0d containers", sb.containers_seen[0]);

  // Step 2: arm list one back, then step two cycles and 30 us from 60 us into the cycle two before its base.
  // The restart drops the container of 60 us, which waits for its time.
  start = cycle_start_at(swap_base, cycle, time_track.linear_ns) + cycle;
  wait_until_ns(start + 20000);
  swap_base = start + 2 * cycle;
  set_calendar(0, offsets_one, streams_one);
  arm_schedule(0, list_one, cycle, swap_base, lead, 2000, 1000, adjusted);
  if (adjusted != swap_base) error($sformatf("time_forward_armed: base %0d ns adjusted to %0d ns", swap_base,
                                             adjusted));
  read_banks(gate_bank, calendar_bank, armed);
  step_time(start + 60000, 2 * cycle + 30000, old_ns, new_ns);
  check_banks(gate_bank, calendar_bank, 1'b1, "after the step of two cycles and 30 us");
  wait_until_ns(swap_base + 3 * cycle + 50000);
  hold_flush(0);
  sb.check_slots_until(swap_base + 3 * cycle);
  $display("time_forward_armed: step 2 done, %0d containers, %0d offers checked, hold compared in %0d clocks",
           sb.containers_seen[0], sb.offers_checked, hold_compared[0]);
  check_counters(streams_one);
  queued_dropped("time_forward_armed", 1);
endtask
