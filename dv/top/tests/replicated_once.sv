// Replicated streams, once per slot

task automatic test_replicated_once();
  ref_stream entry;
  longint base_a;
  longint base_b;
  longint offsets[$] = '{20000, 50000, 80000};
  int streams[$] = '{2, 5, 3};
  longint cycle = 125000;
  int cycles = 6;
  $display("replicated_once: streams 2 and 5 on both ports and stream 3 on port A, all in port A's calendar");
  bring_up();

  entry = make_stream(2, 2'b11);
  set_stream(2, entry);
  entry = make_stream(5, 2'b11);
  set_stream(5, entry);
  entry = make_stream(3, 2'b01);
  set_stream(3, entry);
  add_exact_rule(1, 1'b0, 29'h200, stream_action(2));
  add_exact_rule(1, 1'b0, 29'h201, stream_action(3));
  add_exact_rule(2, 1'b1, 29'h1234567, stream_action(5));
  add_exact_rule(3, 1'b0, 29'h202, stream_action(2));
  table_commit();

  // Both ports run one cycle and base time, each with a window at every slot offset
  begin
    longint none[$];
    int no_streams[$];
    ref_gate_entry entries[$];
    longint first_a;
    longint first_b;
    window_list(cycle, offsets, 20000, entries);
    for (int p = 0; p < PORTS; p++) set_calendar(p, none, no_streams);
    set_schedule(0, entries, cycle, time_track.linear_ns + 100000, 10000, 0, 0, first_a);
    set_schedule(1, entries, cycle, first_a, 10000, 0, 0, first_b);
    if (first_a != first_b) error($sformatf("replicated_once: first base times differ, %0d and %0d", first_a, first_b));
    wait_until_ns(first_a + 1000);
    set_calendar(0, offsets, streams);
    set_calendar(1, none, no_streams);
    set_schedule(0, entries, cycle, first_a, 10000, 0, 0, base_a);
    set_schedule(1, entries, cycle, first_a, 10000, 0, 0, base_b);
  end
  if (base_a != base_b) error($sformatf("replicated_once: adjusted base times differ, %0d and %0d", base_a, base_b));

  void'(u_can.bus[1].add_periodic(29'h200, 1'b0, 1'b1, 1'b1, 8, 60000.0, 1000.0));
  void'(u_can.bus[1].add_periodic(29'h201, 1'b0, 1'b0, 1'b0, 4, 90000.0, 7000.0));
  void'(u_can.bus[2].add_periodic(29'h1234567, 1'b1, 1'b1, 1'b1, 13, 45000.0, 3000.0));
  void'(u_can.bus[3].add_periodic(29'h202, 1'b0, 1'b0, 1'b0, 2, 70000.0, 5000.0));
  for (int c = 1; c <= 3; c++) u_can.bus[c].start();

  wait_until_ns(base_a + (cycles + 1) * cycle);
  sb.check_slots_until(base_a + cycles * cycle);
  check_counters(streams);

  // Count every container on the wire per port and slot, independently of the scoreboard
  begin
    int count[string];
    bit [15:0] numbers[string];
    int slots_seen[PORTS];
    for (int p = 0; p < PORTS; p++) begin
      foreach (tx_frames[p][0][i]) begin
        ref_container seen = new();
        string key;
        if (!seen.parse(tx_frames[p][0][i].data)) continue;
        key = $sformatf("%0d:%0d@%0d", p, seen.stream, seen.container_time);
        if (!count.exists(key)) begin
          count[key] = 0;
          slots_seen[p]++;
        end
        count[key]++;
        numbers[key] = seen.sequence_number;
      end
    end
    foreach (streams[i]) begin
      bit [1:0] mask = (streams[i] == 3) ? 2'b01 : 2'b11;
      bit [15:0] previous_number;
      for (int k = 1; k < cycles; k++) begin
        string slot = $sformatf("%0d@%0d", streams[i], base_a + k * cycle + offsets[i]);
        string key_a = {"0:", slot};
        string key_b = {"1:", slot};
        for (int p = 0; p < PORTS; p++) begin
          string key = p ? key_b : key_a;
          int seen_count = count.exists(key) ? count[key] : 0;
          if (seen_count != int'(mask[p])) begin
            error($sformatf("replicated_once: slot %s has %0d containers on port %0d, expected %0d", slot, seen_count, p,
                            mask[p]));
          end
        end
        if (mask == 2'b11 && count.exists(key_a) && count.exists(key_b)) begin
          if (numbers[key_a] != numbers[key_b]) begin
            error($sformatf("replicated_once: slot %s has sequence %0d on port A and %0d on port B", slot, numbers[key_a],
                            numbers[key_b]));
          end
        end
        if (count.exists(key_a)) begin
          if (k > 1 && numbers[key_a] != previous_number + 16'd1) begin
            error($sformatf("replicated_once: slot %s has sequence %0d after %0d", slot, numbers[key_a], previous_number));
          end
          previous_number = numbers[key_a];
        end
      end
    end
    for (int p = 0; p < PORTS; p++) $display("replicated_once: port %0d sent containers for %0d slots", p, slots_seen[p]);
  end
endtask
