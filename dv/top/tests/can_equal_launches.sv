// Many frames of one launch time behind a full queue

task automatic test_can_equal_launches();
  string label = "can_equal_launches";
  int channel = 0;
  int stream = 97;
  int streams[$] = '{97};
  bit [15:0] sequence_number = 16'd1;
  bit used[bit [29:0]];
  ref_frame records[$];
  ref_frame first_group[$];
  longint start_ns;
  longint first_launch;
  longint second_launch;
  longint far_launch;
  bit [31:0] counted_before;
  longint first_clock = -1;
  longint last_clock = -1;
  $display("%s: channel 0's queue holds 32 frames for T + 200 us, then 60 frames of other IDs arrive for", label);
  $display("%s: T + 100 us and 20 for T + 130 us, five of them with IDs of the 60; the controller answers done", label);
  $display("%s: within 2 to 30 clocks", label);
  rx_bring_up(2.0e9, 2.0e9);
  rx_stream(stream, 6'(1 << channel), 0);
  table_commit();
  idle_calibrate();
  read_counter(STAT_SET_CHANNEL, channel, DROP_TX_QUEUE_FULL, counted_before);
  start_ns = rx_linear;
  first_launch = start_ns + 100_000;
  second_launch = start_ns + 130_000;
  far_launch = start_ns + 200_000;

  // Queue, then the two launch times
  repeat (kgw_rx_pkg::QUEUE_ENTRIES) records.push_back(egress_distinct_record(used));
  egress_send(stream, sequence_number, far_launch, 0, records);
  repeat (60) first_group.push_back(egress_distinct_record(used));
  egress_send(stream, sequence_number, first_launch, 0, first_group);
  records.delete();
  for (int i = 0; i < 5; i++) begin
    ref_frame again = first_group[$urandom_range(12 * i, 12 * i + 11)];
    records.push_back(rx_record(0, again.id, again.ide, 1'b0, 4'd0));
  end
  repeat (15) records.push_back(egress_distinct_record(used));
  records.shuffle();
  egress_send(stream, sequence_number, second_launch, 0, records);
  egress_wait_copies(label, streams, kgw_rx_pkg::QUEUE_ENTRIES + 60 + 20, 100_000);
  wait_ns(2000);
  egress_show(label, channel, $sformatf("all sent at T + %0d us", (rx_linear - start_ns) / 1000));
  if (rx_linear > first_launch - 20_000) error($sformatf("%s: the frames arrived too late for the case", label));
  wait_until_ns(first_launch - 1_000);
  egress_show(label, channel, "1 us before T + 100 us");

  // Report how long the 60 took after their launch
  egress_progress(label, channel, start_ns, far_launch + 20_000, 10_000);
  foreach (rx.unpacked[stream][i]) begin
    kgw_rx_pkg::rx_tx_entry entry = rx.unpacked[stream][i];
    if (i < kgw_rx_pkg::QUEUE_ENTRIES || i >= kgw_rx_pkg::QUEUE_ENTRIES + 60 || entry.offer_clock < 0) continue;
    if (first_clock < 0 || entry.offer_clock < first_clock) first_clock = entry.offer_clock;
    if (entry.done_clock > last_clock) last_clock = entry.done_clock;
  end
  $display("%s: the 60 frames of T + 100 us went from clock %0d to %0d, %0d clocks after their launch clock %0d",
           label, first_clock, last_clock, last_clock - idle_launch_clock(32'(rx.unpacked[stream][32].own_launch)),
           idle_launch_clock(32'(rx.unpacked[stream][32].own_launch)));
  egress_verdict(label, channel, streams, kgw_rx_pkg::BACKLOG_LIMIT_RESET, counted_before, 3_000_000);
  rx_wrap_up(streams, 1_000_000);
endtask
