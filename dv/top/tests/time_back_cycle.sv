// Backward step longer than a cycle

task automatic test_time_back_cycle();
  ref_gate_entry entries[$];
  ref_stream entry;
  longint cycle = 125000;
  longint lead = 10000;
  longint offsets[$] = '{20000, 25000, 30000, 115000};
  int streams[$] = '{93, 90, 91, 92};
  longint base;
  longint start;
  longint old_ns;
  longint new_ns;
  longint restart_start;
  int copies = 0;
  $display("time_back_cycle: step back one cycle and 5 us, 13 us into the cycle, after the slot of stream 93 fired");
  bring_up();
  watchdog_clocks = 8_000_000;
  sched_traffic(90, 3, 2'b01, 30.0);
  entry = make_stream(93, 2'b01);
  set_stream(93, entry);
  add_exact_rule(2, 1'b0, 29'h052, stream_action(93));
  table_commit();
  step_list(entries);
  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  sched_start(0, entries, cycle, lead, 2000, 1000, offsets, streams, base);
  start_can();

  // Give stream 93 four frames for its slot at 20 us, then nothing until that slot has run again
  start = cycle_start_at(base, cycle, time_track.linear_ns) + 2 * cycle;
  wait_until_ns(start - 50000);
  for (int i = 0; i < 4; i++) begin
    can_frame frame = make_can_frame(2, 29'h052, 1'b0, 1'b0, 4'd8);
    u_can.bus[2].controller.on_receive(frame);
    wait_ns(600);
  end

  // Step back from 13 us into the cycle, when the container of 20 us waits for its window. The egress drops
  // that container, and the packer passes over its slot when the time comes round again.
  step_time(start + 13000, -(cycle + 5000), old_ns, new_ns);
  restart_start = cycle_start_at(base, cycle, new_ns + firing_lead(lead) + cycle - 1);
  $display("time_back_cycle: cycles continue at %0d ns in the new time", restart_start);
  if (restart_start != start) error($sformatf("time_back_cycle: step landed %0d ns before the cycle at %0d ns",
                                              start - new_ns, start));

  // Frames for the next cycle's slot of stream 93, once its slot at 20 us is due again
  wait_until_ns(start + 30000);
  for (int i = 0; i < 3; i++) begin
    can_frame frame = make_can_frame(2, 29'h052, 1'b0, 1'b0, 4'd8);
    u_can.bus[2].controller.on_receive(frame);
    wait_ns(600);
  end
  wait_until_ns(start + 3 * cycle + 50000);
  hold_flush(0);
  sb.check_slots_until(start + 3 * cycle);

  // Count the copies that carry the slot's container time
  foreach (tx_frames[0][0][i]) begin
    ref_container seen = new();
    if (seen.parse(tx_frames[0][0][i].data) && seen.stream == 93 && seen.container_time == start + 20000) copies++;
  end
  $display("time_back_cycle: %0d containers of stream 93 with time %0d ns, %0d containers, %0d offers checked",
           copies, start + 20000, sb.containers_seen[0], sb.offers_checked);
  if (copies != 0) error($sformatf("time_back_cycle: %0d containers for the slot of stream 93 at %0d ns, expected none",
                                   copies, start + 20000));
  queued_dropped("time_back_cycle", 1);
  check_counters(streams);
endtask
