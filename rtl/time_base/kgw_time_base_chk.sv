// Time base checker

module kgw_time_base_chk
  import kgw_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 operational,
    input logic                 req_valid,
    input logic                 req_ready,
    input logic                 resp_valid,
    input logic  [ NANOS_W-1:0] nanos,
    input logic  [LINEAR_W-1:0] linear_ns,
    input time_t                monotonic_ns,
    input logic                 step_valid,
    input logic  [         7:0] increment_ns,
    input logic                 armed,
    input logic                 step_busy,
    input logic                 set_busy,
    input logic                 pulse_out
);

  localparam logic [NANOS_W-1:0] NS_PER_SECOND = NANOS_W'(1_000_000_000);

  logic accept;
  logic running;
  time_t monotonic_previous;
  logic [LINEAR_W-1:0] linear_previous;
  logic [7:0] increment_previous;
  time_t monotonic_delta;
  logic [LINEAR_W-1:0] linear_delta;

  assign accept = req_valid && req_ready;

  // Values of the previous clock
  always_ff @(posedge clk) begin
    running <= rst_n;
    monotonic_previous <= monotonic_ns;
    linear_previous <= linear_ns;
    increment_previous <= increment_ns;
  end

  assign monotonic_delta = monotonic_ns - monotonic_previous;
  assign linear_delta = linear_ns - linear_previous;

  // Register port answers each request once, one clock later
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !req_ready);
  a_resp_follows :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> resp_valid);
  a_resp_only_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) !accept |=> !resp_valid);

  // PTP nanoseconds stay below one second
  a_nanos_range :
  assert property (@(posedge clk) disable iff (!rst_n) nanos < NS_PER_SECOND);

  // Monotonic count never jumps
  a_monotonic_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
    running |-> monotonic_delta == time_t'(increment_previous)
    || monotonic_delta == time_t'(increment_previous) + 1'b1);

  // Linear time moves by the increment unless a step or set lands
  a_linear_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
    running && !step_valid |-> linear_delta == LINEAR_W'(increment_previous)
    || linear_delta == LINEAR_W'(increment_previous) + 1'b1);

  // One arithmetic job at a time
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) !(step_busy && set_busy));
  a_armed_not_arming :
  assert property (@(posedge clk) disable iff (!rst_n) !(armed && step_busy));

  // Pulse idle until operational
  a_pulse_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(operational) |-> !pulse_out);

endmodule

bind kgw_time_base kgw_time_base_chk u_time_base_chk (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .req_valid(csr.req_valid),
    .req_ready(csr.req_ready),
    .resp_valid(csr.resp_valid),
    .nanos(nanos_q),
    .linear_ns(linear_q),
    .monotonic_ns(monotonic_q),
    .step_valid(step_valid_q),
    .increment_ns(increment_ns),
    .armed(armed_q),
    .step_busy(step_busy),
    .set_busy(set_busy),
    .pulse_out(pulse_out)
);
