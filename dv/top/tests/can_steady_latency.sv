// Steady streams with long latencies to one channel

// Frames sent to a channel whose launch is still ahead, and their distinct launch times
function automatic void steady_ahead(int channel, int streams[$], output int frames, output int launch_times);
  bit seen[bit [31:0]];
  frames = 0;
  foreach (streams[s]) begin
    if (!rx.unpacked.exists(streams[s])) continue;
    foreach (rx.unpacked[streams[s]][i]) begin
      kgw_rx_pkg::rx_tx_entry entry = rx.unpacked[streams[s]][i];
      if (entry.channel != channel || kgw_rx_pkg::time_reached(rx.monotonic_now, entry.own_launch)) continue;
      frames++;
      seen[entry.own_launch] = 1'b1;
    end
  end
  launch_times = seen.size();
endfunction

task automatic test_can_steady_latency();
  string label = "can_steady_latency";
  int channel = 1;
  int streams[$] = '{100, 101, 102, 103, 104, 105};
  longint latencies[$] = '{1_000_000, 1_500_000, 2_000_000, 2_500_000, 3_000_000, 4_000_000};
  bit [15:0] sequence_numbers[$];
  longint cycle_ns = 125_000;
  int cycles = 48;
  bit used[bit [29:0]];
  ref_frame ids[$];
  longint start_ns;
  bit [31:0] counted_before;
  int most_frames = 0;
  int most_launches = 0;
  $display("%s: six streams with latencies of 1, 1.5, 2, 2.5, 3 and 4 ms each send one frame per 125 us cycle", label);
  $display("%s: to channel 1 for 6 ms, 20 us apart in the cycle, so about 112 frames of as many launch times", label);
  $display("%s: wait at once; every stream uses three IDs of its own", label);
  watchdog_clocks = 10_000_000;
  rx_bring_up(2.0e9, 2.0e9);
  foreach (streams[s]) begin
    rx_stream(streams[s], 6'(1 << channel), 32'(latencies[s]));
    sequence_numbers.push_back(16'd1);
  end
  table_commit();
  idle_calibrate();
  read_counter(STAT_SET_CHANNEL, channel, DROP_TX_QUEUE_FULL, counted_before);
  repeat (3 * streams.size()) ids.push_back(egress_distinct_record(used));

  // One frame per stream and cycle, the container time taken when it is sent
  start_ns = rx_linear + 10_000;
  for (int n = 0; n < cycles; n++) begin
    foreach (streams[s]) begin
      ref_frame pick = ids[3*s+$urandom_range(0, 2)];
      ref_frame records[$];
      int frames;
      int launch_times;
      records.delete();
      wait_until_ns(start_ns + n * cycle_ns + s * 20_000);
      records.push_back(rx_record(0, pick.id, pick.ide, 1'b0, 4'd0));
      egress_send(streams[s], sequence_numbers[s], rx_linear, s % 2, records);
      steady_ahead(channel, streams, frames, launch_times);
      if (frames > most_frames) most_frames = frames;
      if (launch_times > most_launches) most_launches = launch_times;
    end
    if (n % 16 == 15) begin
      bit [31:0] dropped;
      int frames;
      int launch_times;
      read_counter(STAT_SET_CHANNEL, channel, DROP_TX_QUEUE_FULL, dropped);
      steady_ahead(channel, streams, frames, launch_times);
      $display("%s: cycle %0d, channel 1 delivered %0d frames, %0d sent wait for %0d launch times ahead, %0d counted as transmit queue full",
               label, n + 1, rx_delivered(channel), frames, launch_times, dropped - counted_before);
    end
  end
  $display("%s: all %0d frames sent, at most %0d of them waited for %0d launch times ahead at once", label,
           cycles * streams.size(), most_frames, most_launches);
  if (most_launches <= 8 + kgw_rx_pkg::QUEUE_ENTRIES) begin
    error($sformatf("%s: at most %0d launch times waited, too few for the case", label, most_launches));
  end

  // Let the last launches pass
  egress_progress(label, channel, start_ns, rx_linear + latencies[$] + 20_000, 1_000_000);
  egress_verdict(label, channel, streams, kgw_rx_pkg::BACKLOG_LIMIT_RESET, counted_before, 3_000_000);
  rx_wrap_up(streams, 1_000_000);
endtask
