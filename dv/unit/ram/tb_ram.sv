// RAM wrapper testbench

module tb;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_CYCLES = 8000;
  localparam int NUM_CHECKS = 11;

  logic clk;
  logic start;
  string test_name;
  int unsigned seed;
  int errors;

  logic done[NUM_CHECKS];
  int check_errors[NUM_CHECKS];
  int reads_checked[NUM_CHECKS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  // Two-port wrappers, flops and macro rows of several depths
  ram_1r1w_check #(
      .DEPTH(32),
      .WIDTH(16),
      .EXPECT_ROWS(0)
  ) u_rf_32x16 (
      .clk(clk),
      .start(start),
      .mode(test_name),
      .cycles(RANDOM_CYCLES),
      .done(done[0]),
      .errors(check_errors[0]),
      .reads_checked(reads_checked[0])
  );

  ram_1r1w_check #(
      .DEPTH(24),
      .WIDTH(16),
      .EXPECT_ROWS(0)
  ) u_rf_24x16 (
      .clk(clk),
      .start(start),
      .mode(test_name),
      .cycles(RANDOM_CYCLES),
      .done(done[1]),
      .errors(check_errors[1]),
      .reads_checked(reads_checked[1])
  );

  ram_1r1w_check #(
      .DEPTH(256),
      .WIDTH(40),
      .EXPECT_ROWS(2)
  ) u_rf_256x40 (
      .clk(clk),
      .start(start),
      .mode(test_name),
      .cycles(RANDOM_CYCLES),
      .done(done[2]),
      .errors(check_errors[2]),
      .reads_checked(reads_checked[2])
  );

  ram_1r1w_check #(
      .DEPTH(264),
      .WIDTH(40),
      .EXPECT_ROWS(3)
  ) u_rf_264x40 (
      .clk(clk),
      .start(start),
      .mode(test_name),
      .cycles(RANDOM_CYCLES),
      .done(done[3]),
      .errors(check_errors[3]),
      .reads_checked(reads_checked[3])
  );

  ram_1r1w_check #(
      .DEPTH(100),
      .WIDTH(64),
      .EXPECT_ROWS(1)
  ) u_rf_100x64 (
      .clk(clk),
      .start(start),
      .mode(test_name),
      .cycles(RANDOM_CYCLES),
      .done(done[4]),
      .errors(check_errors[4]),
      .reads_checked(reads_checked[4])
  );

  // Single-port wrappers
  ram_sp_check #(
      .DEPTH(64),
      .WIDTH(8),
      .EXPECT_ROWS(0)
  ) u_sp_64x8 (
      .clk(clk),
      .start(start),
      .mode(test_name),
      .cycles(RANDOM_CYCLES),
      .done(done[5]),
      .errors(check_errors[5]),
      .reads_checked(reads_checked[5])
  );

  ram_sp_check #(
      .DEPTH(40),
      .WIDTH(8),
      .EXPECT_ROWS(0)
  ) u_sp_40x8 (
      .clk(clk),
      .start(start),
      .mode(test_name),
      .cycles(RANDOM_CYCLES),
      .done(done[6]),
      .errors(check_errors[6]),
      .reads_checked(reads_checked[6])
  );

  ram_sp_check #(
      .DEPTH(512),
      .WIDTH(32),
      .EXPECT_ROWS(2)
  ) u_sp_512x32 (
      .clk(clk),
      .start(start),
      .mode(test_name),
      .cycles(RANDOM_CYCLES),
      .done(done[7]),
      .errors(check_errors[7]),
      .reads_checked(reads_checked[7])
  );

  ram_sp_check #(
      .DEPTH(600),
      .WIDTH(32),
      .EXPECT_ROWS(3)
  ) u_sp_600x32 (
      .clk(clk),
      .start(start),
      .mode(test_name),
      .cycles(RANDOM_CYCLES),
      .done(done[8]),
      .errors(check_errors[8]),
      .reads_checked(reads_checked[8])
  );

  ram_sp_check #(
      .DEPTH(1088),
      .WIDTH(64),
      .EXPECT_ROWS(9)
  ) u_sp_1088x64 (
      .clk(clk),
      .start(start),
      .mode(test_name),
      .cycles(RANDOM_CYCLES),
      .done(done[9]),
      .errors(check_errors[9]),
      .reads_checked(reads_checked[9])
  );

  ram_sp_check #(
      .DEPTH(2048),
      .WIDTH(39),
      .EXPECT_ROWS(1)
  ) u_sp_2048x39 (
      .clk(clk),
      .start(start),
      .mode(test_name),
      .cycles(RANDOM_CYCLES),
      .done(done[10]),
      .errors(check_errors[10]),
      .reads_checked(reads_checked[10])
  );

  // Depth of each check, for the minimum read count of a sweep
  localparam int CHECK_DEPTH[NUM_CHECKS] = '{32, 24, 256, 264, 100, 64, 40, 512, 600, 1088, 2048};

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "sweep";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    start  = 1'b0;
    $display("test %0s seed %0d", test_name, seed);
    if (test_name != "sweep" && test_name != "random") begin
      $fatal(1, "ERROR unknown test %0s", test_name);
    end

    // Run every wrapper at once
    repeat (4) @(posedge clk);
    start = 1'b1;
    for (int index = 0; index < NUM_CHECKS; index++) begin
      wait (done[index]);
    end

    // Collect the results
    for (int index = 0; index < NUM_CHECKS; index++) begin
      int minimum;
      minimum = (test_name == "sweep") ? 2 * CHECK_DEPTH[index] : RANDOM_CYCLES / 4;
      $display("check %0d (depth %0d): %0d reads checked, %0d errors", index, CHECK_DEPTH[index],
               reads_checked[index], check_errors[index]);
      errors += check_errors[index];
      if (reads_checked[index] < minimum) begin
        $display("ERROR: check %0d: %0d reads checked, expected at least %0d", index,
                 reads_checked[index], minimum);
        errors++;
      end
    end
    if (errors != 0) begin
      $fatal(1, "ERROR test %0s failed with %0d errors", test_name, errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
