// Egress scheduler hold request proof harness

module kgw_egress_sched_hold_formal
  import kgw_pkg::*;
  import kgw_egress_sched_pkg::*;
#(
  parameter int unsigned ENTRIES = 3,
  parameter int unsigned INTERVAL_W = 6,
  parameter int unsigned CYCLE_W = 8
) (
  input logic clk,
  input logic [1:0] pick_count,
  input logic [ENTRIES-1:0][INTERVAL_W-1:0] pick_interval,
  input logic [ENTRIES-1:0][1:0] pick_op,
  input logic [CYCLE_W-1:0] pick_cycle_time,
  input logic [INTERVAL_W-1:0] pick_hold_advance,
  input logic [INTERVAL_W-1:0] pick_release_advance,
  input logic [CYCLE_W-1:0] pick_offset,
  input time_t pick_now,
  input logic [2:0] pick_increment
);

  localparam int unsigned WARM_CLOCKS = 4;

  // Reset in the first clock, write the entries in the next ones, restart the schedule in the second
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
  logic [1:0] entry_total;
  logic [ENTRIES-1:0][INTERVAL_W-1:0] interval;
  logic [ENTRIES-1:0][1:0] op;
  logic [CYCLE_W-1:0] cycle_time;
  logic [INTERVAL_W-1:0] hold_advance;
  logic [INTERVAL_W-1:0] release_advance;
  time_t cycle_start;
  time_t now;

  always_ff @(posedge clk) begin
    if (clock_count == '0) begin
      entry_total <= pick_count;
      interval <= pick_interval;
      op <= pick_op;
      cycle_time <= pick_cycle_time;
      hold_advance <= pick_hold_advance;
      release_advance <= pick_release_advance;
      cycle_start <= pick_now - time_t'(pick_offset);
      now <= pick_now;
    end else begin
      now <= now + time_t'(pick_increment);
    end
  end

  // Keep the schedule to the register and table rules
  time_t [ENTRIES:0] entry_start;
  time_t [ENTRIES-1:0] entry_length;

  always_comb begin
    entry_start[0] = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (i >= entry_total) begin
        entry_length[i] = '0;
      end else if (i == entry_total - 1 || time_t'(interval[i]) >= time_t'(cycle_time) - entry_start[i]) begin
        entry_length[i] = time_t'(cycle_time) - entry_start[i];
      end else begin
        entry_length[i] = time_t'(interval[i]);
      end
      entry_start[i+1] = entry_start[i] + entry_length[i];
    end
  end

  // Take the last entry that runs, which entry 0 follows
  time_t last_length;

  always_comb begin
    last_length = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (entry_length[i] != '0) begin
        last_length = entry_length[i];
      end
    end
  end

  always_comb begin
    assume (pick_increment >= 3'd3 && pick_increment <= 3'd4);
    if (clock_count == '0) begin
      assume (pick_count >= 2'd1 && pick_count <= 2'(ENTRIES));
      assume (pick_cycle_time >= CYCLE_W'(16) && pick_cycle_time <= CYCLE_W'(64));
      assume (pick_offset < pick_cycle_time);
`ifndef SHORT_ADVANCE
      // Keep advances at two clocks or more here, and leave the shorter ones to hold_short
      assume (pick_hold_advance >= INTERVAL_W'(6) && pick_release_advance >= INTERVAL_W'(6));
`else
      assume (pick_hold_advance < INTERVAL_W'(6) && pick_release_advance < INTERVAL_W'(6));
`endif
      for (int i = 0; i < ENTRIES; i++) begin
        assume (pick_op[i] != 2'd3);
        assume (pick_interval[i] >= INTERVAL_W'(16));
      end
    end else begin
      // Keep every entry that runs at 16 ns or more, so the walk keeps up
      for (int i = 0; i < ENTRIES; i++) begin
        assume (entry_length[i] == '0 || entry_length[i] >= time_t'(16));
      end

      // Each advance is shorter than the entry before its entry, less 16 ns
      for (int i = 0; i < ENTRIES; i++) begin
        if (entry_length[i] != '0) begin
          if (op[i] == 2'd1) begin
            assume (time_t'(hold_advance) + time_t'(16) < ((i == 0) ? last_length : entry_length[i - 1]));
          end
          if (op[i] == 2'd2) begin
            assume (time_t'(release_advance) + time_t'(16) < ((i == 0) ? last_length : entry_length[i - 1]));
          end
        end
      end
    end
  end

  // Last hold or release entry of the list, as the class window walk reports it
  logic last_event_known;
  logic last_event_hold;

  always_comb begin
    last_event_known = 1'b0;
    last_event_hold = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (entry_length[i] != '0 && (op[i] == 2'd1 || op[i] == 2'd2)) begin
        last_event_known = 1'b1;
        last_event_hold = op[i] == 2'd1;
      end
    end
  end

  // Gate list, operating bank 0, every gate open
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
  logic [1:0] write_index;

  assign write_index = 2'(clock_count - 6'd1);
  assign entry_write = clock_count >= 6'd1 && clock_count <= 6'(ENTRIES);
  assign entry_write_addr = {1'b0, 6'd0, write_index};
  assign entry_write_data = {op[write_index], {NUM_TC{1'b1}}, 32'(interval[write_index])};
  assign entry_count = {9'd0, 9'(entry_total)};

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
    .admin_bank(1'b1),
    .oper_cycle_time(32'(cycle_time)),
    .admin_cycle_time(32'(cycle_time)),
    .oper_hold_advance(32'(hold_advance)),
    .oper_release_advance(32'(release_advance)),
    .admin_hold_advance(32'(hold_advance)),
    .admin_release_advance(32'(release_advance)),
    .swap_time('0),
    .swap_near(1'b0),
    .swap_near_rise(1'b0),
    .step_pending(1'b0),
    .restarting(1'b0),
    .rebuild(rebuild),
    .rebuild_start(cycle_start),
    .last_event_known(last_event_known),
    .last_event_hold(last_event_hold),
    .swap_event(swap_event),
    .gate_state(gate_state),
    .settled(settled),
    .close_time(close_time),
    .close_infinite(close_infinite),
    .hold_request(hold_request),
    .current_index(current_index),
    .current_bank(current_bank)
  );

  // Follow the cycle that holds the time of three clocks back
  time_t now_one_before;
  time_t now_two_before;
  time_t now_three_before;
  time_t cycle_base;
  logic hold_before;

  always_ff @(posedge clk) begin
    if (clock_count == '0) begin
      now_one_before <= pick_now;
      now_two_before <= pick_now;
      now_three_before <= pick_now;
      cycle_base <= pick_now - time_t'(pick_offset);
    end else begin
      now_one_before <= now;
      now_two_before <= now_one_before;
      now_three_before <= now_two_before;
      if (time_reached(now_two_before, cycle_base + time_t'(cycle_time))) begin
        cycle_base <= cycle_base + time_t'(cycle_time);
      end
    end
    hold_before <= hold_request;
  end

  // Hold and release events first reached by the time of two clocks back
  logic [1:0][ENTRIES-1:0] hold_due;
  logic [1:0][ENTRIES-1:0] release_due;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        time_t entry_begin;
        time_t hold_event;
        time_t release_event;
        entry_begin = cycle_base + (k == 0 ? time_t'(0) : time_t'(cycle_time)) + entry_start[i];
        hold_event = entry_begin - time_t'(hold_advance);
        release_event = entry_begin - time_t'(release_advance);
        hold_due[k][i] = entry_length[i] != '0 && op[i] == 2'd1
                         && time_reached(now_two_before, hold_event) && !time_reached(now_three_before, hold_event);
        release_due[k][i] = entry_length[i] != '0 && op[i] == 2'd2
                            && time_reached(now_two_before, release_event)
                            && !time_reached(now_three_before, release_event);
      end
    end
  end

  // Level of the latest event reached by the time of two clocks back, the previous cycle's
  // events included
  logic level_known;
  logic level_due;

  always_comb begin
    level_known = 1'b0;
    level_due = 1'b0;
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        time_t entry_begin;
        time_t event_time;
        if (k == 0) begin
          entry_begin = cycle_base - time_t'(cycle_time) + entry_start[i];
        end else if (k == 1) begin
          entry_begin = cycle_base + entry_start[i];
        end else begin
          entry_begin = cycle_base + time_t'(cycle_time) + entry_start[i];
        end
        event_time = entry_begin - time_t'(op[i] == 2'd1 ? hold_advance : release_advance);
        if (entry_length[i] != '0 && (op[i] == 2'd1 || op[i] == 2'd2)
            && time_reached(now_two_before, event_time)) begin
          level_known = 1'b1;
          level_due = op[i] == 2'd1;
        end
      end
    end
  end

  // Skip the first update after the restart, which shows the hold level of the entries passed
  logic followed;
  logic followed_before;
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      followed <= 1'b0;
      followed_before <= 1'b0;
    end else begin
      followed <= followed || u_gate_list.outputs_follow;
      followed_before <= followed;
    end
  end

  assign checking = clock_count >= 6'(WARM_CLOCKS) && followed_before;

  // Note the first clock checked
  logic checked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked <= 1'b0;
    end else if (checking) begin
      checked <= 1'b1;
    end
  end

  // Hold rises exactly when the time of two clocks back first reaches a hold event
  always_comb begin
`ifdef REACH
    if (checking) begin
      cover (hold_request && !hold_before && hold_due != '0);
      cover (!hold_request && hold_before && release_due != '0);
      cover (!checked && level_known && hold_request);
      cover (!checked && level_known && !hold_request);
    end
`else
    if (checking) begin
      if (hold_request && !hold_before) begin
        assert (hold_due != '0);
      end
      if (hold_due != '0 && release_due == '0) begin
        assert (hold_request);
      end

      // Show the latest event due once the restart has caught up
      if (!checked && level_known) begin
        assert (hold_request == level_due);
      end
    end
`endif
  end

endmodule
