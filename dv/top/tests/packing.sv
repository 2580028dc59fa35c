// Periodic packing at 80% bus load

task automatic test_packing();
  ref_stream entry;
  longint base;
  longint lead = 10000;
  longint cycle = 125000;
  longint offsets[$];
  int streams[$];
  int cycles = 20;
  int used[$] = '{10, 11, 12};
  longint start_clock;
  $display("packing: six channels at 80%% load, %0d cycles of %0d ns", cycles, cycle);
  $display("packing: no host bulk traffic, which packing_bulk adds in its 200-cycle run");
  bring_up();
  watchdog_clocks = 12_000_000;

  // Streams 10 and 11 take even and odd IDs of every channel, stream 12 takes channel 0's exact IDs
  for (int s = 10; s <= 12; s++) begin
    entry = make_stream(s, 2'b01);
    entry.max_age = 20 * cycle;
    set_stream(s, entry);
  end
  add_masked_rule(0, 0, 1'b0, 29'h000, mask_any_channel(29'h1), stream_action(10));
  add_masked_rule(1, 0, 1'b0, 29'h001, mask_any_channel(29'h1), stream_action(11));
  for (int i = 0; i < 8; i++) add_exact_rule(0, 1'b0, 29'h300 + 29'(i), stream_action(12));
  table_commit();

  offsets = '{10000, 45000, 80000};
  streams = '{10, 11, 12};
  start_port(0, cycle, lead, offsets, streams, 30000, time_track.linear_ns + 100000, base);

  // Random senders at 80% of each bus, 1 Mbit/s arbitration and 5 Mbit/s data
  for (int c = 0; c < CHANNELS; c++) begin
    u_can.bus[c].set_rates(1.0e6, 5.0e6);
    if (c == 0) u_can.bus[c].add_periodic_load(80.0, 29'h300, 8, 1'b0, 50);
    else u_can.bus[c].add_periodic_load(80.0, 29'h100 * c, 8, 1'b0, 50);
    u_can.bus[c].start();
  end

  start_clock = time_track.clock;
  for (int n = 10; n <= cycles; n += 10) begin
    wait_until_ns(base + n * cycle);
    $display("packing: cycle %0d, %0d containers, %0d records, %0d errors", n, sb.containers_seen[0],
             sb.records_seen, sb.errors + tb_errors);
  end
  for (int c = 0; c < CHANNELS; c++) begin
    $display("packing: channel %0d load %0.1f%%", c, u_can.bus[c].load_percent());
  end
  sb.check_slots_until(base + (cycles - 1) * cycle);
  check_nothing_left(used, cycle + lead + sb.intake_max_ns);
  check_counters(used);
  $display("packing: %0d clocks simulated in the run", time_track.clock - start_clock);
endtask
