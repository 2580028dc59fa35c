// Several containers in one window

task automatic test_shared_window();
  ref_stream entry;
  ref_gate_entry entries[$];
  longint base;
  longint cycle = 400000;
  longint lead = 10000;
  longint offsets[$];
  int streams[$];
  int used[$];
  int cycles = 3;
  $display("shared_window: 512 slots of 64 streams in a %0d ns cycle, one class 7 window per cycle", cycle);
  bring_up();
  watchdog_clocks = 2_000_000;

  for (int s = 20; s < 84; s++) begin
    entry = make_stream(s, 2'b01);
    set_stream(s, entry);
  end
  for (int c = 0; c < CHANNELS; c++) add_masked_rule(c, c, 1'b0, 29'h0, {3'b111, 1'b1, 29'h0}, stream_action(20 + c));
  table_commit();

  // Slots every 760 ns in one window that closes 10 us before the cycle ends
  for (int i = 0; i < 512; i++) begin
    offsets.push_back(longint'(i) * 760);
    streams.push_back(20 + i % 64);
  end
  entries.push_back(gate(390000, 8'h80));
  entries.push_back(gate(10000, 8'h7F));
  set_calendar(0, offsets, streams);
  set_schedule(0, entries, cycle, time_track.linear_ns + 100000, lead, 0, 0, base);

  // Light traffic so that some containers carry records and push the ones behind them
  for (int c = 0; c < CHANNELS; c++) begin
    u_can.bus[c].set_rates(1.0e6, 5.0e6);
    u_can.bus[c].add_periodic_load(30.0, 29'h100 * (c + 1), 4, 1'b0, 50);
    u_can.bus[c].start();
  end

  for (int n = 1; n <= cycles; n++) begin
    wait_until_ns(base + n * cycle);
    $display("shared_window: cycle %0d, %0d containers, worst %0d clocks after a previous container", n,
             sb.containers_seen[0], sb.offer_clocks_max_shared);
  end
  sb.check_slots_until(base + cycles * cycle - 20000);
  if (sb.containers_seen[0] < 512 * (cycles - 1)) begin
    error($sformatf("shared_window: %0d containers in %0d cycles of 512 slots", sb.containers_seen[0], cycles));
  end
  used = '{20, 21, 22, 23, 24, 25};
  check_nothing_left(used, cycle + lead + 2 * sb.intake_max_ns);
endtask
