// FRER generation and recovery

module kgw_frer
  import kgw_pkg::*;
  import kgw_frer_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic operational,
  output logic init_done,
  kgw_csr_if.unit csr,
  kgw_table_if.unit tables,
  kgw_stat_if.reporter stat,
  kgw_time_if.sink time_bus,
  kgw_frer_gen_if.generator generate_port,
  kgw_frer_rec_if.recovery contexts[NUM_RX_CONTEXTS],
  output logic timeout_reset
);

  localparam int unsigned TALLY_DEPTH = 8;
  localparam int unsigned PIPELINE_DEPTH = 4;

  // Register offsets
  localparam logic [CSR_ADDR_W-1:0] REG_STATUS = 10'h000;
  localparam logic [CSR_ADDR_W-1:0] REG_STREAM_SELECT = 10'h001;
  localparam logic [CSR_ADDR_W-1:0] REG_STREAM_STATE = 10'h002;
  localparam logic [CSR_ADDR_W-1:0] REG_STREAM_HISTORY = 10'h003;
  localparam logic [CSR_ADDR_W-1:0] REG_STREAM_VISIT = 10'h004;

  logic generator_done;
  logic recovery_done;
  logic sweeping;
  stream_t sweep_index;
  logic running;

  logic [NUM_RX_CONTEXTS-1:0] context_valid;
  stream_t context_stream[NUM_RX_CONTEXTS];
  logic context_tagged[NUM_RX_CONTEXTS];
  logic [SEQ_W-1:0] context_sequence[NUM_RX_CONTEXTS];
  logic [NUM_RX_CONTEXTS-1:0] context_ready;
  logic [NUM_RX_CONTEXTS-1:0] context_grant;
  logic [CONTEXT_W-1:0] context_index;
  logic [NUM_RX_CONTEXTS-1:0] reply_valid;

  logic [$clog2(TALLY_DEPTH+1)-1:0] tally_count;
  logic tally_ready;
  logic room;

  logic table_op;
  logic table_bad;
  logic csr_pipeline_op;
  logic csr_local_op;
  logic csr_busy;
  logic table_busy;
  stream_t stream_select;
  logic [HISTORY_MAX-1:0] history_capture;

  logic walk_due;
  logic [$clog2(WALK_PERIOD)-1:0] walk_timer;
  stream_t walk_index;

  logic grant_table;
  logic grant_csr;
  logic grant_walk;
  logic grant_context;
  logic admit;
  logic read_enable;
  frer_request_t incoming;

  logic read_valid;
  frer_request_t read_request;
  logic compute_valid;
  frer_request_t compute_request;
  frer_state_t compute_operand;
  logic write_valid;
  frer_op_e write_op;
  stream_t write_stream;
  logic [CONTEXT_W-1:0] write_context;
  logic write_from_register;
  frer_state_t write_result;
  frer_verdict_e write_verdict;
  logic retire_valid;
  stream_t retire_stream;
  frer_state_t retire_result;

  frer_state_t ram_rd_data;
  frer_state_t operand;
  frer_state_t computed;
  frer_verdict_e computed_verdict;
  frer_tally_t computed_tally;
  logic tally_push;
  logic write_tally_valid;
  frer_tally_t write_tally;
  logic ram_wr_en;
  stream_t ram_wr_addr;
  frer_state_t ram_wr_data;
  frer_state_t initial_state;
  logic frame_in_flight;

  // Sequence generator
  kgw_frer_gen u_generator (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(generator_done),
    .request(generate_port)
  );

  // Init sweep of the state RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping <= 1'b1;
      sweep_index <= '0;
      recovery_done <= 1'b0;
    end else if (sweeping) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == stream_t'(NUM_STREAMS - 1)) begin
        sweeping <= 1'b0;
        recovery_done <= 1'b1;
      end
    end
  end

  assign init_done = generator_done && recovery_done;
  assign running = operational && init_done;

  // Reset state of every stream
  always_comb begin
    initial_state = '0;
    initial_state.config_fields.length = LENGTH_AFTER_INIT;
    initial_state = recovery_reset(initial_state);
  end

  // Flatten the context array
  for (genvar index = 0; index < NUM_RX_CONTEXTS; index++) begin : g_context
    assign context_valid[index] = contexts[index].req_valid;
    assign context_stream[index] = contexts[index].req_stream;
    assign context_tagged[index] = contexts[index].req_tagged;
    assign context_sequence[index] = contexts[index].req_sequence;
    assign contexts[index].req_ready = context_ready[index];
    assign contexts[index].resp_valid = reply_valid[index];
    assign contexts[index].resp_verdict = write_verdict;
  end

  // Leave room in the tally FIFO for everything in flight
  assign room = tally_ready && 32'(tally_count) + PIPELINE_DEPTH < TALLY_DEPTH;

  // Classify register and table requests
  assign table_bad = tables.req_table != TABLE_FRER_STREAM
      || tables.req_index >= TABLE_INDEX_W'(NUM_STREAMS)
      || (tables.req_write && (tables.req_data[ENTRY_LENGTH_LSB+:LENGTH_W] == '0
      || tables.req_data[ENTRY_LENGTH_LSB+:LENGTH_W] > LENGTH_W'(HISTORY_MAX)));
  assign table_op = tables.req_valid && !table_busy && !table_bad;
  assign csr_pipeline_op = csr.req_valid && !csr_busy
      && ((!csr.req_write && csr.req_addr == REG_STREAM_STATE)
      || (csr.req_write && csr.req_addr == REG_STREAM_VISIT));
  assign csr_local_op = csr.req_valid && !csr_busy && !csr_pipeline_op;

  // Arbitrate: tables, registers, walker, then the contexts in turn
  assign grant_table = running && room && table_op;
  assign grant_csr = running && room && !grant_table && csr_pipeline_op;
  assign grant_walk = running && room && !grant_table && !grant_csr && walk_due;
  assign grant_context = running && room && !grant_table && !grant_csr && !grant_walk
      && !tables.pause_request && (|context_valid);

  kgw_rr_arb #(
    .N(NUM_RX_CONTEXTS)
  ) u_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .req(context_valid),
    .advance(grant_context),
    .grant(context_grant),
    .grant_index(context_index)
  );

  assign context_ready = grant_context ? context_grant : '0;
  assign admit = grant_table || grant_csr || grant_walk || grant_context;

  // Build the admitted request
  always_comb begin
    incoming = '0;
    if (grant_table) begin
      incoming.op = tables.req_write ? OP_TABLE_WRITE : OP_TABLE_READ;
      incoming.stream = stream_t'(tables.req_index);
      incoming.config_fields.enable = tables.req_data[ENTRY_ENABLE];
      incoming.config_fields.length = tables.req_data[ENTRY_LENGTH_LSB+:LENGTH_W];
      incoming.config_fields.timeout = tables.req_data[ENTRY_TIMEOUT_LSB+:TIMEOUT_W];
    end else if (grant_csr) begin
      incoming.op = csr.req_write ? OP_WALK : OP_STATE_READ;
      incoming.stream = csr.req_write ? stream_t'(csr.req_wdata) : stream_select;
      incoming.from_register = 1'b1;
    end else if (grant_walk) begin
      incoming.op = OP_WALK;
      incoming.stream = walk_index;
    end else begin
      incoming.op = OP_FRAME;
      incoming.stream = context_stream[context_index];
      incoming.context_index = context_index;
      incoming.has_tag = context_tagged[context_index];
      incoming.sequence_number = context_sequence[context_index];
    end
  end

  // Walker visits one stream every WALK_PERIOD clocks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_timer <= '0;
      walk_due <= 1'b0;
      walk_index <= '0;
    end else if (running) begin
      walk_timer <= walk_timer + 1'b1;
      if (grant_walk) begin
        walk_due <= 1'b0;
        walk_index <= walk_index + 1'b1;
      end else if (walk_timer == '1) begin
        walk_due <= 1'b1;
      end
    end
  end

  // Advance the stage flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      compute_valid <= 1'b0;
      write_valid <= 1'b0;
      retire_valid <= 1'b0;
    end else begin
      read_valid <= admit;
      compute_valid <= read_valid;
      write_valid <= compute_valid;
      retire_valid <= write_valid;
    end
  end

  // Read stage
  // The request and the RAM word are taken whenever a request is waiting, and used only behind
  // read_valid, so the grant does not load their enables.
  assign read_enable = running && (tables.req_valid || csr.req_valid || walk_due || context_valid != '0);

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_request <= incoming;
    end
  end

  // Take the newest state of the stream
  // The RAM read issued at admission misses the write made in that clock, so the retired result
  // is forwarded along with the compute and write results.
  always_comb begin
    if (compute_valid && compute_request.stream == read_request.stream) begin
      operand = computed;
    end else if (write_valid && write_stream == read_request.stream) begin
      operand = write_result;
    end else if (retire_valid && retire_stream == read_request.stream) begin
      operand = retire_result;
    end else begin
      operand = ram_rd_data;
    end
  end

  // Compute stage
  always_ff @(posedge clk) begin
    if (read_valid) begin
      compute_request <= read_request;
      compute_operand <= operand;
    end
  end

  kgw_frer_eval u_eval (
    .request(compute_request),
    .operand(compute_operand),
    .now(time_bus.monotonic_ns[TICK_SHIFT+:TICK_W]),
    .result(computed),
    .verdict(computed_verdict),
    .tally(computed_tally)
  );

  assign tally_push = compute_valid && (computed_tally.reset || computed_tally.passed
      || computed_tally.discarded || computed_tally.out_of_order || computed_tally.rogue
      || computed_tally.tagless || computed_tally.lost != '0);

  // Flag a reset by the timeout, not by a table write
  assign timeout_reset = compute_valid && computed_tally.reset
      && compute_request.op != OP_TABLE_WRITE;

  // Queue the tally from the write stage, so that the evaluation does not reach the queue's storage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_tally_valid <= 1'b0;
    end else begin
      write_tally_valid <= tally_push;
    end
  end

  always_ff @(posedge clk) begin
    if (tally_push) begin
      write_tally <= computed_tally;
    end
  end

  kgw_frer_events #(
    .DEPTH(TALLY_DEPTH)
  ) u_events (
    .clk(clk),
    .rst_n(rst_n),
    .tally_valid(write_tally_valid),
    .tally(write_tally),
    .tally_ready(tally_ready),
    .count(tally_count),
    .stat(stat)
  );

  // Write stage
  always_ff @(posedge clk) begin
    if (compute_valid) begin
      write_op <= compute_request.op;
      write_stream <= compute_request.stream;
      write_context <= compute_request.context_index;
      write_from_register <= compute_request.from_register;
      write_result <= computed;
      write_verdict <= computed_verdict;
    end
  end

  // Retire stage
  always_ff @(posedge clk) begin
    if (write_valid) begin
      retire_stream <= write_stream;
      retire_result <= write_result;
    end
  end

  // Answer the context from the write stage
  always_comb begin
    reply_valid = '0;
    if (write_valid && write_op == OP_FRAME) begin
      reply_valid[write_context] = 1'b1;
    end
  end

  // State RAM
  always_comb begin
    if (sweeping) begin
      ram_wr_en = 1'b1;
      ram_wr_addr = sweep_index;
      ram_wr_data = initial_state;
    end else begin
      ram_wr_en = write_valid;
      ram_wr_addr = write_stream;
      ram_wr_data = write_result;
    end
  end

  kgw_ram_1r1w #(
    .DEPTH(NUM_STREAMS),
    .WIDTH($bits(frer_state_t))
  ) u_state (
    .clk(clk),
    .rd_en(read_enable),
    .rd_addr(incoming.stream),
    .rd_data(ram_rd_data),
    .wr_en(ram_wr_en),
    .wr_addr(ram_wr_addr),
    .wr_data(ram_wr_data)
  );

  // Table port
  assign tables.req_ready = grant_table || (running && tables.req_valid && !table_busy && table_bad);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_busy <= 1'b0;
      tables.resp_valid <= 1'b0;
      tables.resp_error <= 1'b0;
    end else begin
      tables.resp_valid <= 1'b0;
      if (tables.req_valid && tables.req_ready) begin
        table_busy <= !table_bad;
        tables.resp_valid <= table_bad;
        tables.resp_error <= table_bad;
      end else if (write_valid && (write_op == OP_TABLE_READ || write_op == OP_TABLE_WRITE)) begin
        table_busy <= 1'b0;
        tables.resp_valid <= 1'b1;
        tables.resp_error <= 1'b0;
      end
    end
  end

  // Return the entry with a read and zero with any other answer
  always_ff @(posedge clk) begin
    tables.resp_data <= '0;
    if (write_valid && write_op == OP_TABLE_READ) begin
      tables.resp_data[ENTRY_ENABLE] <= write_result.config_fields.enable;
      tables.resp_data[ENTRY_LENGTH_LSB+:LENGTH_W] <= write_result.config_fields.length;
      tables.resp_data[ENTRY_TIMEOUT_LSB+:TIMEOUT_W] <= write_result.config_fields.timeout;
    end
  end

  // Commit pause once no frame is in flight
  assign frame_in_flight = (read_valid && read_request.op == OP_FRAME)
      || (compute_valid && compute_request.op == OP_FRAME)
      || (write_valid && write_op == OP_FRAME);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tables.paused <= 1'b0;
    end else begin
      tables.paused <= tables.pause_request && !frame_in_flight;
    end
  end

  // Register port
  assign csr.req_ready = grant_csr || (running && csr_local_op);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr_busy <= 1'b0;
      csr.resp_valid <= 1'b0;
      csr.resp_error <= 1'b0;
      csr.resp_rdata <= '0;
      stream_select <= '0;
      history_capture <= '0;
    end else begin
      csr.resp_valid <= 1'b0;
      if (grant_csr) begin
        csr_busy <= 1'b1;
      end else if (csr.req_valid && csr.req_ready) begin
        csr.resp_valid <= 1'b1;
        csr.resp_error <= 1'b0;
        csr.resp_rdata <= '0;
        unique case (csr.req_addr)
          REG_STATUS: begin
            csr.resp_error <= csr.req_write;
            csr.resp_rdata <= 32'(init_done);
          end
          REG_STREAM_SELECT: begin
            if (csr.req_write) begin
              stream_select <= stream_t'(csr.req_wdata);
            end
            csr.resp_rdata <= 32'(stream_select);
          end
          REG_STREAM_HISTORY: begin
            csr.resp_error <= csr.req_write;
            csr.resp_rdata <= history_capture;
          end
          default: csr.resp_error <= 1'b1;
        endcase
      end else if (write_valid && write_from_register) begin
        csr_busy <= 1'b0;
        csr.resp_valid <= 1'b1;
        csr.resp_error <= 1'b0;
        csr.resp_rdata <= {write_result.recov_seq, 2'b00, write_result.config_fields.length,
            6'b0, write_result.config_fields.enable, write_result.take_any};
        if (write_op == OP_STATE_READ) begin
          history_capture <= write_result.history;
        end
      end
    end
  end

endmodule
