// FRER sequence generator testbench

module tb;
  import kgw_pkg::*;

  localparam int WATCHDOG_CYCLES = 600000;

  logic clk;
  logic rst_n;
  logic operational;
  logic init_done;
  int errors;
  int checked;
  string test_name;
  int unsigned seed;

  logic [SEQ_W-1:0] model_counter[NUM_STREAMS];
  stream_t expected_stream[$];

  kgw_frer_gen_if request ();

  kgw_frer_gen u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .request(request)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Go operational at this unit's own init_done, as the top would with it alone
  assign operational = init_done;

  `include "unit_checks.svh"

  // Check responses against the counter model
  always @(posedge clk) begin
    if (rst_n && request.resp_valid) begin
      if (expected_stream.size() == 0) begin
        fail("response without a request");
      end else begin
        stream_t stream;
        stream = expected_stream.pop_front();
        if (request.resp_sequence !== model_counter[stream]) begin
          fail($sformatf("stream %0d: got sequence %0d, expected %0d", stream, request.resp_sequence,
                         model_counter[stream]));
        end
        model_counter[stream] = model_counter[stream] + 1'b1;
        checked++;
      end
    end
  end

  // Record accepted requests in order
  always @(posedge clk) begin
    if (rst_n && request.req_valid && request.req_ready) begin
      expected_stream.push_back(request.req_stream);
    end
  end

  // Clear the counter model
  task automatic reset_model();
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      model_counter[stream] = '0;
    end
    expected_stream.delete();
  endtask

  // Reset the unit and wait for its init sweep
  task automatic apply_reset();
    int cycles;

    rst_n = 1'b0;
    request.req_valid = 1'b0;
    request.req_stream = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_model();

    cycles = 0;
    while (!init_done) begin
      if (request.req_ready) begin
        fail("request ready during the init sweep");
      end
      @(posedge clk);
      #1;
      cycles++;
    end
    if (cycles > INIT_SWEEP_CYCLES) begin
      fail($sformatf("init sweep took %0d clocks", cycles));
    end
    $display("init sweep done after %0d clocks", cycles);
  endtask

  // Present one request and hold it until accepted
  task automatic send(input stream_t stream);
    request.req_valid = 1'b1;
    request.req_stream = stream;
    do begin
      @(posedge clk);
    end while (!request.req_ready);
    #1;
    request.req_valid = 1'b0;
  endtask

  // Wait for every response
  task automatic drain();
    repeat (4) @(posedge clk);
    #1;
    if (expected_stream.size() != 0) begin
      fail($sformatf("%0d requests without a response", expected_stream.size()));
    end
  endtask

  // Same stream every clock, across the wrap
  task automatic test_back_to_back();
    stream_t stream;
    stream = stream_t'($urandom_range(0, NUM_STREAMS - 1));
    $display("back-to-back on stream %0d", stream);
    request.req_valid = 1'b1;
    request.req_stream = stream;
    for (int count = 0; count < 65536 + 300; count++) begin
      @(posedge clk);
      #1;
      if (count % 16384 == 0) begin
        $display("  %0d requests sent", count);
      end
    end
    request.req_valid = 1'b0;
    drain();
    if (model_counter[stream] != 16'(65536 + 300)) begin
      fail($sformatf("counter model at %0d after the wrap", model_counter[stream]));
    end
  endtask

  // Runs on streams 0 to 3 or on any stream
  task automatic test_random();
    int count;
    count = 0;
    while (count < 40000) begin
      stream_t stream;
      int run;
      stream = ($urandom_range(0, 3) == 0) ? stream_t'($urandom_range(0, 3)) : stream_t'($urandom_range(0, NUM_STREAMS - 1));
      run = $urandom_range(1, 4);
      for (int index = 0; index < run; index++) begin
        send(stream);
        count++;
      end
      if ($urandom_range(0, 2) == 0) begin
        repeat ($urandom_range(1, 3)) @(posedge clk);
        #1;
      end
      if (count % 10000 < run) begin
        $display("  %0d requests sent", count);
      end
    end
    drain();
  endtask

  // Alternate two streams until both wrap
  task automatic test_wrap();
    for (int round = 0; round < 2 * (65536 + 4); round++) begin
      send(stream_t'(round % 2 == 0 ? 5 : 250));
      if (round % 32768 == 0) begin
        $display("  round %0d", round);
      end
    end
    drain();
    if (model_counter[5] != 16'd4 || model_counter[250] != 16'd4) begin
      fail("wrap test count mismatch in the model");
    end
  endtask

  // Reset while requests flow, then a request in the first clock after init
  task automatic test_reset_traffic();
    request.req_valid = 1'b1;
    for (int count = 0; count < 500; count++) begin
      request.req_stream = stream_t'($urandom_range(0, 7));
      @(posedge clk);
      #1;
    end
    $display("reset in mid-traffic");
    apply_reset();

    // Send one request in the first clock after init
    request.req_valid = 1'b1;
    request.req_stream = 8'd3;
    @(posedge clk);
    #1;
    if (checked != 0 && expected_stream.size() == 0) begin
      fail("first request after init not accepted");
    end
    request.req_valid = 1'b0;
    drain();

    if (model_counter[3] != 16'd1) begin
      fail("first request after init did not see a cleared counter");
    end
    test_random();
  endtask

  initial begin
    errors = 0;
    checked = 0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);

    apply_reset();
    case (test_name)
      "back_to_back": test_back_to_back();
      "random": test_random();
      "wrap": test_wrap();
      "reset_traffic": test_reset_traffic();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    // Report
    $display("%0d responses checked", checked);
    if (checked == 0) begin
      fail("no response was checked");
    end
    if (errors != 0) begin
      $display("ERROR: %0d errors", errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
