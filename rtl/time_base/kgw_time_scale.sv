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
  localparam int unsigned HALF_W = LINEAR_W / 2;

  // Count the zero bits at the bottom of the constant
  function automatic int unsigned low_zero_bits(input logic [2**BIT_INDEX_W-1:0] value);
    for (int index = 0; index < 2 ** BIT_INDEX_W; index++) begin
      if (value[index]) begin
        return index;
      end
    end
    return 2 ** BIT_INDEX_W;
  endfunction

  // Skip the zero bits at the bottom of the constant, which frees the last clocks for the
  // carry between the halves of the sum
  localparam int unsigned SKIP_BITS = low_zero_bits(NS_PER_SECOND);
  localparam logic [2**BIT_INDEX_W-1:0] NS_PER_SECOND_SKIPPED = NS_PER_SECOND >> SKIP_BITS;

  if (SKIP_BITS == 0) begin : g_no_skip
    $error("the constant needs a zero low bit for the carry clock");
  end

  logic busy;
  logic [BIT_INDEX_W-1:0] bit_index;
  logic [LINEAR_W-1:0] multiplicand;
  logic [LINEAR_W-1:0] addend;
  logic low_carry;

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
  // The upper half adds the carry of the lower half one clock late. The last set bit of the
  // constant is taken SKIP_BITS clocks before done, so the last carry is in by then.
  assign addend = NS_PER_SECOND_SKIPPED[bit_index] ? multiplicand : '0;

  always_ff @(posedge clk) begin
    if (start) begin
      result <= LINEAR_W'(nanos);
      low_carry <= 1'b0;
      multiplicand <= LINEAR_W'(seconds) << SKIP_BITS;
    end else if (busy) begin
      {low_carry, result[HALF_W-1:0]} <= {1'b0, result[HALF_W-1:0]} + {1'b0, addend[HALF_W-1:0]};
      result[LINEAR_W-1:HALF_W] <= result[LINEAR_W-1:HALF_W] + addend[LINEAR_W-1:HALF_W]
                                   + HALF_W'(low_carry);
      multiplicand <= {multiplicand[LINEAR_W-2:0], 1'b0};
    end
  end

endmodule
