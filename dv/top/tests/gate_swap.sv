// Gate-list and calendar swap

task automatic test_gate_swap();
  ref_stream entry;
  ref_gate_entry first[$];
  ref_gate_entry second[$];
  longint cycle = 125000;
  longint lead = 10000;
  longint hold_advance = 2000;
  longint release_advance = 1000;
  longint first_offsets[$] = '{20000, 25000, 117000};
  longint second_offsets[$] = '{3000, 10000, 117000};
  int streams[$] = '{50, 51, 52};
  longint base;
  longint swap_base;
  longint adjusted;
  $display("gate_swap: hold and release schedule, then a swap whose new list closes class 7 at its base time");
  $display("gate_swap: class 7 containers only, with no preemptable host frames");
  bring_up();
  watchdog_clocks = 3_000_000;

  foreach (streams[i]) begin
    entry = make_stream(streams[i], 2'b01);
    set_stream(streams[i], entry);
  end
  set_channel_default(0, stream_action(50));
  set_channel_default(1, stream_action(51));
  add_exact_rule(2, 1'b0, 29'h052, stream_action(52));
  add_exact_rule(3, 1'b0, 29'h050, stream_action(50));
  add_exact_rule(4, 1'b0, 29'h051, stream_action(51));
  add_exact_rule(5, 1'b0, 29'h053, stream_action(52));
  table_commit();

  // First list: class 7 windows at 20 us and at the cycle end, each held, released in between
  first.push_back(gate(20000, 8'h7F));
  first.push_back(gate(20000, 8'h80, GATE_SET_AND_HOLD));
  first.push_back(gate(75000, 8'h7F, GATE_SET_AND_RELEASE));
  first.push_back(gate(10000, 8'h80, GATE_SET_AND_HOLD));

  // Second list: class 6 only at its start, held, then class 7, then released
  second.push_back(gate(3000, 8'h40, GATE_SET_AND_HOLD));
  second.push_back(gate(27000, 8'h80));
  second.push_back(gate(95000, 8'h3F, GATE_SET_AND_RELEASE));

  set_calendar(0, first_offsets, streams);
  set_schedule(0, first, cycle, time_track.linear_ns + 100000, lead, hold_advance, release_advance, base);

  u_can.bus[0].set_rates(1.0e6, 5.0e6);
  u_can.bus[1].set_rates(1.0e6, 5.0e6);
  u_can.bus[0].add_periodic_load(50.0, 29'h100, 4, 1'b0, 50);
  u_can.bus[1].add_periodic_load(50.0, 29'h180, 4, 1'b0, 50);
  u_can.bus[0].start();
  u_can.bus[1].start();

  // Arm the swap with a base time on a cycle boundary three cycles ahead
  wait_until_ns(base + cycle + 50000);
  swap_base = base + 4 * cycle;
  set_calendar(0, second_offsets, streams);
  set_schedule(0, second, cycle, swap_base, lead, hold_advance + 500, release_advance + 500, adjusted);
  if (adjusted != swap_base) error($sformatf("gate_swap: base %0d ns adjusted to %0d ns", swap_base, adjusted));

  // Old side: the last old slots of streams 50 and 51 get one frame 2 us inside their edge and one 2 us
  // outside it, which must wait for the first new slot
  place_frame(50, 3, 29'h050, 1'b0, 4'd8, swap_base - 105000 - lead, -2000, swap_base - 105000);
  place_frame(50, 3, 29'h050, 1'b0, 4'd8, swap_base - 105000 - lead, 2000, swap_base + 3000);
  place_frame(51, 4, 29'h051, 1'b0, 4'd8, swap_base - 100000 - lead, -2000, swap_base - 100000);
  place_frame(51, 4, 29'h051, 1'b0, 4'd8, swap_base - 100000 - lead, 2000, swap_base + 10000);

  // Give stream 52's last slot before the swap a long container that cannot end before it. The 18 long
  // frames and the short frame on channel 5 fill 1,388 of the 1,476 record bytes, so the short frame 2 us
  // outside the edge would still fit. Long frames are spaced so that the intake buffer of two largest
  // frames never fills, and the six after the edge go in the first new slot.
  $display("gate_swap: handing over 24 long frames around the edge of the slot at %0d ns", swap_base - 8000);
  for (int i = 0; i < 18; i++) begin
    place_frame(52, 2, 29'h052, 1'b1, 4'd15, swap_base - 8000 - lead, -2000 - 600 * (17 - i), swap_base - 8000);
  end
  place_frame(52, 5, 29'h053, 1'b0, 4'd8, swap_base - 8000 - lead, -1500, swap_base - 8000);
  place_frame(52, 5, 29'h053, 1'b0, 4'd8, swap_base - 8000 - lead, 2000, swap_base + 117000);
  for (int i = 0; i < 6; i++) begin
    place_frame(52, 2, 29'h052, 1'b1, 4'd15, swap_base - 8000 - lead, 2600 + 600 * i, swap_base + 117000);
  end

  // New side: stream 50's first new slot has its edge before the calendar swap and stream 51's at the gate
  // list swap
  place_frame(50, 3, 29'h050, 1'b0, 4'd8, swap_base + 3000 - lead, -2000, swap_base + 3000);
  place_frame(50, 3, 29'h050, 1'b0, 4'd8, swap_base + 3000 - lead, 2000, swap_base + cycle + 3000);
  place_frame(51, 4, 29'h051, 1'b0, 4'd8, swap_base + 10000 - lead, -2000, swap_base + 10000);
  place_frame(51, 4, 29'h051, 1'b0, 4'd8, swap_base + 10000 - lead, 2000, swap_base + cycle + 10000);
  place_frame(52, 5, 29'h053, 1'b0, 4'd8, swap_base + 117000 - lead, -2000, swap_base + 117000);
  place_frame(52, 5, 29'h053, 1'b0, 4'd8, swap_base + 117000 - lead, 2000, swap_base + cycle + 117000);

  wait_until_ns(swap_base + 3 * cycle);
  sb.check_slots_until(swap_base + 2 * cycle + 50000);
  check_placed("gate_swap");
  check_hold(0, base, swap_base + 2 * cycle + 100000);
endtask
