// FRER recovery checker

module kgw_frer_chk
  import kgw_pkg::*;
  import kgw_frer_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic running,
  input logic [NUM_RX_CONTEXTS-1:0] context_valid,
  input logic [NUM_RX_CONTEXTS-1:0] context_ready,
  input logic [NUM_RX_CONTEXTS-1:0] reply_valid,
  input logic grant_table,
  input logic grant_csr,
  input logic grant_walk,
  input logic tally_push,
  input logic tally_ready,
  input logic pause_request,
  input logic paused,
  input logic frame_in_flight,
  input logic table_req_ready,
  input logic csr_req_ready,
  input logic compute_valid,
  input frer_request_t compute_request,
  input frer_tally_t computed_tally,
  input logic write_valid,
  input frer_op_e write_op,
  input stream_t write_stream
);

  // One admission per clock
  a_one_admission: assert property (@(posedge clk) disable iff (!rst_n)
      $countones({context_ready, grant_table, grant_csr, grant_walk}) <= 1);

  // Nothing accepted before init and operational
  a_ready_needs_running: assert property (@(posedge clk) disable iff (!rst_n)
      (context_ready != '0 || table_req_ready || csr_req_ready) |-> running);

  // Ready only for a waiting request
  a_ready_needs_valid: assert property (@(posedge clk) disable iff (!rst_n) (context_ready & ~context_valid) == '0);

  // Reply three clocks after acceptance, to the same context
  for (genvar index = 0; index < NUM_RX_CONTEXTS; index++) begin : g_context
    a_reply: assert property (@(posedge clk) disable iff (!rst_n)
        context_valid[index] && context_ready[index] |-> ##3 reply_valid[index]);
    a_reply_expected: assert property (@(posedge clk) disable iff (!rst_n)
        reply_valid[index] |-> $past(context_valid[index] && context_ready[index], 3));
  end

  // Tally FIFO never overflows
  a_tally_room: assert property (@(posedge clk) disable iff (!rst_n) tally_push |-> tally_ready);

  // No frame admitted during a commit pause
  a_pause_holds: assert property (@(posedge clk) disable iff (!rst_n) pause_request |-> context_ready == '0);
  a_paused_idle: assert property (@(posedge clk) disable iff (!rst_n) paused |-> !frame_in_flight);

  // Pause answer bound
  // Time only the oldest unanswered rise of pause_request with a counter, because the simulator
  // keeps 64 sequence states for a ##[1:64] window and updates them every clock. A paused in the
  // clock of a rise answers older rises only, so that rise then starts its own count.
  logic pause_request_q;
  logic pause_open;
  logic [6:0] pause_clocks;

  always_ff @(posedge clk) begin
    pause_request_q <= pause_request;
    if (!rst_n) begin
      pause_open <= 1'b0;
      pause_clocks <= '0;
    end else if (pause_request && !pause_request_q && (!pause_open || paused)) begin
      pause_open <= 1'b1;
      pause_clocks <= 7'd1;
    end else if (paused || (pause_open && pause_clocks == 7'd64)) begin
      pause_open <= 1'b0;
    end else if (pause_open) begin
      pause_clocks <= pause_clocks + 1'b1;
    end
  end

  a_paused_bound: assert property (@(posedge clk) disable iff (!rst_n)
    pause_open && pause_clocks == 7'd64 |-> paused);

  // Last passed number of each stream, and whether a timeout has reset it since
  logic [NUM_STREAMS-1:0] stream_seen;
  logic [NUM_STREAMS-1:0] stream_timed_out;
  logic [SEQ_W-1:0] last_passed[NUM_STREAMS];
  logic frame_passed;
  logic wrap_after_outage;

  assign frame_passed = compute_valid && compute_request.op == OP_FRAME && computed_tally.passed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_seen <= '0;
      stream_timed_out <= '0;
    end else if (compute_valid) begin
      if (computed_tally.reset) begin
        stream_timed_out[compute_request.stream] <= 1'b1;
      end
      if (frame_passed) begin
        stream_seen[compute_request.stream] <= 1'b1;
        stream_timed_out[compute_request.stream] <= 1'b0;
        last_passed[compute_request.stream] <= compute_request.sequence_number;
      end
    end
  end

  // A number below the last one passed, taken after a timeout, means the tag wrapped in the outage
  assign wrap_after_outage = frame_passed && stream_seen[compute_request.stream]
      && (stream_timed_out[compute_request.stream] || computed_tally.reset)
      && compute_request.sequence_number < last_passed[compute_request.stream];

  c_wrap_during_outage: cover property (@(posedge clk) disable iff (!rst_n) wrap_after_outage);

  // A frame and a walker visit of one stream in adjacent pipeline stages
  c_walker_meets_frame: cover property (@(posedge clk) disable iff (!rst_n)
    compute_valid && write_valid && write_stream == compute_request.stream
    && ((compute_request.op == OP_FRAME && write_op == OP_WALK)
        || (compute_request.op == OP_WALK && write_op == OP_FRAME)));

endmodule

bind kgw_frer kgw_frer_chk u_frer_chk (
  .clk(clk),
  .rst_n(rst_n),
  .running(running),
  .context_valid(context_valid),
  .context_ready(context_ready),
  .reply_valid(reply_valid),
  .grant_table(grant_table),
  .grant_csr(grant_csr),
  .grant_walk(grant_walk),
  .tally_push(tally_push),
  .tally_ready(tally_ready),
  .pause_request(tables.pause_request),
  .paused(tables.paused),
  .frame_in_flight(frame_in_flight),
  .table_req_ready(tables.req_ready),
  .csr_req_ready(csr.req_ready),
  .compute_valid(compute_valid),
  .compute_request(compute_request),
  .computed_tally(computed_tally),
  .write_valid(write_valid),
  .write_op(write_op),
  .write_stream(write_stream)
);
