// Smoke test

task automatic bring_up();
  $display("tb: reset and init sweep");
  reset_block();
  wait_init();
  checking = 1'b1;
  set_source_mac(0, 48'h02_00_00_00_00_0A);
  set_source_mac(1, 48'h02_00_00_00_00_0B);
endtask

// Gate list with one class 7 window per slot, [offset, offset + width), and everything else open elsewhere
function automatic void window_list(longint cycle_time, longint offsets[$], longint width, ref ref_gate_entry entries[$]);
  longint at = 0;
  foreach (offsets[i]) begin
    if (offsets[i] > at) entries.push_back(gate(offsets[i] - at, 8'h7F));
    entries.push_back(gate(width, 8'h80));
    at = offsets[i] + width;
  end
  if (at < cycle_time) entries.push_back(gate(cycle_time - at, 8'h7F));
endfunction

// Schedule and calendar of one port, brought in by one configuration change
task automatic start_port(int port, longint cycle_time, longint lead, longint offsets[$], int streams[$],
                          longint width, longint base_time, output longint adjusted);
  ref_gate_entry entries[$];
  window_list(cycle_time, offsets, width, entries);
  set_calendar(port, offsets, streams);
  set_schedule(port, entries, cycle_time, base_time, lead, 0, 0, adjusted);
endtask

task automatic test_smoke();
  ref_stream entry;
  longint base;
  longint offsets[$] = '{30000};
  int streams[$] = '{1};
  $display("smoke: one rule, one stream, one slot");
  bring_up();
  start_capture(0);

  entry = make_stream(1, 2'b01);
  set_stream(1, entry);
  add_exact_rule(0, 1'b0, 29'h100, stream_action(1));
  table_commit();
  start_port(0, 125000, 10000, offsets, streams, 20000, time_track.linear_ns + 100000, base);

  // Four frames after the schedule runs, all due in one container
  wait_until_ns(base + 5000);
  $display("smoke: handing over four frames on channel 0");
  for (int i = 0; i < 4; i++) begin
    can_frame frame = make_can_frame(0, 29'h100, 1'b0, i % 2, 4'(3 + 3 * i));
    u_can.bus[0].controller.on_receive(frame);
    wait_ns(300);
  end
  wait_until_ns(base + 2 * 125000);
  show_state("smoke");
  wait_until_ns(base + 3 * 125000);
  sb.check_slots_until(base + 2 * 125000 + 30000 + 20000);
  if (sb.records_seen != 4) error($sformatf("smoke: %0d records packed, expected 4", sb.records_seen));
  check_counters(streams);
  if (sb.containers_seen[0] < 2) error($sformatf("smoke: %0d containers seen", sb.containers_seen[0]));
  finish_capture(0);
endtask

// The calendar written before the first configuration change is in force after it
task automatic test_first_calendar();
  ref_stream entry;
  ref_gate_entry entries[$];
  longint base;
  longint offsets[$] = '{30000};
  int streams[$] = '{1};
  bit [31:0] length;
  $display("first_calendar: one slot in the calendar of the first configuration change");
  bring_up();
  entry = make_stream(1, 2'b01);
  set_stream(1, entry);
  table_commit();
  window_list(125000, offsets, 20000, entries);
  set_calendar(0, offsets, streams);
  set_schedule(0, entries, 125000, time_track.linear_ns + 100000, 10000, 0, 0, base);
  wait_until_ns(base + 3 * 125000);
  reg_read(WINDOW_PACKER, PACKER_CALENDAR_OPERATING_LENGTH[0], length);
  if (length != 1) error($sformatf("first_calendar: operating calendar of port A has %0d entries, expected 1", length));
  sb.check_slots_until(base + 2 * 125000 + 50000);
  if (sb.containers_seen[0] < 2) error($sformatf("first_calendar: %0d containers seen", sb.containers_seen[0]));
endtask
