// Time base register port

module kgw_time_base_regs
  import kgw_pkg::*;
  import kgw_time_base_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    output logic                      init_done,
           kgw_csr_if.unit            csr,

    // Time state, read live or through the snapshot
    input  logic [SECONDS_W-1:0]      seconds,
    input  logic [NANOS_W-1:0]        nanos,
    input  logic [FRAC_W-1:0]         fraction,
    input  logic [LINEAR_W-1:0]       linear,
    input  time_t                     monotonic,

    // Set and step state
    input  phase_e                    phase,
    input  logic                      armed,
    input  logic                      applied,
    input  logic                      set_busy,
    input  logic                      step_busy,
    input  logic [LINEAR_W-1:0]       step_linear,

    // Accepted writes
    output logic                      write_increment,
    output logic [INCREMENT_W-1:0]    increment_written,
    output logic                      command_set,
    output logic                      command_arm,
    output logic                      command_cancel,

    // Programmed values
    output logic [INCREMENT_W-1:0]    increment_ns,
    output logic [FRAC_W-1:0]         increment_fraction,
    output logic [FRAC_W-1:0]         fraction_staged,
    output logic [SECONDS_W-1:0]      set_seconds,
    output logic [NANOS_W-1:0]        set_nanos,
    output logic [LINEAR_W-1:0]       step_target,
    output logic [STEP_SECONDS_W-1:0] step_seconds,
    output logic [NANOS_W-1:0]        step_nanos,
    output logic                      step_negative,
    output logic [LINEAR_W-1:0]       pulse_start,
    output logic [31:0]               pulse_period,
    output logic [31:0]               pulse_width,
    output logic                      pulse_enable
);

  // Register map, word offsets
  localparam logic [CSR_ADDR_W-1:0] REG_TIME_NANOS = 10'h000;
  localparam logic [CSR_ADDR_W-1:0] REG_TIME_SECONDS_LOW = 10'h001;
  localparam logic [CSR_ADDR_W-1:0] REG_TIME_SECONDS_HIGH = 10'h002;
  localparam logic [CSR_ADDR_W-1:0] REG_TIME_FRACTION = 10'h003;
  localparam logic [CSR_ADDR_W-1:0] REG_TIME_LINEAR_LOW = 10'h004;
  localparam logic [CSR_ADDR_W-1:0] REG_TIME_LINEAR_HIGH = 10'h005;
  localparam logic [CSR_ADDR_W-1:0] REG_TIME_MONOTONIC = 10'h006;
  localparam logic [CSR_ADDR_W-1:0] REG_INCREMENT_NS = 10'h008;
  localparam logic [CSR_ADDR_W-1:0] REG_INCREMENT_FRACTION = 10'h009;
  localparam logic [CSR_ADDR_W-1:0] REG_SET_SECONDS_LOW = 10'h00C;
  localparam logic [CSR_ADDR_W-1:0] REG_SET_SECONDS_HIGH = 10'h00D;
  localparam logic [CSR_ADDR_W-1:0] REG_SET_NANOS = 10'h00E;
  localparam logic [CSR_ADDR_W-1:0] REG_STEP_TARGET_LOW = 10'h010;
  localparam logic [CSR_ADDR_W-1:0] REG_STEP_TARGET_HIGH = 10'h011;
  localparam logic [CSR_ADDR_W-1:0] REG_STEP_SECONDS = 10'h012;
  localparam logic [CSR_ADDR_W-1:0] REG_STEP_NANOS = 10'h013;
  localparam logic [CSR_ADDR_W-1:0] REG_STEP_OFFSET_LOW = 10'h014;
  localparam logic [CSR_ADDR_W-1:0] REG_STEP_OFFSET_HIGH = 10'h015;
  localparam logic [CSR_ADDR_W-1:0] REG_TIME_COMMAND = 10'h018;
  localparam logic [CSR_ADDR_W-1:0] REG_TIME_STATUS = 10'h019;
  localparam logic [CSR_ADDR_W-1:0] REG_PULSE_START_LOW = 10'h020;
  localparam logic [CSR_ADDR_W-1:0] REG_PULSE_START_HIGH = 10'h021;
  localparam logic [CSR_ADDR_W-1:0] REG_PULSE_PERIOD = 10'h022;
  localparam logic [CSR_ADDR_W-1:0] REG_PULSE_WIDTH = 10'h023;
  localparam logic [CSR_ADDR_W-1:0] REG_PULSE_CONTROL = 10'h024;

  // TIME_COMMAND codes, one bit each
  localparam logic [31:0] COMMAND_SET = 32'h1;
  localparam logic [31:0] COMMAND_ARM = 32'h2;
  localparam logic [31:0] COMMAND_CANCEL = 32'h4;

  // Snapshot for the atomic read
  logic [SECONDS_W-1:0] snap_seconds_q;
  logic [FRAC_W-1:0] snap_fraction_q;
  logic [LINEAR_W-1:0] snap_linear_q;
  time_t snap_monotonic_q;

  // Request and answer
  logic csr_accept;
  logic csr_write;
  logic [CSR_ADDR_W-1:0] csr_addr;
  logic [31:0] csr_wdata;
  logic resp_valid_q;
  logic resp_error_q;
  logic [31:0] resp_rdata_q;
  logic [31:0] read_data;
  logic read_ok;
  logic write_ok;

  assign csr_accept = csr.req_valid && csr.req_ready;
  assign csr_write  = csr.req_write;
  assign csr_addr   = csr.req_addr;
  assign csr_wdata  = csr.req_wdata;

  // Decode register reads
  always_comb begin
    read_ok   = 1'b1;
    read_data = '0;
    unique case (csr_addr)
      REG_TIME_NANOS: read_data = 32'(nanos);
      REG_TIME_SECONDS_LOW: read_data = snap_seconds_q[31:0];
      REG_TIME_SECONDS_HIGH: read_data = 32'(snap_seconds_q[SECONDS_W-1:32]);
      REG_TIME_FRACTION: read_data = snap_fraction_q;
      REG_TIME_LINEAR_LOW: read_data = snap_linear_q[31:0];
      REG_TIME_LINEAR_HIGH: read_data = snap_linear_q[63:32];
      REG_TIME_MONOTONIC: read_data = snap_monotonic_q;
      REG_INCREMENT_NS: read_data = 32'(increment_ns);
      REG_INCREMENT_FRACTION: read_data = fraction_staged;
      REG_SET_SECONDS_LOW: read_data = set_seconds[31:0];
      REG_SET_SECONDS_HIGH: read_data = 32'(set_seconds[SECONDS_W-1:32]);
      REG_SET_NANOS: read_data = 32'(set_nanos);
      REG_STEP_TARGET_LOW: read_data = step_target[31:0];
      REG_STEP_TARGET_HIGH: read_data = step_target[63:32];
      REG_STEP_SECONDS: read_data = step_seconds;
      REG_STEP_NANOS: read_data = {step_negative, 1'b0, step_nanos};
      REG_STEP_OFFSET_LOW: read_data = step_linear[31:0];
      REG_STEP_OFFSET_HIGH: read_data = step_linear[63:32];
      REG_TIME_COMMAND: read_data = '0;
      REG_TIME_STATUS: read_data = {28'd0, applied, armed, step_busy, set_busy};
      REG_PULSE_START_LOW: read_data = pulse_start[31:0];
      REG_PULSE_START_HIGH: read_data = pulse_start[63:32];
      REG_PULSE_PERIOD: read_data = pulse_period;
      REG_PULSE_WIDTH: read_data = pulse_width;
      REG_PULSE_CONTROL: read_data = {31'd0, pulse_enable};
      default: read_ok = 1'b0;
    endcase
  end

  // Decide whether a write is taken
  always_comb begin
    write_ok = 1'b0;
    unique case (csr_addr)
      REG_INCREMENT_NS, REG_INCREMENT_FRACTION: write_ok = 1'b1;
      REG_SET_SECONDS_LOW, REG_SET_SECONDS_HIGH: write_ok = !set_busy;
      REG_SET_NANOS: write_ok = !set_busy && csr_wdata[NANOS_W-1:0] < NS_PER_SECOND;
      REG_STEP_TARGET_LOW, REG_STEP_TARGET_HIGH, REG_STEP_SECONDS:
      write_ok = !step_busy && !armed;
      REG_STEP_NANOS: write_ok = !step_busy && !armed && csr_wdata[NANOS_W-1:0] < NS_PER_SECOND;
      REG_TIME_COMMAND: begin
        unique case (csr_wdata)
          COMMAND_SET: write_ok = phase == PHASE_IDLE;
          COMMAND_ARM: write_ok = phase == PHASE_IDLE && !armed;
          COMMAND_CANCEL: write_ok = 1'b1;
          default: write_ok = 1'b0;
        endcase
      end
      REG_PULSE_START_LOW, REG_PULSE_START_HIGH, REG_PULSE_PERIOD, REG_PULSE_WIDTH,
      REG_PULSE_CONTROL:
      write_ok = 1'b1;
      default: write_ok = 1'b0;
    endcase
  end

  // Flag the writes that start datapath work
  // An increment write is always taken, so its flag leaves out the write check to stay short.
  assign write_increment = csr_accept && csr_write && csr_addr == REG_INCREMENT_NS;
  assign increment_written = csr_wdata[INCREMENT_W-1:0];
  assign command_set = csr_accept && csr_write && write_ok && csr_addr == REG_TIME_COMMAND
                       && csr_wdata == COMMAND_SET;
  assign command_arm = csr_accept && csr_write && write_ok && csr_addr == REG_TIME_COMMAND
                       && csr_wdata == COMMAND_ARM;
  assign command_cancel = csr_accept && csr_write && write_ok && csr_addr == REG_TIME_COMMAND
                          && csr_wdata == COMMAND_CANCEL;

  // Answer one clock after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.req_ready <= 1'b0;
      resp_valid_q <= 1'b0;
      resp_error_q <= 1'b0;
      resp_rdata_q <= '0;
      init_done <= 1'b0;
    end else begin
      csr.req_ready <= 1'b1;
      init_done <= 1'b1;
      resp_valid_q <= csr_accept;
      if (csr_accept) begin
        resp_error_q <= csr_write ? !write_ok : !read_ok;
        resp_rdata_q <= (csr_write || !read_ok) ? '0 : read_data;
      end
    end
  end

  assign csr.resp_valid = resp_valid_q;
  assign csr.resp_error = resp_error_q;
  assign csr.resp_rdata = resp_rdata_q;

  // Programmed registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      increment_ns <= INCREMENT_RESET;
      increment_fraction <= '0;
      fraction_staged <= '0;
      set_seconds <= '0;
      set_nanos <= '0;
      step_target <= '0;
      step_seconds <= '0;
      step_nanos <= '0;
      step_negative <= 1'b0;
      pulse_start <= '0;
      pulse_period <= '0;
      pulse_width <= '0;
      pulse_enable <= 1'b0;
    end else if (csr_accept && csr_write && write_ok) begin
      unique case (csr_addr)
        REG_INCREMENT_NS: begin
          increment_ns <= csr_wdata[INCREMENT_W-1:0];
          increment_fraction <= fraction_staged;
        end
        REG_INCREMENT_FRACTION: fraction_staged <= csr_wdata;
        REG_SET_SECONDS_LOW: set_seconds[31:0] <= csr_wdata;
        REG_SET_SECONDS_HIGH: set_seconds[SECONDS_W-1:32] <= csr_wdata[SECONDS_W-33:0];
        REG_SET_NANOS: set_nanos <= csr_wdata[NANOS_W-1:0];
        REG_STEP_TARGET_LOW: step_target[31:0] <= csr_wdata;
        REG_STEP_TARGET_HIGH: step_target[63:32] <= csr_wdata;
        REG_STEP_SECONDS: step_seconds <= csr_wdata;
        REG_STEP_NANOS: begin
          step_nanos <= csr_wdata[NANOS_W-1:0];
          step_negative <= csr_wdata[31];
        end
        REG_PULSE_START_LOW: pulse_start[31:0] <= csr_wdata;
        REG_PULSE_START_HIGH: pulse_start[63:32] <= csr_wdata;
        REG_PULSE_PERIOD: pulse_period <= csr_wdata;
        REG_PULSE_WIDTH: pulse_width <= csr_wdata;
        REG_PULSE_CONTROL: pulse_enable <= csr_wdata[0];
        default: ;
      endcase
    end
  end

  // Snapshot on a read of the first time word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_seconds_q <= '0;
      snap_fraction_q <= '0;
      snap_linear_q <= '0;
      snap_monotonic_q <= '0;
    end else if (csr_accept && !csr_write && csr_addr == REG_TIME_NANOS) begin
      snap_seconds_q <= seconds;
      snap_fraction_q <= fraction;
      snap_linear_q <= linear;
      snap_monotonic_q <= monotonic;
    end
  end

endmodule
