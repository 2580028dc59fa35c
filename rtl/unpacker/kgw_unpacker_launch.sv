// Unpacker launch time

module kgw_unpacker_launch
  import kgw_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                sample,
    input  logic [LINEAR_W-1:0] linear_ns,
    input  time_t               monotonic_ns,
    input  logic                start,
    input  logic [LINEAR_W-1:0] container_time,
    input  time_t               latency,
    output logic                done,
    output logic                in_range,
    output time_t               launch_time
);

  logic [LINEAR_W-1:0] linear_held;
  time_t monotonic_held;
  logic low_valid;
  logic [TIME_W+1:0] low_sum;
  time_t low;
  logic [1:0] low_carry;
  logic high_valid;
  time_t high;
  logic [1:0] low_top;

  // Sample both counts in one clock
  always_ff @(posedge clk) begin
    if (sample) begin
      linear_held <= linear_ns;
      monotonic_held <= monotonic_ns;
    end
  end

  // Subtract the low halves, keeping the carry of three operands
  assign low_sum = {2'b00, container_time[TIME_W-1:0]} + {2'b00, latency} + {2'b00, ~linear_held[TIME_W-1:0]} +
                   (TIME_W + 2)'(1);

  // Finish the sum and the range check over two more clocks. The inputs are
  // not held here because they stay put until the next container.
  always_ff @(posedge clk) begin
    if (start) begin
      low <= low_sum[TIME_W-1:0];
      low_carry <= low_sum[TIME_W+1:TIME_W];
    end
    if (low_valid) begin
      high <= container_time[LINEAR_W-1:TIME_W] + ~linear_held[LINEAR_W-1:TIME_W] + TIME_W'(low_carry);
      low_top <= low[TIME_W-1:TIME_W-2];
      launch_time <= monotonic_held + low;
    end
    if (high_valid) begin
      in_range <= ((high == '0) && !low_top[1]) || ((high == '1) && (low_top == 2'b11));
    end
  end

  // Stage valids
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_valid <= 1'b0;
      high_valid <= 1'b0;
      done <= 1'b0;
    end else begin
      low_valid <= start;
      high_valid <= low_valid;
      done <= high_valid;
    end
  end

endmodule
