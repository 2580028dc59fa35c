// Unpacker tests

// Map streams with random masks and latencies
task automatic map_streams(int first, int count, int min_channels = 1);
  for (int stream = first; stream < first + count; stream++) begin
    logic [5:0] mask;
    do mask = 6'($urandom); while ($countones(mask) < min_channels);
    write_map(stream, mask, 1'b1, $urandom % 5000000);
  end
endtask

task automatic set_backpressure(int percent);
  gap_in = percent;
  stall_out = percent;
  stall_alloc = percent;
  stall_write = percent;
  stall_read = percent;
  stall_free = percent;
  stall_stat = percent;
endtask

// A few good containers of every size class
task automatic test_smoke();
  write_map(3, 6'b000101, 1'b1, 1000);
  queue_container(random_good(3, 1));
  queue_container(random_good(3, 0));
  queue_container(random_good(3, 5));
  run_and_check("smoke");
endtask

// Random good containers of 0 to 123 records for 1 to 6 channels
task automatic test_good_random();
  map_streams(0, 8);
  for (int n = 0; n < 30; n++) begin
    int records = (n % 5 == 0) ? $urandom % 124 : $urandom % 20;
    record_t list[$];
    int total = 0;
    for (int r = 0; r < records; r++) begin
      record_t record = any_record();
      if (total + record.length > CONTAINER_MAX_RECORD_BYTES) break;
      total += record.length;
      list.push_back(record);
    end
    queue_container(build_container($urandom % 8, list));
  end
  run_and_check("good_random");
endtask

// 123 smallest records to six channels, one cell requested per clock
task automatic test_max_fanout();
  record_t list[$];
  int span;
  write_map(9, 6'b111111, 1'b1, 250000);
  for (int r = 0; r < CONTAINER_MAX_RECORDS; r++) list.push_back(random_record(0, 0));
  alloc_count = 0;
  queue_container(build_container(9, list));
  run_and_check("max_fanout");
  span = int'(last_alloc_cycle - first_alloc_cycle) + 1;
  $display("[%0d] %0d allocations in %0d clocks", cycle, alloc_count, span);
  if (alloc_count != 738) fail($sformatf("%0d allocations, expected 738", alloc_count));
  if (span > 738 + 16) fail($sformatf("fan-out took %0d clocks for 738 cells", span));
  list.delete();
  for (int r = 0; r < 19; r++) list.push_back(random_record(15, 1));
  queue_container(build_container(9, list));
  run_and_check("largest records");
endtask

// One container of each malformed kind, each between good ones
task automatic test_malformed();
  record_t list[$];
  int total;
  map_streams(20, 2, 6);
  for (int round = 0; round < 4; round++) begin
    int stream = 20 + round % 2;
    list.delete();
    for (int r = 0; r < 4 + $urandom % 6; r++) list.push_back(any_record());
    total = 0;
    foreach (list[r]) total += list[r].length;

    $display("[%0d] round %0d: version, length, count, DLC, truncation", cycle, round);
    queue_container(build_container(stream, list, .version(round % 2 == 0 ? 0 : 2)));
    queue_container(random_good(stream, 2));
    queue_container(build_container(stream, list, .bytes_field(total + 4 * (1 + $urandom % 4))));
    queue_container(build_container(stream, list, .bytes_field(1480), .frame_length(1520)));
    queue_container(build_container(stream, list, .bytes_field(total - 2), .frame_length(40 + total - 2)));
    queue_container(build_container(stream, list, .bytes_field(total - 4)));
    queue_container(build_container(stream, list, .count_delta(1)));
    queue_container(build_container(stream, list, .count_delta(-1)));

    // Give one record a DLC that does not match its length
    begin
      record_t bad[$] = list;
      int position = $urandom % bad.size();
      int new_dlc;
      do new_dlc = $urandom % 16; while (record_length_of(new_dlc, bad[position].fdf) == bad[position].length);
      bad[position].dlc = new_dlc;
      bad[position].bytes[2] = {4'(new_dlc), 4'h0};
      queue_container(build_container(stream, bad));
    end

    // Cut the last record short
    begin
      int cut = 4 * (1 + $urandom % ((list[list.size()-1].length - 4) / 4));
      queue_container(build_container(stream, list, .bytes_field(total - cut), .frame_length((40 + total - cut < 60) ? 60 : 40 + total - cut)));
    end

    queue_container(random_good(stream, 3));
  end
  run_and_check("malformed");
endtask

// Several faults in one container, checked in the documented order
task automatic test_precedence();
  record_t list[$];
  record_t bad[$];
  int total = 0;

  // Build records and a copy with a bad DLC
  map_streams(30, 1, 3);
  for (int r = 0; r < 6; r++) list.push_back(random_record(8 + r, 1));
  foreach (list[r]) total += list[r].length;
  bad = list;
  bad[1].dlc = 0;
  bad[1].bytes[2] = 8'h00;

  // Queue containers with two faults each
  queue_container(build_container(30, list, .version(3), .count_delta(2)));
  queue_container(build_container(30, bad, .version(0)));
  queue_container(build_container(30, list, .bytes_field(total + 8), .count_delta(1)));
  queue_container(build_container(30, bad, .bytes_field(total + 4)));
  queue_container(build_container(30, bad, .count_delta(1)));
  queue_container(build_container(30, bad, .bytes_field(total - 4), .frame_length(36 + total)));
  queue_container(build_container(30, list, .bytes_field(total - 4), .frame_length(36 + total), .count_delta(-1)));
  queue_container(build_container(30, list, .bytes_field(total - 4), .frame_length(36 + total)));

  // Check the model's verdicts against the intended ones
  foreach (to_send[k]) begin
    drop_reason_e wanted[8] = '{DROP_BAD_VERSION, DROP_BAD_VERSION, DROP_BAD_LENGTH, DROP_BAD_LENGTH, DROP_BAD_DLC,
                                DROP_BAD_DLC, DROP_TRUNCATED, DROP_TRUNCATED};
    $display("[%0d] container %0d expects reason %0d", cycle, k, to_send[k].verdict);
    if (k < 8 && to_send[k].verdict != wanted[k]) fail($sformatf("container %0d built for reason %0d, model gives %0d", k, wanted[k], to_send[k].verdict));
  end

  run_and_check("precedence");
endtask

// Frames padded to 60 bytes, the empty container and a stray pad
task automatic test_padded();
  record_t list[$];
  map_streams(40, 1, 2);
  queue_container(random_good(40, 0));
  list.push_back(random_record(0, 0));
  queue_container(build_container(40, list));
  list.push_back(random_record(0, 0));
  queue_container(build_container(40, list));
  queue_container(build_container(40, list, .frame_length(64)));
  queue_container(build_container(40, list, .frame_length(64 + 4 * ($urandom % 4))));
  list.delete();
  list.push_back(random_record(8, 0));
  queue_container(build_container(40, list));
  queue_container(build_container(40, list, .frame_length(60)));
  list.delete();
  list.push_back(random_record(4, 0));
  queue_container(build_container(40, list, .count_delta(1)));
  queue_container(build_container(40, list, .bytes_field(8)));
  queue_container(build_container(40, list, .bytes_field(24)));
  queue_container(build_container(40, list, .bytes_field(0), .count_delta(-1)));
  foreach (to_send[k]) $display("[%0d] container %0d of %0d bytes expects reason %0d", cycle, k, to_send[k].length, to_send[k].verdict);
  run_and_check("padded");
endtask

// Refused allocations drop single copies only
task automatic test_refused();
  map_streams(50, 4, 2);
  refuse_alloc = 15;
  for (int n = 0; n < 20; n++) queue_container(random_good(50 + $urandom % 4, 1 + $urandom % 30));
  run_and_check("refused");
  $display("[%0d] %0d copies refused", cycle, total_refused);
  if (total_refused == 0) fail("no allocation was refused");
endtask

// Random stalls on every handshake
task automatic test_backpressure();
  map_streams(60, 6);
  set_backpressure(40);
  refuse_alloc = 3;
  for (int n = 0; n < 25; n++) begin
    if (n % 6 == 5) queue_container(build_container(60, '{any_record(), any_record()}, .count_delta(1)));
    else queue_container(random_good(60 + $urandom % 6, $urandom % 40));
  end
  run_and_check("backpressure");
endtask

// Reset in the middle of a container, then traffic again
task automatic test_reset_mid();
  for (int round = 0; round < 3; round++) begin
    int unsigned delay = 20 + $urandom % 600;
    map_streams(70, 1, 6);
    set_backpressure(round * 20);
    queue_container(random_good(70, 60 + $urandom % 60));
    queue_container(random_good(70, 10));
    repeat (delay) @(posedge clk);
    $display("[%0d] reset after %0d clocks of traffic", cycle, delay);
    reset_block();
    bring_up();
    set_backpressure(10);
    map_streams(70, 3);
    for (int n = 0; n < 6; n++) queue_container(random_good(70 + $urandom % 3, $urandom % 30));
    run_and_check($sformatf("after reset %0d", round));
  end
endtask

// Commit pause is reached and held while traffic runs
task automatic test_pause_commit();
  map_streams(80, 2, 2);
  for (int n = 0; n < 12; n++) queue_container(random_good(80 + n % 2, 10 + $urandom % 50));
  for (int round = 0; round < 4; round++) begin
    int waited = 0;
    repeat (50 + $urandom % 400) @(posedge clk);
    tables.pause_request <= 1'b1;
    @(posedge clk);
    while (!tables.paused) begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] paused after %0d clocks", cycle, waited);
    if (waited > 64) fail($sformatf("paused after %0d clocks", waited));
    write_map(90 + round, 6'(round + 1), 1'b1, 100 * round);
    repeat ($urandom % 100) @(posedge clk);
    if (!tables.paused) fail("paused fell while the request was held");
    tables.pause_request <= 1'b0;
    @(posedge clk);
  end
  run_and_check("pause");
endtask

// Register window and table errors
task automatic test_registers();
  int unsigned value;
  bit error;
  logic [127:0] entry;
  csr_access(1, 1, 5, value, error);
  if (!error) fail("write to a read-only register accepted");
  csr_access(0, 5, 0, value, error);
  if (!error) fail("unmapped offset answered without error");
  csr_access(0, 1023, 0, value, error);
  if (!error) fail("last offset answered without error");
  table_access(0, TABLE_RX_MAP, 256, '0, entry, error);
  if (!error) fail("map index 256 answered without error");
  table_access(1, TABLE_PACKER_STREAM, 1, '1, entry, error);
  if (!error) fail("foreign table answered without error");
  for (int stream = 0; stream < NUM_STREAMS; stream += 17) begin
    table_access(0, TABLE_RX_MAP, stream, '0, entry, error);
    if (error || entry != '0) fail($sformatf("map %0d not cleared by init: %h", stream, entry));
  end
  write_map(255, 6'b100001, 1'b1, 32'hFFFF_FFFF);
  write_map(0, 6'b000000, 1'b1, 7);
  write_map(1, 6'b111111, 1'b0, 7);
  queue_container(random_good(0, 4));
  queue_container(random_good(1, 4));
  queue_container(build_container(255, '{any_record(), any_record()}, .time_offset(-64'sh0_FFFF_FFFF + 400000)));
  run_and_check("registers");
endtask

// Launch times of one container must all be the one its first pass sampled
task automatic check_one_launch(int number, longint unsigned offset_wanted, string label);
  longint unsigned offset_seen;
  if (!sample_linear.exists(number)) begin
    fail($sformatf("%s: container %0d never sampled the time", label, number));
    return;
  end
  offset_seen = sample_linear[number] - 64'(sample_monotonic[number]);
  if (offset_seen[31:0] !== offset_wanted[31:0])
    fail($sformatf("%s: container %0d sampled the time at offset %0d, expected %0d", label, number,
                   int'(offset_seen[31:0]), int'(offset_wanted[31:0])));
  if (!launch_seen.exists(number) || launch_seen[number].size() == 0) begin
    fail($sformatf("%s: container %0d has no copy", label, number));
    return;
  end
  foreach (launch_seen[number][index]) begin
    if (launch_seen[number][index] !== expected_launch(number))
      fail($sformatf("%s: container %0d copy %0d launches at %0d, expected %0d", label, number, index,
                     launch_seen[number][index], expected_launch(number)));
  end
  $display("[%0d] %s: container %0d, %0d copies launch at %0d", cycle, label, number, launch_seen[number].size(),
           launch_seen[number][0]);
endtask

function automatic longint unsigned time_offset_now();
  return time_bus.linear_ns - 64'(time_bus.monotonic_ns);
endfunction

// Step the time while a container's copies are being made
task automatic step_during_fanout(int copies_before_step, longint offset);
  record_t list[$];
  int first_copy;
  int number;
  longint unsigned offset_before;
  for (int r = 0; r < CONTAINER_MAX_RECORDS; r++) list.push_back(random_record(0, 0));
  while (expected.size() != 0) @(posedge clk);
  first_copy = copies_seen;
  number = containers_sent;
  offset_before = time_offset_now();
  queue_container(build_container(9, list, .time_offset(100000)));
  while (copies_seen < first_copy + copies_before_step) @(posedge clk);
  $display("[%0d] stepping %0d ns after %0d copies", cycle, offset, copies_seen - first_copy);
  request_step(offset);
  while (expected.size() != 0) @(posedge clk);
  check_one_launch(number, offset_before, "step in the fan-out");
endtask

// Step a set number of clocks after a tail flit, 0 being in the clock the first pass starts
task automatic step_after_tail(int number, int delay, longint offset);
  tail_step_number = number;
  tail_step_delay = delay;
  tail_step_offset = offset;
  tail_step_armed = 1;
endtask

// Step in the clock of the launch conversion and in the clocks next to it, after the first pass sampled the time
task automatic step_around_conversion();
  record_t list[$];
  int number;
  int lead;
  longint unsigned offset_before;
  longint offsets[4] = '{3000, -2000, 6000, -4000};
  string label;
  for (int r = 0; r < CONTAINER_MAX_RECORDS; r++) list.push_back(random_record(0, 0));

  // Measure the clocks from the tail to the conversion once, without a step
  number = containers_sent;
  queue_container(build_container(9, list, .time_offset(200000)));
  run_and_check("conversion timing");
  if (!conversion_cycle_of.exists(number)) begin
    fail("no launch conversion seen");
    return;
  end
  lead = int'(conversion_cycle_of[number] - tail_cycle_of[number]);
  $display("[%0d] conversion %0d clocks after the tail flit", cycle, lead);

  // Repeat the same container with a step one clock before the conversion, in it and two clocks after it
  for (int k = -1; k <= 2; k++) begin
    label = $sformatf("step %0d clocks from the conversion", k);
    number = containers_sent;
    offset_before = time_offset_now();
    queue_container(build_container(9, list, .time_offset(200000)));
    queue_container(random_good(9, 3));
    step_after_tail(number, lead - 1 + k, offsets[k + 1]);
    run_and_check(label);
    if (!conversion_cycle_of.exists(number) || step_cycle - conversion_cycle_of[number] != longint'(k)) begin
      fail($sformatf("%s: step landed %0d clocks from the conversion", label,
                     step_cycle - conversion_cycle_of[number]));
    end
    check_one_launch(number, offset_before, label);
    check_one_launch(number + 1, offset_before + offsets[k + 1], $sformatf("container after the %s", label));
  end
endtask

task automatic test_step_fanout();
  record_t list[$];
  int number;
  longint unsigned offset_before;
  write_map(9, 6'b111111, 1'b1, 250000);
  step_during_fanout(200, 5000);
  step_during_fanout(350, -7000);
  step_during_fanout(700, 64'sd1 << 33);

  // A step in the first pass counts from the next container
  for (int r = 0; r < CONTAINER_MAX_RECORDS; r++) list.push_back(random_record(0, 0));
  number = containers_sent;
  offset_before = time_offset_now();
  queue_container(build_container(9, list, .time_offset(200000)));
  queue_container(random_good(9, 3));
  step_after_tail(number, 1, 3000);
  run_and_check("step in the first pass");
  check_one_launch(number, offset_before, "step in the first pass");
  check_one_launch(number + 1, offset_before + 3000, "container after the step");

  // A step in the clock the first pass starts is part of the time it samples
  number = containers_sent;
  offset_before = time_offset_now();
  queue_container(build_container(9, list, .time_offset(200000)));
  step_after_tail(number, 0, -2000);
  run_and_check("step as the first pass starts");
  check_one_launch(number, offset_before - 2000, "step as the first pass starts");
  step_around_conversion();
  run_and_check("step_fanout");
endtask

// Differences at both ends of the range and beyond, with the time held still
task automatic test_launch_range();
  longint differences[$];
  longint base;
  int first;
  write_map(11, 6'b010010, 1'b1, 1000);
  time_increment = 0;
  differences = '{(64'sd1 << 31) - 1, 64'sd1 << 31, -(64'sd1 << 30), -(64'sd1 << 30) - 1,
                  (64'sd1 << 32) + 100, -(64'sd1 << 32) + 100, 64'sd1 << 40, -(64'sd1 << 40),
                  -5000, 0, 64'sh7FFF_FFFF_FFFF_0000, 64'sh8000_0000_0000_1000};
  first = containers_sent;
  foreach (differences[index]) begin
    base = differences[index] - 1000;
    queue_container(build_container(11, '{any_record(), any_record()}, .time_offset(base)));
    $display("[%0d] container %0d: difference %0d, expected reason %0d", cycle, first + index, differences[index],
             to_send[to_send.size()-1].verdict);
  end
  run_and_check("launch range");
  for (int index = 0; index < differences.size(); index++) begin
    bit wanted = index == 0 || index == 2 || index == 8 || index == 9;
    if (range_ok_of[first + index] != wanted)
      fail($sformatf("container %0d: model range verdict %0d, expected %0d", first + index, range_ok_of[first + index],
                     wanted));
    if (wanted) check_one_launch(first + index, time_offset_now(), "in range");
  end

  // A sum that wraps the 64-bit time
  request_step(longint'(64'hFFFF_FFFF_FFFF_EC78 - time_bus.linear_ns));
  @(posedge clk);
  first = containers_sent;
  queue_container(build_container(11, '{any_record()}, .time_offset(8000)));
  run_and_check("time wrap");
  check_one_launch(first, time_offset_now(), "time wrap");
  time_increment = 3;
endtask
task automatic run_test();
  case (test_name)
    "smoke": test_smoke();
    "good_random": test_good_random();
    "max_fanout": test_max_fanout();
    "malformed": test_malformed();
    "precedence": test_precedence();
    "padded": test_padded();
    "refused": test_refused();
    "backpressure": test_backpressure();
    "reset_mid": test_reset_mid();
    "pause_commit": test_pause_commit();
    "registers": test_registers();
    "step_fanout": test_step_fanout();
    "launch_range": test_launch_range();
    default: fail($sformatf("unknown test %s", test_name));
  endcase
endtask
