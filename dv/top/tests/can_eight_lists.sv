// Early frames of seven launch times behind a full queue

// Base IDs from a start value whose backlog filter hash is the given one
function automatic void idle_ids_of_hash(bit [3:0] hash, int from, int count, ref bit [28:0] ids[$]);
  for (int id = from; id <= 'h7FF && ids.size() < count; id++) begin
    if (kgw_rx_pkg::key_hash(kgw_rx_pkg::order_key(1'b0, 29'(id))) == hash) ids.push_back(29'(id));
  end
endfunction

// Base IDs from a start value, one for each filter hash other than the excluded ones
function automatic void idle_ids_of_other_hashes(bit [15:0] excluded, int from, int count, ref bit [28:0] ids[$]);
  bit [15:0] used = excluded;
  for (int id = from; id <= 'h7FF && ids.size() < count; id++) begin
    bit [3:0] hash = kgw_rx_pkg::key_hash(kgw_rx_pkg::order_key(1'b0, 29'(id)));
    if (used[hash]) continue;
    used[hash] = 1'b1;
    ids.push_back(29'(id));
  end
endfunction

// One record without data in a container of its own
task automatic idle_send_one(int stream, bit [15:0] sequence_number, longint container_time, bit [28:0] id);
  ref_frame records[$];
  ref_container container;
  records.push_back(rx_record(0, id, 1'b0, 1'b0, 4'd0));
  container = rx_container(stream, sequence_number, container_time, records);
  rx_send(0, container.bytes);
endtask

task automatic test_can_eight_lists();
  int channel = 1;
  int stream = 90;
  int streams[$] = '{90};
  int early_count = 7;
  bit [3:0] large_hash = 4'h9;
  bit [28:0] large_ids[$];
  bit [28:0] early_ids[$];
  ref_frame records[$];
  ref_container container;
  longint start_ns;
  longint worst_clocks;
  int at_launch;
  $display("can_eight_lists: channel 1 takes 40 records without data for launch T + 150 us, then seven one-frame");
  $display("can_eight_lists: containers for T + 50, 52, ..., 62 us, so that the backlog holds eight launch times and");
  $display("can_eight_lists: each early frame takes a queue entry by exchange; the controller answers done within 2 to 30 clocks");
  rx_bring_up(2.0e9, 2.0e9);
  rx_stream(stream, 6'(1 << channel), 0);
  table_commit();
  idle_calibrate();
  idle_ids_of_hash(large_hash, 'h100, 40, large_ids);
  idle_ids_of_other_hashes(16'(1) << large_hash, 'h010, early_count, early_ids);
  if (large_ids.size() != 40 || early_ids.size() != early_count) error("can_eight_lists: too few IDs of the wanted hashes");

  // Send the 40 records, 32 for the queue and 8 for the backlog
  start_ns = rx_linear;
  foreach (large_ids[i]) records.push_back(rx_record(0, large_ids[i], 1'b0, 1'b0, 4'd0));
  container = rx_container(stream, 16'd1, start_ns + 150_000, records);
  rx_send(0, container.bytes);
  idle_wait_unpacked("can_eight_lists", stream, 40);

  // Send the seven early frames, each with a launch time of its own
  foreach (early_ids[k]) begin
    idle_send_one(stream, 16'(2 + k), start_ns + 50_000 + 2_000 * k, early_ids[k]);
    $display("can_eight_lists: id 0x%0h, hash %0d, launches at T + %0d us", early_ids[k],
             kgw_rx_pkg::key_hash(kgw_rx_pkg::order_key(1'b0, early_ids[k])), 50 + 2 * k);
  end
  idle_wait_unpacked("can_eight_lists", stream, 40 + early_count);
  wait_ns(2000);
  idle_show_channel("can_eight_lists", channel, $sformatf("%0d us after T", (rx_linear - start_ns) / 1000));
  if (rx_linear > start_ns + 45_000) error("can_eight_lists: the early frames arrived too late for the case");

  // Let every launch pass and every frame leave
  wait_until_ns(start_ns + 70_000);
  $display("can_eight_lists: at T + 70 us, %0d frames sent", rx_delivered(channel));
  wait_until_ns(start_ns + 170_000);
  rx_drain(3_000_000);
  void'(idle_check("can_eight_lists", channel, worst_clocks, at_launch));
  idle_check_delivery("can_eight_lists", channel, 40 + early_count);
  rx_acceptance("can_eight_lists");
  rx_wrap_up(streams, 1_000_000);
endtask
