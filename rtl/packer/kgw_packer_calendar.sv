// Packer slot calendar

module kgw_packer_calendar
  import kgw_pkg::*;
  import kgw_packer_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          operational,

  // Time and the port cycle timer
  input  logic [LINEAR_W-1:0]           linear_ns,
  input  logic                          running,
  input  logic [31:0]                   cycle_time,
  input  logic [LINEAR_W-1:0]           base_time,
  input  time_t                         packing_lead,
  input  logic                          change_armed,
  input  logic [31:0]                   next_cycle_time,
  input  logic [LINEAR_W-1:0]           next_base_time,
  input  logic                          restart,
  input  logic [NUM_PORTS-1:0][2:0]     restart_count,

  // Admin bank access
  input  logic                          admin_valid,
  input  logic                          admin_write,
  input  logic [CAL_INDEX_W-1:0]        admin_index,
  input  logic [CAL_ENTRY_W-1:0]        admin_wdata,
  output logic [CAL_ENTRY_W-1:0]        admin_rdata,
  input  logic                          admin_length_write,
  input  logic [CAL_LENGTH_W-1:0]       admin_length_wdata,
  output logic [CAL_LENGTH_W-1:0]       admin_length,
  output logic [CAL_LENGTH_W-1:0]       operating_length,
  output logic                          operating_bank,
  output logic                          active,

  // Fired slots
  output logic                          fire_valid,
  input  logic                          fire_ready,
  output slot_fire_t                    fire_data
);

  typedef enum logic [3:0] {
    CAL_IDLE,
    CAL_START,
    CAL_SAMPLE,
    CAL_POSITION,
    CAL_DIVIDE,
    CAL_ALIGN,
    CAL_ALIGN_UP,
    CAL_FETCH,
    CAL_LOAD,
    CAL_SUM,
    CAL_CHECK,
    CAL_ADVANCE,
    CAL_NEXT_CYCLE,
    CAL_SWAP_WAIT
  } cal_state_e;

  localparam int unsigned HALF_W = LINEAR_W / 2;

  // Compare two 64-bit times by their halves, which keeps the compare off one long chain
  function automatic logic at_or_after(input logic [LINEAR_W-1:0] time_a,
                                       input logic [LINEAR_W-1:0] time_b);
    return (time_a[LINEAR_W-1:HALF_W] > time_b[LINEAR_W-1:HALF_W])
           || ((time_a[LINEAR_W-1:HALF_W] == time_b[LINEAR_W-1:HALF_W])
               && (time_a[HALF_W-1:0] >= time_b[HALF_W-1:0]));
  endfunction

  cal_state_e state;

  logic [LINEAR_W-1:0] linear_held;
  logic [LINEAR_W-1:0] next_base_held;
  logic                change_seen;
  logic [HALF_W-1:0]   linear_held_up;
  logic [HALF_W:0]     shifted_low;
  time_t               firing_lead;
  time_t               lead_held;
  logic [LINEAR_W-1:0] shifted_time;
  logic [LINEAR_W-1:0] snapshot_time;
  logic [LINEAR_W-1:0] position_base;
  logic [LINEAR_W-1:0] position_offset;
  logic                position_after;
  logic                position_before;
  logic                divide_before;
  logic [HALF_W:0]     ahead_low;
  logic [HALF_W-1:0]   ahead_high_plain;
  logic [HALF_W-1:0]   ahead_high_carried;
  logic [HALF_W-1:0]   ahead_high;
  logic [LINEAR_W-1:0] position_ahead;
  logic [31:0]         position_remainder;
  logic                position_unequal;
  logic [HALF_W:0]     offset_low;
  logic [HALF_W:0]     offset_high_plain;
  logic [HALF_W:0]     offset_high_carried;
  logic [HALF_W:0]     offset_high;
  logic [LINEAR_W-1:0] cycle_start;
  logic [HALF_W:0]     start_less_lead;
  logic                start_reached;
  logic [HALF_W-1:0]   snapshot_high_down;
  logic [HALF_W-1:0]   snapshot_high_up;
  logic [HALF_W-1:0]   cycle_high_up;
  logic [HALF_W:0]     align_low;
  logic [HALF_W:0]     cycle_sum_low;
  logic [HALF_W:0]     due_low;
  logic [LINEAR_W-1:0] aligned_start;
  logic [LINEAR_W-1:0] aligned_up_start;
  logic [LINEAR_W-1:0] next_start;
  logic [LINEAR_W-1:0] due_time;
  logic [31:0]         own_cycle_time;
  logic [LINEAR_W-1:0] own_base_time;
  logic [CAL_LENGTH_W-1:0] slot_index;
  logic [CAL_LENGTH_W-1:0] bank_length [2];
  stream_t             due_stream;
  time_t               due_offset;
  logic                swap_done;
  logic                swap_missed;
  logic                change_pending;
  logic [LINEAR_W-1:0] pending_base;
  logic [31:0]         pending_cycle_time;
  logic                swap_armed;
  logic [LINEAR_W-1:0] swap_base;
  logic                shifted_at_swap;
  logic                next_start_at_swap;
  logic                due_at_swap;
  logic [31:0]         swap_cycle_time;
  logic                fired_any;
  logic [LINEAR_W-1:0] last_fired;
  logic                replay_active;
  logic [LINEAR_W-1:0] replay_limit;
  logic [LINEAR_W-1:0] replay_floor;
  logic [LINEAR_W-1:0] linear_before;
  logic                replayed;
  logic                armed;
  logic                counting;

  logic                divider_start;
  logic                divider_done;
  logic [31:0]         remainder;

  logic [1:0]                  bank_en;
  logic [1:0]                  bank_we;
  logic [CAL_INDEX_W-1:0]      bank_addr [2];
  logic [CAL_ENTRY_W-1:0]      bank_rdata [2];
  logic                        counter_read;
  logic                        admin_read_bank;
  logic [CAL_ENTRY_W-1:0]      slot_entry;

  logic fifo_in_valid;
  logic fifo_in_ready;
  slot_fire_t fifo_in_data;

  // Shift time by the lead less the intake allowance, from registered inputs
  // The upper half plus one is registered with the time, so the sum is one 32-bit carry chain
  // and a select.
  assign shifted_low = {1'b0, linear_held[HALF_W-1:0]} + (HALF_W + 1)'(lead_held);

  // Hold the adjusted base time a clock after the timer
  // The change counts as armed from the clock after change_armed rises, so the held value is
  // current whenever it is read.
  always_ff @(posedge clk) begin
    next_base_held <= next_base_time;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      change_seen <= 1'b0;
    end else begin
      change_seen <= change_armed;
    end
  end

  // Take the intake allowance off the lead
  // A lead below the allowance gives 0, so that the shifted time never falls behind linear_ns.
  always_ff @(posedge clk) begin
    firing_lead <= (packing_lead > INTAKE_ALLOWANCE) ? packing_lead - INTAKE_ALLOWANCE : '0;
  end

  // Register the time, the lead and the shifted time
  // The time before a step is the later of the last two held times.
  always_ff @(posedge clk) begin
    linear_before <= linear_held;
    linear_held <= linear_ns;
    linear_held_up <= linear_ns[LINEAR_W-1:HALF_W] + 1'b1;
    lead_held <= firing_lead;
    shifted_time <= {shifted_low[HALF_W] ? linear_held_up : linear_held[LINEAR_W-1:HALF_W],
                     shifted_low[HALF_W-1:0]};
  end

  // Compare the next shifted time with the cycle start a clock ahead
  // linear_held + lead >= cycle_start is tested as linear_held >= cycle_start - lead, with the
  // low half of the difference registered from firing_lead, which lead_held follows a clock
  // later. The flag is exact when cycle_start has held for the two clocks before its use, as it
  // has in CAL_NEXT_CYCLE, which is entered only through CAL_FETCH and CAL_ADVANCE. It differs
  // from the 64-bit compare only if linear_ns + firing_lead passes 2^64.
  always_ff @(posedge clk) begin
    start_less_lead <= {1'b0, cycle_start[HALF_W-1:0]} - {1'b0, firing_lead};
    if (start_less_lead[HALF_W]) begin
      start_reached <= (linear_held[LINEAR_W-1:HALF_W] >= cycle_start[LINEAR_W-1:HALF_W])
                       || ((linear_held_up == cycle_start[LINEAR_W-1:HALF_W])
                           && (linear_held[HALF_W-1:0] >= start_less_lead[HALF_W-1:0]));
    end else begin
      start_reached <= (linear_held[LINEAR_W-1:HALF_W] > cycle_start[LINEAR_W-1:HALF_W])
                       || ((linear_held[LINEAR_W-1:HALF_W] == cycle_start[LINEAR_W-1:HALF_W])
                           && (linear_held[HALF_W-1:0] >= start_less_lead[HALF_W-1:0]));
    end
  end

  // Treat a change as armed until this counter has swapped to it
  assign armed = change_armed && change_seen && !swap_done;

  // The timer can take a change before the counter has swapped to it
  // A forward step past the adjusted base time makes the timer swap and drop change_armed early.
  // With a restart the counter swaps banks in that clock. Without one the counter keeps the
  // change pending, fires the old slots due before the base time and swaps there as usual.
  // swap_missed keeps the change armed in the clock of the fall, before change_pending is set,
  // or a swap wait would leave without loading cycle_start.
  assign swap_missed = change_seen && !change_armed && !swap_done && running;
  assign swap_armed = armed || change_pending || swap_missed;
  assign swap_base = change_pending ? pending_base : next_base_held;

  // Compare with both base times and let change_pending pick the outcome, so the select of the
  // base does not lie in front of the compares
  assign shifted_at_swap = change_pending ? at_or_after(shifted_time, pending_base)
                                          : at_or_after(shifted_time, next_base_held);
  assign next_start_at_swap = change_pending ? at_or_after(next_start, pending_base)
                                             : at_or_after(next_start, next_base_held);
  assign due_at_swap = change_pending ? at_or_after(due_time, pending_base)
                                      : at_or_after(due_time, next_base_held);
  assign swap_cycle_time = change_pending ? pending_cycle_time : next_cycle_time;

  // A slot after the time before the step and at or before the last one fired was built already
  // and still waits at the egress, so it is not built again. Slots whose time had passed before
  // a backward step come round again in the new time and fire.
  assign replayed = replay_active && at_or_after(replay_limit, due_time)
                    && !at_or_after(replay_floor, due_time);

  // Count while the timer runs or a change is armed
  // The timer raises running only at its gate list swap, which comes the lead less the intake
  // allowance after the calendar swap, so the first change after reset is counted while running
  // is still low.
  assign counting = operational && (running ? (cycle_time != '0) : change_armed);

  assign admin_length = bank_length[!operating_bank];
  assign operating_length = bank_length[operating_bank];
  assign active = (state != CAL_IDLE);

  // Give the counter the operating bank and the table side the other
  assign counter_read = (state == CAL_FETCH) && (slot_index < bank_length[operating_bank]);

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      if (1'(bank) == operating_bank) begin
        bank_en[bank] = counter_read;
        bank_we[bank] = 1'b0;
        bank_addr[bank] = slot_index[CAL_INDEX_W-1:0];
      end else begin
        bank_en[bank] = admin_valid;
        bank_we[bank] = admin_write;
        bank_addr[bank] = admin_index;
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    kgw_ram_sp #(
      .DEPTH(CAL_DEPTH),
      .WIDTH(CAL_ENTRY_W)
    ) u_bank (
      .clk(clk),
      .en(bank_en[bank]),
      .we(bank_we[bank]),
      .addr(bank_addr[bank]),
      .wdata(admin_wdata),
      .rdata(bank_rdata[bank])
    );
  end

  // Remember which bank the admin read went to
  always_ff @(posedge clk) begin
    if (admin_valid && !admin_write) begin
      admin_read_bank <= !operating_bank;
    end
  end

  assign admin_rdata = bank_rdata[admin_read_bank];
  assign slot_entry = bank_rdata[operating_bank];

  // Find the cycle position after a start or restart
  kgw_packer_divider #(
    .DIVIDEND_W(LINEAR_W),
    .DIVISOR_W(32)
  ) u_divider (
    .clk(clk),
    .rst_n(rst_n),
    .start(divider_start),
    .dividend(position_before ? position_ahead : position_offset),
    .divisor(own_cycle_time),
    .done(divider_done),
    .remainder(remainder)
  );

  assign divider_start = (state == CAL_POSITION) && (position_after || position_before);

  // Step the counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CAL_IDLE;
      operating_bank <= 1'b0;
      bank_length[0] <= '0;
      bank_length[1] <= '0;
      slot_index <= '0;
      swap_done <= 1'b0;
      change_pending <= 1'b0;
      fired_any <= 1'b0;
      last_fired <= '0;
      replay_active <= 1'b0;
      replay_limit <= '0;
      replay_floor <= '0;
    end else begin
      if (!change_armed) begin
        swap_done <= 1'b0;
      end

      if ((swap_missed || change_pending) && restart) begin
        operating_bank <= !operating_bank;
        change_pending <= 1'b0;
      end else if (swap_missed) begin
        change_pending <= 1'b1;
        pending_base <= next_base_held;
        pending_cycle_time <= next_cycle_time;
      end

      // Remember the last container time fired, and after a restart skip slots up to it
      // A backward step of more than a cycle moves the counter back over slots already built.
      if (fifo_in_valid && fifo_in_ready) begin
        fired_any <= 1'b1;
        last_fired <= due_time;
      end
      if (restart) begin
        replay_active <= fired_any;
        replay_limit <= last_fired;
        replay_floor <= at_or_after(linear_held, linear_before) ? linear_held : linear_before;
      end

      if (admin_length_write) begin
        bank_length[!operating_bank] <= admin_length_wdata;
      end

      if (!counting) begin
        state <= CAL_IDLE;
      end else if (restart) begin
        state <= CAL_START;
      end else begin
        unique case (state)
          CAL_IDLE: begin
            state <= CAL_START;
          end

          CAL_START: begin
            slot_index <= '0;
            if (!running && armed) begin
              state <= CAL_SWAP_WAIT;
            end else begin
              state <= CAL_SAMPLE;
            end
          end

          CAL_SAMPLE: begin
            state <= CAL_POSITION;
          end

          CAL_POSITION: begin
            if (position_after || position_before) begin
              state <= CAL_DIVIDE;
            end else begin
              state <= CAL_FETCH;
            end
          end

          CAL_DIVIDE: begin
            if (divider_done) begin
              state <= CAL_ALIGN;
            end
          end

          CAL_ALIGN: begin
            state <= CAL_ALIGN_UP;
          end

          CAL_ALIGN_UP: begin
            state <= CAL_FETCH;
          end

          CAL_FETCH: begin
            if (counter_read) begin
              state <= CAL_LOAD;
            end else begin
              state <= CAL_ADVANCE;
            end
          end

          CAL_LOAD: begin
            state <= CAL_SUM;
          end

          CAL_SUM: begin
            state <= CAL_CHECK;
          end

          CAL_CHECK: begin
            if (swap_armed && due_at_swap) begin
              state <= CAL_SWAP_WAIT;
            end else if (replayed) begin
              slot_index <= slot_index + 1'b1;
              state <= CAL_FETCH;
            end else if (shifted_time >= due_time && fifo_in_ready) begin
              slot_index <= slot_index + 1'b1;
              state <= CAL_FETCH;
            end
          end

          CAL_ADVANCE: begin
            state <= CAL_NEXT_CYCLE;
          end

          CAL_NEXT_CYCLE: begin
            if (swap_armed && next_start_at_swap) begin
              state <= CAL_SWAP_WAIT;
            end else if (start_reached) begin
              slot_index <= '0;
              state <= CAL_FETCH;
            end
          end

          // Start over from the timer's base time if the change is gone without a swap
          CAL_SWAP_WAIT: begin
            if (!swap_armed) begin
              state <= CAL_START;
            end else if (shifted_at_swap) begin
              operating_bank <= !operating_bank;
              swap_done <= 1'b1;
              change_pending <= 1'b0;
              slot_index <= '0;
              state <= CAL_FETCH;
            end
          end

          default: begin
            state <= CAL_IDLE;
          end
        endcase
      end
    end
  end

  // Subtract the base time as registered 32-bit halves, the upper one picked by the lower carry
  assign offset_high = offset_low[HALF_W] ? offset_high_carried : offset_high_plain;
  assign position_offset = {offset_high[HALF_W-1:0], offset_low[HALF_W-1:0]};
  assign position_after = offset_high[HALF_W] && position_unequal;

  // Subtract the time from the base time the same way, for a restart before the base time
  assign ahead_high = ahead_low[HALF_W] ? ahead_high_carried : ahead_high_plain;
  assign position_ahead = {ahead_high, ahead_low[HALF_W-1:0]};
  assign position_before = !offset_high[HALF_W];

  // Split the 64-bit sums into halves
  // The upper half plus or minus one is registered a clock ahead, so each sum is one 32-bit
  // carry chain and a select. Only CAL_ALIGN_UP sums cycle_start in the clock after it is
  // written, so CAL_ALIGN loads the incremented upper half for it.
  assign align_low = {1'b0, snapshot_time[HALF_W-1:0]} - {1'b0, position_remainder};
  assign aligned_start[HALF_W-1:0] = align_low[HALF_W-1:0];
  assign aligned_start[LINEAR_W-1:HALF_W] = align_low[HALF_W] ? snapshot_high_down
                                                              : snapshot_time[LINEAR_W-1:HALF_W];

  assign cycle_sum_low = {1'b0, cycle_start[HALF_W-1:0]} + {1'b0, own_cycle_time};
  assign aligned_up_start[HALF_W-1:0] = cycle_sum_low[HALF_W-1:0];
  assign aligned_up_start[LINEAR_W-1:HALF_W] = cycle_sum_low[HALF_W] ? cycle_high_up
                                                                    : cycle_start[LINEAR_W-1:HALF_W];

  assign due_low = {1'b0, cycle_start[HALF_W-1:0]} + (HALF_W + 1)'(due_offset);

  always_ff @(posedge clk) begin
    snapshot_high_down <= snapshot_time[LINEAR_W-1:HALF_W] - 1'b1;
    snapshot_high_up <= snapshot_time[LINEAR_W-1:HALF_W] + 1'b1;
    if (state == CAL_ALIGN) begin
      cycle_high_up <= align_low[HALF_W] ? snapshot_time[LINEAR_W-1:HALF_W] : snapshot_high_up;
    end else begin
      cycle_high_up <= cycle_start[LINEAR_W-1:HALF_W] + 1'b1;
    end
  end

  // Do the cycle arithmetic, one wide add per clock
  always_ff @(posedge clk) begin
    unique case (state)
      // Take the armed change's cycle while the timer is not running yet
      CAL_START: begin
        own_cycle_time <= running ? cycle_time : next_cycle_time;
        own_base_time <= running ? base_time : next_base_time;
      end

      // The shifted time now includes a step seen with the restart
      // Take the base time and the offset from it in this clock, so the divider loads registers.
      CAL_SAMPLE: begin
        snapshot_time <= shifted_time;
        position_base <= own_base_time;
        offset_low <= {1'b0, shifted_time[HALF_W-1:0]} + {1'b0, ~own_base_time[HALF_W-1:0]} + 1'b1;
        offset_high_plain <= {1'b0, shifted_time[LINEAR_W-1:HALF_W]}
                             + {1'b0, ~own_base_time[LINEAR_W-1:HALF_W]};
        offset_high_carried <= {1'b0, shifted_time[LINEAR_W-1:HALF_W]}
                               + {1'b0, ~own_base_time[LINEAR_W-1:HALF_W]} + 1'b1;
        position_unequal <= shifted_time != own_base_time;
        ahead_low <= {1'b0, own_base_time[HALF_W-1:0]} + {1'b0, ~shifted_time[HALF_W-1:0]} + 1'b1;
        ahead_high_plain <= own_base_time[LINEAR_W-1:HALF_W] + ~shifted_time[LINEAR_W-1:HALF_W];
        ahead_high_carried <= own_base_time[LINEAR_W-1:HALF_W] + ~shifted_time[LINEAR_W-1:HALF_W] + 1'b1;
      end

      CAL_POSITION: begin
        cycle_start <= position_base;
        divide_before <= position_before;
      end

      // Turn the distance to a later base time into the remainder past a cycle start
      // Before the base time the divider takes base - time, whose remainder r gives the cycle start
      // time + r. Loading c - r makes the alignment below give the same start as for a later time.
      CAL_DIVIDE: begin
        if (divider_done) begin
          if (!divide_before) begin
            position_remainder <= remainder;
          end else if (remainder == '0) begin
            position_remainder <= '0;
          end else begin
            position_remainder <= own_cycle_time - remainder;
          end
        end
      end

      CAL_ALIGN: begin
        cycle_start <= aligned_start;
      end

      CAL_ALIGN_UP: begin
        if (position_remainder != '0) begin
          cycle_start <= aligned_up_start;
        end
      end

      // Register the bank output before the wide add
      CAL_LOAD: begin
        due_offset <= slot_entry[TIME_W-1:0];
        due_stream <= slot_entry[CAL_ENTRY_W-1:TIME_W];
      end

      CAL_SUM: begin
        due_time[HALF_W-1:0] <= due_low[HALF_W-1:0];
        due_time[LINEAR_W-1:HALF_W] <= due_low[HALF_W] ? cycle_high_up
                                                       : cycle_start[LINEAR_W-1:HALF_W];
      end

      CAL_ADVANCE: begin
        next_start[HALF_W-1:0] <= cycle_sum_low[HALF_W-1:0];
        next_start[LINEAR_W-1:HALF_W] <= cycle_sum_low[HALF_W] ? cycle_high_up
                                                         : cycle_start[LINEAR_W-1:HALF_W];
      end

      CAL_NEXT_CYCLE: begin
        if (!(swap_armed && next_start_at_swap) && start_reached) begin
          cycle_start <= next_start;
        end
      end

      CAL_SWAP_WAIT: begin
        if (swap_armed && shifted_at_swap) begin
          cycle_start <= swap_base;
          own_cycle_time <= swap_cycle_time;
        end
      end

      default: begin
      end
    endcase
  end

  // Queue fired slots for the builder
  assign fifo_in_valid = (state == CAL_CHECK) && counting && !restart && !replayed
                         && !(swap_armed && due_at_swap)
                         && (shifted_time >= due_time);
  assign fifo_in_data.stream = due_stream;
  assign fifo_in_data.container_time = due_time;

  // Take both ports' restart counts with the slot. The compare above sees linear_ns two clocks
  // late, so a slot that fires in the clock of a pulse was found in the time before the step and
  // takes the count from before that pulse.
  assign fifo_in_data.restart_count = restart_count;

  kgw_fifo #(
    .WIDTH($bits(slot_fire_t)),
    .DEPTH(4)
  ) u_fire_fifo (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(fifo_in_valid),
    .in_ready(fifo_in_ready),
    .in_data(fifo_in_data),
    .out_valid(fire_valid),
    .out_ready(fire_ready),
    .out_data(fire_data),
    // Fill level not used
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
