// Egress scheduler checker

module kgw_egress_sched_chk
  import kgw_pkg::*;
  import kgw_egress_sched_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic operational,
  input time_t now,
  input logic step_valid,

  input logic [31:0] express_tdata,
  input logic [3:0] express_tkeep,
  input logic express_tlast,
  input logic express_tvalid,
  input logic express_tready,
  input logic [31:0] preempt_tdata,
  input logic [3:0] preempt_tkeep,
  input logic preempt_tlast,
  input logic preempt_tvalid,
  input logic preempt_tready,

  input logic start_express,
  input logic start_preempt,
  input logic [TC_W-1:0] chosen_tc,
  input logic [NUM_TC-1:0] gate_state,
  input time_t [NUM_TC-1:0] close_time,
  input logic [NUM_TC-1:0] close_infinite,
  input logic [NUM_TC-1:0][31:0] wire_time,
  input logic [NUM_TC-1:0] express_mask,
  input frame_desc_t [NUM_TC-1:0] staged_desc,
  input logic [NUM_TC-1:0] staged_stale,

  input logic running,
  input logic change_armed,
  input logic hold_request,
  input logic swap_event,
  input logic [31:0] oper_cycle_time,
  input logic [LINEAR_W-1:0] step_offset,
  input logic restart_pulse,
  input logic rebuild,
  input logic arm_request,
  input logic last_event_pending,
  input logic [31:0] oper_hold_advance,
  input logic [31:0] admin_hold_advance,
  input logic entry_write,
  input logic [8:0] entry_write_addr,
  // Only the operation field of a gate-list entry is checked
  // verilator lint_off UNUSEDSIGNAL
  input logic [GATE_ENTRY_W-1:0] entry_write_data,
  // verilator lint_on UNUSEDSIGNAL
  input logic outputs_follow,
  input logic entry_advance,
  input logic settled,
  input logic [8:0] current_entry,

  input logic [NUM_VCS-1:0] in_valid,
  input logic [NUM_VCS-1:0] in_ready,
  input flit_t [NUM_VCS-1:0] in_flit,
  input logic [NUM_TC-1:0][SLOT_W:0] queue_count,
  input logic [NUM_VCS-1:0] lane_active,
  input logic [SLOT_W:0] slots_in_use,

  input logic read_valid,
  input cell_t read_handle,
  input logic read_ready,
  input logic read_resp_valid,
  input logic [$clog2(READ_TAG_DEPTH+1)-1:0] reads_outstanding,
  input logic free_valid,
  input cell_t free_handle,
  input logic free_ready,

  input logic stat_valid,
  input stat_event_t stat_event,
  input logic stat_ready,
  input logic timestamp_drop_valid
);

  logic [NUM_CELLS-1:0] owned;
  logic [SLOT_W+3:0] queued_total;
  logic [NUM_VCS-1:0] flit_taken;

  // Transmit streams hold their word while stalled
  a_express_stable: assert property (@(posedge clk) disable iff (!rst_n)
    express_tvalid && !express_tready |=> express_tvalid && $stable(express_tdata) && $stable(express_tkeep) && $stable(express_tlast));
  a_preempt_stable: assert property (@(posedge clk) disable iff (!rst_n)
    preempt_tvalid && !preempt_tready |=> preempt_tvalid && $stable(preempt_tdata) && $stable(preempt_tkeep) && $stable(preempt_tlast));

  // Partial keep only on the last beat, and contiguous from lane 0
  a_express_keep: assert property (@(posedge clk) disable iff (!rst_n)
    express_tvalid |-> (express_tlast ? express_tkeep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111} : express_tkeep == 4'b1111));
  a_preempt_keep: assert property (@(posedge clk) disable iff (!rst_n)
    preempt_tvalid |-> (preempt_tlast ? preempt_tkeep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111} : preempt_tkeep == 4'b1111));

  // Nothing moves before the unit is operational
  a_idle_express: assert property (@(posedge clk) disable iff (!rst_n) !operational |-> !express_tvalid && !preempt_tvalid);
  a_idle_fabric: assert property (@(posedge clk) disable iff (!rst_n) !operational |-> in_ready == '0);

  // An express frame starts with its gate open and ends before the gate's close
  a_express_open: assert property (@(posedge clk) disable iff (!rst_n) start_express |-> gate_state[chosen_tc] && express_mask[chosen_tc]);
  a_express_fits: assert property (@(posedge clk) disable iff (!rst_n)
    start_express |-> close_infinite[chosen_tc] || time_reached(close_time[chosen_tc], now + wire_time[chosen_tc]));
  a_preempt_open: assert property (@(posedge clk) disable iff (!rst_n) start_preempt |-> gate_state[chosen_tc] && !express_mask[chosen_tc]);
  a_one_start: assert property (@(posedge clk) disable iff (!rst_n) !(start_express && start_preempt));

  // A container marked by a restart never starts
  a_stale_never_starts: assert property (@(posedge clk) disable iff (!rst_n)
    start_express || start_preempt |-> !staged_stale[chosen_tc] || staged_desc[chosen_tc].from_host);
  c_stale_dropped: cover property (@(posedge clk) disable iff (!rst_n)
    stat_valid && stat_ready && stat_event.counter == STAT_COUNTER_W'(DROP_TIME_STEP));

  // Nothing starts in the clock of a restart pulse, because the marks of that pulse land a clock later
  a_no_start_at_restart: assert property (@(posedge clk) disable iff (!rst_n)
    restart_pulse |-> !start_express && !start_preempt);

  // An express frame ends before its gate closes. The gate falls two clocks after its close
  // is reached, so the end of each class's last frame is compared with the time of two clocks
  // back. A time step voids the kept ends, and the check rests for three clocks.
  time_t [NUM_TC-1:0] express_end;
  logic [NUM_TC-1:0] express_live;
  logic [NUM_TC-1:0] gate_before;
  time_t now_before;
  time_t now_two_before;
  logic [1:0] step_rest;

  always_ff @(posedge clk) begin
    now_before <= now;
    now_two_before <= now_before;
    gate_before <= gate_state;
    if (!rst_n || step_valid) begin
      express_live <= '0;
      step_rest <= 2'd3;
    end else begin
      if (step_rest != '0) begin
        step_rest <= step_rest - 1'b1;
      end
      for (int tc = 0; tc < NUM_TC; tc++) begin
        if (start_express && chosen_tc == TC_W'(tc)) begin
          express_end[tc] <= now + wire_time[tc];
          express_live[tc] <= 1'b1;
        end else if (express_live[tc] && time_reached(now_two_before, express_end[tc])) begin
          express_live[tc] <= 1'b0;
        end
      end
    end
  end

  for (genvar tc = 0; tc < NUM_TC; tc++) begin : g_express_close
    a_express_close: assert property (@(posedge clk) disable iff (!rst_n)
      gate_before[tc] && !gate_state[tc] && express_live[tc] && step_rest == '0
          |-> time_reached(now_two_before, express_end[tc]))
    else $error("express frame of class %0d ends at %0d, after its gate closed by %0d", tc,
                $sampled(express_end[tc]), $sampled(now_two_before));
  end

  // Hold rises exactly the hold advance A before its entry. Both show two clocks after their
  // time is reached, so a rise in clock r and its entry in clock s must meet
  // now(s-2) - now(r-3) > A > now(s-3) - now(r-2). Either bank's advance is taken in a swap
  // clock. A time step voids a waiting rise until the gate list has settled and shown its
  // outputs for four clocks, because skipped events fire late while the walk catches up.
  // An entry starts at each advance of the walker, because the shown index need not change
  // (entry 0 of the first list after reset follows the idle entry, which also shows index 0).
  gate_op_e entry_op[512];
  logic [8:0] shown_entry;
  logic shown_known;
  logic shown_changed;
  logic entry_new;
  logic hold_before;
  time_t now_three_before;
  logic rise_open;
  time_t rise_two_before;
  time_t rise_three_before;
  logic rise_now;
  time_t rise_late;
  time_t rise_early;
  time_t rise_least;
  logic hold_entry_started;
  logic [1:0] settled_clocks;
  logic catching_up;

  always_ff @(posedge clk) begin
    if (entry_write) begin
      entry_op[entry_write_addr] <= gate_op_e'(entry_write_data[41:40]);
    end
  end

  assign rise_now = hold_request && !hold_before;
  assign rise_late = rise_now ? now_two_before : rise_two_before;
  assign rise_early = rise_now ? now_three_before : rise_three_before;
  assign hold_entry_started = shown_known && gate_op_e'(entry_op[shown_entry]) == GATE_OP_SET_HOLD
      && shown_changed;

  // Note an advance until the outputs show it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_new <= 1'b0;
    end else if (entry_advance) begin
      entry_new <= 1'b1;
    end else if (outputs_follow) begin
      entry_new <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    now_three_before <= now_two_before;
    hold_before <= hold_request;
    if (!rst_n || step_valid || restart_pulse) begin
      shown_known <= 1'b0;
      shown_changed <= 1'b0;
      rise_open <= 1'b0;
      catching_up <= 1'b1;
      settled_clocks <= '0;
    end else if (catching_up) begin
      shown_known <= 1'b0;
      shown_changed <= 1'b0;
      rise_open <= 1'b0;
      settled_clocks <= (settled && outputs_follow) ? settled_clocks + 1'b1 : '0;
      catching_up <= !(settled && outputs_follow && settled_clocks == 2'd3);
    end else begin
      shown_changed <= 1'b0;
      if (outputs_follow) begin
        shown_known <= 1'b1;
        shown_entry <= current_entry;
        shown_changed <= !shown_known || entry_new;
      end
      if (hold_entry_started) begin
        rise_open <= 1'b0;
      end else if (rise_now) begin
        rise_open <= 1'b1;
        rise_two_before <= now_two_before;
        rise_three_before <= now_three_before;
      end
    end
  end

  // Compare the lower bound signed. An advance under one time increment can raise hold in the
  // clock that shows its entry, and the bound is then negative.
  assign rise_least = now_three_before - rise_late;

  a_hold_advance: assert property (@(posedge clk) disable iff (!rst_n)
    hold_entry_started && (rise_open || rise_now) && !catching_up
        |-> (time_t'(now_two_before - rise_early) > oper_hold_advance
             && $signed({rise_least[TIME_W-1], rise_least}) < $signed({1'b0, oper_hold_advance}))
            || (time_t'(now_two_before - rise_early) > admin_hold_advance
                && $signed({rise_least[TIME_W-1], rise_least}) < $signed({1'b0, admin_hold_advance})))
  else $error("hold rose between %0d and %0d, its entry shows between %0d and %0d, advance %0d",
              $sampled(rise_early), $sampled(rise_late), $sampled(now_three_before),
              $sampled(now_two_before), $sampled(oper_hold_advance));

  // A restart ends only with the last event of the list in force known, and no arm restarts the
  // walk before that
  a_restart_level_known: assert property (@(posedge clk) disable iff (!rst_n) rebuild && running |-> !last_event_pending);
  a_arm_level_known: assert property (@(posedge clk) disable iff (!rst_n) arm_request |-> !last_event_pending);
  c_restart_waits_walk: cover property (@(posedge clk) disable iff (!rst_n) rebuild && $past(last_event_pending, 2));

  // Hold only under a running or armed schedule, and every gate open without one
  a_hold_needs_schedule: assert property (@(posedge clk) disable iff (!rst_n) !running && !change_armed |-> !hold_request);
  a_open_without_schedule: assert property (@(posedge clk) disable iff (!rst_n) !running |-> gate_state == '1);

  // Every slot in use is queued or still arriving
  always_comb begin
    queued_total = '0;
    for (int tc = 0; tc < NUM_TC; tc++) begin
      queued_total = queued_total + (SLOT_W+4)'(queue_count[tc]);
    end
    queued_total = queued_total + (SLOT_W+4)'(lane_active[0]) + (SLOT_W+4)'(lane_active[1]);
  end

  a_slots_accounted: assert property (@(posedge clk) disable iff (!rst_n) queued_total == (SLOT_W+4)'(slots_in_use));
  a_slots_bound: assert property (@(posedge clk) disable iff (!rst_n) slots_in_use <= (SLOT_W+1)'(NUM_SLOTS));

  // Buffer requests held until taken, responses only for reads in flight
  a_read_stable: assert property (@(posedge clk) disable iff (!rst_n) read_valid && !read_ready |=> read_valid && $stable(read_handle));
  a_free_stable: assert property (@(posedge clk) disable iff (!rst_n) free_valid && !free_ready |=> free_valid && $stable(free_handle));
  a_response_expected: assert property (@(posedge clk) disable iff (!rst_n) read_resp_valid |-> reads_outstanding != '0);
  a_stat_stable: assert property (@(posedge clk) disable iff (!rst_n) stat_valid && !stat_ready |=> stat_valid && $stable(stat_event));

  // A tagged oversize drop is signaled in the first clock of its event
  a_drop_report_event: assert property (@(posedge clk) disable iff (!rst_n)
    timestamp_drop_valid |-> stat_valid && stat_event.counter == STAT_COUNTER_W'(DROP_OVERSIZE));
  a_drop_report_first: assert property (@(posedge clk) disable iff (!rst_n)
    timestamp_drop_valid |-> !$past(stat_valid && !stat_ready));
  c_drop_report_stalled: cover property (@(posedge clk) disable iff (!rst_n) timestamp_drop_valid && !stat_ready);

  // Own each cell once, from its flit until its free
  assign flit_taken = in_valid & in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (flit_taken[vc]) begin
          owned[in_flit[vc].handle] <= 1'b1;
        end
      end
      if (free_valid && free_ready) begin
        owned[free_handle] <= 1'b0;
      end
    end
  end

  a_single_flit: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(flit_taken));
  a_cell_new: assert property (@(posedge clk) disable iff (!rst_n) flit_taken[0] |-> !owned[in_flit[0].handle]);
  a_cell_new_be: assert property (@(posedge clk) disable iff (!rst_n) flit_taken[1] |-> !owned[in_flit[1].handle]);
  a_read_owned: assert property (@(posedge clk) disable iff (!rst_n) read_valid && read_ready |-> owned[read_handle]);
  a_free_owned: assert property (@(posedge clk) disable iff (!rst_n) free_valid && free_ready |-> owned[free_handle]);

  // Track a preemptable frame between its first and last beat
  logic preempt_open;
  logic [LINEAR_W-1:0] step_size;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preempt_open <= 1'b0;
    end else if (preempt_tvalid && preempt_tready) begin
      preempt_open <= !preempt_tlast;
    end
  end

  assign step_size = step_offset[LINEAR_W-1] ? -step_offset : step_offset;

  // Corner cases of the schedule
  c_backward_step_in_cycle: cover property (@(posedge clk) disable iff (!rst_n)
    running && step_valid && step_offset[LINEAR_W-1] && step_size < LINEAR_W'(oper_cycle_time));
  c_step_over_cycle: cover property (@(posedge clk) disable iff (!rst_n)
    running && step_valid && step_size > LINEAR_W'(oper_cycle_time));
  c_swap_preempt_held: cover property (@(posedge clk) disable iff (!rst_n)
    swap_event && hold_request && (preempt_open || preempt_tvalid));

endmodule

bind kgw_egress_sched kgw_egress_sched_chk u_egress_sched_chk (
  .clk(clk),
  .rst_n(rst_n),
  .operational(operational),
  .now(now),
  .step_valid(time_bus.step_valid),
  .express_tdata(tx_express_tdata),
  .express_tkeep(tx_express_tkeep),
  .express_tlast(tx_express_tlast),
  .express_tvalid(tx_express_tvalid),
  .express_tready(tx_express_tready),
  .preempt_tdata(tx_preempt_tdata),
  .preempt_tkeep(tx_preempt_tkeep),
  .preempt_tlast(tx_preempt_tlast),
  .preempt_tvalid(tx_preempt_tvalid),
  .preempt_tready(tx_preempt_tready),
  .start_express(start_express),
  .start_preempt(start_preempt),
  .chosen_tc(chosen_tc),
  .gate_state(gate_state),
  .close_time(close_time),
  .close_infinite(close_infinite),
  .wire_time(wire_time),
  .express_mask(u_select.express_mask),
  .staged_desc(staged_desc),
  .staged_stale(staged_stale),
  .running(running),
  .change_armed(change_armed),
  .hold_request(hold_request),
  .swap_event(swap_event),
  .oper_cycle_time(oper_cycle_time),
  .step_offset(time_bus.step_offset),
  .restart_pulse(restart_pulse),
  .rebuild(rebuild),
  .arm_request(arm_request),
  .last_event_pending(last_event_pending),
  .oper_hold_advance(oper_hold_advance),
  .admin_hold_advance(admin_hold_advance),
  .entry_write(entry_write),
  .entry_write_addr(entry_write_addr),
  .entry_write_data(entry_write_data),
  .outputs_follow(u_gate_list.outputs_follow),
  .entry_advance(u_gate_list.advance),
  .settled(u_gate_list.settled),
  .current_entry({u_gate_list.current_bank, u_gate_list.current_index}),
  .in_valid(fabric_in.valid),
  .in_ready(fabric_in.ready),
  .in_flit(fabric_in.flit),
  .queue_count(queue_count),
  .lane_active(u_queues.lane_active),
  .slots_in_use(slots_in_use),
  .read_valid(buffer.read_valid),
  .read_handle(buffer.read_handle),
  .read_ready(buffer.read_ready),
  .read_resp_valid(buffer.read_resp_valid),
  .reads_outstanding(reads_outstanding),
  .free_valid(buffer.free_valid),
  .free_handle(buffer.free_handle),
  .free_ready(buffer.free_ready),
  .stat_valid(stat.valid),
  .stat_event(stat.event_data),
  .stat_ready(stat.ready),
  .timestamp_drop_valid(timestamp_drop_valid)
);
