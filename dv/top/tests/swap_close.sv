// Swap that closes class 7

task automatic test_swap_close();
  ref_gate_entry old_list[$];
  ref_gate_entry new_list[$];
  longint cycle = 125000;
  longint lead = 10000;
  longint old_offsets[$] = '{50000, 92000, 95000};
  longint new_offsets[$] = '{10000, 20000, 30000};
  int streams[$] = '{80, 82, 81};
  int new_streams[$] = '{81, 82, 80};
  longint base;
  longint swap_base;
  longint adjusted;
  ref_stream entry;
  $display("swap_close: a swap at 100 us into a class 7 window, with a long container due 5 us before it");
  bring_up();
  watchdog_clocks = 6_000_000;
  sched_traffic(80, 1, 2'b01, 20.0);
  entry = make_stream(81, 2'b01);
  set_stream(81, entry);
  entry = make_stream(82, 2'b01);
  set_stream(82, entry);
  add_exact_rule(2, 1'b0, 29'h052, stream_action(81));
  add_exact_rule(3, 1'b0, 29'h053, stream_action(81));
  add_exact_rule(4, 1'b0, 29'h054, stream_action(82));
  table_commit();

  // Old list: one class 7 window from 50 us to the cycle end, hold released before it and never raised
  old_list.push_back(gate(50000, 8'h7F, GATE_SET_AND_RELEASE));
  old_list.push_back(gate(75000, 8'h80));

  // New list: class 6 only at its start, held, then class 7, then released
  new_list.push_back(gate(10000, 8'h40, GATE_SET_AND_HOLD));
  new_list.push_back(gate(40000, 8'h80));
  new_list.push_back(gate(75000, 8'h7F, GATE_SET_AND_RELEASE));

  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  sched_start(0, old_list, cycle, lead, 3000, 1000, old_offsets, streams, base);
  start_can();

  // Arm the swap for 100 us into the window two cycles ahead, with other advances
  wait_until_ns(base + cycle + 20000);
  swap_base = base + 2 * cycle + 100000;
  set_calendar(0, new_offsets, new_streams);
  arm_schedule(0, new_list, cycle, swap_base, lead, 4000, 2000, adjusted);
  if (adjusted != swap_base) error($sformatf("swap_close: base %0d ns adjusted to %0d ns", swap_base, adjusted));

  // Stream 80's last old slot gets one frame 2 us inside its edge and one 2 us outside it, which must wait
  // for the new calendar. Channel 5's masked rule maps the frames to stream 80.
  place_frame(80, 5, 29'h050, 1'b0, 4'd8, swap_base - 50000 - lead, -2000, swap_base - 50000);
  place_frame(80, 5, 29'h050, 1'b0, 4'd8, swap_base - 50000 - lead, 2000, swap_base + 30000);

  // Give stream 81's slot 5 us before the swap a long container that cannot end before it. The 18 long
  // frames and the short frame on channel 3 fill 1,388 of the 1,476 record bytes, so the short frame 2 us
  // outside the edge would still fit. The six long frames after the edge go in the first new slot.
  $display("swap_close: handing over 24 long frames around the edge of the slot at %0d ns", swap_base - 5000);
  for (int i = 0; i < 18; i++) begin
    place_frame(81, 2, 29'h052, 1'b1, 4'd15, swap_base - 5000 - lead, -2000 - 600 * (17 - i), swap_base - 5000);
    if (i == 11) begin
      // Stream 82 gets one short frame 2 us inside the edge of its slot 8 us before the swap
      place_frame(82, 4, 29'h054, 1'b0, 4'd8, swap_base - 8000 - lead, -2000, swap_base - 8000);
    end
  end
  place_frame(81, 3, 29'h053, 1'b0, 4'd8, swap_base - 5000 - lead, -1500, swap_base - 5000);
  place_frame(82, 4, 29'h054, 1'b0, 4'd8, swap_base - 8000 - lead, 2000, swap_base + 20000);
  place_frame(81, 3, 29'h053, 1'b0, 4'd8, swap_base - 5000 - lead, 2000, swap_base + 10000);
  for (int i = 0; i < 6; i++) begin
    place_frame(81, 2, 29'h052, 1'b1, 4'd15, swap_base - 5000 - lead, 2600 + 600 * i, swap_base + 10000);
  end

  // New side, 2 us on either side of the edge of each stream's first new slot. Stream 81's edge is the swap.
  place_frame(81, 3, 29'h053, 1'b0, 4'd8, swap_base + 10000 - lead, -2000, swap_base + 10000);
  place_frame(81, 3, 29'h053, 1'b0, 4'd8, swap_base + 10000 - lead, 2000, swap_base + cycle + 10000);
  place_frame(82, 4, 29'h054, 1'b0, 4'd8, swap_base + 20000 - lead, -2000, swap_base + 20000);
  place_frame(82, 4, 29'h054, 1'b0, 4'd8, swap_base + 20000 - lead, 2000, swap_base + cycle + 20000);
  place_frame(80, 5, 29'h050, 1'b0, 4'd8, swap_base + 30000 - lead, -2000, swap_base + 30000);
  place_frame(80, 5, 29'h050, 1'b0, 4'd8, swap_base + 30000 - lead, 2000, swap_base + cycle + 30000);

  wait_until_ns(swap_base + 2 * cycle + 50000);
  hold_flush(0);
  sb.check_slots_until(swap_base + cycle + 40000);
  check_placed("swap_close");
  begin
    bit found = 1'b0;
    foreach (tx_frames[0][0][i]) begin
      kgw_tx_frame frame = tx_frames[0][0][i];
      if (frame.data.size() > 1000 && frame.offer_ns > swap_base - 8000 && frame.offer_ns < swap_base + 20000) begin
        found = 1'b1;
        $display("swap_close: the long container of %0d bytes was offered at %0d ns, %0d ns after the swap",
                 frame.data.size(), frame.offer_ns, frame.offer_ns - swap_base);
        if (frame.offer_ns < swap_base + 10000) error("swap_close: long container offered before class 7 reopened");
      end
    end
    if (!found) error("swap_close: no long container near the swap");
  end
  $display("swap_close: %0d offers and %0d guard bands checked, hold compared in %0d clocks", sb.offers_checked,
           sb.guard_checked, hold_compared[0]);
endtask
