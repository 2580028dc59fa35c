// Oversize containers

task automatic test_oversize();
  ref_gate_entry entries[$];
  ref_stream entry;
  longint cycle = 125000;
  longint lead = 10000;
  longint offsets[$] = '{20000, 25000, 115000};
  int streams[$] = '{110, 111, 112};
  longint base;
  longint start;
  int dropped = 0;
  int seen_111;
  $display("oversize: class 7 limited to 300 bytes, a long container at entry and one queued before the limit");
  bring_up();
  watchdog_clocks = 6_000_000;
  sched_traffic(111, 2, 2'b01, 20.0);
  entry = make_stream(110, 2'b01);
  set_stream(110, entry);
  add_exact_rule(2, 1'b0, 29'h052, stream_action(110));
  table_commit();
  step_list(entries);
  sched_start(0, entries, cycle, lead, 2000, 1000, offsets, streams, base);
  start_can();

  // Lower the limit of class 7 and fill stream 110 with 10 long frames well before its slot
  set_class(0, 7, 1536, 300, 1'b1, 1'b1);
  start = cycle_start_at(base, cycle, time_track.linear_ns) + 2 * cycle;
  wait_until_ns(start + 20000 - firing_lead(lead) - 40000);
  for (int i = 0; i < 10; i++) begin
    can_frame frame = make_can_frame(2, 29'h052, 1'b0, 1'b1, 4'd15);
    u_can.bus[2].controller.on_receive(frame);
    wait_ns(600);
  end

  // The container of 800 bytes is dropped as it enters, and the slots behind it go out
  wait_until_ns(start + 20000 - firing_lead(lead) + 3000);
  sb.slot_dropped(110, start + 20000);
  dropped++;
  seen_111 = sb.containers_seen[0];
  wait_until_ns(start + cycle);
  check_stream_drops(110, DROP_OVERSIZE_ID, dropped);

  // Fill it again under the default limit, and lower the limit while the container waits for its window
  set_class(0, 7, 1536, 1522, 1'b1, 1'b1);
  start = cycle_start_at(base, cycle, time_track.linear_ns) + 2 * cycle;
  wait_until_ns(start + 20000 - firing_lead(lead) - 40000);
  for (int i = 0; i < 10; i++) begin
    can_frame frame = make_can_frame(2, 29'h052, 1'b0, 1'b1, 4'd15);
    u_can.bus[2].controller.on_receive(frame);
    wait_ns(600);
  end
  wait_until_ns(start + 20000 - firing_lead(lead) + 3000);
  sb.slot_dropped(110, start + 20000);
  dropped++;
  wait_until_ns(start + 20000 - 5000);
  set_class(0, 7, 1536, 300, 1'b1, 1'b1);
  wait_until_ns(start + cycle);
  check_stream_drops(110, DROP_OVERSIZE_ID, dropped);

  // Back to the default limit: stream 110 and the others flow again
  set_class(0, 7, 1536, 1522, 1'b1, 1'b1);
  wait_until_ns(start + 4 * cycle);
  sb.check_slots_until(start + 3 * cycle);
  if (sb.containers_seen[0] - seen_111 < 8) error($sformatf("oversize: only %0d containers after the first drop",
                                                            sb.containers_seen[0] - seen_111));
  check_stream_drops(110, DROP_OVERSIZE_ID, dropped);
  check_counters(streams);
endtask
