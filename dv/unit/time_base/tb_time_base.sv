// Time base testbench

`timescale 1ns / 1ps

module tb;
  import kgw_pkg::*;

  localparam longint unsigned NS_PER_SECOND = 64'd1_000_000_000;
  localparam int unsigned SET_LATENCY = 33;
  localparam int unsigned ARM_LATENCY = 32;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  // Register offsets
  localparam int REG_TIME_NANOS = 'h000;
  localparam int REG_TIME_SECONDS_LOW = 'h001;
  localparam int REG_TIME_SECONDS_HIGH = 'h002;
  localparam int REG_TIME_FRACTION = 'h003;
  localparam int REG_TIME_LINEAR_LOW = 'h004;
  localparam int REG_TIME_LINEAR_HIGH = 'h005;
  localparam int REG_TIME_MONOTONIC = 'h006;
  localparam int REG_INCREMENT_NS = 'h008;
  localparam int REG_INCREMENT_FRACTION = 'h009;
  localparam int REG_SET_SECONDS_LOW = 'h00C;
  localparam int REG_SET_SECONDS_HIGH = 'h00D;
  localparam int REG_SET_NANOS = 'h00E;
  localparam int REG_STEP_TARGET_LOW = 'h010;
  localparam int REG_STEP_TARGET_HIGH = 'h011;
  localparam int REG_STEP_SECONDS = 'h012;
  localparam int REG_STEP_NANOS = 'h013;
  localparam int REG_STEP_OFFSET_LOW = 'h014;
  localparam int REG_STEP_OFFSET_HIGH = 'h015;
  localparam int REG_TIME_COMMAND = 'h018;
  localparam int REG_TIME_STATUS = 'h019;
  localparam int REG_PULSE_START_LOW = 'h020;
  localparam int REG_PULSE_START_HIGH = 'h021;
  localparam int REG_PULSE_PERIOD = 'h022;
  localparam int REG_PULSE_WIDTH = 'h023;
  localparam int REG_PULSE_CONTROL = 'h024;

  localparam logic [31:0] COMMAND_SET = 32'h1;
  localparam logic [31:0] COMMAND_ARM = 32'h2;
  localparam logic [31:0] COMMAND_CANCEL = 32'h4;

  logic clk;
  logic rst_n;
  logic others_ready;
  logic operational;
  logic init_done;
  logic [31:0] time_ns;
  logic pulse_out;

  kgw_csr_if csr ();
  kgw_time_if time_bus ();

  kgw_time_base u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .csr(csr),
    .time_bus(time_bus),
    .time_ns(time_ns),
    .pulse_out(pulse_out)
  );

  assign operational = init_done && others_ready;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // Random numbers from the test seed
  longint unsigned rng_state;
  int error_count;
  longint unsigned cycle;
  string test_name;

  function automatic logic [31:0] rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    return low + (rand32() % (high - low + 1));
  endfunction

  function automatic void fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    error_count++;
    if (error_count > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Model state, holding the values of the current clock
  bit model_valid;
  logic [47:0] m_seconds;
  longint unsigned m_nanos;
  logic [31:0] m_fraction;
  longint unsigned m_linear;
  logic [31:0] m_monotonic;
  logic [31:0] m_monotonic_fraction;
  bit m_step_valid;
  longint unsigned m_step_offset;
  int unsigned m_increment_ns;
  logic [31:0] m_increment_fraction;
  logic [31:0] m_fraction_staged;
  logic [47:0] m_set_seconds;
  int unsigned m_set_nanos;
  longint unsigned m_step_target;
  logic [31:0] m_step_seconds;
  int unsigned m_step_nanos;
  bit m_step_negative;
  longint unsigned m_step_linear;
  int m_job;
  longint unsigned m_job_start;
  bit m_armed;
  bit m_applied;
  longint unsigned m_pulse_start;
  logic [31:0] m_pulse_period;
  logic [31:0] m_pulse_width;
  bit m_pulse_enable;
  longint unsigned m_pulse_edge;
  longint unsigned m_pulse_fall;
  bit m_pulse_out;
  logic [47:0] m_snap_seconds;
  logic [31:0] m_snap_fraction;
  longint unsigned m_snap_linear;
  logic [31:0] m_snap_monotonic;
  int applied_steps;
  longint signed last_step_total;
  int applied_sets;

  localparam int JOB_NONE = 0;
  localparam int JOB_SET = 1;
  localparam int JOB_STEP = 2;

  typedef struct {
    bit error;
    logic [31:0] data;
  } response_t;

  response_t expected_responses[$];

  function automatic longint unsigned step_offset_value();
    longint unsigned magnitude;
    magnitude = longint'(m_step_seconds) * NS_PER_SECOND + longint'(m_step_nanos);
    return m_step_negative ? -magnitude : magnitude;
  endfunction

  function automatic void model_reset();
    model_valid = 1'b1;
    m_seconds = '0;
    m_nanos = 0;
    m_fraction = '0;
    m_linear = 0;
    m_monotonic = '0;
    m_monotonic_fraction = '0;
    m_step_valid = 1'b0;
    m_step_offset = 0;
    m_increment_ns = 3;
    m_increment_fraction = '0;
    m_fraction_staged = '0;
    m_set_seconds = '0;
    m_set_nanos = 0;
    m_step_target = 0;
    m_step_seconds = '0;
    m_step_nanos = 0;
    m_step_negative = 1'b0;
    m_step_linear = 0;
    m_job = JOB_NONE;
    m_job_start = 0;
    m_armed = 1'b0;
    m_applied = 1'b0;
    m_pulse_start = 0;
    m_pulse_period = '0;
    m_pulse_width = '0;
    m_pulse_enable = 1'b0;
    m_pulse_edge = 0;
    m_pulse_fall = 0;
    m_pulse_out = 1'b0;
    m_snap_seconds = '0;
    m_snap_fraction = '0;
    m_snap_linear = 0;
    m_snap_monotonic = '0;
    expected_responses.delete();
  endfunction

  function automatic bit model_set_busy();
    return m_job == JOB_SET;
  endfunction

  function automatic bit model_step_busy();
    return m_job == JOB_STEP;
  endfunction

  // Model read of one register
  function automatic response_t model_read(input int addr);
    response_t response;
    response.error = 1'b0;
    response.data = '0;
    case (addr)
      REG_TIME_NANOS: response.data = 32'(m_nanos);
      REG_TIME_SECONDS_LOW: response.data = m_snap_seconds[31:0];
      REG_TIME_SECONDS_HIGH: response.data = 32'(m_snap_seconds[47:32]);
      REG_TIME_FRACTION: response.data = m_snap_fraction;
      REG_TIME_LINEAR_LOW: response.data = m_snap_linear[31:0];
      REG_TIME_LINEAR_HIGH: response.data = m_snap_linear[63:32];
      REG_TIME_MONOTONIC: response.data = m_snap_monotonic;
      REG_INCREMENT_NS: response.data = m_increment_ns;
      REG_INCREMENT_FRACTION: response.data = m_fraction_staged;
      REG_SET_SECONDS_LOW: response.data = m_set_seconds[31:0];
      REG_SET_SECONDS_HIGH: response.data = 32'(m_set_seconds[47:32]);
      REG_SET_NANOS: response.data = m_set_nanos;
      REG_STEP_TARGET_LOW: response.data = m_step_target[31:0];
      REG_STEP_TARGET_HIGH: response.data = m_step_target[63:32];
      REG_STEP_SECONDS: response.data = m_step_seconds;
      REG_STEP_NANOS: response.data = {m_step_negative, 31'(m_step_nanos)};
      REG_STEP_OFFSET_LOW: response.data = m_step_linear[31:0];
      REG_STEP_OFFSET_HIGH: response.data = m_step_linear[63:32];
      REG_TIME_COMMAND: response.data = '0;
      REG_TIME_STATUS: response.data = {28'd0, m_applied, m_armed, model_step_busy(), model_set_busy()};
      REG_PULSE_START_LOW: response.data = m_pulse_start[31:0];
      REG_PULSE_START_HIGH: response.data = m_pulse_start[63:32];
      REG_PULSE_PERIOD: response.data = m_pulse_period;
      REG_PULSE_WIDTH: response.data = m_pulse_width;
      REG_PULSE_CONTROL: response.data = {31'd0, m_pulse_enable};
      default: response.error = 1'b1;
    endcase
    return response;
  endfunction

  // Model write rules
  function automatic bit model_write_ok(input int addr, input logic [31:0] data);
    case (addr)
      REG_INCREMENT_NS, REG_INCREMENT_FRACTION: return 1'b1;
      REG_SET_SECONDS_LOW, REG_SET_SECONDS_HIGH: return !model_set_busy();
      REG_SET_NANOS: return !model_set_busy() && data[29:0] < NS_PER_SECOND;
      REG_STEP_TARGET_LOW, REG_STEP_TARGET_HIGH, REG_STEP_SECONDS: return !model_step_busy() && !m_armed;
      REG_STEP_NANOS: return !model_step_busy() && !m_armed && data[29:0] < NS_PER_SECOND;
      REG_TIME_COMMAND: begin
        if (data == COMMAND_SET) return m_job == JOB_NONE;
        if (data == COMMAND_ARM) return m_job == JOB_NONE && !m_armed;
        return data == COMMAND_CANCEL;
      end
      REG_PULSE_START_LOW, REG_PULSE_START_HIGH, REG_PULSE_PERIOD, REG_PULSE_WIDTH,
      REG_PULSE_CONTROL: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Advance the model by one clock, given this clock's inputs
  function automatic void model_step(input bit accept, input bit write, input int addr,
                                     input logic [31:0] wdata, input bit operational_now);
    logic [32:0] fraction_sum;
    logic [32:0] monotonic_sum;
    longint unsigned carry;
    longint unsigned increment;
    bit apply_set;
    bit apply_step;
    bit pulse_enabled;
    longint unsigned next_linear;
    logic [47:0] next_seconds;
    longint unsigned next_nanos;
    logic [31:0] next_fraction;
    logic [31:0] next_monotonic;
    response_t response;
    bit write_ok;

    // Answer from the state of this clock
    write_ok = 1'b0;
    if (accept) begin
      if (write) begin
        write_ok = model_write_ok(addr, wdata);
        response.error = !write_ok;
        response.data = '0;
      end else begin
        response = model_read(addr);
        if (addr == REG_TIME_NANOS) begin
          m_snap_seconds = m_seconds;
          m_snap_fraction = m_fraction;
          m_snap_linear = m_linear;
          m_snap_monotonic = m_monotonic;
        end
      end
      expected_responses.push_back(response);
    end

    fraction_sum = {1'b0, m_fraction} + {1'b0, m_increment_fraction};
    monotonic_sum = {1'b0, m_monotonic_fraction} + {1'b0, m_increment_fraction};
    next_monotonic = m_monotonic + 32'(m_increment_ns) + 32'(monotonic_sum[32]);
    carry = fraction_sum[32];
    increment = m_increment_ns + carry;
    apply_set = m_job == JOB_SET && cycle == m_job_start + SET_LATENCY;
    apply_step = m_armed && !apply_set && (m_linear + increment >= m_step_target
                                             || m_linear + increment < m_linear);

    // Drive the pulse from this clock's linear time
    pulse_enabled = operational_now && m_pulse_enable;
    if (!pulse_enabled) begin
      m_pulse_out = 1'b0;
      m_pulse_edge = m_pulse_start;
    end else if (m_linear >= m_pulse_edge) begin
      bit missed;
      missed = (m_linear - m_pulse_edge) >= longint'(m_pulse_period);
      if (!missed) begin
        m_pulse_out = 1'b1;
        m_pulse_fall = m_pulse_edge + longint'(m_pulse_width);
      end else if (m_linear >= m_pulse_fall) begin
        m_pulse_out = 1'b0;
      end
      m_pulse_edge = m_pulse_edge + longint'(m_pulse_period);
    end else if (m_linear >= m_pulse_fall) begin
      m_pulse_out = 1'b0;
    end

    // Compute the next time
    next_fraction = fraction_sum[31:0];
    if (apply_set) begin
      next_seconds = m_set_seconds;
      next_nanos = m_set_nanos;
      next_fraction = '0;
      next_linear = longint'(m_set_seconds) * NS_PER_SECOND + longint'(m_set_nanos);
      m_step_offset = next_linear - (m_linear + increment);
      m_step_valid = 1'b1;
      applied_sets++;
    end else if (apply_step) begin
      longint signed total;
      longint signed seconds_wide;
      total = longint'(m_nanos) + longint'(increment);
      seconds_wide = longint'(m_seconds);
      if (m_step_negative) begin
        total -= longint'(m_step_nanos);
        seconds_wide -= longint'(m_step_seconds);
      end else begin
        total += longint'(m_step_nanos);
        seconds_wide += longint'(m_step_seconds);
      end
      while (total < 0) begin
        total += NS_PER_SECOND;
        seconds_wide -= 1;
      end
      while (total >= longint'(NS_PER_SECOND)) begin
        total -= NS_PER_SECOND;
        seconds_wide += 1;
      end
      last_step_total = longint'(m_nanos) + longint'(increment)
                        + (m_step_negative ? -longint'(m_step_nanos) : longint'(m_step_nanos));
      next_seconds = seconds_wide[47:0];
      next_nanos = total;
      next_linear = m_linear + increment + step_offset_value();
      m_step_offset = step_offset_value();
      m_step_valid = 1'b1;
      m_armed = 1'b0;
      m_applied = 1'b1;
      applied_steps++;
    end else begin
      next_nanos = m_nanos + increment;
      next_seconds = m_seconds;
      if (next_nanos >= NS_PER_SECOND) begin
        next_nanos -= NS_PER_SECOND;
        next_seconds = m_seconds + 1;
      end
      next_linear = m_linear + increment;
      m_step_valid = 1'b0;
    end

    // Apply this clock's register access
    if (accept) begin
      if (write) begin
        if (write_ok) begin
          case (addr)
            REG_INCREMENT_NS: begin
              m_increment_ns = wdata[7:0];
              m_increment_fraction = m_fraction_staged;
            end
            REG_INCREMENT_FRACTION: m_fraction_staged = wdata;
            REG_SET_SECONDS_LOW: m_set_seconds[31:0] = wdata;
            REG_SET_SECONDS_HIGH: m_set_seconds[47:32] = wdata[15:0];
            REG_SET_NANOS: m_set_nanos = wdata[29:0];
            REG_STEP_TARGET_LOW: m_step_target[31:0] = wdata;
            REG_STEP_TARGET_HIGH: m_step_target[63:32] = wdata;
            REG_STEP_SECONDS: m_step_seconds = wdata;
            REG_STEP_NANOS: begin
              m_step_nanos = wdata[29:0];
              m_step_negative = wdata[31];
            end
            REG_TIME_COMMAND: begin
              if (wdata == COMMAND_SET) begin
                m_job = JOB_SET;
                m_job_start = cycle;
              end else if (wdata == COMMAND_ARM) begin
                m_job = JOB_STEP;
                m_job_start = cycle;
                m_applied = 1'b0;
              end else begin
                if (m_job == JOB_STEP) begin
                  m_job = JOB_NONE;
                end
                m_armed = 1'b0;
              end
            end
            REG_PULSE_START_LOW: m_pulse_start[31:0] = wdata;
            REG_PULSE_START_HIGH: m_pulse_start[63:32] = wdata;
            REG_PULSE_PERIOD: m_pulse_period = wdata;
            REG_PULSE_WIDTH: m_pulse_width = wdata;
            REG_PULSE_CONTROL: m_pulse_enable = wdata[0];
            default: ;
          endcase
        end
      end
    end

    // Finish the arithmetic jobs
    if (m_job == JOB_SET && cycle == m_job_start + SET_LATENCY) begin
      m_job = JOB_NONE;
    end
    if (m_job == JOB_STEP && cycle == m_job_start + ARM_LATENCY - 1) begin
      m_step_linear = step_offset_value();
    end
    if (m_job == JOB_STEP && cycle == m_job_start + ARM_LATENCY) begin
      m_job = JOB_NONE;
      m_armed = 1'b1;
    end

    m_seconds = next_seconds;
    m_nanos = next_nanos;
    m_fraction = next_fraction;
    m_linear = next_linear;
    m_monotonic = next_monotonic;
    m_monotonic_fraction = monotonic_sum[31:0];
  endfunction

  // Compare the design with the model every clock
  always @(posedge clk) begin
    bit accept;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "ERROR watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
    end

    if (!rst_n) begin
      model_reset();
    end else if (model_valid) begin
      // Compare the time views, then follow the design
      if (time_bus.seconds !== m_seconds || time_bus.nanos !== 30'(m_nanos)
          || time_bus.fraction !== m_fraction || time_bus.linear_ns !== m_linear) begin
        fail($sformatf("time %0d.%09d frac %08h linear %0d, expected %0d.%09d frac %08h linear %0d",
                       time_bus.seconds, time_bus.nanos, time_bus.fraction, time_bus.linear_ns,
                       m_seconds, m_nanos, m_fraction, m_linear));
        m_seconds = time_bus.seconds;
        m_nanos = time_bus.nanos;
        m_fraction = time_bus.fraction;
        m_linear = time_bus.linear_ns;
      end
      if (time_bus.monotonic_ns !== m_monotonic) begin
        fail($sformatf("monotonic %0d, expected %0d", time_bus.monotonic_ns, m_monotonic));
        m_monotonic = time_bus.monotonic_ns;
      end

      // Compare the outputs
      if (time_ns !== m_linear[31:0]) begin
        fail($sformatf("time_ns %0d, expected %0d", time_ns, m_linear[31:0]));
      end
      if (time_bus.step_valid !== m_step_valid) begin
        fail($sformatf("step_valid %0b, expected %0b", time_bus.step_valid, m_step_valid));
      end else if (m_step_valid && time_bus.step_offset !== m_step_offset) begin
        fail($sformatf("step_offset %0d, expected %0d", signed'(time_bus.step_offset),
                       signed'(m_step_offset)));
      end
      if (pulse_out !== m_pulse_out) begin
        fail($sformatf("pulse_out %0b, expected %0b (linear %0d)", pulse_out, m_pulse_out, m_linear));
      end

      // Compare register responses
      if (csr.resp_valid) begin
        if (expected_responses.size() == 0) begin
          fail("response without a request");
        end else begin
          response_t expected;
          expected = expected_responses.pop_front();
          if (csr.resp_error !== expected.error || csr.resp_rdata !== expected.data) begin
            fail($sformatf("response error %0b data %08h, expected error %0b data %08h",
                           csr.resp_error, csr.resp_rdata, expected.error, expected.data));
          end
        end
      end

      // Advance the model
      accept = csr.req_valid && csr.req_ready;
      model_step(accept, csr.req_write, int'(csr.req_addr), csr.req_wdata, operational);
    end
  end

  // Register master
  logic [31:0] last_rdata;
  bit last_error;
  int max_gap;
  bit strict;

  task automatic csr_access(input bit write, input int addr, input logic [31:0] wdata);
    repeat (rand_range(0, max_gap)) @(posedge clk);
    csr.req_valid <= 1'b1;
    csr.req_write <= write;
    csr.req_addr <= CSR_ADDR_W'(addr);
    csr.req_wdata <= write ? wdata : rand32();
    do begin
      @(posedge clk);
    end while (!csr.req_ready);
    csr.req_valid <= 1'b0;
    csr.req_write <= 1'b0;
    do begin
      @(posedge clk);
    end while (!csr.resp_valid);
    last_rdata = csr.resp_rdata;
    last_error = csr.resp_error;
  endtask

  task automatic csr_write(input int addr, input logic [31:0] data);
    csr_access(1'b1, addr, data);
    if (last_error && strict) begin
      fail($sformatf("write of %08h to %03h refused", data, addr));
    end
  endtask

  task automatic csr_read(input int addr, output logic [31:0] data);
    csr_access(1'b0, addr, '0);
    data = last_rdata;
  endtask

  task automatic expect_error(input bit write, input int addr, input logic [31:0] data);
    csr_access(write, addr, data);
    if (!last_error) begin
      fail($sformatf("access to %03h (write %0b, data %08h) was not refused", addr, write, data));
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Programming helpers
  task automatic set_increment(input int unsigned nanos, input logic [31:0] fraction);
    csr_write(REG_INCREMENT_FRACTION, fraction);
    csr_write(REG_INCREMENT_NS, nanos);
  endtask

  task automatic set_time(input logic [47:0] seconds, input int unsigned nanos);
    logic [31:0] status;
    csr_write(REG_SET_SECONDS_LOW, seconds[31:0]);
    csr_write(REG_SET_SECONDS_HIGH, 32'(seconds[47:32]));
    csr_write(REG_SET_NANOS, nanos);
    csr_write(REG_TIME_COMMAND, COMMAND_SET);
    do begin
      csr_read(REG_TIME_STATUS, status);
    end while (status[0]);
  endtask

  task automatic arm_step(input longint unsigned target, input logic [31:0] seconds,
                          input int unsigned nanos, input bit negative);
    csr_write(REG_STEP_TARGET_LOW, target[31:0]);
    csr_write(REG_STEP_TARGET_HIGH, target[63:32]);
    csr_write(REG_STEP_SECONDS, seconds);
    csr_write(REG_STEP_NANOS, {negative, 1'b0, 30'(nanos)});
    csr_write(REG_TIME_COMMAND, COMMAND_ARM);
  endtask

  task automatic wait_step_applied(input int limit);
    int start_steps;
    int waited;
    start_steps = applied_steps;
    waited = 0;
    while (applied_steps == start_steps && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (applied_steps == start_steps) begin
      fail("armed step was not applied");
    end
  endtask

  task automatic read_time(output logic [47:0] seconds, output logic [31:0] nanos,
                           output longint unsigned linear);
    logic [31:0] word;
    csr_read(REG_TIME_NANOS, nanos);
    csr_read(REG_TIME_SECONDS_LOW, word);
    seconds[31:0] = word;
    csr_read(REG_TIME_SECONDS_HIGH, word);
    seconds[47:32] = word[15:0];
    csr_read(REG_TIME_LINEAR_LOW, word);
    linear[31:0] = word;
    csr_read(REG_TIME_LINEAR_HIGH, word);
    linear[63:32] = word;
  endtask

  // Tests
  task automatic test_reset_values();
    logic [31:0] data;
    int registers[$] = '{REG_TIME_SECONDS_LOW, REG_TIME_SECONDS_HIGH, REG_TIME_FRACTION,
                         REG_TIME_LINEAR_LOW, REG_TIME_LINEAR_HIGH, REG_TIME_MONOTONIC,
                         REG_INCREMENT_NS, REG_INCREMENT_FRACTION, REG_SET_SECONDS_LOW,
                         REG_SET_SECONDS_HIGH, REG_SET_NANOS, REG_STEP_TARGET_LOW,
                         REG_STEP_TARGET_HIGH, REG_STEP_SECONDS, REG_STEP_NANOS,
                         REG_STEP_OFFSET_LOW, REG_STEP_OFFSET_HIGH, REG_TIME_COMMAND,
                         REG_TIME_STATUS, REG_PULSE_START_LOW, REG_PULSE_START_HIGH,
                         REG_PULSE_PERIOD, REG_PULSE_WIDTH, REG_PULSE_CONTROL};
    $display("reset_values: reading every register after reset");
    foreach (registers[index]) begin
      csr_read(registers[index], data);
    end
    csr_read(REG_INCREMENT_NS, data);
    if (data != 3) fail($sformatf("INCREMENT_NS reset value %0d", data));

    $display("reset_values: time runs from zero at 3 ns per clock");
    wait_cycles(100);
    csr_read(REG_TIME_NANOS, data);
  endtask

  task automatic test_increment_rate();
    $display("increment_rate: default increment");
    wait_cycles(200);
    for (int round = 0; round < 12; round++) begin
      int unsigned nanos;
      logic [31:0] fraction;
      nanos = rand_range(0, 12);
      fraction = rand32();
      if (round == 0) begin
        nanos = 2;
        fraction = 32'hFFFF_FFFF;
      end

      $display("increment_rate: increment %0d ns + %08h", nanos, fraction);
      set_increment(nanos, fraction);
      wait_cycles(rand_range(50, 400));
    end

    $display("increment_rate: fraction staged without the nanosecond write has no effect");
    csr_write(REG_INCREMENT_FRACTION, 32'h8000_0000);
    wait_cycles(100);
    csr_write(REG_INCREMENT_NS, 3);
    wait_cycles(200);
  endtask

  task automatic test_ptp_carry();
    $display("ptp_carry: nanoseconds carry into the low seconds word");
    set_time(48'h0000_FFFF_FFFF, 999_999_700);
    wait_cycles(200);

    $display("ptp_carry: seconds wrap at 2^48");
    set_time(48'hFFFF_FFFF_FFFF, 999_999_800);
    wait_cycles(200);

    $display("ptp_carry: large increment with fraction across second boundaries");
    set_increment(250, 32'hC000_0000);
    set_time(48'd12345, 999_990_000);
    wait_cycles(300);
  endtask

  task automatic test_atomic_read();
    logic [47:0] seconds;
    logic [31:0] nanos;
    longint unsigned linear;
    $display("atomic_read: snapshots with random gaps");
    set_increment(7, 32'h1234_5678);
    set_time(48'd1_700_000_000, 999_999_000);
    for (int round = 0; round < 60; round++) begin
      read_time(seconds, nanos, linear);
      if (longint'(seconds) * NS_PER_SECOND + longint'(nanos) != linear) begin
        fail($sformatf("views disagree: %0d.%09d and %0d", seconds, nanos, linear));
      end
      wait_cycles(rand_range(0, 300));
    end
  endtask

  task automatic test_step_forward();
    logic [47:0] seconds;
    logic [31:0] nanos;
    longint unsigned linear;
    $display("step_forward: offsets with and without a nanosecond carry");
    for (int round = 0; round < 8; round++) begin
      longint unsigned target;
      int unsigned step_nanos;
      logic [31:0] step_seconds;
      set_increment(rand_range(1, 9), rand32());
      read_time(seconds, nanos, linear);
      target = linear + rand_range(400, 3000);
      step_seconds = (round % 3 == 0) ? 0 : rand_range(0, 5);
      step_nanos = (round % 2 == 0) ? rand_range(999_990_000, 999_999_999) : rand_range(0, 999_999_999);

      $display("step_forward: target %0d, offset %0d.%09d", target, step_seconds, step_nanos);
      arm_step(target, step_seconds, step_nanos, 1'b0);
      wait_step_applied(5000);
      wait_cycles(rand_range(10, 100));
    end
  endtask

  task automatic test_step_backward();
    logic [47:0] seconds;
    logic [31:0] nanos;
    longint unsigned linear;
    $display("step_backward: negative offsets, borrowing from the seconds");
    set_time(48'd5000, 100);
    for (int round = 0; round < 8; round++) begin
      longint unsigned target;
      int unsigned step_nanos;
      logic [31:0] step_seconds;
      read_time(seconds, nanos, linear);
      target = linear + rand_range(300, 2000);
      step_seconds = rand_range(0, 3);
      step_nanos = (round % 2 == 0) ? rand_range(999_000_000, 999_999_999) : rand_range(0, 1000);

      $display("step_backward: target %0d, offset -%0d.%09d", target, step_seconds, step_nanos);
      arm_step(target, step_seconds, step_nanos, 1'b1);
      wait_step_applied(5000);
      wait_cycles(rand_range(10, 100));
    end
  endtask

  // Step so that nanos + I + c plus the offset lands exactly on an edge of the normalization
  task automatic step_to_edge(input int unsigned increment, input logic [31:0] fraction,
                              input logic [47:0] seconds_start, input longint signed nanos_wanted,
                              input longint signed landing, input logic [31:0] step_seconds);
    logic [47:0] seconds;
    logic [31:0] nanos;
    longint unsigned linear;
    longint signed second;
    longint signed per_clock;
    longint signed highest;
    longint signed clocks;
    longint signed nanos_at_step;
    longint signed step_nanos;
    bit negative;
    bit found;

    second = longint'(NS_PER_SECOND);
    per_clock = longint'(increment) + (fraction == 32'hFFFF_FFFF ? 1 : 0);
    set_increment(increment, fraction);

    // Shift the start by a nanosecond until nanos + I + c allows the landing
    found = 1'b0;
    for (int attempt = 0; attempt < 3 && !found; attempt++) begin
      set_time(seconds_start, 32'((nanos_wanted - 300 * per_clock + attempt + second) % second));
      read_time(seconds, nanos, linear);

      // Take the last clock whose nanos + I + c is at most the wanted value and has not wrapped
      highest = (nanos_wanted < second - 1 + per_clock) ? nanos_wanted : second - 1 + per_clock;
      clocks = (highest - longint'(nanos)) / per_clock;
      nanos_at_step = longint'(nanos) + clocks * per_clock;
      negative = landing < nanos_at_step;
      step_nanos = negative ? nanos_at_step - landing : landing - nanos_at_step;
      found = clocks >= 100 && step_nanos < second;
    end
    if (!found) begin
      fail($sformatf("step_edges: no step from %0d lands at %0d", nanos_at_step, landing));
      return;
    end

    $display("step_edges: I %0d, nanos + I + c = %0d, offset %s%0d.%09d, lands at %0d", per_clock,
             nanos_at_step, negative ? "-" : "+", step_seconds, step_nanos, landing);
    arm_step(linear + longint'(clocks * per_clock), step_seconds, 32'(step_nanos),
             negative);
    wait_step_applied(int'(clocks) + 50);
    if (last_step_total != landing) begin
      fail($sformatf("step_edges: step landed at %0d, wanted %0d", last_step_total, landing));
    end
    wait_cycles(5);
  endtask

  task automatic test_step_edges();
    int unsigned increments[4] = '{1, 255, 254, 137};
    logic [31:0] fractions[4] = '{32'h0, 32'h0, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
    longint signed second;
    second = longint'(NS_PER_SECOND);

    $display("step_edges: steps that land on each edge of the nanosecond range");
    for (int index = 0; index < 4; index++) begin
      int unsigned increment;
      logic [31:0] fraction;
      increment = increments[index];
      fraction = fractions[index];

      // From the middle of a second, across both edges
      step_to_edge(increment, fraction, 48'h00_0000_FF_FFFF, 80_000, second - 1, 0);
      step_to_edge(increment, fraction, 48'h00_0000_FF_FFFF, 80_000, second, 1);
      step_to_edge(increment, fraction, 48'h00_0000_FF_FFFF, 80_120, second + 1, 0);
      step_to_edge(increment, fraction, 48'h00_0001_00_0000, 80_000, 0, 1);
      step_to_edge(increment, fraction, 48'h00_0001_00_0000, 80_120, -1, 0);
      step_to_edge(increment, fraction, 48'h00_0001_00_0000, 300_000_255, 1, 0);

      // From the last window of a second
      step_to_edge(increment, fraction, 48'h00_0001_00_0000, second - 1, 0, 0);
      step_to_edge(increment, fraction, 48'h00_0001_00_0000, second - 1, 1, 1);
      step_to_edge(increment, fraction, 48'h00_0000_FF_FFFF, second - 1, second - 1, 0);
      step_to_edge(increment, fraction, 48'hFFFF_FFFF_FFFF, second - 1, second, 0);

      // From a sum past the end of the second
      step_to_edge(increment, fraction, 48'h00_0001_00_0000, 2 * second, second - 1, 1);
      step_to_edge(increment, fraction, 48'h00_0000_FF_FFFF, 2 * second, second, 0);
      step_to_edge(increment, fraction, 48'hFFFF_FFFF_FFFF, 2 * second, 2 * second - 1, 0);
      if (increment > 1) begin
        step_to_edge(increment, fraction, 48'h00_0000_FF_FFFF, 2 * second, 2 * second, 2);
      end
    end
  endtask

  task automatic test_step_past();
    logic [31:0] status;
    $display("step_past: a target already passed applies once arming ends");
    wait_cycles(500);
    arm_step(64'd10, 0, 123_456, 1'b0);
    wait_step_applied(200);
    csr_read(REG_TIME_STATUS, status);
    if (status[3:1] != 3'b100) fail($sformatf("status after step %b", status[3:0]));

    $display("step_past: cancel while arming and while armed");
    arm_step(64'hFFFF_0000_0000_0000, 1, 0, 1'b0);
    wait_cycles(5);
    csr_write(REG_TIME_COMMAND, COMMAND_CANCEL);
    wait_cycles(60);
    csr_read(REG_TIME_STATUS, status);
    if (status[2:1] != 2'b00) fail($sformatf("status after cancel %b", status[3:0]));
    arm_step(64'hFFFF_0000_0000_0000, 1, 0, 1'b0);
    wait_cycles(60);
    csr_read(REG_TIME_STATUS, status);
    if (status[2] != 1'b1) fail("step not armed");
    csr_write(REG_TIME_COMMAND, COMMAND_CANCEL);
    wait_cycles(60);

    $display("step_past: a time set while a step is armed");
    arm_step(64'd0, 0, 5, 1'b1);
    csr_write(REG_TIME_COMMAND, COMMAND_CANCEL);
    arm_step(64'd2_000_000_000_500, 2, 0, 1'b1);
    wait_cycles(40);
    set_time(48'd2000, 0);
    wait_step_applied(2000);
  endtask

  task automatic test_set_time();
    $display("set_time: sets forward and backward, each with its step offset");
    for (int round = 0; round < 16; round++) begin
      logic [47:0] seconds;
      if (round % 4 == 0) set_increment(rand_range(2, 4), rand32());
      seconds = {16'(rand32()), rand32()};
      if (round % 2 == 1) seconds = 48'(rand_range(0, 100));
      set_time(seconds, rand_range(0, 999_999_999));
      wait_cycles(rand_range(5, 50));
    end
  endtask

  task automatic test_pulse();
    logic [47:0] seconds;
    logic [31:0] nanos;
    longint unsigned linear;
    $display("pulse: period and width from a start time");
    read_time(seconds, nanos, linear);
    csr_write(REG_PULSE_START_LOW, 32'(linear + 600));
    csr_write(REG_PULSE_START_HIGH, 32'((linear + 600) >> 32));
    csr_write(REG_PULSE_PERIOD, 300);
    csr_write(REG_PULSE_WIDTH, 100);
    csr_write(REG_PULSE_CONTROL, 1);
    wait_cycles(1000);

    $display("pulse: forward step skips edges");
    read_time(seconds, nanos, linear);
    arm_step(linear + 200, 0, 5_000, 1'b0);
    wait_step_applied(500);
    wait_cycles(400);

    $display("pulse: backward step delays the next edge");
    read_time(seconds, nanos, linear);
    arm_step(linear + 200, 0, 2_000, 1'b1);
    wait_step_applied(500);
    wait_cycles(1500);

    $display("pulse: edges and falls that land exactly on a clock");
    set_increment(3, 32'h0);
    set_time(48'd0, 0);
    csr_write(REG_PULSE_CONTROL, 0);
    csr_write(REG_PULSE_START_LOW, 3000);
    csr_write(REG_PULSE_START_HIGH, 0);
    csr_write(REG_PULSE_PERIOD, 300);
    csr_write(REG_PULSE_WIDTH, 99);
    csr_write(REG_PULSE_CONTROL, 1);
    wait_cycles(1500);
    csr_write(REG_PULSE_WIDTH, 0);
    wait_cycles(500);

    $display("pulse: odd period with a fraction, then disable");
    set_increment(3, 32'h5555_5555);
    csr_write(REG_PULSE_PERIOD, 1001);
    csr_write(REG_PULSE_WIDTH, 1);
    wait_cycles(2000);
    csr_write(REG_PULSE_CONTROL, 0);
    wait_cycles(100);

    $display("pulse: output idle while the block is not operational");
    csr_write(REG_PULSE_CONTROL, 1);
    others_ready <= 1'b0;
    wait_cycles(500);
    others_ready <= 1'b1;
    wait_cycles(500);
  endtask

  task automatic test_errors();
    $display("errors: unmapped offsets and read-only registers");
    expect_error(1'b0, 'h007, 0);
    expect_error(1'b1, 'h3FF, 0);
    expect_error(1'b0, 'h025, 0);
    expect_error(1'b1, REG_TIME_NANOS, 1);
    expect_error(1'b1, REG_TIME_LINEAR_LOW, 1);
    expect_error(1'b1, REG_STEP_OFFSET_LOW, 1);
    expect_error(1'b1, REG_TIME_STATUS, 1);

    $display("errors: nanoseconds out of range");
    expect_error(1'b1, REG_SET_NANOS, 1_000_000_000);
    expect_error(1'b1, REG_STEP_NANOS, 32'h8000_0000 | 32'd1_073_741_823);

    $display("errors: bad commands and busy refusals");
    expect_error(1'b1, REG_TIME_COMMAND, 0);
    expect_error(1'b1, REG_TIME_COMMAND, 3);
    csr_write(REG_STEP_TARGET_HIGH, 32'h0100_0000);
    csr_write(REG_TIME_COMMAND, COMMAND_ARM);
    expect_error(1'b1, REG_TIME_COMMAND, COMMAND_SET);
    expect_error(1'b1, REG_STEP_SECONDS, 1);
    wait_cycles(40);
    expect_error(1'b1, REG_TIME_COMMAND, COMMAND_ARM);
    expect_error(1'b1, REG_STEP_TARGET_LOW, 1);
    csr_write(REG_TIME_COMMAND, COMMAND_SET);
    expect_error(1'b1, REG_SET_SECONDS_LOW, 1);
    expect_error(1'b1, REG_SET_NANOS, 1);
    expect_error(1'b1, REG_TIME_COMMAND, COMMAND_SET);
    wait_cycles(40);
    csr_write(REG_TIME_COMMAND, COMMAND_CANCEL);
    csr_write(REG_TIME_COMMAND, COMMAND_CANCEL);
  endtask

  task automatic random_operation();
    int choice;
    logic [31:0] data;
    logic [47:0] seconds;
    logic [31:0] nanos;
    longint unsigned linear;
    choice = rand_range(0, 9);
    case (choice)
      0: set_increment(rand_range(1, 8), rand32());
      1: set_time({16'(rand_range(0, 3)), rand32()}, rand_range(0, 999_999_999));
      2, 3: begin
        read_time(seconds, nanos, linear);
        arm_step(linear + rand_range(0, 2000), rand_range(0, 2), rand_range(0, 999_999_999), rand32() % 2 == 1);
      end
      4: csr_write(REG_TIME_COMMAND, COMMAND_CANCEL);
      5: read_time(seconds, nanos, linear);
      6: csr_read(rand_range(0, 'h28), data);
      7: begin
        csr_write(REG_PULSE_PERIOD, rand_range(0, 700));
        csr_write(REG_PULSE_WIDTH, rand_range(0, 300));
        csr_write(REG_PULSE_START_LOW, rand32());
        csr_write(REG_PULSE_CONTROL, rand32() % 2);
      end
      8: csr_access(rand32() % 2 == 1, rand_range(0, 'h30), rand32());
      default: wait_cycles(rand_range(0, 300));
    endcase
  endtask

  task automatic test_random();
    $display("random: 400 random register operations");
    strict = 1'b0;
    for (int round = 0; round < 400; round++) begin
      random_operation();
      if (round % 100 == 99) $display("random: %0d operations done", round + 1);
    end
  endtask

  task automatic test_reset_mid();
    logic [31:0] data;
    logic [47:0] seconds;
    logic [31:0] nanos;
    longint unsigned linear;
    $display("reset_mid: reset while a step is armed and the pulse runs");
    set_increment(5, 32'h4000_0000);
    set_time(48'd99, 999_000_000);
    read_time(seconds, nanos, linear);
    csr_write(REG_PULSE_START_LOW, 32'(linear + 100));
    csr_write(REG_PULSE_START_HIGH, 32'((linear + 100) >> 32));
    csr_write(REG_PULSE_PERIOD, 90);
    csr_write(REG_PULSE_WIDTH, 30);
    csr_write(REG_PULSE_CONTROL, 1);
    arm_step(linear + 100_000, 3, 0, 1'b0);
    wait_cycles(300);
    rst_n <= 1'b0;
    wait_cycles(3);

    $display("reset_mid: access in the first clock after init");
    csr.req_valid <= 1'b1;
    csr.req_write <= 1'b0;
    csr.req_addr <= CSR_ADDR_W'(REG_TIME_STATUS);
    wait_cycles(2);
    rst_n <= 1'b1;
    @(posedge clk);
    if (csr.req_ready || init_done) fail("ready during reset");
    @(posedge clk);
    if (!csr.req_ready || !init_done) fail("request not taken in the first clock after init");
    csr.req_valid <= 1'b0;
    do begin
      @(posedge clk);
    end while (!csr.resp_valid);
    if (csr.resp_rdata != 0) fail($sformatf("status after reset %08h", csr.resp_rdata));

    $display("reset_mid: traffic after the reset");
    strict = 1'b0;
    for (int round = 0; round < 100; round++) begin
      random_operation();
    end
    csr_read(REG_INCREMENT_NS, data);
  endtask

  initial begin
    int seed;
    error_count = 0;
    cycle = 0;
    model_valid = 1'b0;
    applied_steps = 0;
    applied_sets = 0;
    max_gap = 3;
    strict = 1'b1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(rand32());

    $display("tb_time_base: test %s seed %0d", test_name, seed);

    // Start idle in reset
    rst_n = 1'b0;
    others_ready = 1'b1;
    csr.req_valid = 1'b0;
    csr.req_write = 1'b0;
    csr.req_addr = '0;
    csr.req_wdata = '0;

    // Release the reset and wait for init
    wait_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!operational) @(posedge clk);

    // Run the test
    case (test_name)
      "reset_values": test_reset_values();
      "increment_rate": test_increment_rate();
      "ptp_carry": test_ptp_carry();
      "atomic_read": test_atomic_read();
      "step_forward": test_step_forward();
      "step_backward": test_step_backward();
      "step_past": test_step_past();
      "step_edges": test_step_edges();
      "set_time": test_set_time();
      "pulse": test_pulse();
      "errors": test_errors();
      "random": test_random();
      "reset_mid": test_reset_mid();
      default: $fatal(1, "ERROR unknown test %s", test_name);
    endcase
    wait_cycles(20);
    if (expected_responses.size() != 0) fail("responses missing at the end");

    $display("tb_time_base: %0d steps and %0d sets applied, %0d cycles", applied_steps, applied_sets, cycle);
    if (error_count != 0) begin
      $fatal(1, "ERROR test %s failed with %0d errors", test_name, error_count);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
