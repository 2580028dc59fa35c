// One ID from several sources

task automatic test_can_same_id_mix();
  int streams[$] = '{83, 84, 85};
  int channel = 3;
  bit [28:0] repeated = 29'h123;
  bit [28:0] fill_ids[$] = '{29'h0A0, 29'h3C0, 29'h055, 29'h200, 29'h1ABCDE5};
  bit [28:0] short_ids[$] = '{29'h014, 29'h7A0};
  int rule_streams[$];
  ref_frame records[$];
  ref_container container;
  longint start_ns;
  longint full_launch;
  int sources[$];
  int expected[$];
  int matched = 0;
  int held_before;
  $display("can_same_id_mix: a 123-record container launching in 600 us fills channel 3's queue and backlog, with ID");
  $display("can_same_id_mix: 0x123 at records 40, 70 and 110. Then 0x123 comes from a local forward and from streams");
  $display("can_same_id_mix: launching 150 us and 300 us after their container time, both before the full container");
  rx_bring_up(10.0e6, 10.0e6);
  rx_stream(83, 6'(1 << channel), 0);
  rx_stream(84, 6'(1 << channel), 150_000);
  rx_stream(85, 6'(1 << channel), 300_000);
  add_exact_rule(0, 1'b0, repeated, stream_action(-1, 6'(1 << channel)));
  table_commit();
  fork
    due_first_feed_forwards();
  join_none

  // Place 0x123 past the 32 queued records only, so that each later 0x123 joins the backlog behind a backlog
  // frame of its ID and takes its launch time.
  start_ns = rx_linear;
  held_before = rx.review_same_id_held;
  full_launch = start_ns + 600_000;
  records.delete();
  for (int i = 0; i < BACKLOG_RECORDS; i++) begin
    bit [28:0] id = (i == 40 || i == 70 || i == 110) ? repeated : fill_ids[$urandom_range(0, fill_ids.size() - 1)];
    records.push_back(rx_record(0, id, id > 29'h7FF, 1'b0, 4'd0));
    if (id == repeated) expected.push_back(0);
  end
  container = rx_container(83, 16'd1, full_launch, records);
  rx_send(0, container.bytes);
  wait_ns(40_000);

  // The local forward, then the two shorter streams, each well after the copies before it arrived
  hand_over(0, repeated, 1'b0, 1'b0, 4'd2);
  expected.push_back(1);
  wait_ns(20_000);
  records.delete();
  records.push_back(rx_record(0, short_ids[0], 1'b0, 1'b0, 4'd1));
  records.push_back(rx_record(0, repeated, 1'b0, 1'b0, 4'd3));
  records.push_back(rx_record(0, short_ids[1], 1'b0, 1'b0, 4'd1));
  container = rx_container(84, 16'd1, rx_linear, records);
  rx_send(1, container.bytes);
  expected.push_back(2);
  wait_ns(20_000);
  records.delete();
  records.push_back(rx_record(0, repeated, 1'b0, 1'b0, 4'd4));
  container = rx_container(85, 16'd1, rx_linear, records);
  rx_send(0, container.bytes);
  expected.push_back(3);
  $display("can_same_id_mix: queued %0d and %0d in the backlog of %0d keys", rx.queued_count(channel),
           rx.backlog_count(channel), rx.backlog_keys(channel));

  wait_until_ns(full_launch - 50_000);

  // Check that each later 0x123 was held behind the backlog's
  $display("can_same_id_mix: %0d frames of 0x123 held behind a later backlog frame of the ID",
           rx.review_same_id_held - held_before);
  if (rx.review_same_id_held - held_before != 3) begin
    error($sformatf("can_same_id_mix: %0d frames of 0x123 held behind a later backlog frame of the ID, expected 3",
                    rx.review_same_id_held - held_before));
  end
  wait_until_ns(full_launch + 50_000);
  rx_drain(3_000_000);

  // Every 0x123 in arrival order: the full container's three, the local forward, stream 84, stream 85
  foreach (rx.delivered[channel][i]) begin
    kgw_rx_pkg::rx_tx_entry entry = rx.delivered[channel][i];
    if (entry.id != repeated) continue;
    if (entry.local_forward) sources.push_back(1);
    else if (entry.stream == 84) sources.push_back(2);
    else if (entry.stream == 85) sources.push_back(3);
    else sources.push_back(0);
  end
  foreach (expected[i]) if (i < sources.size() && sources[i] == expected[i]) matched++;
  $display("can_same_id_mix: 0x123 left in source order %p, expected %p", sources, expected);
  if (sources.size() != expected.size() || matched != expected.size()) begin
    error($sformatf("can_same_id_mix: 0x123 left in source order %p, expected %p", sources, expected));
  end

  // The shorter stream's other IDs took queue entries by exchange and went out at their launch
  foreach (rx.delivered[channel][i]) begin
    kgw_rx_pkg::rx_tx_entry entry = rx.delivered[channel][i];
    if (entry.stream != 84 || entry.id == repeated) continue;
    $display("can_same_id_mix: %s offered as %s, %0d clocks after its launch clock", entry.describe(),
             entry.timing.name(), entry.offer_clock - entry.eligible_clock);
  end
  $display("can_same_id_mix: %0d queue entries given back for due backlog frames", rx.given_back);
  rx_acceptance("can_same_id_mix");
  rx_wrap_up(streams, 1_000_000);
  check_counters(rule_streams);
endtask
