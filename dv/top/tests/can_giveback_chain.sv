// Queue entry given back ahead of later frames of its ID

task automatic test_can_giveback_chain();
  string label = "can_giveback_chain";
  int channel = 5;
  int stream = 96;
  int streams[$] = '{96};
  bit [15:0] sequence_number = 16'd1;
  bit used[bit [29:0]];
  ref_frame k_record;
  ref_frame records[$];
  bit [29:0] k_key;
  bit [15:0] held_hashes;
  longint start_ns;
  longint early_launch;
  bit [31:0] counted_before;
  int k_copies[$];
  $display("%s: channel 5's queue holds 31 frames for T + 300 us and one of ID k for T + 400 us, the latest. Behind", label);
  $display("%s: it wait k for T + 150 us, six other IDs for T + 500 us and k for T + 600 us. Then 32 frames for", label);
  $display("%s: T + 150 us and eight for T + 170 us arrive, one of them k, so every queue entry must be given back", label);
  rx_bring_up(2.0e9, 2.0e9);
  rx_stream(stream, 6'(1 << channel), 0);
  table_commit();
  idle_calibrate();
  read_counter(STAT_SET_CHANNEL, channel, DROP_TX_QUEUE_FULL, counted_before);
  start_ns = rx_linear;
  early_launch = start_ns + 150_000;

  // The early frames take IDs on other hashes than k and the waiting IDs, so that they share no ID with them
  k_record = idle_random_record();
  k_key = kgw_rx_pkg::order_key(k_record.ide, k_record.id);
  used[k_key] = 1'b1;
  held_hashes = 16'(1) << kgw_rx_pkg::key_hash(k_key);
  $display("%s: k is id 0x%0h%s", label, k_record.id, k_record.ide ? " extended" : "");

  // Queue: 31 frames, then k, the latest launch
  repeat (31) records.push_back(egress_distinct_record(used));
  egress_send(stream, sequence_number, start_ns + 300_000, 0, records);
  records = '{k_record};
  egress_send(stream, sequence_number, start_ns + 400_000, 0, records);

  // Backlog: k with an earlier launch of its own, six other IDs, k again
  records = '{rx_record(0, k_record.id, k_record.ide, 1'b0, 4'd0)};
  egress_send(stream, sequence_number, early_launch, 0, records);
  records.delete();
  repeat (6) begin
    records.push_back(egress_record_of_hashes(used, ~held_hashes));
    held_hashes[kgw_rx_pkg::key_hash(kgw_rx_pkg::order_key(records[$].ide, records[$].id))] = 1'b1;
  end
  egress_send(stream, sequence_number, start_ns + 500_000, 0, records);
  records = '{rx_record(0, k_record.id, k_record.ide, 1'b0, 4'd0)};
  egress_send(stream, sequence_number, start_ns + 600_000, 0, records);

  // Earlier launches: 32 frames, then seven and k
  records.delete();
  repeat (32) records.push_back(egress_record_of_hashes(used, ~held_hashes));
  egress_send(stream, sequence_number, early_launch, 0, records);
  records.delete();
  repeat (7) records.push_back(egress_record_of_hashes(used, ~held_hashes));
  records.push_back(rx_record(0, k_record.id, k_record.ide, 1'b0, 4'd0));
  egress_send(stream, sequence_number, start_ns + 170_000, 0, records);
  egress_wait_copies(label, streams, 31 + 1 + 1 + 6 + 1 + 32 + 8, 100_000);
  wait_ns(2000);
  egress_show(label, channel, $sformatf("all sent at T + %0d us", (rx_linear - start_ns) / 1000));
  if (rx_linear > early_launch - 20_000) error($sformatf("%s: the frames arrived too late for the case", label));

  // Just before the early launch every queue entry should hold an early frame
  wait_until_ns(early_launch - 1_000);
  egress_show(label, channel, "1 us before T + 150 us");
  egress_progress(label, channel, start_ns, start_ns + 620_000, 50_000);

  // ID k in arrival order, each at the launch it may take
  foreach (rx.unpacked[stream][i]) if (rx.unpacked[stream][i].key == k_key) k_copies.push_back(i);
  foreach (k_copies[n]) begin
    kgw_rx_pkg::rx_tx_entry entry = rx.unpacked[stream][k_copies[n]];
    $display("%s: k frame %0d of %0d, own launch T + %0d us, offered at clock %0d, done at clock %0d", label, n + 1,
             k_copies.size(), longint'(32'(entry.own_launch - rx.unpacked[stream][0].own_launch + 32'd300_000)) / 1000,
             entry.offer_clock, entry.done_clock);
    if (n > 0 && entry.offer_clock >= 0 && entry.offer_clock <= rx.unpacked[stream][k_copies[n-1]].done_clock) begin
      error($sformatf("%s: k frame %0d offered at clock %0d, before frame %0d was done", label, n + 1,
                      entry.offer_clock, n));
    end
  end
  if (k_copies.size() != 4) error($sformatf("%s: %0d frames of k unpacked, expected 4", label, k_copies.size()));
  egress_verdict(label, channel, streams, kgw_rx_pkg::BACKLOG_LIMIT_RESET, counted_before, 3_000_000);
  rx_wrap_up(streams, 1_000_000);
endtask
