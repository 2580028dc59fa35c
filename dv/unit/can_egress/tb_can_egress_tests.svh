// CAN egress tests

  // Check one frame per channel at a time, every launch within one clock
  task automatic test_idle_latency();
    int count;
    count = 0;
    check_latency = 1;
    for (int round = 0; round < 40; round++) begin
      for (int c = 0; c < NUM_CAN; c++) begin
        void'(make_frame(c, 29'($urandom), 1'($urandom), 1'b1, 4'($urandom_range(0, 15)), now + 300 + 600 * round + 7 * c + $urandom_range(0, 5), 0));
        count++;
      end
    end
    $display("[%0d] %0d frames queued with spaced launch times", cycle, count);
    wait_delivered(count, 60000);
    if (latency_checked != count) fail($sformatf("latency measured for %0d of %0d frames", latency_checked, count));
    $display("latency measured for %0d frames, worst %0d clocks", latency_checked, latency_worst);
    final_checks(1);
  endtask

  // A container of 64 frames with one ID for one channel, plus falling launches on one ID
  task automatic test_same_id_order();
    time_t launch;
    launch = now + 3000;
    fabric_stall_percent = 20;
    tx_stall_percent = 30;
    status_delay_max = 5;
    for (int i = 0; i < 64; i++) begin
      void'(make_frame(2, 29'h155, 1'b0, 1'b1, 4'($urandom_range(1, 15)), launch, 0));
    end
    for (int i = 0; i < 10; i++) begin
      void'(make_frame(3, 29'h1ABCDEF, 1'b1, 1'b1, 4'd8, launch + 3000 - 200 * i, 0));
    end
    $display("[%0d] 64 frames with one ID on channel 2, 10 with falling launches on channel 3", cycle);
    wait_delivered(74, 60000);
    final_checks(1);
  endtask

  // Late frames are counted, local forwards never
  task automatic test_late_local();
    int count;
    count = 0;
    tx_stall_percent = 20;
    for (int i = 0; i < 60; i++) begin
      int c;
      c = $urandom_range(0, NUM_CAN - 1);
      if (i % 3 == 0) begin
        void'(make_frame(c, 29'($urandom_range(0, 2047)), 1'b0, 1'b0, 4'($urandom_range(0, 8)), now - 5000, 0));
      end else begin
        void'(make_frame(c, 29'($urandom), 1'b1, 1'b1, 4'($urandom_range(0, 15)), 32'hDEAD0000, 1));
      end
      count++;
      repeat ($urandom_range(0, 4)) @(posedge clk);
    end
    wait_delivered(count, 60000);
    final_checks(1);
    for (int c = 0; c < NUM_CAN; c++) begin
      int expected;
      expected = 0;
      foreach (frames[i]) if (frames[i].channel == c && !frames[i].local_forward) expected++;
      if (stat_count[c][STAT_LATE] != expected) fail($sformatf("channel %0d: %0d late, expected %0d", c, stat_count[c][STAT_LATE], expected));
    end
  endtask

  // Forty frames at 4 ms fill the queue, a higher ID at 0.6 ms must still leave on time
  task automatic test_case5();
    int late_one;
    int waited;
    time_t offered_at;
    now = 32'd590000;
    @(posedge clk);
    for (int i = 0; i < 40; i++) begin
      void'(make_frame(1, 29'(16 + i), 1'b0, 1'b0, 4'd8, 32'd4000000, 0));
    end
    late_one = make_frame(1, 29'h7FF, 1'b0, 1'b0, 4'd8, 32'd600000, 0);
    check_latency = 1;
    waited = 0;
    while (!(can_tx_valid[1] && can_tx_first[1] && can_tx_id[1] == 29'h7FF) && waited < 10000) begin
      @(posedge clk);
      waited++;
    end
    offered_at = now;
    if (!time_reached(offered_at, 32'd600000) || !time_reached(32'd600000 + 3 * TIME_PER_CLOCK, offered_at)) begin
      fail($sformatf("the 0.6 ms frame was offered at %0d", offered_at));
    end
    wait_delivered(1, 10000);
    if (!frames[late_one].delivered) fail("the 0.6 ms frame was not the one delivered");
    $display("0.6 ms frame offered at %0d ns", offered_at);

    // Expect the refill of its entry, leaving 8 frames of 8 keys in the backlog
    repeat (REFILL_CLOCKS + 4) @(posedge clk);
    check_channel_status(1, QUEUE_DEPTH, 8, 8, "after the 0.6 ms frame");
  endtask

  // A lower ID due while a frame sits in the controller raises the abort request
  task automatic test_abort_request();
    int high;
    int low;
    int waited;
    controller_hold = 1;
    high = make_frame(0, 29'h300, 1'b0, 1'b0, 4'd4, now + 300, 0);
    low = make_frame(0, 29'h100, 1'b0, 1'b0, 4'd4, now + 1500, 0);
    waited = 0;
    while (!frames[high].in_controller && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (!frames[high].in_controller) fail("high ID frame never reached the controller");
    repeat (50) @(posedge clk);
    if (can_tx_abort_request[0]) fail("abort requested before the lower ID is due");
    while (!time_reached(now, frames[low].launch)) @(posedge clk);
    repeat (3) @(posedge clk);
    if (!can_tx_abort_request[0]) fail("no abort request two clocks after the lower ID became due");
    $display("[%0d] abort request raised", cycle);
    abort_percent = 100;
    controller_hold = 0;
    @(posedge clk);
    controller_hold = 1;
    abort_percent = 0;
    repeat (2) @(posedge clk);
    if (can_tx_abort_request[0]) fail("abort request held after the status returned");
    controller_hold = 0;
    wait_delivered(2, 2000);
    final_checks(1);
  endtask

  // Reset in mid-traffic, then check stale statuses and a register access in the first clock
  task automatic test_stale_after_reset();
    logic [31:0] rdata;
    bit error;
    status_delay_max = 40;
    for (int i = 0; i < 30; i++) begin
      void'(make_frame($urandom_range(0, NUM_CAN - 1), 29'($urandom), 1'b1, 1'b1, 4'($urandom_range(0, 15)), now + 100 * i, 0));
    end
    repeat (800) @(posedge clk);
    $display("[%0d] reset in mid-traffic", cycle);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
    csr.req_valid <= 1'b1;
    csr.req_write <= 1'b0;
    csr.req_addr <= CSR_ADDR_W'(REG_CONTROL);
    @(posedge clk);
    while (!(csr.req_valid && csr.req_ready)) begin
      if (csr.req_ready) fail("register request not taken");
      @(posedge clk);
    end
    if (!operational) fail("register request taken before init");
    csr.req_valid <= 1'b0;
    @(posedge clk);
    if (!csr.resp_valid || csr.resp_rdata != 32'h3F) fail("first register access after init answered wrongly");
    for (int c = 0; c < NUM_CAN; c++) begin
      stale_now[c] = 1;
    end
    @(posedge clk);
    for (int i = 0; i < 30; i++) begin
      void'(make_frame($urandom_range(0, NUM_CAN - 1), 29'($urandom), 1'b1, 1'b1, 4'($urandom_range(0, 15)), now + 200 + 50 * i, 0));
    end
    wait_delivered(30, 20000);
    final_checks(1);
    csr_access(1, int'(REG_LATE_COUNT), 32'd1, rdata, error);
    if (!error) fail("write to LATE_COUNT not refused");
  endtask

  // Frames over the backlog limit are dropped, counted and their cells freed
  task automatic test_backlog_limit();
    int last;
    csr_write(int'(REG_BACKLOG_LIMIT_BASE) + 4, 32'd4);
    for (int i = 0; i < QUEUE_DEPTH + 7; i++) begin
      last = make_frame(4, 29'(100 + i), 1'b0, 1'b1, 4'd15, now + 30000, 0);
      frames[last].drop_expected = i >= QUEUE_DEPTH + 4;
    end
    wait_arrived(last);
    repeat (settle_clocks(1, 0)) @(posedge clk);
    $display("[%0d] %0d frames sent to channel 4 with a backlog limit of 4", cycle, QUEUE_DEPTH + 7);
    check_channel_status(4, QUEUE_DEPTH, 4, 4, "at the limit");
    if (stat_count[4][32'(DROP_TX_QUEUE_FULL)] != 3) fail($sformatf("%0d queue-full drops, expected 3", stat_count[4][32'(DROP_TX_QUEUE_FULL)]));
    foreach (frames[i]) begin
      if (frames[i].dropped) begin
        for (int c = 0; c < frames[i].cell_count; c++) if (cell_owned[frames[i].cells[c]]) fail($sformatf("dropped frame %0d keeps its cells", i));
      end
    end
    wait_delivered(QUEUE_DEPTH + 4, 60000);
    final_checks(1);
  endtask

  // A step of the linear time in either direction leaves every wait unchanged
  task automatic test_step_keeps_wait();
    int first;
    int second;
    check_latency = 1;
    first = make_frame(5, 29'h10, 1'b0, 1'b0, 4'd2, now + 6000, 0);
    second = make_frame(5, 29'h20, 1'b0, 1'b0, 4'd2, now + 12000, 0);
    repeat (100) @(posedge clk);
    step_amount = 32'd30000;
    step_pending = 1'b1;
    repeat (100) @(posedge clk);
    step_amount = -32'd50000;
    step_pending = 1'b1;
    wait_delivered(2, 10000);
    if (latency_checked != 2) fail("launch latency not measured after the steps");
    $display("both frames offered within one clock of their launch across +30 us and -50 us steps");
    final_checks(1);
  endtask

  // Step the linear time in every clock around a frame's tail; no wait may change
  task automatic test_step_at_tail();
    int count;
    check_latency = 1;
    count = 0;
    for (int lead = -4; lead < 10; lead++) begin
      if (lead < 0) begin
        @(negedge clk);
        step_amount = (lead % 2 == 0) ? 32'd20000 : -32'd20000;
        step_pending = 1'b1;
        repeat (-lead) @(posedge clk);
        void'(make_frame(count % NUM_CAN, 29'(16 + count), 1'b0, 1'b1, 4'(count), now + 8000, 0));
      end else begin
        void'(make_frame(count % NUM_CAN, 29'(16 + count), 1'b0, 1'b1, 4'(count), now + 8000, 0));
        repeat (lead) @(posedge clk);
        @(negedge clk);
        step_amount = (lead % 2 == 0) ? 32'd20000 : -32'd20000;
        step_pending = 1'b1;
        @(posedge clk);
      end
      count++;
      wait_delivered(count, 20000);
    end
    if (latency_checked != count) fail($sformatf("latency measured for %0d of %0d frames", latency_checked, count));
    final_checks(1);
  endtask

  // Compare a channel's handovers with the order rule, for frames of one launch that arrived before it
  // The first 32 arrivals fill the queue and the rest wait in the backlog's chains. A refill may bring
  // the first frame of any chain, so each refill stays open until a handover shows which frame it
  // was. A refill lands after the pick that follows its free entry.
  task automatic check_handover_order(input int channel, input int first, input int count);
    int queue[$];
    int backlog[$];
    int open_refills;
    bit pending;
    int mismatches;
    for (int i = first; i < first + count; i++) begin
      if (frames[i].launch != frames[first].launch) fail($sformatf("frame %0d of the burst has another launch", i));
      if (i - first < QUEUE_DEPTH) queue.push_back(i);
      else backlog.push_back(i);
    end
    open_refills = 0;
    pending = 0;
    mismatches = 0;
    foreach (handovers[channel][k]) begin
      int serial;
      int best;
      bit matched;
      serial = handovers[channel][k];
      best = -1;
      foreach (queue[q]) begin
        if (best < 0 || key_of(frames[queue[q]].header) < key_of(frames[queue[best]].header)) best = q;
      end

      // Take the lowest queued key, or the first frame of a chain behind an open refill if its key is lower
      matched = best >= 0 && queue[best] == serial;
      if (!matched && open_refills > 0) begin
        foreach (backlog[b]) begin
          if (backlog[b] == serial) begin
            matched = best < 0 || key_of(frames[serial].header) < key_of(frames[queue[best]].header);
            for (int e = 0; e < b; e++) if (key_of(frames[backlog[e]].header) == key_of(frames[serial].header)) matched = 0;
            if (matched) begin
              backlog.delete(b);
              queue.push_back(serial);
              open_refills--;
            end
            break;
          end
        end
      end
      if (!matched) begin
        mismatches++;
        if (mismatches <= 5) fail($sformatf("channel %0d handover %0d: frame %0d, expected frame %0d or a lower key from %0d open refills",
                                            channel, k, serial, best < 0 ? -1 : queue[best], open_refills));
        foreach (backlog[b]) begin
          if (backlog[b] == serial) begin
            backlog.delete(b);
            queue.push_back(serial);
            break;
          end
        end
      end

      // The refill of the previous free entry competes from here on
      if (pending) open_refills++;
      pending = 0;
      if (handover_done[channel][k]) begin
        foreach (queue[q]) begin
          if (queue[q] == serial) begin
            queue.delete(q);
            break;
          end
        end
        pending = backlog.size() > open_refills;
      end
    end
    $display("channel %0d: %0d handovers compared with the order rule, %0d mismatches", channel, handovers[channel].size(), mismatches);
  endtask

  // A container of 123 records for one channel, all due at once
  task automatic test_burst_123();
    time_t launch;
    tx_stall_percent = 20;
    status_delay_min = 60;
    status_delay_max = 120;
    launch = now + 9000;
    for (int i = 0; i < 123; i++) begin
      void'(make_frame(1, 29'($urandom_range(0, 47)), 1'($urandom_range(0, 3) == 0), 1'b1, 4'($urandom_range(0, 15)), launch, 0));
    end
    $display("[%0d] 123 frames for channel 1 launching at %0d", cycle, launch);
    wait_delivered(123, 200000);
    check_handover_order(1, 0, 123);
    final_checks(1);
  endtask

  // Repeat the burst with aborts, each frame sent once and no status stale
  task automatic test_burst_123_abort();
    time_t launch;
    tx_stall_percent = 20;
    status_delay_min = 60;
    status_delay_max = 120;
    abort_percent = 25;
    launch = now + 9000;
    for (int i = 0; i < 123; i++) begin
      void'(make_frame(1, 29'($urandom_range(0, 47)), 1'($urandom_range(0, 3) == 0), 1'b1, 4'($urandom_range(0, 15)), launch, 0));
    end
    wait_delivered(123, 300000);
    check_handover_order(1, 0, 123);
    $display("%0d aborts, %0d stale statuses", stat_count[1][STAT_ABORTS], stat_count[1][STAT_STALE_STATUS]);
    if (expected_aborts[1] == 0) fail("no frame was aborted");
    final_checks(1);
  endtask

  // A launch already past on arrival, with the controller idle and then busy
  task automatic test_late_busy_idle();
    int late_idle;
    int high;
    int late_busy;
    int waited;
    late_idle = make_frame(2, 29'h200, 1'b0, 1'b0, 4'd3, now - 900, 0);
    while (!frames[late_idle].arrived) @(posedge clk);
    waited = 0;
    while (!frames[late_idle].in_controller && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    if (!frames[late_idle].in_controller) fail("late frame not offered within 20 clocks of arrival on an idle channel");
    $display("[%0d] late frame offered %0d clocks after its tail on an idle channel", cycle, waited);
    wait_delivered(1, 2000);

    controller_hold = 1;
    high = make_frame(2, 29'h600, 1'b0, 1'b0, 4'd3, now + 300, 0);
    while (!frames[high].in_controller) @(posedge clk);
    repeat (20) @(posedge clk);
    if (can_tx_abort_request[2]) fail("abort requested with no lower ID held");
    late_busy = make_frame(2, 29'h100, 1'b0, 1'b0, 4'd3, now - 2000, 0);
    while (!frames[late_busy].arrived) @(posedge clk);
    waited = 0;
    while (!can_tx_abort_request[2] && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    if (!can_tx_abort_request[2]) fail("no abort request for a late lower ID while the controller is busy");
    $display("[%0d] abort request %0d clocks after the late frame's tail", cycle, waited);
    controller_hold = 0;
    wait_delivered(3, 4000);
    final_checks(1);
    if (stat_count[2][STAT_LATE] != 2) fail($sformatf("%0d late frames counted, expected 2", stat_count[2][STAT_LATE]));
  endtask

  // One ID from two launch times and a local forward while a full container waits in the backlog
  task automatic test_same_id_forward();
    time_t far_launch;
    time_t early_launch;
    time_t late_launch;
    int same[$];
    int waited;
    status_delay_min = 20;
    status_delay_max = 40;
    far_launch = now + 240000;
    for (int i = 0; i < 123; i++) begin
      void'(make_frame(3, 29'(16'h300 + i), 1'b0, 1'b1, 4'($urandom_range(0, 15)), far_launch, 0));
    end
    while (held_count[3] < 123) @(posedge clk);
    $display("[%0d] 123 frames held for channel 3", cycle);
    late_launch = now + 30000;
    early_launch = now + 12000;
    same.push_back(make_frame(3, 29'h050, 1'b0, 1'b0, 4'd4, late_launch, 0));
    same.push_back(make_frame(3, 29'h050, 1'b0, 1'b0, 4'd5, early_launch, 0));
    while (!frames[same[1]].arrived) @(posedge clk);
    same.push_back(make_frame(3, 29'h050, 1'b0, 1'b0, 4'd6, 32'd0, 1));
    while (!frames[same[2]].arrived) @(posedge clk);
    same.push_back(make_frame(3, 29'h050, 1'b0, 1'b0, 4'd7, early_launch, 0));

    // Each frame of the ID is exchanged into the queue long before its launch
    foreach (same[k]) frames[same[k]].prompt = 1;
    waited = 0;
    while (!frames[same[0]].in_controller && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (frames[same[0]].in_controller && !time_reached(now, late_launch)) begin
      fail($sformatf("first frame of ID 0x050 offered at %0d, before its launch %0d", now, late_launch));
    end
    $display("[%0d] first ID 0x050 frame %s at %0d for launch %0d", cycle,
             frames[same[0]].in_controller ? "offered" : "still held", now, late_launch);
    while (!frames[same[3]].delivered) @(posedge clk);
    foreach (same[k]) begin
      if (!frames[same[k]].delivered) fail($sformatf("ID 0x050 frame %0d not delivered in arrival order", k));
    end
    wait_delivered(127, 200000);
    final_checks(1);
  endtask

  // Reset while frames wait in the backlog, then a flit and a register access in the first clock
  task automatic test_reset_backlog();
    logic [31:0] rdata;
    longint rise_cycle;
    longint first_flit_cycle;
    for (int i = 0; i < 60; i++) begin
      void'(make_frame(0, 29'(16'h400 + i), 1'b1, 1'b1, 4'($urandom_range(0, 15)), now + 90000, 0));
    end
    while (held_count[0] < 60) @(posedge clk);
    wait_backlog_settled(0, settle_clocks(60 - QUEUE_DEPTH, 0));
    csr_read(int'(REG_CHANNEL_STATUS_BASE), rdata);
    if (rdata[23:16] != 8'd28) fail($sformatf("%0d frames in the backlog before the reset, expected 28", rdata[23:16]));
    $display("[%0d] reset with %0d frames queued and %0d in the backlog", cycle, rdata[5:0], rdata[23:16]);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_model();
    void'(make_frame(0, 29'h7, 1'b0, 1'b0, 4'd2, now + 600, 0));
    rst_n <= 1'b1;
    csr.req_valid <= 1'b1;
    csr.req_write <= 1'b0;
    csr.req_addr <= CSR_ADDR_W'(REG_CHANNEL_STATUS_BASE);
    @(posedge clk);
    while (!operational) @(posedge clk);
    rise_cycle = cycle;
    first_flit_cycle = -1;
    if (!(csr.req_valid && csr.req_ready)) fail("register request not taken in the first clock after init");
    if (!(fabric_in.valid[VC_SCHEDULED] && fabric_in.ready[VC_SCHEDULED])) fail("flit not taken in the first clock after init");
    @(posedge clk);
    csr.req_valid <= 1'b0;
    if (!csr.resp_valid || csr.resp_rdata != 32'd0) fail($sformatf("channel 0 status %h after reset", csr.resp_rdata));
    for (int i = 0; i < 40; i++) begin
      void'(make_frame(0, 29'(16'h400 + i), 1'b1, 1'b1, 4'($urandom_range(0, 15)), now + 3000 + 1500 * (i / 10), 0));
    end
    wait_delivered(41, 60000);
    final_checks(1);
  endtask

  // Reset with a frame without data in every entry, then check the idle outputs
  // A two-state simulator holds no unknown value, so the stale entries stand in for the unreset
  // fields of a netlist started from unknown state.
  task automatic test_reset_idle_outputs();
    int count;
    for (int c = 0; c < NUM_CAN; c++) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        void'(make_frame(c, 29'(16'h300 + i), 1'b0, 1'($urandom), 4'd0, now + 200000, 0));
      end
    end
    while (held_count[0] + held_count[1] + held_count[2] + held_count[3] + held_count[4] + held_count[5]
           < NUM_CAN * QUEUE_DEPTH) @(posedge clk);
    repeat (20) @(posedge clk);
    $display("[%0d] reset with %0d frames without data queued", cycle, NUM_CAN * QUEUE_DEPTH);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
    @(posedge clk);

    // Sample every channel for a while before any frame arrives
    for (int clock = 0; clock < 500; clock++) begin
      @(posedge clk);
      for (int c = 0; c < NUM_CAN; c++) begin
        if (can_tx_valid[c] || can_tx_last[c] || can_tx_abort_request[c]) begin
          fail($sformatf("channel %0d: valid %0b, last %0b, abort request %0b %0d clocks after reset", c,
                         can_tx_valid[c], can_tx_last[c], can_tx_abort_request[c], clock));
        end
      end
    end
    $display("[%0d] outputs low for 500 clocks after reset", cycle);

    // Check that traffic runs as usual afterwards
    count = 0;
    for (int c = 0; c < NUM_CAN; c++) begin
      for (int i = 0; i < 4; i++) begin
        void'(make_frame(c, 29'(16'h300 + i), 1'b0, 1'b0, 4'(i), now + 600 + 300 * i, 0));
        count++;
      end
    end
    wait_delivered(count, 20000);
    final_checks(1);
  endtask

  // Two frames of one ID wait on a disabled channel until the count is 2^31 ns past the first launch only
  // The count jumps ahead in one clock, which the unit cannot tell from a long wait.
  task automatic test_long_wait_order();
    time_t first_launch;
    int first;
    int second;
    first_launch = now + 600;
    csr_write(int'(REG_CONTROL), 32'h3E);
    first = make_frame(0, 29'h123, 1'b0, 1'b0, 4'd2, first_launch, 0);
    second = make_frame(0, 29'h123, 1'b0, 1'b0, 4'd2, first_launch + 32'h9000, 0);
    while (!frames[second].arrived) @(posedge clk);
    while (!time_reached(now_history[2], frames[second].launch)) @(posedge clk);
    repeat (10) @(posedge clk);
    // Set the jump between edges, so exactly one clock takes it
    @(negedge clk);
    count_jump = first_launch + 32'h8000_0000 + 32'd100 - now - TIME_PER_CLOCK;
    @(negedge clk);
    count_jump = '0;
    @(posedge clk);
    if (time_reached(now, first_launch) || !time_reached(now, frames[second].launch)) begin
      fail($sformatf("count %0d ns past the first launch, outside the window", now - first_launch));
    end
    $display("[%0d] count %0d ns past the first launch and %0d ns past the second", cycle, now - first_launch,
             now - frames[second].launch);
    repeat (10) @(posedge clk);
    csr_write(int'(REG_CONTROL), 32'h3F);
    wait_delivered(2, 2000);
    if (handovers[0].size() == 0 || handovers[0][0] != first) fail("the later frame of the ID was handed over first");
    final_checks(1);
  endtask

  // A frame of one ID arrives while an earlier frame of its ID waits in the queue after a refill
  // Buffer reads are held off. A refill moves a descriptor and needs no read, so the first frame of the
  // ID enters the queue as soon as an entry frees, is offered as the lowest due key, and then waits in
  // the controller for its payload. Frames without data need no read to leave.
  task automatic test_backlog_same_id();
    time_t launch;
    int first;
    int second;
    int first_at;
    int second_at;
    int waited;
    longint free_cycle;
    status_delay_max = 3;
    read_stall_percent = 100;
    csr_write(int'(REG_CONTROL), 32'h3E);
    launch = now + 600;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      void'(make_frame(0, 29'(16'h300 + i), 1'b0, 1'b0, 4'd0, launch, 0));
    end
    first = make_frame(0, 29'h050, 1'b0, 1'b0, 4'd2, launch, 0);
    wait_arrived(first);
    repeat (settle_clocks(1, 0)) @(posedge clk);
    check_channel_status(0, QUEUE_DEPTH, 1, 1, "after the first frame of ID 0x050");

    // Drain entries until the first frame of the ID is offered
    csr_write(int'(REG_CONTROL), 32'h3F);
    waited = 0;
    while (frames[first].offer_cycle < 0 && delivered_total < QUEUE_DEPTH && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    csr_write(int'(REG_CONTROL), 32'h3E);
    if (frames[first].offer_cycle < 0) begin
      fail($sformatf("first frame of ID 0x050 not offered after %0d frames left with buffer reads held off", delivered_total));
    end else begin
      free_cycle = -1;
      foreach (frames[i]) begin
        if (frames[i].delivered && (free_cycle < 0 || frames[i].finished_cycle < free_cycle)) free_cycle = frames[i].finished_cycle;
      end
      $display("[%0d] first frame of ID 0x050 offered %0d clocks after the first done status, behind %0d frames", cycle,
               frames[first].offer_cycle - free_cycle, delivered_total);
      foreach (frames[i]) begin
        if (i != first && frames[i].offer_cycle > free_cycle + REFILL_CLOCKS + FREE_CLOCKS && frames[i].offer_cycle < frames[first].offer_cycle) begin
          fail($sformatf("frame %0d offered %0d clocks after the first done status, ahead of the refilled frame of ID 0x050", i,
                         frames[i].offer_cycle - free_cycle));
        end
      end
    end
    repeat (30) @(posedge clk);
    check_channel_status(0, QUEUE_DEPTH + 1 - delivered_total, 0, 0, "with the first frame of ID 0x050 in the controller");

    // Send the second frame of the ID, which enters the queue behind the first
    second = make_frame(0, 29'h050, 1'b0, 1'b0, 4'd2, launch, 0);
    wait_arrived(second);
    repeat (settle_clocks(0, 0)) @(posedge clk);
    check_channel_status(0, QUEUE_DEPTH + 2 - delivered_total, 0, 0, "after the second frame of ID 0x050");

    // Enable the channel, then release the reads
    csr_write(int'(REG_CONTROL), 32'h3F);
    repeat (200) @(posedge clk);
    read_stall_percent = 0;
    wait_delivered(QUEUE_DEPTH + 2, 20000);
    first_at = -1;
    second_at = -1;
    foreach (handovers[0][k]) begin
      if (handovers[0][k] == first && first_at < 0) first_at = k;
      if (handovers[0][k] == second && second_at < 0) second_at = k;
    end
    if (first_at < 0 || second_at < 0 || second_at < first_at) begin
      fail($sformatf("ID 0x050 handed over as handover %0d for the first frame and %0d for the second", first_at, second_at));
    end
    final_checks(1);
  endtask

  // Exchanges in a row with the backlog at a limit of 3, then a frame arriving at the limit
  // Each near frame joins the backlog and is exchanged for a far entry at once, so the backlog
  // reaches its limit with the far entries given back. The status is read in every other clock.
  task automatic test_giveback_limit();
    localparam int LIMIT = 3;
    time_t far_launch;
    time_t near_launch;
    int near[$];
    int extra;
    int peak;
    csr_write(int'(REG_BACKLOG_LIMIT_BASE) + 5, 32'(LIMIT));
    far_launch = now + 15000;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      void'(make_frame(5, 29'(16'h400 + i), 1'b0, 1'b1, 4'd8, far_launch, 0));
    end
    while (held_count[5] < QUEUE_DEPTH) @(posedge clk);
    repeat (settle_clocks(1, 0)) @(posedge clk);

    // Fill the backlog to its limit with near frames, watching the count
    start_polling(5);
    near_launch = now + 9000;
    for (int k = 0; k < LIMIT; k++) begin
      near.push_back(make_frame(5, 29'(16'h100 + k), 1'b0, 1'b1, 4'd8, near_launch, 0));
    end
    wait_arrived(near[LIMIT-1]);
    repeat (settle_clocks(1, LIMIT)) @(posedge clk);

    // Send a frame that would be exchanged, with the backlog at its limit
    extra = make_frame(5, 29'h180, 1'b0, 1'b1, 4'd8, near_launch - 1000, 0);
    frames[extra].drop_expected = 1;
    wait_arrived(extra);
    repeat (settle_clocks(1, 0)) @(posedge clk);
    stop_polling();
    check_polled_count(LIMIT, peak);
    $display("[%0d] backlog peaked at %0d frames against a limit of %0d in %0d status samples", cycle, peak, LIMIT, poll_value.size());
    if (poll_value.size() < 100) fail($sformatf("only %0d status samples", poll_value.size()));
    if (peak < LIMIT) fail($sformatf("backlog peaked at %0d, never at its limit", peak));

    // Expect the three far entries with the highest keys in the backlog
    check_channel_status(5, QUEUE_DEPTH, LIMIT, LIMIT, "after the exchanges");
    if (stat_count[5][32'(DROP_TX_QUEUE_FULL)] != 1) begin
      fail($sformatf("%0d queue-full drops, expected 1 for the frame at the limit", stat_count[5][32'(DROP_TX_QUEUE_FULL)]));
    end
    while (!frames[near[LIMIT-1]].delivered) @(posedge clk);
    if (time_reached(now, far_launch)) fail("near frames delivered only after the far launch, so none was exchanged");
    wait_delivered(QUEUE_DEPTH + LIMIT, 40000);
    final_checks(1);
  endtask

  // Fill the backlog to a limit of 255 behind a full queue of later frames
  // The first 32 earlier frames are exchanged for the later entries as they join. The count of backlog
  // frames moves by at most one in a clock, so a larger step shows a wrap. All keys differ, so the
  // count of keys stays within one operation of the count of frames, and 256 keys show as 255.
  task automatic test_backlog_limit_full();
    localparam int CHANNEL = 2;
    localparam int BACKLOG_FRAMES = 255;
    time_t early_launch;
    time_t late_launch;
    int total;
    int peak;
    csr_write(int'(REG_BACKLOG_LIMIT_BASE) + CHANNEL, 32'd255);
    early_launch = now + 32'd40000;
    late_launch = now + 32'd60000;

    // Fill the queue with later frames, then the backlog with earlier ones
    start_polling(CHANNEL);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      void'(make_frame(CHANNEL, 29'(12'h100 + i), 1'b0, 1'b0, 4'd2, late_launch, 0));
    end
    for (int i = 0; i < BACKLOG_FRAMES; i++) begin
      void'(make_frame(CHANNEL, 29'(12'h400 + i), 1'b0, 1'b0, 4'd2, early_launch, 0));
    end
    total = QUEUE_DEPTH + BACKLOG_FRAMES;
    while (held_count[CHANNEL] < total) @(posedge clk);
    repeat (settle_clocks(1, 1)) @(posedge clk);
    stop_polling();
    check_polled_keys();
    check_channel_status(CHANNEL, QUEUE_DEPTH, BACKLOG_FRAMES, BACKLOG_FRAMES, "with the backlog full");

    // Watch the count through the deliveries
    start_polling(CHANNEL);
    wait_delivered(total, 120000);
    stop_polling();
    check_polled_count(BACKLOG_FRAMES, peak);
    check_polled_keys();
    $display("[%0d] backlog count stayed at or below %0d in %0d samples", cycle, peak, poll_value.size());
    final_checks(1);
  endtask

  // Check the polled key counts of a backlog whose frames all have different keys
  task automatic check_polled_keys();
    int reported;
    reported = 0;
    foreach (poll_value[k]) begin
      int backlog;
      int keys;
      backlog = int'(poll_value[k][23:16]);
      keys = int'(poll_value[k][31:24]);
      if ((keys < backlog - 1 || keys > backlog + 1) && reported < 5) begin
        fail($sformatf("[%0d] %0d keys reported for %0d backlog frames of different keys", poll_cycle[k], keys, backlog));
        reported++;
      end
    end
  endtask

  // Poll a channel's backlog count until it has held still for longer than one join can take
  // Frames whose tails were accepted can still wait in the intake, each joining within the bound of an
  // operation under way and its join, so a count that holds for longer than that has taken them all.
  task automatic wait_backlog_settled(input int channel, input int limit);
    longint start;
    longint changed;
    int previous;
    bit moving;
    start = cycle;
    changed = cycle;
    previous = -1;
    start_polling(channel);
    while (cycle - changed <= settle_clocks(1, 0) && cycle - start < limit) begin
      @(posedge clk);
      if (poll_value.size() > 0 && int'(poll_value[poll_value.size() - 1][23:16]) != previous) begin
        previous = int'(poll_value[poll_value.size() - 1][23:16]);
        changed = poll_cycle[poll_cycle.size() - 1];
      end
    end
    moving = cycle - changed <= settle_clocks(1, 0);
    stop_polling();
    if (moving) begin
      fail($sformatf("channel %0d: backlog count still moving %0d clocks after the last tail", channel, cycle - start));
    end
    $display("[%0d] channel %0d backlog count at %0d since clock %0d, %0d clocks after the last tail", cycle, channel, previous,
             changed, changed - start);
  endtask

  // Give back an entry for an earlier backlog frame whatever its lead
  // A later frame with the key of the highest far entry waits in the backlog. The exchange gives that
  // entry back ahead of it, so the backlog holds two frames of one key once the exchange is done.
  task automatic test_exchange_no_lead();
    localparam int CHANNEL = 3;
    time_t far_launch;
    time_t near_launch;
    longint tail_cycle;
    longint exchange_cycle;
    int follower;
    int near;
    int far;
    far_launch = now + 32'd180000;
    near_launch = now + 32'd150000;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      far = make_frame(CHANNEL, 29'(12'h200 + i), 1'b0, 1'b0, 4'd2, far_launch, 0);
      frames[far].prompt = 1;
    end
    while (held_count[CHANNEL] < QUEUE_DEPTH) @(posedge clk);
    follower = make_frame(CHANNEL, 29'h21F, 1'b0, 1'b0, 4'd2, far_launch + 3000, 0);
    frames[follower].prompt = 1;
    wait_arrived(follower);
    repeat (settle_clocks(1, 0)) @(posedge clk);
    check_channel_status(CHANNEL, QUEUE_DEPTH, 1, 1, "before the near frame");

    // Time the give-back from the near frame's tail
    start_polling(CHANNEL);
    near = make_frame(CHANNEL, 29'h080, 1'b0, 1'b0, 4'd2, near_launch, 0);
    frames[near].prompt = 1;
    wait_arrived(near);
    tail_cycle = cycle;
    exchange_cycle = -1;
    while (exchange_cycle < 0 && cycle - tail_cycle < 5000) begin
      @(posedge clk);
      foreach (poll_value[k]) begin
        if (exchange_cycle < 0 && poll_cycle[k] > tail_cycle && poll_value[k][23:16] == 8'd2 && poll_value[k][31:24] == 8'd1) begin
          exchange_cycle = poll_cycle[k];
        end
      end
    end
    stop_polling();
    if (exchange_cycle < 0) begin
      fail($sformatf("no give-back within 5000 clocks of the near frame's tail, %0d us ahead of its launch", (near_launch - now) / 1000));
    end else begin
      $display("[%0d] give-back seen %0d clocks after the tail, %0d ns ahead of the near launch", cycle, exchange_cycle - tail_cycle,
               near_launch - now);
      if (exchange_cycle - tail_cycle > IDLE_INTAKE_CLOCKS + LATE_JOIN_CLOCKS + 4) begin
        fail($sformatf("give-back seen %0d clocks after the near frame's tail", exchange_cycle - tail_cycle));
      end
    end
    check_channel_status(CHANNEL, QUEUE_DEPTH, 2, 1, "after the exchange");

    // Expect the near frame first, then the far entries, the given-back one ahead of the later frame of its key
    wait_delivered(QUEUE_DEPTH + 2, 80000);
    if (handovers[CHANNEL].size() == 0 || handovers[CHANNEL][0] != near) fail("the exchanged frame was not handed over first");
    foreach (handovers[CHANNEL][k]) begin
      if (handovers[CHANNEL][k] == follower && k != QUEUE_DEPTH + 1) fail($sformatf("the later frame of ID 0x21F was handover %0d", k));
    end
    final_checks(1);
  endtask

  // Register reset values and refused accesses
  task automatic test_registers();
    logic [31:0] rdata;
    bit error;
    csr_read(int'(REG_CONTROL), rdata);
    if (rdata != 32'h3F) fail($sformatf("CONTROL resets to %h", rdata));
    for (int c = 0; c < NUM_CAN; c++) begin
      csr_read(int'(REG_BACKLOG_LIMIT_BASE) + c, rdata);
      if (rdata != 32'd96) fail($sformatf("BACKLOG_LIMIT %0d resets to %0d", c, rdata));
      csr_read(int'(REG_CHANNEL_STATUS_BASE) + c, rdata);
      if (rdata != 32'd0) fail($sformatf("CHANNEL_STATUS %0d resets to %h", c, rdata));
    end
    csr_access(1, int'(REG_BACKLOG_LIMIT_BASE), 32'd256, rdata, error);
    if (!error) fail("limit 256 accepted");
    csr_read(int'(REG_BACKLOG_LIMIT_BASE), rdata);
    if (rdata != 32'd96) fail("refused limit write changed the register");
    csr_write(int'(REG_BACKLOG_LIMIT_BASE) + 5, 32'd255);
    csr_read(int'(REG_BACKLOG_LIMIT_BASE) + 5, rdata);
    if (rdata != 32'd255) fail($sformatf("BACKLOG_LIMIT 5 reads %0d after a write of 255", rdata));
    csr_write(int'(REG_BACKLOG_LIMIT_BASE) + 5, 32'd0);
    csr_read(int'(REG_BACKLOG_LIMIT_BASE) + 5, rdata);
    if (rdata != 32'd0) fail($sformatf("BACKLOG_LIMIT 5 reads %0d after a write of 0", rdata));
    csr_access(0, 32'h3FF, '0, rdata, error);
    if (!error) fail("unmapped offset answered without error");
    csr_access(1, int'(REG_CHANNEL_STATUS_BASE), 32'd1, rdata, error);
    if (!error) fail("write to CHANNEL_STATUS accepted");
    csr_write(int'(REG_CONTROL), 32'h3E);
    void'(make_frame(0, 29'h5, 1'b0, 1'b0, 4'd1, now + 100, 0));
    repeat (300) @(posedge clk);
    if (delivered_total != 0) fail("disabled channel handed a frame over");
    csr_write(int'(REG_CONTROL), 32'h3F);
    wait_delivered(1, 1000);
    final_checks(1);
  endtask

  // Random traffic with a random controller, back-pressure and stale statuses
  task automatic test_random();
    int count;
    count = 0;
    fabric_stall_percent = 30;
    read_stall_percent = 20;
    free_stall_percent = 20;
    stat_stall_percent = 30;
    tx_stall_percent = 30;
    abort_percent = 15;
    status_delay_max = 60;
    stale_inject = 1;
    for (int i = 0; i < 700; i++) begin
      int c;
      int held;
      c = $urandom_range(0, NUM_CAN - 1);
      held = 0;
      foreach (frames[k]) if (frames[k].channel == c && !frames[k].delivered) held++;
      if (held < 40) begin
        if ($urandom_range(0, 4) == 0) begin
          void'(make_frame(c, 29'(1024 + $urandom_range(0, 1023)), 1'b0, 1'($urandom), 4'($urandom_range(1, 15)), 32'd0, 1));
        end else begin
          void'(make_frame(c, 29'($urandom_range(0, 40)), 1'($urandom_range(0, 3) == 0), 1'($urandom), 4'($urandom_range(1, 15)),
                           ($urandom_range(0, 5) == 0) ? now - $urandom_range(300, 3000) : now + $urandom_range(300, 30000), 0));
        end
        count++;
      end
      repeat ($urandom_range(0, 12)) @(posedge clk);
    end
    $display("[%0d] %0d frames sent", cycle, count);
    wait_delivered(count, 150000);
    stale_inject = 0;
    final_checks(1);
  endtask

  // Put the numbers 0 to count - 1 in random order
  function automatic void shuffled(input int count, ref int order[$]);
    order.delete();
    for (int i = 0; i < count; i++) order.push_back(i);
    for (int i = count - 1; i > 0; i--) begin
      int j;
      int swap;
      j = $urandom_range(0, i);
      swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
  endfunction

  // Done handovers of a channel must follow launch-time order
  task automatic check_launch_order(input int channel);
    time_t previous;
    int done;
    int reported;
    done = 0;
    reported = 0;
    foreach (handovers[channel][k]) begin
      int serial;
      serial = handovers[channel][k];
      if (handover_done[channel][k]) begin
        if (done > 0 && !time_reached(frames[serial].launch, previous) && reported < 5) begin
          fail($sformatf("channel %0d handover %0d: frame %0d with launch %0d after a launch of %0d", channel, k, serial,
                         frames[serial].launch, previous));
          reported++;
        end
        previous = frames[serial].launch;
        done++;
      end
    end
    $display("channel %0d: %0d done handovers checked for launch order", channel, done);
  endtask

  function automatic int distinct_keys(input int serials[$]);
    logic [KEY_W-1:0] seen[$];
    foreach (serials[i]) begin
      bit known;
      known = 0;
      foreach (seen[k]) if (seen[k] == key_of(frames[serials[i]].header)) known = 1;
      if (!known) seen.push_back(key_of(frames[serials[i]].header));
    end
    return seen.size();
  endfunction

  // Fill a channel's queue with frames of one launch and wait until they are queued
  task automatic fill_queue(input int channel, input int first_id, input time_t launch, input bit prompt);
    int serial;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      serial = make_frame(channel, 29'(first_id + i), 1'b0, 1'b0, 4'd1, launch, 0);
      frames[serial].prompt = prompt;
    end
    wait_arrived(serial);
    repeat (settle_clocks(0, 0)) @(posedge clk);
  endtask

  // A container of 40 to 123 frames for a late launch, then 1 to 19 frames for a launch 494 us earlier
  // Each early frame joins the backlog behind the full queue and is exchanged for a container entry, the
  // one with the highest key among the last entries of their keys. An early frame whose key is also in
  // the container takes the container's launch. The default limit drops the early frames that find 96
  // frames in the backlog.
  task automatic test_early_behind_large();
    localparam int CHANNEL = 2;
    int container_count;
    int early_count;
    time_t early_launch;
    time_t late_launch;
    int serial;
    int early[$];
    int queue[$];
    int backlog[$];
    int prompt_frames[$];
    int kept;
    status_delay_min = 2;
    status_delay_max = 30;
    container_count = $urandom_range(40, 123);
    early_count = $urandom_range(1, 19);
    early_launch = now + 32'd25000;
    late_launch = early_launch + 32'd494000;
    for (int i = 0; i < container_count; i++) begin
      serial = make_frame(CHANNEL, 29'($urandom), 1'($urandom), 1'b1, 4'($urandom_range(0, 15)), late_launch, 0);
      if (i < QUEUE_DEPTH) queue.push_back(serial);
      else backlog.push_back(serial);
    end
    $display("[%0d] container of %0d frames for launch %0d", cycle, container_count, late_launch);

    // Send the early frames 6 us later
    repeat (2000) @(posedge clk);
    for (int k = 0; k < early_count; k++) begin
      serial = make_frame(CHANNEL, 29'($urandom), 1'($urandom), 1'b1, 4'($urandom_range(0, 15)), early_launch, 0);
      frames[serial].drop_expected = container_count - QUEUE_DEPTH + k >= BACKLOG_LIMIT_RESET;
      early.push_back(serial);
    end
    wait_arrived(serial);
    repeat (settle_clocks(1, early_count)) @(posedge clk);

    // Predict the exchanges
    foreach (early[k]) begin
      int given;
      if (frames[early[k]].dropped) continue;
      if (frames[early[k]].launch != early_launch) begin
        backlog.push_back(early[k]);
        continue;
      end
      frames[early[k]].prompt = 1;
      prompt_frames.push_back(early[k]);
      given = -1;
      foreach (queue[q]) begin
        bit last;
        last = frames[queue[q]].launch == late_launch;
        for (int r = q + 1; r < queue.size(); r++) if (key_of(frames[queue[r]].header) == key_of(frames[queue[q]].header)) last = 0;
        if (last && (given < 0 || key_of(frames[queue[q]].header) > key_of(frames[queue[given]].header))) given = q;
      end
      backlog.push_back(queue[given]);
      queue.delete(given);
      queue.push_back(early[k]);
    end
    kept = 0;
    foreach (early[k]) if (!frames[early[k]].dropped) kept++;
    $display("[%0d] %0d early frames, %0d dropped at the limit, %0d exchanged, %0d behind a container frame of their key", cycle,
             early_count, early_count - kept, prompt_frames.size(), kept - prompt_frames.size());
    check_channel_status(CHANNEL, QUEUE_DEPTH, backlog.size(), distinct_keys(backlog), "after the exchanges");

    // Expect the exchanged frames at the early launch in key order, each without a gap
    while (!time_reached(now, early_launch + 32'd20000)) @(posedge clk);
    prompt_frames.sort() with ({key_of(frames[item].header), 16'(item)});
    foreach (prompt_frames[k]) begin
      if (k >= handovers[CHANNEL].size() || handovers[CHANNEL][k] != prompt_frames[k]) begin
        fail($sformatf("early handover %0d is frame %0d, expected frame %0d", k, k < handovers[CHANNEL].size() ? handovers[CHANNEL][k] : -1,
                       prompt_frames[k]));
        break;
      end
    end
    wait_delivered(container_count + kept, 250000);
    final_checks(1);
  endtask

  // A full queue, ten later launch times in the backlog and one earlier launch
  // The earlier frame is exchanged for the far entry with the highest key. Every frame is offered within
  // one clock of its launch or of the controller's previous status.
  task automatic test_many_launch_lists();
    localparam int CHANNEL = 5;
    time_t queue_launch;
    int order[$];
    int serial;
    int earliest;
    status_delay_min = 2;
    status_delay_max = 30;
    queue_launch = now + 32'd30000;
    fill_queue(CHANNEL, 12'h200, queue_launch, 1);
    shuffled(10, order);
    foreach (order[k]) begin
      serial = make_frame(CHANNEL, 29'(12'h600 + order[k]), 1'b0, 1'b0, 4'd1, queue_launch + 32'd10000 * (order[k] + 1), 0);
      frames[serial].prompt = 1;
    end
    earliest = make_frame(CHANNEL, 29'h7F0, 1'b0, 1'b0, 4'd1, queue_launch - 32'd10000, 0);
    frames[earliest].prompt = 1;
    wait_arrived(earliest);
    repeat (settle_clocks(1, 1)) @(posedge clk);
    check_channel_status(CHANNEL, QUEUE_DEPTH, 11, 11, "with ten later launch times and an exchange");
    wait_delivered(QUEUE_DEPTH + 11, 60000);
    if (handovers[CHANNEL].size() == 0 || handovers[CHANNEL][0] != earliest) fail("the earliest frame was not handed over first");
    check_launch_order(CHANNEL);
    final_checks(1);
  endtask

  // Nine launch times behind a full queue, each frame refilled and offered within one clock of its launch
  task automatic test_ninth_launch();
    localparam int CHANNEL = 0;
    time_t first_launch;
    int serial;
    status_delay_max = 5;
    first_launch = now + 32'd20000;
    fill_queue(CHANNEL, 12'h300, first_launch, 1);
    for (int k = 1; k <= 9; k++) begin
      serial = make_frame(CHANNEL, 29'(12'h100 + k), 1'b0, 1'b0, 4'd1, first_launch + 32'd5000 * k, 0);
      frames[serial].prompt = 1;
    end
    wait_arrived(serial);
    repeat (settle_clocks(1, 0)) @(posedge clk);
    check_channel_status(CHANNEL, QUEUE_DEPTH, 9, 9, "with nine launch times in the backlog");
    wait_delivered(QUEUE_DEPTH + 9, 40000);
    check_launch_order(CHANNEL);
    final_checks(1);
  endtask

  // A limit of 255 filled by frames of 255 keys behind a full queue
  // Keys and launch times of the first 254 frames are in random order. The 255th frame is earlier than
  // the queue, so it is exchanged with the backlog full and 256 keys held for a moment.
  task automatic test_keys_255();
    localparam int CHANNEL = 1;
    time_t queue_launch;
    int key_order[$];
    int launch_order[$];
    int serial;
    int extra;
    int peak;
    status_delay_min = 2;
    status_delay_max = 30;
    csr_write(int'(REG_BACKLOG_LIMIT_BASE) + CHANNEL, 32'd255);
    queue_launch = now + 32'd40000;
    fill_queue(CHANNEL, 12'h020, queue_launch, 1);
    shuffled(254, key_order);
    shuffled(254, launch_order);
    start_polling(CHANNEL);
    for (int k = 0; k < 254; k++) begin
      serial = make_frame(CHANNEL, 29'(12'h400 + key_order[k]), 1'b0, 1'b0, 4'd1, queue_launch + 32'd10000 + 32'd500 * launch_order[k], 0);
      frames[serial].prompt = 1;
    end
    wait_arrived(serial);
    repeat (settle_clocks(1, 0)) @(posedge clk);

    // Join the 255th frame, then one beyond the limit
    serial = make_frame(CHANNEL, 29'h7F0, 1'b0, 1'b0, 4'd1, queue_launch - 32'd10000, 0);
    frames[serial].prompt = 1;
    wait_arrived(serial);
    repeat (settle_clocks(1, 1)) @(posedge clk);
    extra = make_frame(CHANNEL, 29'h7E0, 1'b0, 1'b0, 4'd1, queue_launch + 32'd5000, 0);
    frames[extra].drop_expected = 1;
    wait_arrived(extra);
    repeat (settle_clocks(1, 0)) @(posedge clk);
    stop_polling();
    check_polled_count(255, peak);
    check_polled_keys();
    $display("[%0d] backlog peaked at %0d frames in %0d samples", cycle, peak, poll_value.size());
    check_channel_status(CHANNEL, QUEUE_DEPTH, 255, 255, "with 255 keys in the backlog");
    wait_delivered(QUEUE_DEPTH + 255, 120000);
    if (handovers[CHANNEL].size() == 0 || handovers[CHANNEL][0] != serial) fail("the exchanged frame was not handed over first");
    check_launch_order(CHANNEL);
    final_checks(1);
  endtask

  // A limit of 255 filled by frames of eight keys and 255 launch times behind a full queue
  // The launch times rise along each key, and the keys are mixed in arrival.
  task automatic test_launch_times_255();
    localparam int CHANNEL = 4;
    localparam int FRAMES = 255;
    time_t queue_launch;
    int slot_order[$];
    int key_index[FRAMES];
    int slot[FRAMES];
    int serials[$];
    int serial;
    status_delay_min = 2;
    status_delay_max = 30;
    csr_write(int'(REG_BACKLOG_LIMIT_BASE) + CHANNEL, 32'd255);
    queue_launch = now + 32'd40000;
    fill_queue(CHANNEL, 12'h300, queue_launch, 1);

    // Sort the launch slots of each key into arrival order
    shuffled(FRAMES, slot_order);
    for (int i = 0; i < FRAMES; i++) key_index[i] = $urandom_range(0, 7);
    for (int key = 0; key < 8; key++) begin
      int slots[$];
      int next;
      for (int i = 0; i < FRAMES; i++) if (key_index[i] == key) slots.push_back(slot_order[i]);
      slots.sort();
      next = 0;
      for (int i = 0; i < FRAMES; i++) if (key_index[i] == key) slot[i] = slots[next++];
    end
    for (int i = 0; i < FRAMES; i++) begin
      bit extended;
      extended = key_index[i] % 2 == 1;
      serial = make_frame(CHANNEL, extended ? 29'(29'h0A00000 + key_index[i]) : 29'(12'h0A0 + key_index[i]), extended, 1'b0, 4'd1,
                          queue_launch + 32'd10000 + 32'd500 * slot[i], 0);
      frames[serial].prompt = 1;
      serials.push_back(serial);
    end
    wait_arrived(serial);
    repeat (settle_clocks(1, 0)) @(posedge clk);
    check_channel_status(CHANNEL, QUEUE_DEPTH, FRAMES, distinct_keys(serials), "with 255 launch times in the backlog");
    wait_delivered(QUEUE_DEPTH + FRAMES, 120000);
    check_launch_order(CHANNEL);
    final_checks(1);
  endtask

  // A backlog at its limit drops every frame that would join, and none below it
  task automatic test_limit_drop();
    localparam int CHANNEL = 4;
    localparam int LIMIT = 12;
    time_t far_launch;
    int serial;
    int dropped[$];
    csr_write(int'(REG_BACKLOG_LIMIT_BASE) + CHANNEL, 32'(LIMIT));
    far_launch = now + 32'd60000;
    fill_queue(CHANNEL, 12'h300, far_launch, 0);

    // Fill the backlog with twelve launch times of six keys
    for (int k = 0; k < LIMIT; k++) begin
      serial = make_frame(CHANNEL, 29'(12'h100 + k % 6), 1'b0, 1'b0, 4'd1, far_launch + 32'd2000 * (k + 1), 0);
    end
    wait_arrived(serial);
    repeat (settle_clocks(1, 0)) @(posedge clk);
    check_channel_status(CHANNEL, QUEUE_DEPTH, LIMIT, 6, "at the limit");
    if (stat_count[CHANNEL][32'(DROP_TX_QUEUE_FULL)] != 0) fail("frames dropped below the limit");

    // Send frames of a backlog key, a new key, an earlier launch, a past launch, a local forward and a queued key
    dropped.push_back(make_frame(CHANNEL, 29'h100, 1'b0, 1'b0, 4'd1, far_launch + 32'd40000, 0));
    dropped.push_back(make_frame(CHANNEL, 29'h180, 1'b0, 1'b0, 4'd1, far_launch + 32'd30000, 0));
    dropped.push_back(make_frame(CHANNEL, 29'h190, 1'b0, 1'b0, 4'd1, far_launch - 32'd20000, 0));
    dropped.push_back(make_frame(CHANNEL, 29'h1A0, 1'b0, 1'b0, 4'd1, now - 32'd3000, 0));
    dropped.push_back(make_frame(CHANNEL, 29'h1B0, 1'b0, 1'b0, 4'd1, 32'd0, 1));
    dropped.push_back(make_frame(CHANNEL, 29'h300, 1'b0, 1'b0, 4'd1, far_launch, 0));
    foreach (dropped[k]) frames[dropped[k]].drop_expected = 1;
    wait_arrived(dropped[dropped.size() - 1]);
    while (!frames[dropped[dropped.size() - 2]].arrived) @(posedge clk);
    repeat (settle_clocks(2, 0)) @(posedge clk);

    // Lower the limit below the count, which keeps the frames held and refuses the next one
    csr_write(int'(REG_BACKLOG_LIMIT_BASE) + CHANNEL, 32'd8);
    dropped.push_back(make_frame(CHANNEL, 29'h1C0, 1'b0, 1'b0, 4'd1, far_launch + 32'd35000, 0));
    frames[dropped[dropped.size() - 1]].drop_expected = 1;
    wait_arrived(dropped[dropped.size() - 1]);
    repeat (settle_clocks(1, 0)) @(posedge clk);
    check_channel_status(CHANNEL, QUEUE_DEPTH, LIMIT, 6, "after the drops");
    if (stat_count[CHANNEL][32'(DROP_TX_QUEUE_FULL)] != dropped.size()) begin
      fail($sformatf("%0d queue-full drops, expected %0d", stat_count[CHANNEL][32'(DROP_TX_QUEUE_FULL)], dropped.size()));
    end
    foreach (dropped[k]) begin
      for (int c = 0; c < frames[dropped[k]].cell_count; c++) begin
        if (cell_owned[frames[dropped[k]].cells[c]]) fail($sformatf("dropped frame %0d keeps its cells", dropped[k]));
      end
    end
    $display("[%0d] %0d frames dropped at the limit", cycle, dropped.size());
    wait_delivered(QUEUE_DEPTH + LIMIT, 60000);
    final_checks(1);
  endtask

  // An entry given back ahead of the later frames of its key in the backlog
  // The queue holds 31 frames for 40 us and one of the lowest key for 60 us. Two more frames of that
  // key, one with an earlier own launch, and a frame of another key wait in the backlog. A frame for
  // 50 us can only be exchanged for the 60 us entry, which then leaves before the later frames of its key.
  task automatic test_giveback_to_chain();
    localparam int CHANNEL = 4;
    time_t base;
    int serial;
    int given;
    int second;
    int third;
    int other;
    int early;
    int given_at;
    int second_at;
    int third_at;
    status_delay_min = 2;
    status_delay_max = 30;
    base = now + 32'd40000;
    for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
      serial = make_frame(CHANNEL, 29'(12'h300 + i), 1'b0, 1'b0, 4'd1, base, 0);
      frames[serial].prompt = 1;
    end
    given = make_frame(CHANNEL, 29'h100, 1'b0, 1'b0, 4'd1, base + 32'd20000, 0);
    second = make_frame(CHANNEL, 29'h100, 1'b0, 1'b0, 4'd2, base + 32'd5000, 0);
    third = make_frame(CHANNEL, 29'h100, 1'b0, 1'b0, 4'd3, base + 32'd30000, 0);
    other = make_frame(CHANNEL, 29'h050, 1'b0, 1'b0, 4'd1, base + 32'd25000, 0);
    wait_arrived(other);
    repeat (settle_clocks(1, 0)) @(posedge clk);
    check_channel_status(CHANNEL, QUEUE_DEPTH, 3, 2, "before the earlier frame");
    early = make_frame(CHANNEL, 29'h400, 1'b0, 1'b0, 4'd1, base + 32'd10000, 0);
    wait_arrived(early);
    repeat (settle_clocks(1, 1)) @(posedge clk);
    check_channel_status(CHANNEL, QUEUE_DEPTH, 4, 2, "after the exchange");
    frames[given].prompt = 1;
    frames[second].prompt = 1;
    frames[third].prompt = 1;
    frames[other].prompt = 1;
    frames[early].prompt = 1;
    wait_delivered(QUEUE_DEPTH + 4, 60000);
    given_at = -1;
    second_at = -1;
    third_at = -1;
    foreach (handovers[CHANNEL][k]) begin
      if (handovers[CHANNEL][k] == given) given_at = k;
      if (handovers[CHANNEL][k] == second) second_at = k;
      if (handovers[CHANNEL][k] == third) third_at = k;
    end
    $display("frames of ID 0x100 handed over as %0d, %0d and %0d", given_at, second_at, third_at);
    if (!(given_at >= 0 && given_at < second_at && second_at < third_at)) fail("the frames of ID 0x100 left out of arrival order");
    check_launch_order(CHANNEL);
    final_checks(1);
  endtask

  // Many keys with one launch: any order among keys, the order of each key kept
  task automatic test_equal_launches();
    localparam int CHANNEL = 3;
    localparam int FRAMES = 100;
    logic [28:0] ids[24];
    bit extended[24];
    time_t launch;
    int first;
    int serial;
    int backlog[$];
    tx_stall_percent = 20;
    status_delay_min = 20;
    status_delay_max = 60;
    foreach (ids[k]) begin
      extended[k] = $urandom_range(0, 2) == 0;
      ids[k] = extended[k] ? 29'($urandom) : 29'($urandom_range(0, 2047));
    end
    launch = now + 32'd20000;
    first = frames.size();
    for (int i = 0; i < FRAMES; i++) begin
      int k;
      k = $urandom_range(0, 23);
      serial = make_frame(CHANNEL, ids[k], extended[k], 1'b1, 4'($urandom_range(0, 15)), launch, 0);
      if (i >= QUEUE_DEPTH) backlog.push_back(serial);
    end
    wait_arrived(serial);
    repeat (settle_clocks(1, 0)) @(posedge clk);
    check_channel_status(CHANNEL, QUEUE_DEPTH, FRAMES - QUEUE_DEPTH, distinct_keys(backlog), "with one launch time");
    wait_delivered(FRAMES, 100000);
    check_handover_order(CHANNEL, first, FRAMES);
    final_checks(1);
  endtask

  task automatic run_test(input string name);
    case (name)
      "idle_latency": test_idle_latency();
      "same_id_order": test_same_id_order();
      "late_local": test_late_local();
      "case5": test_case5();
      "abort_request": test_abort_request();
      "stale_after_reset": test_stale_after_reset();
      "backlog_limit": test_backlog_limit();
      "step_keeps_wait": test_step_keeps_wait();
      "step_at_tail": test_step_at_tail();
      "burst_123": test_burst_123();
      "burst_123_abort": test_burst_123_abort();
      "late_busy_idle": test_late_busy_idle();
      "same_id_forward": test_same_id_forward();
      "reset_backlog": test_reset_backlog();
      "reset_idle_outputs": test_reset_idle_outputs();
      "long_wait_order": test_long_wait_order();
      "backlog_same_id": test_backlog_same_id();
      "giveback_limit": test_giveback_limit();
      "backlog_limit_full": test_backlog_limit_full();
      "exchange_no_lead": test_exchange_no_lead();
      "registers": test_registers();
      "early_behind_large": test_early_behind_large();
      "many_launch_lists": test_many_launch_lists();
      "ninth_launch": test_ninth_launch();
      "keys_255": test_keys_255();
      "launch_times_255": test_launch_times_255();
      "limit_drop": test_limit_drop();
      "giveback_to_chain": test_giveback_to_chain();
      "equal_launches": test_equal_launches();
      "random": test_random();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
