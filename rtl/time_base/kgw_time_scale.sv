// Seconds to nanoseconds

module kgw_time_scale
  import kgw_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic                 cancel,
    input  logic [SECONDS_W-1:0] seconds,
    input  logic [  NANOS_W-1:0] nanos,
    output logic                 done,
    output logic [ LINEAR_W-1:0] result
);

  localparam int unsigned BIT_INDEX_W = $clog2(NANOS_W);
  localparam logic [2**BIT_INDEX_W-1:0] NS_PER_SECOND = (2 ** BIT_INDEX_W)'(1_000_000_000);
  localparam logic [BIT_INDEX_W-1:0] LAST_BIT = BIT_INDEX_W'(NANOS_W - 1);

  logic busy;
  logic [BIT_INDEX_W-1:0] bit_index;
  logic [LINEAR_W-1:0] multiplicand;

  // Count the steps, one bit of the constant per clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      bit_index <= '0;
    end else begin
      done <= 1'b0;
      if (cancel) begin
        busy <= 1'b0;
      end else if (start) begin
        busy <= 1'b1;
        bit_index <= '0;
      end else if (busy) begin
        bit_index <= bit_index + 1'b1;
        if (bit_index == LAST_BIT) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // Accumulate seconds x 10^9 on top of the nanoseconds
  always_ff @(posedge clk) begin
    if (start) begin
      result <= LINEAR_W'(nanos);
      multiplicand <= LINEAR_W'(seconds);
    end else if (busy) begin
      if (NS_PER_SECOND[bit_index]) begin
        result <= result + multiplicand;
      end
      multiplicand <= {multiplicand[LINEAR_W-2:0], 1'b0};
    end
  end

endmodule
