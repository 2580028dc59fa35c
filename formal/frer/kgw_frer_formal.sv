// FRER recovery proof harness

module kgw_frer_formal
  import kgw_pkg::*;
  import kgw_frer_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic operational,
  input logic [NUM_RX_CONTEXTS-1:0] offer_valid,
  input logic [NUM_RX_CONTEXTS-1:0][STREAM_W-1:0] offer_stream,
  input logic [NUM_RX_CONTEXTS-1:0] offer_tagged,
  input logic [NUM_RX_CONTEXTS-1:0][SEQ_W-1:0] offer_sequence,
  input logic table_valid,
  input logic table_write,
  input logic [5:0] table_id,
  input logic [TABLE_INDEX_W-1:0] table_index,
  input logic [TABLE_DATA_W-1:0] table_data,
  input logic pause_request,
  input logic csr_valid,
  input logic csr_write,
  input logic [CSR_ADDR_W-1:0] csr_addr,
  input logic [31:0] csr_wdata,
  input logic stat_ready,
  input time_t monotonic_ns,
  input logic [SEQ_W-1:0] pick_number,
  input logic [STREAM_W-1:0] pick_stream
);

  localparam int unsigned DELAY = 3;
  localparam int unsigned PASSES_W = 11;
  localparam int unsigned ELAPSED_W = TICK_W + 1;
  localparam logic [ELAPSED_W-1:0] ELAPSED_CAP = ELAPSED_W'(1) << TICK_W;

  kgw_csr_if csr ();
  kgw_table_if tables ();
  kgw_stat_if stat ();
  kgw_time_if time_bus ();
  kgw_frer_gen_if generate_port ();
  kgw_frer_rec_if contexts [NUM_RX_CONTEXTS] ();

  logic init_done;

  kgw_frer u_frer (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .csr(csr),
    .tables(tables),
    .stat(stat),
    .time_bus(time_bus),
    .generate_port(generate_port),
    .contexts(contexts)
  );

  // Reset in the first clock only
  logic first_clock = 1'b1;

  always_ff @(posedge clk) begin
    first_clock <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_clock);
  end

  // Drive the ports
  logic [NUM_RX_CONTEXTS-1:0] offer_ready;
  logic [NUM_RX_CONTEXTS-1:0] reply_valid;
  frer_verdict_e reply_verdict [NUM_RX_CONTEXTS];

  for (genvar index = 0; index < NUM_RX_CONTEXTS; index++) begin : g_context
    assign contexts[index].req_valid = offer_valid[index];
    assign contexts[index].req_stream = offer_stream[index];
    assign contexts[index].req_tagged = offer_tagged[index];
    assign contexts[index].req_sequence = offer_sequence[index];
    assign offer_ready[index] = contexts[index].req_ready;
    assign reply_valid[index] = contexts[index].resp_valid;
    assign reply_verdict[index] = contexts[index].resp_verdict;
  end

  assign tables.req_valid = table_valid;
  assign tables.req_write = table_write;
  assign tables.req_table = table_id_e'(table_id);
  assign tables.req_index = table_index;
  assign tables.req_data = table_data;
  assign tables.pause_request = pause_request;
  assign csr.req_valid = csr_valid;
  assign csr.req_write = csr_write;
  assign csr.req_addr = csr_addr;
  assign csr.req_wdata = csr_wdata;
  assign stat.ready = stat_ready;
  assign generate_port.req_valid = 1'b0;
  assign generate_port.req_stream = '0;
  assign time_bus.linear_ns = '0;
  assign time_bus.fraction = '0;
  assign time_bus.seconds = '0;
  assign time_bus.nanos = '0;
  assign time_bus.monotonic_ns = monotonic_ns;
  assign time_bus.step_valid = 1'b0;
  assign time_bus.step_offset = '0;

  // Hold every request until it is taken
  logic [NUM_RX_CONTEXTS-1:0] offer_held;
  logic [NUM_RX_CONTEXTS-1:0][STREAM_W-1:0] held_stream;
  logic [NUM_RX_CONTEXTS-1:0] held_tagged;
  logic [NUM_RX_CONTEXTS-1:0][SEQ_W-1:0] held_sequence;
  logic table_held;
  logic held_write;
  logic [5:0] held_id;
  logic [TABLE_INDEX_W-1:0] held_index;
  logic [TABLE_DATA_W-1:0] held_data;
  logic csr_held;
  logic held_csr_write;
  logic [CSR_ADDR_W-1:0] held_addr;
  logic [31:0] held_wdata;
  time_t previous_ns;
  time_t time_step;

  always_ff @(posedge clk) begin
    offer_held <= rst_n ? offer_valid & ~offer_ready : '0;
    held_stream <= offer_stream;
    held_tagged <= offer_tagged;
    held_sequence <= offer_sequence;
    table_held <= rst_n && table_valid && !tables.req_ready;
    held_write <= table_write;
    held_id <= table_id;
    held_index <= table_index;
    held_data <= table_data;
    csr_held <= rst_n && csr_valid && !csr.req_ready;
    held_csr_write <= csr_write;
    held_addr <= csr_addr;
    held_wdata <= csr_wdata;
    previous_ns <= monotonic_ns;
  end

  assign time_step = monotonic_ns - previous_ns;

  always_comb begin
    if (!first_clock) begin
      for (int index = 0; index < NUM_RX_CONTEXTS; index++) begin
        if (offer_held[index]) begin
          assume (offer_valid[index] && offer_stream[index] == held_stream[index]
                  && offer_tagged[index] == held_tagged[index]
                  && offer_sequence[index] == held_sequence[index]);
        end
      end
      if (table_held) begin
        assume (table_valid && table_write == held_write && table_id == held_id
                && table_index == held_index && table_data == held_data);
      end
      if (csr_held) begin
        assume (csr_valid && csr_write == held_csr_write && csr_addr == held_addr
                && csr_wdata == held_wdata);
      end

      // Let the monotonic time advance by less than half its range per clock
      assume (!time_step[TIME_W-1]);
    end
  end

  // Pick one stream and one sequence number
  stream_t watched_stream;
  logic [SEQ_W-1:0] watched_number;

  always_ff @(posedge clk) begin
    if (first_clock) begin
      watched_stream <= pick_stream;
      watched_number <= pick_number;
    end
  end

  // Delay accepted frames and stream table writes to their verdict clock
  logic frame_taken;
  logic [$clog2(NUM_RX_CONTEXTS)-1:0] frame_context;
  logic [LENGTH_W-1:0] table_length;
  logic table_taken;

  always_comb begin
    frame_taken = 1'b0;
    frame_context = '0;
    for (int index = 0; index < NUM_RX_CONTEXTS; index++) begin
      if (offer_valid[index] && offer_ready[index]) begin
        frame_taken = 1'b1;
        frame_context = 2'(index);
      end
    end
  end

  assign table_length = table_data[ENTRY_LENGTH_LSB+:LENGTH_W];
  assign table_taken = table_valid && tables.req_ready && table_write
      && table_id == 6'(TABLE_FRER_STREAM) && table_index < TABLE_INDEX_W'(NUM_STREAMS)
      && table_length != '0 && table_length <= LENGTH_W'(HISTORY_MAX);

  logic [DELAY-1:0] frame_due;
  logic [1:0] context_due [DELAY];
  stream_t stream_due [DELAY];
  logic tagged_due [DELAY];
  logic [SEQ_W-1:0] sequence_due [DELAY];
  logic [DELAY-1:0] table_due;
  stream_t table_stream_due [DELAY];
  logic enable_due [DELAY];
  logic [TIMEOUT_W-1:0] timeout_due [DELAY];

  always_ff @(posedge clk) begin
    frame_due[0] <= rst_n && frame_taken;
    context_due[0] <= frame_context;
    stream_due[0] <= offer_stream[frame_context];
    tagged_due[0] <= offer_tagged[frame_context];
    sequence_due[0] <= offer_sequence[frame_context];
    table_due[0] <= rst_n && table_taken;
    table_stream_due[0] <= stream_t'(table_index);
    enable_due[0] <= table_data[ENTRY_ENABLE];
    timeout_due[0] <= table_data[ENTRY_TIMEOUT_LSB+:TIMEOUT_W];
    for (int stage = 1; stage < DELAY; stage++) begin
      frame_due[stage] <= rst_n && frame_due[stage-1];
      context_due[stage] <= context_due[stage-1];
      stream_due[stage] <= stream_due[stage-1];
      tagged_due[stage] <= tagged_due[stage-1];
      sequence_due[stage] <= sequence_due[stage-1];
      table_due[stage] <= rst_n && table_due[stage-1];
      table_stream_due[stage] <= table_stream_due[stage-1];
      enable_due[stage] <= enable_due[stage-1];
      timeout_due[stage] <= timeout_due[stage-1];
    end
  end

  // Follow the watched stream and number
  logic stream_enabled;
  logic [TIMEOUT_W-1:0] stream_timeout;
  logic seen;
  logic [PASSES_W-1:0] passes;
  logic [ELAPSED_W-1:0] elapsed;
  logic [ELAPSED_W-1:0] elapsed_next;
  tick_t tick;
  tick_t previous_tick;
  tick_t tick_step;
  frer_verdict_e verdict;
  logic counted;
  logic repeated;
  logic table_here;

  assign tick = monotonic_ns[TICK_SHIFT+:TICK_W];
  assign tick_step = tick - previous_tick;
  assign verdict = reply_verdict[context_due[DELAY-1]];
  assign counted = frame_due[DELAY-1] && stream_due[DELAY-1] == watched_stream
      && tagged_due[DELAY-1] && stream_enabled && verdict == FRER_PASS;
  assign repeated = counted && sequence_due[DELAY-1] == watched_number;
  assign table_here = table_due[DELAY-1] && table_stream_due[DELAY-1] == watched_stream;

  always_comb begin
    if (ELAPSED_W'(elapsed) + ELAPSED_W'(tick_step) >= ELAPSED_CAP) begin
      elapsed_next = ELAPSED_CAP;
    end else begin
      elapsed_next = elapsed + ELAPSED_W'(tick_step);
    end
  end

  always_ff @(posedge clk) begin
    previous_tick <= tick;
    if (!rst_n) begin
      stream_enabled <= 1'b0;
      stream_timeout <= '0;
      seen <= 1'b0;
      passes <= '0;
      elapsed <= '0;
    end else if (table_here) begin
      stream_enabled <= enable_due[DELAY-1];
      stream_timeout <= timeout_due[DELAY-1];
      seen <= 1'b0;
    end else if (repeated) begin
      seen <= 1'b1;
      passes <= '0;
      elapsed <= ELAPSED_W'(tick_step);
    end else begin
      if (counted && passes != '1) begin
        passes <= passes + 1'b1;
      end
      elapsed <= elapsed_next;
    end
  end

`ifdef PROVE_ONCE
  // Every verdict comes back to its context
  always_comb begin
    if (!first_clock && frame_due[DELAY-1]) begin
      assert (reply_valid[context_due[DELAY-1]]);
    end
  end

  // No number passes twice on a stream short of a reset, a timeout or a sequence wrap
  always_comb begin
    if (!first_clock && repeated && seen) begin
      assert (passes == '1
              || (stream_timeout != '0 && elapsed >= ELAPSED_W'(stream_timeout)));
    end
  end

  // Check the pipeline and stream state that the induction relies on
  frer_state_t committed;
  logic swept;
  logic tracking;
  logic [SEQ_W-1:0] distance;

  assign committed = u_frer.u_state.g_flops.mem[watched_stream];
  assign swept = !u_frer.sweeping || u_frer.sweep_index > watched_stream;
  assign tracking = seen && passes != '1
      && (stream_timeout == '0 || elapsed < ELAPSED_W'(stream_timeout));
  assign distance = committed.recov_seq - watched_number;

  always_comb begin
    if (!first_clock) begin
      // Requests in flight match the delayed copies
      assert (frame_due[0] == (u_frer.read_valid && u_frer.read_request.op == OP_FRAME));
      assert (frame_due[1] == (u_frer.compute_valid && u_frer.compute_request.op == OP_FRAME));
      assert (frame_due[2] == (u_frer.write_valid && u_frer.write_op == OP_FRAME));
      assert (table_due[0] == (u_frer.read_valid && u_frer.read_request.op == OP_TABLE_WRITE));
      assert (table_due[1]
              == (u_frer.compute_valid && u_frer.compute_request.op == OP_TABLE_WRITE));
      assert (table_due[2] == (u_frer.write_valid && u_frer.write_op == OP_TABLE_WRITE));
      if (frame_due[0]) begin
        assert (u_frer.read_request.stream == stream_due[0]
                && u_frer.read_request.has_tag == tagged_due[0]
                && u_frer.read_request.sequence_number == sequence_due[0]
                && u_frer.read_request.context_index == context_due[0]);
      end
      if (frame_due[1]) begin
        assert (u_frer.compute_request.stream == stream_due[1]
                && u_frer.compute_request.has_tag == tagged_due[1]
                && u_frer.compute_request.sequence_number == sequence_due[1]
                && u_frer.compute_request.context_index == context_due[1]);
      end
      if (frame_due[2]) begin
        assert (u_frer.write_stream == stream_due[2] && u_frer.write_context == context_due[2]);
      end
      if (table_due[0]) begin
        assert (u_frer.read_request.stream == table_stream_due[0]
                && u_frer.read_request.config_fields.enable == enable_due[0]
                && u_frer.read_request.config_fields.timeout == timeout_due[0]);
      end
      if (table_due[1]) begin
        assert (u_frer.compute_request.stream == table_stream_due[1]
                && u_frer.compute_request.config_fields.enable == enable_due[1]
                && u_frer.compute_request.config_fields.timeout == timeout_due[1]);
      end
      if (table_due[2]) begin
        assert (u_frer.write_stream == table_stream_due[2]
                && u_frer.write_result.config_fields.enable == enable_due[2]
                && u_frer.write_result.config_fields.timeout == timeout_due[2]);
      end

      // Every stage that a later request may read holds the newest state of the stream
      if (u_frer.retire_valid && u_frer.retire_stream == watched_stream) begin
        assert (u_frer.retire_result == committed);
      end
      if (u_frer.read_valid && u_frer.read_request.stream == watched_stream
          && !(u_frer.retire_valid && u_frer.retire_stream == watched_stream)) begin
        assert (u_frer.ram_rd_data == committed);
      end
      if (u_frer.compute_valid && u_frer.compute_request.stream == watched_stream) begin
        assert (u_frer.compute_operand
                == ((u_frer.write_valid && u_frer.write_stream == watched_stream)
                    ? u_frer.write_result : committed));
      end

      // The stored state agrees with the followed stream
      if (swept && !u_frer.sweeping) begin
        assert (committed.config_fields.enable == stream_enabled);
        assert (committed.config_fields.timeout == stream_timeout);
        assert (committed.config_fields.length != '0
                && committed.config_fields.length <= LENGTH_W'(HISTORY_MAX));
        if (tracking) begin
          assert (stream_enabled && !committed.take_any);
          assert (32'(distance) <= 31 * (32'(passes) + 1));
          assert (32'(distance) >= 32'(committed.config_fields.length)
                  || committed.history[distance[4:0]]);
          assert (ELAPSED_W'(tick_t'(previous_tick - committed.stamp)) <= elapsed);
        end
      end
      if (u_frer.sweeping) begin
        assert (!stream_enabled && !seen && frame_due == '0 && table_due == '0);
      end
    end
  end
`endif

`ifdef REACH
  // Reach a pass just after the followed one, a discarded duplicate and a pass after a timeout
  always_comb begin
    if (!first_clock) begin
      cover (counted && seen && passes == '0 && elapsed == '0);
      cover (frame_due[DELAY-1] && stream_due[DELAY-1] == watched_stream && seen
             && sequence_due[DELAY-1] == watched_number && verdict == FRER_DISCARD);
      cover (repeated && seen && stream_timeout != '0);
    end
  end
`endif

endmodule
