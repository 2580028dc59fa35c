// Expiry, aging and carry-over

// Records of a stream's slots that were older than an age when taken, from the model's selections
function automatic int taken_older_than(int stream, longint age_ns);
  int count = 0;
  foreach (sb.slots[key]) begin
    kgw_slot_record slot = sb.slots[key];
    longint fire_ns = slot.container_time - sb.firing_lead_at(slot.container_time);
    if (slot.stream != stream) continue;
    foreach (slot.selection.taken[i]) if (fire_ns - slot.selection.taken[i].intake_ns > age_ns) count++;
  end
  return count;
endfunction

// Slots of a stream that ended at the record or byte limit
function automatic int full_slots(int stream);
  int count = 0;
  foreach (sb.slots[key]) begin
    kgw_slot_record slot = sb.slots[key];
    if (slot.stream != stream) continue;
    if (slot.selection.taken.size() == MAX_RECORDS || slot.selection.record_bytes > MAX_RECORD_BYTES - 76) count++;
  end
  return count;
endfunction

task automatic test_aging();
  ref_stream entry;
  longint base;
  longint lead = 10000;
  longint cycle = 125000;
  longint offsets[$] = '{60000, 100000};
  int streams[$] = '{50, 51};
  int cycles = 3;
  longint max_age = 70000;
  longint threshold = 50000;
  longint threshold_carry = 100000;
  $display("aging: stream 50 with maximum age %0d ns and aging threshold %0d ns, stream 51 carrying over", max_age,
           threshold);
  bring_up();
  watchdog_clocks = 1_500_000;

  entry = make_stream(50, 2'b01);
  entry.max_age = max_age;
  entry.aging_threshold = threshold;
  set_stream(50, entry);
  entry = make_stream(51, 2'b01);
  entry.aging_threshold = threshold_carry;
  set_stream(51, entry);
  for (int c = 0; c < CHANNELS; c++) begin
    add_exact_rule(c, 1'b0, 29'h500 + 29'(c), stream_action(50));
    add_exact_rule(c, 1'b0, 29'h510 + 29'(c), stream_action(51));
  end
  table_commit();
  start_port(0, cycle, lead, offsets, streams, 20000, time_track.linear_ns + 100000, base);

  for (int k = 1; k <= cycles; k++) begin
    longint fire_50 = base + k * cycle + offsets[0] - firing_lead(lead);
    longint fire_51 = base + k * cycle + offsets[1] - firing_lead(lead);
    $display("aging: cycle %0d", k);

    // Stream 50: two records that will be past the maximum age at the slot
    wait_until_ns(fire_50 - 100000);
    hand_over(3, 29'h503, 1'b0, 1'b0, 4'd4);
    hand_over(4, 29'h504, 1'b0, 1'b1, 4'd9);

    // Three heads past the aging threshold, oldest on channel 5, then 3, 2 and 1
    wait_until_ns(fire_50 - 64000);
    hand_over(5, 29'h505, 1'b0, 1'b1, 4'd12);
    wait_ns(600);
    hand_over(5, 29'h505, 1'b0, 1'b0, 4'd2);
    wait_until_ns(fire_50 - 61000);
    hand_over(3, 29'h503, 1'b0, 1'b0, 4'd6);
    wait_until_ns(fire_50 - 58000);
    hand_over(2, 29'h502, 1'b0, 1'b1, 4'd10);
    wait_until_ns(fire_50 - 56000);
    hand_over(1, 29'h501, 1'b0, 1'b0, 4'd8);

    // Stream 50: young records for the round robin, after the older ones on the same channels
    wait_until_ns(fire_50 - 12000);
    for (int c = 0; c < 3; c++) hand_over(c, 29'h500 + 29'(c), 1'b0, c == 1, 4'(c + 3));
    wait_ns(600);
    hand_over(0, 29'h500, 1'b0, 1'b0, 4'd1);

    // Stream 51: more than one container of 76-byte records on every channel, or 130 of 12 bytes
    wait_until_ns(fire_51 - 30000);
    if (k % 3 != 0) begin
      for (int i = 0; i < 4; i++) begin
        for (int c = 0; c < CHANNELS; c++) hand_over(c, 29'h510 + 29'(c), 1'b0, 1'b1, 4'd15);
        wait_ns(700);
      end
    end else begin
      for (int i = 0; i < 22; i++) begin
        for (int c = 0; c < CHANNELS; c++) if (6 * i + c < 130) hand_over(c, 29'h510 + 29'(c), 1'b0, 1'b0, 4'd0);
        wait_ns(400);
      end
    end
  end

  // Cycles without new records drain the carried ones
  wait_until_ns(base + (cycles + 3) * cycle);
  sb.check_slots_until(base + (cycles + 2) * cycle);
  check_nothing_left(streams, cycle + lead + sb.intake_max_ns);
  check_counters(streams);

  $display("aging: stream 50 expired %0d records, took %0d past the aging threshold", sb.counters.stream_count(50, DROP_EXPIRED),
           taken_older_than(50, threshold));
  $display("aging: stream 51 took %0d records past its threshold, %0d slots at the limit", taken_older_than(51, threshold_carry),
           full_slots(51));
  if (sb.counters.stream_count(50, DROP_EXPIRED) < 2 * (cycles - 1)) error("aging: too few records expired");
  if (taken_older_than(50, threshold) < 5 * (cycles - 1)) error("aging: too few records taken by age on stream 50");
  if (taken_older_than(51, threshold_carry) < cycles) error("aging: too few carried records on stream 51");
  if (full_slots(51) < cycles - 1) error("aging: too few full slots on stream 51");
endtask
