// Restoring divider for cycle positions

module kgw_egress_sched_divider
  import kgw_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic start,
  input logic [LINEAR_W-1:0] dividend,
  input logic [31:0] divisor,
  output logic busy,
  output logic done,
  output logic [LINEAR_W-1:0] quotient,
  output logic [31:0] remainder
);

  localparam int unsigned STEP_W = $clog2(LINEAR_W + 1);

  logic [STEP_W-1:0] steps_left;
  logic [32:0] partial;
  logic [32:0] trial;
  logic [31:0] divisor_held;

  // One quotient bit per clock, most significant first
  assign partial = {remainder, quotient[LINEAR_W-1]};
  assign trial = partial - {1'b0, divisor_held};

  // Count the steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      steps_left <= '0;
    end else begin
      done <= 1'b0;
      if (start && !busy) begin
        busy <= 1'b1;
        steps_left <= STEP_W'(LINEAR_W);
      end else if (busy) begin
        steps_left <= steps_left - 1'b1;
        if (steps_left == STEP_W'(1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // Subtract where the divisor fits
  always_ff @(posedge clk) begin
    if (start && !busy) begin
      quotient <= dividend;
      remainder <= '0;
      divisor_held <= divisor;
    end else if (busy) begin
      if (!trial[32]) begin
        remainder <= trial[31:0];
        quotient <= {quotient[LINEAR_W-2:0], 1'b1};
      end else begin
        remainder <= partial[31:0];
        quotient <= {quotient[LINEAR_W-2:0], 1'b0};
      end
    end
  end

endmodule
