// Pulse output

module kgw_time_pulse
  import kgw_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                enable,
    input  logic [LINEAR_W-1:0] start_time,
    input  logic [        31:0] period,
    input  logic [        31:0] width,
    input  logic [LINEAR_W-1:0] linear_ns,
    output logic                pulse_out
);

  localparam int unsigned HALF_W = LINEAR_W / 2;
  localparam int unsigned QUARTER_W = HALF_W / 2;

  logic [LINEAR_W-1:0] edge_time;
  logic [HALF_W-1:0] edge_high_up;
  logic [LINEAR_W-1:0] fall_time;
  logic [HALF_W-1:0] linear_low;
  logic [HALF_W-1:0] linear_high;
  logic [HALF_W-1:0] edge_low;
  logic [HALF_W-1:0] edge_high;
  logic low_borrow;
  logic [HALF_W+1:0] beyond_period;
  logic since_high_zero;
  logic since_low_at_period;
  logic edge_reached;
  logic edge_missed;
  logic fall_reached;
  logic [HALF_W:0] next_edge_low;
  logic [HALF_W:0] next_fall_low;

  // Work on 32-bit halves, with the upper edge half plus one kept in a register
  // A 64-bit carry chain does not fit the clock, and edges can follow each other in
  // consecutive clocks while skipped edges are walked.
  assign linear_low = linear_ns[HALF_W-1:0];
  assign linear_high = linear_ns[LINEAR_W-1:HALF_W];
  assign edge_low = edge_time[HALF_W-1:0];
  assign edge_high = edge_time[LINEAR_W-1:HALF_W];

  // Position against the next edge
  // The lower half compare is taken by 16-bit quarters, to keep a 32-bit borrow chain off the
  // edge_reached enable.
  assign low_borrow = (linear_low[HALF_W-1:QUARTER_W] < edge_low[HALF_W-1:QUARTER_W])
                      || ((linear_low[HALF_W-1:QUARTER_W] == edge_low[HALF_W-1:QUARTER_W])
                          && (linear_low[QUARTER_W-1:0] < edge_low[QUARTER_W-1:0]));
  assign edge_reached = (linear_high > edge_high) || ((linear_high == edge_high) && !low_borrow);
  assign since_high_zero = low_borrow ? (linear_high == edge_high_up) : (linear_high == edge_high);

  // The lower half of linear_ns minus the edge is at least the period when this three-input
  // difference, plus 2^32 after a borrow, is not negative. The difference is formed as a lower
  // quarter and a select of the upper quarter for each borrow of 0, 1 or 2 out of it, to halve
  // the carry chain ahead of the edge enables.
  always_comb begin
    logic [QUARTER_W+1:0] low_part;
    logic [HALF_W-QUARTER_W+1:0] high_part[3];
    low_part = {2'b00, linear_low[QUARTER_W-1:0]} - {2'b00, edge_low[QUARTER_W-1:0]}
               - {2'b00, period[QUARTER_W-1:0]};
    for (int borrow = 0; borrow < 3; borrow++) begin
      high_part[borrow] = {2'b00, linear_low[HALF_W-1:QUARTER_W]} - {2'b00, edge_low[HALF_W-1:QUARTER_W]}
                          - {2'b00, period[HALF_W-1:QUARTER_W]} - (HALF_W - QUARTER_W + 2)'(borrow);
    end
    unique case (low_part[QUARTER_W+1:QUARTER_W])
      2'b00: beyond_period = {high_part[0], low_part[QUARTER_W-1:0]};
      2'b11: beyond_period = {high_part[1], low_part[QUARTER_W-1:0]};
      default: beyond_period = {high_part[2], low_part[QUARTER_W-1:0]};
    endcase
  end
  assign since_low_at_period = low_borrow ? !(beyond_period[HALF_W+1] && !beyond_period[HALF_W])
                                          : !beyond_period[HALF_W+1];
  assign edge_missed = edge_reached && (!since_high_zero || since_low_at_period);

  assign fall_reached = (linear_high > fall_time[LINEAR_W-1:HALF_W])
                        || ((linear_high == fall_time[LINEAR_W-1:HALF_W])
                            && (linear_low >= fall_time[HALF_W-1:0]));

  // Next edge and fall time, the upper half picked by the lower carry
  assign next_edge_low = {1'b0, edge_low} + {1'b0, period};
  assign next_fall_low = {1'b0, edge_low} + {1'b0, width};

  // Rise on an edge, skip edges a forward step jumped over
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse_out <= 1'b0;
      edge_time <= '0;
      edge_high_up <= HALF_W'(1);
      fall_time <= '0;
    end else if (!enable) begin
      pulse_out <= 1'b0;
      edge_time <= start_time;
      edge_high_up <= start_time[LINEAR_W-1:HALF_W] + 1'b1;
    end else if (edge_reached) begin
      edge_time[HALF_W-1:0] <= next_edge_low[HALF_W-1:0];
      if (next_edge_low[HALF_W]) begin
        edge_time[LINEAR_W-1:HALF_W] <= edge_high_up;
        edge_high_up <= edge_high_up + 1'b1;
      end
      if (!edge_missed) begin
        pulse_out <= 1'b1;
        fall_time <= {next_fall_low[HALF_W] ? edge_high_up : edge_high, next_fall_low[HALF_W-1:0]};
      end else if (fall_reached) begin
        pulse_out <= 1'b0;
      end
    end else if (fall_reached) begin
      pulse_out <= 1'b0;
    end
  end

endmodule
