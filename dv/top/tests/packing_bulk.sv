// Periodic packing with host bulk traffic

// Keep both ports busy with host frames in the best-effort classes. The copies in flight are bounded, so
// account 256 never refuses a cell and every copy must arrive.
bit host_feed_stop;

task automatic host_bulk_feed();
  int copies = 0;
  int in_flight;
  while (!host_feed_stop) begin
    repeat (4) @(posedge clk);
    in_flight = copies - tx_frames[0][1].size() - tx_frames[1][1].size();
    if (in_flight < 24 && host.vif.in_queue.size() < 64) begin
      kgw_ref_host_pkg::ref_host_frame frame;
      frame = host_frame($urandom_range(3, 1), $urandom_range(5, 0), $urandom_range(1000, 60));
      void'(host_send(frame));
      copies += $countones(frame.ports());
    end
  end
endtask

task automatic test_packing_bulk();
  ref_stream entry;
  longint base;
  longint lead = 10000;
  longint cycle = 125000;
  longint offsets[$];
  int streams[$];
  int cycles = 200;
  int used[$] = '{10, 11, 12};
  longint start_clock;
  $display("packing_bulk: six channels at 80%% load and host bulk traffic, 200 cycles of %0d ns", cycle);
  bring_up();
  host_resync();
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

  // Host frames for port A, port B and both from the first cycle on
  fork
    host_bulk_feed();
  join_none

  start_clock = time_track.clock;
  for (int n = 0; n < cycles; n += 20) begin
    wait_until_ns(base + (n + 20) * cycle);
    $display("packing_bulk: cycle %0d, %0d containers, %0d records, %0d host frames on A and %0d on B, %0d errors",
             n + 20, sb.containers_seen[0], sb.records_seen, tx_frames[0][1].size(), tx_frames[1][1].size(),
             sb.errors + tb_errors);
  end
  host_feed_stop = 1'b1;
  for (int c = 0; c < CHANNELS; c++) begin
    $display("packing_bulk: channel %0d load %0.1f%%", c, u_can.bus[c].load_percent());
  end
  sb.check_slots_until(base + (cycles - 1) * cycle);
  check_nothing_left(used, cycle + lead + sb.intake_max_ns);
  check_counters(used);

  // Host frames of the run, once the last ones have left
  host_wait_sent();
  host_wait_copies();
  host_drain();
  host_check_ports(1'b1);
  host_check_counters();
  if (host_port_frames_seen < 1000) error($sformatf("packing_bulk: only %0d host frames reached the ports",
                                                    host_port_frames_seen));
  $display("packing_bulk: %0d clocks simulated in the run", time_track.clock - start_clock);
endtask
