// Record arrivals around a dequeue

task automatic test_queue_race();
  ref_stream entry;
  longint base;
  longint lead = 10000;
  longint cycle = 125000;
  longint offsets[$];
  int streams[$];
  int cycles = 2;
  int spacing = 16;
  int per_slot = 21;
  int handed = 0;
  bit covered[16];
  $display("queue_race: one frame on channel 0 every %0d clocks around each of 8 slots of stream 61", spacing);
  bring_up();
  watchdog_clocks = 1_500_000;

  entry = make_stream(61, 2'b01);
  set_stream(61, entry);
  add_exact_rule(0, 1'b0, 29'h600, stream_action(61));
  table_commit();
  for (int i = 0; i < 8; i++) begin
    offsets.push_back(10000 + 14000 * i);
    streams.push_back(61);
  end
  start_port(0, cycle, lead, offsets, streams, 10000, time_track.linear_ns + 100000, base);

  // Beats go out without gaps so that each frame's clock is set by the test
  u_can.vif[0].rx_gap_percent = 0;

  // Phase of the train against the firing clock steps by one per slot, over all 16 phases
  for (int k = 1; k <= cycles; k++) begin
    for (int i = 0; i < 8; i++) begin
      longint fire_ns = base + k * cycle + offsets[i] - firing_lead(lead);
      int phase = (8 * (k - 1) + i) % spacing;
      longint start_ns = fire_ns - longint'(per_slot / 2) * spacing * 3 + 30;
      wait_until_ns(start_ns);
      repeat (phase) @(posedge clk);
      covered[phase] = 1'b1;
      for (int n = 0; n < per_slot; n++) begin
        hand_over(0, 29'h600, 1'b0, 1'b0, 4'((n % 3 == 0) ? 0 : 2));
        handed++;
        repeat (spacing) @(posedge clk);
      end
    end
    $display("queue_race: cycle %0d, %0d frames handed over, %0d containers, %0d records", k, handed,
             sb.containers_seen[0], sb.records_seen);
  end

  wait_until_ns(base + (cycles + 2) * cycle);
  sb.check_slots_until(base + (cycles + 1) * cycle);
  check_nothing_left(streams, cycle + lead + sb.intake_max_ns);
  check_counters(streams);
  foreach (covered[p]) if (!covered[p]) error($sformatf("queue_race: phase %0d never driven", p));
  if (sb.records_seen != handed) error($sformatf("queue_race: %0d records packed, %0d handed over", sb.records_seen, handed));
  $display("queue_race: %0d records placed by the container around the dequeue", sb.ambiguous_taken);
  if (sb.ambiguous_taken == 0) error("queue_race: no record arrived inside the dequeue window");
  check_cells_full("queue_race");
endtask
