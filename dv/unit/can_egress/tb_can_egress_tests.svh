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
    logic [31:0] status;
    int late_one;
    now = 32'd590000;
    @(posedge clk);
    for (int i = 0; i < 40; i++) begin
      void'(make_frame(1, 29'(16 + i), 1'b0, 1'b0, 4'd8, 32'd4000000, 0));
    end
    late_one = make_frame(1, 29'h7FF, 1'b0, 1'b0, 4'd8, 32'd600000, 0);
    check_latency = 1;
    wait_delivered(1, 10000);
    if (!frames[late_one].delivered) fail("the 0.6 ms frame was not the one delivered");
    if (latency_checked != 1) fail("no latency measured for the 0.6 ms frame");
    repeat (10) @(posedge clk);
    csr_read(int'(REG_CHANNEL_STATUS_BASE) + 1, status);
    if (status[6:0] != 7'd40) fail($sformatf("channel 1 holds %0d frames, expected 40", status[6:0]));
    $display("0.6 ms frame offered %0d clocks after its launch, 40 frames still held", latency_worst);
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

  // Reset in mid-traffic; old statuses after reset are stale; a register access in the first clock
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
    csr.req_addr <= REG_CONTROL;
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

  // Frames over the backlog cap are dropped and their cells freed
  task automatic test_backlog_cap();
    csr_write(int'(REG_BACKLOG_CAP_BASE) + 4, 32'd4);
    for (int i = 0; i < 7; i++) begin
      int serial;
      serial = make_frame(4, 29'(100 + i), 1'b0, 1'b1, 4'd15, now + 20000, 0);
      repeat (20) @(posedge clk);
      if (i >= 4) frames[serial].dropped = 1;
    end
    repeat (50) @(posedge clk);
    if (stat_count[4][32'(DROP_TX_QUEUE_FULL)] != 3) fail($sformatf("%0d queue-full drops, expected 3", stat_count[4][32'(DROP_TX_QUEUE_FULL)]));
    foreach (frames[i]) begin
      if (frames[i].dropped) begin
        for (int c = 0; c < frames[i].cell_count; c++) if (cell_owned[frames[i].cells[c]]) fail($sformatf("dropped frame %0d keeps its cells", i));
      end
    end
    wait_delivered(4, 20000);
    final_checks(1);
  endtask

  // Steps in both directions shift the queued launch times
  task automatic test_step_shift();
    int first;
    int second;
    check_latency = 1;
    first = make_frame(5, 29'h10, 1'b0, 1'b0, 4'd2, now + 6000, 0);
    second = make_frame(5, 29'h20, 1'b0, 1'b0, 4'd2, now + 12000, 0);
    repeat (100) @(posedge clk);
    step_amount = 32'd30000;
    step_pending = 1'b1;
    @(posedge clk);
    frames[first].launch += 30000;
    frames[second].launch += 30000;
    @(posedge clk);
    repeat (100) @(posedge clk);
    step_amount = -32'd50000;
    step_pending = 1'b1;
    @(posedge clk);
    frames[first].launch -= 50000;
    frames[second].launch -= 50000;
    wait_delivered(2, 10000);
    if (latency_checked != 2) fail("launch latency not measured after the steps");
    final_checks(1);
  endtask

  // Step the time in every clock around a frame's tail, so the step meets each intake stage
  task automatic test_step_at_tail();
    int count;
    int timely;
    int shifted;
    count = 0;
    timely = 0;
    shifted = 0;
    check_latency = 1;
    for (int lead = -4; lead < 10; lead++) begin
      int serial;
      longint step_cycle;
      bit tail_first;

      // Request the step between edges so the edge that raises step_valid is known
      if (lead < 0) begin
        @(negedge clk);
        step_amount = 32'd20000;
        step_pending = 1'b1;
        @(posedge clk);
        step_cycle = cycle;
        repeat (-lead - 1) @(posedge clk);
        serial = make_frame(count % NUM_CAN, 29'(16 + count), 1'b0, 1'b1, 4'(count), now + 8000, 0);
      end else begin
        serial = make_frame(count % NUM_CAN, 29'(16 + count), 1'b0, 1'b1, 4'(count), now + 8000, 0);
        repeat (lead) @(posedge clk);
        @(negedge clk);
        step_amount = 32'd20000;
        step_pending = 1'b1;
        @(posedge clk);
        step_cycle = cycle;
      end
      count++;
      repeat (6) @(posedge clk);

      // Shift the frame in the model if its tail was taken before the step clock
      tail_first = frames[serial].arrived && frames[serial].tail_cycle <= step_cycle;
      if (tail_first) begin
        frames[serial].launch += 32'd20000;
        shifted++;
      end
      if (!frames[serial].late) timely++;
      $display("[%0d] lead %0d: tail %0d clocks after the step edge, launch %0d", cycle, lead,
               frames[serial].tail_cycle - step_cycle, frames[serial].launch);
      wait_delivered(count, 20000);
    end
    if (shifted == 0 || shifted == count) fail($sformatf("%0d of %0d tails before the step, both sides wanted", shifted, count));
    if (latency_checked != timely) fail($sformatf("latency measured for %0d of %0d timely frames", latency_checked, timely));
    final_checks(1);
  endtask

  // Register reset values and refused accesses
  task automatic test_registers();
    logic [31:0] rdata;
    bit error;
    csr_read(int'(REG_CONTROL), rdata);
    if (rdata != 32'h3F) fail($sformatf("CONTROL resets to %h", rdata));
    for (int c = 0; c < NUM_CAN; c++) begin
      csr_read(int'(REG_BACKLOG_CAP_BASE) + c, rdata);
      if (rdata != 32'd64) fail($sformatf("BACKLOG_CAP %0d resets to %0d", c, rdata));
      csr_read(int'(REG_CHANNEL_STATUS_BASE) + c, rdata);
      if (rdata != 32'd0) fail($sformatf("CHANNEL_STATUS %0d resets to %h", c, rdata));
    end
    csr_access(1, int'(REG_BACKLOG_CAP_BASE), 32'd0, rdata, error);
    if (!error) fail("cap 0 accepted");
    csr_access(1, int'(REG_BACKLOG_CAP_BASE), 32'd65, rdata, error);
    if (!error) fail("cap 65 accepted");
    csr_read(int'(REG_BACKLOG_CAP_BASE), rdata);
    if (rdata != 32'd64) fail("refused cap write changed the register");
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

  task automatic run_test(input string name);
    case (name)
      "idle_latency": test_idle_latency();
      "same_id_order": test_same_id_order();
      "late_local": test_late_local();
      "case5": test_case5();
      "abort_request": test_abort_request();
      "stale_after_reset": test_stale_after_reset();
      "backlog_cap": test_backlog_cap();
      "step_shift": test_step_shift();
      "step_at_tail": test_step_at_tail();
      "registers": test_registers();
      "random": test_random();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
