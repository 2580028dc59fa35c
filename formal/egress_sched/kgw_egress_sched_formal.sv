// Egress scheduler gate list and selection proof harness

module kgw_egress_sched_formal
  import kgw_pkg::*;
  import kgw_egress_sched_pkg::*;
(
  input logic clk,
  input logic pick_admin_bank,
  input logic [2:0] pick_count,
  input logic [3:0][31:0] pick_interval,
  input logic [3:0][NUM_TC-1:0] pick_gates,
  input logic [3:0][1:0] pick_op,
  input logic [31:0] pick_cycle_time,
  input logic [31:0] pick_hold_advance,
  input logic [31:0] pick_release_advance,
  input time_t pick_now,
  input logic [31:0] pick_offset,
  input tc_config_t [NUM_TC-1:0] pick_config,
  input logic [NUM_TC-1:0] load,
  input frame_desc_t [NUM_TC-1:0] load_desc,
  input logic [NUM_TC-1:0][31:0] load_wire_time,
  input logic express_busy,
  input logic preempt_busy,
  input logic drop_busy,
  input logic stat_ready
);

  localparam int unsigned ENTRIES = 4;
  localparam int unsigned CYCLES = 2;
  localparam int unsigned LOADED = 2;
  localparam time_t INCREMENT = 3;

  // Reset in the first clock, write the entries in the next four, restart the schedule in the second
  logic [5:0] clock_count = '0;
  logic rst_n;
  logic rebuild;

  always_ff @(posedge clk) begin
    if (clock_count != '1) begin
      clock_count <= clock_count + 1'b1;
    end
  end

  assign rst_n = clock_count != '0;
  assign rebuild = clock_count == 6'd1;

  // Hold the schedule fixed from the first clock
  logic admin_bank;
  logic operating_bank;
  logic [2:0] entry_total;
  logic [ENTRIES-1:0][31:0] interval;
  logic [ENTRIES-1:0][NUM_TC-1:0] gates;
  logic [ENTRIES-1:0][1:0] op;
  logic [31:0] cycle_time;
  logic [31:0] hold_advance;
  logic [31:0] release_advance;
  tc_config_t [NUM_TC-1:0] tc_config;
  time_t cycle_start;
  time_t now;

  always_ff @(posedge clk) begin
    if (clock_count == '0) begin
      admin_bank <= pick_admin_bank;
      entry_total <= pick_count;
      interval <= pick_interval;
      gates <= pick_gates;
      op <= pick_op;
      cycle_time <= pick_cycle_time;
      hold_advance <= pick_hold_advance;
      release_advance <= pick_release_advance;
      tc_config <= pick_config;
      cycle_start <= pick_now + INCREMENT - pick_offset;
      now <= pick_now + INCREMENT;
    end else begin
      now <= now + INCREMENT;
    end
  end

  assign operating_bank = !admin_bank;

  // Keep the schedule to the register and table rules
  logic [ENTRIES:0][31:0] entry_start;
  logic [ENTRIES-1:0][31:0] entry_length;

  always_comb begin
    entry_start[0] = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (i >= entry_total) begin
        entry_length[i] = '0;
      end else if (i == entry_total - 1 || interval[i] >= cycle_time - entry_start[i]) begin
        entry_length[i] = cycle_time - entry_start[i];
      end else begin
        entry_length[i] = interval[i];
      end
      entry_start[i+1] = entry_start[i] + entry_length[i];
    end
  end

  always_comb begin
    if (clock_count == '0) begin
      assume (pick_count >= 3'd1 && pick_count <= 3'(ENTRIES));
      assume (pick_cycle_time >= 32'd125_000 && pick_cycle_time <= 32'd4_000_000);
      assume (pick_offset < pick_cycle_time);
      for (int i = 0; i < ENTRIES; i++) begin
        assume (pick_op[i] != 2'd3);
        assume (pick_interval[i] >= 32'd32 && pick_interval[i] < 32'd1024);
      end
    end else begin
      // Each advance is shorter than the entry before its entry, less 16 ns
      for (int i = 0; i < ENTRIES; i++) begin
        if (i < entry_total && entry_length[i] != '0) begin
          if (op[i] == 2'd1) begin
            assume (33'(hold_advance) + 33'd16 < 33'((i == 0) ? entry_length[entry_total - 1] : entry_length[i - 1]));
          end
          if (op[i] == 2'd2) begin
            assume (33'(release_advance) + 33'd16 < 33'((i == 0) ? entry_length[entry_total - 1] : entry_length[i - 1]));
          end
        end
      end
    end
  end

  // Gate list and selection
  logic entry_write;
  logic [8:0] entry_write_addr;
  logic [GATE_ENTRY_W-1:0] entry_write_data;
  logic [1:0][8:0] entry_count;
  logic swap_event;
  logic [NUM_TC-1:0] gate_state;
  logic settled;
  time_t [NUM_TC-1:0] close_time;
  logic [NUM_TC-1:0] close_infinite;
  logic hold_request;
  logic [7:0] current_index;
  logic current_bank;
  logic entry_read_ready;
  logic entry_read_valid;
  logic [GATE_ENTRY_W-1:0] entry_read_data;
  logic walk_read_grant;
  logic [GATE_ENTRY_W-1:0] walk_read_data;

  // Write the list in the first clocks
  assign entry_write = clock_count >= 6'd1 && clock_count <= 6'(ENTRIES);
  assign entry_write_addr = {operating_bank, 8'(clock_count - 6'd1)};
  assign entry_write_data = {op[2'(clock_count - 6'd1)], gates[2'(clock_count - 6'd1)],
                             interval[2'(clock_count - 6'd1)]};

  always_comb begin
    entry_count = '0;
    entry_count[operating_bank] = 9'(entry_total);
  end

  kgw_egress_sched_gate_list u_gate_list (
    .clk(clk),
    .rst_n(rst_n),
    .now(now),
    .entry_write(entry_write),
    .entry_write_addr(entry_write_addr),
    .entry_write_data(entry_write_data),
    .entry_read(1'b0),
    .entry_read_addr('0),
    .entry_read_ready(entry_read_ready),
    .entry_read_valid(entry_read_valid),
    .entry_read_data(entry_read_data),
    .walk_read(1'b0),
    .walk_read_addr('0),
    .walk_read_grant(walk_read_grant),
    .walk_read_data(walk_read_data),
    .entry_count(entry_count),
    .running(1'b1),
    .admin_bank(admin_bank),
    .oper_cycle_time(cycle_time),
    .admin_cycle_time(cycle_time),
    .oper_hold_advance(hold_advance),
    .oper_release_advance(release_advance),
    .admin_hold_advance(hold_advance),
    .admin_release_advance(release_advance),
    .swap_time('0),
    .swap_near(1'b0),
    .swap_near_rise(1'b0),
    .step_pending(1'b0),
    .restarting(1'b0),
    .rebuild(rebuild),
    .rebuild_start(cycle_start),
    .last_event_known(1'b0),
    .last_event_hold(1'b0),
    .swap_event(swap_event),
    .gate_state(gate_state),
    .settled(settled),
    .close_time(close_time),
    .close_infinite(close_infinite),
    .hold_request(hold_request),
    .current_index(current_index),
    .current_bank(current_bank)
  );

  // Staged frames
  logic [NUM_TC-1:0] holds_frame;
  logic [NUM_TC-1:0][1:0] age;
  frame_desc_t [NUM_TC-1:0] staged_desc;
  logic [NUM_TC-1:0][31:0] wire_time;
  logic [NUM_TC-1:0] fresh;
  logic [NUM_TC-1:0] consume;
  logic start_express;
  logic start_preempt;
  logic start_drop;
  logic [TC_W-1:0] chosen_tc;
  logic stat_valid;
  stat_event_t stat_event;
  logic stat_report;
  logic [7:0] stat_tag;

  // Give frames to the two lowest classes only, each fresh from its fourth clock
  always_comb begin
    for (int tc = 0; tc < NUM_TC; tc++) begin
      fresh[tc] = holds_frame[tc] && age[tc] == 2'd3;
      assume (load_wire_time[tc] >= 32'd84 && load_wire_time[tc] <= 32'd16_384);
    end
  end

  for (genvar tc = 0; tc < NUM_TC; tc++) begin : g_stage
    if (tc < LOADED) begin : g_loaded
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          holds_frame[tc] <= 1'b0;
          age[tc] <= '0;
        end else if (consume[tc]) begin
          holds_frame[tc] <= 1'b0;
          age[tc] <= '0;
        end else if (!holds_frame[tc] && load[tc]) begin
          holds_frame[tc] <= 1'b1;
          age[tc] <= '0;
          staged_desc[tc] <= load_desc[tc];
          wire_time[tc] <= load_wire_time[tc];
        end else if (holds_frame[tc] && age[tc] != 2'd3) begin
          age[tc] <= age[tc] + 1'b1;
        end
      end
    end else begin : g_empty
      assign holds_frame[tc] = 1'b0;
      assign age[tc] = '0;
      assign staged_desc[tc] = '0;
      assign wire_time[tc] = '0;
    end
  end

  kgw_egress_sched_select u_select (
    .clk(clk),
    .rst_n(rst_n),
    .operational(1'b1),
    .now(now),
    .tc_config(tc_config),
    .gate_state(gate_state),
    .settled(settled),
    .close_time(close_time),
    .close_infinite(close_infinite),
    .fresh(fresh),
    .queue_empty(~holds_frame),
    .staged_desc(staged_desc),
    .wire_time(wire_time),
    .window_check('0),
    .window_limit('0),
    .express_busy(express_busy),
    .preempt_busy(preempt_busy),
    .drop_busy(drop_busy),
    .consume(consume),
    .start_express(start_express),
    .start_preempt(start_preempt),
    .start_drop(start_drop),
    .chosen_tc(chosen_tc),
    .stat_valid(stat_valid),
    .stat_event(stat_event),
    .stat_report(stat_report),
    .stat_tag(stat_tag),
    .stat_ready(stat_ready)
  );

  // Entry starts of the schedule, cycle by cycle from the restart
  time_t [CYCLES-1:0][ENTRIES-1:0] occurrence_start;
  time_t [CYCLES-1:0][ENTRIES-1:0] occurrence_end;

  always_comb begin
    for (int k = 0; k < CYCLES; k++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        occurrence_start[k][i] = cycle_start + time_t'(k) * cycle_time + entry_start[i];
        occurrence_end[k][i] = occurrence_start[k][i] + entry_length[i];
      end
    end
  end

`ifdef PROVE_EXPRESS
  // No express frame runs into a time its class's gate is closed
  time_t frame_end;

  assign frame_end = now + wire_time[chosen_tc];

  always_comb begin
    if (clock_count > 6'd1 && start_express) begin
      for (int k = 0; k < CYCLES; k++) begin
        for (int i = 0; i < ENTRIES; i++) begin
          if (entry_length[i] != '0 && !gates[i][chosen_tc]) begin
            assert (time_reached(occurrence_start[k][i], frame_end)
                    || time_reached(now, occurrence_end[k][i]));
          end
        end
      end
    end
  end
`endif

`ifdef REACH
  always_comb begin
    if (clock_count > 6'd1) begin
      cover (start_express && !close_infinite[chosen_tc] && gate_state != '1);
    end
  end
`endif

endmodule
