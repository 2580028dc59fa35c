// Tests

  // Reset the unit and every model, then wait for the end of init
  task automatic reset_all();
    rst_n = 1'b0;
    csr.req_valid = 1'b0;
    csr.req_write = 1'b0;
    csr.req_addr = '0;
    csr.req_wdata = '0;
    tables.req_valid = 1'b0;
    tables.req_write = 1'b0;
    tables.req_table = TABLE_GATE_LIST_A;
    tables.req_index = '0;
    tables.req_data = '0;
    tables.pause_request = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    frames.delete();
    frame_requests.delete();
    lane_queue[0].delete();
    lane_queue[1].delete();
    for (int tc = 0; tc < 8; tc++) begin
      tc_sent_order[tc][0].delete();
      tc_sent_order[tc][1].delete();
      tc_max_length[tc] = 1522;
      tc_express[tc] = tc >= 6;
      tc_strict[tc] = tc >= 6;
      tc_quantum[tc] = 1536;
    end
    eras.delete();
    era_window_cache.delete();
    bank_count[0] = 0;
    bank_count[1] = 0;
    admin_bank_model = 0;
    admin_cycle_model = 1_000_000;
    admin_base_model = 0;
    admin_hold_model = 0;
    admin_release_model = 0;
    lead_model = 10_000;
    byte_time_model = 8;
    timestamp_correction_model = 0;
    override_valid = 1'b0;
    restart_era = -1;
    restart_hold = 1'b0;
    model_hold_level = 1'b0;
    timestamp_expect.delete();
    timestamp_pulses = 0;
    stat_count.delete();
    frames_out = 0;
    express_frames = 0;
    preempt_frames = 0;
    reset_pool();
    rst_n = 1'b1;
    while (!operational) begin
      if (csr.req_ready || tables.req_ready || fabric_in.ready != '0) begin
        fail("a port accepts before the unit is operational");
      end
      @(posedge clk);
      #1;
    end
  endtask

  // Write a gate list into the admin bank
  task automatic write_bank(input gate_entry_t entries[$]);
    int bank;
    bank = admin_bank_model;
    for (int index = 0; index < entries.size(); index++) begin
      logic [127:0] data;
      data = '0;
      data[31:0] = entries[index].interval;
      data[39:32] = entries[index].gates;
      data[41:40] = entries[index].op;
      table_write(GATE_TABLE, bank * 256 + index, data);
      bank_model[bank][index] = entries[index];
    end
    csr_write(REG_ENTRY_COUNT_0 + 10'(bank), 32'(entries.size()));
    bank_count[bank] = entries.size();
  endtask

  function automatic gate_entry_t entry(int unsigned interval, logic [7:0] gates, gate_op_e op);
    gate_entry_t value;
    value.interval = interval;
    value.gates = gates;
    value.op = op;
    return value;
  endfunction

  // Program the admin schedule without arming it
  era_t staged_era;
  longint last_arm_cycle;

  task automatic stage_schedule(input gate_entry_t entries[$], input longint cycle_time, input longint base,
                                input longint hold_advance = 0, input longint release_advance = 0);
    write_bank(entries);
    csr_write(REG_CYCLE_TIME, 32'(cycle_time));
    csr_write(REG_BASE_TIME_LOW, base[31:0]);
    csr_write(REG_BASE_TIME_HIGH, base[63:32]);
    csr_write(REG_HOLD_ADVANCE, 32'(hold_advance));
    csr_write(REG_RELEASE_ADVANCE, 32'(release_advance));
    staged_era.start = base;
    staged_era.cycle_time = cycle_time;
    staged_era.count = entries.size();
    staged_era.hold_advance = hold_advance;
    staged_era.release_advance = release_advance;
    for (int index = 0; index < entries.size(); index++) begin
      staged_era.entries[index] = entries[index];
    end
  endtask

  // Arm the staged schedule and check the adjusted base time
  task automatic arm_staged();
    era_t era;
    longint arm_time;
    longint expected;
    logic [31:0] low;
    logic [31:0] high;
    csr_write(REG_CONFIG_CHANGE, 32'd1);
    arm_time = csr_accept_time + INCREMENT_NS;
    last_arm_time = arm_time;
    last_arm_cycle = csr_accept_cycle;
    expected = adjusted_base(arm_time, staged_era.start, staged_era.cycle_time, lead_model);
    while (!cycle.change_armed) begin
      @(posedge clk);
      #1;
    end
    if (longint'(cycle.next_base_time) != expected) begin
      fail($sformatf("adjusted base time %0d, model %0d (armed at %0d, base %0d)", cycle.next_base_time, expected, arm_time,
                     staged_era.start));
    end
    csr_read(REG_NEXT_BASE_LOW, low);
    csr_read(REG_NEXT_BASE_HIGH, high);
    if ({high, low} != 64'(expected)) begin
      fail("NEXT_BASE_TIME registers disagree with the model");
    end
    if (cycle.next_cycle_time != 32'(staged_era.cycle_time)) begin
      fail("next_cycle_time wrong");
    end
    era = staged_era;
    era.start = expected;
    eras.push_back(era);
    admin_bank_model = 1 - admin_bank_model;
  endtask

  // Program the admin schedule, arm it and check the adjusted base time
  task automatic arm_schedule(input gate_entry_t entries[$], input longint cycle_time, input longint base,
                              input longint hold_advance = 0, input longint release_advance = 0);
    stage_schedule(entries, cycle_time, base, hold_advance, release_advance);
    arm_staged();
  endtask

  task automatic wait_time(input longint target);
    while (longint'(time_bus.linear_ns) < target) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic wait_clocks(input int clocks);
    repeat (clocks) @(posedge clk);
    #1;
  endtask

  task automatic wait_swap();
    wait_time(eras[eras.size()-1].start + 10);
    wait_clocks(4);
    if (!cycle.running || cycle.change_armed) begin
      fail("schedule did not swap at its adjusted base time");
    end
    if (longint'(cycle.base_time) != eras[eras.size()-1].start) begin
      fail($sformatf("operating base %0d, expected %0d", cycle.base_time, eras[eras.size()-1].start));
    end
  endtask

  function automatic bit frame_done(int id);
    if (!frames[id].accepted) begin
      return 1'b0;
    end
    if (frames[id].sent || frames[id].step_doomed) begin
      return 1'b1;
    end
    if (frames[id].oversize_at_entry || frames[id].length > tc_max_length[frames[id].tc]) begin
      return 1'b1;
    end
    return frames[id].window_doomed;
  endfunction

  // Wait for every frame to leave or be dropped and every cell to come back
  task automatic drain(input int limit = 400000);
    int clocks;
    bit done;
    clocks = 0;
    do begin
      wait_clocks(50);
      clocks += 50;
      done = frame_requests.size() == 0 && lane_queue[0].size() == 0 && lane_queue[1].size() == 0
        && free_pool.size() == NUM_CELLS;
      foreach (frames[id]) begin
        if (!frame_done(id)) begin
          done = 1'b0;
        end
      end
    end while (!done && clocks < limit);
    if (!done) begin
      int pending;
      pending = 0;
      foreach (frames[id]) begin
        if (!frame_done(id)) begin
          pending++;
        end
      end
      fail($sformatf("not drained after %0d clocks: %0d frames pending, %0d cells held", clocks, pending,
                     NUM_CELLS - free_pool.size()));
    end
  endtask

  // Accounting at the end of a test
  task automatic final_checks();
    int dropped;
    int step_dropped;
    int sent;
    string step_key;
    logic [31:0] value;
    wait_clocks(20);
    dropped = 0;
    step_dropped = 0;
    sent = 0;
    foreach (frames[id]) begin
      if (frames[id].sent) begin
        sent++;
      end else begin
        dropped++;
        if (dropped_for_step(id)) begin
          step_dropped++;
        end
      end
    end
    $display("frames: %0d sent (%0d express, %0d preemptable), %0d dropped, %0d of them at time steps", sent,
             express_frames, preempt_frames, dropped, step_dropped);
    if (stat_total(int'(DROP_OVERSIZE)) != dropped - step_dropped) begin
      fail($sformatf("%0d oversize drops counted, %0d frames dropped as oversize", stat_total(int'(DROP_OVERSIZE)),
                     dropped - step_dropped));
    end

    // Count every time step drop once, on the port set
    step_key = $sformatf("%0d/%0d/%0d", STAT_SET_PORT, PORT, DROP_TIME_STEP);
    if (stat_total(int'(DROP_TIME_STEP)) != step_dropped
        || (step_dropped != 0 && (!stat_count.exists(step_key) || stat_count[step_key] != step_dropped))) begin
      fail($sformatf("%0d time step drops counted, %0d on the port set, %0d frames dropped at time steps",
                     stat_total(int'(DROP_TIME_STEP)), stat_count.exists(step_key) ? stat_count[step_key] : 0,
                     step_dropped));
    end
    if (stat_total(int'(STAT_FRAMES_OUT)) != sent) begin
      fail($sformatf("%0d frames out counted, %0d frames sent", stat_total(int'(STAT_FRAMES_OUT)), sent));
    end
    if (free_pool.size() != NUM_CELLS) begin
      fail($sformatf("%0d cells not freed", NUM_CELLS - free_pool.size()));
    end
    csr_read(REG_SLOTS_IN_USE, value);
    if (value != 0) begin
      fail($sformatf("%0d descriptor slots still in use", value));
    end
    check_timestamps();
  endtask

  task automatic check_timestamps();
    logic [31:0] count;
    logic [31:0] lost;
    int tagged_sent;
    int tagged_dropped;
    int tagged_stepped;

    // Expect a timestamp for each tagged frame sent and a drop signal for each tagged frame dropped as
    // oversize. A tagged container dropped at a time step gets neither.
    tagged_sent = 0;
    tagged_dropped = 0;
    tagged_stepped = 0;
    foreach (frames[id]) begin
      if (frames[id].timestamp_request) begin
        if (frames[id].sent) begin
          tagged_sent++;
        end else if (dropped_for_step(id)) begin
          tagged_stepped++;
        end else begin
          tagged_dropped++;
        end
        if (frames[id].timestamp_reports != (frames[id].sent ? 1 : 0)) begin
          fail($sformatf("tagged frame %0d (%s) gave %0d timestamp reports", id, frames[id].sent ? "sent" : "dropped",
                         frames[id].timestamp_reports));
        end
        if (frames[id].drop_reports != ((frames[id].sent || dropped_for_step(id)) ? 0 : 1)) begin
          fail($sformatf("tagged frame %0d (%s) gave %0d drop signals", id, frames[id].sent ? "sent" : "dropped",
                         frames[id].drop_reports));
        end
      end
    end
    $display("timestamps: %0d tagged frames sent, %0d dropped as oversize, %0d dropped at time steps, %0d reports on timestamp_valid",
             tagged_sent, tagged_dropped, tagged_stepped, timestamp_pulses);
    $display("timestamps: %0d drop signals on timestamp_drop_valid, %0d of them while the statistics port stalled",
             drop_pulses, drop_stalled_pulses);
    if (drop_pulses != tagged_dropped) begin
      fail($sformatf("%0d drop signals, %0d tagged frames dropped", drop_pulses, tagged_dropped));
    end
    if (timestamp_pulses != timestamp_expect.size()) begin
      fail($sformatf("%0d reports on timestamp_valid, %0d first-word handshakes of tagged frames", timestamp_pulses,
                     timestamp_expect.size()));
    end

    // Read the queue back through the registers
    csr_read(REG_TIMESTAMP_LOST, lost);
    if (int'(lost) != ((timestamp_expect.size() > 8) ? timestamp_expect.size() - 8 : 0)) begin
      fail($sformatf("%0d timestamps counted lost, %0d captured with room for 8", lost, timestamp_expect.size()));
    end
    csr_read(REG_TIMESTAMP_STATUS, count);
    if (int'(count) != ((timestamp_expect.size() > 8) ? 8 : timestamp_expect.size())) begin
      fail($sformatf("%0d timestamps queued, %0d expected", count, timestamp_expect.size()));
    end
    for (int index = 0; index < int'(count) && index < timestamp_expect.size(); index++) begin
      logic [31:0] tag;
      logic [31:0] low;
      logic [31:0] high;
      csr_read(REG_TIMESTAMP_TAG, tag);
      csr_read(REG_TIMESTAMP_LOW, low);
      csr_read(REG_TIMESTAMP_HIGH, high);
      csr_write(REG_TIMESTAMP_POP, 32'd1);
      if (tag[7:0] != timestamp_expect[index].tag || {high, low} != 64'(timestamp_expect[index].time_ns)) begin
        fail($sformatf("timestamp %0d: tag %0d time %0d, expected tag %0d time %0d", index, tag[7:0], {high, low},
                       timestamp_expect[index].tag, timestamp_expect[index].time_ns));
      end
    end
  endtask

  function automatic int random_length();
    unique case ($urandom_range(0, 3))
      0: return 60;
      1: return $urandom_range(61, 200);
      2: return $urandom_range(201, 1000);
      default: return $urandom_range(1001, 1522);
    endcase
  endfunction

  // Two express windows with hold and release, shared classes between them
  function automatic void standard_list(ref gate_entry_t entries[$]);
    entries.delete();
    entries.push_back(entry(12_000, 8'h80, GATE_OP_SET_HOLD));
    entries.push_back(entry(38_000, 8'h7F, GATE_OP_SET_RELEASE));
    entries.push_back(entry(15_000, 8'h80, GATE_OP_SET_HOLD));
    entries.push_back(entry(60_000, 8'h3F, GATE_OP_SET_RELEASE));
  endfunction

  // Mixed traffic on a running schedule
  task automatic test_random();
    gate_entry_t entries[$];
    longint start;
    standard_list(entries);
    mac_mode[0] = $urandom_range(0, 2);
    mac_mode[1] = $urandom_range(0, 2);
    timestamp_correction_model = -40;
    csr_write(REG_TIMESTAMP_CORRECTION, 32'(timestamp_correction_model));
    arm_schedule(entries, 125_000, 0, 2_000, 500);
    wait_swap();
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;
    start = eras[0].start;
    for (int cycle_index = 1; cycle_index <= 5; cycle_index++) begin
      longint cycle_start;
      cycle_start = start + cycle_index * 125_000;
      for (int burst = 0; burst < 12; burst++) begin
        int tc;
        tc = $urandom_range(0, 6);
        void'(make_frame(tc, random_length(), 1'b1, 0, $urandom_range(0, 7) == 0));
      end
      wait_time(cycle_start - 6_000);
      for (int window = 0; window < 2; window++) begin
        longint open_time;
        int count;
        open_time = cycle_start + ((window == 0) ? 0 : 50_000);
        count = $urandom_range(1, 3);
        for (int index = 0; index < count; index++) begin
          void'(make_frame(7, $urandom_range(60, 300), 1'b0, open_time, $urandom_range(0, 3) == 0, 8'($urandom_range(0, 255))));
        end
        if (window == 0) begin
          wait_time(cycle_start + 44_000);
        end
      end
      $display("cycle %0d: %0d frames out", cycle_index, frames_out);
    end
    drain();
    final_checks();
  endtask

  // First container of a window, a shared window, and a slot below the lead
  task automatic test_eight_clock();
    gate_entry_t entries[$];
    longint start;
    int worst_first;
    int worst_shared;
    mac_mode[0] = 0;
    mac_mode[1] = 1;
    byte_time_model = 16;
    csr_write(REG_BYTE_TIME, 32'(byte_time_model));
    entries.push_back(entry(20_000, 8'h80, GATE_OP_SET));
    entries.push_back(entry(30_000, 8'h3F, GATE_OP_SET));
    entries.push_back(entry(20_000, 8'h80, GATE_OP_SET));
    entries.push_back(entry(55_000, 8'h3F, GATE_OP_SET));
    arm_schedule(entries, 125_000, 0);
    wait_swap();
    gate_check_enable = 1'b1;
    start = eras[0].start;
    worst_first = 0;
    worst_shared = 0;
    for (int cycle_index = 1; cycle_index <= 4; cycle_index++) begin
      longint cycle_start;
      int window_frames[$];
      cycle_start = start + cycle_index * 125_000;
      for (int burst = 0; burst < 8; burst++) begin
        void'(make_frame($urandom_range(0, 5), random_length(), 1'b1, 0));
      end
      // Window at offset 0: three containers built a lead ahead
      wait_time(cycle_start - 8_000);
      window_frames.delete();
      for (int index = 0; index < 3; index++) begin
        window_frames.push_back(make_frame(7, $urandom_range(60, 400), 1'b0, cycle_start, 1'b0, 8'(index)));
      end
      wait_time(cycle_start + 15_000);
      check_window(window_frames, cycle_start, worst_first, worst_shared);
      // Window at offset 50 us: one container arriving 1 us before it opens
      wait_time(cycle_start + 49_000);
      window_frames.delete();
      window_frames.push_back(make_frame(7, 1000, 1'b0, cycle_start + 50_000, 1'b0, 8'd9));
      window_frames.push_back(make_frame(7, 60, 1'b0, cycle_start + 50_000, 1'b0, 8'd10));
      wait_time(cycle_start + 65_000);
      check_window(window_frames, cycle_start + 50_000, worst_first, worst_shared);
    end
    $display("eight-clock rule: first container after %0d clocks, shared window after %0d clocks", worst_first, worst_shared);
    drain();
    final_checks();
  endtask

  task automatic check_window(input int window_frames[$], input longint open_time, inout int worst_first, inout int worst_shared);
    for (int index = 0; index < window_frames.size(); index++) begin
      int id;
      longint clocks;
      id = window_frames[index];
      if (!frames[id].sent) begin
        fail($sformatf("container %0d of the window at %0d not sent", id, open_time));
        continue;
      end
      if (index == 0) begin
        clocks = (frames[id].offered_time - open_time) / INCREMENT_NS;
        if (clocks > worst_first) begin
          worst_first = int'(clocks);
        end
      end else begin
        clocks = frames[id].offered_clock - frames[window_frames[index-1]].last_clock;
        if (clocks > worst_shared) begin
          worst_shared = int'(clocks);
        end
      end
      if (clocks > 8) begin
        fail($sformatf("container %0d offered %0d clocks after %s", id, clocks, (index == 0) ? "its gate opened" : "the previous container"));
      end
    end
  endtask

  // A swap whose new list closes the express gate at its base time and starts with set-and-hold
  task automatic test_swap_close();
    gate_entry_t entries[$];
    longint swap_time;
    int late_frame;
    int short_frame;
    mac_mode[0] = 0;
    mac_mode[1] = 0;
    entries.push_back(entry(125_000, 8'hFF, GATE_OP_SET));
    arm_schedule(entries, 125_000, 0, 3_000, 1_000);
    wait_swap();
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;
    entries.delete();
    entries.push_back(entry(20_000, 8'h3F, GATE_OP_SET_HOLD));
    entries.push_back(entry(105_000, 8'hFF, GATE_OP_SET_RELEASE));
    arm_schedule(entries, 125_000, eras[0].start + 3 * 125_000, 3_000, 1_000);
    swap_time = eras[1].start;
    $display("swap armed for %0d", swap_time);
    wait_time(swap_time - 4_000);
    late_frame = make_frame(7, 1000, 1'b0, swap_time - 4_000, 1'b0, 8'd1);
    wait_time(swap_time - 2_500);
    short_frame = make_frame(6, 60, 1'b1, 0);
    wait_time(swap_time + 500);
    if (frames[late_frame].sent && frames[late_frame].offered_time < swap_time) begin
      fail("a container that ends after the swap started before it");
    end
    if (!frames[short_frame].sent) begin
      fail("a short express frame that fits before the swap was held back");
    end
    if (!hold_request) begin
      fail("hold not raised for the new list's first entry");
    end
    wait_time(swap_time + 25_000);
    if (!frames[late_frame].sent) begin
      fail("held container not sent once its gate reopened");
    end else begin
      $display("container offered at %0d, %0d ns after the swap", frames[late_frame].offered_time, frames[late_frame].offered_time - swap_time);
    end
    if (hold_rises != 1) begin
      fail($sformatf("%0d hold rises, expected 1", hold_rises));
    end
    drain();
    final_checks();
  endtask

  // Arm past base times at several phases of the cycle, including within the lead of a boundary
  task automatic test_past_base();
    gate_entry_t entries[$];
    longint phases[$];
    standard_list(entries);
    lead_model = 12_000;
    csr_write(REG_PACKING_LEAD, 32'(lead_model));
    if (cycle.packing_lead != time_t'(lead_model)) begin
      fail("packing lead not passed to the packer");
    end
    arm_schedule(entries, 125_000, 0, 2_000, 500);
    wait_swap();
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;
    phases = '{0, 1_000, 60_000, 125_000 - 12_000 - 4_096 - 200, 125_000 - 12_000 - 4_096 + 100, 125_000 - 7_000,
               125_000 - 1_000, 124_990};
    foreach (phases[index]) begin
      longint now_value;
      longint target;
      longint cycle_time;
      cycle_time = (index % 2 == 0) ? 125_000 : 250_000;
      now_value = longint'(time_bus.linear_ns);
      target = now_value - (now_value % 125_000) + 125_000 + phases[index];
      wait_time(target);
      void'(make_frame(7, 100, 1'b0, longint'(time_bus.linear_ns)));
      void'(make_frame(2, 400, 1'b1, 0));
      arm_schedule(entries, cycle_time, 17 + 125_000 * (index + 1), 2_000, 500);
      if (eras[eras.size()-1].start - last_arm_time < lead_model + CHANGE_MARGIN_NS) begin
        fail("adjusted base time closer than the lead and margin");
      end
      $display("phase %0d: armed at %0d (%0d into the cycle), adjusted base %0d", phases[index], last_arm_time,
               (last_arm_time - eras[0].start) % 125_000, eras[eras.size()-1].start);
      wait_swap();
      check_operating(eras[eras.size()-1]);
      wait_time(longint'(time_bus.linear_ns) + 2 * cycle_time);
    end
    $display("%0d gate checks", gate_checks);
    drain();
    final_checks();
  endtask

  task automatic check_operating(input era_t era);
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] cycle_value;
    csr_read(REG_OPER_BASE_LOW, low);
    csr_read(REG_OPER_BASE_HIGH, high);
    csr_read(REG_OPER_CYCLE_TIME, cycle_value);
    if ({high, low} != 64'(era.start) || cycle_value != 32'(era.cycle_time)) begin
      fail($sformatf("operating base %0d cycle %0d, expected %0d and %0d", {high, low}, cycle_value, era.start, era.cycle_time));
    end
  endtask

  // Steps while the first schedule is armed, and a step back to before the operating base time
  task automatic test_step_armed();
    gate_entry_t entries[$];
    longint base;
    standard_list(entries);
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;
    base = longint'(time_bus.linear_ns) + 1_000_000;
    arm_schedule(entries, 125_000, base, 2_000, 500);
    wait_clocks(500);
    apply_step(-300_000);
    wait_clocks(2000);
    if (restart_pulses != 1 || cycle.running || !cycle.change_armed) begin
      fail("a long step with the first change armed did not restart, or started the schedule");
    end
    wait_swap();
    wait_time(eras[0].start + 10_000);
    apply_step(-200_000);
    wait_clocks(2000);
    if (restart_pulses != 2) begin
      fail("a step back to before the base time did not restart");
    end
    wait_time(eras[0].start + 3 * 125_000);
    entries.delete();
    entries.push_back(entry(40_000, 8'h0F, GATE_OP_SET));
    entries.push_back(entry(85_000, 8'hF0, GATE_OP_SET));
    base = longint'(time_bus.linear_ns) + 600_000;
    arm_schedule(entries, 125_000, base);
    apply_step(900_000);
    wait_clocks(4);
    if (restart_pulses != 3 || cycle.change_armed || longint'(cycle.base_time) != eras[1].start) begin
      fail("a long step past an armed base time did not take the change at once");
    end
    check_operating(eras[1]);
    for (int index = 0; index < 16; index++) begin
      void'(make_frame($urandom_range(0, 7), random_length(), 1'b1, 0));
    end
    wait_time(longint'(time_bus.linear_ns) + 3 * 125_000);
    $display("%0d gate checks, %0d restarts", gate_checks, restart_pulses);
    drain();
    final_checks();
  endtask

  // Hold rises exactly the hold advance before every set-and-hold entry
  task automatic test_hold();
    gate_entry_t entries[$];
    int cycles;
    entries.push_back(entry(10_000, 8'h80, GATE_OP_SET_HOLD));
    entries.push_back(entry(5_000, 8'h81, GATE_OP_SET));
    entries.push_back(entry(30_000, 8'h7F, GATE_OP_SET_RELEASE));
    entries.push_back(entry(6_000, 8'hC0, GATE_OP_SET_HOLD));
    entries.push_back(entry(74_000, 8'h3F, GATE_OP_SET_RELEASE));
    arm_schedule(entries, 125_000, 0, 4_321, 777);
    wait_swap();
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;
    cycles = 6;
    wait_time(longint'(time_bus.linear_ns) + cycles * 125_000);
    $display("%0d hold rises, %0d falls, %0d gate checks", hold_rises, hold_falls, gate_checks);
    if (hold_rises < 2 * cycles - 1) begin
      fail($sformatf("only %0d hold rises in %0d cycles", hold_rises, cycles));
    end
    drain();
    final_checks();
  endtask

  // Hold and release advances of up to three clocks of time, on short entries
  task automatic test_hold_short();
    gate_entry_t entries[$];
    longint hold_advances[$];
    longint release_advances[$];
    int groups;
    int cycles;
    int failed_pairs;
    hold_advances = '{2, 3, 1, 6, 9, 4, 5};
    release_advances = '{3, 1, 2, 9, 6, 5, 4};
    groups = 40;
    cycles = 2;
    failed_pairs = 0;

    // Build groups of 143 ns, so the events fall at every phase of the clock
    for (int group = 0; group < groups; group++) begin
      entries.push_back(entry(48, 8'hFF, GATE_OP_SET));
      entries.push_back(entry(45, 8'h80, GATE_OP_SET_HOLD));
      entries.push_back(entry(50, 8'h7F, GATE_OP_SET_RELEASE));
    end
    entries.push_back(entry(125_000, 8'hFF, GATE_OP_SET));
    for (int pair = 0; pair < hold_advances.size(); pair++) begin
      int errors_before;
      int rises_before;
      int falls_before;

      // Arm the next advances and check from the swap on
      arm_schedule(entries, 125_000, 0, hold_advances[pair], release_advances[pair]);
      wait_swap();
      gate_check_enable = 1'b1;
      hold_check_enable = 1'b1;
      errors_before = errors;
      rises_before = hold_rises;
      falls_before = hold_falls;
      wait_time(longint'(time_bus.linear_ns) + cycles * 125_000);

      // Report each pair, since the cycle phase against the clock changes every cycle
      $display("hold advance %0d ns, release advance %0d ns: %0d rises, %0d falls, %0d errors",
               hold_advances[pair], release_advances[pair], hold_rises - rises_before,
               hold_falls - falls_before, errors - errors_before);
      if (errors != errors_before) begin
        failed_pairs++;
      end
      if (hold_rises - rises_before < cycles * groups - 1 || hold_falls - falls_before < cycles * groups - 1) begin
        fail($sformatf("hold moved %0d and %0d times in %0d cycles", hold_rises - rises_before,
                       hold_falls - falls_before, cycles));
      end
    end
    $display("%0d of %0d advance pairs failed, %0d gate checks", failed_pairs, hold_advances.size(), gate_checks);
    drain();
    final_checks();
  endtask

  // Drop oversize frames at entry, and at the head once the class maximum falls
  task automatic test_oversize();
    gate_entry_t entries[$];
    mac_mode[0] = 0;
    mac_mode[1] = 0;
    set_class(3, 1'b0, 1'b0, 200, 1536);

    // Tag two frames dropped at entry and two that are sent
    for (int index = 0; index < 10; index++) begin
      void'(make_frame(3, (index % 2 == 0) ? 300 : 150, 1'b1, 0, index < 4));
    end
    void'(make_frame(7, 1200, 1'b0, 0, 1'b1));
    wait_clocks(3000);
    entries.push_back(entry(125_000, 8'hF7, GATE_OP_SET));
    arm_schedule(entries, 125_000, 0);
    wait_swap();
    gate_check_enable = 1'b1;

    // Tag frames that wait behind a closed gate, of which those over 140 bytes are dropped at the head
    for (int index = 0; index < 6; index++) begin
      void'(make_frame(3, 120 + index * 10, 1'b1, 0, 1'b1));
    end
    wait_clocks(2000);
    set_class(3, 1'b0, 1'b0, 140, 1536);
    set_class(7, 1'b1, 1'b1, 1000, 1536);
    entries.delete();
    entries.push_back(entry(125_000, 8'hFF, GATE_OP_SET));
    arm_schedule(entries, 125_000, 0);
    wait_swap();
    drain();
    final_checks();
    if (stat_total(int'(DROP_OVERSIZE)) < 8) begin
      fail("too few oversize drops");
    end
  endtask

  // Frames longer than every window of their class are dropped at the head, and the class flows on
  task automatic test_window_oversize();
    gate_entry_t entries[$];
    int long_frames[$];
    int short_frames[$];
    longint expected_drops;
    mac_mode[0] = 0;
    mac_mode[1] = 0;

    // Class 2 open for 10 us of each cycle, class 4 over nine entries of 1 us, class 5 never
    $display("window_oversize: arming a list with a 10 us window for class 2");
    entries.push_back(entry(10_000, 8'h04, GATE_OP_SET));
    for (int index = 0; index < 9; index++) begin
      entries.push_back(entry(1_000, 8'h10, GATE_OP_SET));
    end
    entries.push_back(entry(97_000, 8'hC0, GATE_OP_SET));
    arm_schedule(entries, 125_000, 0);
    wait_swap();
    gate_check_enable = 1'b1;

    // The limit of class 2 is 9,936 ns. A frame of 1,220 bytes (9,952 ns) is within the window
    // but not within the margin, and one of 1,180 bytes (9,632 ns) fits.
    $display("window_oversize: queueing long and short frames");
    long_frames.push_back(make_frame(2, 1500, 1'b1, 0, 1'b1));
    long_frames.push_back(make_frame(2, 1220, 1'b0, longint'(time_bus.linear_ns)));
    short_frames.push_back(make_frame(2, 1180, 1'b1, 0, 1'b1));
    for (int index = 0; index < 6; index++) begin
      short_frames.push_back(make_frame(2, 200 + 50 * index, 1'b1, 0));
    end
    // Eight entries of 1 us give class 4 a window of 8 us, though it is open for 9 us
    long_frames.push_back(make_frame(4, 1000, 1'b1, 0));
    short_frames.push_back(make_frame(4, 950, 1'b1, 0));
    short_frames.push_back(make_frame(4, 300, 1'b1, 0));
    void'(make_frame(5, 100, 1'b1, 0));
    wait_clocks(150_000);

    foreach (long_frames[index]) begin
      if (frames[long_frames[index]].sent) begin
        fail($sformatf("frame %0d longer than its window was sent", long_frames[index]));
      end
    end
    foreach (short_frames[index]) begin
      if (!frames[short_frames[index]].sent) begin
        fail($sformatf("frame %0d behind a long frame was not sent", short_frames[index]));
      end
    end
    expected_drops = long_frames.size();
    if (stat_total(int'(DROP_OVERSIZE)) != expected_drops) begin
      fail($sformatf("%0d oversize drops counted, %0d expected", stat_total(int'(DROP_OVERSIZE)), expected_drops));
    end

    // A new list that opens class 5 and widens class 2 lets long frames through
    $display("window_oversize: swapping to a list with a 20 us window for class 2");
    entries.delete();
    entries.push_back(entry(20_000, 8'h24, GATE_OP_SET));
    entries.push_back(entry(105_000, 8'hD0, GATE_OP_SET));
    arm_schedule(entries, 125_000, 0);
    wait_swap();
    long_frames.delete();
    long_frames.push_back(make_frame(2, 1500, 1'b1, 0));
    drain();
    if (!frames[long_frames[0]].sent) begin
      fail("frame within the new window was not sent");
    end
    final_checks();
  endtask

  // Frames at the window limit and one byte over it, for a run of one entry and a run of eight
  task automatic test_window_boundary();
    gate_entry_t entries[$];
    int at_limit[$];
    int over_limit[$];
    longint limit;
    mac_mode[0] = 0;
    mac_mode[1] = 0;

    // Use one ns per byte so that the limit is met to the nanosecond
    byte_time_model = 1;
    csr_write(REG_BYTE_TIME, 32'(byte_time_model));

    // Class 7 open for one entry of 1,200 ns, class 6 for eight entries of 150 ns
    $display("window_boundary: arming a list with 1,200 ns windows for classes 7 and 6");
    entries.push_back(entry(1_200, 8'h80, GATE_OP_SET));
    for (int index = 0; index < 8; index++) begin
      entries.push_back(entry(150, 8'h40, GATE_OP_SET));
    end
    entries.push_back(entry(122_600, 8'h3F, GATE_OP_SET));
    arm_schedule(entries, 125_000, 0);
    wait_swap();
    gate_check_enable = 1'b1;
    limit = window_limit_at(longint'(time_bus.linear_ns), 7);
    if (limit != 1_200 - WINDOW_MARGIN_NS || window_limit_at(longint'(time_bus.linear_ns), 6) != limit) begin
      fail($sformatf("model window limits %0d and %0d, expected %0d", limit, window_limit_at(longint'(time_bus.linear_ns), 6),
                     1_200 - WINDOW_MARGIN_NS));
    end

    // Queue one byte over the limit ahead of a frame exactly at it, in both classes
    $display("window_boundary: queueing frames with wire times of %0d and %0d ns", limit + 1, limit);
    for (int tc = 7; tc >= 6; tc--) begin
      over_limit.push_back(make_frame(tc, int'(limit) - 24 + 1, 1'b1, 0));
      at_limit.push_back(make_frame(tc, int'(limit) - 24, 1'b1, 0));
    end
    drain();

    foreach (over_limit[index]) begin
      if (frames[over_limit[index]].sent) begin
        fail($sformatf("frame %0d one byte over its window limit was sent", over_limit[index]));
      end
    end
    foreach (at_limit[index]) begin
      longint offset;
      int id;
      id = at_limit[index];
      if (!frames[id].sent) begin
        fail($sformatf("frame %0d at its window limit was not sent", id));
        continue;
      end
      offset = (frames[id].offered_time - eras[0].start) % eras[0].cycle_time;
      offset -= (frames[id].tc == 7) ? 0 : 1_200;
      $display("window_boundary: class %0d frame offered %0d ns after its gate opened, %0d ns before it closed",
               frames[id].tc, offset, 1_200 - offset - (limit));
    end
    final_checks();
  endtask

  // A container waits for its container time even with its gate open
  task automatic test_container_time();
    longint due;
    mac_mode[0] = 0;
    mac_mode[1] = 0;
    due = 0;
    for (int index = 0; index < 20; index++) begin
      // Containers of one class arrive in container time order, as the packer builds them
      if (due < longint'(time_bus.linear_ns)) begin
        due = longint'(time_bus.linear_ns);
      end
      due = due + longint'($urandom_range(500, 30_000));
      void'(make_frame(7, $urandom_range(60, 500), 1'b0, due, 1'b1, 8'(index)));
      void'(make_frame(1, random_length(), 1'b1, 0));
      wait_clocks($urandom_range(100, 3000));
    end
    drain();
    foreach (frames[id]) begin
      if (!frames[id].from_host && frames[id].offered_time - frames[id].container_time > 8 * INCREMENT_NS) begin
        fail($sformatf("container %0d offered %0d ns after its time", id, frames[id].offered_time - frames[id].container_time));
      end
    end
    final_checks();
  endtask

  // Steps longer than one cycle restart the schedule
  task automatic test_step_large();
    gate_entry_t entries[$];
    logic [31:0] restarts;
    standard_list(entries);
    arm_schedule(entries, 125_000, 0, 2_000, 500);
    wait_swap();
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;
    wait_time(longint'(time_bus.linear_ns) + 140_000);
    apply_step(3 * 125_000 + 17_000);
    wait_clocks(2000);
    if (restart_pulses != 1) begin
      fail($sformatf("%0d restart pulses after a forward step of three cycles", restart_pulses));
    end
    wait_time(longint'(time_bus.linear_ns) + 200_000);
    apply_step(-(2 * 125_000 + 61_000));
    wait_clocks(2000);
    if (restart_pulses != 2) begin
      fail($sformatf("%0d restart pulses after a backward step of two cycles", restart_pulses));
    end
    for (int index = 0; index < 10; index++) begin
      void'(make_frame($urandom_range(0, 6), random_length(), 1'b1, 0));
    end
    wait_time(longint'(time_bus.linear_ns) + 200_000);
    apply_step(50_000);
    wait_clocks(2000);
    if (restart_pulses != 2) begin
      fail("a step shorter than a cycle restarted the schedule");
    end
    wait_time(longint'(time_bus.linear_ns) + 150_000);
    csr_read(REG_RESTART_COUNT, restarts);
    if (restarts != 2) begin
      fail($sformatf("restart count %0d", restarts));
    end
    $display("%0d gate checks, %0d restarts", gate_checks, restarts);
    drain();
    final_checks();
  endtask

  // A backward step inside a cycle only lengthens the current entry
  task automatic test_step_backward();
    gate_entry_t entries[$];
    int rises_before;
    standard_list(entries);
    arm_schedule(entries, 125_000, 0, 2_000, 500);
    wait_swap();
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;
    wait_time(eras[0].start + 2 * 125_000 + 50_000 + 1_000);
    rises_before = hold_rises;
    hold_check_enable = 1'b0;
    apply_step(-3_000);
    settle_count = 4;
    wait_time(eras[0].start + 2 * 125_000 + 64_000);
    if (hold_rises != rises_before || !hold_request) begin
      fail("hold request moved after a short backward step");
    end
    wait_time(eras[0].start + 2 * 125_000 + 66_000);
    hold_check_enable = 1'b1;
    wait_time(eras[0].start + 2 * 125_000 + 90_000);
    wait_time(longint'(time_bus.linear_ns) + 2 * 125_000);
    if (restart_pulses != 0) begin
      fail("a short backward step restarted the schedule");
    end
    $display("%0d gate checks", gate_checks);
    drain();
    final_checks();
  endtask

  // Containers around time steps. The list of 125 us opens classes 6 and 7 from 30 to 50 us and from
  // 90 to 110 us, and a class 7 stream has slots at 30.5 and 91 us, each delivered 7 us before its time
  // as the packer does with the reset packing lead of 10 us. A step longer than the cycle restarts the
  // schedule.
  localparam longint STEP_CYCLE_NS = 125_000;

  int step_stale[$];
  int step_fresh[$];
  int step_late[$];
  longint step_late_from[int];
  int step_hosts[$];

  task automatic step_setup(output longint base);
    gate_entry_t entries[$];
    mac_mode[0] = 0;
    mac_mode[1] = 0;
    step_stale.delete();
    step_fresh.delete();
    step_late.delete();
    step_late_from.delete();
    step_hosts.delete();
    express_list(entries);
    arm_schedule(entries, STEP_CYCLE_NS, longint'(time_bus.linear_ns) + 1_000_000, 2_000, 500);
    wait_swap();
    base = eras[0].start;
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;
  endtask

  // Start of the first cycle at or after t
  function automatic longint cycle_after(input longint base, input longint t);
    return base + (floor_div(t - base - 1, STEP_CYCLE_NS) + 1) * STEP_CYCLE_NS;
  endfunction

  // List a container as dropped by a restart, or else as leaving within 8 clocks of its time
  function automatic void step_expect(input int id, input bit restart);
    if (restart) begin
      step_stale.push_back(id);
    end else begin
      step_fresh.push_back(id);
    end
  endfunction

  // Queue at 332 us the container of the slot at 341 us, tagged, and two class 6 host frames that wait
  // for their gate, then step at 339.2 us and let a class 6 container of a slot fired before the step
  // arrive 1 us after it with the restart count from before the step
  task automatic step_across(input longint base, input longint offset);
    int count_before;
    bit restart;
    restart = offset > STEP_CYCLE_NS || offset < -STEP_CYCLE_NS;
    wait_time(base + 332_000);
    step_expect(make_frame(7, 200, 1'b0, base + 341_000, 1'b1, 8'd1), restart);
    wait_time(base + 338_000);
    step_hosts.push_back(make_frame(6, 300, 1'b1, 0));
    step_hosts.push_back(make_frame(6, 120, 1'b1, 0));
    wait_time(base + 339_200);
    count_before = model_restart_count;
    apply_step(offset);
    $display("step of %0d ns at %0d ns after the base time, now %0d ns after it", offset, 339_200,
             longint'(time_bus.linear_ns) - base);
    wait_clocks(333);
    step_expect(make_frame(6, 400, 1'b0, base + 349_000, 1'b0, 8'd2, count_before), restart);
  endtask

  // Queue the container of a slot of the new time 7 us before its time
  task automatic step_slot(input longint due);
    wait_time(due - 7_000);
    step_fresh.push_back(make_frame(7, $urandom_range(60, 400), 1'b0, due, 1'b0, 8'd1));
  endtask

  // Expect a container to leave within 8 clocks of the current time, after a step passed its time
  function automatic void step_late_now(input int id);
    step_late.push_back(id);
    step_late_from[id] = longint'(time_bus.linear_ns);
  endfunction

  // Check the drops, the containers' first words and the host frames
  task automatic step_results(input int expected_drops);
    string step_key;
    drain();
    foreach (step_stale[index]) begin
      if (frames[step_stale[index]].sent) begin
        fail($sformatf("container %0d of a slot fired before a restart was sent", step_stale[index]));
      end
      if (!frames[step_stale[index]].step_doomed) begin
        fail($sformatf("container %0d of a slot fired before a restart was not marked by the model", step_stale[index]));
      end
    end
    foreach (step_fresh[index]) begin
      int id;
      longint clocks;
      id = step_fresh[index];
      if (!frames[id].sent) begin
        fail($sformatf("container %0d due at %0d was not sent", id, frames[id].container_time));
        continue;
      end
      clocks = (frames[id].offered_time - frames[id].container_time) / INCREMENT_NS;
      $display("container due at %0d offered %0d clocks after its time", frames[id].container_time, clocks);
      if (clocks > 8) begin
        fail($sformatf("container %0d offered %0d clocks after its time", id, clocks));
      end
    end
    foreach (step_late[index]) begin
      int id;
      longint clocks;
      id = step_late[index];
      if (!frames[id].sent) begin
        fail($sformatf("late container %0d due at %0d was not sent", id, frames[id].container_time));
        continue;
      end
      clocks = (frames[id].offered_time - step_late_from[id]) / INCREMENT_NS;
      $display("container due at %0d, late from %0d, offered %0d clocks after that", frames[id].container_time,
               step_late_from[id], clocks);
      if (clocks < 0 || clocks > 8) begin
        fail($sformatf("late container %0d offered %0d clocks after %0d", id, clocks, step_late_from[id]));
      end
    end
    foreach (step_hosts[index]) begin
      if (!frames[step_hosts[index]].sent) begin
        fail($sformatf("host frame %0d queued across the step was not sent", step_hosts[index]));
      end
    end
    step_key = $sformatf("%0d/%0d/%0d", STAT_SET_PORT, PORT, DROP_TIME_STEP);
    $display("%0d DROP_TIME_STEP events on port %0d, %0d expected", stat_count.exists(step_key) ? stat_count[step_key] : 0,
             PORT, expected_drops);
    if (stat_count.exists(step_key) ? stat_count[step_key] != expected_drops : expected_drops != 0) begin
      fail("DROP_TIME_STEP events wrong");
    end
    final_checks();
  endtask

  // A step back of 200 us to 14.2 us into cycle 1, which restarts the schedule. The slot at 280.5 us
  // of cycle 2 comes round again and must not wait behind the container of the slot at 341 us.
  task automatic test_container_step_back();
    longint base;
    step_setup(base);
    step_across(base, -200_000);
    step_slot(base + 280_500);
    step_slot(base + 405_500);
    step_results(2);
  endtask

  // A time set 3 s ahead, which the 32-bit container times of the old time read as about 1.29 s to come
  task automatic test_container_time_set();
    longint base;
    longint cycle_start;
    step_setup(base);
    step_across(base, 64'sd3_000_000_000);
    cycle_start = base + 64'sd3_000_375_000;
    step_slot(cycle_start + 30_500);
    step_slot(cycle_start + 91_000);
    step_slot(cycle_start + 155_500);
    step_slot(cycle_start + 216_000);
    step_slot(cycle_start + 280_500);
    step_results(2);
  endtask

  // A forward step of 300 us, which restarts the schedule, then one of 5 us inside a window of class 7
  // that passes the time of the container waiting for its slot, which then leaves at once
  task automatic test_container_step_forward();
    longint base;
    int late;
    step_setup(base);
    step_across(base, 300_000);
    step_slot(base + 780_500);
    step_slot(base + 841_000);
    wait_time(base + 898_500);
    late = make_frame(7, 100, 1'b0, base + 905_500, 1'b0, 8'd1);
    wait_time(base + 905_000);
    apply_step(5_000);
    step_late_now(late);
    step_slot(base + 966_000);
    step_results(2);
  endtask

  // Steps of -40 ns, +40 ns, -20 us and +1 us taken 1.87 us before the slot at 91 us, and one of -90 us
  // taken 3.5 us after that slot fired with the firing lead of 8,479 ns, each with the slot's container
  // waiting and a class 6 container of the slot at 99 us delivered after the step. None restarts the
  // schedule, so every container leaves at its time. The model does not keep the hold events that a
  // backward step leaves done, so hold_request is not compared until the time before the step is
  // reached again.
  task automatic test_step_small_kept();
    longint base;
    longint cycle_start;
    longint offsets[5];
    longint step_at[5];
    logic [31:0] restarts;
    step_setup(base);
    offsets = '{-40, 40, -20_000, 1_000, -90_000};
    step_at = '{89_130, 89_130, 89_130, 89_130, 91_000 - 8_479 + 3_500};
    step_hosts.push_back(make_frame(1, 300, 1'b1, 0));
    foreach (offsets[index]) begin
      cycle_start = cycle_after(base, longint'(time_bus.linear_ns) + 20_000);
      wait_time(cycle_start + 84_000);
      step_fresh.push_back(make_frame(7, $urandom_range(60, 400), 1'b0, cycle_start + 91_000, 1'b1, 8'd1));
      wait_time(cycle_start + step_at[index]);
      hold_check_enable = offsets[index] > 0;
      apply_step(offsets[index]);
      $display("step of %0d ns at %0d ns into the cycle", offsets[index], step_at[index]);
      step_hosts.push_back(make_frame(6, 120, 1'b1, 0));
      wait_clocks(333);
      step_fresh.push_back(make_frame(6, $urandom_range(60, 400), 1'b0, cycle_start + 99_000, 1'b0, 8'd2));
      wait_time(cycle_start + 90_100);
      hold_check_enable = 1'b1;
      wait_time(cycle_start + 112_000);
    end
    csr_read(REG_RESTART_COUNT, restarts);
    if (restart_pulses != 0 || restarts != 0) begin
      fail($sformatf("%0d restart pulses and a restart count of %0d after steps within the cycle", restart_pulses,
                     restarts));
    end
    step_results(0);
  endtask

  // A step of +40 ns with nothing waiting and a packing lead of 20 us. The container of the slot at
  // 280.5 us fires with the firing lead of 18,479 ns, PACKING_LEAD is then lowered to 8,000 ns, and the
  // container arrives about 1.5 us after the slot fired. It leaves at its time.
  task automatic test_lead_lowered_after_step();
    longint base;
    step_setup(base);
    lead_model = 20_000;
    csr_write(REG_PACKING_LEAD, 32'(lead_model));
    wait_time(base + 261_000);
    apply_step(40);
    wait_time(base + 280_500 - 18_479);
    lead_model = 8_000;
    csr_write(REG_PACKING_LEAD, 32'(lead_model));
    wait_time(base + 280_500 - 18_479 + 1_500);
    step_fresh.push_back(make_frame(7, 300, 1'b0, base + 280_500, 1'b0, 8'd1));
    step_slot(base + 341_000);
    step_results(0);
  endtask

  // Restart steps of exactly 2^32 ns, of -200 us and seven more of +300 us. Around each of the first two,
  // containers with the restart count from before the step arrive one a clock, from before the step
  // to after the pulse, besides the container waiting for its slot and one delivered 1 us after the
  // step. All of them are dropped and counted once. Containers with the new count are sent at their
  // time, also after the count has wrapped.
  task automatic restart_burst(input longint base, input longint offset);
    longint cycle_start;
    int count_before;
    cycle_start = cycle_after(base, longint'(time_bus.linear_ns) + 20_000);
    wait_time(cycle_start + 84_000);
    step_stale.push_back(make_frame(7, 200, 1'b0, cycle_start + 91_000, 1'b1, 8'd1));
    wait_time(cycle_start + 88_000);
    count_before = model_restart_count;
    for (int index = 0; index < 8; index++) begin
      step_stale.push_back(make_frame(7, 20, 1'b0, cycle_start + 92_000, 1'b0, 8'd3, count_before));
    end
    wait_clocks(3);
    apply_step(offset);
    $display("step of %0d ns, restart count %0d before it", offset, count_before);
    for (int index = 0; index < 8; index++) begin
      step_stale.push_back(make_frame(7, 20, 1'b0, cycle_start + 92_000, 1'b0, 8'd3, count_before));
    end
    wait_clocks(333);
    step_stale.push_back(make_frame(6, 400, 1'b0, cycle_start + 99_000, 1'b0, 8'd2, count_before));
    cycle_start = cycle_after(base, longint'(time_bus.linear_ns) + 10_000);
    step_slot(cycle_start + 30_500);
    step_slot(cycle_start + 91_000);
    wait_time(cycle_start + 112_000);
  endtask

  task automatic test_restart_count_drop();
    longint base;
    longint cycle_start;
    int count_before;
    logic [31:0] restarts;
    step_setup(base);
    source_gap_percent = 0;
    restart_burst(base, 64'sd4_294_967_296);
    restart_burst(base, -200_000);
    for (int index = 0; index < 7; index++) begin
      wait_clocks(400);
      count_before = model_restart_count;
      apply_step(300_000);
    end
    wait_clocks(400);
    if (model_restart_count != 3'd1) begin
      fail($sformatf("model restart count %0d after nine restarts", model_restart_count));
    end
    cycle_start = cycle_after(base, longint'(time_bus.linear_ns) + 10_000);
    wait_time(cycle_start + 84_000);
    step_stale.push_back(make_frame(7, 100, 1'b0, cycle_start + 91_000, 1'b0, 8'd4, count_before));
    step_fresh.push_back(make_frame(7, 100, 1'b0, cycle_start + 91_000, 1'b0, 8'd5));
    step_slot(cycle_start + 125_000 + 30_500);
    csr_read(REG_RESTART_COUNT, restarts);
    if (restart_pulses != 9 || restarts != 9) begin
      fail($sformatf("%0d restart pulses and a restart count of %0d, 9 expected", restart_pulses, restarts));
    end
    $display("%0d container heads taken in the clock of a restart pulse", pulse_clock_heads);
    if (pulse_clock_heads == 0) begin
      fail("no container head was taken in the clock of a restart pulse");
    end
    step_results(step_stale.size());
  endtask

  // Forward steps within the cycle that pass a container's time. In a window of class 7 the container
  // leaves at once. A step out of the window leaves it at the head of its class until the next
  // opening, where it goes ahead of the container of that opening's slot.
  task automatic test_step_passes_time();
    longint base;
    longint cycle_start;
    int late;
    int next;
    step_setup(base);
    cycle_start = cycle_after(base, longint'(time_bus.linear_ns) + 20_000);
    wait_time(cycle_start + 88_000);
    late = make_frame(7, 200, 1'b0, cycle_start + 95_000, 1'b1, 8'd1);
    wait_time(cycle_start + 92_000);
    apply_step(10_000);
    step_late_now(late);
    wait_time(cycle_start + 112_000);

    cycle_start = cycle_after(base, longint'(time_bus.linear_ns) + 20_000);
    wait_time(cycle_start + 38_000);
    late = make_frame(7, 60, 1'b0, cycle_start + 45_000, 1'b0, 8'd2);
    wait_time(cycle_start + 44_000);
    apply_step(10_000);
    step_late.push_back(late);
    step_late_from[late] = cycle_start + 90_000;
    wait_time(cycle_start + 84_000);
    next = make_frame(7, 60, 1'b0, cycle_start + 91_000, 1'b0, 8'd1);
    step_fresh.push_back(next);
    step_results(0);
    if (frames[late].sent && frames[next].sent && frames[next].offered_time < frames[late].offered_time) begin
      fail("the container of the next opening left ahead of the late container");
    end
  endtask

  // Byte shares of three shared classes follow their quanta
  task automatic test_dwrr();
    int sent_bytes[3];
    int backlog[3];
    longint measure_start;
    mac_mode[0] = 0;
    mac_mode[1] = 0;
    source_gap_percent = 0;
    set_class(0, 1'b0, 1'b0, 1522, 500);
    set_class(1, 1'b0, 1'b0, 1522, 1000);
    set_class(2, 1'b0, 1'b0, 1522, 2000);
    sent_bytes = '{0, 0, 0};
    measure_start = cycle_number + 3000;
    // Keep every class backlogged, within the cell pool
    for (int round = 0; round < 400; round++) begin
      backlog = '{0, 0, 0};
      foreach (frames[id]) begin
        if (!frames[id].sent) begin
          backlog[frames[id].tc]++;
        end
      end
      for (int tc = 0; tc < 3; tc++) begin
        while (backlog[tc] < 12) begin
          void'(make_frame(tc, $urandom_range(60, 1522), 1'b1, 0));
          backlog[tc]++;
        end
      end
      wait_clocks(100);
    end
    foreach (frames[id]) begin
      if (frames[id].sent && frames[id].offered_clock >= measure_start) begin
        sent_bytes[frames[id].tc] += frames[id].length;
      end
    end
    $display("bytes sent per class: %0d %0d %0d", sent_bytes[0], sent_bytes[1], sent_bytes[2]);
    if (sent_bytes[0] == 0 || sent_bytes[1] * 10 < sent_bytes[0] * 18 || sent_bytes[1] * 10 > sent_bytes[0] * 22) begin
      fail("class 1 share is not twice class 0");
    end
    if (sent_bytes[1] == 0 || sent_bytes[2] * 10 < sent_bytes[1] * 18 || sent_bytes[2] * 10 > sent_bytes[1] * 22) begin
      fail("class 2 share is not twice class 1");
    end
    drain();
    final_checks();
  endtask

  // Reset in the middle of a frame, then a register access and a flit in the first clock after init
  task automatic test_reset_mid_frame();
    logic [31:0] value;
    longint first_clock;
    mac_mode[0] = 2;
    mac_mode[1] = 2;
    for (int index = 0; index < 30; index++) begin
      void'(make_frame($urandom_range(0, 7), random_length(), $urandom_range(0, 1), 0));
    end
    while (!rx_in_frame[1] && !rx_in_frame[0]) begin
      wait_clocks(1);
    end
    wait_clocks(20);
    $display("reset in mid-frame");
    reset_all();
    first_clock = cycle_number;
    void'(make_frame(5, 300, 1'b1, 0));
    csr_read(REG_STATUS, value);
    if (csr_accept_cycle != first_clock) begin
      fail($sformatf("register access accepted %0d clocks after init", csr_accept_cycle - first_clock));
    end
    if (value[0] != 1'b1 || value[1] != 1'b0) begin
      fail($sformatf("status %08h after reset", value));
    end
    for (int index = 0; index < 30; index++) begin
      void'(make_frame($urandom_range(0, 7), random_length(), $urandom_range(0, 1), 0));
    end
    drain();
    final_checks();
  endtask

  // A full bank of 256 short entries with random gates and operations
  task automatic test_long_list();
    gate_entry_t entries[$];
    for (int index = 0; index < 256; index++) begin
      entries.push_back(entry($urandom_range(300, 500), 8'($urandom), gate_op_e'($urandom_range(0, 2))));
    end
    mac_mode[0] = 0;
    mac_mode[1] = 1;
    arm_schedule(entries, 125_000, 0, 200, 150);
    wait_swap();
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;
    for (int cycle_index = 0; cycle_index < 3; cycle_index++) begin
      for (int index = 0; index < 20; index++) begin
        void'(make_frame($urandom_range(0, 7), $urandom_range(60, 120), $urandom_range(0, 1), longint'(time_bus.linear_ns)));
      end
      wait_time(longint'(time_bus.linear_ns) + 125_000);
    end
    $display("%0d hold rises, %0d gate checks", hold_rises, gate_checks);
    drain();
    final_checks();
  endtask

  // Strict classes in order, and strict before shared, on both engines
  task automatic test_priority();
    mac_mode[0] = 2;
    mac_mode[1] = 2;
    set_class(5, 1'b0, 1'b1, 1522, 1536);
    set_class(4, 1'b0, 1'b1, 1522, 1536);
    set_class(3, 1'b1, 1'b0, 1522, 700);
    set_class(6, 1'b1, 1'b0, 1522, 1400);
    for (int round = 0; round < 6; round++) begin
      for (int index = 0; index < 12; index++) begin
        void'(make_frame($urandom_range(0, 7), $urandom_range(60, 400), 1'b1, 0));
      end
      wait_clocks(4000);
    end
    drain();
    final_checks();
  endtask

  // Long read stalls, with every check but the gap-free rule
  task automatic test_read_stall();
    read_stall_max = 12;
    read_ready_percent = 50;
    free_ready_percent = 40;
    for (int round = 0; round < 10; round++) begin
      mac_mode[0] = 0;
      mac_mode[1] = 0;
      for (int index = 0; index < 8; index++) begin
        void'(make_frame($urandom_range(0, 7), random_length(), $urandom_range(0, 1), 0));
      end
      wait_clocks(3000);
    end
    drain();
    final_checks();
    $display("gaps inside frames with long read stalls: express %0d, preemptable %0d, %0d frames", gaps[0], gaps[1], frames_out);
  endtask

  // Count the pops that take their next-frame link from the write register
  int link_bypass_hits;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_queues.pop_accept && u_dut.u_queues.link_write
        && u_dut.u_queues.link_write_slot == u_dut.u_queues.queue_head[u_dut.u_queues.pop_tc]) begin
      link_bypass_hits++;
    end
  end

  // Short frames arriving about as fast as they leave, so that a pop often follows the enqueue behind its head
  task automatic test_link_bypass();
    mac_mode[0] = 0;
    mac_mode[1] = 0;
    read_ready_percent = 100;
    free_ready_percent = 100;
    for (int round = 0; round < 16; round++) begin
      source_gap_percent = 5 * round;
      for (int index = 0; index < 100; index++) begin
        void'(make_frame((index % 2 == 0) ? 7 : $urandom_range(0, 2), $urandom_range(14, 64),
                         $urandom_range(0, 1), longint'(time_bus.linear_ns)));
      end
      wait_clocks(2000);
      $display("link_bypass: round %0d with %0d %% source gaps, %0d pops so far took the link being written", round,
               source_gap_percent, link_bypass_hits);
    end
    drain();
    final_checks();
    if (link_bypass_hits == 0) begin
      fail("no pop took its link from the write register");
    end
  endtask

  // Table and register rules
  task automatic test_tables();
    gate_entry_t entries[$];
    logic [127:0] data;
    logic [31:0] value;
    standard_list(entries);
    write_bank(entries);
    table_read(GATE_TABLE, 2, data);
    if (data[41:0] != {2'(GATE_OP_SET_HOLD), 8'h80, 32'd15_000}) begin
      fail($sformatf("gate entry read back %h", data));
    end
    table_write(GATE_TABLE, 256 + 3, 128'd5, 1'b1);
    table_write(GATE_TABLE, 512, 128'd5, 1'b1);
    table_write(GATE_TABLE, 4, {86'd0, 2'd3, 8'h01, 32'd100}, 1'b1);
    table_read(GATE_TABLE, 600, data, 1'b1);
    table_read((PORT == 0) ? TABLE_GATE_LIST_B : TABLE_GATE_LIST_A, 0, data, 1'b1);
    table_read(TC_TABLE, 8, data, 1'b1);
    set_class(4, 1'b1, 1'b0, 999, 777);
    table_read(TC_TABLE, 4, data);
    if (data[15:0] != 16'd777 || data[27:16] != 12'd999 || data[32] != 1'b1 || data[33] != 1'b0) begin
      fail($sformatf("class entry read back %h", data));
    end
    csr_write(REG_CYCLE_TIME, 32'd124_999, 1'b1);
    csr_write(REG_CYCLE_TIME, 32'd4_000_001, 1'b1);
    csr_write(REG_BYTE_TIME, 32'd0, 1'b1);
    csr_write(REG_OPER_CYCLE_TIME, 32'd1, 1'b1);
    csr_write(10'h3FF, 32'd1, 1'b1);
    csr_write(REG_ENTRY_COUNT_0 + 10'd1, 32'd2, 1'b1);
    csr_write(REG_ENTRY_COUNT_0, 32'd257, 1'b1);
    csr_write(REG_CONFIG_CHANGE, 32'd1);
    csr_write(REG_CYCLE_TIME, 32'd200_000, 1'b1);
    csr_write(REG_CONFIG_CHANGE, 32'd1, 1'b1);
    table_write(GATE_TABLE, 1, 128'd5, 1'b1);
    csr_read(REG_STATUS, value);
    if (value[2] != 1'b1 && value[3] != 1'b1) begin
      fail("status does not show the armed change");
    end
    drain();
    final_checks();
  endtask

  // List of 125 us with two express windows, each behind a hold
  function automatic void express_list(ref gate_entry_t entries[$]);
    entries.delete();
    entries.push_back(entry(30_000, 8'h3F, GATE_OP_SET));
    entries.push_back(entry(20_000, 8'hC0, GATE_OP_SET_HOLD));
    entries.push_back(entry(40_000, 8'h3F, GATE_OP_SET_RELEASE));
    entries.push_back(entry(20_000, 8'hC0, GATE_OP_SET_HOLD));
    entries.push_back(entry(15_000, 8'hFF, GATE_OP_SET_RELEASE));
  endfunction

  task automatic expect_outputs(input string label, input logic [7:0] gates, input bit hold);
    if (gate_state !== gates || hold_request !== hold) begin
      fail($sformatf("%s: gate_state %02h hold_request %0d at %0d, expected %02h and %0d", label, gate_state, hold_request,
                     time_bus.linear_ns, gates, hold));
    end else begin
      $display("%s: gate_state %02h hold_request %0d at %0d", label, gate_state, hold_request, time_bus.linear_ns);
    end
  endtask

  // A step back to before the base time restarts the list in the cycle in force
  task automatic test_restart_before_base();
    gate_entry_t entries[$];
    longint base;
    int early_frames;
    express_list(entries);
    base = longint'(time_bus.linear_ns) + 1_000_000;
    arm_schedule(entries, 125_000, base, 2_000, 500);
    wait_swap();
    base = eras[0].start;
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;

    // Step from inside entry 3 of cycle 0 to 15 us into cycle -1
    wait_time(base + 90_100);
    expect_outputs("before the step", 8'hC0, 1'b1);
    apply_step(-200_000);
    $display("stepped to %0d, %0d ns before the base time", time_bus.linear_ns, base - longint'(time_bus.linear_ns));
    for (int index = 0; index < 24; index++) begin
      void'(make_frame(1, $urandom_range(60, 300), 1'b1, 0));
    end

    // Check the entries and events of cycle -1
    wait_time(base - 125_000 + 20_000);
    expect_outputs("cycle -1 entry 0", 8'h3F, 1'b0);
    wait_time(base - 125_000 + 28_100);
    expect_outputs("cycle -1 hold event", 8'h3F, 1'b1);
    wait_time(base - 125_000 + 30_100);
    expect_outputs("cycle -1 entry 1", 8'hC0, 1'b1);
    wait_time(base - 125_000 + 49_600);
    expect_outputs("cycle -1 release event", 8'hC0, 1'b0);
    wait_time(base - 125_000 + 50_100);
    expect_outputs("cycle -1 entry 2", 8'h3F, 1'b0);
    wait_time(base + 10_000);
    if (restart_pulses != 1) begin
      fail($sformatf("%0d restart pulses after a step back to before the base time", restart_pulses));
    end
    early_frames = 0;
    foreach (frames[id]) begin
      if (frames[id].sent && frames[id].offered_time < base) begin
        early_frames++;
      end
    end
    $display("%0d class 1 frames offered before the base time, %0d gate checks", early_frames, gate_checks);
    if (early_frames == 0) begin
      fail("no class 1 frame left in cycle -1");
    end
    drain();
    final_checks();
  endtask

  // A step two cycles back from the base time, with containers due in cycle -1
  task automatic test_restart_before_base_far();
    gate_entry_t entries[$];
    longint base;
    int first;
    int second;
    express_list(entries);
    base = longint'(time_bus.linear_ns) + 1_000_000;
    arm_schedule(entries, 125_000, base, 2_000, 500);
    wait_swap();
    base = eras[0].start;
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;

    // Step from inside entry 2 of cycle 0 to 20 us into cycle -2
    wait_time(base + 70_000);
    expect_outputs("before the step", 8'h3F, 1'b0);
    apply_step(-300_000);
    $display("stepped to %0d, %0d ns before the base time", time_bus.linear_ns, base - longint'(time_bus.linear_ns));
    wait_time(base - 250_000 + 25_000);
    expect_outputs("cycle -2 entry 0", 8'h3F, 1'b0);
    wait_time(base - 250_000 + 28_100);
    expect_outputs("cycle -2 hold event", 8'h3F, 1'b1);
    wait_time(base - 250_000 + 30_100);
    expect_outputs("cycle -2 entry 1", 8'hC0, 1'b1);

    // Containers of the slots of cycle -1, each queued 7 us before its time as the packer delivers it
    wait_time(base - 94_500 - 7_000);
    first = make_frame(7, 100, 1'b0, base - 94_500);
    wait_time(base - 34_000 - 7_000);
    second = make_frame(7, 100, 1'b0, base - 34_000);
    wait_time(base - 125_000 + 88_100);
    expect_outputs("cycle -1 second hold event", 8'h3F, 1'b1);
    wait_time(base - 125_000 + 109_600);
    expect_outputs("cycle -1 second release event", 8'hC0, 1'b0);
    wait_time(base + 10_000);
    foreach (frames[id]) begin
      if (id == first || id == second) begin
        $display("container %0d due at %0d offered at %0d", id, frames[id].container_time, frames[id].offered_time);
        if (!frames[id].sent || frames[id].offered_time > frames[id].container_time + 1_000) begin
          fail($sformatf("container %0d due at %0d left late or not at all", id, frames[id].container_time));
        end
      end
    end
    if (restart_pulses != 1) begin
      fail($sformatf("%0d restart pulses after a step back to before the base time", restart_pulses));
    end
    $display("%0d gate checks", gate_checks);
    drain();
    final_checks();
  endtask

  // Hold after a long step into entry 0, before any event of its cycle
  task automatic restart_hold_case(input longint from_offset, input longint step, input bit level_before, input bit level_after);
    longint cycle_start;
    cycle_start = eras[eras.size()-1].start;
    cycle_start = cycle_start + ((longint'(time_bus.linear_ns) - cycle_start) / 125_000 + 1) * 125_000;
    wait_time(cycle_start + from_offset);
    if (hold_request !== level_before) begin
      fail($sformatf("hold_request %0d at %0d into the cycle before the step", hold_request, from_offset));
    end
    apply_step(step);
    wait_clocks(250);
    if (hold_request !== level_after) begin
      fail($sformatf("hold_request %0d 250 clocks after a step of %0d ns, expected %0d", hold_request, step, level_after));
    end else begin
      $display("step of %0d ns from %0d ns into a cycle: hold_request %0d", step, from_offset, hold_request);
    end
    wait_time(longint'(time_bus.linear_ns) + 2 * 125_000);
  endtask

  task automatic test_restart_hold();
    gate_entry_t entries[$];
    express_list(entries);
    arm_schedule(entries, 125_000, 0, 2_000, 500);
    wait_swap();
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;

    // Hold high in entry 3, the release of entry 4 due
    restart_hold_case(100_000, 2 * 125_000 + 30_000, 1'b1, 1'b0);
    restart_hold_case(100_000, 40 * 125_000 + 30_000, 1'b1, 1'b0);

    // Hold low in entry 1, the hold of entry 2 due
    entries.delete();
    entries.push_back(entry(30_000, 8'h3F, GATE_OP_SET));
    entries.push_back(entry(50_000, 8'h3F, GATE_OP_SET_RELEASE));
    entries.push_back(entry(45_000, 8'hC0, GATE_OP_SET_HOLD));
    arm_schedule(entries, 125_000, 0, 2_000, 500);
    wait_swap();
    restart_hold_case(40_000, 2 * 125_000 + 90_000, 1'b0, 1'b1);
    restart_hold_case(40_000, 17 * 125_000 + 90_000, 1'b0, 1'b1);
    $display("%0d hold rises, %0d falls, %0d gate checks", hold_rises, hold_falls, gate_checks);
    drain();
    final_checks();
  endtask

  // Step to a target time and compare the restarted cycle start with floor division
  task automatic restart_divide_case(input longint target);
    longint base;
    longint expected;
    base = eras[0].start;
    apply_step(target - longint'(time_bus.linear_ns) - INCREMENT_NS);
    wait_clocks(300);
    expected = base + floor_div(target - base, 125_000) * 125_000;
    if (u_dut.u_timer.rebuild_start !== time_t'(expected)) begin
      fail($sformatf("restart to %0d ns from the base time starts its cycle at %0d, expected %0d", target - base,
                     u_dut.u_timer.rebuild_start, time_t'(expected)));
    end else begin
      $display("restart to %0d ns from the base time: cycle start %0d ns from it", target - base, expected - base);
    end
    wait_time(longint'(time_bus.linear_ns) + 2 * 125_000);
  endtask

  task automatic test_restart_divide();
    gate_entry_t entries[$];
    longint base;
    express_list(entries);
    base = longint'(time_bus.linear_ns) + 1_000_000;
    arm_schedule(entries, 125_000, base, 2_000, 500);
    wait_swap();
    base = eras[0].start;
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;
    wait_time(base + 60_000);

    // On a cycle start, just after one, about 1 s before the base time, just before one and after it
    restart_divide_case(base - 2 * 125_000);
    restart_divide_case(base - 3 * 125_000 + 1);
    restart_divide_case(base - 999_900_001);
    restart_divide_case(base - 125_000 - 10);
    restart_divide_case(base + 5 * 125_000 + 17);
    if (restart_pulses != 5) begin
      fail($sformatf("%0d restart pulses after five long steps", restart_pulses));
    end
    $display("%0d hold rises, %0d gate checks", hold_rises, gate_checks);
    drain();
    final_checks();
  endtask

  // First list after reset with a set-and-hold entry 0 and a later one that raises nothing
  task automatic test_hold_first_list();
    gate_entry_t entries[$];
    entries.push_back(entry(10_000, 8'h80, GATE_OP_SET_HOLD));
    entries.push_back(entry(5_000, 8'h7F, GATE_OP_SET));
    entries.push_back(entry(10_000, 8'h80, GATE_OP_SET_HOLD));
    entries.push_back(entry(100_000, 8'h7F, GATE_OP_SET_RELEASE));
    arm_schedule(entries, 125_000, 0, 1_000, 200);
    wait_swap();
    for (int index = 0; index < 20; index++) begin
      void'(make_frame(1, $urandom_range(60, 300), 1'b1, 0));
    end
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;
    wait_time(longint'(time_bus.linear_ns) + 4 * 125_000);
    $display("%0d hold rises, %0d falls, %0d gate checks", hold_rises, hold_falls, gate_checks);
    if (hold_rises < 4) begin
      fail($sformatf("only %0d hold rises in four cycles", hold_rises));
    end
    drain();
    final_checks();
  endtask

  // List of 200 entries whose last event of the cycle is the hold of entry 199 (at 107 us) and whose
  // one release, of entry 99, falls at 58.5 us. Swapping the two operations gives a list that ends
  // its cycle released.
  function automatic void walk_list(ref gate_entry_t entries[$], input bit ends_held);
    entries.delete();
    entries.push_back(entry(10_000, 8'h3F, GATE_OP_SET));
    for (int index = 1; index < 199; index++) begin
      if (index == 99) begin
        entries.push_back(entry(500, 8'h3F, ends_held ? GATE_OP_SET_RELEASE : GATE_OP_SET_HOLD));
      end else begin
        entries.push_back(entry(500, 8'h3F, GATE_OP_SET));
      end
    end
    entries.push_back(entry(16_000, 8'hC0, ends_held ? GATE_OP_SET_HOLD : GATE_OP_SET_RELEASE));
  endfunction

  // Start of the cycle of the newest era in force at time t
  function automatic longint era_cycle_start(input longint t);
    position_t position;
    position = position_at(t);
    return eras[position.era].start
      + floor_div(t - eras[position.era].start, eras[position.era].cycle_time) * eras[position.era].cycle_time;
  endfunction

  // Wait for the end of the restart of the last step. The outputs must keep their values and no frame
  // may start meanwhile. Returns the clocks from the step to the first clock out of the restart.
  task automatic wait_restart_end(output int clocks);
    logic hold_before;
    logic [7:0] gates_before;
    int moved;
    int started;
    wait_clocks(1);
    hold_before = hold_request;
    gates_before = gate_state;
    moved = 0;
    started = 0;
    while (u_dut.restarting === 1'b1) begin
      if (hold_request !== hold_before || gate_state !== gates_before) begin
        moved++;
      end
      if (u_dut.start_express || u_dut.start_preempt) begin
        started++;
      end
      if (cycle_number > step_clock + 20_000) begin
        fail("restart still in progress 20,000 clocks after the step");
        break;
      end
      wait_clocks(1);
    end
    clocks = int'(cycle_number - step_clock);
    if (moved != 0) begin
      fail($sformatf("gate_state or hold_request moved in %0d clocks of the restart", moved));
    end
    if (started != 0) begin
      fail($sformatf("%0d frames started during the restart", started));
    end
  endtask

  // Once the walk has caught up from the cycle start and refilled the lookahead after a restart,
  // hold_request must show level in every clock until the time reaches finish
  localparam int REFILL_CLOCKS = 16;

  task automatic expect_hold_until(input string label, input bit level, input longint finish,
                                   input int catch_up = REFILL_CLOCKS);
    int clocks;
    int wrong;
    int first_right;
    clocks = 0;
    wrong = 0;
    first_right = -1;
    while (longint'(time_bus.linear_ns) < finish) begin
      if (hold_request === level && first_right < 0) begin
        first_right = clocks;
      end
      if (clocks >= catch_up && hold_request !== level) begin
        if (wrong == 0) begin
          fail($sformatf("%s: hold_request %b at %0d, %0d clocks after the restart, expected %0d", label, hold_request,
                         time_bus.linear_ns, clocks, level));
        end
        wrong++;
      end
      wait_clocks(1);
      clocks++;
    end
    if (wrong != 0 || first_right < 0 || first_right > catch_up) begin
      fail($sformatf("%s: hold_request not %0d in %0d of %0d clocks after the restart (first right after %0d clocks)",
                     label, level, wrong, clocks, first_right));
    end else begin
      $display("%s: hold_request %0d from %0d clocks after the restart, for %0d clocks until %0d", label, level,
               first_right, clocks, finish);
    end
  endtask

  // A step that takes an armed change about 300 clocks after its arm, before its list has been walked
  task automatic test_restart_after_arm();
    gate_entry_t entries[$];
    longint base;
    longint cycle_start;
    int restart_clocks;
    logic [31:0] restarts;
    express_list(entries);
    arm_schedule(entries, 125_000, 0, 2_000, 500);
    wait_swap();
    base = eras[0].start;
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;

    // Stage the new list, then arm it 1 us into a cycle with hold low
    walk_list(entries, 1'b1);
    stage_schedule(entries, 125_000, base, 2_000, 500);
    cycle_start = era_cycle_start(longint'(time_bus.linear_ns)) + 125_000;
    wait_time(cycle_start + 1_000);
    expect_outputs("before the arm", 8'h3F, 1'b0);
    arm_staged();
    $display("armed at %0d ns into the cycle, adjusted base %0d ns after the arm", last_arm_time - cycle_start,
             eras[1].start - last_arm_time);
    for (int index = 0; index < 8; index++) begin
      void'(make_frame(1, $urandom_range(60, 300), 1'b1, 0));
    end

    // Step 375 us ahead 300 clocks after the arm, 2 us into a cycle of the new list
    wait_clocks(int'(last_arm_cycle + 300 - cycle_number));
    apply_step(375_000);
    cycle_start = era_cycle_start(longint'(time_bus.linear_ns));
    $display("stepped %0d clocks after the arm to %0d ns into a cycle of the new list", cycle_number - last_arm_cycle,
             longint'(time_bus.linear_ns) - cycle_start);
    csr_write(REG_CONFIG_CHANGE, 32'd1, 1'b1);
    wait_restart_end(restart_clocks);
    $display("restart took %0d clocks from the step", restart_clocks);
    if (restart_pulses != 1 || cycle.change_armed || longint'(cycle.base_time) != eras[1].start) begin
      fail("the step did not take the armed change at once");
    end

    // Hold from the new list's hold at 107 us of the previous cycle until its release at 58.5 us
    expect_hold_until("new list after the restart", 1'b1, cycle_start + 58_500);
    wait_clocks(REFILL_CLOCKS);
    expect_outputs("after the release", 8'h3F, 1'b0);
    wait_time(cycle_start + 2 * 125_000);
    csr_read(REG_RESTART_COUNT, restarts);
    if (restarts != 1) begin
      fail($sformatf("restart count %0d", restarts));
    end
    $display("%0d hold rises, %0d falls, %0d gate checks", hold_rises, hold_falls, gate_checks);
    drain();
    final_checks();
  endtask

  // Restarts of the operating list while a new list is armed and walked, the first during the arming
  task automatic test_restart_during_walk();
    gate_entry_t entries[$];
    longint base;
    longint cycle_start;
    int restart_clocks;
    express_list(entries);
    arm_schedule(entries, 125_000, 0, 2_000, 500);
    wait_swap();
    base = eras[0].start;
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;

    // Arm a list that ends its cycle held at 100 us into cycle 4, with hold high, and step back two
    // cycles and 90 us two clocks later, while the arming divides
    walk_list(entries, 1'b1);
    stage_schedule(entries, 125_000, base, 2_000, 500);
    wait_time(base + 4 * 125_000 + 100_000);
    expect_outputs("before the step in the arming", 8'hC0, 1'b1);
    fork
      csr_write(REG_CONFIG_CHANGE, 32'd1);
    join_none
    while (cycle_number < csr_accept_cycle + 2 || !u_dut.arming) begin
      wait_clocks(1);
    end
    apply_step(-(2 * 125_000 + 90_000));
    cycle_start = era_cycle_start(longint'(time_bus.linear_ns));
    $display("stepped during the arming to %0d ns into cycle %0d", longint'(time_bus.linear_ns) - cycle_start,
             (cycle_start - base) / 125_000);
    wait_restart_end(restart_clocks);
    $display("restart took %0d clocks from the step, the new list's walk at entry %0d", restart_clocks,
             u_dut.u_window.index);
    if (restart_clocks > 200) begin
      fail($sformatf("a restart of the operating list took %0d clocks", restart_clocks));
    end
    expect_hold_until("operating list restarted in the arming", 1'b0, cycle_start + 28_000);

    // Record the armed change as the arm saw the time
    while (!cycle.change_armed) begin
      wait_clocks(1);
    end
    begin
      era_t era;
      era = staged_era;
      era.start = adjusted_base(csr_accept_time + INCREMENT_NS, staged_era.start, 125_000, lead_model);
      if (longint'(cycle.next_base_time) != era.start) begin
        fail($sformatf("adjusted base time %0d, model %0d", cycle.next_base_time, era.start));
      end
      eras.push_back(era);
      admin_bank_model = 1 - admin_bank_model;
    end
    wait_swap();

    // Arm a list that ends its cycle released, with its base far ahead, and step into entry 0 of the
    // running list as soon as it is armed
    walk_list(entries, 1'b0);
    stage_schedule(entries, 125_000, eras[1].start + 8 * 125_000, 2_000, 500);
    cycle_start = era_cycle_start(longint'(time_bus.linear_ns)) + 125_000;
    wait_time(cycle_start + 100_000);
    expect_outputs("before the step in the walk", 8'h3F, 1'b0);
    arm_staged();
    apply_step(3 * 125_000 + 25_000 + 2_000 - (longint'(time_bus.linear_ns) - cycle_start));
    cycle_start = era_cycle_start(longint'(time_bus.linear_ns));
    $display("stepped %0d clocks after the arm to %0d ns into a cycle, the armed walk at entry %0d",
             cycle_number - last_arm_cycle, longint'(time_bus.linear_ns) - cycle_start, u_dut.u_window.index);
    if (u_dut.u_window.next_ready) begin
      fail("the armed list's walk had ended before the step");
    end
    wait_restart_end(restart_clocks);
    $display("restart took %0d clocks from the step", restart_clocks);
    if (restart_clocks > 200) begin
      fail($sformatf("a restart of the operating list took %0d clocks", restart_clocks));
    end
    // Allow for the walk to catch up over entries 0 to 35 after the restart
    expect_hold_until("operating list restarted in the walk", 1'b1, cycle_start + 58_500, REFILL_CLOCKS + 3 * 36);
    wait_swap();
    wait_time(eras[2].start + 2 * 125_000);
    $display("%0d restarts, %0d hold rises, %0d falls, %0d gate checks", restart_pulses, hold_rises, hold_falls,
             gate_checks);
    drain();
    final_checks();
  endtask

  // A second long step during a restart that waits for the walk, and a reset in such a restart
  task automatic test_restart_step_reset();
    gate_entry_t entries[$];
    longint base;
    longint cycle_start;
    int restart_clocks;
    logic [31:0] value;
    express_list(entries);
    arm_schedule(entries, 125_000, 0, 2_000, 500);
    wait_swap();
    base = eras[0].start;
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;

    // Take the new list with a step 300 clocks after its arm, and step again 100 clocks later
    walk_list(entries, 1'b1);
    stage_schedule(entries, 125_000, base, 2_000, 500);
    cycle_start = era_cycle_start(longint'(time_bus.linear_ns)) + 125_000;
    wait_time(cycle_start + 1_000);
    arm_staged();
    wait_clocks(int'(last_arm_cycle + 300 - cycle_number));
    apply_step(375_000);
    wait_clocks(100);
    if (u_dut.restarting !== 1'b1) begin
      fail("restart over 100 clocks after the step");
    end
    apply_step(2 * 125_000 + 3_000);
    cycle_start = era_cycle_start(longint'(time_bus.linear_ns));
    $display("stepped again during the restart, to %0d ns into a cycle of the new list",
             longint'(time_bus.linear_ns) - cycle_start);
    wait_restart_end(restart_clocks);
    $display("restart took %0d clocks from the second step", restart_clocks);
    if (restart_pulses != 2) begin
      fail($sformatf("%0d restart pulses after two long steps", restart_pulses));
    end
    csr_read(REG_RESTART_COUNT, value);
    if (value != 2) begin
      fail($sformatf("restart count %0d after two long steps", value));
    end
    expect_hold_until("new list after the second step", 1'b1, cycle_start + 58_500);
    wait_time(cycle_start + 2 * 125_000);

    // Reset the unit in a restart that waits for the walk of a list that ends its cycle released
    walk_list(entries, 1'b0);
    stage_schedule(entries, 125_000, base, 2_000, 500);
    cycle_start = era_cycle_start(longint'(time_bus.linear_ns)) + 125_000;
    wait_time(cycle_start + 1_000);
    arm_staged();
    wait_clocks(int'(last_arm_cycle + 300 - cycle_number));
    apply_step(375_000);
    wait_clocks(100);
    if (u_dut.restarting !== 1'b1 || u_dut.u_window.wrapped !== 1'b0) begin
      fail("restart not waiting for the walk 100 clocks after the step");
    end
    $display("resetting the unit %0d clocks into the restart", cycle_number - step_clock);
    gate_check_enable = 1'b0;
    hold_check_enable = 1'b0;
    reset_all();
    expect_outputs("after the reset", 8'hFF, 1'b0);
    csr_read(REG_STATUS, value);
    if (value[4:1] != 4'd0) begin
      fail($sformatf("status %08h after the reset", value));
    end

    // Run a list from the reset and restart it
    express_list(entries);
    arm_schedule(entries, 125_000, 0, 2_000, 500);
    wait_swap();
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;
    cycle_start = era_cycle_start(longint'(time_bus.linear_ns)) + 125_000;
    wait_time(cycle_start + 100_000);
    apply_step(2 * 125_000 + 30_000);
    cycle_start = era_cycle_start(longint'(time_bus.linear_ns));
    wait_restart_end(restart_clocks);
    $display("restart after the reset took %0d clocks", restart_clocks);
    expect_hold_until("list armed after the reset", 1'b0, cycle_start + 28_000);
    wait_time(longint'(time_bus.linear_ns) + 2 * 125_000);
    $display("%0d restarts, %0d hold rises, %0d falls, %0d gate checks", restart_pulses, hold_rises, hold_falls,
             gate_checks);
    drain();
    final_checks();
  endtask

  // A short step past an armed base time before the list has been walked, an arm refused until it
  // has been, and a long step meanwhile
  task automatic test_restart_early_swap();
    gate_entry_t entries[$];
    longint cycle_start;
    int restart_clocks;
    express_list(entries);
    arm_schedule(entries, 125_000, 0, 2_000, 500);
    wait_swap();
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;

    // Arm a list for the next cycle start and step past it 100 clocks later
    walk_list(entries, 1'b1);
    cycle_start = era_cycle_start(longint'(time_bus.linear_ns)) + 125_000;
    stage_schedule(entries, 125_000, cycle_start + 125_000, 2_000, 500);
    wait_time(cycle_start + 1_000);
    arm_staged();
    wait_clocks(int'(last_arm_cycle + 100 - cycle_number));
    apply_step(124_500);
    while (cycle.change_armed) begin
      wait_clocks(1);
    end
    $display("swapped %0d clocks after a short step, %0d ns past the base time, with the walk at entry %0d",
             cycle_number - step_clock, longint'(time_bus.linear_ns) - eras[1].start, u_dut.u_window.index);
    if (u_dut.u_window.wrapped !== 1'b0) begin
      fail("the walk passed the cycle end before the swap");
    end

    // The arm is refused until the walk has passed the cycle end
    csr_write(REG_CONFIG_CHANGE, 32'd1, 1'b1);
    apply_step(2 * 125_000 + 1_000);
    cycle_start = era_cycle_start(longint'(time_bus.linear_ns));
    wait_restart_end(restart_clocks);
    $display("restart took %0d clocks from the long step, to %0d ns into a cycle", restart_clocks,
             longint'(time_bus.linear_ns) - cycle_start);
    if (u_dut.u_window.wrapped !== 1'b1) begin
      fail("restart ended with the walk still short of the cycle end");
    end
    expect_hold_until("new list after the long step", 1'b1, cycle_start + 58_500,
                      REFILL_CLOCKS + 3 * int'((longint'(time_bus.linear_ns) - cycle_start) / 500));

    // Arm again once the walk is done
    express_list(entries);
    arm_schedule(entries, 125_000, 0, 2_000, 500);
    wait_swap();
    wait_time(eras[2].start + 2 * 125_000);
    $display("%0d restarts, %0d hold rises, %0d falls, %0d gate checks", restart_pulses, hold_rises, hold_falls,
             gate_checks);
    drain();
    final_checks();
  endtask

  // Read the gate table back to back while table_reading is set
  bit table_reading;
  int table_reads;

  task automatic read_gate_table();
    logic [127:0] data;
    while (table_reading) begin
      table_read(GATE_TABLE, table_reads % 512, data);
      table_reads++;
    end
  endtask

  // A list of 256 entries taken by a step just after its arm, with table reads beside the walk.
  // The bound is 4 clocks for each entry, as a table read can hold off each read of the walk by a
  // clock, and a few clocks to end the restart.
  localparam int RESTART_CLOCKS_MAX = 1_030;

  task automatic test_restart_long_walk();
    gate_entry_t entries[$];
    longint cycle_start;
    int restart_clocks;
    express_list(entries);
    arm_schedule(entries, 125_000, 0, 2_000, 500);
    wait_swap();
    gate_check_enable = 1'b1;
    hold_check_enable = 1'b1;

    // 255 entries of 300 ns with one release at entry 100, then a hold entry stretched to the cycle end
    entries.delete();
    for (int index = 0; index < 255; index++) begin
      entries.push_back(entry(300, 8'h3F, (index == 100) ? GATE_OP_SET_RELEASE : GATE_OP_SET));
    end
    entries.push_back(entry(20_000, 8'hC0, GATE_OP_SET_HOLD));
    cycle_start = era_cycle_start(longint'(time_bus.linear_ns)) + 125_000;
    stage_schedule(entries, 125_000, cycle_start + 125_000, 2_000, 500);
    wait_time(cycle_start + 1_000);

    // Read the gate table without a pause from the arm to the end of the restart
    table_reading = 1'b1;
    table_reads = 0;
    fork
      read_gate_table();
    join_none
    arm_staged();
    apply_step(2 * 125_000 + 2_000);
    cycle_start = era_cycle_start(longint'(time_bus.linear_ns));
    $display("stepped %0d clocks after the arm, with the walk at entry %0d", cycle_number - last_arm_cycle,
             u_dut.u_window.index);
    wait_restart_end(restart_clocks);
    table_reading = 1'b0;
    $display("restart took %0d clocks from the step, %0d table reads since the arm", restart_clocks, table_reads);
    if (restart_clocks > RESTART_CLOCKS_MAX) begin
      fail($sformatf("restart of %0d clocks, over the bound of %0d", restart_clocks, RESTART_CLOCKS_MAX));
    end
    expect_hold_until("list of 256 entries after the restart", 1'b1, cycle_start + 100 * 300 - 500,
                      REFILL_CLOCKS + 3 * int'((longint'(time_bus.linear_ns) - cycle_start) / 300));
    wait_time(cycle_start + 2 * 125_000);
    $display("%0d hold rises, %0d falls, %0d gate checks", hold_rises, hold_falls, gate_checks);
    drain();
    final_checks();
  endtask

  // Wait for a frame's first word
  task automatic wait_offered(input int id);
    do begin
      wait_clocks(1);
    end while (!frames.exists(id) || frames[id].offered_clock == 0);
  endtask

  // Wait until every listed frame has joined its class's queue
  task automatic wait_queued(input int ids[$]);
    bit done;
    do begin
      wait_clocks(1);
      done = 1'b1;
      foreach (ids[index]) begin
        if (!frames.exists(ids[index]) || !frames[ids[index]].queued) begin
          done = 1'b0;
        end
      end
    end while (!done);
  endtask

  // Order in which the selection rules send frames that all wait on one engine, every head free to start.
  // Sends at most limit frames and leaves the deficits and the turn where the rules leave them.
  function automatic void model_order(input int ids[$], input int limit, inout int deficit[8], inout int turn,
                                      ref int order[$]);
    int queue[8][$];
    int sent;
    foreach (ids[index]) begin
      queue[frames[ids[index]].tc].push_back(ids[index]);
    end
    sent = 0;
    while (sent < limit) begin
      int pick;
      bit shared_waiting;
      pick = -1;
      shared_waiting = 1'b0;

      // Take the highest strict class, else the first shared class from the turn with enough deficit
      for (int tc = 0; tc < 8; tc++) begin
        if (queue[tc].size() != 0 && tc_strict[tc]) begin
          pick = tc;
        end
        shared_waiting |= queue[tc].size() != 0 && !tc_strict[tc];
      end
      if (pick < 0 && !shared_waiting) begin
        break;
      end
      if (pick < 0) begin
        for (int offset = 0; offset < 8 && pick < 0; offset++) begin
          int tc;
          tc = (turn + offset) % 8;
          if (!tc_strict[tc] && queue[tc].size() != 0 && deficit[tc] >= frames[queue[tc][0]].length) begin
            pick = tc;
          end
        end

        // Give every waiting shared class its quantum when none has enough
        if (pick < 0) begin
          for (int tc = 0; tc < 8; tc++) begin
            if (!tc_strict[tc] && queue[tc].size() != 0) begin
              deficit[tc] += tc_quantum[tc];
            end
          end
          continue;
        end
        deficit[pick] -= frames[queue[pick][0]].length;
        turn = (pick + 1) % 8;
      end
      order.push_back(queue[pick].pop_front());
      sent++;
      if (queue[pick].size() == 0) begin
        deficit[pick] = 0;
      end
    end
  endfunction

  // Frames sent on one engine, in the order of their first words
  function automatic void sent_order(input int engine, ref int order[$]);
    foreach (frames[id]) begin
      if (frames[id].sent && frames[id].engine == engine) begin
        int position;
        position = order.size();
        while (position > 0 && frames[order[position-1]].offered_clock > frames[id].offered_clock) begin
          position--;
        end
        order.insert(position, id);
      end
    end
  endfunction

  function automatic string class_lengths(input int ids[$]);
    string text;
    text = "";
    foreach (ids[index]) begin
      text = {text, $sformatf("%s%0d:%0d", (index == 0) ? "" : " ", frames[ids[index]].tc, frames[ids[index]].length)};
    end
    return text;
  endfunction

  // Compare the preemptable order after the first frame with the expected one
  task automatic check_order(input string label, input int first, input int expected[$]);
    int actual[$];
    sent_order(1, actual);
    if (actual.size() == 0 || actual[0] != first) begin
      fail($sformatf("%s: frame %0d was not the first to leave", label, first));
    end else begin
      void'(actual.pop_front());
    end
    $display("%s: sent     %s", label, class_lengths(actual));
    $display("%s: expected %s", label, class_lengths(expected));
    if (actual.size() != expected.size()) begin
      fail($sformatf("%s: %0d frames sent after the first, %0d expected", label, actual.size(), expected.size()));
    end
    foreach (expected[index]) begin
      if (index < actual.size() && actual[index] != expected[index]) begin
        fail($sformatf("%s: frame %0d after the first is %0d (class %0d), expected %0d (class %0d)", label, index,
                       actual[index], frames[actual[index]].tc, expected[index], frames[expected[index]].tc));
        break;
      end
    end
  endtask

  // One 64-byte class 5 frame stalled on the preemptable interface, then six 20-byte frames of class 5 and of
  // class 4, all sent with tready high in every clock
  task automatic staging_twelve(input string label, input bit strict);
    int first;
    int ids[$];
    int warmup[$];
    int expected[$];
    int deficit[8];
    int turn;
    mac_mode[0] = 0;
    mac_mode[1] = 3;
    source_gap_percent = 0;
    if (strict) begin
      set_class(4, 1'b0, 1'b1, 1522, 1536);
      set_class(5, 1'b0, 1'b1, 1522, 1536);
    end

    // Queue class 5 behind the first frame before it starts, and class 4 only after it started
    first = make_frame(5, 64, 1'b1, 0);
    for (int index = 0; index < 6; index++) begin
      ids.push_back(make_frame(5, 20, 1'b1, 0));
    end
    wait_offered(first);
    foreach (ids[index]) begin
      if (!frames[ids[index]].queued || frames[ids[index]].queued_time >= frames[first].offered_time) begin
        fail($sformatf("%s: class 5 frame %0d was not queued before the first frame started", label, ids[index]));
      end
    end
    for (int index = 0; index < 6; index++) begin
      ids.push_back(make_frame(4, 20, 1'b1, 0));
    end
    wait_queued(ids);
    wait_clocks(100);
    $display("%s: twelve frames queued behind the stalled first frame, tready high from clock %0d", label, cycle_number);
    mac_mode[1] = 0;
    drain();

    // Expect the rules' order, which is six of class 5, then six of class 4
    deficit = '{default: 0};
    turn = 0;
    warmup.push_back(first);
    for (int index = 0; index < 6; index++) begin
      warmup.push_back(ids[index]);
    end
    model_order(warmup, 1, deficit, turn, expected);
    expected.delete();
    model_order(ids, ids.size(), deficit, turn, expected);
    foreach (expected[index]) begin
      if (frames[expected[index]].tc != ((index < 6) ? 5 : 4)) begin
        fail($sformatf("%s: the model sends class %0d at position %0d", label, frames[expected[index]].tc, index));
      end
    end
    check_order(label, first, expected);
    final_checks();
  endtask

  task automatic test_staging_strict();
    staging_twelve("staging_strict", 1'b1);
  endtask

  task automatic test_staging_drr();
    staging_twelve("staging_drr", 1'b0);
  endtask

  // Random shared classes behind a stalled preemptable interface, sent with tready high in every clock
  task automatic test_staging_drr_random();
    int first;
    int count;
    int ids[$];
    int expected[$];
    int deficit[8];
    int turn;
    int first_list[$];
    mac_mode[0] = 0;
    mac_mode[1] = 3;
    for (int tc = 0; tc < 4; tc++) begin
      set_class(tc, 1'b0, 1'b0, 1522, $urandom_range(20, 600));
    end
    $display("staging_drr_random: quanta %0d %0d %0d %0d", tc_quantum[0], tc_quantum[1], tc_quantum[2], tc_quantum[3]);

    // Start one frame alone, then queue the rest while it stalls
    first = make_frame($urandom_range(0, 3), $urandom_range(14, 80), 1'b1, 0);
    wait_offered(first);
    count = $urandom_range(30, 60);
    for (int index = 0; index < count; index++) begin
      ids.push_back(make_frame($urandom_range(0, 3), $urandom_range(14, 80), 1'b1, 0));
    end
    wait_queued(ids);
    wait_clocks(100);
    $display("staging_drr_random: %0d frames queued behind the stalled first frame", count);
    mac_mode[1] = 0;
    drain();

    deficit = '{default: 0};
    turn = 0;
    first_list.push_back(first);
    model_order(first_list, 1, deficit, turn, expected);
    expected.delete();
    model_order(ids, ids.size(), deficit, turn, expected);
    check_order("staging_drr_random", first, expected);
    final_checks();
  endtask

  // Frame lengths of the rate test and the start-to-start clocks allowed for each
  localparam int RATE_LENGTHS[3] = '{20, 64, 200};
  localparam int RATE_LIMITS[3] = '{12, 17, 53};

  // Start-to-start clocks of back-to-back frames of one class with tready high in every clock
  task automatic staging_rate(input int tc, input int length, input int limit);
    int first;
    int ids[$];
    int order[$];
    longint span;
    longint worst;
    mac_mode[1] = 3;
    first = make_frame(tc, length, 1'b1, 0);
    wait_offered(first);
    for (int index = 0; index < 12; index++) begin
      ids.push_back(make_frame(tc, length, 1'b1, 0));
    end
    wait_queued(ids);
    wait_clocks(100);
    mac_mode[1] = 0;
    drain();
    worst = 0;
    for (int index = 1; index < ids.size(); index++) begin
      span = frames[ids[index]].offered_clock - frames[ids[index-1]].offered_clock;
      if (span > worst) begin
        worst = span;
      end
    end
    span = frames[ids[ids.size()-1]].offered_clock - frames[ids[0]].offered_clock;
    $display("staging_rate: class %0d (%s), %0d-byte frames of %0d words, %0d.%02d clocks per frame, worst %0d, limit %0d",
             tc, tc_strict[tc] ? "strict" : "shared", length, (length + 3) / 4, span / (ids.size() - 1),
             (span * 100 / (ids.size() - 1)) % 100, worst, limit);
    if (worst > limit) begin
      fail($sformatf("class %0d sends %0d-byte frames %0d clocks apart, limit %0d", tc, length, worst, limit));
    end
  endtask

  task automatic test_staging_rate();
    mac_mode[0] = 0;
    source_gap_percent = 0;
    read_ready_percent = 100;
    free_ready_percent = 100;
    stat_ready_percent = 100;
    set_class(5, 1'b0, 1'b1, 1522, 1536);
    foreach (RATE_LENGTHS[index]) begin
      staging_rate(5, RATE_LENGTHS[index], RATE_LIMITS[index]);
      staging_rate(1, RATE_LENGTHS[index], RATE_LIMITS[index]);
    end
    final_checks();
  endtask

  initial begin
    errors = 0;
    cycle_number = 0;
    source_gap_percent = 20;
    read_ready_percent = 80;
    free_ready_percent = 80;
    read_latency = 3;
    read_stall_max = 2;
    read_stall_run = 0;
    stat_ready_percent = 70;
    mac_mode = '{1, 1};
    gate_check_enable = 1'b0;
    hold_check_enable = 1'b0;
    settle_count = 0;
    step_request = 1'b0;
    pending_step = 0;
    next_frame_id = 1;
    time_bus.linear_ns = 64'd1_000_000_000 + 64'($urandom_range(0, 1000) * 3);
    time_bus.step_valid = 1'b0;
    time_bus.step_offset = '0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);
    reset_all();
    case (test_name)
      "random": test_random();
      "eight_clock": test_eight_clock();
      "swap_close": test_swap_close();
      "past_base": test_past_base();
      "hold": test_hold();
      "hold_short": test_hold_short();
      "oversize": test_oversize();
      "container_time": test_container_time();
      "step_large": test_step_large();
      "step_backward": test_step_backward();
      "container_step_back": test_container_step_back();
      "container_time_set": test_container_time_set();
      "container_step_forward": test_container_step_forward();
      "step_small_kept": test_step_small_kept();
      "lead_lowered_after_step": test_lead_lowered_after_step();
      "restart_count_drop": test_restart_count_drop();
      "step_passes_time": test_step_passes_time();
      "dwrr": test_dwrr();
      "reset_mid_frame": test_reset_mid_frame();
      "tables": test_tables();
      "read_stall": test_read_stall();
      "priority": test_priority();
      "long_list": test_long_list();
      "step_armed": test_step_armed();
      "window_oversize": test_window_oversize();
      "window_boundary": test_window_boundary();
      "link_bypass": test_link_bypass();
      "restart_before_base": test_restart_before_base();
      "restart_before_base_far": test_restart_before_base_far();
      "restart_hold": test_restart_hold();
      "hold_first_list": test_hold_first_list();
      "restart_divide": test_restart_divide();
      "restart_after_arm": test_restart_after_arm();
      "restart_during_walk": test_restart_during_walk();
      "restart_step_reset": test_restart_step_reset();
      "restart_long_walk": test_restart_long_walk();
      "restart_early_swap": test_restart_early_swap();
      "staging_strict": test_staging_strict();
      "staging_drr": test_staging_drr();
      "staging_drr_random": test_staging_drr_random();
      "staging_rate": test_staging_rate();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors != 0) begin
      $display("ERROR: %0d errors", errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED");
    $finish;
  end
