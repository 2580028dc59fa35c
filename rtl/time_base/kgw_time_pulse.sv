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

  logic [LINEAR_W-1:0] edge_time;
  logic [LINEAR_W-1:0] fall_time;
  logic [LINEAR_W:0] since_edge;
  logic edge_reached;
  logic edge_missed;
  logic fall_reached;

  // Position against the next edge
  assign since_edge = {1'b0, linear_ns} - {1'b0, edge_time};
  assign edge_reached = !since_edge[LINEAR_W];
  assign edge_missed = edge_reached
                       && (since_edge[LINEAR_W-1:32] != '0 || since_edge[31:0] >= period);
  assign fall_reached = linear_ns >= fall_time;

  // Rise on an edge, skip edges a forward step jumped over
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse_out <= 1'b0;
      edge_time <= '0;
      fall_time <= '0;
    end else if (!enable) begin
      pulse_out <= 1'b0;
      edge_time <= start_time;
    end else if (edge_reached) begin
      edge_time <= edge_time + LINEAR_W'(period);
      if (!edge_missed) begin
        pulse_out <= 1'b1;
        fall_time <= edge_time + LINEAR_W'(width);
      end else if (fall_reached) begin
        pulse_out <= 1'b0;
      end
    end else if (fall_reached) begin
      pulse_out <= 1'b0;
    end
  end

endmodule
