// Egress frame selection and guard band

module kgw_egress_sched_select
  import kgw_pkg::*;
  import kgw_egress_sched_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input logic operational,
  input time_t now,

  input tc_config_t [NUM_TC-1:0] tc_config,
  input logic [NUM_TC-1:0] gate_state,
  input logic settled,
  input time_t [NUM_TC-1:0] close_time,
  input logic [NUM_TC-1:0] close_infinite,

  input logic [NUM_TC-1:0] fresh,
  input logic [NUM_TC-1:0] queue_empty,
  input frame_desc_t [NUM_TC-1:0] staged_desc,
  input logic [NUM_TC-1:0] staged_stale,
  input logic [NUM_TC-1:0][31:0] wire_time,
  input logic [NUM_TC-1:0] window_check,
  input logic [NUM_TC-1:0][31:0] window_limit,

  input logic express_busy,
  input logic preempt_busy,
  input logic drop_busy,

  output logic [NUM_TC-1:0] consume,
  output logic start_express,
  output logic start_preempt,
  output logic start_drop,
  output logic [TC_W-1:0] chosen_tc,

  output logic stat_valid,
  output stat_event_t stat_event,
  output logic stat_report,
  output logic [7:0] stat_tag,
  input logic stat_ready
);

  // Covers the clocks from the registered time to the first word offered
  localparam time_t START_ALLOWANCE_NS = 32;

  time_t now_ahead;
  time_t [NUM_TC-1:0] deadline;
  logic [NUM_TC-1:0] deadline_infinite;
  logic [NUM_TC-1:0] band_ok;
  logic [NUM_TC-1:0] due;
  logic [NUM_TC-1:0] deficit_ok;
  logic deficit_hold;
  logic [NUM_TC-1:0][DEFICIT_W-1:0] deficit;
  logic [NUM_TC-1:0][DEFICIT_W-1:0] deficit_taken;
  logic [NUM_TC-1:0][DEFICIT_W-1:0] deficit_refilled;

  logic [NUM_TC-1:0] oversize;
  logic [NUM_TC-1:0] window_over;
  logic [NUM_TC-1:0] stale;
  logic [NUM_TC-1:0] eligible;
  logic [NUM_TC-1:0] strict_mask;
  logic [NUM_TC-1:0] express_mask;
  logic [1:0][NUM_TC-1:0] candidates;
  logic [1:0][NUM_TC-1:0] strict_candidates;
  logic [1:0][NUM_TC-1:0] shared_candidates;
  logic [1:0][NUM_TC-1:0] shared_ready;
  logic [2:0] unused_event_count;
  logic [1:0][TC_W-1:0] shared_index;
  logic [1:0] strict_found;
  logic [1:0] shared_found;
  logic [1:0][TC_W-1:0] strict_index;
  logic [1:0] engine_busy;
  logic [1:0] advance_shared;
  logic [1:0][NUM_TC-1:0] from_turn;

  logic [NUM_TC-1:0] staging;
  logic [1:0][NUM_TC-1:0] staging_engine;
  logic [1:0][NUM_TC-1:0] strict_staging;
  logic [1:0][NUM_TC-1:0] shared_staging;
  logic [1:0][NUM_TC-1:0] staging_above;
  logic [1:0][NUM_TC-1:0] staging_ahead;
  logic [NUM_TC-1:0] passed_over;
  logic [1:0] refill_due;

  logic [NUM_TC-1:0] drop_candidates;
  logic [TC_W-1:0] drop_index;
  logic drop_found;

  logic stat_push;
  logic stat_room;
  stat_event_t stat_new;
  logic report_new;
  logic [7:0] tag_new;
  logic replenish;
  logic [NUM_TC-1:0] replenish_mask;
  logic shared_pick;
  logic pick_drop;
  logic pick_express;
  logic pick_preempt;
  logic pick_shared;
  logic may_start;

  // Registered checks, refreshed every clock
  always_ff @(posedge clk) begin
    now_ahead <= now + START_ALLOWANCE_NS;
    for (int tc = 0; tc < NUM_TC; tc++) begin
      deadline[tc] <= close_time[tc] - wire_time[tc];
      deadline_infinite[tc] <= close_infinite[tc];
      band_ok[tc] <= deadline_infinite[tc] || time_reached(deadline[tc], now_ahead);
      due[tc] <= staged_desc[tc].from_host || time_reached(now, staged_desc[tc].container_time);
      window_over[tc] <= window_check[tc] && wire_time[tc] > window_limit[tc];
      deficit_ok[tc] <= deficit[tc] >= DEFICIT_W'(staged_desc[tc].length);
      deficit_taken[tc] <= deficit[tc] - DEFICIT_W'(staged_desc[tc].length);
      deficit_refilled[tc] <= deficit[tc] + DEFICIT_W'(tc_config[tc].quantum);
    end
  end

  // Engine 0 preemptable, engine 1 express
  assign engine_busy[0] = preempt_busy;
  assign engine_busy[1] = express_busy;

  // Find the classes that wait for a staging class. A class whose next head is still being read
  // keeps its place. A strict one holds back the lower strict classes and every shared class of
  // its engine, and a shared one the shared classes after it in the turn. Only registers and gates
  // feed this, to keep it off the choice.
  always_comb begin
    for (int tc = 0; tc < NUM_TC; tc++) begin
      strict_mask[tc] = tc_config[tc].strict;
      express_mask[tc] = tc_config[tc].express;
      staging[tc] = !queue_empty[tc] && !fresh[tc] && gate_state[tc];
    end
    staging_engine[1] = staging & express_mask;
    staging_engine[0] = staging & ~express_mask;
    for (int engine = 0; engine < 2; engine++) begin
      strict_staging[engine] = staging_engine[engine] & strict_mask;
      shared_staging[engine] = staging_engine[engine] & ~strict_mask;
      for (int tc = 0; tc < NUM_TC; tc++) begin
        staging_above[engine][tc] = 1'b0;
        staging_ahead[engine][tc] = 1'b0;
        for (int other = 0; other < NUM_TC; other++) begin
          if (strict_staging[engine][other] && other > tc) begin
            staging_above[engine][tc] = 1'b1;
          end
          if (shared_staging[engine][other] && (from_turn[engine][tc]
              ? from_turn[engine][other] && other < tc : from_turn[engine][other] || other < tc)) begin
            staging_ahead[engine][tc] = 1'b1;
          end
        end
      end
    end
    for (int tc = 0; tc < NUM_TC; tc++) begin
      if (strict_mask[tc]) begin
        passed_over[tc] = staging_above[express_mask[tc]][tc];
      end else begin
        passed_over[tc] = |strict_staging[express_mask[tc]] || staging_ahead[express_mask[tc]][tc];
      end
    end
  end

  // Find the candidates of each engine and the class to drop
  always_comb begin
    for (int tc = 0; tc < NUM_TC; tc++) begin
      oversize[tc] = staged_desc[tc].length > tc_config[tc].max_length || window_over[tc];
      stale[tc] = staged_stale[tc] && !staged_desc[tc].from_host;
      eligible[tc] = fresh[tc] && !oversize[tc] && !stale[tc] && gate_state[tc] && due[tc] && band_ok[tc]
        && !passed_over[tc];
    end
    candidates[1] = eligible & express_mask;
    candidates[0] = eligible & ~express_mask;
    for (int engine = 0; engine < 2; engine++) begin
      if (engine_busy[engine]) begin
        candidates[engine] = '0;
      end
      strict_candidates[engine] = candidates[engine] & strict_mask;
      shared_candidates[engine] = candidates[engine] & ~strict_mask;
      shared_ready[engine] = deficit_hold ? '0 : shared_candidates[engine] & deficit_ok;
      strict_found[engine] = 1'b0;
      strict_index[engine] = '0;
      for (int tc = 0; tc < NUM_TC; tc++) begin
        if (strict_candidates[engine][tc]) begin
          strict_found[engine] = 1'b1;
          strict_index[engine] = TC_W'(tc);
        end
      end

      // Refill only when no class of the engine waits and none has enough deficit
      refill_due[engine] = !strict_found[engine] && !(|strict_staging[engine]) && !(|shared_staging[engine])
        && !deficit_hold && |shared_candidates[engine] && !(|(shared_candidates[engine] & deficit_ok));
    end
    drop_candidates = fresh & (oversize | stale);
    drop_found = 1'b0;
    drop_index = '0;
    for (int tc = NUM_TC - 1; tc >= 0; tc--) begin
      if (drop_candidates[tc]) begin
        drop_found = 1'b1;
        drop_index = TC_W'(tc);
      end
    end
  end

  // Deficit round robin among the shared classes of each engine, from the class after the last one served
  always_comb begin
    for (int engine = 0; engine < 2; engine++) begin
      shared_index[engine] = '0;
      shared_found[engine] = 1'b0;
      for (int tc = 0; tc < NUM_TC; tc++) begin
        if (!shared_found[engine] && shared_ready[engine][tc] && from_turn[engine][tc]) begin
          shared_found[engine] = 1'b1;
          shared_index[engine] = TC_W'(tc);
        end
      end
      for (int tc = 0; tc < NUM_TC; tc++) begin
        if (!shared_found[engine] && shared_ready[engine][tc]) begin
          shared_found[engine] = 1'b1;
          shared_index[engine] = TC_W'(tc);
        end
      end
    end
  end

  // Move each engine's turn past the class it served. The turn is kept as the mask of the classes
  // at or after it, so that no compare with it lies on the choice.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      from_turn <= '1;
    end else begin
      for (int engine = 0; engine < 2; engine++) begin
        if (advance_shared[engine]) begin
          for (int tc = 0; tc < NUM_TC; tc++) begin
            from_turn[engine][tc] <= shared_index[engine] == TC_W'(NUM_TC - 1) || TC_W'(tc) > shared_index[engine];
          end
        end
      end
    end
  end

  // Choose one action per clock: drop, express start, preemptable start, replenish
  always_comb begin
    pick_drop = drop_found && !drop_busy;
    pick_express = 1'b0;
    pick_preempt = 1'b0;
    pick_shared = 1'b0;
    chosen_tc = drop_index;
    if (!pick_drop) begin
      if (strict_found[1]) begin
        pick_express = 1'b1;
        chosen_tc = strict_index[1];
      end else if (|shared_ready[1]) begin
        pick_express = 1'b1;
        pick_shared = 1'b1;
        chosen_tc = shared_index[1];
      end else if (strict_found[0]) begin
        pick_preempt = 1'b1;
        chosen_tc = strict_index[0];
      end else if (|shared_ready[0]) begin
        pick_preempt = 1'b1;
        pick_shared = 1'b1;
        chosen_tc = shared_index[0];
      end
    end
  end

  // Gate the choice with settled and operational only at the end, because settled comes late from
  // the gate list's time compare and the choice would otherwise follow it.
  assign may_start = operational && settled;
  assign start_drop = stat_room && pick_drop;
  assign start_express = stat_room && may_start && pick_express;
  assign start_preempt = stat_room && may_start && pick_preempt;
  assign shared_pick = stat_room && may_start && pick_shared;
  assign advance_shared[1] = shared_pick && pick_express;
  assign advance_shared[0] = shared_pick && pick_preempt;
  assign stat_push = start_drop || start_express || start_preempt;

  // Take the chosen frame, or refill the shared classes of an engine that has nothing to send
  always_comb begin
    consume = '0;
    if (stat_push) begin
      consume[chosen_tc] = 1'b1;
    end
    replenish = 1'b0;
    replenish_mask = '0;
    if (!stat_push && may_start) begin
      if (refill_due[1]) begin
        replenish = 1'b1;
        replenish_mask = shared_candidates[1];
      end else if (refill_due[0]) begin
        replenish = 1'b1;
        replenish_mask = shared_candidates[0];
      end
    end
  end

  // Describe the event of the action
  always_comb begin
    stat_new.set = STAT_SET_PORT;
    stat_new.index = STREAM_W'(PORT);
    stat_new.counter = STAT_FRAMES_OUT;
    report_new = 1'b0;
    tag_new = staged_desc[drop_index].timestamp_tag;
    if (pick_drop && oversize[drop_index]) begin
      stat_new.set = staged_desc[drop_index].from_host ? STAT_SET_PORT : STAT_SET_STREAM;
      stat_new.index = staged_desc[drop_index].from_host ? STREAM_W'(PORT) : staged_desc[drop_index].stream;
      stat_new.counter = STAT_COUNTER_W'(DROP_OVERSIZE);
      report_new = staged_desc[drop_index].timestamp_request;
    end else if (pick_drop) begin
      stat_new.counter = STAT_COUNTER_W'(DROP_TIME_STEP);
    end
  end

  // Deficits, reset when a class runs empty. The new values are registered a clock ahead and
  // are current at every pick or refill, because deficit_hold skips the clock after each one
  // and a staged frame is picked only once fresh.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deficit <= '0;
      deficit_hold <= 1'b0;
    end else begin
      deficit_hold <= replenish || shared_pick;
      for (int tc = 0; tc < NUM_TC; tc++) begin
        if (queue_empty[tc]) begin
          deficit[tc] <= '0;
        end else if (shared_pick && chosen_tc == TC_W'(tc)) begin
          deficit[tc] <= deficit_taken[tc];
        end else if (replenish && replenish_mask[tc]) begin
          deficit[tc] <= deficit_refilled[tc];
        end
      end
    end
  end

  // Statistics events from selection, each drop with its timestamp tag
  kgw_fifo #(
    .WIDTH($bits(stat_event_t) + 9),
    .DEPTH(4)
  ) u_events (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(stat_push),
    .in_ready(stat_room),
    .in_data({report_new, tag_new, stat_new}),
    .out_valid(stat_valid),
    .out_ready(stat_ready),
    .out_data({stat_report, stat_tag, stat_event}),
    .count(unused_event_count)
  );

endmodule
