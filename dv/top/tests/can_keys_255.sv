// Many keys behind a full queue at the largest backlog limit

task automatic test_can_keys_255();
  string label = "can_keys_255";
  int channel = 3;
  int streams[$] = '{94, 95};
  bit [15:0] sequence_numbers[$] = '{16'd1, 16'd1};
  int count = BACKLOG_LIMIT_MAX;
  bit used[bit [29:0]];
  ref_frame records[$];
  ref_container container;
  int sizes[$];
  longint launches[$];
  int order[$];
  int placed = 0;
  int extended = 0;
  longint slot_ns;
  longint start_ns;
  longint far_launch;
  bit [31:0] counted_before;
  $display("%s: channel 3 at backlog limit 255 takes 32 frames for a launch at T + 1.6 ms, which fill its queue,", label);
  $display("%s: then 255 frames of 255 distinct base and extended IDs in containers of one to four records, each", label);
  $display("%s: container with a random launch between T + 300 us and T + 1.3 ms, sent in random order of launch", label);
  rx_bring_up(2.0e9, 2.0e9);
  foreach (streams[s]) rx_stream(streams[s], 6'(1 << channel), 0);
  table_commit();
  egress_set_limit(channel, BACKLOG_LIMIT_MAX);
  idle_calibrate();
  read_counter(STAT_SET_CHANNEL, channel, DROP_TX_QUEUE_FULL, counted_before);

  // Fill the queue for the far launch, with keys of their own
  start_ns = rx_linear;
  far_launch = start_ns + 1_600_000;
  repeat (kgw_rx_pkg::QUEUE_ENTRIES) records.push_back(egress_distinct_record(used));
  container = rx_container(streams[0], sequence_numbers[0]++, far_launch, records);
  rx_send(0, container.bytes);
  egress_wait_copies(label, streams, kgw_rx_pkg::QUEUE_ENTRIES, 100_000);
  wait_ns(2000);
  egress_show(label, channel, "queue filled");

  // Group the 255 keys, one launch per group in a slot of its own, at least 1 us apart
  records.delete();
  while (placed < count) begin
    int size = $urandom_range(1, 4);
    if (size > count - placed) size = count - placed;
    sizes.push_back(size);
    placed += size;
  end
  slot_ns = 1_000_000 / sizes.size();
  foreach (sizes[g]) begin
    launches.push_back(start_ns + 300_000 + slot_ns * g + $urandom_range(0, slot_ns - 1_000));
    order.push_back(g);
  end
  repeat (count) begin
    records.push_back(egress_distinct_record(used));
    extended += records[$].ide;
  end
  order.shuffle();
  $display("%s: %0d containers, %0d base and %0d extended IDs, launches %0d ns apart at the least", label, sizes.size(),
           count - extended, extended, slot_ns - 1_000);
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
