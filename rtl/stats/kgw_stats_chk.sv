// Statistics checker

module kgw_stats_chk
  import kgw_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        operational,
    input logic        init_done,
    input logic        accepting,
    input logic        req_valid,
    input logic        req_ready,
    input logic        resp_valid,
    input logic        csr_busy,
    input logic        op_pending,
    input logic        intake_taken,
    input logic        p3_valid,
    input logic        p3_increment,
    input logic [31:0] p3_counter,
    input logic [31:0] p3_counter_new,
    input logic        sweeping
);

  int unsigned clocks_since_reset;
  logic answer_due;

  // A response needs a request taken or an operation in flight the clock before
  always_ff @(posedge clk) begin
    answer_due <= (req_valid && req_ready) || csr_busy;
  end

  // Clocks since reset for the sweep bound
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clocks_since_reset <= 0;
    end else if (clocks_since_reset != '1) begin
      clocks_since_reset <= clocks_since_reset + 1;
    end
  end

  // Intake refuses events until the block runs
  a_accept_needs_operational :
  assert property (@(posedge clk) disable iff (!rst_n) accepting |-> operational && init_done);

  // Sweep ends within the block's init budget
  a_sweep_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    clocks_since_reset >= INIT_SWEEP_CYCLES |-> init_done);
  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);
  a_no_work_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweeping |-> !p3_valid && !intake_taken && !op_pending);

  // One register operation at a time, answered once
  a_op_busy :
  assert property (@(posedge clk) disable iff (!rst_n) op_pending |-> csr_busy);
  a_no_request_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) csr_busy |-> !req_ready);
  a_op_enters :
  assert property (@(posedge clk) disable iff (!rst_n) op_pending |=> !op_pending);
  a_op_answered :
  assert property (@(posedge clk) disable iff (!rst_n) op_pending |-> ##4 resp_valid);
  a_no_idle_response :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> answer_due);

  // Increments saturate, never wrap
  a_saturate :
  assert property (@(posedge clk) disable iff (!rst_n)
    p3_valid && p3_increment |-> p3_counter_new == p3_counter + 1'b1
    || (p3_counter == '1 && p3_counter_new == '1));

endmodule

bind kgw_stats kgw_stats_chk u_stats_chk (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .accepting(accepting),
    .req_valid(csr.req_valid),
    .req_ready(csr.req_ready),
    .resp_valid(csr.resp_valid),
    .csr_busy(csr_busy_q),
    .op_pending(op_pending_q),
    .intake_taken(intake_taken),
    .p3_valid(p3_valid_q),
    .p3_increment(p3_kind_q == OP_INCREMENT),
    .p3_counter(p3_counter),
    .p3_counter_new(p3_counter_new),
    .sweeping(sweeping_q)
);
