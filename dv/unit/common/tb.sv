// Shared module testbench

module tb;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int FIFO_W = 16;
  localparam int NUM_FIFOS = 3;
  localparam int NUM_ARBS = 2;
  localparam int ARB_MAX = 5;

  import "DPI-C" function int unsigned crc_reference(
    input longint unsigned key,
    input int unsigned poly
  );

  logic clk;
  logic rst_n;
  int errors;
  string test_name;
  int unsigned seed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "unit_checks.svh"

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // FIFOs

  logic fifo_in_valid;
  logic [FIFO_W-1:0] fifo_in_data;
  logic fifo_out_ready;
  logic fifo_in_ready[NUM_FIFOS];
  logic fifo_out_valid[NUM_FIFOS];
  logic [FIFO_W-1:0] fifo_out_data[NUM_FIFOS];
  int fifo_count[NUM_FIFOS];
  localparam int FIFO_DEPTH[NUM_FIFOS] = '{5, 1, 4};

  logic [2:0] fifo5_count;
  logic fifo1_count;
  logic [2:0] fifo4_count;

  assign fifo_count[0] = int'(fifo5_count);
  assign fifo_count[1] = int'(fifo1_count);
  assign fifo_count[2] = int'(fifo4_count);

  kgw_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(5)
  ) u_fifo5 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fifo_in_valid),
      .in_ready(fifo_in_ready[0]),
      .in_data(fifo_in_data),
      .out_valid(fifo_out_valid[0]),
      .out_ready(fifo_out_ready),
      .out_data(fifo_out_data[0]),
      .count(fifo5_count)
  );

  kgw_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(1)
  ) u_fifo1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fifo_in_valid),
      .in_ready(fifo_in_ready[1]),
      .in_data(fifo_in_data),
      .out_valid(fifo_out_valid[1]),
      .out_ready(fifo_out_ready),
      .out_data(fifo_out_data[1]),
      .count(fifo1_count)
  );

  kgw_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(4)
  ) u_fifo4 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fifo_in_valid),
      .in_ready(fifo_in_ready[2]),
      .in_data(fifo_in_data),
      .out_valid(fifo_out_valid[2]),
      .out_ready(fifo_out_ready),
      .out_data(fifo_out_data[2]),
      .count(fifo4_count)
  );

  task automatic test_fifo();
    logic [FIFO_W-1:0] model[NUM_FIFOS][$];
    bit push[NUM_FIFOS];
    bit pop[NUM_FIFOS];
    int full_seen[NUM_FIFOS];
    int empty_seen[NUM_FIFOS];
    int pushes[NUM_FIFOS];
    bit first_after_reset;
    int push_percent;
    int pop_percent;

    first_after_reset = 1'b0;
    for (int fifo = 0; fifo < NUM_FIFOS; fifo++) begin
      full_seen[fifo] = 0;
      empty_seen[fifo] = 0;
      pushes[fifo] = 0;
    end

    for (int cycle = 0; cycle < 20000; cycle++) begin

      // Reset in mid-traffic twice
      if (cycle == 7000 || cycle == 14000) begin
        $display("fifo: reset at cycle %0d", cycle);
        rst_n = 1'b0;
        for (int reset_cycle = 0; reset_cycle < 3; reset_cycle++) begin
          fifo_in_valid  = 1'($urandom);
          fifo_in_data   = FIFO_W'($urandom);
          fifo_out_ready = 1'($urandom);
          step();
          for (int fifo = 0; fifo < NUM_FIFOS; fifo++) begin
            if (fifo_in_ready[fifo] || fifo_out_valid[fifo]) begin
              fail($sformatf("fifo %0d: in_ready or out_valid high in reset", fifo));
            end
          end
        end
        for (int fifo = 0; fifo < NUM_FIFOS; fifo++) begin
          model[fifo].delete();
        end
        rst_n = 1'b1;
        first_after_reset = 1'b1;
      end

      // Alternate filling, draining and balanced phases
      case ((cycle / 400) % 3)
        0: begin
          push_percent = 85;
          pop_percent  = 25;
        end
        1: begin
          push_percent = 25;
          pop_percent  = 85;
        end
        default: begin
          push_percent = 50;
          pop_percent  = 50;
        end
      endcase
      fifo_in_valid  = $urandom_range(99) < push_percent;
      fifo_in_data   = FIFO_W'($urandom);
      fifo_out_ready = $urandom_range(99) < pop_percent;
      #1;

      // Compare with the queue models
      for (int fifo = 0; fifo < NUM_FIFOS; fifo++) begin
        int size;
        bit expect_ready;
        size = model[fifo].size();
        expect_ready = (size != FIFO_DEPTH[fifo]) && !first_after_reset;
        if (fifo_count[fifo] != size) begin
          fail($sformatf("fifo %0d: count %0d, model holds %0d", fifo, fifo_count[fifo], size));
        end
        if (fifo_out_valid[fifo] != (size != 0)) begin
          fail($sformatf("fifo %0d: out_valid %0b with %0d held", fifo, fifo_out_valid[fifo], size
               ));
        end
        if (fifo_in_ready[fifo] != expect_ready) begin
          fail($sformatf("fifo %0d: in_ready %0b with %0d held", fifo, fifo_in_ready[fifo], size));
        end
        if (fifo_out_valid[fifo] && size != 0 && fifo_out_data[fifo] !== model[fifo][0]) begin
          fail($sformatf("fifo %0d: head %h, expected %h", fifo, fifo_out_data[fifo], model[fifo][0]
               ));
        end
        if (size == FIFO_DEPTH[fifo]) begin
          full_seen[fifo]++;
        end
        if (size == 0) begin
          empty_seen[fifo]++;
        end
        push[fifo] = fifo_in_valid && fifo_in_ready[fifo];
        pop[fifo]  = fifo_out_valid[fifo] && fifo_out_ready;
      end

      @(posedge clk);
      for (int fifo = 0; fifo < NUM_FIFOS; fifo++) begin
        if (pop[fifo]) begin
          void'(model[fifo].pop_front());
        end
        if (push[fifo]) begin
          model[fifo].push_back(fifo_in_data);
          pushes[fifo]++;
        end
      end
      first_after_reset = 1'b0;
      #1;
    end

    fifo_in_valid  = 1'b0;
    fifo_out_ready = 1'b0;
    for (int fifo = 0; fifo < NUM_FIFOS; fifo++) begin
      $display("fifo: depth %0d, %0d pushes, full in %0d cycles, empty in %0d cycles",
               FIFO_DEPTH[fifo], pushes[fifo], full_seen[fifo], empty_seen[fifo]);
      if (full_seen[fifo] < 100 || empty_seen[fifo] < 100 || pushes[fifo] < 1000) begin
        fail($sformatf("fifo %0d: traffic did not reach full and empty often enough", fifo));
      end
    end
  endtask

  // Arbiters

  logic [ARB_MAX-1:0] arb_req;
  logic arb_advance;
  logic [ARB_MAX-1:0] arb_grant[NUM_ARBS];
  int arb_grant_index[NUM_ARBS];
  localparam int ARB_SIZE[NUM_ARBS] = '{5, 4};

  logic [4:0] arb5_grant;
  logic [2:0] arb5_grant_index;
  logic [3:0] arb4_grant;
  logic [1:0] arb4_grant_index;

  assign arb_grant[0] = arb5_grant;
  assign arb_grant[1] = {1'b0, arb4_grant};
  assign arb_grant_index[0] = int'(arb5_grant_index);
  assign arb_grant_index[1] = int'(arb4_grant_index);

  kgw_rr_arb #(
      .N(5)
  ) u_arb5 (
      .clk(clk),
      .rst_n(rst_n),
      .req(arb_req),
      .advance(arb_advance),
      .grant(arb5_grant),
      .grant_index(arb5_grant_index)
  );

  kgw_rr_arb #(
      .N(4)
  ) u_arb4 (
      .clk(clk),
      .rst_n(rst_n),
      .req(arb_req[3:0]),
      .advance(arb_advance),
      .grant(arb4_grant),
      .grant_index(arb4_grant_index)
  );

  // Grant the first requester at or after the pointer
  function automatic int arb_expected(int size, logic [ARB_MAX-1:0] req, int pointer);
    for (int offset = 0; offset < size; offset++) begin
      int candidate;
      candidate = (pointer + offset) % size;
      if (req[candidate]) begin
        return candidate;
      end
    end
    return -1;
  endfunction

  task automatic test_arb();
    int pointer[NUM_ARBS];
    int waited[NUM_ARBS][ARB_MAX];
    int worst_wait[NUM_ARBS];
    int grants[NUM_ARBS][ARB_MAX];
    logic [ARB_MAX-1:0] sticky;

    for (int arb = 0; arb < NUM_ARBS; arb++) begin
      pointer[arb] = 0;
      worst_wait[arb] = 0;
      for (int index = 0; index < ARB_MAX; index++) begin
        waited[arb][index] = 0;
        grants[arb][index] = 0;
      end
    end
    sticky = '0;

    for (int cycle = 0; cycle < 24000; cycle++) begin
      int phase;
      phase = cycle / 8000;

      // Reset in mid-traffic
      if (cycle == 12000) begin
        $display("arb: reset at cycle %0d", cycle);
        rst_n = 1'b0;
        arb_req = ARB_MAX'($urandom);
        arb_advance = 1'b1;
        step();
        step();
        rst_n = 1'b1;
        for (int arb = 0; arb < NUM_ARBS; arb++) begin
          pointer[arb] = 0;
          for (int index = 0; index < ARB_MAX; index++) begin
            waited[arb][index] = 0;
          end
        end
        sticky = '0;
      end

      // Phase 0 random, phase 1 held requests, phase 2 everyone every clock
      case (phase)
        0: begin
          arb_req = ARB_MAX'($urandom) & ARB_MAX'($urandom);
          arb_advance = $urandom_range(99) < 70;
        end
        1: begin
          for (int index = 0; index < ARB_MAX; index++) begin
            if (!sticky[index] && $urandom_range(99) < 30) begin
              sticky[index] = 1'b1;
            end
          end
          arb_req = sticky;
          arb_advance = $urandom_range(99) < 80;
        end
        default: begin
          arb_req = '1;
          arb_advance = 1'b1;
        end
      endcase
      #1;

      for (int arb = 0; arb < NUM_ARBS; arb++) begin
        logic [ARB_MAX-1:0] req;
        int expected;
        req = arb_req & ARB_MAX'((1 << ARB_SIZE[arb]) - 1);
        expected = arb_expected(ARB_SIZE[arb], req, pointer[arb]);
        if (expected < 0) begin
          if (arb_grant[arb] != '0) begin
            fail($sformatf("arb %0d: grant %b with no request", arb, arb_grant[arb]));
          end
        end else begin
          if (arb_grant[arb] != ARB_MAX'(1 << expected) || arb_grant_index[arb] != expected) begin
            fail($sformatf(
                 "arb %0d: req %b pointer %0d gave grant %b index %0d, expected %0d",
                 arb,
                 req,
                 pointer[arb],
                 arb_grant[arb],
                 arb_grant_index[arb],
                 expected
                 ));
          end
          if (arb_advance) begin
            grants[arb][expected]++;
            pointer[arb] = (expected + 1) % ARB_SIZE[arb];

            // Count how many others went ahead of each held request
            if (phase == 1) begin
              for (int index = 0; index < ARB_SIZE[arb]; index++) begin
                if (index == expected || !req[index]) begin
                  waited[arb][index] = 0;
                end else begin
                  waited[arb][index]++;
                  if (waited[arb][index] > worst_wait[arb]) begin
                    worst_wait[arb] = waited[arb][index];
                  end
                  if (waited[arb][index] > ARB_SIZE[arb] - 1) begin
                    fail($sformatf(
                         "arb %0d: requester %0d passed over %0d times",
                         arb,
                         index,
                         waited[arb][index]
                         ));
                  end
                end
              end
            end
          end
        end
      end

      // Release a held request once the five-way arbiter grants it
      @(posedge clk);
      if (phase == 1 && arb_advance) begin
        for (int index = 0; index < ARB_MAX; index++) begin
          if (arb5_grant[index]) begin
            sticky[index] = 1'b0;
          end
        end
      end
      #1;
    end

    arb_req = '0;
    arb_advance = 1'b0;
    for (int arb = 0; arb < NUM_ARBS; arb++) begin
      $display("arb: N=%0d worst wait %0d grants, grants per requester %0d %0d %0d %0d %0d",
               ARB_SIZE[arb], worst_wait[arb], grants[arb][0], grants[arb][1], grants[arb][2],
               grants[arb][3], grants[arb][4]);
      for (int index = 0; index < ARB_SIZE[arb]; index++) begin
        if (grants[arb][index] < 1000) begin
          fail($sformatf(
               "arb %0d: requester %0d granted only %0d times", arb, index, grants[arb][index]));
        end
      end
    end
  endtask

  // Hash

  logic [63:0] hash_key;
  logic [31:0] hash_crc32;
  logic [31:0] hash_crc32c;

  kgw_hash u_hash (
      .key(hash_key),
      .crc32(hash_crc32),
      .crc32c(hash_crc32c)
  );

  typedef struct packed {
    logic [63:0] key;
    logic [31:0] crc32;
    logic [31:0] crc32c;
  } hash_vector_t;

  // Vectors from a software CRC of the same definition (crc_reference.py beside this file)
  localparam int NUM_VECTORS = 9;
  localparam hash_vector_t HASH_VECTORS[NUM_VECTORS] = '{
      '{64'h0000000000000000, 32'h6904bb59, 32'haeb2ebce},
      '{64'hffffffffffffffff, 32'hc704dd7b, 32'h1c2d19ed},
      '{64'h0000000000000001, 32'h6dc5a6ee, 32'hb06e848f},
      '{64'h8000000000000000, 32'h1004ee6a, 32'h4a0cd75c},
      '{64'h3132333435363738, 32'h49e3c2fb, 32'h575d766c},
      '{64'h0000000012345678, 32'h718aec09, 32'he57da8f7},
      '{64'h0000000a1fffffff, 32'he0ef4587, 32'h5f523ca6},
      '{64'h0123456789abcdef, 32'h09eede06, 32'h141ac92c},
      '{64'hdeadbeefcafef00d, 32'he6fe7779, 32'h1017b339}
  };

  task automatic test_hash();
    for (int index = 0; index < NUM_VECTORS; index++) begin
      hash_key = HASH_VECTORS[index].key;
      #1;
      if (hash_crc32 != HASH_VECTORS[index].crc32 || hash_crc32c != HASH_VECTORS[index].crc32c) begin
        fail($sformatf(
             "hash: key %h gave %h %h, expected %h %h",
             hash_key,
             hash_crc32,
             hash_crc32c,
             HASH_VECTORS[index].crc32,
             HASH_VECTORS[index].crc32c
             ));
      end
    end

    $display("hash: %0d fixed vectors compared", NUM_VECTORS);

    // Random keys against the table-driven reference
    for (int index = 0; index < 20000; index++) begin
      logic [31:0] expected32;
      logic [31:0] expected32c;
      hash_key = {$urandom, $urandom};
      #1;
      expected32  = crc_reference(hash_key, 32'h04C11DB7);
      expected32c = crc_reference(hash_key, 32'h1EDC6F41);
      if (hash_crc32 != expected32 || hash_crc32c != expected32c) begin
        fail($sformatf(
             "hash: key %h gave %h %h, reference %h %h",
             hash_key,
             hash_crc32,
             hash_crc32c,
             expected32,
             expected32c
             ));
      end
    end
    $display("hash: 20000 random keys compared with the reference");
  endtask

  // RAMs

  localparam int NUM_SP = 7;
  localparam int NUM_1R1W = 4;

  logic ram_start;
  int ram_cycles;
  logic sp_done[NUM_SP];
  int sp_errors[NUM_SP];
  int sp_reads[NUM_SP];
  logic rf_done[NUM_1R1W];
  int rf_errors[NUM_1R1W];
  int rf_reads[NUM_1R1W];
  int rf_collisions[NUM_1R1W];

  common_ram_sp_agent #(
      .DEPTH(100),
      .WIDTH(16)
  ) u_sp_100x16 (
      .clk(clk),
      .start(ram_start),
      .cycles(ram_cycles),
      .done(sp_done[0]),
      .errors(sp_errors[0]),
      .reads_checked(sp_reads[0])
  );
  common_ram_sp_agent #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_sp_64x64 (
      .clk(clk),
      .start(ram_start),
      .cycles(ram_cycles),
      .done(sp_done[1]),
      .errors(sp_errors[1]),
      .reads_checked(sp_reads[1])
  );
  common_ram_sp_agent #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_sp_2048x39 (
      .clk(clk),
      .start(ram_start),
      .cycles(ram_cycles),
      .done(sp_done[2]),
      .errors(sp_errors[2]),
      .reads_checked(sp_reads[2])
  );
  common_ram_sp_agent #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_sp_256x256 (
      .clk(clk),
      .start(ram_start),
      .cycles(ram_cycles),
      .done(sp_done[3]),
      .errors(sp_errors[3]),
      .reads_checked(sp_reads[3])
  );
  common_ram_sp_agent #(
      .DEPTH(512),
      .WIDTH(40)
  ) u_sp_512x40 (
      .clk(clk),
      .start(ram_start),
      .cycles(ram_cycles),
      .done(sp_done[4]),
      .errors(sp_errors[4]),
      .reads_checked(sp_reads[4])
  );
  common_ram_sp_agent #(
      .DEPTH(32),
      .WIDTH(256)
  ) u_sp_32x256 (
      .clk(clk),
      .start(ram_start),
      .cycles(ram_cycles),
      .done(sp_done[5]),
      .errors(sp_errors[5]),
      .reads_checked(sp_reads[5])
  );
  common_ram_sp_agent #(
      .DEPTH(65),
      .WIDTH(64)
  ) u_sp_65x64 (
      .clk(clk),
      .start(ram_start),
      .cycles(ram_cycles),
      .done(sp_done[6]),
      .errors(sp_errors[6]),
      .reads_checked(sp_reads[6])
  );

  common_ram_1r1w_agent #(
      .DEPTH(48),
      .WIDTH(20)
  ) u_rf_48x20 (
      .clk(clk),
      .start(ram_start),
      .cycles(ram_cycles),
      .done(rf_done[0]),
      .errors(rf_errors[0]),
      .reads_checked(rf_reads[0]),
      .collisions_checked(rf_collisions[0])
  );
  common_ram_1r1w_agent #(
      .DEPTH(512),
      .WIDTH(64)
  ) u_rf_512x64 (
      .clk(clk),
      .start(ram_start),
      .cycles(ram_cycles),
      .done(rf_done[1]),
      .errors(rf_errors[1]),
      .reads_checked(rf_reads[1]),
      .collisions_checked(rf_collisions[1])
  );
  common_ram_1r1w_agent #(
      .DEPTH(64),
      .WIDTH(100)
  ) u_rf_64x100 (
      .clk(clk),
      .start(ram_start),
      .cycles(ram_cycles),
      .done(rf_done[2]),
      .errors(rf_errors[2]),
      .reads_checked(rf_reads[2]),
      .collisions_checked(rf_collisions[2])
  );
  common_ram_1r1w_agent #(
      .DEPTH(320),
      .WIDTH(50)
  ) u_rf_320x50 (
      .clk(clk),
      .start(ram_start),
      .cycles(ram_cycles),
      .done(rf_done[3]),
      .errors(rf_errors[3]),
      .reads_checked(rf_reads[3]),
      .collisions_checked(rf_collisions[3])
  );

  task automatic check_tiles(input string name, input int kind, input int rows, input int cols,
                             input int expected_kind, input int expected_rows,
                             input int expected_cols);
    $display("%s: tile kind %0d, %0d x %0d macros", name, kind, rows, cols);
    if (kind != expected_kind || rows != expected_rows || cols != expected_cols) begin
      fail($sformatf(
           "%s: tiled as kind %0d %0dx%0d, expected kind %0d %0dx%0d",
           name,
           kind,
           rows,
           cols,
           expected_kind,
           expected_rows,
           expected_cols
           ));
    end
  endtask

  task automatic test_ram_sp();

    // Check the tiles, least placed area then fewest macros
    check_tiles("ram_sp 2048x39", u_sp_2048x39.u_dut.g_macros.KIND,
                u_sp_2048x39.u_dut.g_macros.ROWS, u_sp_2048x39.u_dut.g_macros.COLS, 8, 1, 1);
    check_tiles("ram_sp 256x256", u_sp_256x256.u_dut.g_macros.KIND,
                u_sp_256x256.u_dut.g_macros.ROWS, u_sp_256x256.u_dut.g_macros.COLS, 7, 1, 1);
    check_tiles("ram_sp 512x40", u_sp_512x40.u_dut.g_macros.KIND, u_sp_512x40.u_dut.g_macros.ROWS,
                u_sp_512x40.u_dut.g_macros.COLS, 4, 4, 1);
    check_tiles("ram_sp 32x256", u_sp_32x256.u_dut.g_macros.KIND, u_sp_32x256.u_dut.g_macros.ROWS,
                u_sp_32x256.u_dut.g_macros.COLS, 3, 1, 1);
    check_tiles("ram_sp 65x64", u_sp_65x64.u_dut.g_macros.KIND, u_sp_65x64.u_dut.g_macros.ROWS,
                u_sp_65x64.u_dut.g_macros.COLS, 4, 1, 1);

    ram_cycles = 6000;
    ram_start  = 1'b1;
    for (int index = 0; index < NUM_SP; index++) begin
      wait (sp_done[index]);
    end
    ram_start = 1'b0;
    for (int index = 0; index < NUM_SP; index++) begin
      $display("ram_sp %0d: %0d reads checked, %0d errors", index, sp_reads[index],
               sp_errors[index]);
      errors += sp_errors[index];
      if (sp_reads[index] < ram_cycles / 4) begin
        fail($sformatf("ram_sp %0d: only %0d reads checked", index, sp_reads[index]));
      end
    end
  endtask

  task automatic test_ram_1r1w();
    check_tiles("ram_1r1w 512x64", u_rf_512x64.u_dut.g_macros.KIND, u_rf_512x64.u_dut.g_macros.ROWS,
                u_rf_512x64.u_dut.g_macros.COLS, 2, 4, 1);
    check_tiles("ram_1r1w 64x100", u_rf_64x100.u_dut.g_macros.KIND, u_rf_64x100.u_dut.g_macros.ROWS,
                u_rf_64x100.u_dut.g_macros.COLS, 1, 1, 2);
    check_tiles("ram_1r1w 320x50", u_rf_320x50.u_dut.g_macros.KIND, u_rf_320x50.u_dut.g_macros.ROWS,
                u_rf_320x50.u_dut.g_macros.COLS, 2, 3, 1);

    ram_cycles = 6000;
    ram_start  = 1'b1;
    for (int index = 0; index < NUM_1R1W; index++) begin
      wait (rf_done[index]);
    end
    ram_start = 1'b0;
    for (int index = 0; index < NUM_1R1W; index++) begin
      $display("ram_1r1w %0d: %0d reads checked, %0d with a write to the same address, %0d errors",
               index, rf_reads[index], rf_collisions[index], rf_errors[index]);
      errors += rf_errors[index];
      if (rf_reads[index] < ram_cycles / 4 || rf_collisions[index] < 100) begin
        fail($sformatf("ram_1r1w %0d: too few reads checked", index));
      end
    end
  endtask

  // Main

  initial begin
    errors = 0;
    rst_n = 1'b0;
    fifo_in_valid = 1'b0;
    fifo_in_data = '0;
    fifo_out_ready = 1'b0;
    arb_req = '0;
    arb_advance = 1'b0;
    hash_key = '0;
    ram_start = 1'b0;
    ram_cycles = 0;

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    $display("tb: test %s, seed %0d", test_name, seed);

    repeat (4) step();
    rst_n = 1'b1;
    step();

    case (test_name)
      "fifo": test_fifo();
      "arb": test_arb();
      "hash": test_hash();
      "ram_sp": test_ram_sp();
      "ram_1r1w": test_ram_1r1w();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase

    repeat (2) step();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d errors, TEST FAILED", errors);
    end
    $finish;
  end

endmodule
