// One babbling channel against conforming streams

task automatic test_isolation();
  ref_stream entry;
  longint base;
  longint lead = 10000;
  longint cycle = 125000;
  longint offsets[$] = '{5000, 25000, 45000, 65000, 85000, 105000};
  int streams[$] = '{40, 41, 42, 43, 44, 45};
  int conforming[$] = '{41, 42, 43, 44, 45};
  int cycles = 60;
  longint bound;
  $display("isolation: channel 3 babbles ID 0x010 at 100%% load, five channels carry conforming streams");
  bring_up();
  watchdog_clocks = 4_000_000;

  foreach (streams[i]) begin
    entry = make_stream(streams[i], 2'b01);
    set_stream(streams[i], entry);
  end

  // The babbler's stream is policed to 0.2 bytes per microsecond with a burst of 200 bytes
  set_policer(1, 13107, 200);
  add_exact_rule(3, 1'b0, 29'h010, stream_action(40, 6'b0, 1));
  set_channel_default(0, stream_action(41));
  set_channel_default(1, stream_action(42));
  set_channel_default(2, stream_action(43));
  set_channel_default(4, stream_action(44));
  set_channel_default(5, stream_action(45));
  table_commit();
  start_port(0, cycle, lead, offsets, streams, 18000, time_track.linear_ns + 100000, base);

  for (int c = 0; c < CHANNELS; c++) begin
    u_can.bus[c].set_rates(1.0e6, 5.0e6);
    if (c == 3) void'(u_can.bus[c].add_babbler(29'h010, 1'b0, 1'b1, 15));
    else u_can.bus[c].add_periodic_load(60.0, 29'h200 + 29'(16 * c), 6, 1'b0, 50);
    u_can.bus[c].start();
  end

  for (int n = 10; n <= cycles; n += 10) begin
    wait_until_ns(base + n * cycle);
    $display("isolation: cycle %0d, %0d containers, %0d records, %0d frames dropped", n, sb.containers_seen[0],
             sb.records_seen, sb.frames_dropped);
  end
  for (int c = 0; c < CHANNELS; c++) u_can.bus[c].nodes[1].stop_ns = $realtime;
  $display("isolation: channel 3 load %0.1f%%", u_can.bus[3].load_percent());
  wait_until_ns(base + (cycles + 3) * cycle);
  sb.check_slots_until(base + (cycles + 2) * cycle);
  check_nothing_left(conforming, cycle + lead + sb.intake_max_ns);

  // Check the latency to the container time against one cycle plus the packing lead. Each slot has its own
  // window, so the offer may add the clock that reaches the container time and the eight of the offer rule.
  bound = cycle + lead;
  foreach (conforming[i]) begin
    longint dropped = 0;
    $display("isolation: stream %0d worst latency %0d ns to the container time, %0d ns to the offer, bound %0d ns",
             conforming[i], sb.container_latency_max_ns[conforming[i]], sb.latency_max_ns[conforming[i]], bound);
    if (sb.container_latency_max_ns[conforming[i]] > bound) begin
      error($sformatf("isolation: stream %0d latency %0d ns to the container time exceeds %0d ns", conforming[i],
                      sb.container_latency_max_ns[conforming[i]], bound));
    end
    if (sb.latency_max_ns[conforming[i]] > bound + longint'(CLOCK_NS) * (sb.offer_limit_clocks + 1)) begin
      error($sformatf("isolation: stream %0d latency %0d ns to the offer exceeds %0d ns", conforming[i],
                      sb.latency_max_ns[conforming[i]], bound + longint'(CLOCK_NS) * (sb.offer_limit_clocks + 1)));
    end
    for (int r = DROP_NO_RULE; r <= DROP_EXPIRED; r++) begin
      dropped += sb.counters.stream_count(conforming[i], r);
      if (sb.counters.stream_count(conforming[i], r) != 0) error($sformatf("isolation: stream %0d dropped frames", conforming[i]));
    end
    $display("isolation: stream %0d dropped %0d frames", conforming[i], dropped);
  end
  if (sb.counters.channel_count(3, DROP_POLICED) == 0) error("isolation: the babbler was never policed");
  check_counters(streams);
endtask
