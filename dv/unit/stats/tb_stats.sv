// Statistics testbench

`timescale 1ns / 1ps

module tb;
  import kgw_pkg::*;

  localparam int NUM_REPORTERS = 10;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int REG_COUNTER_SELECT = 'h000;
  localparam int REG_COUNTER_READ = 'h001;
  localparam int REG_COUNTER_READ_CLEAR = 'h002;
  localparam int REG_UNMAPPED_EVENTS = 'h003;
  localparam int SWEEP_CLOCKS = 1121;

  localparam int MODE_IDLE = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_FIXED = 2;

  logic clk;
  logic rst_n;
  logic others_ready;
  logic operational;
  logic init_done;

  kgw_csr_if csr ();
  kgw_stat_if reporters[NUM_REPORTERS] ();

  kgw_stats #(
    .NUM_REPORTERS(NUM_REPORTERS)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .csr(csr),
    .reporters(reporters)
  );

  assign operational = init_done && others_ready;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // Random numbers and error reporting
  longint unsigned rng_state;
  int error_count;
  int cycle;
  string test_name;

  function automatic logic [31:0] rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'(rand32() % 32'(high - low + 1));
  endfunction

  function automatic void fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    error_count++;
    if (error_count > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Map a selection to its counter key, or -1
  function automatic int counter_key(input stat_event_t selection);
    int id;
    int index;
    id = int'(selection.counter);
    index = int'(selection.index);
    case (selection.set)
      STAT_SET_STREAM: begin
        if (id >= 32 && id <= 47) return index * 32 + (id - 32);
        if (id >= 3 && id <= 7) return index * 32 + 16 + (id - 3);
        if (id >= 9 && id <= 19) return index * 32 + 21 + (id - 9);
        if (id == 22) return 8704 + index;
        return -1;
      end
      STAT_SET_CHANNEL: return (index < 6) ? 8192 + index * 64 + id : -1;
      STAT_SET_PORT: return (index < 2) ? 8576 + index * 64 + id : -1;
      default: return -1;
    endcase
  endfunction

  function automatic stat_event_t make_event(input int set, input int index, input int id);
    stat_event_t event_value;
    event_value.set = stat_set_e'(set);
    event_value.index = 8'(index);
    event_value.counter = 6'(id);
    return event_value;
  endfunction

  // Counting model
  longint unsigned model_count[int];
  longint unsigned model_unmapped;
  longint unsigned accepted_total;
  longint unsigned accepted_for_key[int];

  function automatic longint unsigned expected_count(input int key);
    return model_count.exists(key) ? model_count[key] : 0;
  endfunction

  // Reporters
  int reporter_mode[NUM_REPORTERS];
  int reporter_percent[NUM_REPORTERS];
  stat_event_t reporter_fixed[NUM_REPORTERS];
  stat_event_t event_pool[$];

  logic [NUM_REPORTERS-1:0] reporter_valid;
  logic [NUM_REPORTERS-1:0] reporter_ready;
  stat_event_t reporter_event[NUM_REPORTERS];

  for (genvar r = 0; r < NUM_REPORTERS; r++) begin : g_reporter
    assign reporter_valid[r] = reporters[r].valid;
    assign reporter_ready[r] = reporters[r].ready;
    assign reporter_event[r] = reporters[r].event_data;

    initial begin
      reporters[r].valid = 1'b0;
      reporters[r].event_data = '0;
    end

    always @(posedge clk) begin
      if (!reporters[r].valid || reporters[r].ready) begin
        case (reporter_mode[r])
          MODE_FIXED: begin
            reporters[r].valid <= 1'b1;
            reporters[r].event_data <= reporter_fixed[r];
          end
          MODE_RANDOM: begin
            reporters[r].valid <= rand_range(0, 99) < reporter_percent[r];
            reporters[r].event_data <= event_pool[rand_range(0, event_pool.size() - 1)];
          end
          default: reporters[r].valid <= 1'b0;
        endcase
      end
    end
  end

  // Count of one counter's events before the last register request was taken
  int watch_key;
  longint unsigned watch_before_accept;
  bit reset_previous;

  // Count every accepted event
  always @(posedge clk) begin
    cycle++;
    if (csr.req_valid && csr.req_ready) begin
      watch_before_accept = accepted_for_key.exists(watch_key) ? accepted_for_key[watch_key] : 0;
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "ERROR watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
    end
    if (rst_n) begin
      for (int r = 0; r < NUM_REPORTERS; r++) begin
        if (reporter_valid[r] && reporter_ready[r]) begin
          int key;
          if (!operational) fail($sformatf("reporter %0d accepted while not operational", r));
          key = counter_key(reporter_event[r]);
          accepted_total++;
          if (key < 0) begin
            model_unmapped++;
          end else begin
            if (expected_count(key) != 64'hFFFF_FFFF) model_count[key] = expected_count(key) + 1;
            accepted_for_key[key] = accepted_for_key.exists(key) ? accepted_for_key[key] + 1 : 1;
          end
        end
      end
    end else if (reset_previous) begin
      for (int r = 0; r < NUM_REPORTERS; r++) begin
        if (reporter_ready[r]) fail("reporter ready in reset");
      end
    end
    reset_previous = !rst_n;
  end

  // Register master
  logic [31:0] last_rdata;
  bit last_error;
  int last_accept_cycle;
  int max_gap;

  task automatic csr_access(input bit write, input int addr, input logic [31:0] wdata);
    repeat (rand_range(0, max_gap)) @(posedge clk);
    csr.req_valid <= 1'b1;
    csr.req_write <= write;
    csr.req_addr <= CSR_ADDR_W'(addr);
    csr.req_wdata <= write ? wdata : rand32();
    do begin
      @(posedge clk);
    end while (!csr.req_ready);
    last_accept_cycle = cycle;
    csr.req_valid <= 1'b0;
    do begin
      @(posedge clk);
    end while (!csr.resp_valid);
    last_rdata = csr.resp_rdata;
    last_error = csr.resp_error;
  endtask

  task automatic select_counter(input stat_event_t selection);
    csr_access(1'b1, REG_COUNTER_SELECT, 32'(selection));
    if (last_error) fail("COUNTER_SELECT write refused");
  endtask

  task automatic read_counter(input stat_event_t selection, input bit clear, output logic [31:0] value);
    select_counter(selection);
    csr_access(1'b0, clear ? REG_COUNTER_READ_CLEAR : REG_COUNTER_READ, '0);
    if (last_error) fail($sformatf("counter read of %04h refused", selection));
    value = last_rdata;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic stop_reporters();
    for (int r = 0; r < NUM_REPORTERS; r++) reporter_mode[r] = MODE_IDLE;
    wait_cycles(80);
  endtask

  // Compare every counter the model knows, clearing some
  task automatic check_all_counters(input bit clear_some);
    logic [31:0] value;
    int checked;
    checked = 0;
    foreach (event_pool[index]) begin
      int key;
      bit clear;
      key = counter_key(event_pool[index]);
      if (key < 0) continue;
      clear = clear_some && rand_range(0, 3) == 0;
      read_counter(event_pool[index], clear, value);
      if (value != 32'(expected_count(key))) begin
        fail($sformatf("counter set %0d index %0d id %0d: %0d, expected %0d", event_pool[index].set,
                       event_pool[index].index, event_pool[index].counter, value, expected_count(key)));
      end
      if (clear) model_count[key] = 0;
      checked++;
    end
    $display("%s: %0d counters checked, %0d events accepted", test_name, checked, accepted_total);
  endtask

  // Pool of events
  task automatic build_pool(input int size, input bit with_unmapped);
    event_pool.delete();
    for (int index = 0; index < size; index++) begin
      int set;
      int kind;
      kind = rand_range(0, 9);
      if (kind < 5) begin
        int ids[$] = '{3, 4, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 22, 32, 33, 34, 35, 36, 37,
                       38, 39, 40, 41, 42, 43, 44, 45, 46, 47};
        event_pool.push_back(make_event(STAT_SET_STREAM, rand_range(0, 3) == 0 ? 255 : rand_range(0, 7),
                                        ids[rand_range(0, ids.size() - 1)]));
      end else if (kind < 8) begin
        event_pool.push_back(make_event(STAT_SET_CHANNEL, rand_range(0, 5), rand_range(0, 63)));
      end else begin
        event_pool.push_back(make_event(STAT_SET_PORT, rand_range(0, 1), rand_range(0, 63)));
      end
    end
    // Both counters of one word, and neighbours across banks
    event_pool.push_back(make_event(STAT_SET_STREAM, 9, 32));
    event_pool.push_back(make_event(STAT_SET_STREAM, 9, 33));
    event_pool.push_back(make_event(STAT_SET_STREAM, 9, 34));
    event_pool.push_back(make_event(STAT_SET_STREAM, 9, 35));
    event_pool.push_back(make_event(STAT_SET_CHANNEL, 5, 62));
    event_pool.push_back(make_event(STAT_SET_CHANNEL, 5, 63));
    event_pool.push_back(make_event(STAT_SET_PORT, 1, 63));
    event_pool.push_back(make_event(STAT_SET_STREAM, 0, 3));
    if (with_unmapped) begin
      event_pool.push_back(make_event(STAT_SET_STREAM, 4, 1));
      event_pool.push_back(make_event(STAT_SET_STREAM, 4, 8));
      event_pool.push_back(make_event(STAT_SET_STREAM, 4, 21));
      event_pool.push_back(make_event(STAT_SET_STREAM, 4, 23));
      event_pool.push_back(make_event(STAT_SET_STREAM, 4, 63));
      event_pool.push_back(make_event(STAT_SET_CHANNEL, 6, 3));
      event_pool.push_back(make_event(STAT_SET_PORT, 2, 3));
      event_pool.push_back(make_event(3, 0, 3));
    end
  endtask

  // Counter RAM back door through a bank's write port, for preloading values near saturation
  int poke_bank;
  int poke_addr;
  logic [63:0] poke_data;
  event poke_now;
  int pokes_done;

  for (genvar bank = 0; bank < 4; bank++) begin : g_poke
    always @(poke_now) begin
      if (poke_bank == bank) begin
        @(negedge clk);
        force u_dut.g_bank[bank].u_counters.wr_en = 1'b1;
        force u_dut.g_bank[bank].u_counters.wr_addr = 11'(poke_addr);
        force u_dut.g_bank[bank].u_counters.wr_data = poke_data;
        @(negedge clk);
        release u_dut.g_bank[bank].u_counters.wr_en;
        release u_dut.g_bank[bank].u_counters.wr_addr;
        release u_dut.g_bank[bank].u_counters.wr_data;
        pokes_done++;
      end
    end
  end

  task automatic preload(input stat_event_t low_counter, input logic [31:0] low_value, input logic [31:0] high_value);
    int key;
    int word;
    key = counter_key(low_counter);
    word = key / 2;
    poke_bank = word % 4;
    poke_addr = word / 4;
    poke_data = {high_value, low_value};
    pokes_done = 0;
    ->poke_now;
    wait (pokes_done == 1);
    model_count[key & ~1] = low_value;
    model_count[key | 1] = high_value;
  endtask

  // Tests
  task automatic test_traffic();
    $display("traffic: ten reporters, random valid, shared words");
    build_pool(40, 1'b1);
    for (int r = 0; r < NUM_REPORTERS; r++) begin
      reporter_mode[r] = MODE_RANDOM;
      reporter_percent[r] = rand_range(20, 90);
    end
    wait_cycles(6000);
    $display("traffic: every reporter at full rate");
    for (int r = 0; r < NUM_REPORTERS; r++) reporter_percent[r] = 100;
    wait_cycles(6000);
    $display("traffic: fixed events, every reporter on one word");
    for (int r = 0; r < NUM_REPORTERS; r++) begin
      reporter_mode[r] = MODE_FIXED;
      reporter_fixed[r] = make_event(STAT_SET_STREAM, 9, 32 + (r % 2));
    end
    wait_cycles(3000);
    stop_reporters();
    check_all_counters(1'b1);
    $display("traffic: counters after clears");
    for (int r = 0; r < NUM_REPORTERS; r++) begin
      reporter_mode[r] = MODE_RANDOM;
      reporter_percent[r] = rand_range(50, 100);
    end
    wait_cycles(4000);
    stop_reporters();
    check_all_counters(1'b0);
    begin
      logic [31:0] value;
      read_counter(make_event(STAT_SET_STREAM, 200, 40), 1'b0, value);
      if (value != 32'(expected_count(counter_key(make_event(STAT_SET_STREAM, 200, 40))))) fail("untouched counter");
      csr_access(1'b0, REG_UNMAPPED_EVENTS, '0);
      if (last_rdata != 32'(model_unmapped)) fail($sformatf("UNMAPPED_EVENTS %0d, expected %0d", last_rdata, model_unmapped));
    end
  endtask

  task automatic test_read_clear_race();
    stat_event_t target;
    int key;
    longint unsigned cleared_sum;
    longint unsigned accepted_at_request;
    logic [31:0] value;
    target = make_event(STAT_SET_STREAM, 17, 45);
    key = counter_key(target);
    $display("read_clear_race: one counter counts every clock while it is read and cleared");
    build_pool(20, 1'b0);
    event_pool.push_back(make_event(STAT_SET_STREAM, 17, 44));
    cleared_sum = 0;
    watch_key = key;
    select_counter(target);
    for (int round = 0; round < 400; round++) begin
      if (round == 0) begin
        $display("read_clear_race: the counter alone, one increment every clock");
        reporter_mode[0] = MODE_FIXED;
        reporter_fixed[0] = target;
      end else if (round == 200) begin
        $display("read_clear_race: with every other reporter busy");
        reporter_mode[1] = MODE_FIXED;
        reporter_fixed[1] = make_event(STAT_SET_STREAM, 17, 44);
        for (int r = 2; r < NUM_REPORTERS; r++) begin
          reporter_mode[r] = MODE_RANDOM;
          reporter_percent[r] = rand_range(0, 100);
        end
        if (rand_range(0, 1) == 0) begin
          reporter_mode[2] = MODE_FIXED;
          reporter_fixed[2] = target;
        end
      end
      wait_cycles(rand_range(0, 40));
      csr_access(1'b0, REG_COUNTER_READ_CLEAR, '0);
      accepted_at_request = watch_before_accept;
      if (last_error) fail("read-and-clear refused");
      if (cleared_sum + last_rdata > accepted_at_request) begin
        fail($sformatf("cleared %0d, but only %0d of %0d events came before the request", last_rdata,
                       accepted_at_request - cleared_sum, accepted_at_request));
      end
      cleared_sum += last_rdata;
      if (round % 100 == 99) $display("read_clear_race: %0d clears, %0d counted so far", round + 1, cleared_sum);
    end
    stop_reporters();
    read_counter(target, 1'b0, value);
    $display("read_clear_race: cleared %0d, final %0d, events %0d", cleared_sum, value, accepted_for_key[key]);
    if (cleared_sum + value != accepted_for_key[key]) begin
      fail($sformatf("cleared values %0d plus final %0d differ from %0d events", cleared_sum, value,
                     accepted_for_key[key]));
    end
    model_count[key] = value;
    check_all_counters(1'b0);
  endtask

  task automatic test_saturation();
    stat_event_t low;
    stat_event_t high;
    logic [31:0] value;
    low = make_event(STAT_SET_STREAM, 3, 34);
    high = make_event(STAT_SET_STREAM, 3, 35);
    build_pool(0, 1'b0);
    event_pool.push_back(low);
    event_pool.push_back(high);
    $display("saturation: counters preloaded just below 2^32-1");
    preload(low, 32'hFFFF_FFF0, 32'hFFFF_FFFE);
    reporter_mode[0] = MODE_FIXED;
    reporter_fixed[0] = low;
    reporter_mode[1] = MODE_FIXED;
    reporter_fixed[1] = high;
    wait_cycles(100);
    stop_reporters();
    check_all_counters(1'b0);
    read_counter(low, 1'b0, value);
    if (value != 32'hFFFF_FFFF) fail($sformatf("low counter %08h did not saturate", value));
    $display("saturation: read-and-clear of a saturated counter");
    read_counter(high, 1'b1, value);
    if (value != 32'hFFFF_FFFF) fail($sformatf("high counter %08h did not saturate", value));
    model_count[counter_key(high)] = 0;
    read_counter(high, 1'b0, value);
    if (value != 0) fail("cleared counter not zero");
    $display("saturation: channel and port counters");
    build_pool(0, 1'b0);
    event_pool.push_back(make_event(STAT_SET_CHANNEL, 2, 10));
    event_pool.push_back(make_event(STAT_SET_PORT, 0, 21));
    preload(make_event(STAT_SET_CHANNEL, 2, 10), 32'hFFFF_FFFD, 32'h0);
    preload(make_event(STAT_SET_PORT, 0, 20), 32'h0, 32'hFFFF_FFFF);
    for (int r = 0; r < 4; r++) begin
      reporter_mode[r] = MODE_RANDOM;
      reporter_percent[r] = 100;
    end
    wait_cycles(200);
    stop_reporters();
    check_all_counters(1'b0);
  endtask

  task automatic test_unmapped();
    logic [31:0] value;
    $display("unmapped: events that name no counter");
    build_pool(0, 1'b1);
    for (int r = 0; r < NUM_REPORTERS; r++) begin
      reporter_mode[r] = MODE_RANDOM;
      reporter_percent[r] = 60;
    end
    wait_cycles(2000);
    stop_reporters();
    csr_access(1'b0, REG_UNMAPPED_EVENTS, '0);
    if (last_rdata != 32'(model_unmapped)) fail($sformatf("UNMAPPED_EVENTS %0d, expected %0d", last_rdata, model_unmapped));
    check_all_counters(1'b0);
    $display("unmapped: register errors");
    select_counter(make_event(STAT_SET_CHANNEL, 6, 0));
    csr_access(1'b0, REG_COUNTER_READ, '0);
    if (!last_error) fail("read of channel 6 not refused");
    select_counter(make_event(STAT_SET_STREAM, 0, 2));
    csr_access(1'b0, REG_COUNTER_READ_CLEAR, '0);
    if (!last_error) fail("read of stream drop reason 2 not refused");
    select_counter(make_event(STAT_SET_STREAM, 0, 21));
    csr_access(1'b0, REG_COUNTER_READ, '0);
    if (!last_error) fail("read of stream drop reason 21 not refused");
    select_counter(make_event(STAT_SET_STREAM, 255, 23));
    csr_access(1'b0, REG_COUNTER_READ, '0);
    if (!last_error) fail("read of stream drop reason 23 not refused");
    select_counter(make_event(3, 0, 0));
    csr_access(1'b0, REG_COUNTER_READ, '0);
    if (!last_error) fail("read of set 3 not refused");
    csr_access(1'b1, REG_COUNTER_READ, 32'h0);
    if (!last_error) fail("write to COUNTER_READ not refused");
    csr_access(1'b1, REG_UNMAPPED_EVENTS, 32'h0);
    if (!last_error) fail("write to UNMAPPED_EVENTS not refused");
    csr_access(1'b0, 'h004, '0);
    if (!last_error) fail("read of an unmapped offset not refused");
    csr_access(1'b1, 'h3FF, '0);
    if (!last_error) fail("write to an unmapped offset not refused");
    csr_access(1'b1, REG_COUNTER_SELECT, 32'hFFFF_A5C3);
    csr_access(1'b0, REG_COUNTER_SELECT, '0);
    if (last_rdata != 32'h0000_A5C3) fail($sformatf("COUNTER_SELECT reads %08h", last_rdata));
    read_counter(make_event(STAT_SET_PORT, 1, 63), 1'b0, value);
  endtask

  task automatic test_reset_mid();
    int clocks;
    logic [31:0] value;
    $display("reset_mid: reset during traffic and a read-and-clear");
    build_pool(30, 1'b1);
    for (int r = 0; r < NUM_REPORTERS; r++) begin
      reporter_mode[r] = MODE_RANDOM;
      reporter_percent[r] = 80;
    end
    wait_cycles(3000);
    select_counter(event_pool[0]);
    fork
      csr_access(1'b0, REG_COUNTER_READ_CLEAR, '0);
      wait_cycles(2);
    join_any
    disable fork;
    rst_n <= 1'b0;
    csr.req_valid <= 1'b0;
    wait_cycles(4);
    model_count.delete();
    accepted_for_key.delete();
    model_unmapped = 0;
    $display("reset_mid: a register access and events waiting for the first clock after init");
    csr.req_valid <= 1'b1;
    csr.req_write <= 1'b0;
    csr.req_addr <= CSR_ADDR_W'(REG_UNMAPPED_EVENTS);
    reporter_mode[0] = MODE_FIXED;
    reporter_fixed[0] = event_pool[1];
    rst_n <= 1'b1;
    clocks = 0;
    do begin
      @(posedge clk);
      clocks++;
      if (!init_done && csr.req_ready) fail("register port ready during the sweep");
    end while (!csr.req_ready);
    if (!reporters[0].ready || !reporters[0].valid) fail("event not taken in the first clock after init");
    csr.req_valid <= 1'b0;
    $display("reset_mid: init took %0d clocks", clocks);
    if (clocks > INIT_SWEEP_CYCLES) fail($sformatf("init sweep took %0d clocks", clocks));
    do begin
      @(posedge clk);
    end while (!csr.resp_valid);
    if (csr.resp_rdata != 0) fail("UNMAPPED_EVENTS not cleared by reset");
    $display("reset_mid: every counter reads zero, then traffic again");
    stop_reporters();
    check_all_counters(1'b0);
    read_counter(make_event(STAT_SET_STREAM, 254, 47), 1'b0, value);
    if (value != 0) fail("counter not cleared by the sweep");
    for (int r = 0; r < NUM_REPORTERS; r++) begin
      reporter_mode[r] = MODE_RANDOM;
      reporter_percent[r] = 100;
    end
    wait_cycles(3000);
    stop_reporters();
    check_all_counters(1'b1);
  endtask

  task automatic test_launch_range();
    stat_event_t low;
    stat_event_t high;
    int clocks;
    logic [31:0] value;
    $display("launch_range: every stream's launch-range counter beside its neighbours");
    build_pool(0, 1'b0);
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      event_pool.push_back(make_event(STAT_SET_STREAM, stream, DROP_LAUNCH_RANGE));
    end
    for (int stream = 0; stream < NUM_STREAMS; stream += 17) begin
      event_pool.push_back(make_event(STAT_SET_STREAM, stream, DROP_OVERSIZE));
      event_pool.push_back(make_event(STAT_SET_STREAM, stream, STAT_FRAMES_IN));
      event_pool.push_back(make_event(STAT_SET_STREAM, stream, DROP_LATE));
      event_pool.push_back(make_event(STAT_SET_STREAM, stream, 23));
    end
    event_pool.push_back(make_event(STAT_SET_PORT, 1, 63));
    event_pool.push_back(make_event(STAT_SET_PORT, 0, DROP_LAUNCH_RANGE));
    event_pool.push_back(make_event(STAT_SET_PORT, 1, DROP_LAUNCH_RANGE));
    event_pool.push_back(make_event(STAT_SET_CHANNEL, 5, DROP_LAUNCH_RANGE));
    for (int r = 0; r < NUM_REPORTERS; r++) begin
      reporter_mode[r] = MODE_RANDOM;
      reporter_percent[r] = rand_range(40, 100);
    end
    wait_cycles(20000);
    stop_reporters();
    check_all_counters(1'b1);
    csr_access(1'b0, REG_UNMAPPED_EVENTS, '0);
    if (last_rdata != 32'(model_unmapped)) fail($sformatf("UNMAPPED_EVENTS %0d, expected %0d", last_rdata, model_unmapped));
    $display("launch_range: %0d events named no counter", model_unmapped);

    $display("launch_range: the last two counters of the RAM saturate");
    low  = make_event(STAT_SET_STREAM, 254, DROP_LAUNCH_RANGE);
    high = make_event(STAT_SET_STREAM, 255, DROP_LAUNCH_RANGE);
    build_pool(0, 1'b0);
    event_pool.push_back(low);
    event_pool.push_back(high);
    event_pool.push_back(make_event(STAT_SET_PORT, 1, 63));
    preload(low, 32'hFFFF_FFF8, 32'hFFFF_FFFC);
    reporter_mode[0] = MODE_FIXED;
    reporter_fixed[0] = low;
    reporter_mode[1] = MODE_FIXED;
    reporter_fixed[1] = high;
    reporter_mode[2] = MODE_FIXED;
    reporter_fixed[2] = make_event(STAT_SET_PORT, 1, 63);
    wait_cycles(100);
    stop_reporters();
    check_all_counters(1'b0);
    read_counter(high, 1'b0, value);
    if (value != 32'hFFFF_FFFF) fail($sformatf("stream 255 launch-range counter %08h did not saturate", value));

    $display("launch_range: the init sweep clears the last word");
    rst_n <= 1'b0;
    wait_cycles(4);
    model_count.delete();
    accepted_for_key.delete();
    model_unmapped = 0;
    rst_n <= 1'b1;
    clocks = 0;
    do begin
      @(posedge clk);
      clocks++;
    end while (!init_done);
    $display("launch_range: init took %0d clocks", clocks);
    if (clocks != SWEEP_CLOCKS) fail($sformatf("init sweep took %0d clocks, expected %0d", clocks, SWEEP_CLOCKS));
    while (!operational) @(posedge clk);
    check_all_counters(1'b0);
  endtask

  task automatic test_random();
    logic [31:0] value;
    $display("random: traffic with register reads and clears in flight");
    build_pool(50, 1'b1);
    for (int round = 0; round < 30; round++) begin
      for (int r = 0; r < NUM_REPORTERS; r++) begin
        reporter_mode[r] = rand_range(0, 4) == 0 ? MODE_IDLE : MODE_RANDOM;
        reporter_percent[r] = rand_range(0, 100);
      end
      repeat (rand_range(5, 30)) begin
        stat_event_t selection;
        int key;
        longint unsigned expected_before;
        selection = event_pool[rand_range(0, event_pool.size() - 1)];
        key = counter_key(selection);
        if (key < 0) continue;
        read_counter(selection, 1'b0, value);
        expected_before = expected_count(key);
        if (longint'(value) > expected_before) fail($sformatf("counter read %0d above the %0d events so far", value, expected_before));
      end
      stop_reporters();
      check_all_counters(1'b1);
    end
  endtask

  initial begin
    int seed;
    error_count = 0;
    cycle = 0;
    max_gap = 3;
    model_unmapped = 0;
    accepted_total = 0;
    watch_key = -1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(rand32());
    $display("tb_stats: test %s seed %0d", test_name, seed);
    for (int r = 0; r < NUM_REPORTERS; r++) begin
      reporter_mode[r] = MODE_IDLE;
      reporter_percent[r] = 0;
    end
    rst_n = 1'b0;
    others_ready = 1'b1;
    csr.req_valid = 1'b0;
    csr.req_write = 1'b0;
    csr.req_addr = '0;
    csr.req_wdata = '0;
    wait_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!operational) @(posedge clk);
    case (test_name)
      "traffic": test_traffic();
      "read_clear_race": test_read_clear_race();
      "saturation": test_saturation();
      "unmapped": test_unmapped();
      "reset_mid": test_reset_mid();
      "launch_range": test_launch_range();
      "random": test_random();
      default: $fatal(1, "ERROR unknown test %s", test_name);
    endcase
    wait_cycles(20);
    $display("tb_stats: %0d events accepted, %0d cycles", accepted_total, cycle);
    if (error_count != 0) begin
      $fatal(1, "ERROR test %s failed with %0d errors", test_name, error_count);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
