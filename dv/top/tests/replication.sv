// Replicated stream on both ports

task automatic test_replication();
  ref_stream entry;
  longint base_a;
  longint base_b;
  longint base;
  longint offsets[$] = '{20000, 70000};
  int streams[$] = '{2, 3};
  longint cycle = 125000;
  int cycles = 12;
  $display("replication: stream 2 on both ports, stream 3 on port A, listed in port A's calendar");
  bring_up();
  start_capture(0);
  start_capture(1);

  entry = make_stream(2, 2'b11);
  set_stream(2, entry);
  entry = make_stream(3, 2'b01);
  set_stream(3, entry);
  add_exact_rule(1, 1'b0, 29'h200, stream_action(2));
  add_exact_rule(1, 1'b0, 29'h201, stream_action(3));
  add_exact_rule(2, 1'b1, 29'h1234567, stream_action(2));
  table_commit();

  // Share the cycle and base time between the ports. Port B opens its window for the copy at the same offsets.
  base = time_track.linear_ns + 100000;
  begin
    longint none[$];
    int no_streams[$];
    ref_gate_entry entries[$];
    window_list(cycle, offsets, 20000, entries);
    set_calendar(0, offsets, streams);
    set_calendar(1, none, no_streams);
    set_schedule(0, entries, cycle, base, 10000, 0, 0, base_a);
    set_schedule(1, entries, cycle, base, 10000, 0, 0, base_b);
  end
  if (base_a != base_b) error($sformatf("replication: adjusted base times differ, %0d and %0d", base_a, base_b));

  // Periodic senders on channels 1 and 2
  u_can.bus[1].add_periodic(29'h200, 1'b0, 1'b1, 1'b1, 8, 60000.0, 1000.0);
  u_can.bus[1].add_periodic(29'h201, 1'b0, 1'b0, 1'b0, 4, 90000.0, 7000.0);
  u_can.bus[2].add_periodic(29'h1234567, 1'b1, 1'b1, 1'b1, 13, 45000.0, 3000.0);
  u_can.bus[1].start();
  u_can.bus[2].start();

  wait_until_ns(base_a + cycles * cycle);
  sb.check_slots_until(base_a + (cycles - 1) * cycle);
  begin
    int both = 0;
    foreach (sb.slots[key]) if (sb.slots[key].stream == 2 && sb.slots[key].seen == 2'b11) both++;
    $display("replication: %0d slots of stream 2 seen on both ports", both);
    if (both < cycles - 2) error($sformatf("replication: only %0d slots of stream 2 reached both ports", both));
  end
  finish_capture(0);
  finish_capture(1);
endtask
