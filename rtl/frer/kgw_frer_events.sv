// FRER counter events

module kgw_frer_events
  import kgw_pkg::*;
  import kgw_frer_pkg::*;
#(
  parameter int unsigned DEPTH = 8
) (
  input logic clk,
  input logic rst_n,
  input logic tally_valid,
  input frer_tally_t tally,
  output logic tally_ready,
  output logic [$clog2(DEPTH+1)-1:0] count,
  kgw_stat_if.reporter stat
);

  logic fifo_out_valid;
  logic fifo_out_ready;
  frer_tally_t fifo_out_data;
  logic work_valid;
  frer_tally_t work;
  logic [STAT_COUNTER_W-1:0] counter;
  logic last;
  frer_tally_t next_work;

  kgw_fifo #(
    .WIDTH($bits(frer_tally_t)),
    .DEPTH(DEPTH)
  ) u_tallies (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(tally_valid),
    .in_ready(tally_ready),
    .in_data(tally),
    .out_valid(fifo_out_valid),
    .out_ready(fifo_out_ready),
    .out_data(fifo_out_data),
    .count(count)
  );

  // Pick the next counter of the tally in hand
  always_comb begin
    next_work = work;
    counter = STAT_FRER_LOST;
    if (work.reset) begin
      counter = STAT_FRER_RESETS;
      next_work.reset = 1'b0;
    end else if (work.passed) begin
      counter = STAT_FRER_PASSED;
      next_work.passed = 1'b0;
    end else if (work.discarded) begin
      counter = STAT_FRER_DISCARDED;
      next_work.discarded = 1'b0;
    end else if (work.out_of_order) begin
      counter = STAT_FRER_OUT_OF_ORDER;
      next_work.out_of_order = 1'b0;
    end else if (work.rogue) begin
      counter = STAT_FRER_ROGUE;
      next_work.rogue = 1'b0;
    end else if (work.tagless) begin
      counter = STAT_FRER_TAGLESS;
      next_work.tagless = 1'b0;
    end else begin
      next_work.lost = work.lost - 1'b1;
    end
  end

  assign last = (next_work.reset | next_work.passed | next_work.discarded | next_work.out_of_order
      | next_work.rogue | next_work.tagless) == 1'b0 && next_work.lost == '0;

  assign stat.valid = work_valid;
  assign stat.event_data = '{set: STAT_SET_STREAM, index: work.stream, counter: counter};
  assign fifo_out_ready = !work_valid || (stat.ready && last);

  // Hold one tally and send its events one per clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work_valid <= 1'b0;
    end else if (fifo_out_ready) begin
      work_valid <= fifo_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_out_ready) begin
      work <= fifo_out_data;
    end else if (stat.ready) begin
      work <= next_work;
    end
  end

endmodule
