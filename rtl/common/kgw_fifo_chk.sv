// FIFO checker

module kgw_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter bit REGISTERED_HEAD = 1'b0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    // Read only beside a registered head
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [          WIDTH-1:0] head_data,
    /* verilator lint_on UNUSEDSIGNAL */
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

  // Keep the previous clock
  // The checks below compare with these registers rather than with $past, because a sequence held
  // over a clock in each of about a hundred FIFOs cost a tenth of the top-level simulation time.
  // Each flag is cleared in reset, so that no check starts in a clock of reset.
  logic               running_q;
  logic               push_q;
  logic               pop_q;
  logic               held_q;
  logic [COUNT_W-1:0] count_q;
  logic [  WIDTH-1:0] out_data_q;
  logic               head_moved;

  always_ff @(posedge clk) begin
    running_q  <= rst_n;
    push_q     <= rst_n && push;
    pop_q      <= rst_n && pop;
    held_q     <= rst_n && out_valid && !out_ready;
    count_q    <= count;
    out_data_q <= out_data;
  end

  assign head_moved = held_q && !(out_valid && out_data === out_data_q);

  // Count follows the transfers
  a_count_up :
  assert property (@(posedge clk) disable iff (!rst_n) push_q && !pop_q |-> count == count_q + 1'b1);
  a_count_down :
  assert property (@(posedge clk) disable iff (!rst_n) pop_q && !push_q |-> count == count_q - 1'b1);
  a_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && push_q == pop_q |-> count == count_q);

  // Flags agree with the count once out of reset
  a_ready_flag :
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> in_ready == (count != FULL));
  a_valid_flag :
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> out_valid == (count != '0));

  // Head word holds while stalled
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !head_moved);

  // A registered head word equals the word at the read pointer while it is offered
  // An empty queue's head word is never read, and in four states it stays unknown until the
  // first push.
  if (REGISTERED_HEAD) begin : g_registered_head
    a_head_register :
    assert property (@(posedge clk) disable iff (!rst_n) running_q && out_valid |-> out_data == head_data);
  end

endmodule

bind kgw_fifo kgw_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .REGISTERED_HEAD(REGISTERED_HEAD)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .head_data(storage[read_ptr]),
    .count(count)
);
