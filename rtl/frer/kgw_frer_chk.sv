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
  input stream_t context_stream[NUM_RX_CONTEXTS],
  input logic context_tagged[NUM_RX_CONTEXTS],
  input logic [SEQ_W-1:0] context_sequence[NUM_RX_CONTEXTS],
  input frer_verdict_e verdict,
  input logic table_req_valid,
  input logic table_req_write,
  input table_id_e table_req_table,
  input logic [TABLE_INDEX_W-1:0] table_req_index,
  input logic [TABLE_DATA_W-1:0] table_req_data,
  input time_t monotonic_ns,
  input logic compute_valid,
  // Only the stream, operation, number and verdict flags are checked
  // verilator lint_off UNUSEDSIGNAL
  input frer_request_t compute_request,
  input frer_tally_t computed_tally,
  // verilator lint_on UNUSEDSIGNAL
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
  a_ready_needs_valid: assert property (@(posedge clk) disable iff (!rst_n)
      (context_ready & ~context_valid) == '0);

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
  a_pause_holds: assert property (@(posedge clk) disable iff (!rst_n)
      pause_request |-> context_ready == '0);
  a_paused_idle: assert property (@(posedge clk) disable iff (!rst_n)
      paused |-> !frame_in_flight);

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

  // No sequence number passes twice
  // Every pass of a tagged frame on an enabled stream is kept with the tick of its compute clock,
  // the last 64 per stream since the stream's last table write. Numbers passed while one number
  // stays in a history of at most 32 are distinct and lie within 63 numbers, so 64 are enough to
  // see the first repeat. A repeat is allowed only once the timeout could have reset the stream.
  localparam int unsigned VERDICT_DELAY = 3;
  localparam int unsigned PASS_MEMORY = 64;

  logic frame_taken;
  logic [CONTEXT_W-1:0] frame_context;
  logic table_written;
  logic [VERDICT_DELAY-1:0] frame_due;
  stream_t stream_due[VERDICT_DELAY];
  logic tagged_due[VERDICT_DELAY];
  logic [SEQ_W-1:0] sequence_due[VERDICT_DELAY];
  logic [VERDICT_DELAY-1:0] table_due;
  stream_t table_stream_due[VERDICT_DELAY];
  logic enable_due[VERDICT_DELAY];
  logic [TIMEOUT_W-1:0] timeout_due[VERDICT_DELAY];

  // Find the frame taken this clock
  always_comb begin
    frame_taken = 1'b0;
    frame_context = '0;
    for (int index = 0; index < NUM_RX_CONTEXTS; index++) begin
      if (context_valid[index] && context_ready[index]) begin
        frame_taken = 1'b1;
        frame_context = CONTEXT_W'(index);
      end
    end
  end

  assign table_written = table_req_valid && table_req_ready && table_req_write
      && table_req_table == TABLE_FRER_STREAM && table_req_index < TABLE_INDEX_W'(NUM_STREAMS)
      && table_req_data[ENTRY_LENGTH_LSB+:LENGTH_W] != '0
      && table_req_data[ENTRY_LENGTH_LSB+:LENGTH_W] <= LENGTH_W'(HISTORY_MAX);

  // Delay requests to their verdict clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_due <= '0;
      table_due <= '0;
    end else begin
      frame_due <= {frame_due[VERDICT_DELAY-2:0], frame_taken};
      table_due <= {table_due[VERDICT_DELAY-2:0], table_written};
    end
    stream_due[0] <= context_stream[frame_context];
    tagged_due[0] <= context_tagged[frame_context];
    sequence_due[0] <= context_sequence[frame_context];
    table_stream_due[0] <= stream_t'(table_req_index);
    enable_due[0] <= table_req_data[ENTRY_ENABLE];
    timeout_due[0] <= table_req_data[ENTRY_TIMEOUT_LSB+:TIMEOUT_W];
    for (int stage = 1; stage < VERDICT_DELAY; stage++) begin
      stream_due[stage] <= stream_due[stage-1];
      tagged_due[stage] <= tagged_due[stage-1];
      sequence_due[stage] <= sequence_due[stage-1];
      table_stream_due[stage] <= table_stream_due[stage-1];
      enable_due[stage] <= enable_due[stage-1];
      timeout_due[stage] <= timeout_due[stage-1];
    end
  end

  // Keep time without wrapping, in ticks of the compute clock
  time_t previous_ns;
  logic [63:0] elapsed_ns;
  logic [63:0] compute_tick;

  always_ff @(posedge clk) begin
    previous_ns <= monotonic_ns;
    if (!rst_n) begin
      elapsed_ns <= 64'(monotonic_ns);
    end else begin
      elapsed_ns <= elapsed_ns + 64'(time_t'(monotonic_ns - previous_ns));
    end
  end

  assign compute_tick = elapsed_ns >> TICK_SHIFT;

  // Passes kept per stream
  logic stream_enabled[NUM_STREAMS];
  logic [TIMEOUT_W-1:0] stream_timeout[NUM_STREAMS];
  logic [SEQ_W-1:0] passed_number[NUM_STREAMS][PASS_MEMORY];
  logic [63:0] passed_tick[NUM_STREAMS][PASS_MEMORY];
  logic [PASS_MEMORY-1:0] passed_valid[NUM_STREAMS];
  logic [$clog2(PASS_MEMORY)-1:0] passed_next[NUM_STREAMS];
  stream_t due_stream;
  logic [SEQ_W-1:0] due_sequence;
  logic tracked_pass;
  logic repeat_pass;

  assign due_stream = stream_due[VERDICT_DELAY-1];
  assign due_sequence = sequence_due[VERDICT_DELAY-1];
  assign tracked_pass = frame_due[VERDICT_DELAY-1] && tagged_due[VERDICT_DELAY-1]
      && stream_enabled[due_stream] && verdict == FRER_PASS;

  always_comb begin
    repeat_pass = 1'b0;
    for (int entry = 0; entry < PASS_MEMORY; entry++) begin
      if (passed_valid[due_stream][entry] && passed_number[due_stream][entry] == due_sequence
          && (stream_timeout[due_stream] == '0
              || compute_tick - passed_tick[due_stream][entry]
                 < 64'(stream_timeout[due_stream]))) begin
        repeat_pass = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        stream_enabled[stream] <= 1'b0;
        stream_timeout[stream] <= '0;
        passed_valid[stream] <= '0;
        passed_next[stream] <= '0;
      end
    end else if (table_due[VERDICT_DELAY-1]) begin
      stream_enabled[table_stream_due[VERDICT_DELAY-1]] <= enable_due[VERDICT_DELAY-1];
      stream_timeout[table_stream_due[VERDICT_DELAY-1]] <= timeout_due[VERDICT_DELAY-1];
      passed_valid[table_stream_due[VERDICT_DELAY-1]] <= '0;
    end else if (tracked_pass) begin
      passed_number[due_stream][passed_next[due_stream]] <= due_sequence;
      passed_tick[due_stream][passed_next[due_stream]] <= compute_tick;
      passed_valid[due_stream][passed_next[due_stream]] <= 1'b1;
      passed_next[due_stream] <= passed_next[due_stream] + 1'b1;
    end
  end

  a_pass_once: assert property (@(posedge clk) disable iff (!rst_n) tracked_pass |-> !repeat_pass)
  else $error("stream %0d passed sequence number %0d twice", due_stream, due_sequence);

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
  .tally_push(write_tally_valid),
  .tally_ready(tally_ready),
  .pause_request(tables.pause_request),
  .paused(tables.paused),
  .frame_in_flight(frame_in_flight),
  .table_req_ready(tables.req_ready),
  .csr_req_ready(csr.req_ready),
  .context_stream(context_stream),
  .context_tagged(context_tagged),
  .context_sequence(context_sequence),
  .verdict(write_verdict),
  .table_req_valid(tables.req_valid),
  .table_req_write(tables.req_write),
  .table_req_table(tables.req_table),
  .table_req_index(tables.req_index),
  .table_req_data(tables.req_data),
  .monotonic_ns(time_bus.monotonic_ns),
  .compute_valid(compute_valid),
  .compute_request(compute_request),
  .computed_tally(computed_tally),
  .write_valid(write_valid),
  .write_op(write_op),
  .write_stream(write_stream)
);
