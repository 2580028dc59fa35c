// Launch times behind a full queue at the largest backlog limit

task automatic test_can_launch_times_255();
  string label = "can_launch_times_255";
  int channel = 4;
  int streams[$] = '{92, 93};
  bit [15:0] sequence_numbers[$] = '{16'd1, 16'd1};
  int count = BACKLOG_LIMIT_MAX;
  ref_frame records[$];
  ref_container container;
  int sizes[$];
  longint launches[$];
  int order[$];
  longint start_ns;
  longint far_launch;
  bit [31:0] counted_before;
  $display("%s: channel 4 at backlog limit 255 takes 32 frames for a launch at T + 2.6 ms, which fill its queue,", label);
  $display("%s: then 255 one-frame containers, each alone in its launch time between T + 300 us and T + 2.3 ms,", label);
  $display("%s: sent in random order of launch; the controller answers done within 2 to 30 clocks", label);
  rx_bring_up(2.0e9, 2.0e9);
  foreach (streams[s]) rx_stream(streams[s], 6'(1 << channel), 0);
  table_commit();
  egress_set_limit(channel, BACKLOG_LIMIT_MAX);
  idle_calibrate();
  read_counter(STAT_SET_CHANNEL, channel, DROP_TX_QUEUE_FULL, counted_before);

  // Fill the queue for the far launch
  start_ns = rx_linear;
  far_launch = start_ns + 2_600_000;
  repeat (kgw_rx_pkg::QUEUE_ENTRIES) records.push_back(idle_random_record());
  container = rx_container(streams[0], sequence_numbers[0]++, far_launch, records);
  rx_send(0, container.bytes);
  egress_wait_copies(label, streams, kgw_rx_pkg::QUEUE_ENTRIES, 100_000);
  wait_ns(2000);
  egress_show(label, channel, "queue filled");

  // One launch each, 2.8 us apart at the least, sent shuffled
  records.delete();
  for (int k = 0; k < count; k++) begin
    records.push_back(idle_random_record());
    sizes.push_back(1);
    launches.push_back(start_ns + 300_000 + 7_800 * k + $urandom_range(0, 5_000));
    order.push_back(k);
  end
  order.shuffle();
  $display("%s: the first three sent launch at T + %0d, %0d and %0d us", label, (launches[order[0]] - start_ns) / 1000,
           (launches[order[1]] - start_ns) / 1000, (launches[order[2]] - start_ns) / 1000);
  egress_send_groups(streams, sequence_numbers, records, sizes, launches, order);
  egress_wait_copies(label, streams, kgw_rx_pkg::QUEUE_ENTRIES + count, 400_000);
  wait_ns(2000);
  egress_show(label, channel, $sformatf("all sent at T + %0d us", (rx_linear - start_ns) / 1000));
  if (rx_linear > start_ns + 290_000) error($sformatf("%s: the frames arrived too late for the case", label));

  // Let every launch pass
  egress_progress(label, channel, start_ns, far_launch + 20_000, 250_000);
  egress_verdict(label, channel, streams, BACKLOG_LIMIT_MAX, counted_before, 3_000_000);
  rx_wrap_up(streams, 1_000_000);
endtask
