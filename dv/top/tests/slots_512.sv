// 512 slots in shared windows

task automatic test_slots_512();
  ref_stream entry;
  ref_gate_entry entries[$];
  longint base;
  longint first_base;
  longint cycle = 400000;
  longint lead = 10000;
  longint window = 100000;
  longint offsets[$];
  int streams[$];
  longint none[$];
  int no_streams[$];
  int used[$] = '{100, 101, 102, 103, 104, 105};
  int cycles = 2;
  int first_of_window = 0;
  int following = 0;
  kgw_tx_frame previous;
  $display("slots_512: 512 slots of 128 streams in a %0d ns cycle, four class 7 windows of 128 containers", cycle);
  bring_up();
  watchdog_clocks = 2_500_000;

  for (int s = 100; s < 228; s++) begin
    entry = make_stream(s, 2'b01);
    set_stream(s, entry);
  end
  for (int c = 0; c < CHANNELS; c++) add_masked_rule(c, c, 1'b0, 29'h0, {3'b111, 1'b1, 29'h0}, stream_action(100 + c));
  table_commit();

  // Each window opens for 98 us, and its 128 slots come every 600 ns, faster than an empty container's 672 ns
  for (int w = 0; w < 4; w++) begin
    for (int j = 0; j < 128; j++) begin
      offsets.push_back(w * window + j * 600);
      streams.push_back(100 + j);
    end
    entries.push_back(gate(98000, 8'h80));
    entries.push_back(gate(2000, 8'h7F));
  end
  set_calendar(0, none, no_streams);
  set_schedule(0, entries, cycle, time_track.linear_ns + 100000, lead, 0, 0, first_base);
  wait_until_ns(first_base + 1000);
  set_calendar(0, offsets, streams);
  set_schedule(0, entries, cycle, first_base, lead, 0, 0, base);

  // Light traffic on the first stream of each channel lengthens some containers
  for (int c = 0; c < CHANNELS; c++) begin
    u_can.bus[c].set_rates(1.0e6, 5.0e6);
    u_can.bus[c].add_periodic_load(15.0, 29'h100 * (c + 1), 2, 1'b0, 50);
    u_can.bus[c].start();
  end

  for (int n = 1; n <= cycles; n++) begin
    wait_until_ns(base + n * cycle);
    $display("slots_512: cycle %0d, %0d containers, worst %0d clocks after an opening, %0d after a previous container", n,
             sb.containers_seen[0], sb.offer_clocks_max, sb.offer_clocks_max_shared);
  end
  stop_traffic();
  wait_until_ns(base + cycles * cycle + window);
  sb.check_slots_until(base + cycles * cycle);
  check_nothing_left(used, cycle + lead + 2 * sb.intake_max_ns);
  check_counters(used);

  // Containers that open a window and those that follow the previous one's last word
  foreach (tx_frames[0][0][i]) begin
    kgw_tx_frame frame = tx_frames[0][0][i];
    if (frame.offer_ns < base) continue;
    if (previous != null && frame.offer_ns - previous.last_ns < 200) following++;
    else first_of_window++;
    previous = frame;
  end
  $display("slots_512: %0d containers opened a window, %0d followed another", first_of_window, following);
  if (sb.containers_seen[0] < 512 * (cycles - 1)) error($sformatf("slots_512: %0d containers in %0d cycles", sb.containers_seen[0], cycles));
  if (first_of_window < 4 * (cycles - 1)) error($sformatf("slots_512: only %0d containers opened a window", first_of_window));
  if (following < 100 * 4 * (cycles - 1)) error($sformatf("slots_512: only %0d containers followed another", following));
endtask
