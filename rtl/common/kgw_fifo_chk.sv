// FIFO checker

module kgw_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !in_ready && !out_valid);

  // No push when full, no pop when empty
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == FULL |-> !in_ready);
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid);

  // Count within depth, where the count width can exceed it
  if (2 ** COUNT_W != DEPTH + 1) begin : g_range
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= FULL);
  end

  // Count follows the transfers
  a_count_up :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |=> count == $past(
      count
  ) + 1'b1);
  a_count_down :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !push |=> count == $past(
      count
  ) - 1'b1);
  a_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n) push == pop |=> count == $past(count));

  // Flags agree with the count once out of reset
  a_ready_flag :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> in_ready == (count != FULL));
  a_valid_flag :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> out_valid == (count != '0));

  // Head word holds while stalled
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule

bind kgw_fifo kgw_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);
