// Two time steps a few clocks apart

localparam longint PAIR_CYCLE = 125000;
localparam longint PAIR_LEAD = 10000;
localparam int PAIR_STREAM = 50;
localparam longint PAIR_SLOT = 41000;
localparam longint PAIR_LATE_SLOT = 80000;
localparam longint PAIR_STEP = 2000;
localparam int PAIR_ROUND_LIMIT = 12;

// Clocks counted here, and the clocks in which the time output showed a step or a first word was offered
bit       pair_on;
longint   pair_clock;
bit [31:0] pair_previous;
bit       pair_primed;
longint   pair_step_clocks[$];
bit [31:0] pair_step_old[$];
bit [31:0] pair_step_new[$];
longint   pair_offers[PORTS][2][$];
bit       pair_open[PORTS][2];

always @(posedge clk) begin
  if (pair_on && rst_n === 1'b1) begin
    pair_clock++;
    if (pair_primed && time_ns - pair_previous != 32'd3) begin
      pair_step_clocks.push_back(pair_clock);
      pair_step_old.push_back(pair_previous);
      pair_step_new.push_back(time_ns);
    end
    pair_previous = time_ns;
    pair_primed = 1'b1;
    for (int p = 0; p < PORTS; p++) for (int lane = 0; lane < 2; lane++) pair_watch_lane(p, lane);
  end
end

// Count a first word when a lane offers one with no frame open
function automatic void pair_watch_lane(int p, int lane);
  logic valid = lane ? eth_tx_preempt_tvalid[p] : eth_tx_express_tvalid[p];
  logic ready = lane ? eth_tx_preempt_tready[p] : eth_tx_express_tready[p];
  logic last = lane ? eth_tx_preempt_tlast[p] : eth_tx_express_tlast[p];
  if (valid === 1'b1 && !pair_open[p][lane]) begin
    pair_offers[p][lane].push_back(pair_clock);
    pair_open[p][lane] = 1'b1;
  end
  if (valid === 1'b1 && ready === 1'b1 && last === 1'b1) pair_open[p][lane] = 1'b0;
endfunction

// Follow one step seen on the time output in the scoreboard, as a step no longer than the cycle
function automatic void pair_follow(int index, output longint offset);
  longint old_ns = time_track.extend(pair_step_old[index]);
  longint new_ns = time_track.extend(pair_step_new[index]);
  offset = new_ns - old_ns - 3;
  sb.time_step(old_ns, offset, 2'b00);
  if (offset > 0) sb.late_slots(old_ns + 1, new_ns);
  $display("tb: time stepped from %0d ns to %0d ns in clock %0d", old_ns, new_ns, pair_step_clocks[index]);
endfunction

// Time set registers for a linear time, which equals the PTP time since reset
task automatic pair_set_registers(longint time_ns_value);
  reg_write(WINDOW_TIME, 'h30 / 4, 32'(time_ns_value / 1_000_000_000));
  reg_write(WINDOW_TIME, 'h34 / 4, 32'((time_ns_value / 1_000_000_000) >> 32));
  reg_write(WINDOW_TIME, 'h38 / 4, 32'(time_ns_value % 1_000_000_000));
endtask

task automatic pair_arm(string label, longint target_ns, longint offset_ns);
  bit [31:0] status;
  step_registers(target_ns, offset_ns);
  reg_write(WINDOW_TIME, TIME_COMMAND / 4, TIME_COMMAND_ARM);
  repeat (40) @(posedge clk);
  reg_read(WINDOW_TIME, TIME_STATUS / 4, status);
  if (!status[2]) error($sformatf("%s: step of %0d ns for %0d ns not armed, status 0x%0h", label, offset_ns, target_ns,
                                  status));
endtask

// First words offered on a port's interface between two clocks, both included
function automatic int pair_offers_in(int p, int lane, longint from_clock, longint to_clock);
  int count = 0;
  foreach (pair_offers[p][lane][i]) begin
    if (pair_offers[p][lane][i] >= from_clock && pair_offers[p][lane][i] <= to_clock) count++;
  end
  return count;
endfunction

// First offer on a port's interface after a clock, as clocks after it, or -1
function automatic longint pair_first_after(int p, int lane, longint clock);
  foreach (pair_offers[p][lane][i]) if (pair_offers[p][lane][i] > clock) return pair_offers[p][lane][i] - clock;
  return -1;
endfunction

task automatic test_time_step_pair();
  ref_stream entry;
  ref_gate_entry entries[$];
  longint base;
  longint offsets[$] = '{PAIR_SLOT, PAIR_LATE_SLOT};
  int streams[$] = '{PAIR_STREAM, PAIR_STREAM};
  int stream_list[$] = '{PAIR_STREAM};
  string label = "time_step_pair";
  int latency_clocks = -1;
  bit achieved[3][int];
  int round = 0;
  int started_in_step = 0;
  int offered_in_step = 0;
  int ready_next = 0;
  int steps_checked = 0;
  string order_names[3] = '{"time set, then armed step", "armed step, then time set",
                            "armed step, then time set, class 7 open across the first"};
  longint step_at[3] = '{40400, 40400, 79000};
  $display("%s: class 7 containers and class 1 preemptable host frames wait on port A, a forward step of 2 us passes", label);
  $display("%s: the containers' time and class 1's opening, and a second step of +60 ns comes 1 to 8 clocks later, as", label);
  $display("%s: an armed step after a time set and as a time set after an armed step, with class 7's gate closed or", label);
  $display("%s: already open before the first step", label);
  bring_up();
  host_resync();
  watchdog_clocks = 3_000_000;
  host.idle_percent = 0;
  entry = make_stream(PAIR_STREAM, 2'b01);
  set_stream(PAIR_STREAM, entry);
  set_channel_default(0, stream_action(PAIR_STREAM));
  table_commit();

  // Classes 7 and 1 open from 41 us to 61 us, class 7 from 70 us and class 1 too from 80.5 us to 90 us, every
  // gate closed elsewhere
  entries.push_back(gate(PAIR_SLOT, 8'h00));
  entries.push_back(gate(20000, 8'h82));
  entries.push_back(gate(9000, 8'h00));
  entries.push_back(gate(10500, 8'h80));
  entries.push_back(gate(9500, 8'h82));
  entries.push_back(gate(35000, 8'h00));
  set_calendar(0, offsets, streams);
  set_schedule(0, entries, PAIR_CYCLE, time_track.linear_ns + 100000, PAIR_LEAD, 0, 0, base);
  pair_on = 1'b1;
  wait_until_ns(base + PAIR_CYCLE);

  for (int order = 0; order < 3; order++) begin
    int tries = 0;
    while (achieved[order].size() < 8 && tries < PAIR_ROUND_LIMIT) begin
      longint cycle_start = base + (round + 2) * PAIR_CYCLE;
      int gap = 1;
      int steps_before = pair_step_clocks.size();
      longint first_clock;
      longint second_clock;
      longint first_offset;
      longint second_offset;
      while (achieved[order].exists(gap)) gap++;
      tries++;

      // Frames for both class 1 windows, and a record for the next slot, away from its firing
      wait_until_ns(cycle_start + 5000);
      for (int i = 0; i < 3; i++) void'(host_send(host_frame(1, 1, 200)));
      u_can.bus[0].controller.on_receive(make_can_frame(0, 29'h123, 1'b0, 1'b0, 4'd8));
      fork
        automatic longint second_ns = cycle_start + 62000;
        begin
          wait_until_ns(second_ns);
          for (int i = 0; i < 3; i++) void'(host_send(host_frame(1, 1, 200)));
        end
      join_none

      if (order == 0) begin
        // The set shows 34 clocks after its command is taken, and the armed step is compared with the set
        // time from that clock, so a target of the set time plus 3 x gap ns applies gap clocks after it
        longint set_ns = cycle_start + step_at[order] + PAIR_STEP;
        longint call_clock;
        pair_arm(label, set_ns + 3 * gap, 60);
        pair_set_registers(set_ns);
        do @(negedge clk); while (time_track.linear_ns < cycle_start + step_at[order] - 3 * 36);
        call_clock = pair_clock;
        reg_write(WINDOW_TIME, TIME_COMMAND / 4, 32'h1);
        while (pair_step_clocks.size() < steps_before + 2 && time_track.linear_ns < cycle_start + step_at[order] + 20000) begin
          @(posedge clk);
        end
        if (pair_step_clocks.size() > steps_before) latency_clocks = int'(pair_step_clocks[steps_before] - call_clock);
      end else begin
        // The armed step applies in the update of the first clock whose time plus one increment reaches its
        // target. The set is called the measured number of clocks before the clock it should show in.
        longint target = cycle_start + step_at[order];
        longint now_ns;
        longint now_clock;
        longint ahead;
        longint first_planned;
        longint stepped_ns;
        pair_arm(label, target, PAIR_STEP);
        @(negedge clk);
        now_ns = time_track.linear_ns;
        now_clock = pair_clock;
        ahead = (target - 3 - now_ns + 2) / 3;
        first_planned = now_clock + ahead + 1;
        stepped_ns = now_ns + 3 * ahead + 3 + PAIR_STEP;
        pair_set_registers(stepped_ns + 3 * gap + 60);
        if (latency_clocks < 0) begin
          error($sformatf("%s: no time set latency measured", label));
          break;
        end
        do @(negedge clk); while (pair_clock < first_planned + gap - latency_clocks);
        if (pair_clock > first_planned + gap - latency_clocks) begin
          error($sformatf("%s: round %0d, the time set was called %0d clocks late", label, round,
                          pair_clock - (first_planned + gap - latency_clocks)));
        end
        reg_write(WINDOW_TIME, TIME_COMMAND / 4, 32'h1);
        while (pair_step_clocks.size() < steps_before + 2 && time_track.linear_ns < cycle_start + step_at[order] + 20000) begin
          @(posedge clk);
        end
      end
      if (pair_step_clocks.size() != steps_before + 2) begin
        error($sformatf("%s: round %0d, %0d steps seen, 2 expected", label, round,
                        pair_step_clocks.size() - steps_before));
        round++;
        continue;
      end
      first_clock = pair_step_clocks[steps_before];
      second_clock = pair_step_clocks[steps_before + 1];
      pair_follow(steps_before, first_offset);
      pair_follow(steps_before + 1, second_offset);
      if (second_clock - first_clock >= 1 && second_clock - first_clock <= 8) begin
        achieved[order][int'(second_clock - first_clock)] = 1'b1;
      end
      if (order == 0 && second_clock - first_clock != gap) begin
        error($sformatf("%s: round %0d, the armed step came %0d clocks after the time set, its target %0d clocks",
                        label, round, second_clock - first_clock, gap));
      end

      // Let the window run, then judge both step clocks. A frame chosen in a clock offers its first word in the
      // next clock, so a first word in the clock after a step clock is a frame started in the step clock.
      wait_until_ns(cycle_start + step_at[order] + 21600);
      foreach (pair_step_clocks[i]) begin
        if (i < steps_before) continue;
        for (int p = 0; p < PORTS; p++) begin
          for (int lane = 0; lane < 2; lane++) begin
            int started = pair_offers_in(p, lane, pair_step_clocks[i] + 1, pair_step_clocks[i] + 1);
            offered_in_step += pair_offers_in(p, lane, pair_step_clocks[i], pair_step_clocks[i]);
            ready_next += pair_offers_in(p, lane, pair_step_clocks[i] + 2, pair_step_clocks[i] + 2);
            steps_checked++;
            if (started != 0) begin
              started_in_step++;
              error($sformatf("%s: round %0d, port %0d %s frame started in the clock of the step in clock %0d (first word in the next clock)",
                              label, round, p, lane ? "preemptable" : "express", pair_step_clocks[i]));
            end
          end
        end
      end
      $display("%s: round %0d (%s), steps of %0d ns and %0d ns, %0d clocks apart (aimed at %0d), first words %0d and %0d clocks after the first step on the express and preemptable interfaces",
               label, round, order_names[order], first_offset, second_offset, second_clock - first_clock, gap,
               pair_first_after(0, 0, first_clock), pair_first_after(0, 1, first_clock));
      if (pair_first_after(0, 0, first_clock) < 0 || pair_first_after(0, 0, first_clock) > 16
          || pair_first_after(0, 1, first_clock) < 0 || pair_first_after(0, 1, first_clock) > 16) begin
        error($sformatf("%s: round %0d, a frame of each interface was not offered within 16 clocks of the first step",
                        label, round));
      end
      round++;
    end
    for (int gap = 1; gap <= 8; gap++) begin
      if (!achieved[order].exists(gap)) begin
        error($sformatf("%s: no round of %s put the steps %0d clocks apart", label, order_names[order], gap));
      end
    end
  end
  $display("%s: time set shown %0d clocks after its command was called", label, latency_clocks);

  // Let the host frames and the last containers leave, then compare them with the models
  wait_until_ns(base + (round + 3) * PAIR_CYCLE);
  host_wait_copies();
  sb.check_slots_until(base + (round + 2) * PAIR_CYCLE);
  host_check_ports(1'b1);
  check_counters(stream_list);
  $display("%s: %0d rounds, %0d steps, %0d interface checks, %0d frames started in a step clock", label, round,
           2 * round, steps_checked, started_in_step);
  $display("%s: first words in a step clock %0d (frames chosen the clock before), two clocks after one %0d", label,
           offered_in_step, ready_next);
  $display("%s: %0d containers and %0d preemptable frames on port A", label, sb.containers_seen[0],
           tx_frames[0][1].size());
endtask
