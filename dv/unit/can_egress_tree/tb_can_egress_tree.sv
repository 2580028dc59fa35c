// CAN egress backlog parts testbench

module tb;
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int ENTRIES = 256;
  localparam int INDEX_W = $clog2(ENTRIES);
  localparam int COUNT_W = INDEX_W + 1;

  logic clk;
  logic rst_n;
  int errors;
  string test_name;
  int unsigned seed;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "unit_checks.svh"

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic do_reset(input int clocks);
    rst_n = 1'b0;
    repeat (clocks) step();
    rst_n = 1'b1;
  endtask

  // Free-index finder

  logic free_valid;
  logic [INDEX_W-1:0] free_index;
  logic free_take;
  logic free_release_valid;
  logic [INDEX_W-1:0] free_release_index;
  logic [COUNT_W-1:0] free_used_count;

  kgw_can_egress_free #(
      .ENTRIES(ENTRIES)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .free_valid(free_valid),
      .free_index(free_index),
      .take(free_take),
      .release_valid(free_release_valid),
      .release_index(free_release_index),
      .used_count(free_used_count)
  );

  // Finder model
  // The offer in clock t is the lowest entry free in the clock before t-1, counting a take made
  // in that clock and a release made before it, and no offer follows a take at once.
  bit free_used[ENTRIES];
  bit free_view[2][ENTRIES];
  bit free_took_before;
  int free_offers;
  int free_takes;
  int free_releases;
  int free_full_clocks;

  function automatic int free_count();
    int count;
    count = 0;
    for (int index = 0; index < ENTRIES; index++) begin
      count += int'(free_used[index]);
    end
    return count;
  endfunction

  // Start with nothing offered, as the two stages are empty after reset
  task automatic free_reset_model();
    for (int index = 0; index < ENTRIES; index++) begin
      free_used[index] = 1'b0;
      free_view[0][index] = 1'b1;
      free_view[1][index] = 1'b1;
    end
    free_took_before = 1'b0;
  endtask

  // Compare the outputs of this clock with the model
  task automatic free_check();
    int lowest;
    lowest = -1;
    for (int index = ENTRIES - 1; index >= 0; index--) begin
      if (!free_view[1][index]) begin
        lowest = index;
      end
    end
    if (free_took_before || lowest < 0) begin
      if (free_valid) begin
        fail($sformatf("finder: index %0d offered, expected none", free_index));
      end
    end else if (!free_valid) begin
      fail($sformatf("finder: no offer, expected index %0d", lowest));
    end else if (int'(free_index) != lowest) begin
      fail($sformatf("finder: index %0d offered, expected %0d", free_index, lowest));
    end else begin
      free_offers++;
    end
    if (int'(free_used_count) != free_count()) begin
      fail($sformatf("finder: used_count %0d, model %0d", free_used_count, free_count()));
    end
    if (free_count() == ENTRIES) begin
      free_full_clocks++;
    end
  endtask

  // Drive one clock and move the model on
  task automatic free_clock(input bit take, input bit release_valid, input int release_index);
    free_take = take;
    free_release_valid = release_valid;
    free_release_index = INDEX_W'(release_index);
    free_check();
    free_view[1] = free_view[0];
    if (take) begin
      free_used[free_index] = 1'b1;
      free_takes++;
    end
    free_view[0] = free_used;
    if (release_valid) begin
      free_used[release_index] = 1'b0;
      free_releases++;
    end
    free_took_before = take;
    step();
  endtask

  function automatic int free_pick_used();
    int picked;
    int seen;
    seen = 0;
    picked = -1;
    for (int index = 0; index < ENTRIES; index++) begin
      if (free_used[index]) begin
        seen++;
        if ($urandom_range(seen - 1) == 0) begin
          picked = index;
        end
      end
    end
    return picked;
  endfunction

  task automatic free_idle();
    free_take = 1'b0;
    free_release_valid = 1'b0;
    free_release_index = '0;
  endtask

  // Random takes and releases in filling, draining and balanced phases
  task automatic test_free_random();
    int take_percent;
    int release_percent;
    free_reset_model();
    for (int clock = 0; clock < 30000; clock++) begin
      bit take;
      bit release_valid;
      int release_index;
      case ((clock / 1500) % 3)
        0: begin
          take_percent = 90;
          release_percent = 20;
        end
        1: begin
          take_percent = 20;
          release_percent = 90;
        end
        default: begin
          take_percent = 60;
          release_percent = 55;
        end
      endcase
      take = free_valid && $urandom_range(99) < take_percent;
      release_index = free_pick_used();
      release_valid = release_index >= 0 && $urandom_range(99) < release_percent;
      free_clock(take, release_valid, release_valid ? release_index : 0);
    end
    $display("free_random: %0d offers checked, %0d takes, %0d releases, %0d clocks full", free_offers,
             free_takes, free_releases, free_full_clocks);
    if (free_full_clocks < 100 || free_takes < 5000) begin
      fail("free_random: too few takes or full clocks");
    end
  endtask

  // Fill in index order, release and take back, drain
  task automatic test_free_full();
    int waited;
    free_reset_model();

    // Take every entry as soon as it is offered
    for (int expected = 0; expected < ENTRIES; expected++) begin
      waited = 0;
      while (!free_valid) begin
        free_clock(1'b0, 1'b0, 0);
        waited++;
      end
      if (int'(free_index) != expected) begin
        fail($sformatf("free_full: index %0d offered, expected %0d", free_index, expected));
      end
      if (expected > 0 && waited != 1) begin
        fail($sformatf("free_full: offer %0d came %0d clocks after the take", expected, waited + 1));
      end
      free_clock(1'b1, 1'b0, 0);
    end
    repeat (8) free_clock(1'b0, 1'b0, 0);
    if (free_used_count != COUNT_W'(ENTRIES)) begin
      fail($sformatf("free_full: used_count %0d when full", free_used_count));
    end

    // Release single entries and take each back at once
    for (int round = 0; round < 64; round++) begin
      int index;
      index = $urandom_range(ENTRIES - 1);
      free_clock(1'b0, 1'b1, index);
      waited = 0;
      while (!free_valid) begin
        free_clock(1'b0, 1'b0, 0);
        waited++;
      end
      if (waited > 3) begin
        fail($sformatf("free_full: released index %0d offered after %0d clocks", index, waited));
      end
      if (int'(free_index) != index) begin
        fail($sformatf("free_full: index %0d offered after release of %0d", free_index, index));
      end
      free_clock(1'b1, 1'b0, 0);
      repeat (3) free_clock(1'b0, 1'b0, 0);
    end

    // Release a group of entries back to back, then take them back lowest first
    for (int round = 0; round < 16; round++) begin
      int released[$];
      for (int count = 0; count < 10; count++) begin
        int index;
        index = free_pick_used();
        released.push_back(index);
        free_clock(1'b0, 1'b1, index);
      end
      released.sort();
      repeat (3) free_clock(1'b0, 1'b0, 0);
      foreach (released[position]) begin
        while (!free_valid) begin
          free_clock(1'b0, 1'b0, 0);
        end
        if (int'(free_index) != released[position]) begin
          fail($sformatf("free_full: index %0d offered, expected %0d", free_index, released[position]));
        end
        free_clock(1'b1, 1'b0, 0);
      end
    end

    // Drain, one release a clock, while taking what is offered
    while (free_count() > 0) begin
      free_clock(free_valid && $urandom_range(3) == 0, 1'b1, free_pick_used());
    end
    repeat (4) free_clock(1'b0, 1'b0, 0);
    $display("free_full: %0d offers checked, %0d takes, %0d releases", free_offers, free_takes,
             free_releases);
  endtask

  // Main

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    free_idle();
    free_offers = 0;
    free_takes = 0;
    free_releases = 0;
    free_full_clocks = 0;

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb: test %s, seed %0d", test_name, seed);

    step();
    do_reset(4);

    case (test_name)
      "free_random": test_free_random();
      "free_full": test_free_full();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase

    free_idle();
    repeat (4) step();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d errors, TEST FAILED", errors);
    end
    $finish;
  end

endmodule
