// Live table and gate-list changes

task automatic test_live_change();
  ref_stream entry;
  longint cycle = 125000;
  longint lead = 10000;
  longint offsets_one[$] = '{10000, 45000, 80000};
  longint offsets_two[$] = '{15000, 50000, 90000};
  int streams[$] = '{100, 101, 102};
  ref_gate_entry list_one[$];
  ref_gate_entry list_two[$];
  longint base;
  longint adjusted;
  int cycles = 10;
  int commits = 0;
  int swaps = 0;
  int pause;
  int pause_max = 0;
  bit toggle = 1'b0;
  int exact_index[8];
  $display("live_change: commits every 20 us and a gate-list swap every two cycles, six channels at 80%% load");
  bring_up();
  watchdog_clocks = 8_000_000;

  // Streams 100 and 101 take even and odd IDs of every channel, stream 102 takes channel 0's exact IDs
  foreach (streams[i]) begin
    entry = make_stream(streams[i], 2'b01);
    entry.max_age = 20 * cycle;
    set_stream(streams[i], entry);
  end
  add_masked_rule(0, 0, 1'b0, 29'h000, mask_any_channel(29'h1), stream_action(100));
  add_masked_rule(1, 0, 1'b0, 29'h001, mask_any_channel(29'h1), stream_action(101));
  for (int i = 0; i < 8; i++) begin
    int used_before[int] = exact_used;
    add_exact_rule(0, 1'b0, 29'h300 + 29'(i), stream_action(102));
    foreach (exact_used[index]) if (!used_before.exists(index)) exact_index[i] = index;
  end
  table_commit();

  window_list(cycle, offsets_one, 30000, list_one);
  window_list(cycle, offsets_two, 30000, list_two);
  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  sched_start(0, list_one, cycle, lead, 0, 0, offsets_one, streams, base);
  for (int c = 0; c < CHANNELS; c++) begin
    u_can.bus[c].set_rates(1.0e6, 5.0e6);
    if (c == 0) u_can.bus[c].add_periodic_load(80.0, 29'h300, 8, 1'b0, 50);
    else u_can.bus[c].add_periodic_load(80.0, 29'h100 * c, 8, 1'b0, 50);
    u_can.bus[c].start();
  end

  for (int n = 1; n <= cycles; n++) begin
    // Commits of 1 to 16 writes: the rules in use rewritten as they are, a rule for an idle ID set and
    // cleared, and class 7 configured as it is
    while (time_track.linear_ns < base + n * cycle - 30000) begin
      int writes = 1 + int'($urandom_range(15));
      int can_writes = 0;
      for (int w = 0; w < writes; w++) begin
        if (w % 4 != 3) can_writes++;
        case (w % 4)
          0: add_masked_rule(w % 2, 0, 1'b0, 29'(w % 2), mask_any_channel(29'h1), stream_action(100 + w % 2));
          1: begin
            int id = 29'h300 + (w % 8);
            table_write(TABLE_CAN_EXACT, exact_index[w % 8], rule_entry(0, 1'b0, 29'(id), 1'b1, stream_action(102)));
          end
          2: begin
            bit [127:0] idle_rule = rule_entry(5, 1'b0, 29'h7F0, toggle, stream_action(101));
            idle_rule[96:64] = '1;
            table_write(TABLE_CAN_MASKED, 40, idle_rule);
            toggle = !toggle;
          end
          default: begin
            bit [127:0] config_entry = '0;
            config_entry[15:0] = 16'd1536;
            config_entry[27:16] = 12'd1522;
            config_entry[32] = 1'b1;
            config_entry[33] = 1'b1;
            table_write(TABLE_TC_CONFIG[0], 7, config_entry);
          end
        endcase
      end
      timed_commit(writes, can_writes, pause);
      commits++;
      if (pause > pause_max) pause_max = pause;
      wait_ns(20000);
    end

    // Swap to the other list at the second cycle boundary ahead, every other cycle
    if (n % 2 == 1 && n < cycles - 2) begin
      if (swaps % 2 == 0) begin
        set_calendar(0, offsets_two, streams);
        arm_schedule(0, list_two, cycle, base + (n + 1) * cycle, lead, 0, 0, adjusted);
      end else begin
        set_calendar(0, offsets_one, streams);
        arm_schedule(0, list_one, cycle, base + (n + 1) * cycle, lead, 0, 0, adjusted);
      end
      if (adjusted != base + (n + 1) * cycle) error($sformatf("live_change: swap adjusted to %0d ns", adjusted));
      swaps++;
    end
    wait_until_ns(base + n * cycle);
    $display("live_change: cycle %0d, %0d commits, longest pause %0d clocks, %0d swaps, %0d containers", n, commits,
             pause_max, swaps, sb.containers_seen[0]);
  end
  sb.check_slots_until(base + (cycles - 1) * cycle);
  check_nothing_left(streams, cycle + lead + 2 * sb.intake_max_ns);
  check_counters(streams);
  hold_flush(0);
  if (commits < 4 * cycles) error($sformatf("live_change: only %0d commits", commits));
  $display("live_change: %0d commits with the longest pause %0d clocks, %0d swaps", commits, pause_max, swaps);
endtask
