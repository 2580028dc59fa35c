// FRER sequence generator checker

module kgw_frer_gen_chk
  import kgw_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic operational,
  input logic init_done,
  input logic req_valid,
  input logic req_ready,
  input stream_t req_stream,
  input logic resp_valid
);

  logic [1:0] in_flight;

  // Count accepted requests not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + 2'(req_valid && req_ready) - 2'(resp_valid);
    end
  end

  // Nothing accepted before the sweep ends
  a_no_early_accept: assert property (@(posedge clk) disable iff (!rst_n)
      req_ready |-> operational && init_done);

  // Sweep ends within the block budget
  // Time only the oldest open rise of rst_n with a counter, because the simulator keeps a window of
  // 2,112 clocks for the sequence form and copies it every clock. A later rise is answered by the same
  // init_done. The count is not cleared by reset, as the sequence form has no disable, so it starts
  // from an initial value, which needs a plain always block rather than always_ff.
  localparam int SWEEP_W = $clog2(INIT_SWEEP_CYCLES + 1);

  logic rst_n_q;
  logic sweep_open;
  logic [SWEEP_W-1:0] sweep_clocks;

  initial sweep_open = 1'b0;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (init_done || (sweep_open && sweep_clocks == SWEEP_W'(INIT_SWEEP_CYCLES))) begin
      sweep_open <= 1'b0;
    end else if (!sweep_open && rst_n && !rst_n_q) begin
      sweep_open <= 1'b1;
      sweep_clocks <= SWEEP_W'(1);
    end else if (sweep_open) begin
      sweep_clocks <= sweep_clocks + 1'b1;
    end
  end

  a_sweep_bound: assert property (@(posedge clk)
    sweep_open && sweep_clocks == SWEEP_W'(INIT_SWEEP_CYCLES) |-> init_done);

  // Requester holds a waiting request
  a_request_stable: assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(req_stream));

  // One response per request, two clocks later
  a_response_latency: assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_ready |-> ##2 resp_valid);
  a_no_spurious_response: assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid |-> in_flight != '0);
  a_in_flight_bound: assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 2'd2);

endmodule

bind kgw_frer_gen kgw_frer_gen_chk u_frer_gen_chk (
  .clk(clk),
  .rst_n(rst_n),
  .operational(operational),
  .init_done(init_done),
  .req_valid(request.req_valid),
  .req_ready(request.req_ready),
  .req_stream(request.req_stream),
  .resp_valid(request.resp_valid)
);
