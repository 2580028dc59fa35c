// CAN ingress unit tests

  task automatic test_exact_ids();
    key_s keys[$];
    int slot_owner[int];
    key_s first_key;
    key_s second_key;
    key_s duplicate_key;

    b.progress("program exact rules with 11- and 29-bit IDs in every way");
    for (int rule = 0; rule < 48; rule++) begin
      key_s key;
      int index;
      key = b.random_key(rule % NUM_CAN);
      key.ide = rule % 2;
      key.id = key.ide ? 29'($urandom) : 29'($urandom_range(2047));
      index = b.place_exact(key.channel, key.ide, key.id,
                          make_action(1, rule, (rule % 3 == 0) ? 6'($urandom) : 6'd0, 0), rule % 4);
      if (index >= 0) begin
        keys.push_back(key);
      end
    end

    // One ID as a base and as an extended frame, two rules
    first_key = '{channel: 0, ide: 0, id: 29'h123};
    second_key = '{channel: 0, ide: 1, id: 29'h123};
    void'(b.place_exact(0, 0, 29'h123, make_action(1, 200, 0, 0)));
    void'(b.place_exact(0, 1, 29'h123, make_action(1, 201, 0, 0)));
    keys.push_back(first_key);
    keys.push_back(second_key);

    // Two keys on one way-0 slot, the second lands in way 1
    for (int attempt = 0; attempt < 5000; attempt++) begin
      bit [28:0] id;
      int slot;
      id = 29'($urandom);
      slot = way_slot(frame_key(1, 1, id), 0);
      if (slot_owner.exists(slot)) begin
        void'(b.place_exact(1, 1, 29'(slot_owner[slot]), make_action(1, 210, 0, 0), 0));
        void'(b.place_exact(1, 1, id, make_action(1, 211, 6'b000100, 0), 0));
        keys.push_back('{channel: 1, ide: 1, id: 29'(slot_owner[slot])});
        keys.push_back('{channel: 1, ide: 1, id: id});
        break;
      end
      slot_owner[slot] = int'(id);
    end

    // One key placed in ways 2 and 0, the lower way wins
    duplicate_key = '{channel: 2, ide: 1, id: 29'h0ABC_DEF0};
    b.stage(0, 2 * WAY_ENTRIES + way_slot(frame_key(2, 1, duplicate_key.id), 2),
            rule_entry(1, frame_key(2, 1, duplicate_key.id), '0, make_action(1, 220, 0, 0)));
    b.stage(0, way_slot(frame_key(2, 1, duplicate_key.id), 0),
            rule_entry(1, frame_key(2, 1, duplicate_key.id), '0, make_action(1, 221, 6'b000001, 0)));
    keys.push_back(duplicate_key);
    b.commit();

    b.progress("send three frames per rule and unmatched frames");
    for (int round = 0; round < 3; round++) begin
      foreach (keys[index]) begin
        b.send_frame(b.random_frame(keys[index].channel, keys[index].ide, keys[index].id));
      end
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        key_s key;
        key = b.random_key(channel);
        b.send_frame(b.random_frame(channel, key.ide, key.id));
      end
      b.wait_idle();
    end

    b.progress("read back every programmed entry");
    for (int index = 0; index < EXACT_ENTRIES; index++) begin
      if (b.model.exact_valid[index]) begin
        b.table_check(0, index);
      end
    end
  endtask

  task automatic test_exact_over_masked();
    bit [32:0] mask;
    b.progress("masked rule over 0x100-0x1FF on channel 1, exact rules inside it");
    mask = {3'b111, 1'b1, 18'd0, 11'h700};
    b.stage(1, 0, rule_entry(1, frame_key(1, 0, 29'h100), mask, make_action(1, 20, 0, 0)));
    void'(b.place_exact(1, 0, 29'h120, make_action(1, 21, 0, 0)));
    void'(b.place_exact(1, 0, 29'h150, make_action(1, 22, 6'b000001, 0)));
    b.commit();
    for (int round = 0; round < 4; round++) begin
      b.send_frame(b.random_frame(1, 0, 29'h120));
      b.send_frame(b.random_frame(1, 0, 29'h150));
      b.send_frame(b.random_frame(1, 0, 29'h100 + 29'($urandom_range(255))));
      b.send_frame(b.random_frame(1, 0, 29'h200 + 29'($urandom_range(255))));
      b.send_frame(b.random_frame(2, 0, 29'h120));
    end
    b.wait_idle();

    b.progress("remove one exact rule: its ID falls to the masked rule");
    for (int way = 0; way < 4; way++) begin
      int index;
      index = way * WAY_ENTRIES + way_slot(frame_key(1, 0, 29'h120), way);
      if (b.model.exact_valid[index] && b.model.exact_key[index] == frame_key(1, 0, 29'h120)) begin
        b.stage(0, index, rule_entry(0, frame_key(1, 0, 29'h120), '0, make_action(1, 21, 0, 0)));
      end
    end
    b.commit();
    for (int round = 0; round < 4; round++) begin
      b.send_frame(b.random_frame(1, 0, 29'h120));
      b.send_frame(b.random_frame(1, 0, 29'h150));
    end
    b.wait_idle();
    b.table_check(1, 0);
  endtask

  task automatic test_masked_priority();
    b.progress("overlapping masked rules, channel and IDE masks");
    b.stage(1, 2, rule_entry(1, {3'd0, 1'b1, 29'd0}, {3'b000, 1'b1, 29'd0}, make_action(1, 32, 0, 0)));
    b.stage(1, 3, rule_entry(1, {3'd5, 1'b0, 29'h1FFFF230}, {3'b000, 1'b0, 18'd0, 11'h7F0}, make_action(1, 33, 6'b100000, 0)));
    b.stage(1, 5, rule_entry(1, {3'd2, 1'b0, 29'h500}, {3'b110, 1'b1, 18'd0, 11'h700}, make_action(1, 45, 0, 0)));
    b.stage(1, 7, rule_entry(1, {3'd0, 1'b0, 29'h200}, {3'b000, 1'b0, 18'd0, 11'h700}, make_action(1, 37, 0, 0)));
    b.stage(1, 12, rule_entry(1, '0, '0, make_action(1, 42, 0, 0)));
    b.stage(1, 63, rule_entry(1, '0, '0, make_action(1, 63, 0, 0)));
    b.commit();
    for (int round = 0; round < 3; round++) begin
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        b.send_frame(b.random_frame(channel, 0, 29'h230 + 29'($urandom_range(15))));
        b.send_frame(b.random_frame(channel, 0, 29'h200 + 29'($urandom_range(255))));
        b.send_frame(b.random_frame(channel, 0, 29'h500 + 29'($urandom_range(255))));
        b.send_frame(b.random_frame(channel, 1, 29'($urandom)));
        b.send_frame(b.random_frame(channel, 0, 29'($urandom_range(2047))));
      end
      b.wait_idle();
    end

    b.progress("disable rules 3 and 2: the next rule in order takes their frames");
    b.stage(1, 3, rule_entry(0, '0, '0, make_action(1, 33, 0, 0)));
    b.stage(1, 2, rule_entry(0, '0, '0, make_action(1, 32, 0, 0)));
    b.commit();
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      b.send_frame(b.random_frame(channel, 0, 29'h230 + 29'($urandom_range(15))));
      b.send_frame(b.random_frame(channel, 1, 29'($urandom)));
    end
    b.wait_idle();
    for (int index = 0; index < MASKED_ENTRIES; index += 7) begin
      b.table_check(1, index);
    end
  endtask

  task automatic test_default_actions();
    b.progress("reset defaults drop every frame as no rule");
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      b.send_frame(b.random_frame(channel, 0, 29'($urandom_range(2047))));
      b.send_frame(b.random_frame(channel, 1, 29'($urandom)));
      b.table_check(3, channel);
    end
    b.wait_idle();

    b.progress("per-channel defaults, the own channel bit ignored");
    b.stage(3, 0, rule_entry(0, '0, '0, make_action(1, 60, 0, 0)));
    b.stage(3, 1, rule_entry(0, '0, '0, make_action(0, 0, 6'b001100, 0)));
    b.stage(3, 2, rule_entry(0, '0, '0, make_action(0, 0, 0, 0)));
    b.stage(3, 3, rule_entry(0, '0, '0, make_action(1, 61, 6'b011000, 0)));
    b.stage(3, 4, rule_entry(0, '0, '0, make_action(0, 0, 6'b010000, 0)));
    b.stage(3, 5, rule_entry(0, '0, '0, make_action(1, 62, 6'b000001, 0)));
    void'(b.place_exact(0, 0, 29'h77, make_action(0, 5, 6'b000001, 0)));
    b.commit();
    for (int round = 0; round < 4; round++) begin
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        b.send_frame(b.random_frame(channel, round % 2, 29'($urandom)));
      end
      b.send_frame(b.random_frame(0, 0, 29'h77));
    end
    b.wait_idle();
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      b.table_check(3, channel);
    end
  endtask

  task automatic test_local_forward();
    b.progress("every channel forwards to all others, with and without a stream");
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      void'(b.place_exact(channel, 1, 29'h1000 + 29'(channel), make_action(0, 0, 6'h3F, 0)));
      void'(b.place_exact(channel, 0, 29'h10 + 29'(channel), make_action(1, 70 + channel, 6'($urandom), 0)));
    end
    b.commit();
    for (int round = 0; round < 4; round++) begin
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        b.send_frame(b.random_frame(channel, 1, 29'h1000 + 29'(channel)));
        b.send_frame(b.random_frame(channel, 0, 29'h10 + 29'(channel)));
      end
      b.wait_idle();
    end
  endtask

  task automatic test_malformed();
    frame_s frame;

    b.progress("every channel defaults to a stream");
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      b.stage(3, channel, rule_entry(0, '0, '0, make_action(1, 1, 0, 0)));
    end
    b.commit();
    b.beat_gap_percent = 0;

    b.progress("each malformed kind, then a good frame on the same channel");
    for (int kind = 0; kind < 6; kind++) begin
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        b.send_malformed(channel, kind);
        b.send_frame(b.random_frame(channel, 1, 29'($urandom)));
      end
      b.wait_idle();
    end

    b.progress("a header beat with last set before its data");
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      beat_s beat;
      beat = '{first: 1'b1, last: 1'b1, data: '0, id: 29'h55, ide: 1'b0, fdf: 1'b1, brs: 1'b0, esi: 1'b0,
               dlc: 4'd12, timestamp: $urandom};
      b.queue_beats(channel, '{beat});
      b.send_frame(b.random_frame(channel, 0, 29'h56));
    end
    b.wait_idle();

    b.progress("classic frames with DLC above 8 carry 8 bytes, FD DLC 15 carries 64");
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      frame = b.random_frame(channel, 0, 29'h60);
      frame.fdf = 0;
      frame.brs = 0;
      frame.esi = 0;
      frame.dlc = 4'd9 + 4'($urandom_range(6));
      b.send_frame(frame);
      frame.fdf = 1;
      frame.dlc = 4'd15;
      b.send_frame(frame);
    end
    b.wait_idle();

    b.progress("a disabled channel stores and reports nothing");
    b.set_enable(6'b101111);
    b.send_frame(b.random_frame(4, 1, 29'h99));
    b.send_malformed(4, 3);
    b.send_malformed(4, 0);
    b.send_frame(b.random_frame(4, 1, 29'h9A));
    b.send_frame(b.random_frame(3, 1, 29'h9B));
    b.wait_idle();
    b.set_enable(6'b111111);
    b.send_frame(b.random_frame(4, 1, 29'h9C));
    b.wait_idle();
  endtask

  task automatic test_policer();
    frame_s frame;

    b.progress("profiles: 1 B/us with 100-byte burst, 0.25 B/us with 200-byte burst");
    b.stage(2, 1, profile_entry(0, 24'h01_0000, 16'd100));
    b.stage(2, 2, profile_entry(0, 24'h00_4000, 16'd200));
    void'(b.place_exact(0, 0, 29'h10, make_action(1, 5, 0, 1)));
    void'(b.place_exact(0, 0, 29'h11, make_action(1, 6, 6'b000010, 1)));
    b.stage(1, 4, rule_entry(1, {3'd2, 1'b0, 29'd0}, {3'b111, 1'b0, 29'd0}, make_action(1, 7, 0, 2)));
    b.stage(3, 3, rule_entry(0, '0, '0, make_action(1, 8, 0, 2)));
    b.commit();
    b.beat_gap_percent = 0;

    b.progress("a burst of 20-byte records empties the bucket");
    for (int round = 0; round < 8; round++) begin
      frame = b.random_frame(0, 0, 29'h10);
      frame.fdf = 0;
      frame.dlc = 4'd8;
      b.send_frame(frame);
    end
    for (int round = 0; round < 4; round++) begin
      b.send_frame(b.random_frame(0, 0, 29'h11));
      b.send_frame(b.random_frame(2, 1, 29'($urandom)));
      b.send_frame(b.random_frame(3, 1, 29'($urandom)));
    end
    b.wait_idle();

    b.progress("refill for 30 us, then more frames");
    repeat (10000) @(negedge clk);
    for (int round = 0; round < 6; round++) begin
      frame = b.random_frame(0, 0, 29'h10);
      frame.fdf = 0;
      frame.dlc = 4'd8;
      b.send_frame(frame);
      b.send_frame(b.random_frame(2, 0, 29'($urandom_range(2047))));
      repeat ($urandom_range(3000)) @(negedge clk);
    end
    b.wait_idle();

    b.progress("after 200 us idle the bucket holds its burst, not more");
    repeat (70000) @(negedge clk);
    for (int round = 0; round < 8; round++) begin
      frame = b.random_frame(0, 0, 29'h10);
      frame.fdf = 0;
      frame.dlc = 4'd8;
      b.send_frame(frame);
    end
    b.wait_idle();

    b.progress("frames queued behind a commit pause hit one bucket back to back");
    b.pacing = 0;
    repeat (20000) @(negedge clk);
    fork
      b.commit(400);
      begin
        repeat (10) @(negedge clk);
        for (int round = 0; round < 4; round++) begin
          frame = b.random_frame(0, 0, 29'h10);
          frame.fdf = 0;
          frame.dlc = 4'd2;
          b.send_frame(frame);
        end
      end
    join
    b.wait_idle();
    b.pacing = 1;

    if (b.frames_accepted == b.frames_handed) begin
      b.report_error("no frame was policed");
    end
  endtask

  task automatic test_walker_refresh();
    frame_s frame;

    b.progress("a quarter millisecond per clock: 32-bit times wrap every 17,000 clocks");
    b.time_step_ns = 250000;
    b.stage(2, 1, profile_entry(0, 24'd16, 16'd100));
    void'(b.place_exact(0, 0, 29'h20, make_action(1, 3, 0, 1)));
    b.commit();
    b.beat_gap_percent = 0;

    for (int phase = 0; phase < 3; phase++) begin
      b.progress($sformatf("burst %0d", phase));
      for (int round = 0; round < 7; round++) begin
        frame = b.random_frame(0, 0, 29'h20);
        frame.fdf = 0;
        frame.dlc = 4'd8;
        b.send_frame(frame);
      end
      b.wait_idle();
      // Three seconds read as a negative 32-bit difference, ten seconds as a wrapped positive one
      b.progress("idle");
      repeat ((phase == 0) ? 12000 : (phase == 1) ? 40000 : 1200) @(negedge clk);
    end
  endtask

  task automatic test_no_buffer();
    frame_s frame;
    int freed_before;

    b.progress("stream 9 and local channel 2 refuse every cell");
    void'(b.place_exact(0, 0, 29'h30, make_action(1, 9, 6'b001100, 0)));
    void'(b.place_exact(1, 0, 29'h31, make_action(1, 10, 6'b000001, 0)));
    b.commit();
    b.refuse_account[9] = 1;
    b.refuse_account[ACCOUNT_LOCAL_FWD_BASE + 2] = 1;
    for (int round = 0; round < 4; round++) begin
      b.send_frame(b.random_frame(0, 0, 29'h30));
      b.send_frame(b.random_frame(1, 0, 29'h31));
    end
    b.wait_idle();
    if (b.copy_drops_seen != 16) begin
      b.report_error($sformatf("%0d copy drop events, expected 16", b.copy_drops_seen));
    end

    b.progress("the second cell of a three-cell copy is refused, the taken cells are freed");
    b.refuse_account[9] = 0;
    b.refuse_account[ACCOUNT_LOCAL_FWD_BASE + 2] = 0;
    b.alloc_ready_percent = 100;
    b.wait_idle();
    freed_before = b.cells_freed;
    b.refuse_nth = b.alloc_counter + 2;
    frame = b.random_frame(1, 0, 29'h31);
    frame.fdf = 1;
    frame.dlc = 4'd15;
    b.send_frame(frame);
    b.wait_idle();
    if (b.cells_freed - freed_before != 2) begin
      b.report_error($sformatf("%0d cells freed after a refusal, expected 2", b.cells_freed - freed_before));
    end
    if (b.copy_drops_seen != 18) begin
      b.report_error($sformatf("%0d copy drop events, expected 18", b.copy_drops_seen));
    end
  endtask

  task automatic test_congested();
    int congested;
    int drops_before;
    bit [31:0] status;
    bit error;
    b.progress("best-effort lane blocked: the pending list fills, later local copies are congested");
    void'(b.place_exact(0, 0, 29'h40, make_action(1, 11, 6'b000010, 0)));
    for (int channel = 1; channel < NUM_CAN; channel++) begin
      b.stage(3, channel, rule_entry(0, '0, '0, make_action(1, 12, 0, 0)));
    end
    b.commit();
    b.fabric_block[LANE_BE] = 1;
    for (int round = 0; round < 10; round++) begin
      b.send_frame(b.random_frame(0, 0, 29'h40));
    end
    repeat (5000) @(negedge clk);
    congested = 0;
    foreach (b.copy_drop_events[key]) begin
      if (key == b.stat_key(STAT_SET_CHANNEL, 0, DROP_CONGESTED)) begin
        congested = b.copy_drop_events[key];
      end
    end
    if (congested != 6 || b.copy_drops_seen != 12) begin
      b.report_error($sformatf("%0d congested copies and %0d copy drop events, expected 6 and 12", congested,
                             b.copy_drops_seen));
    end
    if (b.expected_packets[b.packet_key(LANE_S, 0, 0)].size() != 0) begin
      b.report_error("stream copies held up by the blocked best-effort lane");
    end

    b.progress("unblock: the four pending copies leave");
    b.fabric_block[LANE_BE] = 0;
    repeat (2000) @(negedge clk);
    if (b.expected_packets[b.packet_key(LANE_BE, 1, 0)].size() != 6) begin
      b.report_error($sformatf("%0d local copies still expected, expected 6",
                             b.expected_packets[b.packet_key(LANE_BE, 1, 0)].size()));
    end
    b.flush_expected_packets();
    b.wait_idle();

    b.progress("scheduled lane blocked: stream copies wait in their list, nothing is dropped");
    drops_before = b.copy_drops_seen;
    b.fabric_block[LANE_S] = 1;
    for (int round = 0; round < 3; round++) begin
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        b.send_frame(b.random_frame(channel, 0, (channel == 0) ? 29'h40 : 29'h41));
      end
    end
    repeat (3000) @(negedge clk);
    b.csr_access(0, 1, 0, status, error);
    if (status[10:8] != 3'd4) begin
      b.report_error($sformatf("%0d scheduled packets pending with the lane blocked, expected 4", status[10:8]));
    end
    b.fabric_block[LANE_S] = 0;
    b.wait_idle();
    if (b.copy_drops_seen != drops_before) begin
      b.report_error("copies dropped while the scheduled lane was blocked");
    end
  endtask

  task automatic test_commit_pause();
    b.progress("rules for group 0 of every channel");
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      for (int rule = 0; rule < 4; rule++) begin
        key_s key;
        key = '{channel: channel, ide: rule % 2, id: 29'h100 + 29'(rule)};
        void'(b.place_exact(channel, key.ide, key.id, make_action(1, channel * 8 + rule, 6'($urandom) & 6'b010101, 0)));
        b.traffic_keys[channel].push_back(key);
      end
    end
    b.commit();

    b.traffic_malformed_percent = 0;
    fork
      b.run_traffic(900, 60);
      begin
        for (int group = 1; group <= 6; group++) begin
          key_s added[$];
          repeat ($urandom_range(400, 1200)) @(negedge clk);
          for (int channel = 0; channel < NUM_CAN; channel++) begin
            key_s key;
            key = '{channel: channel, ide: 1, id: 29'h4000 * 29'(group) + 29'(channel)};
            void'(b.place_exact(channel, 1, key.id, make_action(1, 100 + group, 6'($urandom), 0)));
            added.push_back(key);
          end
          b.stage(3, group % NUM_CAN, rule_entry(0, '0, '0, make_action(0, 0, 0, 0)));

          b.progress($sformatf("commit %0d under traffic", group));
          b.commit($urandom_range(20, 120));
          foreach (added[index]) begin
            b.traffic_keys[added[index].channel].push_back(added[index]);
          end
        end
      end
    join
    b.wait_idle();
  endtask

  task automatic test_intake_overflow();
    frame_s frame;

    b.progress("every channel defaults to a stream");
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      b.stage(3, channel, rule_entry(0, '0, '0, make_action(1, 1, 0, 0)));
    end
    b.commit();
    b.beat_gap_percent = 0;

    b.progress("hold a commit pause and hand over more than the intake holds");
    b.pacing = 0;
    fork
      b.commit(3000);
      begin
        repeat (20) @(negedge clk);

        // Freeze the model during the pause
        b.freeze_model = 1;
        for (int channel = 0; channel < NUM_CAN; channel++) begin
          b.frozen_headers[channel] = 0;
          b.frozen_words[channel] = 0;
        end

        // Send short classic frames
        for (int round = 0; round < 6; round++) begin
          frame = b.random_frame(0, 0, 29'h1);
          frame.dlc = 0;
          b.send_frame(frame);
        end

        // Send long FD frames
        for (int round = 0; round < 3; round++) begin
          frame = b.random_frame(1, 1, 29'h2);
          frame.fdf = 1;
          frame.dlc = 4'd15;
          b.send_frame(frame);
        end

        // Send one payload at several lengths
        foreach (frame.data[index]) begin
          frame.data[index] = 8'($urandom);
        end
        frame = b.random_frame(2, 1, 29'h3);
        frame.fdf = 1;
        frame.dlc = 4'd15;
        b.send_frame(frame);
        frame.dlc = 4'd13;
        b.send_frame(frame);
        frame.dlc = 4'd12;
        b.send_frame(frame);
        frame.dlc = 4'd8;
        frame.fdf = 0;
        b.send_frame(frame);
        frame.dlc = 4'd0;
        b.send_frame(frame);

        // Fill the last channel
        for (int round = 0; round < 3; round++) begin
          frame = b.random_frame(3, 0, 29'h4);
          frame.fdf = 1;
          frame.dlc = 4'd14;
          b.send_frame(frame);
        end

        // Wait for the handover, then release the model
        while (b.tx_queue[0].size() + b.tx_queue[1].size() + b.tx_queue[2].size() + b.tx_queue[3].size() > 0) begin
          @(negedge clk);
        end
        b.freeze_model = 0;
        b.progress("frames handed over during the pause");
      end
    join
    b.wait_idle();
  endtask

  task automatic test_intake_latency();
    frame_s frame;
    longint pause_wait;
    b.progress("six channels, every frame a stream copy and five local copies");
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      void'(b.place_exact(channel, 1, 29'h7FF, make_action(1, channel, 6'h3F, 0)));
    end
    b.commit();
    b.alloc_ready_percent = 100;
    b.write_ready_percent = 100;
    b.free_ready_percent = 100;
    b.fabric_ready_percent = '{100, 100};
    b.stat_ready_percent = 100;
    b.alloc_latency_min = BUFFER_ALLOC_LATENCY;
    b.alloc_latency_max = BUFFER_ALLOC_LATENCY;
    b.beat_gap_percent = 0;
    b.max_intake_clocks = 0;

    b.progress("all six last beats in one clock, during a commit pause of 100 clocks after them");
    fork
      b.commit(117);
      begin
        repeat (2) @(negedge clk);
        for (int channel = 0; channel < NUM_CAN; channel++) begin
          frame = b.random_frame(channel, 1, 29'h7FF);
          frame.fdf = 1;
          frame.dlc = 4'd15;
          b.send_frame(frame);
        end
      end
    join
    b.wait_idle();
    // The unit sees pause_request fall one clock after the testbench lowers it
    pause_wait = longint'(b.pause_release_cycle) - longint'(b.last_complete_cycle) + 1;
    $display("[%0d] %s: %0d clocks, of which %0d in the commit pause", b.cycle, b.test_name, b.max_intake_clocks, pause_wait);
    if (b.max_intake_clocks > pause_wait + INTAKE_BOUND_CLOCKS) begin
      b.report_error($sformatf("intake time %0d clocks over the stated bound of %0d", b.max_intake_clocks,
                             pause_wait + INTAKE_BOUND_CLOCKS));
    end
  endtask

  task automatic test_reset_resync();
    bit [127:0] rdata;
    bit error;
    longint unsigned init_cycle;
    frame_s first_frame;

    b.progress("defaults to a stream, traffic on every channel");
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      b.stage(3, channel, rule_entry(0, '0, '0, make_action(1, 2, 6'b000001, 0)));
      b.traffic_keys[channel].push_back(b.random_key(channel));
    end
    b.commit();
    b.beat_gap_percent = 0;
    for (int round = 0; round < 3; round++) begin
      for (int channel = 0; channel < 5; channel++) begin
        frame_s frame;
        frame = b.random_frame(channel, 1, 29'($urandom));
        frame.fdf = 1;
        frame.dlc = 4'd15;
        b.send_frame(frame);
      end
    end

    b.progress("reset while channel 0 is in the middle of a frame");
    while (!(b.tx_queue[0].size() > 0 && !b.tx_queue[0][0].first && b.tx_queue[0].size() < 40)) begin
      @(negedge clk);
    end
    b.apply_reset(RESET_CLOCKS);

    // Queue a frame and a table read for the first clock after the sweep
    first_frame = b.random_frame(5, 0, 29'h321);
    first_frame.dlc = 4'd0;
    b.send_frame(first_frame);
    fork
      begin
        b.table_access(0, 3, 5, '0, rdata, error);
        if (b.cycle - init_cycle > 12) begin
          b.report_error($sformatf("table read after the sweep took %0d clocks", b.cycle - init_cycle));
        end
      end
      begin
        b.wait_init();
        init_cycle = b.cycle;
        fork
          b.csr_expect(0, 1, 0, 32'h1, 0);
          begin
            repeat (2) @(negedge clk);
            if (b.accept_cycle[5] != init_cycle + 1) begin
              b.report_error($sformatf("header-only frame taken in clock %0d, the sweep ended in %0d",
                                       b.accept_cycle[5], init_cycle));
            end
          end
        join
      end
    join

    // Check the table read
    if (error || rdata != '0) begin
      b.report_error($sformatf("default entry after reset reads %h error %0d", rdata, error));
    end
    b.wait_idle();

    b.progress("channels resynchronized: program again and run traffic");
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      b.stage(3, channel, rule_entry(0, '0, '0, make_action(1, 3, 6'b100000, 0)));
    end
    b.commit();
    b.beat_gap_percent = 20;
    b.traffic_malformed_percent = 0;
    b.run_traffic(200, 30);
    b.wait_idle();
  endtask

  // One-clock reset just as a commit pause ends, with a frame waiting on every channel
  // The frames enter the rule pipeline one per clock around the reset, so a frame is in every stage
  // when the reset comes. Nothing of them may come out after it, and the unit must classify
  // normally once the sweep is done.
  task automatic test_reset_after_pause();
    for (int attempt = 0; attempt < 6; attempt++) begin
      b.progress($sformatf("frames held by a commit pause, one-clock reset %0d clocks after the pause ends",
                           attempt));
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        b.stage(3, channel, rule_entry(0, '0, '0, make_action(1, 5, 6'b000000, 0)));
      end
      b.commit();

      // Hold frames on every channel behind a pause
      @(negedge clk);
      tables.pause_request <= 1'b1;
      do @(posedge clk); while (!tables.paused);
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        frame_s frame;
        frame = b.random_frame(channel, 0, 29'h120 + 29'(channel));
        frame.fdf = 0;
        frame.dlc = 4'd2;
        b.send_frame(frame);
      end
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        while (b.tx_queue[channel].size() > 0 || b.driving[channel]) @(negedge clk);
      end
      repeat (20) @(negedge clk);

      // End the pause and reset
      tables.pause_request <= 1'b0;
      repeat (attempt) @(negedge clk);
      b.apply_reset(1);
      b.wait_init();
    end

    b.progress("defaults again, then traffic after the last reset");
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      b.stage(3, channel, rule_entry(0, '0, '0, make_action(1, 6, 6'b000000, 0)));
      b.traffic_keys[channel].delete();
      b.traffic_keys[channel].push_back(b.random_key(channel));
    end
    b.commit();
    b.beat_gap_percent = 0;
    b.traffic_malformed_percent = 0;
    b.run_traffic(120, 20);
    b.wait_idle();
  endtask

  task automatic test_table_access();
    bit [127:0] rdata;
    bit error;
    int bad_index[4] = '{2048, 64, 64, 6};

    b.progress("registers");
    b.csr_expect(0, 0, 0, 32'h3F, 0);
    b.csr_expect(1, 0, 32'hFFFF_FF15, 0, 0);
    b.csr_expect(0, 0, 0, 32'h15, 0);
    b.csr_expect(1, 0, 32'h3F, 0, 0);
    b.csr_expect(0, 1, 0, 32'h1, 0);
    b.csr_expect(1, 1, 0, 0, 1);
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      b.csr_expect(0, 2 + channel, 0, 0, 0);
      b.csr_expect(1, 2 + channel, 0, 0, 1);
    end
    b.csr_expect(0, 8, 0, 0, 1);
    b.csr_expect(0, 10'h3FF, 0, 0, 1);

    b.progress("entries written with every bit set read back their fields only");
    b.stage(0, 0, '1);
    b.stage(0, 2047, '1);
    b.stage(1, 0, '1);
    b.stage(1, 63, '1);
    b.stage(2, 0, profile_entry(0, 24'hABCDEF, 16'h1234));
    b.stage(2, 63, '1);
    b.stage(3, 0, '1);
    b.stage(3, 5, '1);
    b.commit();
    b.table_check(0, 0);
    b.table_check(0, 2047);
    b.table_check(1, 0);
    b.table_check(1, 63);
    b.table_check(2, 0);
    b.table_check(2, 63);
    b.table_check(2, 1);
    b.table_check(3, 0);
    b.table_check(3, 5);
    b.table_check(0, 1000);

    b.progress("out-of-range indexes and foreign tables are refused");
    for (int table_id = 0; table_id < 4; table_id++) begin
      b.table_access(0, table_id, bad_index[table_id], '0, rdata, error);
      if (!error) begin
        b.report_error($sformatf("read of table %0d entry %0d not refused", table_id, bad_index[table_id]));
      end
      b.table_access(1, table_id, bad_index[table_id], '1, rdata, error);
      if (!error) begin
        b.report_error($sformatf("write of table %0d entry %0d not refused", table_id, bad_index[table_id]));
      end
    end
    b.table_access(0, TABLE_ACCOUNT, 0, '0, rdata, error);
    if (!error) begin
      b.report_error("read of a foreign table not refused");
    end

    b.progress("reads under traffic");
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      b.stage(3, channel, rule_entry(0, '0, '0, make_action(1, 4, 0, 0)));
      b.traffic_keys[channel].push_back(b.random_key(channel));
    end
    b.commit();
    b.traffic_malformed_percent = 0;
    fork
      b.run_traffic(150, 10);
      begin
        for (int round = 0; round < 40; round++) begin
          b.table_check($urandom_range(3), $urandom_range(5));
          // Rewrite a default with its own content outside a commit
          if (round % 4 == 0) begin
            int channel;
            channel = $urandom_range(5);
            b.table_access(1, 3, channel, b.model.read(3, channel), rdata, error);
            if (error) begin
              b.report_error("default write outside a commit refused");
            end
          end
        end
      end
    join
    b.wait_idle();
  endtask

  // Random rules and traffic on every channel
  task automatic test_random(int refuse);
    b.progress("random profiles, exact, masked and default rules");

    // Stage the policer profiles
    for (int profile = 1; profile < 8; profile++) begin
      b.stage(2, profile, profile_entry(0, 24'($urandom_range(32'h00_2000, 32'h04_0000)), 16'($urandom_range(40, 600))));
    end

    // Stage a default rule per channel
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      action_s action;
      action = make_action($urandom_range(99) < 60, $urandom_range(255), 6'($urandom) & 6'($urandom),
                           $urandom_range(99) < 30 ? $urandom_range(1, 7) : 0);
      b.stage(3, channel, rule_entry(0, '0, '0, action));
    end

    // Place the exact rules
    for (int rule = 0; rule < 72; rule++) begin
      key_s key;
      action_s action;
      key = b.random_key(rule % NUM_CAN);
      action = make_action($urandom_range(99) < 80, $urandom_range(255),
                           $urandom_range(99) < 40 ? 6'($urandom) : 6'd0,
                           $urandom_range(99) < 30 ? $urandom_range(1, 7) : 0);
      if (b.place_exact(key.channel, key.ide, key.id, action, $urandom_range(3)) >= 0) begin
        b.traffic_keys[key.channel].push_back(key);
      end
    end

    // Stage the masked rules with keys that match them
    for (int rule = 0; rule < 10; rule++) begin
      int index;
      bit single;
      bit [32:0] value;
      bit [32:0] mask;
      action_s action;
      index = $urandom_range(63);
      single = rule % 2;
      value = {3'($urandom_range(5)), 1'($urandom), 29'($urandom)};
      mask = {single ? 3'b111 : 3'b100, 1'b1, 29'($urandom) & 29'h1FFF_FC00};
      if (!value[29]) begin
        mask[28:11] = '0;
      end
      action = make_action(1, $urandom_range(255), 6'($urandom) & 6'($urandom), single ? $urandom_range(0, 7) : 0);
      b.stage(1, index, rule_entry(1, value, mask, action));
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        if (((3'(channel) ^ value[32:30]) & mask[32:30]) == 0) begin
          for (int variant = 0; variant < 3; variant++) begin
            key_s key;
            key.channel = channel;
            key.ide = value[29];
            key.id = (value[28:0] & mask[28:0]) | (29'($urandom) & ~mask[28:0]);
            if (!key.ide) begin
              key.id[28:11] = '0;
            end
            b.traffic_keys[channel].push_back(key);
          end
        end
      end
    end

    // Add keys that match no rule
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      for (int variant = 0; variant < 4; variant++) begin
        b.traffic_keys[channel].push_back(b.random_key(channel));
      end
    end

    b.commit();

    b.refuse_percent = refuse;
    b.traffic_malformed_percent = 3;
    b.watchdog_limit = 900000;
    fork
      b.run_traffic(6000, 40);
      begin
        while (b.traffic_sent < 6000) begin
          repeat ($urandom_range(200, 2000)) @(negedge clk);
          b.table_check($urandom_range(3), $urandom_range(5));
          if ($urandom_range(3) == 0) begin
            b.linear64 += ($urandom_range(1) ? 64'd1_000_000_000 : -64'd700_000_000);
          end
        end
      end
    join
    b.wait_idle();
  endtask
