// Hold and release advances over many cycles

// Streams of one port, one masked rule per channel, and periodic load on every channel
task automatic sched_traffic(int first_stream, int count, bit [1:0] port_mask, real load_percent);
  ref_stream entry;
  for (int s = first_stream; s < first_stream + count; s++) begin
    entry = make_stream(s, port_mask);
    set_stream(s, entry);
  end
  for (int c = 0; c < CHANNELS; c++) begin
    add_masked_rule(c, c, 1'b0, 29'h0, {3'b111, 1'b1, 29'h0}, stream_action(first_stream + c % count));
  end
  table_commit();
  for (int c = 0; c < CHANNELS; c++) begin
    u_can.bus[c].set_rates(1.0e6, 5.0e6);
    u_can.bus[c].add_periodic_load(load_percent, 29'h100 * (c + 1), 4, 1'b0, 50);
  end
endtask

task automatic start_can();
  for (int c = 0; c < CHANNELS; c++) u_can.bus[c].start();
endtask

// First change with an empty calendar, then the calendar at the first cycle boundary the arming allows
task automatic sched_start(int port, ref_gate_entry entries[$], longint cycle, longint lead, longint hold_advance,
                           longint release_advance, longint offsets[$], int streams[$], output longint base);
  longint none[$];
  int no_streams[$];
  longint first_base;
  set_calendar(port, none, no_streams);
  arm_schedule(port, entries, cycle, time_track.linear_ns + 60000, lead, hold_advance, release_advance, first_base);
  wait_until_ns(first_base + 1000);
  set_calendar(port, offsets, streams);
  arm_schedule(port, entries, cycle, first_base, lead, hold_advance, release_advance, base);
endtask

task automatic test_hold_advance();
  ref_gate_entry list_a[$];
  ref_gate_entry list_b[$];
  longint cycle = 125000;
  longint lead = 10000;
  longint offsets_a[$] = '{15000, 55000, 83000, 86000};
  int streams_a[$] = '{60, 61, 62, 63};
  longint offsets_b[$] = '{2000, 101000};
  int streams_b[$] = '{64, 65};
  longint base_a;
  longint base_b;
  longint end_ns;
  int cycles = 10;
  $display("hold_advance: three held windows on port A and two on port B, checked against the model every clock");
  bring_up();
  watchdog_clocks = 6_000_000;
  sched_traffic(60, 4, 2'b01, 50.0);
  begin
    ref_stream entry;
    entry = make_stream(64, 2'b10);
    set_stream(64, entry);
    entry = make_stream(65, 2'b10);
    set_stream(65, entry);
    add_exact_rule(0, 1'b0, 29'h040, stream_action(64));
    add_exact_rule(3, 1'b0, 29'h041, stream_action(65));
    table_commit();
    void'(u_can.bus[0].add_periodic(29'h040, 1'b0, 1'b1, 1'b1, 9, 60000.0, 1000.0));
    void'(u_can.bus[3].add_periodic(29'h041, 1'b0, 1'b0, 1'b0, 8, 45000.0, 7000.0));
  end

  // Port A: hold, release, a set entry that leaves hold low, then hold over classes 6 and 7 and release
  list_a.push_back(gate(15000, 8'h7F));
  list_a.push_back(gate(10000, 8'h80, GATE_SET_AND_HOLD));
  list_a.push_back(gate(30000, 8'h7F, GATE_SET_AND_RELEASE));
  list_a.push_back(gate(8000, 8'h80));
  list_a.push_back(gate(20000, 8'h7F));
  list_a.push_back(gate(12000, 8'hC0, GATE_SET_AND_HOLD));
  list_a.push_back(gate(30000, 8'h3F, GATE_SET_AND_RELEASE));

  // Port B: a hold entry at the cycle start whose event falls in the cycle before, and a stretched last entry
  list_b.push_back(gate(40000, 8'h80, GATE_SET_AND_HOLD));
  list_b.push_back(gate(60000, 8'h7F, GATE_SET_AND_RELEASE));
  list_b.push_back(gate(20000, 8'h80, GATE_SET_AND_HOLD));

  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
    watch_hold(1, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  sched_start(0, list_a, cycle, lead, 3000, 1500, offsets_a, streams_a, base_a);
  sched_start(1, list_b, cycle, lead, 4500, 700, offsets_b, streams_b, base_b);
  start_can();

  end_ns = base_a + cycles * cycle;
  for (int n = 1; n <= cycles; n++) begin
    wait_until_ns(base_a + n * cycle);
    $display("hold_advance: cycle %0d, containers %0d and %0d, hold clocks compared %0d and %0d", n,
             sb.containers_seen[0], sb.containers_seen[1], hold_compared[0], hold_compared[1]);
  end
  hold_flush(0);
  hold_flush(1);
  $display("hold_advance: hold_request compared in %0d and %0d clocks, %0d and %0d differ", hold_compared[0],
           hold_compared[1], hold_mismatches[0], hold_mismatches[1]);
  if (hold_compared[0] < cycles * cycle / 4) error("hold_advance: too few clocks compared on port A");
  check_hold(0, base_a, end_ns - 1000);
  check_hold(1, base_b, end_ns - 1000);
  sb.check_slots_until(end_ns - 20000);
  if (sb.guard_checked < 5 * (cycles - 1)) error($sformatf("hold_advance: only %0d guard bands checked",
                                                           sb.guard_checked));
  $display("hold_advance: %0d guard bands and %0d offers checked", sb.guard_checked, sb.offers_checked);
endtask
