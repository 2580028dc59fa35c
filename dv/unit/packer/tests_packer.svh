// Packer unit tests

  // Load a calendar into the admin bank and bring it in at base
  // A port whose timer is not running yet gets its first change while running is low, as the
  // cycle timer gives it after reset.
  task automatic program_port(int port, int unsigned cycle_ns, longint base, int unsigned lead,
                              int unsigned offsets [$], int streams [$]);
    foreach (offsets[index]) begin
      write_slot(port, index, offsets[index], streams[index]);
    end
    write_calendar_length(port, offsets.size());
    if (timer_running[port]) begin
      start_timer(port, cycle_ns, base, lead);
    end else begin
      idle_timer(port, lead);
    end
    arm_change(port, cycle_ns, base);
    fork
      finish_change(port);
    join_none
  endtask

  task automatic stop_timers();
    @(negedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      timer_running[port] = 1'b0;
      timer_armed[port] = 1'b0;
      model_running[port] = 0;
    end
  endtask

  task automatic common_setup();
    wait_init();
    set_source_mac(0, 48'h02_00_00_00_0A_01);
    set_source_mac(1, 48'h02_00_00_00_0B_01);
  endtask

  task automatic wait_until(longint when_ns);
    while (linear < when_ns) @(posedge clk);
  endtask

  task automatic finish_test();
    stop_timers();
    drain();
    check_leaks_and_stats();
  endtask

  task automatic test_smoke();
    longint base;
    common_setup();
    default_stream(5, 1);
    base = linear + 60_000;
    program_port(0, 40_000, base, 5_000, '{10_000}, '{5});
    for (int index = 0; index < 12; index++) begin
      send_record(5, index % NUM_CAN, random_dlc(), index % 2);
    end
    wait_until(base + 45_000);
    for (int index = 0; index < 8; index++) begin
      send_record(5, 2, 8, 0);
    end
    wait_until(base + 170_000);
    finish_test();
  endtask

  // Enqueue on one queue in every clock around its snapshot and its pops
  task automatic test_enqueue_race();
    longint base;
    common_setup();
    default_stream(1, 1);
    base = linear + 40_000;
    program_port(0, 20_000, base, 3_000, '{5_000}, '{1});
    for (int round = 0; round < 10; round++) begin
      longint fire_ns;
      fire_ns = base + round * 20_000 + 5_000 - firing_lead(0);
      wait_until(fire_ns - 3 * (40 + 7 * round));
      for (int index = 0; index < 110; index++) begin
        send_record(1, (index / 16) % 2, 0, 0);
      end
      run_clocks(5);
    end
    wait_until(base + 230_000);
    finish_test();
  endtask

  // Slots at offset zero and below the firing lead fire early with the right time
  task automatic test_slot_timing();
    longint base;
    common_setup();
    for (int stream = 10; stream < 14; stream++) begin
      default_stream(stream, 1);
    end
    base = linear + 80_000;
    max_fire_latency = 16;
    check_deadline = 1;
    // Keep the firing lead at 4 us, so that the slot at 3,999 ns is the last one below it
    program_port(0, 50_000, base, 4_000 + INTAKE_ALLOWANCE_NS, '{0, 1_500, 3_999, 20_000},
                 '{10, 11, 12, 13});
    for (int round = 0; round < 4; round++) begin
      for (int stream = 10; stream < 14; stream++) begin
        send_record(stream, stream % NUM_CAN, random_dlc(), 1);
        send_record(stream, (stream + 1) % NUM_CAN, random_dlc(), 0);
      end
      run_clocks(16_000);
    end
    wait_until(base + 260_000);
    finish_test();
  endtask

  // A stream on both ports: one container per slot per port, equal sequence numbers
  task automatic test_replicated();
    longint base;
    int copies;
    common_setup();
    default_stream(7, 3);
    default_stream(8, 1);
    base = linear + 50_000;
    program_port(0, 30_000, base, 6_000, '{4_000, 16_000}, '{7, 8});
    begin
      int unsigned no_offsets [$];
      int no_streams [$];
      program_port(1, 30_000, base, 6_000, no_offsets, no_streams);
    end
    for (int round = 0; round < 8; round++) begin
      for (int index = 0; index < 6; index++) begin
        send_record(7, $urandom % NUM_CAN, random_dlc(), 1);
        send_record(8, $urandom % NUM_CAN, random_dlc(), 1);
      end
      run_clocks(10_000);
    end
    wait_until(base + 300_000);
    copies = copies_received;
    finish_test();
    if (stat_count[STAT_SET_STREAM][7][STAT_CONTAINERS] < 9) begin
      fail($sformatf("stream 7 built only %0d containers", stat_count[STAT_SET_STREAM][7][STAT_CONTAINERS]));
    end
    if (copies_received != 2 * stat_count[STAT_SET_STREAM][7][STAT_CONTAINERS]
                           + stat_count[STAT_SET_STREAM][8][STAT_CONTAINERS]) begin
      fail($sformatf("%0d copies for %0d two-port and %0d one-port containers", copies_received,
                     stat_count[STAT_SET_STREAM][7][STAT_CONTAINERS], stat_count[STAT_SET_STREAM][8][STAT_CONTAINERS]));
    end
  endtask

  // Full containers of smallest records on both ports in the same instant
  task automatic test_build_time();
    longint base;
    longint worst_single;
    common_setup();
    default_stream(20, 1);
    default_stream(21, 2);
    default_stream(22, 3);
    default_stream(23, 2);
    // Answer allocations six clocks and reads three clocks after their handshakes
    alloc_latency = 5;
    read_latency = 2;
    base = linear + 150_000;
    check_deadline = 1;
    // Program the least lead the packer chapter allows
    program_port(0, 125_000, base, 3_500 + INTAKE_ALLOWANCE_NS, '{30_000, 80_000}, '{20, 22});
    program_port(1, 125_000, base, 3_500 + INTAKE_ALLOWANCE_NS, '{30_000, 80_000}, '{21, 23});
    for (int round = 0; round < 3; round++) begin
      for (int index = 0; index < 130; index++) begin
        send_record(20, index % NUM_CAN, 0, 0);
        send_record(21, index % NUM_CAN, 0, 0);
        send_record(22, index % NUM_CAN, 0, 0);
        send_record(23, index % NUM_CAN, 0, 0);
      end
      wait_until(base + round * 125_000 + 100_000);
    end
    wait_until(base + 3 * 125_000 + 10_000);
    worst_single = build_time_max;
    $display("slot fire to last tail flit, worst over both ports: %0d clocks (%0d ns)",
             build_time_max, build_time_max * CLOCK_NS);
    foreach (copy_tail_edge[id]) begin
      if (expects.exists(id)) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (expects[id].mask[port]) begin
            $display("  stream %0d port %0d: %0d clocks", expects[id].stream, port,
                     copy_tail_edge[id][port] - expects[id].fire_edge);
          end
        end
      end
    end
    finish_test();
    if (worst_single * CLOCK_NS > 3_500) begin
      fail($sformatf("two full builds took %0d clocks, longer than the 3.5 us firing lead", worst_single));
    end
  endtask

  // First change after reset: its calendar swaps in a lead early while the timer is not running
  task automatic test_first_change();
    longint base;
    logic [31:0] rdata;
    common_setup();
    default_stream(24, 1);
    default_stream(25, 1);
    for (int index = 0; index < 6; index++) begin
      send_record(24, index % NUM_CAN, random_dlc(), 1);
      send_record(25, (index + 3) % NUM_CAN, random_dlc(), 0);
    end
    base = linear + 40_000;
    max_fire_latency = 16;
    check_deadline = 1;
    program_port(0, 25_000, base, 6_000, '{0, 2_000, 12_000}, '{24, 25, 24});

    // Check the armed state before the swap
    wait_until(base - firing_lead(0) - 600);
    csr_read('h011, rdata);
    if (rdata != 0) begin
      fail($sformatf("operating length %0d before the first swap, expected 0", rdata));
    end
    csr_read('h000, rdata);
    if (rdata[3] !== 1'b0) begin
      fail("operating bank of port A changed before the first swap");
    end

    // Check the slots below the lead were built before the timer runs
    wait_until(base - 300);
    if (timer_running[0]) begin
      fail("timer running before its base time");
    end
    csr_read('h011, rdata);
    if (rdata != 3) begin
      fail($sformatf("operating length %0d after the first swap, expected 3", rdata));
    end
    csr_read('h000, rdata);
    if (rdata[1] !== 1'b1 || rdata[3] !== 1'b1) begin
      fail($sformatf("status 0x%0h after the first swap, expected counter A running on bank 1", rdata));
    end
    if (stat_count[STAT_SET_STREAM][24][STAT_CONTAINERS] != 1
        || stat_count[STAT_SET_STREAM][25][STAT_CONTAINERS] != 1) begin
      fail($sformatf("%0d and %0d containers of streams 24 and 25 before the base time, expected 1 each",
                     stat_count[STAT_SET_STREAM][24][STAT_CONTAINERS],
                     stat_count[STAT_SET_STREAM][25][STAT_CONTAINERS]));
    end

    // Run on after the timer takes the change, without a restart
    for (int round = 0; round < 4; round++) begin
      send_record(24, round % NUM_CAN, random_dlc(), 1);
      send_record(25, (round + 1) % NUM_CAN, random_dlc(), 1);
      run_clocks(6_000);
    end
    wait_until(base + 4 * 25_000 - firing_lead(0) - 1_000);
    finish_test();
    if (stat_count[STAT_SET_STREAM][24][STAT_CONTAINERS] != 8) begin
      fail($sformatf("stream 24 built %0d containers in four cycles, expected 8",
                     stat_count[STAT_SET_STREAM][24][STAT_CONTAINERS]));
    end
  endtask

  // Swap at an armed base time: old slots before it and new slots after it fire once
  task automatic test_calendar_swap();
    longint base;
    longint swap_at;
    common_setup();
    for (int stream = 30; stream < 36; stream++) begin
      default_stream(stream, 1);
    end
    base = linear + 40_000;
    program_port(0, 30_000, base, 5_000, '{5_000, 15_000, 25_000}, '{30, 31, 32});
    wait_until(base + 10_000);

    // Swap inside a cycle, so the old 25 us slot of that cycle must not fire
    write_slot(0, 0, 2_000, 33);
    write_slot(0, 1, 12_000, 34);
    write_slot(0, 2, 13_000, 35);
    write_calendar_length(0, 3);
    swap_at = base + 2 * 30_000 + 20_000;
    arm_change(0, 20_000, swap_at);
    write_slot(0, 3, 1_000, 30, 1);
    write_calendar_length(0, 2, 1);
    fork
      finish_change(0);
    join_none
    for (int round = 0; round < 10; round++) begin
      for (int stream = 30; stream < 36; stream++) begin
        send_record(stream, stream % NUM_CAN, random_dlc(), 1);
      end
      run_clocks(5_000);
    end
    wait_until(swap_at + 100_000);
    finish_test();
    if (stat_count[STAT_SET_STREAM][32][STAT_CONTAINERS] != 2) begin
      fail($sformatf("old slot after the swap point built %0d times, expected 2",
                     stat_count[STAT_SET_STREAM][32][STAT_CONTAINERS]));
    end
  endtask

  // Expired heads dropped and counted, aged heads first and oldest first
  task automatic test_aging_expiry();
    longint base;
    common_setup();
    default_stream(40, 1, 50_000, 20_000);
    base = linear + 40_000;
    program_port(0, 30_000, base, 5_000, '{10_000}, '{40});
    for (int round = 0; round < 4; round++) begin
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        send_record(40, channel, random_dlc(), 1, 70_000 + channel * 1_000);
        send_record(40, channel, random_dlc(), 1, 30_000 + (5 - channel) * 1_500);
        send_record(40, channel, random_dlc(), 1, 25_000 + channel * 700);
        send_record(40, channel, random_dlc(), 1, 0);
      end
      run_clocks(10_000);
    end
    wait_until(base + 160_000);
    finish_test();
    if (records_expired < 24) begin
      fail($sformatf("only %0d records expired", records_expired));
    end
  endtask

  // Deficits carry over between slots when containers fill
  task automatic test_drr_carry();
    longint base;
    common_setup();
    default_stream(41, 1);
    set_quantum(0, 76);
    set_quantum(1, 100);
    set_quantum(2, 200);
    set_quantum(3, 300);
    set_quantum(4, 90);
    set_quantum(5, 150);
    base = linear + 40_000;
    program_port(0, 20_000, base, 4_000, '{6_000}, '{41});
    for (int index = 0; index < 40; index++) begin
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        send_record(41, channel, random_dlc(), 1);
      end
    end
    wait_until(base + 200_000);
    finish_test();
  endtask

  // Records that do not fit stay queued for the next slot
  task automatic test_oversize();
    longint base;
    common_setup();
    default_stream(42, 1);
    set_quantum(0, 2000);
    base = linear + 40_000;
    program_port(0, 20_000, base, 4_000, '{6_000}, '{42});
    for (int index = 0; index < 25; index++) begin
      send_record(42, 0, 15, 1);
    end
    for (int index = 0; index < 10; index++) begin
      send_record(42, 1, 0, 0);
    end
    wait_until(base + 100_000);
    finish_test();
  endtask

  // A slot with nothing pending still sends a minimum frame
  task automatic test_empty_containers();
    longint base;
    common_setup();
    default_stream(43, 3);
    base = linear + 30_000;
    program_port(0, 15_000, base, 3_000, '{1_000}, '{43});
    wait_until(base + 80_000);
    finish_test();
    if (stat_count[STAT_SET_STREAM][43][STAT_EMPTY_CONTAINERS] < 5) begin
      fail("too few empty containers");
    end
  endtask

  // Reset in the middle of traffic, then a record and a register access in the first clock after init
  task automatic test_reset_mid();
    longint base;
    longint open_edge;
    logic [31:0] rdata;
    bit error;
    common_setup();
    default_stream(50, 3);
    base = linear + 30_000;
    out_stall_pct = 20;
    program_port(0, 20_000, base, 5_000, '{3_000}, '{50});
    for (int index = 0; index < 40; index++) begin
      send_record(50, index % NUM_CAN, random_dlc(), 1);
    end
    wait_until(base + 20_000 + 3_000 - firing_lead(0) + 300);
    $display("reset at edge %0d", edge_count);

    apply_reset();
    clear_counts();
    expects.delete();
    out_stall_pct = 0;
    send_record(51, 2, 3, 0);
    fork
      begin
        logic [31:0] status;
        bit status_error;
        csr_access(0, 'h000, '0, status, status_error);
        if (status_error || status[0] !== 1'b1) begin
          fail("status read in the first clock after init");
        end
      end
    join_none
    wait_init();
    open_edge = edge_count;
    @(posedge clk);
    @(posedge clk);
    if (queues[51][2].size() != 1 || queues[51][2][0].tail_edge != open_edge + 1) begin
      fail("record not taken in the first clock after init");
    end
    wait fork;
    set_source_mac(0, 48'h02_00_00_00_0A_01);
    set_source_mac(1, 48'h02_00_00_00_0B_01);
    default_stream(51, 1);
    base = linear + 30_000;
    program_port(0, 20_000, base, 5_000, '{3_000}, '{51});
    for (int index = 0; index < 20; index++) begin
      send_record(51, index % NUM_CAN, random_dlc(), 1);
    end
    wait_until(base + 70_000);
    csr_access(0, 'h000, '0, rdata, error);
    finish_test();
  endtask

  // A step longer than a cycle: the calendar restarts at base plus whole cycles
  task automatic test_restart();
    longint base;
    common_setup();
    default_stream(60, 1);
    default_stream(61, 1);
    base = linear + 40_000;
    program_port(0, 30_000, base, 5_000, '{7_000, 21_000}, '{60, 61});
    for (int round = 0; round < 3; round++) begin
      send_record(60, 0, 4, 0);
      send_record(61, 1, 4, 0);
      run_clocks(10_000);
    end
    wait_until(base + 70_000);

    // Forward step of 3.4 cycles
    @(negedge clk);
    step_pending = 102_000;
    @(negedge clk);
    timer_restart[0] = 1'b1;
    model_start_port(0, linear + firing_lead(0));
    @(negedge clk);
    timer_restart[0] = 1'b0;
    for (int round = 0; round < 4; round++) begin
      send_record(60, 0, 4, 0);
      send_record(61, 1, 4, 0);
      run_clocks(10_000);
    end

    // Backward step of 2.5 cycles
    @(negedge clk);
    step_pending = -75_000;
    @(negedge clk);
    timer_restart[0] = 1'b1;
    model_start_port(0, linear + firing_lead(0));
    @(negedge clk);
    timer_restart[0] = 1'b0;
    for (int round = 0; round < 4; round++) begin
      send_record(60, 0, 4, 0);
      run_clocks(10_000);
    end
    finish_test();
  endtask

  // A backward step of more than a cycle after a slot was built a lead early builds it once only
  task automatic test_restart_back_cycle();
    longint base;
    longint due;
    common_setup();
    default_stream(62, 1);
    default_stream(63, 1);
    base = linear + 40_000;
    program_port(0, 30_000, base, 5_000, '{7_000, 21_000}, '{62, 63});
    for (int round = 0; round < 3; round++) begin
      send_record(62, 0, 4, 0);
      send_record(63, 1, 4, 0);
      run_clocks(10_000);
    end

    // Step back 1.5 cycles once the 21 us slot of a cycle has fired but before its time
    due = base + 4 * 30_000 + 21_000;
    wait_until(due - 2_000);
    $display("restart_back_cycle: stepping back 45 us at %0d, 2 us before the slot at %0d", linear, due);
    @(negedge clk);
    step_pending = -45_000;
    @(negedge clk);
    timer_restart[0] = 1'b1;
    model_start_port(0, linear + firing_lead(0));
    @(negedge clk);
    timer_restart[0] = 1'b0;
    for (int round = 0; round < 6; round++) begin
      send_record(62, 0, 4, 0);
      send_record(63, 1, 4, 0);
      run_clocks(10_000);
    end
    finish_test();
  endtask

  // A forward step past an armed base time brings in the new calendar bank with the change
  task automatic test_forward_armed();
    longint base;
    longint next_base;
    int old_containers;
    common_setup();
    for (int stream = 64; stream < 68; stream++) begin
      default_stream(stream, 1);
    end
    base = linear + 40_000;
    program_port(0, 30_000, base, 5_000, '{7_000, 21_000}, '{64, 65});
    wait_until(base + 70_000);

    // Arm the second calendar far ahead, as the cycle timer does for a late base time
    write_slot(0, 0, 4_000, 66);
    write_slot(0, 1, 18_000, 67);
    write_calendar_length(0, 2);
    next_base = base + 20 * 30_000;
    arm_change(0, 30_000, next_base);
    run_clocks(5_000);

    // Step past the adjusted base time: the timer swaps and drops change_armed with its restart
    $display("forward_armed: stepping from %0d to 50 us past the armed base time %0d", linear, next_base);
    @(negedge clk);
    step_pending = next_base - linear + 50_000;
    @(negedge clk);
    timer_armed[0] = 1'b0;
    timer_base[0] = next_base;
    timer_cycle[0] = 30_000;
    timer_restart[0] = 1'b1;
    model_start_port(0, linear + firing_lead(0));
    @(negedge clk);
    timer_restart[0] = 1'b0;
    old_containers = stat_count[STAT_SET_STREAM][64][STAT_CONTAINERS] + stat_count[STAT_SET_STREAM][65][STAT_CONTAINERS];
    for (int round = 0; round < 6; round++) begin
      for (int stream = 64; stream < 68; stream++) begin
        send_record(stream, stream % NUM_CAN, 4, 0);
      end
      run_clocks(10_000);
    end
    finish_test();
    if (stat_count[STAT_SET_STREAM][64][STAT_CONTAINERS] + stat_count[STAT_SET_STREAM][65][STAT_CONTAINERS]
        > old_containers + 2) begin
      fail("slots of the old calendar bank kept firing after the change was taken");
    end
    if (stat_count[STAT_SET_STREAM][66][STAT_CONTAINERS] == 0 || stat_count[STAT_SET_STREAM][67][STAT_CONTAINERS] == 0) begin
      fail("slots of the new calendar bank did not fire after the change was taken");
    end
  endtask

  // A forward step shorter than a cycle past an armed base time, with the timer swapping first
  task automatic test_forward_armed_short();
    longint base;
    longint next_base;
    common_setup();
    for (int stream = 64; stream < 68; stream++) begin
      default_stream(stream, 1);
    end
    base = linear + 40_000;
    program_port(0, 30_000, base, 5_000, '{7_000, 21_000}, '{64, 65});
    wait_until(base + 70_000);
    write_slot(0, 0, 4_000, 66);
    write_slot(0, 1, 18_000, 67);
    write_calendar_length(0, 2);
    next_base = base + 20 * 30_000;
    arm_change(0, 30_000, next_base);

    // Step 30 us from 25 us before the base time; the timer swaps three clocks later
    wait_until(next_base - 25_000);
    $display("forward_armed_short: stepping 30 us from %0d past the armed base time %0d", linear, next_base);
    @(negedge clk);
    step_pending = 30_000;
    repeat (3) @(negedge clk);
    timer_armed[0] = 1'b0;
    timer_base[0] = next_base;
    timer_cycle[0] = 30_000;
    for (int round = 0; round < 6; round++) begin
      for (int stream = 64; stream < 68; stream++) begin
        send_record(stream, stream % NUM_CAN, 4, 0);
      end
      run_clocks(10_000);
    end
    finish_test();
    if (stat_count[STAT_SET_STREAM][66][STAT_CONTAINERS] == 0 || stat_count[STAT_SET_STREAM][67][STAT_CONTAINERS] == 0) begin
      fail("slots of the new calendar bank did not fire after the change was taken");
    end
  endtask

  // First change taken by the timer at a short forward step, before the calendar swaps
  // The timer drops change_armed from the clock in which the stepped time shows to five clocks
  // later. Every round starts from a reset and a time set 30 ms ahead, so cycle_start still holds
  // a start of the round before, about 1,000 cycles behind the new base time.
  task automatic test_first_change_step();
    int unsigned offsets [$] = '{0, 15_000, 25_000};
    int streams [$] = '{70, 71, 72};
    int unsigned cycle_ns = 30_000;
    int unsigned lead = 5_000;

    for (int delay = 6; delay >= 1; delay--) begin
      longint base;
      int copies_before;
      logic [31:0] rdata;

      // Reset the unit and set the time ahead
      if (delay != 6) begin
        apply_reset();
        clear_counts();
        expects.delete();
      end
      check_deadline = 0;
      max_fire_latency = 0;
      common_setup();
      @(negedge clk);
      step_pending = 30_000_000;
      run_clocks(4);

      // Arm the first calendar while the timer is not running
      foreach (streams[index]) begin
        default_stream(streams[index], 1);
        send_record(streams[index], index, 8, 0);
      end
      foreach (offsets[index]) begin
        write_slot(0, index, offsets[index], streams[index]);
      end
      write_calendar_length(0, offsets.size());
      idle_timer(0, lead);
      base = linear + 40_000;
      arm_change(0, cycle_ns, base);
      max_fire_latency = 16;

      // Step from 2 us before the calendar's swap time to 3 us past the base time
      wait_until(base - firing_lead(0) - 2_000);
      $display("first_change_step: change_armed falls %0d clocks after the step shows, base %0d",
               delay - 1, base);
      copies_before = copies_received;
      @(negedge clk);
      step_pending = 10_000;
      repeat (delay) @(negedge clk);
      timer_armed[0] = 1'b0;
      timer_base[0] = base;
      timer_cycle[0] = cycle_ns;
      timer_running[0] = 1'b1;

      // Check the later slots against their deadlines once the slot stepped over is sent
      while (copies_received == copies_before && linear < base + 20_000) begin
        @(posedge clk);
      end
      if (copies_received == copies_before) begin
        fail($sformatf("no container for the slot at the base time 17 us after the step (delay %0d)",
                       delay));
      end
      check_deadline = 1;

      // Run three cycles and check the bank, the length and the slot count
      foreach (streams[index]) begin
        send_record(streams[index], index, 15, 1);
      end
      wait_until(base + 3 * cycle_ns - firing_lead(0) - 2_000);
      csr_read('h000, rdata);
      if (rdata[1] !== 1'b1 || rdata[3] !== 1'b1) begin
        fail($sformatf("status 0x%0h after the step, expected counter A running on bank 1", rdata));
      end
      csr_read('h011, rdata);
      if (rdata != offsets.size()) begin
        fail($sformatf("operating length %0d after the step, expected %0d", rdata, offsets.size()));
      end
      finish_test();
      foreach (streams[index]) begin
        if (stat_count[STAT_SET_STREAM][streams[index]][STAT_CONTAINERS] != 3) begin
          fail($sformatf("stream %0d built %0d containers in three cycles, expected 3 (delay %0d)",
                         streams[index], stat_count[STAT_SET_STREAM][streams[index]][STAT_CONTAINERS],
                         delay));
        end
      end
      $display("first_change_step: delay %0d done, %0d errors so far", delay, errors);
    end
  endtask

  // A refused cell abandons the copy, counts no buffer and frees everything
  task automatic test_no_buffer();
    longint base;
    common_setup();
    default_stream(44, 1);
    base = linear + 30_000;
    program_port(0, 20_000, base, 5_000, '{5_000}, '{44});
    for (int round = 0; round < 6; round++) begin
      for (int index = 0; index < 30; index++) begin
        send_record(44, index % NUM_CAN, random_dlc(), 1);
      end
      while (!(frer.req_valid && frer.req_stream == 44)) @(posedge clk);
      run_clocks(round * 7);
      if (round % 2 == 0) begin
        refuse_allocs = 1;
      end
      run_clocks(4_000);
    end
    finish_test();
    if (refused_count != 3) begin
      fail($sformatf("%0d allocations refused, expected 3", refused_count));
    end
  endtask

  // Register window, table access and the commit pause
  task automatic test_tables();
    logic [31:0] rdata;
    logic [127:0] table_data;
    bit error;
    longint base;
    longint request_edge;
    stream_setup_t entry;
    common_setup();

    csr_read('h000, rdata);
    if (rdata[0] !== 1'b1) begin
      fail("status does not show init done");
    end
    csr_read('h001, rdata);
    if (rdata != 32'h0000_0A01) begin
      fail("source MAC A low read back wrong");
    end
    csr_read('h00A, rdata);
    if (rdata != 128) begin
      fail($sformatf("quantum reset value %0d", rdata));
    end
    csr_write('h000, 1, 1);
    csr_write('h011, 1, 1);
    csr_write('h3FF, 1, 1);
    csr_write('h009, 75, 1);
    csr_write('h009, 2048, 1);
    csr_write('h009, 76);
    csr_write('h010, 513, 1);
    csr_write('h010, 512);
    csr_read('h010, rdata);
    if (rdata != 512) begin
      fail("admin length read back wrong");
    end
    csr_write('h010, 0);

    entry.destination = 48'h0123_4567_89AB;
    entry.vid = 12'hABC;
    entry.pcp = 3'd5;
    entry.port_mask = 2'd3;
    entry.tc = 3'd6;
    entry.max_age = 28'h0FE_DCBA;
    entry.aging_threshold = 28'h123_4567;
    write_stream(200, entry);
    table_access(0, TABLE_PACKER_STREAM, 200, '0, table_data, error);
    if (error || table_data != stream_entry(entry)) begin
      fail("stream entry read back wrong");
    end
    table_access(1, TABLE_PACKER_STREAM, 256, '1, table_data, error);
    if (!error) begin
      fail("stream index 256 accepted");
    end
    table_access(1, TABLE_CALENDAR_A, 512, '0, table_data, error);
    if (!error) begin
      fail("calendar index 512 accepted");
    end
    table_access(0, TABLE_GATE_LIST_A, 0, '0, table_data, error);
    if (!error) begin
      fail("foreign table answered");
    end
    write_slot(1, 17, 32'h0001_2345, 99);
    table_access(0, TABLE_CALENDAR_B, 17, '0, table_data, error);
    if (error || table_data != {88'd0, 8'd99, 32'h0001_2345}) begin
      fail("calendar entry read back wrong");
    end

    // Commit pause while slots keep firing
    default_stream(70, 1);
    base = linear + 20_000;
    program_port(0, 10_000, base, 3_000, '{2_000}, '{70});
    for (int round = 0; round < 6; round++) begin
      send_record(70, round % NUM_CAN, random_dlc(), 1);
      wait_until(base + round * 10_000 + 2_000 - firing_lead(0) - 30);
      tables.pause_request <= 1'b1;
      request_edge = edge_count;
      while (!tables.paused) begin
        @(posedge clk);
        if (edge_count - request_edge > 64) begin
          fail("paused not reached within 64 clocks");
          break;
        end
      end
      entry = setup[70];
      entry.vid = 12'(300 + round);
      write_stream(70, entry);
      run_clocks(20 + $urandom % 30);
      tables.pause_request <= 1'b0;
      run_clocks(2);
    end
    wait_until(base + 80_000);
    finish_test();
  endtask

  // Random streams, traffic and back-pressure on every handshake
  task automatic test_random();
    longint base;
    int streams [$];
    int unsigned offsets_a [$];
    int streams_a [$];
    int unsigned offsets_b [$];
    int streams_b [$];
    int unsigned offset;
    int cycles;
    common_setup();
    in_gap_pct = 20;
    out_stall_pct = 25;
    alloc_stall_pct = 20;
    write_stall_pct = 20;
    read_stall_pct = 20;
    free_stall_pct = 20;
    frer_stall_pct = 30;
    stat_stall_pct = 30;
    max_delay = 5;
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      set_quantum(channel, 76 + $urandom % 300);
    end
    offset = 1_000;
    for (int index = 0; index < 8; index++) begin
      int stream;
      int mask;
      stream = 100 + index * 7;
      mask = (index < 4) ? 1 : (index < 6) ? 2 : 3;
      default_stream(stream, mask, (index % 3 == 0) ? 60_000 : 0, (index % 2 == 0) ? 25_000 : 0);
      streams.push_back(stream);
      offset += 1_000 + $urandom % 3_000;
      if (mask == 2) begin
        offsets_b.push_back(offset);
        streams_b.push_back(stream);
      end else begin
        offsets_a.push_back(offset);
        streams_a.push_back(stream);
      end
    end
    base = linear + 40_000;
    program_port(0, 40_000, base, 8_000, offsets_a, streams_a);
    program_port(1, 40_000, base, 8_000, offsets_b, streams_b);
    cycles = 8;
    for (int step = 0; step < cycles * 20; step++) begin
      int burst;
      burst = $urandom % 6;
      for (int index = 0; index < burst; index++) begin
        send_record(streams[$urandom % streams.size()], $urandom % NUM_CAN, random_dlc(), $urandom % 2,
                    ($urandom % 4 == 0) ? $urandom % 90_000 : 0);
      end
      run_clocks(600 + $urandom % 800);
    end
    finish_test();
  endtask

  // Heavy random load: containers fill, channels block and deficits carry over
  task automatic test_random_heavy();
    longint base;
    int streams [$];
    int unsigned offsets_a [$];
    int streams_a [$];
    int unsigned offsets_b [$];
    int streams_b [$];
    int unsigned offset;
    common_setup();
    in_gap_pct = 5;
    out_stall_pct = 15;
    alloc_stall_pct = 10;
    write_stall_pct = 10;
    read_stall_pct = 10;
    free_stall_pct = 10;
    frer_stall_pct = 10;
    stat_stall_pct = 10;
    max_delay = 6;
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      set_quantum(channel, 76 + $urandom % 200);
    end
    offset = 2_000;
    for (int index = 0; index < 6; index++) begin
      int stream;
      int mask;
      stream = 3 + index * 41;
      mask = (index < 3) ? 1 : (index < 5) ? 2 : 3;
      default_stream(stream, mask, (index % 2 == 0) ? 120_000 : 0, (index % 3 == 0) ? 40_000 : 0);
      streams.push_back(stream);
      offset += 3_000 + $urandom % 4_000;
      if (mask == 2) begin
        offsets_b.push_back(offset);
        streams_b.push_back(stream);
      end else begin
        offsets_a.push_back(offset);
        streams_a.push_back(stream);
      end
    end
    base = linear + 40_000;
    program_port(0, 50_000, base, 10_000, offsets_a, streams_a);
    program_port(1, 50_000, base, 10_000, offsets_b, streams_b);
    for (int step = 0; step < 120; step++) begin
      int burst;
      int stream;
      stream = streams[$urandom % streams.size()];
      burst = 10 + $urandom % 40;
      for (int index = 0; index < burst; index++) begin
        int channel;
        channel = ($urandom % 3 == 0) ? 0 : $urandom % NUM_CAN;
        send_record(stream, channel, random_dlc(), $urandom % 2, ($urandom % 8 == 0) ? $urandom % 150_000 : 0);
      end
      while (used_count > 1_500) begin
        run_clocks(100);
      end
      run_clocks(300 + $urandom % 1_500);
    end
    finish_test();
  endtask

  // Records that reach the packer after the slot's time less the lead go in that slot inside the
  // intake allowance and in the next cycle's after it
  task automatic test_intake_allowance();
    longint base;
    longint due;
    longint nominal;
    int unsigned lead = 10_000;
    int unsigned cycle_ns = 50_000;
    common_setup();
    default_stream(90, 1);
    base = linear + 60_000;
    program_port(0, cycle_ns, base, lead, '{20_000}, '{90});
    due = base + cycle_ns + 20_000;
    nominal = due - lead;

    // Send two records inside the allowance and one after it
    wait_until(nominal + 10 * CLOCK_NS);
    $display("record on channel 0 at nominal time + %0d ns", linear - nominal);
    send_record(90, 0, 0, 0);
    wait_until(nominal + INTAKE_ALLOWANCE_NS - 7 * CLOCK_NS);
    $display("record on channel 1 at nominal time + %0d ns", linear - nominal);
    send_record(90, 1, 0, 0);
    wait_until(nominal + INTAKE_ALLOWANCE_NS + 20 * CLOCK_NS);
    $display("record on channel 2 at nominal time + %0d ns", linear - nominal);
    send_record(90, 2, 0, 0);

    // Check the first two went in the slot and the third waits for the next cycle
    wait_until(nominal + INTAKE_ALLOWANCE_NS + 300);
    $display("after the slot at %0d: queued %0d %0d %0d", due, queues[90][0].size(),
             queues[90][1].size(), queues[90][2].size());
    if (queues[90][0].size() != 0 || queues[90][1].size() != 0) begin
      fail("record inside the intake allowance missed its slot");
    end
    if (queues[90][2].size() != 1) begin
      fail("record after the intake allowance taken by the slot");
    end
    wait_until(nominal + cycle_ns + INTAKE_ALLOWANCE_NS + 300);
    $display("after the slot at %0d: queued %0d", due + cycle_ns, queues[90][2].size());
    if (queues[90][2].size() != 0) begin
      fail("record after the intake allowance missed the next cycle");
    end
    finish_test();
  endtask

  // Restart pulses alternate between the ports, nine on each, so that both counts wrap. Each pulse
  // comes at least 2 us away from every slot's firing, because the calendar model fires a few clocks
  // ahead of the unit. Stream 40 of port A's calendar has copies on both ports, and every copy must
  // carry the count of its own port when the slot fired.
  localparam int unsigned COUNT_CYCLE_A = 30_000;
  localparam int unsigned COUNT_CYCLE_B = 40_000;

  function automatic bit near_firing(longint when, longint base, int port, int unsigned cycle_ns,
                                     int unsigned offsets [$]);
    longint phase;
    foreach (offsets[index]) begin
      phase = (when - base + firing_lead(port) - offsets[index]) % cycle_ns;
      if (phase < 0) begin
        phase += cycle_ns;
      end
      if (phase < 2_000 || phase > cycle_ns - 2_000) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic test_restart_count();
    longint base;
    longint when;
    int missing;
    common_setup();
    default_stream(40, 3);
    default_stream(41, 1);
    default_stream(42, 2);
    base = linear + 50_000;
    program_port(0, COUNT_CYCLE_A, base, 5_000, '{7_000, 21_000}, '{40, 41});
    program_port(1, COUNT_CYCLE_B, base, 6_000, '{10_000}, '{42});
    wait_until(base + 10_000);
    when = linear;
    for (int pulse = 0; pulse < 18; pulse++) begin
      int port;
      port = pulse % 2;
      send_record(40, pulse % NUM_CAN, random_dlc(), 0);
      send_record(42, pulse % NUM_CAN, random_dlc(), 1);
      when = when + 45_000 + ($urandom % 20) * 1_000;
      while (near_firing(when, base, 0, COUNT_CYCLE_A, '{7_000, 21_000})
             || near_firing(when, base, 1, COUNT_CYCLE_B, '{10_000})) begin
        when += 500;
      end
      wait_until(when);
      @(negedge clk);
      timer_restart[port] = 1'b1;
      model_start_port(port, linear + firing_lead(port));
      @(negedge clk);
      timer_restart[port] = 1'b0;
      $display("restart pulse %0d on port %0d at %0d, counts now %0d and %0d", pulse, port, linear,
               model_restart_count[0], model_restart_count[1]);
    end
    run_clocks(40_000);
    finish_test();
    missing = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int count = 0; count < 8; count++) begin
        if (!restart_counts_seen[port][count]) begin
          missing++;
        end
      end
    end
    $display("copies %0d, restart counts seen on port A %p, on port B %p", copies_received, restart_counts_seen[0],
             restart_counts_seen[1]);
    if (missing != 0 || model_restart_count[0] != 3'd1 || model_restart_count[1] != 3'd1) begin
      fail($sformatf("%0d restart counts never seen in a copy, final counts %0d and %0d", missing,
                     model_restart_count[0], model_restart_count[1]));
    end
  endtask

  function automatic bit known_test(string name);
    return name == "random_heavy" || name == "smoke" || name == "enqueue_race" || name == "slot_timing" || name == "replicated" || name == "build_time" || name == "calendar_swap" || name == "first_change" || name == "aging_expiry" || name == "drr_carry" || name == "oversize" || name == "empty_containers" || name == "reset_mid" || name == "restart" || name == "no_buffer" || name == "tables" || name == "random" || name == "restart_back_cycle" || name == "forward_armed" || name == "forward_armed_short" || name == "first_change_step" || name == "intake_allowance" || name == "restart_count";
  endfunction

  // Each test runs in its own process
  initial begin
    wait (test_running);
    if (test_name == "smoke") begin
      test_smoke();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "enqueue_race") begin
      test_enqueue_race();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "slot_timing") begin
      test_slot_timing();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "replicated") begin
      test_replicated();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "build_time") begin
      test_build_time();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "calendar_swap") begin
      test_calendar_swap();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "aging_expiry") begin
      test_aging_expiry();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "drr_carry") begin
      test_drr_carry();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "oversize") begin
      test_oversize();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "empty_containers") begin
      test_empty_containers();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "reset_mid") begin
      test_reset_mid();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "restart") begin
      test_restart();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "restart_back_cycle") begin
      test_restart_back_cycle();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "forward_armed") begin
      test_forward_armed();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "forward_armed_short") begin
      test_forward_armed_short();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "no_buffer") begin
      test_no_buffer();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "tables") begin
      test_tables();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "first_change") begin
      test_first_change();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "random") begin
      test_random();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "random_heavy") begin
      test_random_heavy();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "first_change_step") begin
      test_first_change_step();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "intake_allowance") begin
      test_intake_allowance();
      test_running = 0;
    end
  end

  initial begin
    wait (test_running);
    if (test_name == "restart_count") begin
      test_restart_count();
      test_running = 0;
    end
  end
