// Container longer than every window

task automatic test_oversize_window();
  ref_gate_entry entries[$];
  ref_stream entry;
  longint cycle = 125000;
  longint lead = 10000;
  longint offsets[$] = '{20000, 22000, 115000};
  int streams[$] = '{110, 111, 112};
  longint base;
  longint start;
  int seen_before;
  $display("oversize_window: class 7 windows of 6 us and a container of 800 bytes, inside its class's limit");
  bring_up();
  watchdog_clocks = 6_000_000;
  sched_traffic(111, 2, 2'b01, 20.0);
  entry = make_stream(110, 2'b01);
  set_stream(110, entry);
  add_exact_rule(2, 1'b0, 29'h052, stream_action(110));
  table_commit();

  // Class 7 at 20 to 26 us and 115 to 121 us, held
  entries.push_back(gate(20000, 8'h7F));
  entries.push_back(gate(6000, 8'h80, GATE_SET_AND_HOLD));
  entries.push_back(gate(89000, 8'h7F, GATE_SET_AND_RELEASE));
  entries.push_back(gate(6000, 8'h80, GATE_SET_AND_HOLD));
  entries.push_back(gate(4000, 8'h7F, GATE_SET_AND_RELEASE));
  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  sched_start(0, entries, cycle, lead, 2000, 1000, offsets, streams, base);
  start_can();

  // Fill stream 110 with 10 long frames well before its slot, for a container of 6.6 us on the wire
  start = cycle_start_at(base, cycle, time_track.linear_ns) + 2 * cycle;
  wait_until_ns(start + 20000 - firing_lead(lead) - 40000);
  for (int i = 0; i < 10; i++) begin
    can_frame frame = make_can_frame(2, 29'h052, 1'b0, 1'b1, 4'd15);
    u_can.bus[2].controller.on_receive(frame);
    wait_ns(600);
  end

  // The container can never start, so it must leave the class queue and let the slots behind it go
  wait_until_ns(start + 20000 - firing_lead(lead) + 3000);
  sb.slot_dropped(110, start + 20000);
  seen_before = sb.containers_seen[0];
  wait_until_ns(start + 4 * cycle);
  hold_flush(0);
  sb.check_slots_until(start + 3 * cycle + 30000);
  $display("oversize_window: %0d containers after the long one, %0d offers and %0d guard bands checked",
           sb.containers_seen[0] - seen_before, sb.offers_checked, sb.guard_checked);
  if (sb.containers_seen[0] - seen_before < 10) begin
    error($sformatf("oversize_window: only %0d containers after the long one", sb.containers_seen[0] - seen_before));
  end
  check_counters(streams);

  // Count the long container once as oversize
  check_stream_drops(110, DROP_OVERSIZE_ID, 1);
endtask
