// Schedule model and time base

  // Time base model
  longint model_now;
  longint pending_step;
  bit step_request;

  always @(posedge clk) begin
    time_bus.step_valid <= 1'b0;
    if (step_request) begin
      step_request = 1'b0;
      time_bus.linear_ns <= time_bus.linear_ns + 64'(INCREMENT_NS) + 64'(pending_step);
      time_bus.step_valid <= 1'b1;
      time_bus.step_offset <= 64'(pending_step);
    end else begin
      time_bus.linear_ns <= time_bus.linear_ns + 64'(INCREMENT_NS);
    end
  end

  assign time_bus.monotonic_ns = time_bus.linear_ns[31:0];
  assign time_bus.fraction = '0;
  assign time_bus.seconds = '0;
  assign time_bus.nanos = '0;

  // Admin bank contents as written, and the schedules that took effect
  typedef struct {
    int unsigned interval;
    logic [7:0] gates;
    gate_op_e op;
  } gate_entry_t;

  typedef struct {
    longint start;
    longint cycle_time;
    int count;
    longint hold_advance;
    longint release_advance;
    gate_entry_t entries[256];
  } era_t;

  gate_entry_t bank_model[2][256];
  int bank_count[2];
  int admin_bank_model;
  longint admin_cycle_model;
  longint admin_base_model;
  longint admin_hold_model;
  longint admin_release_model;
  longint lead_model;
  era_t eras[$];

  // Era kept in force back to before its start by a restart, or -1
  int restart_era;
  bit restart_hold;

  // Held entry after a short backward step
  bit override_valid;
  longint override_end;
  logic [7:0] override_gates;

  typedef struct {
    bit gated;
    int era;
    int index;
    longint start;
    longint finish;
    logic [7:0] gates;
    gate_op_e op;
  } position_t;

  function automatic longint floor_div(longint value, longint divisor);
    longint quotient;
    quotient = value / divisor;
    if (value % divisor != 0 && value < 0) begin
      quotient = quotient - 1;
    end
    return quotient;
  endfunction

  // Adjusted base time of a change armed at arm_time
  function automatic longint adjusted_base(longint arm_time, longint base, longint cycle_time, longint lead);
    longint target;
    longint remainder;
    target = arm_time + lead + CHANGE_MARGIN_NS;
    if (base >= target) begin
      return base;
    end
    remainder = (target - base) % cycle_time;
    return (remainder == 0) ? target : target + cycle_time - remainder;
  endfunction

  // Entry in force at time t under the eras, with the entry's start and end
  function automatic position_t position_at(longint t);
    position_t position;
    int era_index;
    longint cycle_start;
    longint offset;
    longint entry_begin;
    longint entry_end;
    era_index = -1;
    for (int index = 0; index < eras.size(); index++) begin
      if (eras[index].start <= t) begin
        era_index = index;
      end
    end
    if (era_index < restart_era) begin
      era_index = restart_era;
    end
    position.gated = era_index >= 0;
    position.era = era_index;
    position.index = -1;
    position.gates = 8'hFF;
    position.op = GATE_OP_SET;
    position.start = (era_index >= 0) ? eras[era_index].start : 0;
    position.finish = (eras.size() > era_index + 1) ? eras[era_index+1].start : 64'h7FFF_FFFF_FFFF_FFFF;
    if (era_index < 0) begin
      return position;
    end
    cycle_start = eras[era_index].start + floor_div(t - eras[era_index].start, eras[era_index].cycle_time) * eras[era_index].cycle_time;
    offset = t - cycle_start;
    entry_begin = 0;
    for (int entry = 0; entry < eras[era_index].count; entry++) begin
      if (entry == eras[era_index].count - 1) begin
        entry_end = eras[era_index].cycle_time;
      end else begin
        entry_end = entry_begin + longint'(eras[era_index].entries[entry].interval);
        if (entry_end > eras[era_index].cycle_time) begin
          entry_end = eras[era_index].cycle_time;
        end
      end
      if (offset < entry_end && entry_end > entry_begin) begin
        position.index = entry;
        position.start = cycle_start + entry_begin;
        if (cycle_start + entry_end < position.finish) begin
          position.finish = cycle_start + entry_end;
        end
        position.gates = eras[era_index].entries[entry].gates;
        position.op = eras[era_index].entries[entry].op;
        break;
      end
      entry_begin = entry_end;
    end
    return position;
  endfunction

  // Longest time a class is open over at most eight consecutive entries of an era, cyclically
  localparam int RUN_ENTRIES = 8;
  localparam longint WINDOW_MARGIN_NS = 64;

  function automatic longint era_window(int era_index, int tc);
    longint lengths[$];
    logic [7:0] gates[$];
    longint entry_begin;
    longint entry_end;
    longint longest;
    longint sum;
    int count;
    count = eras[era_index].count;
    entry_begin = 0;
    for (int entry = 0; entry < count; entry++) begin
      if (entry == count - 1) begin
        entry_end = eras[era_index].cycle_time;
      end else begin
        entry_end = entry_begin + longint'(eras[era_index].entries[entry].interval);
        if (entry_end > eras[era_index].cycle_time) begin
          entry_end = eras[era_index].cycle_time;
        end
      end
      if (entry_end > entry_begin) begin
        lengths.push_back(entry_end - entry_begin);
        gates.push_back(eras[era_index].entries[entry].gates);
      end
      if (entry_end == eras[era_index].cycle_time) begin
        break;
      end
      entry_begin = entry_end;
    end
    longest = 0;
    for (int first = 0; first < lengths.size(); first++) begin
      sum = 0;
      for (int offset = 0; offset < RUN_ENTRIES; offset++) begin
        int index;
        index = (first + offset) % lengths.size();
        if (!gates[index][tc]) begin
          break;
        end
        sum += lengths[index];
      end
      if (sum > longest) begin
        longest = sum;
      end
    end
    return longest;
  endfunction

  // Head-drop wire time limit per class, or -1 when no frame is dropped
  longint era_window_cache[int][8];

  function automatic longint window_limit_at(longint t, int tc);
    int era_index;
    longint window;
    era_index = -1;
    for (int index = 0; index < eras.size(); index++) begin
      if (eras[index].start <= t) begin
        era_index = index;
      end
    end
    if (era_index < restart_era) begin
      era_index = restart_era;
    end
    if (era_index < 0) begin
      return -1;
    end
    if (!era_window_cache.exists(era_index)) begin
      for (int tc_index = 0; tc_index < 8; tc_index++) begin
        era_window_cache[era_index][tc_index] = era_window(era_index, tc_index);
      end
    end
    window = era_window_cache[era_index][tc];
    if (window == 0) begin
      return -1;
    end
    return (window > WINDOW_MARGIN_NS) ? window - WINDOW_MARGIN_NS : 0;
  endfunction

  // Mark queued frames that the list in force will drop at the head, once and for good
  always @(posedge clk) begin
    if (rst_n && eras.size() != 0 && time_bus.linear_ns[7:0] < 8'(INCREMENT_NS)) begin
      foreach (frames[id]) begin
        if (frames[id].queued && !frames[id].sent && !frames[id].window_doomed
            && window_limit_at(longint'(time_bus.linear_ns), frames[id].tc) >= 0
            && longint'(frames[id].length + 24) * byte_time_model
               > window_limit_at(longint'(time_bus.linear_ns), frames[id].tc)) begin
          frames[id].window_doomed = 1'b1;
        end
      end
    end
  end

  function automatic logic [7:0] model_gates(longint t);
    position_t position;
    if (override_valid && t < override_end) begin
      return override_gates;
    end
    position = position_at(t);
    return position.gates;
  endfunction

  // First time at or after t at which the class's gate is closed
  function automatic longint model_close(longint t, int tc);
    position_t position;
    longint probe;
    probe = t;
    if (override_valid && t < override_end) begin
      if (!override_gates[tc]) begin
        return t;
      end
      probe = override_end;
    end
    for (int step = 0; step < 4000; step++) begin
      position = position_at(probe);
      if (!position.gates[tc]) begin
        return probe;
      end
      if (position.finish == 64'h7FFF_FFFF_FFFF_FFFF) begin
        return position.finish;
      end
      probe = position.finish;
    end
    return probe;
  endfunction

  // Expected hold request at time t, from the latest event due or else the entry in force. Events
  // of the seven entries after the entry in force are seen, as the chapter states.
  localparam int HOLD_LOOKAHEAD = 7;

  bit model_hold_level;
  position_t model_position;

  function automatic bit model_hold(longint t);
    position_t next;
    bit level;
    longint probe;
    level = model_hold_level;
    probe = model_position.finish;
    for (int ahead = 0; ahead < HOLD_LOOKAHEAD; ahead++) begin
      if (probe == 64'h7FFF_FFFF_FFFF_FFFF) begin
        break;
      end
      next = position_at(probe);
      if (next.op == GATE_OP_SET_HOLD && t >= next.start - eras[next.era].hold_advance) begin
        level = 1'b1;
      end else if (next.op == GATE_OP_SET_RELEASE && t >= next.start - eras[next.era].release_advance) begin
        level = 1'b0;
      end
      probe = next.finish;
    end
    return level;
  endfunction

  // Hold level after a restart, from the last event of a cycle of the list and then the events
  // of the restarted cycle up to the entry in force
  function automatic bit restart_level(position_t position, bit level);
    longint entry_begin;
    longint entry_end;
    longint cycle_time;
    int count;
    if (!position.gated) begin
      return 1'b0;
    end
    cycle_time = eras[position.era].cycle_time;
    count = eras[position.era].count;
    for (int pass = 0; pass < 2; pass++) begin
      entry_begin = 0;
      for (int entry = 0; entry < count; entry++) begin
        if (pass == 1 && entry > position.index) begin
          break;
        end
        if (entry == count - 1) begin
          entry_end = cycle_time;
        end else begin
          entry_end = entry_begin + longint'(eras[position.era].entries[entry].interval);
          if (entry_end > cycle_time) begin
            entry_end = cycle_time;
          end
        end
        if (entry_end > entry_begin) begin
          if (eras[position.era].entries[entry].op == GATE_OP_SET_HOLD) begin
            level = 1'b1;
          end else if (eras[position.era].entries[entry].op == GATE_OP_SET_RELEASE) begin
            level = 1'b0;
          end
        end
        entry_begin = entry_end;
      end
    end
    return level;
  endfunction

  // Track the entry in force and its hold level, clock by clock
  longint time_history[8];
  int settle_count;
  bit gate_check_enable;
  bit hold_check_enable;
  bit expected_hold_history[8];
  logic [7:0] expected_gates_history[8];
  int hold_rises;
  int hold_falls;
  int gate_checks;

  always @(posedge clk) begin
    longint now_sampled;
    position_t position;
    now_sampled = longint'(time_bus.linear_ns);
    for (int index = 7; index > 0; index--) begin
      time_history[index] = time_history[index-1];
      expected_hold_history[index] = expected_hold_history[index-1];
      expected_gates_history[index] = expected_gates_history[index-1];
    end
    time_history[0] = now_sampled;
    if (override_valid && now_sampled >= override_end) begin
      override_valid = 1'b0;
    end
    position = position_at(now_sampled);
    if (position.index != model_position.index || position.start != model_position.start || position.era != model_position.era) begin
      if (restart_hold) begin
        model_hold_level = restart_level(position, model_hold_level);
        restart_hold = 1'b0;
      end else if (position.op == GATE_OP_SET_HOLD) begin
        model_hold_level = 1'b1;
      end else if (position.op == GATE_OP_SET_RELEASE) begin
        model_hold_level = 1'b0;
      end
    end
    model_position = position;
    expected_hold_history[0] = model_hold(now_sampled);
    expected_gates_history[0] = model_gates(now_sampled);
    if (settle_count > 0) begin
      settle_count--;
    end
    if (rst_n && operational && settle_count == 0 && gate_check_enable) begin
      gate_checks++;
      if (gate_state !== expected_gates_history[GATE_LATENCY]) begin
        fail($sformatf("gate_state %02h, model %02h at time %0d", gate_state, expected_gates_history[GATE_LATENCY], time_history[GATE_LATENCY]));
      end
      if (hold_check_enable && hold_request !== expected_hold_history[GATE_LATENCY]) begin
        fail($sformatf("hold_request %0d, model %0d at time %0d", hold_request, expected_hold_history[GATE_LATENCY], time_history[GATE_LATENCY]));
      end
    end
  end

  logic hold_previous;

  always @(posedge clk) begin
    if (rst_n && hold_request && !hold_previous) begin
      hold_rises++;
    end
    if (rst_n && !hold_request && hold_previous) begin
      hold_falls++;
    end
    hold_previous <= rst_n && hold_request;
  end

  task automatic settle(input int clocks);
    if (clocks > settle_count) begin
      settle_count = clocks;
    end
  endtask

  // Apply a step of offset nanoseconds at the next clock
  task automatic apply_step(input longint offset);
    position_t position;
    longint time_before;
    longint cycle_time;
    bit restart;
    time_before = longint'(time_bus.linear_ns);
    position = position_at(time_before);
    if (offset < 0 && eras.size() > 0 && -offset <= eras[eras.size()-1].cycle_time) begin
      override_valid = 1'b1;
      override_end = position.finish;
      override_gates = position.gates;
    end

    // Keep the running list in force before its base time after a restart
    cycle_time = position.gated ? eras[position.era].cycle_time : (eras.size() > 0 ? eras[eras.size()-1].cycle_time : 0);
    restart = eras.size() > 0 && (offset > cycle_time || offset < -cycle_time);
    if (restart && position.gated && time_before + INCREMENT_NS + offset < eras[position.era].start) begin
      restart_era = position.era;
    end
    pending_step = offset;
    step_request = 1'b1;
    @(posedge clk);
    #1;
    restart_hold = restart;
    settle(SETTLE_CLOCKS);
  endtask
