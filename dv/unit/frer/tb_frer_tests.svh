// FRER recovery tests

  typedef struct {
    longint at;
    int stream;
    int number;
  } arrival_t;

  int drivers_done;

  // Count passes of every number of one stream and check the two-link rule
  task automatic check_delivery(input int stream, input bit delivered[65536], input int first, input int count);
    int missing;
    int doubled;
    missing = 0;
    doubled = 0;
    for (int n = 0; n < count; n++) begin
      int number;
      number = (first + n) & 32'hFFFF;
      if (pass_count[stream][number] > 1) doubled++;
      if (delivered[number] && pass_count[stream][number] == 0) missing++;
      if (!delivered[number] && pass_count[stream][number] != 0) fail($sformatf("stream %0d: number %0d passed but never sent", stream, number));
    end
    if (doubled != 0) fail($sformatf("stream %0d: %0d numbers passed twice", stream, doubled));
    if (missing != 0) fail($sformatf("stream %0d: %0d numbers lost though one link delivered them", stream, missing));
    $display("stream %0d: %0d numbers checked, %0d doubled, %0d missing", stream, count, doubled, missing);
  endtask

  // In order, duplicate, out of order, rogue, lost, tagless and disabled
  task automatic test_basic();
    configure(3, 1'b1, 8, 0);
    configure(4, 1'b0, 8, 0);

    // Send the directed sequence on one enabled and one disabled stream
    send(0, 3, 100);
    send(2, 3, 100);
    send(0, 3, 101);
    send(1, 3, 103);
    send(3, 3, 102);
    send(2, 3, 102);
    send(0, 3, 90);
    send(0, 3, 96);
    send(0, 3, 115);
    send(2, 3, 108);
    send(1, 3, 0, 1'b0);
    send(0, 4, 7);
    send(2, 4, 7);
    send(0, 3, 112);
    send(3, 3, 112);

    // Check the passes and the counts
    drain();
    if (pass_count[3][100] != 1 || pass_count[3][102] != 1 || pass_count[3][90] != 0 || pass_count[3][112] != 1 || pass_count[3][96] != 1) begin
      fail("directed pass pattern differs from the standard's algorithm");
    end
    if (model_count[3][STAT_FRER_ROGUE] != 2 || model_count[3][STAT_FRER_DISCARDED] != 3) begin
      fail("directed rogue or discard count differs");
    end
  endtask

  // 20,000 numbers per stream over two links with 2% loss and 1% duplication each
  task automatic test_acceptance();
    localparam int NUMBERS = 20000;
    localparam int PERIOD = 16;
    int streams[4] = '{10, 11, 200, 255};
    int first[4];
    bit delivered[4][65536];
    arrival_t arrivals[NUM_RX_CONTEXTS][$];
    int lost_both;

    // Configure the streams
    lost_both = 0;
    for (int i = 0; i < 4; i++) begin
      first[i] = (i == 0) ? 65536 - 5000 : int'($urandom_range(0, 65535));
      configure(streams[i], 1'b1, 32, 2000);
    end

    // Plan the arrivals on both links
    for (int i = 0; i < 4; i++) begin
      int delay_b;
      delay_b = int'($urandom_range(0, 6)) * PERIOD;
      for (int n = 0; n < NUMBERS; n++) begin
        int number;
        bit got_a;
        bit got_b;
        number = (first[i] + n) & 32'hFFFF;
        got_a = $urandom_range(0, 999) >= 20;
        got_b = $urandom_range(0, 999) >= 20;
        delivered[i][number] = got_a || got_b;
        if (!got_a && !got_b) lost_both++;
        for (int link = 0; link < 2; link++) begin
          if (link == 0 ? got_a : got_b) begin
            int link_context;
            arrival_t arrival;
            link_context = link * 2 + (i % 2);
            arrival.at = cycle + 40 + n * PERIOD + (link == 1 ? delay_b : 0) + $urandom_range(0, PERIOD / 2);
            arrival.stream = streams[i];
            arrival.number = number;
            arrivals[link_context].push_back(arrival);
            if ($urandom_range(0, 999) < 10) arrivals[link_context].push_back(arrival);
          end
        end
      end
    end

    $display("%0d numbers per stream, %0d lost on both links", NUMBERS, lost_both);

    // Drive every context in arrival order
    for (int c = 0; c < NUM_RX_CONTEXTS; c++) begin
      arrivals[c].sort() with (item.at);
    end
    drivers_done = 0;
    fork
      for (int c = 0; c < NUM_RX_CONTEXTS; c++) begin
        fork
          automatic int context_index = c;
          begin
            int sent;
            sent = 0;
            while (arrivals[context_index].size() > 0) begin
              arrival_t arrival;
              arrival = arrivals[context_index].pop_front();
              while (cycle < arrival.at) idle(1);
              send(context_index, arrival.stream, arrival.number);
              if (++sent % 10000 == 0) $display("context %0d: %0d frames sent", context_index, sent);
            end
            drivers_done++;
          end
        join_none
      end
    join

    // Drain and check the delivery
    wait (drivers_done == NUM_RX_CONTEXTS);
    drain();
    for (int i = 0; i < 4; i++) begin
      bit one_stream[65536];
      one_stream = delivered[i];
      check_delivery(streams[i], one_stream, first[i], NUMBERS);
    end
  endtask

  // Sequence wrap while a link or both are out for longer than the reset timeout
  task automatic test_wrap_outage();
    int number;
    int timeout_ticks;
    timeout_ticks = 20;
    configure(7, 1'b1, 8, timeout_ticks);

    $display("both links out across the wrap");
    number = 65500;
    for (int n = 0; n < 30; n++) begin
      send(0, 7, number);
      send(2, 7, number);
      number = (number + 1) & 32'hFFFF;
    end
    step_ns = 1024;
    idle(40);
    step_ns = 3;
    number = (number + 300) & 32'hFFFF;
    for (int n = 0; n < 30; n++) begin
      send(1, 7, number);
      send(3, 7, number);
      number = (number + 1) & 32'hFFFF;
    end
    drain();
    if (pass_count[7][(65500 + 330) & 32'hFFFF] != 1) fail("first number after the outage did not pass");

    $display("link B out across the wrap, link A carries on");
    number = 65520;
    configure(8, 1'b1, 8, timeout_ticks);
    for (int n = 0; n < 40; n++) begin
      send(0, 8, number);
      if (n < 5 || n > 35) send(2, 8, number);
      number = (number + 1) & 32'hFFFF;
      step_ns = 300;
      idle(2);
      step_ns = 3;
    end
    drain();
    if (model_count[8][STAT_FRER_RESETS] != 1) fail("stream reset while link A kept it alive");

    $display("both links out for less than the timeout, numbers jump past the history");
    number = 1000;
    for (int n = 0; n < 5; n++) begin
      send(0, 9, number);
      number++;
    end
    configure(9, 1'b1, 8, timeout_ticks);
    for (int n = 0; n < 5; n++) begin
      send(0, 9, number);
      send(2, 9, number);
      number++;
    end
    number += 100;
    send(0, 9, number);
    send(2, 9, number);
    step_ns = 1024;
    idle(25);
    step_ns = 3;
    number++;
    send(0, 9, number);
    send(2, 9, number);
    drain();
    if (model_count[9][STAT_FRER_ROGUE] != 2 || pass_count[9][number] != 1) fail("rogue then timeout pattern differs");
  endtask

  // Duplicate pairs in the same and nearby clocks on every context pair
  task automatic test_pairs();
    int number;
    number = 500;
    configure(20, 1'b1, 32, 0);
    for (int first_context = 0; first_context < NUM_RX_CONTEXTS; first_context++) begin
      for (int second_context = 0; second_context < NUM_RX_CONTEXTS; second_context++) begin
        if (first_context == second_context) continue;
        for (int gap = 0; gap <= 4; gap++) begin
          fork
            send(first_context, 20, number);
            begin
              idle(gap);
              send(second_context, 20, number);
            end
          join
          number++;
          idle($urandom_range(0, 3));
        end
      end
      $display("pairs from context %0d done", first_context);
    end

    // Check that every number passed once
    drain();
    for (int n = 500; n < number; n++) begin
      if (pass_count[20][n] != 1) fail($sformatf("number %0d passed %0d times", n, pass_count[20][n]));
    end
  endtask

  // Forced walker visits on an expired stream around each duplicate pair
  task automatic test_walker_pairs();
    int number;
    logic [31:0] rdata;
    bit error;
    number = 40000;
    configure(30, 1'b1, 16, 4);
    for (int offset = -2; offset <= 4; offset++) begin
      for (int gap = 0; gap <= 2; gap++) begin
        // Pass a number, then let the stream expire
        send(0, 30, number);
        number++;
        drain();
        step_ns = 4096;
        idle(2);
        step_ns = 3;

        // Send a duplicate pair around a walker visit
        fork
          begin
            if (offset > 0) idle(offset);
            send(1, 30, number);
          end
          begin
            idle(2 + gap);
            send(3, 30, number);
          end
          begin
            idle(offset + 2 > 0 ? offset + 2 : 0);
            csr_access(1'b1, 10'h004, 32'd30, rdata, error);
          end
        join

        // Check that the number passed once
        drain();
        if (pass_count[30][number] != 1) fail($sformatf("offset %0d gap %0d: number %0d passed %0d times", offset, gap, number, pass_count[30][number]));
        number++;
      end
      $display("walker offset %0d done", offset);
    end
  endtask

  // Table writes, table reads and state reads meeting requests on one stream
  task automatic test_register();
    logic [31:0] rdata;
    logic [127:0] table_data;
    bit error;
    int number;
    int pause_cycles;
    number = 7000;
    configure(40, 1'b1, 4, 0);
    for (int offset = 0; offset <= 6; offset++) begin
      // Write the table while frames of the stream are judged
      fork
        begin
          send(0, 40, number);
          send(2, 40, number);
          send(0, 40, number + 1);
        end
        begin
          idle(offset);
          configure(40, 1'b1, 4 + offset, 0);
        end
      join
      number += 2;

      // Read the state and the table while frames are judged
      fork
        begin
          send(1, 40, number);
          send(3, 40, number);
        end
        begin
          idle(offset);
          csr_access(1'b1, 10'h001, 32'd40, rdata, error);
          csr_access(1'b0, 10'h002, 32'd0, rdata, error);
        end
        begin
          idle(offset);
          table_access(1'b0, 40, '0, table_data, error);
        end
      join
      number += 2;
    end

    $display("refused accesses");
    table_access(1'b1, 40, 128'h0000_0000_0000_0000_0000_0000_0000_2101, table_data, error);
    if (!error) fail("history length 33 accepted");
    table_access(1'b1, 41, 128'h0, table_data, error);
    if (!error) fail("history length 0 accepted");
    table_access(1'b0, 300, '0, table_data, error);
    if (!error) fail("index 300 accepted");
    csr_access(1'b1, 10'h000, 32'd1, rdata, error);
    if (!error) fail("write to STATUS accepted");
    csr_access(1'b0, 10'h3FF, 32'd0, rdata, error);
    if (!error) fail("unmapped register read accepted");

    $display("commit pause");
    tables.pause_request = 1'b1;
    fork
      begin
        send(0, 40, number);
      end
      begin
        pause_cycles = 0;
        while (!tables.paused) begin
          idle(1);
          pause_cycles++;
        end
        if (pause_cycles > TABLE_LATENCY_LIMIT) fail("paused raised too late");
        configure(40, 1'b1, 32, 0);
        repeat (20) begin
          if (accepted != '0) fail("frame accepted while paused");
          idle(1);
        end
        tables.pause_request = 1'b0;
      end
    join
    drain();
  endtask

  // The model checker's counterexamples as directed tests
  task automatic test_murphi_cex();
    int number;
    logic [31:0] rdata;
    bit error;
    number = 9000;
    configure(50, 1'b1, 4, 3);

    $display("duplicate pair one and two clocks apart, no forwarding or compute-only forwarding");
    for (int gap = 1; gap <= 3; gap++) begin
      fork
        send(0, 50, number);
        begin
          idle(gap);
          send(2, 50, number);
        end
      join
      number++;
    end

    $display("walker reads an expired stream, a frame passes, the walker write lands");
    drain();
    step_ns = 4096;
    idle(1);
    step_ns = 3;
    fork
      csr_access(1'b1, 10'h004, 32'd50, rdata, error);
      begin
        idle(1);
        send(1, 50, number);
        send(3, 50, number);
      end
    join
    drain();
    if (pass_count[50][number] != 1) fail("walker counterexample: duplicate passed");
    for (int n = 9000; n < number; n++) begin
      if (pass_count[50][n] != 1) fail($sformatf("forwarding counterexample: number %0d passed %0d times", n, pass_count[50][n]));
    end
  endtask

  // Random traffic, register and table accesses and time jumps
  task automatic test_random_traffic(input int frames);
    int top[8];

    // Configure eight streams
    for (int s = 0; s < 8; s++) begin
      configure(60 + s, $urandom_range(0, 7) != 0, $urandom_range(1, 32), $urandom_range(0, 3) == 0 ? 0 : $urandom_range(2, 40));
      top[s] = $urandom_range(0, 65535);
    end

    // Send numbers near each stream's top on every context
    stat_ready_percent = 50;
    drivers_done = 0;
    fork
      for (int c = 0; c < NUM_RX_CONTEXTS; c++) begin
        fork
          automatic int context_index = c;
          for (int n = 0; n < frames; n++) begin
            int slot;
            int number;
            slot = $urandom_range(0, 7);
            if ($urandom_range(0, 3) == 0) top[slot] = (top[slot] + 1) & 32'hFFFF;
            number = (top[slot] - $urandom_range(0, 40) + $urandom_range(0, 3)) & 32'hFFFF;
            if ($urandom_range(0, 200) == 0) number = $urandom_range(0, 65535);
            send(context_index, 60 + slot, number, $urandom_range(0, 30) != 0);
            if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 6));
            if ($urandom_range(0, 300) == 0) begin
              step_ns = 1024;
              idle($urandom_range(1, 30));
              step_ns = 3;
            end
            if (n == frames - 1) drivers_done++;
          end
        join_none
      end

      // Access registers and tables meanwhile
      begin
        logic [31:0] rdata;
        logic [127:0] table_data;
        bit error;
        repeat (frames / 20) begin
          idle($urandom_range(5, 60));
          case ($urandom_range(0, 3))
            0: configure(60 + $urandom_range(0, 7), 1'b1, $urandom_range(1, 32), $urandom_range(0, 40));
            1: table_access(1'b0, 60 + $urandom_range(0, 7), '0, table_data, error);
            2: csr_access(1'b1, 10'h004, 32'(60 + $urandom_range(0, 7)), rdata, error);
            default: begin
              csr_access(1'b1, 10'h001, 32'(60 + $urandom_range(0, 7)), rdata, error);
              csr_access(1'b0, 10'h002, 32'd0, rdata, error);
            end
          endcase
        end
      end
    join

    wait (drivers_done == NUM_RX_CONTEXTS);
    stat_ready_percent = 80;
  endtask

  // Reset in mid-traffic, then accesses in the first clock after init
  task automatic test_reset_traffic();
    logic [31:0] rdata;
    bit error;
    configure(70, 1'b1, 8, 0);
    fork
      begin
        for (int n = 0; n < 200; n++) begin
          drive_valid[n % 4] = 1'b1;
          drive_stream[n % 4] = 8'd70;
          drive_sequence[n % 4] = 16'(n / 2);
          idle(1);
        end
      end
    join
    $display("reset in mid-traffic");
    apply_reset();
    fork
      send(0, 70, 5);
      begin
        csr_access(1'b0, 10'h000, 32'd0, rdata, error);
        if (error || rdata != 32'd1) fail("STATUS read in the first clock after init failed");
      end
    join
    configure(70, 1'b1, 8, 0);
    send(0, 70, 5);
    send(2, 70, 5);
    test_random_traffic(500);
  endtask

  // A register request held up while a pipeline read is in progress
  // The master raises the next request in the clock after its state read is taken, without waiting
  // for the answer, so only the unit's own one-at-a-time rule keeps the answers apart.
  task automatic test_register_overlap();
    logic [31:0] rdata;
    bit error;
    configure(40, 1'b1, 4, 0);
    send(0, 40, 500);
    send(2, 40, 501);
    drain();
    csr_access(1'b1, 10'h001, 32'd40, rdata, error);
    for (int round = 0; round < 4; round++) begin
      longint taken_at;
      longint second_taken;
      int answers;
      logic [31:0] answer_data[2];
      bit answer_error[2];
      logic [31:0] expected;

      // Issue the state read, then a STATUS read at once
      $display("overlap round %0d: state read of stream 40, then a %s read without waiting", round,
               (round % 2 == 0) ? "STATUS" : "second state");
      csr.req_valid = 1'b1;
      csr.req_write = 1'b0;
      csr.req_addr = 10'h002;
      csr.req_wdata = '0;
      do @(posedge clk); while (!csr.req_ready);
      taken_at = cycle;
      #1;
      csr.req_addr = (round % 2 == 0) ? 10'h000 : 10'h002;
      second_taken = -1;
      answers = 0;

      // Collect both answers and the clock the second request is taken
      while (answers < 2) begin
        @(posedge clk);
        if (csr.resp_valid) begin
          answer_data[answers] = csr.resp_rdata;
          answer_error[answers] = csr.resp_error;
          answers++;
        end
        if (second_taken < 0 && csr.req_valid && csr.req_ready) begin
          second_taken = cycle;
          if (answers == 0) fail($sformatf("second register request taken %0d clocks after the first, before its answer",
                                           cycle - taken_at));
        end
        #1;
        if (second_taken >= 0) csr.req_valid = 1'b0;
        if (cycle - taken_at > 100) begin
          fail("register answers missing");
          break;
        end
      end

      // Check the answers in request order
      if (answers == 2) begin
        if (expected_state.size() == 0) begin
          fail("state read without a model entry");
        end else begin
          expected = expected_state.pop_front();
          if (answer_error[0] || answer_data[0] !== expected) begin
            fail($sformatf("first answer %h error %0d, state model %h", answer_data[0], answer_error[0], expected));
          end
        end
        if (round % 2 == 0) begin
          if (answer_error[1] || answer_data[1] !== 32'h1) begin
            fail($sformatf("second answer %h error %0d, STATUS is 1", answer_data[1], answer_error[1]));
          end
        end else if (expected_state.size() == 0) begin
          fail("second state read without a model entry");
        end else begin
          expected = expected_state.pop_front();
          if (answer_error[1] || answer_data[1] !== expected) begin
            fail($sformatf("second answer %h error %0d, state model %h", answer_data[1], answer_error[1], expected));
          end
        end
      end
      csr.req_valid = 1'b0;
      idle(3);
    end
  endtask

  task automatic run_test(input string name);
    case (name)
      "basic": test_basic();
      "acceptance": test_acceptance();
      "wrap_outage": test_wrap_outage();
      "pairs": test_pairs();
      "walker_pairs": test_walker_pairs();
      "register": test_register();
      "register_overlap": test_register_overlap();
      "murphi_cex": test_murphi_cex();
      "random": test_random_traffic(3000);
      "reset_traffic": test_reset_traffic();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
