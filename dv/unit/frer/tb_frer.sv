// FRER recovery testbench

module tb;
  import kgw_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int TICK_SHIFT = 10;
  localparam int TABLE_LATENCY_LIMIT = 64;

  typedef struct {
    int kind;
    int stream;
    int context_index;
    bit has_tag;
    int sequence_number;
    logic [127:0] data;
    longint due;
  } op_t;

  localparam int KIND_FRAME = 0;
  localparam int KIND_VISIT = 1;
  localparam int KIND_TABLE_READ = 2;
  localparam int KIND_TABLE_WRITE = 3;
  localparam int KIND_STATE_READ = 4;

  logic clk;
  logic rst_n;
  logic operational;
  logic init_done;
  int errors;
  string test_name;
  int unsigned seed;
  longint cycle;
  time_t monotonic;
  int unsigned step_ns;
  int stat_ready_percent;

  kgw_csr_if csr ();
  kgw_table_if tables ();
  kgw_stat_if stat ();
  kgw_time_if time_bus ();
  kgw_frer_gen_if generate_port ();
  kgw_frer_rec_if contexts[NUM_RX_CONTEXTS] ();

  // 802.1CB vector recovery model
  bit model_enable[NUM_STREAMS];
  int model_length[NUM_STREAMS];
  int model_timeout[NUM_STREAMS];
  bit model_take_any[NUM_STREAMS];
  int model_recovery[NUM_STREAMS];
  bit model_history[NUM_STREAMS][HISTORY_MAX];
  int model_stamp[NUM_STREAMS];
  int model_count[NUM_STREAMS][64];
  int design_count[NUM_STREAMS][64];
  int model_timeouts;
  int design_timeouts;
  logic timeout_reset;
  int pass_count[NUM_STREAMS][65536];

  op_t pending[$];
  frer_verdict_e expected_verdict[NUM_RX_CONTEXTS][$];
  op_t expected_frame[NUM_RX_CONTEXTS][$];
  logic [127:0] expected_table[$];
  logic [31:0] expected_state[$];
  int replies;

  // Context drivers
  logic drive_valid[NUM_RX_CONTEXTS];
  stream_t drive_stream[NUM_RX_CONTEXTS];
  logic drive_tagged[NUM_RX_CONTEXTS];
  logic [SEQ_W-1:0] drive_sequence[NUM_RX_CONTEXTS];
  logic [NUM_RX_CONTEXTS-1:0] accepted;
  logic [NUM_RX_CONTEXTS-1:0] responded;
  logic [NUM_RX_CONTEXTS-1:0] ready_seen;
  frer_verdict_e response_verdict[NUM_RX_CONTEXTS];

  kgw_frer u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .csr(csr),
    .tables(tables),
    .stat(stat),
    .time_bus(time_bus),
    .generate_port(generate_port),
    .contexts(contexts),
    .timeout_reset(timeout_reset)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign operational = init_done;

  for (genvar index = 0; index < NUM_RX_CONTEXTS; index++) begin : g_context
    assign contexts[index].req_valid = drive_valid[index];
    assign contexts[index].req_stream = drive_stream[index];
    assign contexts[index].req_tagged = drive_tagged[index];
    assign contexts[index].req_sequence = drive_sequence[index];
    assign accepted[index] = contexts[index].req_valid && contexts[index].req_ready;
    assign responded[index] = contexts[index].resp_valid;
    assign ready_seen[index] = contexts[index].req_ready;
    assign response_verdict[index] = contexts[index].resp_verdict;
  end

  assign time_bus.monotonic_ns = monotonic;
  assign time_bus.linear_ns = 64'(monotonic);
  assign time_bus.fraction = '0;
  assign time_bus.seconds = '0;
  assign time_bus.nanos = '0;
  assign time_bus.step_valid = 1'b0;
  assign time_bus.step_offset = '0;
  assign generate_port.req_valid = 1'b0;
  assign generate_port.req_stream = '0;

  `include "unit_checks.svh"

  // Advance the time
  always @(posedge clk) begin
    cycle <= cycle + 1;
    monotonic <= monotonic + step_ns;
  end

  // Statistics collector with back-pressure
  always @(posedge clk) begin
    if (rst_n && stat.valid && stat.ready) begin
      if (stat.event_data.set != STAT_SET_STREAM) begin
        fail("event outside the stream set");
      end
      design_count[stat.event_data.index][stat.event_data.counter]++;
    end
    if (rst_n && timeout_reset) begin
      design_timeouts++;
    end
    stat.ready <= ($urandom_range(0, 99) < stat_ready_percent);
  end

  // Model functions

  function automatic void model_reset_recovery(input int stream);
    model_take_any[stream] = 1'b1;
    model_recovery[stream] = 65535;
    for (int b = 0; b < HISTORY_MAX; b++) model_history[stream][b] = 1'b0;
  endfunction

  function automatic bit model_expired(input int stream, input int tick);
    int age;
    age = (tick - model_stamp[stream]) & 32'h3FFFFF;
    return model_enable[stream] && !model_take_any[stream] && model_timeout[stream] != 0 && age >= model_timeout[stream];
  endfunction

  function automatic void model_check_timeout(input int stream, input int tick);
    if (model_expired(stream, tick)) begin
      model_reset_recovery(stream);
      model_count[stream][STAT_FRER_RESETS]++;
      model_timeouts++;
    end
  endfunction

  // Judge one frame as the recovery function does
  function automatic frer_verdict_e model_frame(input int stream, input bit has_tag, input int sequence_number,
                                                input int tick);
    int delta;
    int length;

    // Pass frames of disabled streams and frames without a tag
    if (!model_enable[stream]) return FRER_PASS;
    model_check_timeout(stream, tick);
    if (!has_tag) begin
      model_count[stream][STAT_FRER_TAGLESS]++;
      return FRER_PASS;
    end

    // Take the first number after a reset
    if (model_take_any[stream]) begin
      model_take_any[stream] = 1'b0;
      model_recovery[stream] = sequence_number;
      for (int b = 0; b < HISTORY_MAX; b++) model_history[stream][b] = (b == 0);
      model_stamp[stream] = tick;
      model_count[stream][STAT_FRER_PASSED]++;
      return FRER_PASS;
    end

    // Drop a rogue number outside the history
    length = model_length[stream];
    delta = (sequence_number - model_recovery[stream]) & 32'hFFFF;
    if (delta >= 32768) delta -= 65536;
    if (delta >= length || delta <= -length) begin
      model_count[stream][STAT_FRER_ROGUE]++;
      return FRER_ROGUE;
    end

    // Pass or discard a number at or behind the recovery number
    if (delta <= 0) begin
      if (model_history[stream][-delta]) begin
        model_count[stream][STAT_FRER_DISCARDED]++;
        return FRER_DISCARD;
      end
      model_history[stream][-delta] = 1'b1;
      model_stamp[stream] = tick;
      model_count[stream][STAT_FRER_PASSED]++;
      model_count[stream][STAT_FRER_OUT_OF_ORDER]++;
      return FRER_PASS;
    end

    // Shift the history up to a newer number
    if (delta != 1) model_count[stream][STAT_FRER_OUT_OF_ORDER]++;
    for (int step = 0; step < delta; step++) begin
      if (!model_history[stream][length-1]) model_count[stream][STAT_FRER_LOST]++;
      for (int b = length - 1; b > 0; b--) model_history[stream][b] = model_history[stream][b-1];
      model_history[stream][0] = 1'b0;
    end
    model_history[stream][0] = 1'b1;
    model_recovery[stream] = sequence_number;
    model_stamp[stream] = tick;
    model_count[stream][STAT_FRER_PASSED]++;
    return FRER_PASS;
  endfunction

  function automatic logic [31:0] model_state_word(input int stream);
    return {16'(model_recovery[stream]), 2'b00, 6'(model_length[stream]), 6'b0, model_enable[stream], model_take_any[stream]};
  endfunction

  function automatic void model_init();
    model_timeouts = 0;
    design_timeouts = 0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      model_enable[s] = 1'b0;
      model_length[s] = 2;
      model_timeout[s] = 0;
      model_stamp[s] = 0;
      model_reset_recovery(s);
      for (int k = 0; k < 64; k++) begin
        model_count[s][k] = 0;
        design_count[s][k] = 0;
      end
      for (int n = 0; n < 65536; n++) pass_count[s][n] = 0;
    end
    pending.delete();
    for (int c = 0; c < NUM_RX_CONTEXTS; c++) begin
      expected_verdict[c].delete();
      expected_frame[c].delete();
    end
    expected_table.delete();
    expected_state.delete();
  endfunction

  // Apply an accepted request to the model in the clock where the design evaluates it
  function automatic void model_apply(input op_t op, input int tick);
    frer_verdict_e verdict;
    case (op.kind)
      KIND_FRAME: begin
        verdict = model_frame(op.stream, op.has_tag, op.sequence_number, tick);
        expected_verdict[op.context_index].push_back(verdict);
        expected_frame[op.context_index].push_back(op);
      end
      KIND_VISIT: begin
        model_check_timeout(op.stream, tick);
        expected_state.push_back(32'hx);
      end
      KIND_STATE_READ: begin
        model_check_timeout(op.stream, tick);
        expected_state.push_back(model_state_word(op.stream));
      end
      KIND_TABLE_READ: begin
        model_check_timeout(op.stream, tick);
        expected_table.push_back({75'b0, 21'(model_timeout[op.stream]), 18'b0, 6'(model_length[op.stream]), 7'b0,
                                  model_enable[op.stream]});
      end
      KIND_TABLE_WRITE: begin
        model_enable[op.stream] = op.data[0];
        model_length[op.stream] = int'(op.data[13:8]);
        model_timeout[op.stream] = int'(op.data[52:32]);
        model_reset_recovery(op.stream);
        model_count[op.stream][STAT_FRER_RESETS]++;
        expected_table.push_back('0);
      end
      default: fail("unknown operation");
    endcase
  endfunction

  // Monitor accepted requests and evaluate them two clocks later
  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
    end else begin
      // Apply the operations that are due
      while (pending.size() > 0 && pending[0].due <= cycle) begin
        op_t op;
        op = pending.pop_front();
        model_apply(op, int'(monotonic >> TICK_SHIFT));
      end

      // Queue accepted frames
      for (int c = 0; c < NUM_RX_CONTEXTS; c++) begin
        if (accepted[c]) begin
          op_t op;
          op.kind = KIND_FRAME;
          op.stream = contexts_stream(c);
          op.context_index = c;
          op.has_tag = drive_tagged[c];
          op.sequence_number = drive_sequence[c];
          op.due = cycle + 2;
          pending.push_back(op);
        end
      end

      // Queue table accesses the unit takes
      if (tables.req_valid && tables.req_ready && tables.req_table == TABLE_FRER_STREAM
          && tables.req_index < NUM_STREAMS && (!tables.req_write
          || (tables.req_data[13:8] != 0 && tables.req_data[13:8] <= 32))) begin
        op_t op;
        op.kind = tables.req_write ? KIND_TABLE_WRITE : KIND_TABLE_READ;
        op.stream = int'(tables.req_index);
        op.data = tables.req_data;
        op.due = cycle + 2;
        pending.push_back(op);
      end

      // Queue register visits and state reads
      if (csr.req_valid && csr.req_ready && ((csr.req_addr == 10'h002 && !csr.req_write)
          || (csr.req_addr == 10'h004 && csr.req_write))) begin
        op_t op;
        op.kind = csr.req_write ? KIND_VISIT : KIND_STATE_READ;
        op.stream = csr.req_write ? int'(csr.req_wdata[7:0]) : int'(stream_select_model);
        op.due = cycle + 2;
        pending.push_back(op);
      end
    end
  end

  function automatic int contexts_stream(input int context_index);
    return int'(drive_stream[context_index]);
  endfunction

  // Check replies against the model
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_RX_CONTEXTS; c++) begin
        if (responded[c]) begin
          if (expected_verdict[c].size() == 0) begin
            fail($sformatf("context %0d: reply without a request", c));
          end else begin
            frer_verdict_e verdict;
            op_t op;
            verdict = expected_verdict[c].pop_front();
            op = expected_frame[c].pop_front();
            replies++;
            if (response_verdict[c] != verdict) begin
              fail($sformatf("context %0d stream %0d sequence %0d: verdict %s, model %s", c, op.stream,
                             op.sequence_number, response_verdict[c].name(), verdict.name()));
            end
            if (response_verdict[c] == FRER_PASS && op.has_tag) begin
              pass_count[op.stream][op.sequence_number]++;
            end
          end
        end
      end
    end
  end

  // Register and table helpers

  int stream_select_model;

  task automatic csr_access(input bit write, input logic [9:0] address, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    int wait_cycles;

    // Issue the request
    csr.req_valid = 1'b1;
    csr.req_write = write;
    csr.req_addr = address;
    csr.req_wdata = wdata;
    do @(posedge clk); while (!csr.req_ready);
    if (write && address == 10'h001) stream_select_model = int'(wdata[7:0]);
    #1;
    csr.req_valid = 1'b0;

    // Wait for the reply
    wait_cycles = 0;
    while (!csr.resp_valid) begin
      @(posedge clk);
      #1;
      if (++wait_cycles > 100) begin
        fail("register access without a reply");
        break;
      end
    end

    // Check a state reply against the model
    rdata = csr.resp_rdata;
    error = csr.resp_error;
    if ((address == 10'h002 && !write) || (address == 10'h004 && write)) begin
      logic [31:0] expected;
      if (expected_state.size() == 0) begin
        fail("state reply without a model entry");
      end else begin
        expected = expected_state.pop_front();
        if (!write && rdata !== expected) begin
          fail($sformatf("stream state read %h, model %h", rdata, expected));
        end
      end
    end

    @(posedge clk);
    #1;
  endtask

  task automatic table_access(input bit write, input int index, input logic [127:0] data, output logic [127:0] rdata,
                              output bit error);
    int wait_cycles;

    // Issue the request
    tables.req_valid = 1'b1;
    tables.req_write = write;
    tables.req_table = TABLE_FRER_STREAM;
    tables.req_index = TABLE_INDEX_W'(index);
    tables.req_data = data;
    do @(posedge clk); while (!tables.req_ready);
    #1;
    tables.req_valid = 1'b0;

    // Wait for the reply
    wait_cycles = 0;
    while (!tables.resp_valid) begin
      @(posedge clk);
      #1;
      if (++wait_cycles > 100) begin
        fail("table access without a reply");
        break;
      end
    end

    // Check the answer against the model
    rdata = tables.resp_data;
    error = tables.resp_error;
    if (!error) begin
      logic [127:0] expected;
      if (expected_table.size() == 0) begin
        fail("table reply without a model entry");
      end else begin
        expected = expected_table.pop_front();
        if (!write && rdata !== expected) fail($sformatf("table read %h, model %h", rdata, expected));
      end
    end
    if ((write || error) && rdata !== '0) begin
      fail($sformatf("table %0s answer carries data %h, expected 0", error ? "error" : "write", rdata));
    end

    @(posedge clk);
    #1;
  endtask

  task automatic configure(input int stream, input bit enable, input int length, input int timeout);
    logic [127:0] data;
    logic [127:0] rdata;
    bit error;
    data = '0;
    data[0] = enable;
    data[13:8] = 6'(length);
    data[52:32] = 21'(timeout);
    table_access(1'b1, stream, data, rdata, error);
    if (error) fail($sformatf("table write to stream %0d refused", stream));
  endtask

  // Present one frame on a context and hold it until accepted
  task automatic send(input int context_index, input int stream, input int sequence_number, input bit has_tag = 1'b1);
    drive_valid[context_index] = 1'b1;
    drive_stream[context_index] = stream_t'(stream);
    drive_sequence[context_index] = SEQ_W'(sequence_number);
    drive_tagged[context_index] = has_tag;
    do @(posedge clk); while (!ready_seen[context_index]);
    #1;
    drive_valid[context_index] = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while (pending.size() > 0 || expected_verdict[0].size() > 0 || expected_verdict[1].size() > 0
           || expected_verdict[2].size() > 0 || expected_verdict[3].size() > 0 || stat.valid) begin
      idle(1);
      if (++wait_cycles > 10000) begin
        fail("requests or events left after drain");
        break;
      end
    end
    idle(4);
  endtask

  // Compare counters
  // A background walker visit may have reset an expired stream that the model has not touched.
  task automatic check_counters();
    int tick;
    int walker_resets;
    tick = int'(monotonic >> TICK_SHIFT);
    walker_resets = 0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int k = 32; k < 48; k++) begin
        int expected;
        expected = model_count[s][k];
        if (k == STAT_FRER_RESETS && design_count[s][k] == expected + 1 && model_expired(s, tick)) begin
          expected++;
          walker_resets++;
        end
        if (design_count[s][k] != expected) begin
          fail($sformatf("stream %0d counter %0d: design %0d, model %0d", s, k, design_count[s][k], model_count[s][k]));
        end
      end
    end
    if (design_timeouts != model_timeouts + walker_resets) begin
      fail($sformatf("timeout_reset pulsed %0d times, model %0d resets by timeout", design_timeouts,
                     model_timeouts + walker_resets));
    end
    $display("counters checked on %0d streams, %0d resets by timeout", NUM_STREAMS, design_timeouts);
  endtask

  task automatic apply_reset();
    int cycles;
    rst_n = 1'b0;
    for (int c = 0; c < NUM_RX_CONTEXTS; c++) drive_valid[c] = 1'b0;
    csr.req_valid = 1'b0;
    tables.req_valid = 1'b0;
    tables.pause_request = 1'b0;
    idle(3);
    rst_n = 1'b1;
    model_init();
    stream_select_model = 0;
    cycles = 0;
    while (!init_done) begin
      if (contexts[0].req_ready || tables.req_ready || csr.req_ready) fail("port ready during the init sweep");
      idle(1);
      cycles++;
    end
    if (cycles > INIT_SWEEP_CYCLES) fail($sformatf("init sweep took %0d clocks", cycles));
    $display("init sweep done after %0d clocks", cycles);
  endtask

  `include "tb_frer_tests.svh"

  initial begin
    // Start idle
    errors = 0;
    replies = 0;
    cycle = 0;
    monotonic = 32'hFFF0_0000;
    step_ns = 3;
    stat_ready_percent = 80;
    csr.req_write = 1'b0;
    csr.req_addr = '0;
    csr.req_wdata = '0;
    tables.req_write = 1'b0;
    tables.req_table = TABLE_FRER_STREAM;
    tables.req_index = '0;
    tables.req_data = '0;
    for (int c = 0; c < NUM_RX_CONTEXTS; c++) begin
      drive_stream[c] = '0;
      drive_sequence[c] = '0;
      drive_tagged[c] = 1'b1;
    end

    // Read the test and seed
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);

    // Run the test, then check the counters
    apply_reset();
    run_test(test_name);
    drain();
    check_counters();
    $display("%0d replies checked", replies);

    // Report the result
    if (errors != 0) begin
      $display("ERROR: %0d errors", errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
