// Egress cycle timer

module kgw_egress_sched_timer
  import kgw_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic operational,
  input logic [LINEAR_W-1:0] now,
  input logic step_valid,
  input logic [LINEAR_W-1:0] step_offset,

  input logic [31:0] admin_cycle_time,
  input logic [LINEAR_W-1:0] admin_base_time,
  input logic [31:0] admin_hold_advance,
  input logic [31:0] admin_release_advance,
  input time_t packing_lead,
  input logic arm_request,

  input logic swap_event,
  input logic last_event_pending,

  output logic running,
  output logic admin_bank,
  output logic [31:0] oper_cycle_time,
  output logic [LINEAR_W-1:0] oper_base_time,
  output logic [31:0] oper_hold_advance,
  output logic [31:0] oper_release_advance,
  output logic arming,
  output logic change_armed,
  output logic [LINEAR_W-1:0] next_base_time,
  output logic swap_near,
  output logic swap_near_rise,
  output logic step_pending,
  output logic restarting,
  output logic rebuild,
  output time_t rebuild_start,
  output logic restart_pulse,
  output logic [31:0] restart_count
);

  // Margin added to lead and arming time before the adjusted base time
  localparam logic [LINEAR_W-1:0] CHANGE_MARGIN_NS = LINEAR_W'(4096);
  localparam int unsigned HALF_W = LINEAR_W / 2;

  typedef enum logic [2:0] {
    ARM_IDLE,
    ARM_LEAD,
    ARM_MARGIN,
    ARM_COMPARE,
    ARM_DIVIDE,
    ARM_ROUND,
    ARM_FINISH
  } arm_state_e;

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_SAMPLE,
    STEP_OFFSET,
    STEP_DIVIDE,
    STEP_START,
    STEP_REBUILD
  } step_state_e;

  arm_state_e arm_state;
  step_state_e step_state;

  logic [LINEAR_W-1:0] arm_target;
  logic [HALF_W:0] target_low;
  logic [HALF_W-1:0] target_high;
  logic [HALF_W-1:0] target_high_up;
  logic [HALF_W-1:0] arm_high_up;
  logic [HALF_W:0] round_low;
  logic [LINEAR_W-1:0] arm_difference;
  logic [HALF_W:0] difference_low;
  logic [HALF_W-1:0] difference_high;
  logic [HALF_W-1:0] difference_high_up;
  logic [HALF_W-1:0] difference_high_down;
  logic [HALF_W-1:0] difference_high_plain;
  logic [HALF_W-1:0] difference_high_borrowed;
  logic [31:0] arm_round_up;

  logic [LINEAR_W-1:0] step_cycle;
  logic [LINEAR_W-1:0] step_reach;
  logic [LINEAR_W-1:0] step_past_base;
  logic step_large;
  logic step_restart;
  logic step_swap;
  time_t restart_now;
  logic [LINEAR_W-1:0] restart_difference;
  logic [HALF_W:0] restart_low;
  logic [HALF_W-1:0] restart_high_plain;
  logic [HALF_W-1:0] restart_high_borrowed;
  logic [LINEAR_W-1:0] restart_ahead;
  logic [HALF_W:0] ahead_low;
  logic [HALF_W-1:0] ahead_high_plain;
  logic [HALF_W-1:0] ahead_high_borrowed;
  logic restart_before_base;
  logic [31:0] restart_back;
  time_t cycle_start;

  logic [LINEAR_W-1:0] near_difference;
  logic [HALF_W:0] near_low;
  logic [HALF_W-1:0] near_high_plain;
  logic [HALF_W-1:0] near_high_borrowed;
  logic near_now;

  logic divider_start;
  logic divider_start_step;
  logic divider_start_arm;
  logic [LINEAR_W-1:0] divider_dividend;
  logic [31:0] divider_divisor;
  logic divider_busy;
  logic divider_done;
  logic [LINEAR_W-1:0] unused_quotient;
  logic [31:0] divider_remainder;
  logic divider_for_step;

  // Divider shared by arming and restart, restart first
  assign divider_start_step = step_state == STEP_OFFSET && running && !divider_busy;
  assign divider_start_arm = arm_state == ARM_COMPARE && !arm_difference[LINEAR_W-1] && arm_difference != '0 && !divider_busy
    && !divider_start_step;
  assign divider_start = divider_start_step || divider_start_arm;
  assign divider_dividend = !divider_start_step ? arm_difference
                          : restart_before_base ? restart_ahead : restart_difference;
  assign divider_divisor = divider_start_step ? oper_cycle_time : admin_cycle_time;

  kgw_egress_sched_divider u_divider (
    .clk(clk),
    .rst_n(rst_n),
    .start(divider_start),
    .dividend(divider_dividend),
    .divisor(divider_divisor),
    .busy(divider_busy),
    .done(divider_done),
    .quotient(unused_quotient),
    .remainder(divider_remainder)
  );

  // Note which side started the divider
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divider_for_step <= 1'b0;
    end else if (divider_start) begin
      divider_for_step <= divider_start_step;
    end
  end

  // Arm at the first admin boundary at or after arm time plus lead plus margin
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_state <= ARM_IDLE;
    end else begin
      unique case (arm_state)
        ARM_IDLE: begin
          if (arm_request) begin
            arm_state <= ARM_LEAD;
          end
        end
        ARM_LEAD: arm_state <= ARM_MARGIN;
        ARM_MARGIN: arm_state <= ARM_COMPARE;
        ARM_COMPARE: begin
          if (arm_difference[LINEAR_W-1] || arm_difference == '0) begin
            arm_state <= ARM_FINISH;
          end else if (divider_start_arm) begin
            arm_state <= ARM_DIVIDE;
          end
        end
        ARM_DIVIDE: begin
          if (divider_done && !divider_for_step) begin
            arm_state <= ARM_ROUND;
          end
        end
        ARM_ROUND: arm_state <= ARM_FINISH;
        ARM_FINISH: arm_state <= ARM_IDLE;
        default: arm_state <= ARM_IDLE;
      endcase
    end
  end

  // Arming sums, in halves
  always_ff @(posedge clk) begin
    unique case (arm_state)
      ARM_IDLE: begin
        target_low <= {1'b0, now[HALF_W-1:0]} + (HALF_W + 1)'(packing_lead);
        target_high <= now[LINEAR_W-1:HALF_W];
        target_high_up <= now[LINEAR_W-1:HALF_W] + 1'b1;
      end
      ARM_LEAD: begin
        target_low <= {1'b0, arm_target[HALF_W-1:0]} + (HALF_W + 1)'(CHANGE_MARGIN_NS);
        target_high <= arm_target[LINEAR_W-1:HALF_W];
        target_high_up <= arm_target[LINEAR_W-1:HALF_W] + 1'b1;
      end
      ARM_MARGIN: begin
        arm_high_up <= arm_target[LINEAR_W-1:HALF_W] + 1'b1;
        difference_low <= {1'b0, arm_target[HALF_W-1:0]} + {1'b0, ~admin_base_time[HALF_W-1:0]} + 1'b1;
        difference_high <= target_high - admin_base_time[LINEAR_W-1:HALF_W];
        difference_high_up <= target_high_up - admin_base_time[LINEAR_W-1:HALF_W];
        difference_high_down <= target_high + ~admin_base_time[LINEAR_W-1:HALF_W];
        arm_round_up <= '0;
      end
      ARM_DIVIDE: begin
        if (divider_done && !divider_for_step) begin
          arm_round_up <= (divider_remainder == '0) ? '0 : admin_cycle_time - divider_remainder;
        end
      end
      default: begin
      end
    endcase
  end

  // Pick the upper half of the difference by the lower carries, so no carry crosses the
  // middle. This relies on target_low holding through ARM_MARGIN and ARM_COMPARE.
  assign difference_high_plain = target_low[HALF_W] ? difference_high_up : difference_high;
  assign difference_high_borrowed = target_low[HALF_W] ? difference_high : difference_high_down;
  assign arm_difference = {difference_low[HALF_W] ? difference_high_plain : difference_high_borrowed,
                           difference_low[HALF_W-1:0]};

  // Keep the arming sums as registered halves, the upper half picked by the lower carry
  assign arm_target = {target_low[HALF_W] ? target_high_up : target_high, target_low[HALF_W-1:0]};
  assign round_low = {1'b0, arm_target[HALF_W-1:0]} + {1'b0, arm_round_up};

  // Decide in the clock of the step, so that the packer hears the restart in the next clock
  always_comb begin
    step_cycle = {32'd0, running ? oper_cycle_time : admin_cycle_time};
    step_reach = step_offset + step_cycle;
    step_large = (!step_offset[LINEAR_W-1] && step_offset > step_cycle) || (step_offset[LINEAR_W-1] && step_reach[LINEAR_W-1]);
    step_past_base = now - next_base_time;
    step_restart = step_valid && operational && step_large && (running || change_armed);
    step_swap = step_restart && change_armed && !step_past_base[LINEAR_W-1];
  end

  // Restart after a step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_state <= STEP_IDLE;
      restart_pulse <= 1'b0;
      rebuild <= 1'b0;
      restart_count <= '0;
    end else begin
      restart_pulse <= step_restart;
      rebuild <= 1'b0;

      // Count each restart a clock late, from its pulse, to keep the step compare off the counter
      if (restart_pulse) begin
        restart_count <= restart_count + 1'b1;
      end
      unique case (step_state)
        STEP_IDLE: begin
          if (step_restart) begin
            step_state <= STEP_SAMPLE;
          end
        end
        STEP_SAMPLE: step_state <= STEP_OFFSET;
        STEP_OFFSET: begin
          if (!running) begin
            step_state <= STEP_REBUILD;
          end else if (divider_start_step) begin
            step_state <= STEP_DIVIDE;
          end
        end
        STEP_DIVIDE: begin
          if (divider_done && divider_for_step) begin
            step_state <= STEP_START;
          end
        end
        STEP_START: step_state <= STEP_REBUILD;

        // Wait until the list in force has been walked through one cycle, so that the rebuild
        // starts from the level of its last event
        STEP_REBUILD: begin
          if (!last_event_pending) begin
            rebuild <= 1'b1;
            step_state <= STEP_IDLE;
          end
        end
        default: step_state <= STEP_IDLE;
      endcase

      // Measure again after a step that comes during a restart, because the cycle start found so
      // far belongs to the time before that step
      if (step_valid && step_state != STEP_IDLE) begin
        step_state <= STEP_SAMPLE;
        rebuild <= 1'b0;
      end
    end
  end

  // Find the start of the running cycle. Before the base time the divider takes the distance
  // to the base, and the cycle start is rounded down from the new time.
  always_ff @(posedge clk) begin
    unique case (step_state)
      STEP_SAMPLE: begin
        restart_now <= now[TIME_W-1:0];
        restart_low <= {1'b0, now[HALF_W-1:0]} + {1'b0, ~oper_base_time[HALF_W-1:0]} + 1'b1;
        restart_high_plain <= now[LINEAR_W-1:HALF_W] - oper_base_time[LINEAR_W-1:HALF_W];
        restart_high_borrowed <= now[LINEAR_W-1:HALF_W] + ~oper_base_time[LINEAR_W-1:HALF_W];
        ahead_low <= {1'b0, oper_base_time[HALF_W-1:0]} + {1'b0, ~now[HALF_W-1:0]} + 1'b1;
        ahead_high_plain <= oper_base_time[LINEAR_W-1:HALF_W] - now[LINEAR_W-1:HALF_W];
        ahead_high_borrowed <= oper_base_time[LINEAR_W-1:HALF_W] + ~now[LINEAR_W-1:HALF_W];
      end
      STEP_OFFSET: begin
        cycle_start <= oper_base_time[TIME_W-1:0];
      end
      STEP_DIVIDE: begin
        if (divider_done && divider_for_step) begin
          if (!restart_before_base) begin
            restart_back <= divider_remainder;
          end else if (divider_remainder == '0) begin
            restart_back <= '0;
          end else begin
            restart_back <= oper_cycle_time - divider_remainder;
          end
        end
      end
      STEP_START: begin
        cycle_start <= restart_now - restart_back;
      end
      default: begin
      end
    endcase
  end

  // Timer status
  assign rebuild_start = cycle_start;
  assign step_pending = step_valid && step_state == STEP_IDLE;
  assign restarting = step_state != STEP_IDLE;
  assign arming = arm_state != ARM_IDLE;

  // Adjusted base time within wrap-safe reach of the gate list
  assign near_now = near_difference[LINEAR_W-1] || near_difference[LINEAR_W-1:30] == '0;

  // Register both upper halves of each 64-bit difference, so no carry crosses the middle
  always_ff @(posedge clk) begin
    near_low <= {1'b0, next_base_time[HALF_W-1:0]} + {1'b0, ~now[HALF_W-1:0]} + 1'b1;
    near_high_plain <= next_base_time[LINEAR_W-1:HALF_W] - now[LINEAR_W-1:HALF_W];
    near_high_borrowed <= next_base_time[LINEAR_W-1:HALF_W] + ~now[LINEAR_W-1:HALF_W];
  end

  // Join the halves
  assign near_difference = {near_low[HALF_W] ? near_high_plain : near_high_borrowed,
                            near_low[HALF_W-1:0]};
  assign restart_difference = {restart_low[HALF_W] ? restart_high_plain : restart_high_borrowed,
                               restart_low[HALF_W-1:0]};
  assign restart_ahead = {ahead_low[HALF_W] ? ahead_high_plain : ahead_high_borrowed, ahead_low[HALF_W-1:0]};
  assign restart_before_base = restart_difference[LINEAR_W-1];

  // Operating schedule, armed change and swap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      admin_bank <= 1'b0;
      oper_cycle_time <= 32'd1_000_000;
      oper_base_time <= '0;
      oper_hold_advance <= '0;
      oper_release_advance <= '0;
      change_armed <= 1'b0;
      next_base_time <= '0;
      swap_near <= 1'b0;
      swap_near_rise <= 1'b0;
    end else begin
      swap_near_rise <= 1'b0;
      if (arm_state == ARM_COMPARE && (arm_difference[LINEAR_W-1] || arm_difference == '0)) begin
        next_base_time <= admin_base_time;
      end else if (arm_state == ARM_ROUND) begin
        next_base_time <= {round_low[HALF_W] ? arm_high_up : arm_target[LINEAR_W-1:HALF_W],
                           round_low[HALF_W-1:0]};
      end else if (arm_state == ARM_FINISH) begin
        change_armed <= 1'b1;
      end

      if (change_armed && !swap_near && near_now && arm_state == ARM_IDLE && !restarting) begin
        swap_near <= 1'b1;
        swap_near_rise <= 1'b1;
      end

      if (swap_event || step_swap) begin
        running <= 1'b1;
        admin_bank <= !admin_bank;
        oper_cycle_time <= admin_cycle_time;
        oper_base_time <= next_base_time;
        oper_hold_advance <= admin_hold_advance;
        oper_release_advance <= admin_release_advance;
        change_armed <= 1'b0;
        swap_near <= 1'b0;
      end else if (step_restart) begin
        swap_near <= 1'b0;
      end
    end
  end

endmodule
