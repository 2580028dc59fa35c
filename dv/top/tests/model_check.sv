// Reference model self-check

task automatic check_value(string what, longint seen, longint want);
  if (seen != want) error($sformatf("model_check: %s is %0d (0x%0h), expected %0d (0x%0h)", what, seen, seen, want,
                                    want));
endtask

// Hashes against values worked out independently of the model
task automatic model_check_hashes();
  bit [31:0] crc;
  $display("model_check: hashes");
  crc = crc_step(32'hFFFF_FFFF, can_key(2, 1'b0, 29'h123), POLY_CRC32);
  check_value("crc32 of channel 2 ID 0x123", crc, 32'h889B_D7A1);
  crc = crc_step(32'hFFFF_FFFF, can_key(2, 1'b0, 29'h123), POLY_CRC32C);
  check_value("crc32c of channel 2 ID 0x123", crc, 32'hF735_628A);
  check_value("way 0 slot", way_slot(can_key(2, 1'b0, 29'h123), 0, 9), 417);
  check_value("way 1 slot", way_slot(can_key(2, 1'b0, 29'h123), 1, 9), 445);
  check_value("way 2 slot", way_slot(can_key(2, 1'b0, 29'h123), 2, 9), 138);
  check_value("way 3 slot", way_slot(can_key(2, 1'b0, 29'h123), 3, 9), 342);
  check_value("exact index way 3", can_exact_index(3, 2, 1'b0, 29'h123), 3 * 512 + 342);
  check_value("29-bit way 1 slot", way_slot(can_key(5, 1'b1, 29'h1ABC_DEF0), 1, 9), 71);
  check_value("29-bit way 3 slot", way_slot(can_key(5, 1'b1, 29'h1ABC_DEF0), 3, 9), 270);
  check_value("stream way 0 slot", way_slot(stream_key(48'h024B_4700_0005, 12'd105), 0, 7), 98);
  check_value("stream way 3 slot", way_slot(stream_key(48'h024B_4700_0005, 12'd105), 3, 7), 60);
endtask

// Container bytes of a one-record container, laid out by hand from the container format
task automatic model_check_container();
  ref_container container = new();
  ref_frame frame = new();
  byte unsigned want[$] = '{
    8'h02, 8'h4B, 8'h47, 8'h00, 8'h00, 8'h05,  8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h0A,
    8'h81, 8'h00, 8'hE0, 8'h69,  8'hF1, 8'hC1, 8'h00, 8'h00, 8'h01, 8'h02,  8'h88, 8'hB5,
    8'h01, 8'h00, 8'h05, 8'h01, 8'h00, 8'h10, 8'h00, 8'h00,
    8'h00, 8'h00, 8'h00, 8'h01, 8'h23, 8'h45, 8'h67, 8'h89,
    8'h10, 8'h40, 8'h30, 8'h00,  8'h00, 8'h00, 8'h01, 8'h23,  8'hAA, 8'hBB, 8'hCC, 8'hDD,
    8'h11, 8'h22, 8'h33, 8'h00,  8'h00, 8'h00, 8'h00, 8'h00};
  string problem;
  $display("model_check: container bytes");
  frame.channel = 2;
  frame.id = 29'h123;
  frame.dlc = 4'd3;
  frame.timestamp = 32'hAABB_CCDD;
  frame.data = '{8'h11, 8'h22, 8'h33};
  container.destination = 48'h024B_4700_0005;
  container.source = 48'h0200_0000_000A;
  container.vid = 12'd105;
  container.pcp = 3'd7;
  container.sequence_number = 16'h0102;
  container.stream = 5;
  container.container_time = 64'h0000_0001_2345_6789;
  container.records.push_back(frame);
  container.build();
  check_value("container length", container.bytes.size(), want.size());
  foreach (want[i]) if (i < container.bytes.size()) check_value($sformatf("container byte %0d", i), container.bytes[i], want[i]);

  // Parse back
  begin
    ref_container seen = new();
    if (!seen.parse(container.bytes)) error("model_check: container does not parse");
    if (!seen.parse_records(problem)) error({"model_check: ", problem});
    check_value("parsed record count", seen.records.size(), 1);
    check_value("parsed time", seen.container_time, 64'h0000_0001_2345_6789);
    if (seen.records.size() == 1 && !sb.same_frame(frame, seen.records[0])) error("model_check: parsed record differs");
  end

  // Record lengths of every FD DLC and an empty container
  check_value("record of dlc 15", make_model_frame(0, 1'b1, 4'd15, 0).record_length(), 76);
  check_value("record of dlc 9", make_model_frame(0, 1'b1, 4'd9, 0).record_length(), 24);
  check_value("classic dlc 12", make_model_frame(0, 1'b0, 4'd12, 0).record_length(), 20);
  container.records.delete();
  container.build();
  check_value("empty container length", container.bytes.size(), 60);
  check_value("wire time of an empty container", wire_ns(60, 8), 672);
endtask

function automatic ref_frame make_model_frame(int channel, bit fdf, bit [3:0] dlc, longint intake_ns);
  ref_frame frame = new();
  frame.channel = channel;
  frame.fdf = fdf;
  frame.dlc = dlc;
  frame.id = 29'(intake_ns);
  frame.timestamp = 32'(intake_ns);
  frame.intake_ns = intake_ns;
  frame.handover_ns = intake_ns;
  for (int k = 0; k < frame.data_length(); k++) frame.data.push_back(8'(k));
  return frame;
endfunction

// Selection examples worked by hand from the packer chapter
task automatic model_check_selection();
  ref_packer packer = new();
  ref_selection result;
  int eligible[NUM_CAN];
  $display("model_check: selection");

  // Deficit round robin: quantum 128, three 76-byte records on channel 0 and one 12-byte record on channel 1
  packer.streams[1].port_mask = 2'b01;
  for (int i = 0; i < 3; i++) packer.enqueue(stream_frame(make_model_frame(0, 1'b1, 4'd15, 100 + i), 1));
  packer.enqueue(stream_frame(make_model_frame(1, 1'b0, 4'd0, 200), 1));
  eligible = '{3, 1, 0, 0, 0, 0};
  result = packer.select(1, 1000, eligible);
  check_value("records taken", result.taken.size(), 4);
  if (result.taken.size() == 4) begin
    check_value("first taken", result.taken[0].intake_ns, 100);
    check_value("second taken", result.taken[1].intake_ns, 200);
    check_value("third taken", result.taken[2].intake_ns, 101);
    check_value("fourth taken", result.taken[3].intake_ns, 102);
  end
  check_value("pointer after the round", packer.pointer[1], 1);
  check_value("deficit of an emptied channel", packer.deficit[1][0], 0);

  // Record limit: 130 records of 12 bytes with quantum 2047 leave 7 behind and keep the deficit
  packer.quantum[0] = 2047;
  for (int i = 0; i < 130; i++) packer.enqueue(stream_frame(make_model_frame(0, 1'b0, 4'd0, 300 + i), 2));
  eligible = '{130, 0, 0, 0, 0, 0};
  result = packer.select(2, 1000, eligible);
  check_value("records in a full container", result.taken.size(), 123);
  check_value("records left", packer.queue[2 * NUM_CAN].size(), 7);
  check_value("deficit carried over", packer.deficit[2][0], 2047 - 123 * 12);
  check_value("pointer after a full container", packer.pointer[2], 1);

  // Ineligible records stay queued, and the next slot starts at the stored pointer
  eligible = '{7, 0, 0, 0, 0, 0};
  result = packer.select(2, 2000, eligible);
  check_value("leftovers taken next slot", result.taken.size(), 7);
  check_value("deficit after the queue empties", packer.deficit[2][0], 0);

  // Aging takes the oldest head first and expiry drops before anything else
  packer.quantum[0] = 128;
  packer.streams[3].aging_threshold = 500;
  packer.streams[3].max_age = 900;
  packer.enqueue(stream_frame(make_model_frame(0, 1'b0, 4'd8, 50), 3));   // age 950, expired
  packer.enqueue(stream_frame(make_model_frame(0, 1'b0, 4'd8, 700), 3));  // age 300
  packer.enqueue(stream_frame(make_model_frame(2, 1'b0, 4'd8, 300), 3));  // age 700, aged
  packer.enqueue(stream_frame(make_model_frame(4, 1'b0, 4'd8, 200), 3));  // age 800, aged first
  eligible = '{2, 0, 1, 0, 1, 0};
  result = packer.select(3, 1000, eligible);
  check_value("expired records", result.expired.size(), 1);
  check_value("aged and round robin records", result.taken.size(), 3);
  if (result.taken.size() == 3) begin
    check_value("oldest aged head first", result.taken[0].intake_ns, 200);
    check_value("next aged head", result.taken[1].intake_ns, 300);
    check_value("round robin record", result.taken[2].intake_ns, 700);
  end
endtask

function automatic ref_frame stream_frame(ref_frame frame, int stream);
  frame.stream = stream;
  return frame;
endfunction

// Calendar, gate windows and hold events
task automatic model_check_schedule();
  ref_calendar calendar = new();
  ref_schedule schedule = new();
  ref_slot found[$];
  longint opens[$];
  longint closes[$];
  longint times[$];
  bit levels[$];
  $display("model_check: calendar and schedule");
  calendar.cycle_time = 125000;
  calendar.base_time = 1000000;
  calendar.lead = 5000;
  calendar.offset = '{0, 2000, 60000};
  calendar.stream = '{1, 2, 3};
  calendar.slots(1000000, 1250000, found);
  check_value("slots in two cycles", found.size(), 6);
  if (found.size() == 6) begin
    check_value("slot at offset 0 fires the lead less 1521 ns early", found[0].fire_ns, 996521);
    check_value("slot at 60 us fires the lead less 1521 ns early", found[2].fire_ns, 1056521);
    check_value("second cycle first slot", found[3].container_time, 1125000);
  end
  check_value("next cycle start", calendar.first_start_at_or_after(1000001), 1125000);
  check_value("cycle start before the base time", calendar.first_start_at_or_after(870000), 875000);
  found.delete();
  calendar.slots(750000, 1000000, found);
  check_value("slots in two cycles before the base time", found.size(), 6);
  if (found.size() == 6) check_value("first slot before the base time", found[0].container_time, 750000);

  // Check that a lead at or below the intake allowance fires at the container time
  found.delete();
  calendar.lead = 1521;
  calendar.slots(1000000, 1125000, found);
  if (found.size() == 3) check_value("slot with a lead of 1521 ns fires at its time", found[1].fire_ns, 1002000);
  else check_value("slots in one cycle", found.size(), 3);
  found.delete();
  calendar.lead = 1522;
  calendar.slots(1000000, 1125000, found);
  if (found.size() == 3) check_value("slot with a lead of 1522 ns fires 1 ns early", found[1].fire_ns, 1001999);
  else check_value("slots in one cycle", found.size(), 3);

  schedule.cycle_time = 125000;
  schedule.base_time = 1000000;
  schedule.hold_advance = 1000;
  schedule.release_advance = 500;
  schedule.entries.push_back(gate(10000, 8'h80, GATE_SET_AND_HOLD));
  schedule.entries.push_back(gate(100000, 8'h7F, GATE_SET_AND_RELEASE));
  schedule.entries.push_back(gate(5000, 8'h80, GATE_SET_AND_HOLD));
  schedule.windows(7, 1000000, 1125000, opens, closes);
  check_value("windows of class 7", opens.size(), 2);
  if (opens.size() == 2 && closes.size() == 2) begin
    check_value("first window opens", opens[0], 1000000);
    check_value("first window closes", closes[0], 1010000);
    check_value("stretched last entry opens", opens[1], 1110000);
    check_value("stretched last entry closes at the cycle end", closes[1], 1125000);
  end
  schedule.hold_events(1000000, 1125000, times, levels);
  check_value("hold events", times.size(), 3);
  if (times.size() == 3) begin
    check_value("release before entry 1", times[0], 1009500);
    check_value("hold before entry 2", times[1], 1109000);
    check_value("hold before the next cycle", times[2], 1124000);
  end
  check_value("adjusted base in the past", schedule.adjusted_base(0, 125000, 1000000, 10000), 1125000);
  check_value("adjusted base ahead", schedule.adjusted_base(5000000, 125000, 1000000, 10000), 5000000);
endtask

task automatic test_model_check();
  checking = 1'b0;
  model_check_hashes();
  model_check_container();
  model_check_selection();
  model_check_schedule();
  $display("model_check: done with %0d errors", tb_errors);
endtask
