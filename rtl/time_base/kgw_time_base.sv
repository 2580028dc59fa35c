// Time base

module kgw_time_base
  import kgw_pkg::*;
  import kgw_time_base_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     operational,
    output logic                     init_done,
           kgw_csr_if.unit           csr,
           kgw_time_if.source        time_bus,
    output logic              [31:0] time_ns,
    output logic                     pulse_out
);

  localparam int unsigned SECONDS_LOW_W = SECONDS_W / 2;
  localparam int unsigned SECONDS_HIGH_W = SECONDS_W - SECONDS_LOW_W;
  localparam int unsigned NANOS_SUM_W = 34;
  localparam int unsigned NUM_CARRIES = 2;
  localparam int unsigned NUM_WRAPS = 4;
  localparam int unsigned WINDOW_W = INCREMENT_W;
  localparam int unsigned WINDOW_HIGH_W = NANOS_W - WINDOW_W;
  localparam logic [WINDOW_HIGH_W-1:0] LAST_WINDOW = NS_PER_SECOND[NANOS_W-1:WINDOW_W] - 1'b1;

  // Nanoseconds taken off for wrap w, which counts from minus one second
  function automatic logic signed [NANOS_SUM_W-1:0] wrap_amount(input int w);
    return NANOS_SUM_W'(w - 1) * NANOS_SUM_W'(NS_PER_SECOND);
  endfunction

  localparam int unsigned HALF_W = LINEAR_W / 2;
  localparam int unsigned AMOUNT_W = INCREMENT_W + 1;
  localparam int unsigned REST_W = LINEAR_W - AMOUNT_W;

  // Add a small amount to a 64-bit value as a sum of its width and a select of the rest
  // The rest and the rest plus one both start from the value alone, so the amount only
  // drives a 9-bit carry chain.
  function automatic logic [LINEAR_W-1:0] add_small(input logic [LINEAR_W-1:0] value,
                                                    input logic [INCREMENT_W:0] amount);
    logic [AMOUNT_W:0] low;
    low = {1'b0, value[AMOUNT_W-1:0]} + {1'b0, amount};
    return {low[AMOUNT_W] ? value[LINEAR_W-1:AMOUNT_W] + 1'b1 : value[LINEAR_W-1:AMOUNT_W],
            low[AMOUNT_W-1:0]};
  endfunction

  localparam int unsigned BLOCK_W = 16;
  localparam int unsigned NUM_BLOCKS = LINEAR_W / BLOCK_W;

  // Subtract two 64-bit values and a borrow in 16-bit blocks, each block's borrow picking the
  // next difference
  // The set offset is formed from linear_q in the clock it is loaded, and a 32-bit borrow chain
  // ahead of the upper half select does not fit the clock there.
  function automatic logic [LINEAR_W-1:0] subtract_blocks(input logic [LINEAR_W-1:0] left,
                                                          input logic [LINEAR_W-1:0] right,
                                                          input logic borrow_in);
    logic [BLOCK_W:0] plain;
    logic [BLOCK_W:0] borrowed;
    logic borrow;
    logic [LINEAR_W-1:0] difference;
    borrow = borrow_in;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      plain = {1'b0, left[b*BLOCK_W+:BLOCK_W]} - {1'b0, right[b*BLOCK_W+:BLOCK_W]};
      borrowed = {1'b0, left[b*BLOCK_W+:BLOCK_W]} - {1'b0, right[b*BLOCK_W+:BLOCK_W]} - 1'b1;
      difference[b*BLOCK_W+:BLOCK_W] = borrow ? borrowed[BLOCK_W-1:0] : plain[BLOCK_W-1:0];
      borrow = borrow ? borrowed[BLOCK_W] : plain[BLOCK_W];
    end
    return difference;
  endfunction

  // Add two 64-bit values and a carry through a parallel prefix of carries
  // Synthesis builds a ripple chain from an arithmetic operator, and the 64-bit step sum and set
  // offset do not fit the clock as chains, so the carries are written out as a prefix of six
  // levels.
  function automatic logic [LINEAR_W-1:0] add_prefix(input logic [LINEAR_W-1:0] left,
                                                     input logic [LINEAR_W-1:0] right,
                                                     input logic carry_in);
    logic [LINEAR_W-1:0] generate_bits;
    logic [LINEAR_W-1:0] propagate_bits;
    logic [LINEAR_W-1:0] group_generate;
    logic [LINEAR_W-1:0] group_propagate;
    logic [LINEAR_W-1:0] carries;
    generate_bits = left & right;
    propagate_bits = left ^ right;
    group_generate = generate_bits;
    group_propagate = propagate_bits;
    for (int distance = 1; distance < LINEAR_W; distance = distance * 2) begin
      for (int index = LINEAR_W - 1; index >= distance; index--) begin
        group_generate[index] = group_generate[index]
                                | (group_propagate[index] & group_generate[index-distance]);
        group_propagate[index] = group_propagate[index] & group_propagate[index-distance];
      end
    end
    carries[0] = carry_in;
    for (int index = 1; index < LINEAR_W; index++) begin
      carries[index] = group_generate[index-1] | (group_propagate[index-1] & carry_in);
    end
    return propagate_bits ^ carries;
  endfunction

  // Compare two 64-bit values by halves, so that each compare is 32 bits long
  function automatic logic at_least_halves(input logic [LINEAR_W-1:0] left,
                                           input logic [LINEAR_W-1:0] right);
    logic high_above;
    logic high_equal;
    logic low_at_least;
    high_above = left[LINEAR_W-1:HALF_W] > right[LINEAR_W-1:HALF_W];
    high_equal = left[LINEAR_W-1:HALF_W] == right[LINEAR_W-1:HALF_W];
    low_at_least = left[HALF_W-1:0] >= right[HALF_W-1:0];
    return high_above || (high_equal && low_at_least);
  endfunction

  // Add two fractions with the carry out on top, through the carry prefix of the 64-bit sums
  // The increment write picks the fraction late, ahead of the sum.
  function automatic logic [FRAC_W:0] add_fractions(input logic [FRAC_W-1:0] left,
                                                    input logic [FRAC_W-1:0] right);
    // Only the bits up to the carry out are used from the padded sum
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LINEAR_W-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    sum = add_prefix(LINEAR_W'(left), LINEAR_W'(right), 1'b0);
    return sum[FRAC_W:0];
  endfunction

  // Add a small amount to a signed nanoseconds sum as a sum of its low bits and a select of the rest
  function automatic logic [NANOS_SUM_W-1:0] add_small_nanos(input logic [NANOS_SUM_W-1:0] value,
                                                             input logic [INCREMENT_W-1:0] amount);
    logic [INCREMENT_W:0] low;
    low = {1'b0, value[INCREMENT_W-1:0]} + {1'b0, amount};
    return {low[INCREMENT_W] ? value[NANOS_SUM_W-1:INCREMENT_W] + 1'b1
                             : value[NANOS_SUM_W-1:INCREMENT_W],
            low[INCREMENT_W-1:0]};
  endfunction

  // Time state
  logic [SECONDS_W-1:0] seconds_q;
  logic [NANOS_W-1:0] nanos_q;
  logic [FRAC_W-1:0] fraction_q;
  logic [LINEAR_W-1:0] linear_q;
  time_t monotonic_q;
  logic step_valid_q;
  logic [LINEAR_W-1:0] step_offset_q;

  // Programmed values
  logic [INCREMENT_W-1:0] increment_ns;
  logic [FRAC_W-1:0] increment_fraction;
  logic [FRAC_W-1:0] fraction_staged;
  logic [SECONDS_W-1:0] set_seconds;
  logic [NANOS_W-1:0] set_nanos;
  logic [LINEAR_W-1:0] step_target;
  logic [STEP_SECONDS_W-1:0] step_seconds;
  logic [NANOS_W-1:0] step_nanos;
  logic step_negative;
  logic [LINEAR_W-1:0] pulse_start;
  logic [31:0] pulse_period;
  logic [31:0] pulse_width;
  logic pulse_enable;

  // Step target bits above the amount, less one, and whether they are zero
  logic [REST_W-1:0] target_rest_down_q;
  logic target_rest_zero_q;

  // Scaled set time and step offset
  logic [LINEAR_W-1:0] set_linear_q;
  logic [LINEAR_W-AMOUNT_W-1:0] set_rest_down_q;
  logic [LINEAR_W-1:0] step_linear_q;

  // Command state
  phase_e phase_q;
  logic armed_q;
  logic applied_q;

  // Accepted writes
  logic write_increment;
  logic [INCREMENT_W-1:0] increment_written;
  logic command_set;
  logic command_arm;
  logic command_cancel;

  // Derived constants, reloaded every clock
  logic [INCREMENT_W-1:0] increment_ns_next;
  logic [INCREMENT_W-1:0] increment_ns_load;
  logic [INCREMENT_W:0] increment_plus_one_q;
  logic [INCREMENT_W:0] amount_kept[NUM_CARRIES];
  logic [INCREMENT_W:0] amount_written[NUM_CARRIES];
  logic signed [NANOS_SUM_W-1:0] step_nanos_add_q[NUM_CARRIES][NUM_WRAPS];
  logic signed [NANOS_SUM_W-1:0] step_nanos_base[NUM_CARRIES][NUM_WRAPS];
  logic signed [SECONDS_W-1:0] step_seconds_add_q[NUM_WRAPS+1];
  logic [SECONDS_HIGH_W-1:0] step_seconds_high_up_q[NUM_WRAPS+1];
  logic [LINEAR_W-1:0] step_linear_add_q;
  logic [LINEAR_W:0] step_threshold_q[NUM_CARRIES];
  logic step_wrap_always_q[NUM_WRAPS];
  logic step_wrap_never_q[NUM_WRAPS];
  logic [WINDOW_HIGH_W-1:0] step_bound_high_q[NUM_WRAPS];
  logic [WINDOW_HIGH_W-1:0] step_bound_high_less_q[NUM_WRAPS];
  logic [WINDOW_HIGH_W-1:0] step_bound_high_less_two_q[NUM_WRAPS];
  logic [WINDOW_W-1:0] step_bound_low_q[NUM_WRAPS];
  logic [LINEAR_W-1:0] set_base_q;

  // Signed step offset parts
  logic signed [NANOS_SUM_W-1:0] step_nanos_signed;
  logic signed [NANOS_SUM_W-1:0] step_bound[NUM_WRAPS];
  logic signed [SECONDS_W-1:0] step_seconds_signed;
  logic [SECONDS_W-1:0] step_seconds_up[NUM_WRAPS+1];

  // Next-time datapath
  logic carry;
  logic [FRAC_W-1:0] fraction_sum;
  logic monotonic_carry;
  logic [FRAC_W-1:0] monotonic_fraction_sum;
  logic [FRAC_W:0] fraction_carry_sum_q;
  logic [FRAC_W:0] fraction_sum_kept;
  logic [FRAC_W:0] fraction_sum_staged;
  logic [FRAC_W:0] monotonic_sum_kept;
  logic [FRAC_W:0] monotonic_sum_staged;
  logic [FRAC_W:0] monotonic_carry_sum_q;
  logic [LINEAR_W-1:0] linear_plain[NUM_CARRIES];
  logic [NANOS_W:0] nanos_plain[NUM_CARRIES];
  logic nanos_in_last_window;
  logic [WINDOW_W:0] nanos_window_sum[NUM_CARRIES];
  logic nanos_wrap[NUM_CARRIES];
  logic [WINDOW_HIGH_W-1:0] window_next;
  logic [WINDOW_HIGH_W-1:0] window_up;
  logic window_above_next[NUM_WRAPS];
  logic window_at_next[NUM_WRAPS];
  logic window_just_below_next[NUM_WRAPS];
  logic window_above_q[NUM_WRAPS];
  logic window_at_q[NUM_WRAPS];
  logic window_just_below_q[NUM_WRAPS];
  logic window_low_reached[NUM_CARRIES][NUM_WRAPS];
  logic step_wrap_fits[NUM_CARRIES][NUM_WRAPS];
  logic [SECONDS_W-1:0] seconds_plus_one;
  logic [NANOS_W-1:0] nanos_stepped[NUM_CARRIES][NUM_WRAPS];
  logic [SECONDS_W-1:0] seconds_stepped[NUM_WRAPS];
  logic [SECONDS_W-1:0] seconds_sum[NUM_WRAPS+1];
  logic [SECONDS_W-1:0] set_sum[NUM_WRAPS];
  logic [SECONDS_LOW_W:0] seconds_low_q[NUM_WRAPS+1];
  logic [SECONDS_HIGH_W-1:0] seconds_high_q[NUM_WRAPS+1];
  logic [SECONDS_HIGH_W-1:0] seconds_high_up_q[NUM_WRAPS+1];
  logic [SECONDS_LOW_W:0] set_low_q[NUM_WRAPS];
  logic [SECONDS_HIGH_W-1:0] set_high_q[NUM_WRAPS];
  logic [SECONDS_HIGH_W-1:0] set_high_up_q[NUM_WRAPS];
  logic seconds_rolled_q;
  logic set_applied_q;
  logic [LINEAR_W-1:0] linear_stepped;
  logic step_reached[NUM_CARRIES];
  logic [LINEAR_W-1:0] set_offset;
  logic [1:0] wrap_select;
  logic apply_set;
  logic apply_step;

  // Scale unit
  logic scale_start;
  logic scale_cancel;
  logic scale_done;
  logic [SECONDS_W-1:0] scale_seconds;
  logic [NANOS_W-1:0] scale_nanos;
  logic [LINEAR_W-1:0] scale_result;

  logic set_busy;
  logic step_busy;

  assign set_busy = phase_q inside {PHASE_SET_SCALE, PHASE_SET_LOAD, PHASE_SET_APPLY};
  assign step_busy = phase_q inside {PHASE_STEP_SCALE, PHASE_STEP_LOAD};

  // Decode the register port and hold the programmed values
  kgw_time_base_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .csr(csr),
      .seconds(seconds_q),
      .nanos(nanos_q),
      .fraction(fraction_q),
      .linear(linear_q),
      .monotonic(monotonic_q),
      .phase(phase_q),
      .armed(armed_q),
      .applied(applied_q),
      .set_busy(set_busy),
      .step_busy(step_busy),
      .step_linear(step_linear_q),
      .write_increment(write_increment),
      .increment_written(increment_written),
      .command_set(command_set),
      .command_arm(command_arm),
      .command_cancel(command_cancel),
      .increment_ns(increment_ns),
      .increment_fraction(increment_fraction),
      .fraction_staged(fraction_staged),
      .set_seconds(set_seconds),
      .set_nanos(set_nanos),
      .step_target(step_target),
      .step_seconds(step_seconds),
      .step_nanos(step_nanos),
      .step_negative(step_negative),
      .pulse_start(pulse_start),
      .pulse_period(pulse_period),
      .pulse_width(pulse_width),
      .pulse_enable(pulse_enable)
  );

  // Share one scale unit between set and step
  assign scale_start   = command_set || command_arm;
  assign scale_cancel  = command_cancel && step_busy;
  assign scale_seconds = command_set ? set_seconds : SECONDS_W'(step_seconds);
  assign scale_nanos   = command_set ? set_nanos : step_nanos;

  kgw_time_scale u_scale (
      .clk(clk),
      .rst_n(rst_n),
      .start(scale_start),
      .cancel(scale_cancel),
      .seconds(scale_seconds),
      .nanos(scale_nanos),
      .done(scale_done),
      .result(scale_result)
  );

  // Sequence sets and steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q   <= PHASE_IDLE;
      armed_q   <= 1'b0;
      applied_q <= 1'b0;
    end else begin
      unique case (phase_q)
        PHASE_IDLE: begin
          if (command_set) begin
            phase_q <= PHASE_SET_SCALE;
          end else if (command_arm) begin
            phase_q   <= PHASE_STEP_SCALE;
            applied_q <= 1'b0;
          end
        end
        PHASE_SET_SCALE: begin
          if (scale_done) begin
            phase_q <= PHASE_SET_LOAD;
          end
        end
        PHASE_SET_LOAD: phase_q <= PHASE_SET_APPLY;
        PHASE_SET_APPLY: phase_q <= PHASE_IDLE;
        PHASE_STEP_SCALE: begin
          if (command_cancel) begin
            phase_q <= PHASE_IDLE;
          end else if (scale_done) begin
            phase_q <= PHASE_STEP_LOAD;
          end
        end
        PHASE_STEP_LOAD: begin
          phase_q <= PHASE_IDLE;
          armed_q <= !command_cancel;
        end
        default: phase_q <= PHASE_IDLE;
      endcase
      if (apply_step) begin
        armed_q   <= 1'b0;
        applied_q <= 1'b1;
      end
      if (command_cancel) begin
        armed_q <= 1'b0;
      end
    end
  end

  // Latch the scaled values
  // The set time also keeps its bits above the amount less one, for the borrow of the set base.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_linear_q  <= '0;
      set_rest_down_q <= '1;
      step_linear_q <= '0;
    end else if (scale_done && phase_q == PHASE_SET_SCALE) begin
      set_linear_q <= scale_result;
      set_rest_down_q <= scale_result[LINEAR_W-1:AMOUNT_W] - 1'b1;
    end else if (scale_done && phase_q == PHASE_STEP_SCALE) begin
      step_linear_q <= step_negative ? -scale_result : scale_result;
    end
  end

  // Subtract a small amount from the set time, with the upper bits less one taken from a register
  function automatic logic [LINEAR_W-1:0] subtract_from_set(input logic [INCREMENT_W:0] amount);
    logic [AMOUNT_W:0] low;
    low = {1'b0, set_linear_q[AMOUNT_W-1:0]} - {1'b0, amount};
    return {low[AMOUNT_W] ? set_rest_down_q : set_linear_q[LINEAR_W-1:AMOUNT_W],
            low[AMOUNT_W-1:0]};
  endfunction

  // Take the step target's upper bits less one from a register
  // Target writes are refused while a step is armed or arming, and arming takes over 30 clocks,
  // so the register has followed every write long before the threshold is compared.
  always_ff @(posedge clk) begin
    // Only the bits of the rest are used from the padded difference
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LINEAR_W-1:0] rest_down;
    /* verilator lint_on UNUSEDSIGNAL */
    rest_down = subtract_blocks(LINEAR_W'(step_target[LINEAR_W-1:AMOUNT_W]), '0, 1'b1);
    target_rest_down_q <= rest_down[REST_W-1:0];
    target_rest_zero_q <= step_target[LINEAR_W-1:AMOUNT_W] == '0;
  end

  // Subtract a small amount from the step target, with the borrow out on top
  function automatic logic [LINEAR_W:0] subtract_from_target(input logic [INCREMENT_W:0] amount);
    logic [AMOUNT_W:0] low;
    low = {1'b0, step_target[AMOUNT_W-1:0]} - {1'b0, amount};
    return {low[AMOUNT_W] ? {target_rest_zero_q, target_rest_down_q}
                          : {1'b0, step_target[LINEAR_W-1:AMOUNT_W]},
            low[AMOUNT_W-1:0]};
  endfunction

  // Reload the constants from the increment of the next clock
  assign increment_ns_load = write_increment ? increment_written : increment_ns;

  // Force the reset increment only into the constants used in every clock, which must be right
  // in the first clock after reset. The set and step constants are first used several clocks
  // after a command and skip the reset term, to keep the late reset input out of their 64-bit
  // sums.
  assign increment_ns_next = rst_n ? increment_ns_load : INCREMENT_RESET;

  // Sign the step offset
  always_comb begin
    if (step_negative) begin
      step_nanos_signed   = -NANOS_SUM_W'(step_nanos);
      step_seconds_signed = -SECONDS_W'(step_seconds);
    end else begin
      step_nanos_signed   = NANOS_SUM_W'(step_nanos);
      step_seconds_signed = SECONDS_W'(step_seconds);
    end
  end

  // Upper half of each seconds step plus one, for the carry of the lower half
  always_comb begin
    for (int w = 0; w <= NUM_WRAPS; w++) begin
      step_seconds_up[w] = step_seconds_signed + (SECONDS_W'(w - 1) + (SECONDS_W'(1) << SECONDS_LOW_W));
    end
  end

  // Bound on nanos + I + c for each wrap of a step
  // A step lands in wrap w when nanos + I + c is at least its bound. The bound does not depend
  // on the increment and is split into a window and a byte here, a clock ahead.
  always_comb begin
    for (int w = 0; w < NUM_WRAPS; w++) begin
      step_bound[w] = wrap_amount(w) - step_nanos_signed;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < NUM_WRAPS; w++) begin
      step_wrap_always_q[w] <= step_bound[w][NANOS_SUM_W-1] || step_bound[w] == '0;
      step_wrap_never_q[w] <= !step_bound[w][NANOS_SUM_W-1]
                              && step_bound[w][NANOS_SUM_W-2:NANOS_W] != '0;
      step_bound_high_q[w] <= step_bound[w][NANOS_W-1:WINDOW_W];
      step_bound_high_less_q[w] <= step_bound[w][NANOS_W-1:WINDOW_W] - 1'b1;
      step_bound_high_less_two_q[w] <= step_bound[w][NANOS_W-1:WINDOW_W] - WINDOW_HIGH_W'(2);
      step_bound_low_q[w] <= step_bound[w][WINDOW_W-1:0];
    end
  end

  // Sum the parts of each nanoseconds step that do not depend on the increment
  always_comb begin
    for (int c = 0; c < NUM_CARRIES; c++) begin
      for (int w = 0; w < NUM_WRAPS; w++) begin
        step_nanos_base[c][w] = step_nanos_signed + NANOS_SUM_W'(c) - wrap_amount(w);
      end
    end
  end

  // Form the 64-bit constants for the kept and the written increment apart, so the register
  // decode only picks between them and the upper halves carry no late bit.
  always_comb begin
    for (int c = 0; c < NUM_CARRIES; c++) begin
      amount_kept[c] = {1'b0, increment_ns} + (INCREMENT_W + 1)'(c);
      amount_written[c] = {1'b0, increment_written} + (INCREMENT_W + 1)'(c);
    end
  end

  always_ff @(posedge clk) begin
    increment_plus_one_q <= {1'b0, increment_ns_next} + 1'b1;
    if (write_increment) begin
      step_linear_add_q <= add_small(step_linear_q, amount_written[0]);
      set_base_q <= subtract_from_set(amount_written[0]);
    end else begin
      step_linear_add_q <= add_small(step_linear_q, amount_kept[0]);
      set_base_q <= subtract_from_set(amount_kept[0]);
    end
    for (int c = 0; c < NUM_CARRIES; c++) begin
      if (write_increment) begin
        step_threshold_q[c] <= subtract_from_target(amount_written[c]);
      end else begin
        step_threshold_q[c] <= subtract_from_target(amount_kept[c]);
      end
      for (int w = 0; w < NUM_WRAPS; w++) begin
        step_nanos_add_q[c][w] <= write_increment ? add_small_nanos(step_nanos_base[c][w], increment_written)
                                                  : add_small_nanos(step_nanos_base[c][w], increment_ns);
      end
    end
    for (int w = 0; w <= NUM_WRAPS; w++) begin
      step_seconds_add_q[w] <= step_seconds_signed + SECONDS_W'(w - 1);
      step_seconds_high_up_q[w] <= step_seconds_up[w][SECONDS_W-1:SECONDS_LOW_W];
    end
  end

  // Fraction carries, summed a clock ahead
  // Each sum is formed with the kept and the staged fraction increment, and the register
  // decode of an increment write only picks between them.
  assign {carry, fraction_sum} = fraction_carry_sum_q;
  assign {monotonic_carry, monotonic_fraction_sum} = monotonic_carry_sum_q;

  always_comb begin
    fraction_sum_kept = add_fractions(fraction_sum, increment_fraction);
    fraction_sum_staged = add_fractions(fraction_sum, fraction_staged);
    monotonic_sum_kept = add_fractions(monotonic_fraction_sum, increment_fraction);
    monotonic_sum_staged = add_fractions(monotonic_fraction_sum, fraction_staged);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fraction_carry_sum_q <= '0;
      monotonic_carry_sum_q <= '0;
    end else begin
      if (apply_set) begin
        fraction_carry_sum_q <= {1'b0, write_increment ? fraction_staged : increment_fraction};
      end else if (write_increment) begin
        fraction_carry_sum_q <= fraction_sum_staged;
      end else begin
        fraction_carry_sum_q <= fraction_sum_kept;
      end
      monotonic_carry_sum_q <= write_increment ? monotonic_sum_staged : monotonic_sum_kept;
    end
  end

  // Split the nanoseconds into a window of 256 ns and a byte
  // The nanoseconds stay below 10^9, a multiple of 256, and I + c is at most 256, so only the
  // last window can wrap and the wrapped value is the low byte of the sum. The step's compares
  // likewise take the window compares from registers and only the byte from the sum, which keeps
  // the carry chain of the nanoseconds sum off the seconds select.
  assign nanos_in_last_window = nanos_q[NANOS_W-1:WINDOW_W] == LAST_WINDOW;

  // Compare the window of the next clock with the step bounds, a clock ahead
  // No step is applied in the clock after another one, so the step only needs the window of a
  // time set, of a wrap (zero) or of a plain update (this window plus the carry of its byte).
  always_comb begin
    window_next = apply_set ? set_nanos[NANOS_W-1:WINDOW_W] : nanos_q[NANOS_W-1:WINDOW_W];
    for (int w = 0; w < NUM_WRAPS; w++) begin
      if (!apply_set && nanos_wrap[carry]) begin
        window_above_next[w] = 1'b0;
        window_at_next[w] = step_bound_high_q[w] == '0;
        window_just_below_next[w] = step_bound_high_less_q[w] == '0;
      end else if (!apply_set && nanos_window_sum[carry][WINDOW_W]) begin
        window_above_next[w] = window_next >= step_bound_high_q[w];
        window_at_next[w] = window_next == step_bound_high_less_q[w];
        window_just_below_next[w] = window_next == step_bound_high_less_two_q[w];
      end else begin
        window_above_next[w] = window_next > step_bound_high_q[w];
        window_at_next[w] = window_next == step_bound_high_q[w];
        window_just_below_next[w] = window_next == step_bound_high_less_q[w];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < NUM_WRAPS; w++) begin
      window_above_q[w] <= window_above_next[w];
      window_at_q[w] <= window_at_next[w];
      window_just_below_q[w] <= window_just_below_next[w];
    end
  end

  // Both carry cases in parallel, picked late by the carry
  // Below the last window the byte's carry goes into the window, and the last window wraps
  // instead, so the window plus one never overflows where it is used.
  assign window_up = nanos_q[NANOS_W-1:WINDOW_W] + 1'b1;

  always_comb begin
    for (int c = 0; c < NUM_CARRIES; c++) begin
      logic [INCREMENT_W:0] increment;
      increment = (c == 0) ? {1'b0, increment_ns} : increment_plus_one_q;
      linear_plain[c] = add_small(linear_q, increment);
      nanos_window_sum[c] = {1'b0, nanos_q[WINDOW_W-1:0]} + increment;
      nanos_plain[c] = {1'b0, nanos_window_sum[c][WINDOW_W] ? window_up : nanos_q[NANOS_W-1:WINDOW_W],
                        nanos_window_sum[c][WINDOW_W-1:0]};
      nanos_wrap[c] = nanos_in_last_window && nanos_window_sum[c][WINDOW_W];
      step_reached[c] = step_threshold_q[c][LINEAR_W]
                        || at_least_halves(linear_q, step_threshold_q[c][LINEAR_W-1:0]);
      for (int w = 0; w < NUM_WRAPS; w++) begin
        nanos_stepped[c][w] = nanos_q + step_nanos_add_q[c][w][NANOS_W-1:0];
        window_low_reached[c][w] = nanos_window_sum[c][WINDOW_W-1:0] >= step_bound_low_q[w];
        if (step_wrap_always_q[w]) begin
          step_wrap_fits[c][w] = 1'b1;
        end else if (step_wrap_never_q[w]) begin
          step_wrap_fits[c][w] = 1'b0;
        end else if (nanos_window_sum[c][WINDOW_W]) begin
          step_wrap_fits[c][w] = window_above_q[w] || window_at_q[w]
                                 || (window_just_below_q[w] && window_low_reached[c][w]);
        end else begin
          step_wrap_fits[c][w] = window_above_q[w]
                                 || (window_at_q[w] && window_low_reached[c][w]);
        end
      end
    end
    // Take the stepped seconds from sums registered a clock ahead, for the seconds of the
    // last clock, those after a carry from the nanoseconds, or those of a time set
    for (int w = 0; w < NUM_WRAPS; w++) begin
      if (set_applied_q) begin
        seconds_stepped[w] = set_sum[w];
      end else if (seconds_rolled_q) begin
        seconds_stepped[w] = seconds_sum[w+1];
      end else begin
        seconds_stepped[w] = seconds_sum[w];
      end
    end
    seconds_plus_one = seconds_q + 1'b1;
  end

  // Register the 48-bit step sums as a lower half and both upper halves, picked by the carry
  always_ff @(posedge clk) begin
    for (int w = 0; w <= NUM_WRAPS; w++) begin
      seconds_low_q[w] <= {1'b0, seconds_q[SECONDS_LOW_W-1:0]}
                          + {1'b0, step_seconds_add_q[w][SECONDS_LOW_W-1:0]};
      seconds_high_q[w] <= seconds_q[SECONDS_W-1:SECONDS_LOW_W]
                           + step_seconds_add_q[w][SECONDS_W-1:SECONDS_LOW_W];
      seconds_high_up_q[w] <= seconds_q[SECONDS_W-1:SECONDS_LOW_W] + step_seconds_high_up_q[w];
    end
    for (int w = 0; w < NUM_WRAPS; w++) begin
      set_low_q[w] <= {1'b0, set_seconds[SECONDS_LOW_W-1:0]}
                      + {1'b0, step_seconds_add_q[w][SECONDS_LOW_W-1:0]};
      set_high_q[w] <= set_seconds[SECONDS_W-1:SECONDS_LOW_W]
                       + step_seconds_add_q[w][SECONDS_W-1:SECONDS_LOW_W];
      set_high_up_q[w] <= set_seconds[SECONDS_W-1:SECONDS_LOW_W] + step_seconds_high_up_q[w];
    end
  end

  always_comb begin
    for (int w = 0; w <= NUM_WRAPS; w++) begin
      seconds_sum[w] = {seconds_low_q[w][SECONDS_LOW_W] ? seconds_high_up_q[w] : seconds_high_q[w],
                        seconds_low_q[w][SECONDS_LOW_W-1:0]};
    end
    for (int w = 0; w < NUM_WRAPS; w++) begin
      set_sum[w] = {set_low_q[w][SECONDS_LOW_W] ? set_high_up_q[w] : set_high_q[w],
                    set_low_q[w][SECONDS_LOW_W-1:0]};
    end
  end

  // Step and set sums for a carry of one are one more and one less than those for no carry, so
  // the carry goes in at the bottom of one sum instead of picking between two.
  assign linear_stepped = add_prefix(linear_q, step_linear_add_q, carry);
  assign set_offset = add_prefix(set_base_q, ~linear_q, !carry);

  // Pick the wrap whose nanoseconds land in range
  always_comb begin
    if (step_wrap_fits[carry][3]) begin
      wrap_select = 2'd3;
    end else if (step_wrap_fits[carry][2]) begin
      wrap_select = 2'd2;
    end else if (step_wrap_fits[carry][1]) begin
      wrap_select = 2'd1;
    end else begin
      wrap_select = 2'd0;
    end
  end

  assign apply_set  = phase_q == PHASE_SET_APPLY;
  assign apply_step = armed_q && !apply_set && step_reached[carry];

  // Advance both views, then the monotonic count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seconds_q <= '0;
      nanos_q <= '0;
      fraction_q <= '0;
      linear_q <= '0;
      monotonic_q <= '0;
      step_valid_q <= 1'b0;
      step_offset_q <= '0;
      seconds_rolled_q <= 1'b0;
      set_applied_q <= 1'b0;
    end else begin
      seconds_rolled_q <= !apply_set && !apply_step && nanos_wrap[carry];
      set_applied_q <= apply_set;
      monotonic_q <= monotonic_q + TIME_W'(increment_ns) + TIME_W'(monotonic_carry);
      step_valid_q <= apply_set || apply_step;
      if (apply_set) begin
        seconds_q <= set_seconds;
        nanos_q <= set_nanos;
        fraction_q <= '0;
        linear_q <= set_linear_q;
        step_offset_q <= set_offset;
      end else if (apply_step) begin
        seconds_q <= seconds_stepped[wrap_select];
        nanos_q <= nanos_stepped[carry][wrap_select];
        fraction_q <= fraction_sum;
        linear_q <= linear_stepped;
        step_offset_q <= step_linear_q;
      end else begin
        fraction_q <= fraction_sum;
        linear_q   <= linear_plain[carry];
        if (nanos_wrap[carry]) begin
          seconds_q <= seconds_plus_one;
          nanos_q   <= NANOS_W'(nanos_window_sum[carry][WINDOW_W-1:0]);
        end else begin
          nanos_q <= NANOS_W'(nanos_plain[carry]);
        end
      end
    end
  end

  kgw_time_pulse u_pulse (
      .clk(clk),
      .rst_n(rst_n),
      .enable(operational && pulse_enable),
      .start_time(pulse_start),
      .period(pulse_period),
      .width(pulse_width),
      .linear_ns(linear_q),
      .pulse_out(pulse_out)
  );

  // Time outputs
  assign time_bus.linear_ns = linear_q;
  assign time_bus.fraction = fraction_q;
  assign time_bus.seconds = seconds_q;
  assign time_bus.nanos = nanos_q;
  assign time_bus.monotonic_ns = monotonic_q;
  assign time_bus.step_valid = step_valid_q;
  assign time_bus.step_offset = step_offset_q;
  assign time_ns = linear_q[TIME_W-1:0];

endmodule
