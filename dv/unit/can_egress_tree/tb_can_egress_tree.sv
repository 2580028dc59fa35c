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

  // Release the reset at a clock edge, as a testbench driving it from that edge does
  // The registers still see the reset in that clock, while the checkers' disable already ends.
  task automatic do_reset_at_edge(input int clocks);
    rst_n <= 1'b0;
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
    #1;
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

  // Reset at clock edges between bursts of random takes and releases
  task automatic test_free_reset();
    for (int round = 0; round < 40; round++) begin
      free_reset_model();
      repeat ($urandom_range(5, 400)) begin
        int release_index;
        bit release_valid;
        release_index = free_pick_used();
        release_valid = release_index >= 0 && $urandom_range(99) < 40;
        free_clock(free_valid && $urandom_range(99) < 70, release_valid, release_valid ? release_index : 0);
      end
      free_idle();
      do_reset_at_edge($urandom_range(1, 3));
    end
    free_reset_model();
    repeat (8) free_clock(1'b0, 1'b0, 0);
    $display("free_reset: %0d offers checked, %0d takes, %0d releases over 40 resets", free_offers,
             free_takes, free_releases);
    if (free_takes < 2000) begin
      fail("free_reset: too few takes");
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

  // Key table

  logic keys_lookup_valid;
  logic [KEY_W-1:0] keys_lookup_key;
  logic keys_result_valid;
  logic keys_result_hit;
  logic [INDEX_W-1:0] keys_result_index;
  logic keys_insert_valid;
  logic [KEY_W-1:0] keys_insert_key;
  logic keys_insert_ready;
  logic [INDEX_W-1:0] keys_insert_index;
  logic keys_remove_valid;
  logic [INDEX_W-1:0] keys_remove_index;
  logic [COUNT_W-1:0] keys_count;

  kgw_can_egress_keys #(
      .KEYS(ENTRIES)
  ) u_keys (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_valid(keys_lookup_valid),
      .lookup_key(keys_lookup_key),
      .result_valid(keys_result_valid),
      .result_hit(keys_result_hit),
      .result_index(keys_result_index),
      .insert_valid(keys_insert_valid),
      .insert_key(keys_insert_key),
      .insert_ready(keys_insert_ready),
      .insert_index(keys_insert_index),
      .remove_valid(keys_remove_valid),
      .remove_index(keys_remove_index),
      .key_count(keys_count)
  );

  // Key table model, with the answers still in the two-clock pipeline
  typedef struct {
    bit valid;
    bit hit;
    int index;
    logic [KEY_W-1:0] key;
  } keys_answer_t;

  bit keys_valid[ENTRIES];
  logic [KEY_W-1:0] keys_key[ENTRIES];
  keys_answer_t keys_pipe[2];
  logic [KEY_W-1:0] keys_pool[$];
  logic [KEY_W-1:0] keys_last_inserted;
  logic [KEY_W-1:0] keys_last_removed;
  bit keys_inserted_before;
  bit keys_removed_before;
  int keys_lookups;
  int keys_hits;
  int keys_after_insert;
  int keys_after_remove;
  int keys_inserts;
  int keys_removes;
  int keys_full_clocks;

  function automatic int keys_count_model();
    int count;
    count = 0;
    foreach (keys_valid[index]) begin
      count += int'(keys_valid[index]);
    end
    return count;
  endfunction

  function automatic int keys_find(input logic [KEY_W-1:0] key);
    foreach (keys_valid[index]) begin
      if (keys_valid[index] && keys_key[index] == key) begin
        return index;
      end
    end
    return -1;
  endfunction

  task automatic keys_reset_model();
    foreach (keys_valid[index]) begin
      keys_valid[index] = 1'b0;
    end
    keys_pipe[0].valid = 1'b0;
    keys_pipe[1].valid = 1'b0;
    keys_inserted_before = 1'b0;
    keys_removed_before = 1'b0;
  endtask

  // Make a pool of distinct keys, base and extended
  task automatic keys_make_pool(input int size);
    logic [KEY_W-1:0] key;
    bit seen[logic [KEY_W-1:0]];
    keys_pool.delete();
    while (keys_pool.size() < size) begin
      if ($urandom_range(3) == 0) begin
        key = id_key(CAN_ID_W'($urandom), 1'b0);
      end else begin
        key = id_key(CAN_ID_W'($urandom), 1'b1);
      end
      if (!seen.exists(key)) begin
        seen[key] = 1'b1;
        keys_pool.push_back(key);
      end
    end
  endtask

  function automatic logic [KEY_W-1:0] keys_absent_key();
    logic [KEY_W-1:0] key;
    do begin
      key = keys_pool[$urandom_range(keys_pool.size() - 1)];
    end while (keys_find(key) >= 0);
    return key;
  endfunction

  // Check this clock's outputs, drive the inputs and move the model on
  task automatic keys_clock(input bit insert, input logic [KEY_W-1:0] insert_key, input bit remove,
                            input int remove_index, input bit lookup,
                            input logic [KEY_W-1:0] lookup_key);
    keys_answer_t answer;
    int inserted_index;

    if (keys_result_valid != keys_pipe[1].valid) begin
      fail($sformatf("keys: result_valid %0b, expected %0b", keys_result_valid, keys_pipe[1].valid));
    end else if (keys_pipe[1].valid) begin
      if (keys_result_hit != keys_pipe[1].hit
          || (keys_pipe[1].hit && int'(keys_result_index) != keys_pipe[1].index)) begin
        fail($sformatf("keys: lookup of %h answered hit %0b index %0d, expected hit %0b index %0d",
                       keys_pipe[1].key, keys_result_hit, keys_result_index, keys_pipe[1].hit,
                       keys_pipe[1].index));
      end
    end
    if (int'(keys_count) != keys_count_model()) begin
      fail($sformatf("keys: key_count %0d, model %0d", keys_count, keys_count_model()));
    end
    if (keys_count_model() == ENTRIES) begin
      keys_full_clocks++;
      if (keys_insert_ready) begin
        fail("keys: insert_ready with every entry valid");
      end
    end

    // Answer a lookup from the model before this clock's changes
    answer.valid = lookup;
    answer.key = lookup_key;
    answer.index = keys_find(lookup_key);
    answer.hit = answer.index >= 0;
    if (lookup) begin
      keys_lookups++;
      keys_hits += int'(answer.hit);
      keys_after_insert += int'(keys_inserted_before && lookup_key == keys_last_inserted);
      keys_after_remove += int'(keys_removed_before && lookup_key == keys_last_removed);
    end
    keys_pipe[1] = keys_pipe[0];
    keys_pipe[0] = answer;

    keys_insert_valid = insert;
    keys_insert_key = insert_key;
    keys_remove_valid = remove;
    keys_remove_index = INDEX_W'(remove_index);
    keys_lookup_valid = lookup;
    keys_lookup_key = lookup_key;
    inserted_index = int'(keys_insert_index);

    keys_removed_before = remove;
    if (remove) begin
      keys_last_removed = keys_key[remove_index];
      keys_valid[remove_index] = 1'b0;
      keys_removes++;
    end
    keys_inserted_before = insert;
    if (insert) begin
      keys_valid[inserted_index] = 1'b1;
      keys_key[inserted_index] = insert_key;
      keys_last_inserted = insert_key;
      keys_inserts++;
    end
    step();
  endtask

  function automatic int keys_pick_valid();
    int picked;
    int seen;
    seen = 0;
    picked = -1;
    foreach (keys_valid[index]) begin
      if (keys_valid[index]) begin
        seen++;
        if ($urandom_range(seen - 1) == 0) begin
          picked = index;
        end
      end
    end
    return picked;
  endfunction

  task automatic keys_idle();
    keys_lookup_valid = 1'b0;
    keys_lookup_key = '0;
    keys_insert_valid = 1'b0;
    keys_insert_key = '0;
    keys_remove_valid = 1'b0;
    keys_remove_index = '0;
  endtask

  // Choose a lookup key, often the key of the insert or remove of the clock before
  function automatic logic [KEY_W-1:0] keys_lookup_choice();
    int choice;
    int index;
    choice = $urandom_range(9);
    if (choice < 3 && keys_inserted_before) begin
      return keys_last_inserted;
    end else if (choice < 5 && keys_removed_before) begin
      return keys_last_removed;
    end else if (choice < 8) begin
      index = keys_pick_valid();
      if (index >= 0) begin
        return keys_key[index];
      end
    end
    return keys_pool[$urandom_range(keys_pool.size() - 1)];
  endfunction

  // Random inserts, removes and lookups back to back in filling, draining and balanced phases
  task automatic test_keys_random();
    int insert_percent;
    int remove_percent;
    keys_reset_model();
    keys_make_pool(600);
    for (int clock = 0; clock < 30000; clock++) begin
      bit insert;
      bit remove;
      int remove_index;
      case ((clock / 2000) % 3)
        0: begin
          insert_percent = 95;
          remove_percent = 15;
        end
        1: begin
          insert_percent = 20;
          remove_percent = 70;
        end
        default: begin
          insert_percent = 60;
          remove_percent = 30;
        end
      endcase
      insert = keys_insert_ready && $urandom_range(99) < insert_percent;
      remove_index = keys_pick_valid();
      remove = remove_index >= 0 && $urandom_range(99) < remove_percent;
      keys_clock(insert, insert ? keys_absent_key() : '0, remove, remove ? remove_index : 0,
                 $urandom_range(9) < 8, keys_lookup_choice());
    end
    keys_idle();
    repeat (3) keys_clock(1'b0, '0, 1'b0, 0, 1'b0, '0);
    $display("keys_random: %0d lookups, %0d hits, %0d after an insert of the key, %0d after a remove",
             keys_lookups, keys_hits, keys_after_insert, keys_after_remove);
    $display("keys_random: %0d inserts, %0d removes, %0d clocks full", keys_inserts, keys_removes,
             keys_full_clocks);
    if (keys_full_clocks < 100 || keys_after_insert < 500 || keys_after_remove < 500) begin
      fail("keys_random: too few full clocks or lookups after a change");
    end
  endtask

  // Fill the table, look up every key, then empty it
  task automatic test_keys_full();
    int order[$];
    keys_reset_model();
    keys_make_pool(ENTRIES + 16);
    for (int position = 0; position < ENTRIES; position++) begin
      while (!keys_insert_ready) begin
        keys_clock(1'b0, '0, 1'b0, 0, 1'b0, '0);
      end
      keys_clock(1'b1, keys_pool[position], 1'b0, 0, 1'b1, keys_pool[position]);
      keys_clock(1'b0, '0, 1'b0, 0, 1'b1, keys_pool[position]);
    end
    for (int position = 0; position < ENTRIES + 16; position++) begin
      keys_clock(1'b0, '0, 1'b0, 0, 1'b1, keys_pool[position]);
    end
    repeat (4) keys_clock(1'b0, '0, 1'b0, 0, 1'b0, '0);
    if (keys_insert_ready || keys_count != COUNT_W'(ENTRIES)) begin
      fail($sformatf("keys_full: insert_ready %0b and key_count %0d when full", keys_insert_ready,
                     keys_count));
    end

    // Remove in random order, looking each key up in the clock of its remove and the one after
    for (int index = 0; index < ENTRIES; index++) begin
      order.push_back(index);
    end
    order.shuffle();
    foreach (order[position]) begin
      logic [KEY_W-1:0] key;
      key = keys_key[order[position]];
      keys_clock(1'b0, '0, 1'b1, order[position], 1'b1, key);
      keys_clock(1'b0, '0, 1'b0, 0, 1'b1, key);
    end
    repeat (4) keys_clock(1'b0, '0, 1'b0, 0, 1'b0, '0);
    if (keys_count != '0) begin
      fail($sformatf("keys_full: key_count %0d when empty", keys_count));
    end
    $display("keys_full: %0d lookups, %0d hits, %0d inserts, %0d removes", keys_lookups, keys_hits,
             keys_inserts, keys_removes);
  endtask

  // Small key table, whose finder works in groups of four

  localparam int SMALL_KEYS = 8;
  localparam int SMALL_W = $clog2(SMALL_KEYS);

  logic small_lookup_valid;
  logic [KEY_W-1:0] small_lookup_key;
  logic small_result_valid;
  logic small_result_hit;
  logic [SMALL_W-1:0] small_result_index;
  logic small_insert_valid;
  logic [KEY_W-1:0] small_insert_key;
  logic small_insert_ready;
  logic [SMALL_W-1:0] small_insert_index;
  logic small_remove_valid;
  logic [SMALL_W-1:0] small_remove_index;
  logic [SMALL_W:0] small_count;

  kgw_can_egress_keys #(
      .KEYS(SMALL_KEYS)
  ) u_keys_small (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_valid(small_lookup_valid),
      .lookup_key(small_lookup_key),
      .result_valid(small_result_valid),
      .result_hit(small_result_hit),
      .result_index(small_result_index),
      .insert_valid(small_insert_valid),
      .insert_key(small_insert_key),
      .insert_ready(small_insert_ready),
      .insert_index(small_insert_index),
      .remove_valid(small_remove_valid),
      .remove_index(small_remove_index),
      .key_count(small_count)
  );

  task automatic small_idle();
    small_lookup_valid = 1'b0;
    small_lookup_key = '0;
    small_insert_valid = 1'b0;
    small_insert_key = '0;
    small_remove_valid = 1'b0;
    small_remove_index = '0;
  endtask

  // Fill and empty the small table at random, with a lookup in every clock
  task automatic test_keys_small();
    bit valid[SMALL_KEYS];
    logic [KEY_W-1:0] key[SMALL_KEYS];
    logic [KEY_W-1:0] pool[12];
    keys_answer_t pipe[2];
    int lookups;
    int hits;
    int inserts;
    int full_clocks;
    lookups = 0;
    hits = 0;
    inserts = 0;
    full_clocks = 0;
    foreach (valid[index]) begin
      valid[index] = 1'b0;
    end
    foreach (pool[index]) begin
      pool[index] = id_key(CAN_ID_W'(index * 3), 1'b0);
    end
    pipe[0].valid = 1'b0;
    pipe[1].valid = 1'b0;
    for (int clock = 0; clock < 20000; clock++) begin
      keys_answer_t answer;
      int count;
      int remove_index;
      int insert_choice;

      // Check the answer of two clocks before and the count
      if (small_result_valid != pipe[1].valid
          || pipe[1].valid && (small_result_hit != pipe[1].hit
                               || pipe[1].hit && int'(small_result_index) != pipe[1].index)) begin
        fail($sformatf("keys_small: result valid %0b hit %0b index %0d, expected valid %0b hit %0b index %0d",
                       small_result_valid, small_result_hit, small_result_index, pipe[1].valid,
                       pipe[1].hit, pipe[1].index));
      end
      count = 0;
      foreach (valid[index]) begin
        count += int'(valid[index]);
      end
      if (int'(small_count) != count || (count == SMALL_KEYS && small_insert_ready)) begin
        fail($sformatf("keys_small: key_count %0d insert_ready %0b, model %0d keys", small_count,
                       small_insert_ready, count));
      end
      full_clocks += int'(count == SMALL_KEYS);

      // Look up a key of the pool against the table before this clock's changes
      answer.valid = 1'b1;
      answer.key = pool[$urandom_range(11)];
      answer.hit = 1'b0;
      answer.index = 0;
      foreach (valid[index]) begin
        if (valid[index] && key[index] == answer.key) begin
          answer.hit = 1'b1;
          answer.index = index;
        end
      end
      lookups++;
      hits += int'(answer.hit);
      pipe[1] = pipe[0];
      pipe[0] = answer;
      small_lookup_valid = 1'b1;
      small_lookup_key = answer.key;

      // Remove an entry and insert an absent key, more of one or the other by phase
      remove_index = $urandom_range(SMALL_KEYS - 1);
      small_remove_valid = valid[remove_index] && $urandom_range(99) < ((clock / 500) % 2 == 0 ? 20 : 70);
      small_remove_index = SMALL_W'(remove_index);
      insert_choice = $urandom_range(11);
      small_insert_valid = small_insert_ready && $urandom_range(99) < ((clock / 500) % 2 == 0 ? 80 : 30);
      foreach (valid[index]) begin
        if (valid[index] && key[index] == pool[insert_choice]) begin
          small_insert_valid = 1'b0;
        end
      end
      small_insert_key = pool[insert_choice];
      if (small_remove_valid) begin
        valid[remove_index] = 1'b0;
      end
      if (small_insert_valid) begin
        valid[small_insert_index] = 1'b1;
        key[small_insert_index] = small_insert_key;
        inserts++;
      end
      step();
    end
    small_idle();
    $display("keys_small: %0d lookups, %0d hits, %0d inserts, %0d clocks full", lookups, hits, inserts,
             full_clocks);
    if (full_clocks < 100 || hits < 2000) begin
      fail("keys_small: too few full clocks or hits");
    end
  endtask

  // Winner tree

  localparam int LEAF_W = $clog2(ENTRIES);
  localparam int WALK_CLOCKS = LEAF_W + 1;
  localparam time_t HALF_RANGE = time_t'(1) << (TIME_W - 1);

  logic tree_update_valid;
  logic tree_update_ready;
  logic [LEAF_W-1:0] tree_update_leaf;
  logic tree_update_active;
  time_t tree_update_value;
  logic tree_root_valid;
  logic [LEAF_W-1:0] tree_root_leaf;
  time_t tree_root_value;
  logic tree_root_take;

  kgw_can_egress_tree #(
      .LEAVES(ENTRIES)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .update_valid(tree_update_valid),
      .update_ready(tree_update_ready),
      .update_leaf(tree_update_leaf),
      .update_active(tree_update_active),
      .update_value(tree_update_value),
      .root_valid(tree_root_valid),
      .root_leaf(tree_root_leaf),
      .root_value(tree_root_value),
      .root_take(tree_root_take)
  );

  // Tree model
  bit tree_active[ENTRIES];
  time_t tree_value[ENTRIES];
  bit tree_taken;
  int tree_taken_leaf;
  int tree_updates;
  int tree_roots_checked;
  int tree_ties_checked;
  int tree_takes;
  int tree_most_active;

  task automatic tree_idle();
    tree_update_valid = 1'b0;
    tree_update_leaf = '0;
    tree_update_active = 1'b0;
    tree_update_value = '0;
    tree_root_take = 1'b0;
  endtask

  task automatic tree_reset_model();
    foreach (tree_active[leaf]) begin
      tree_active[leaf] = 1'b0;
      tree_value[leaf] = '0;
    end
    tree_taken = 1'b0;
  endtask

  // Fill the heap RAMs with words that name a leaf inside each node's own subtree or any leaf
  // The active bits of the leaves and the subtree test must keep such words from counting, as
  // after a power-up, since the tree does not sweep its RAMs.
  task automatic tree_poison_ram();
    for (int leaf = 0; leaf < ENTRIES; leaf++) begin
      logic [63:0] word;
      word = 64'($urandom);
      if (leaf < 128) begin
        u_tree.u_leaf_ram.g_macros.g_row[0].g_col[0].g_128x64.u_macro.mem[leaf] = word;
      end else begin
        u_tree.u_leaf_ram.g_macros.g_row[1].g_col[0].g_128x64.u_macro.mem[leaf % 128] = word;
      end
    end
    for (int node = 1; node < ENTRIES; node++) begin
      int depth;
      int first;
      logic [LEAF_W-1:0] leaf;
      logic [63:0] word;
      depth = $clog2(node + 1) - 1;
      first = (node << (LEAF_W - depth)) - ENTRIES;
      if ($urandom_range(1) == 0) begin
        leaf = LEAF_W'(first + $urandom_range((1 << (LEAF_W - depth)) - 1));
      end else begin
        leaf = LEAF_W'($urandom);
      end
      word = 64'({time_t'($urandom), leaf});
      if (node < ENTRIES / 2) begin
        u_tree.u_upper_ram.g_macros.g_row[0].g_col[0].g_128x64.u_macro.mem[node] = word;
      end else begin
        u_tree.u_bottom_ram.g_macros.g_row[0].g_col[0].g_128x64.u_macro.mem[node - ENTRIES / 2] = word;
      end
    end
  endtask

  function automatic int tree_expected_leaf();
    int best;
    best = -1;
    foreach (tree_active[leaf]) begin
      if (tree_active[leaf] && (best < 0 || !time_reached(tree_value[leaf], tree_value[best]))) begin
        best = leaf;
      end
    end
    return best;
  endfunction

  // Compare the settled root with the model
  task automatic tree_check_root(input string where);
    int expected;
    int active;
    expected = tree_expected_leaf();
    active = 0;
    foreach (tree_active[leaf]) begin
      active += int'(tree_active[leaf]);
    end
    if (active > tree_most_active) begin
      tree_most_active = active;
    end
    if (!tree_update_ready) begin
      fail($sformatf("%s: tree not settled", where));
    end else if (tree_root_valid != (expected >= 0 && !tree_taken)) begin
      fail($sformatf("%s: root_valid %0b with %0d leaves active, taken %0b", where, tree_root_valid,
                     active, tree_taken));
    end else if (tree_root_valid) begin
      if (int'(tree_root_leaf) != expected || tree_root_value != tree_value[expected]) begin
        fail($sformatf("%s: root leaf %0d value %h, expected leaf %0d value %h", where, tree_root_leaf,
                       tree_root_value, expected, tree_value[expected]));
      end
      tree_roots_checked++;
      foreach (tree_active[leaf]) begin
        if (tree_active[leaf] && leaf != expected && tree_value[leaf] == tree_value[expected]) begin
          tree_ties_checked++;
          break;
        end
      end
    end
  endtask

  // Present one update in this clock, wait for the walk and check the root in the clock it settles
  task automatic tree_update(input int leaf, input bit active, input time_t value, input bit take);
    int clocks;
    if (!tree_update_ready) begin
      fail("tree: update presented while not settled");
    end
    tree_update_valid = 1'b1;
    tree_update_leaf = LEAF_W'(leaf);
    tree_update_active = active;
    tree_update_value = value;
    tree_root_take = take;
    if (take) begin
      tree_taken = 1'b1;
      tree_taken_leaf = int'(tree_root_leaf);
      tree_takes++;
    end
    step();
    tree_update_valid = 1'b0;
    tree_root_take = 1'b0;
    tree_active[leaf] = active;
    tree_value[leaf] = value;
    tree_updates++;
    clocks = 1;
    while (!tree_update_ready) begin
      if (tree_root_valid) begin
        fail("tree: root_valid during a walk");
      end
      step();
      clocks++;
    end
    if (clocks != WALK_CLOCKS) begin
      fail($sformatf("tree: walk took %0d clocks, expected %0d", clocks, WALK_CLOCKS));
    end
    if (tree_taken && leaf == tree_taken_leaf) begin
      tree_taken = 1'b0;
    end
    tree_check_root($sformatf("tree: update %0d of leaf %0d", tree_updates, leaf));
  endtask

  function automatic int tree_pick(input bit active);
    int picked;
    int seen;
    seen = 0;
    picked = -1;
    foreach (tree_active[leaf]) begin
      if (tree_active[leaf] == active) begin
        seen++;
        if ($urandom_range(seen - 1) == 0) begin
          picked = leaf;
        end
      end
    end
    return picked;
  endfunction

  // Draw a value in the window that starts at base, often one already held to make ties
  function automatic time_t tree_draw(input time_t base, input time_t span);
    int leaf;
    if ($urandom_range(4) == 0) begin
      leaf = tree_pick(1'b1);
      if (leaf >= 0) begin
        return tree_value[leaf];
      end
    end
    return base + time_t'($urandom_range(int'(span - 1)));
  endfunction

  // Set, change and remove leaves at random
  task automatic tree_random_updates(input int count, input time_t base, input time_t span,
                                     input int target);
    for (int update = 0; update < count; update++) begin
      int active;
      int leaf;
      active = 0;
      foreach (tree_active[index]) begin
        active += int'(tree_active[index]);
      end
      if (active > 0 && $urandom_range(ENTRIES - 1) < active * 128 / target) begin
        leaf = tree_pick(1'b1);
        if ($urandom_range(1) == 0) begin
          tree_update(leaf, 1'b0, time_t'($urandom), 1'b0);
        end else begin
          tree_update(leaf, 1'b1, tree_draw(base, span), 1'b0);
        end
      end else begin
        leaf = active < ENTRIES ? tree_pick(1'b0) : tree_pick(1'b1);
        tree_update(leaf, 1'b1, tree_draw(base, span), 1'b0);
      end
    end
  endtask

  // Remove every active leaf
  task automatic tree_clear();
    foreach (tree_active[leaf]) begin
      if (tree_active[leaf]) begin
        tree_update(leaf, 1'b0, time_t'($urandom), 1'b0);
      end
    end
  endtask

  task automatic tree_start();
    tree_reset_model();
    tree_poison_ram();
    tree_check_root("tree: after reset");
  endtask

  task automatic tree_report(input string name);
    $display("%s: %0d updates, %0d roots checked, %0d with a tie, %0d takes, at most %0d leaves active",
             name, tree_updates, tree_roots_checked, tree_ties_checked, tree_takes, tree_most_active);
  endtask

  // Random updates over narrow and wide value ranges, small and large leaf counts
  task automatic test_tree_random();
    tree_start();
    tree_random_updates(1500, time_t'($urandom), 32'd64, 24);
    tree_clear();
    tree_random_updates(1500, time_t'($urandom), 32'd1000000, 200);
    tree_clear();
    tree_random_updates(1500, time_t'($urandom), HALF_RANGE, 100);
    tree_report("tree_random");
    if (tree_ties_checked < 100 || tree_most_active < 200) begin
      fail("tree_random: too few ties or active leaves");
    end
  endtask

  // Random updates on the RAM as it powers up, unknown in four-state simulation
  task automatic test_tree_power_up();
    tree_reset_model();
    tree_check_root("tree: after reset");
    tree_random_updates(1500, time_t'($urandom), 32'd100000, 30);
    tree_report("tree_power_up");
  endtask

  // Tie sibling leaves and the leaves of two blocks on three values, so that every level sees ties
  task automatic test_tree_ties();
    time_t base;
    int blocks[2];
    int sibling_ties;
    tree_start();
    sibling_ties = 0;
    for (int update = 0; update < 3000; update++) begin
      int leaf;

      // Start again on two new blocks of eight leaves now and then
      if (update % 150 == 0) begin
        tree_clear();
        base = time_t'($urandom);
        blocks[0] = $urandom_range(ENTRIES / 8 - 1);
        blocks[1] = $urandom_range(ENTRIES / 8 - 1);
      end

      leaf = blocks[$urandom_range(1)] * 8 + $urandom_range(7);
      if (tree_active[leaf] && $urandom_range(3) == 0) begin
        tree_update(leaf, 1'b0, time_t'($urandom), 1'b0);
      end else begin
        tree_update(leaf, 1'b1, base + time_t'($urandom_range(2)), 1'b0);
      end
      leaf = tree_expected_leaf();
      if (leaf >= 0 && tree_active[leaf ^ 1] && tree_value[leaf ^ 1] == tree_value[leaf]) begin
        sibling_ties++;
      end
    end
    tree_report("tree_ties");
    $display("tree_ties: %0d roots tied with their sibling leaf", sibling_ties);
    if (sibling_ties < 250) begin
      fail("tree_ties: too few roots tied with their sibling leaf");
    end
  endtask

  // Every leaf active, values changed in place, then every leaf removed
  task automatic test_tree_full();
    int order[$];
    time_t base;
    tree_start();
    base = time_t'($urandom);
    for (int leaf = 0; leaf < ENTRIES; leaf++) begin
      order.push_back(leaf);
    end
    order.shuffle();
    foreach (order[position]) begin
      tree_update(order[position], 1'b1, tree_draw(base, 32'd5000), 1'b0);
    end
    for (int update = 0; update < 1000; update++) begin
      tree_update($urandom_range(ENTRIES - 1), 1'b1, tree_draw(base, 32'd5000), 1'b0);
    end
    order.shuffle();
    foreach (order[position]) begin
      tree_update(order[position], 1'b0, time_t'($urandom), 1'b0);
    end
    tree_report("tree_full");
    if (tree_most_active != ENTRIES) begin
      fail("tree_full: not every leaf was active");
    end
  endtask

  // Move a window of half the time range across the wrap of the count
  task automatic test_tree_wrap();
    time_t base;
    tree_start();
    base = 32'hc000_0000 + time_t'($urandom_range(32'h0fff_ffff));
    for (int round = 0; round < 24; round++) begin

      // Refresh or remove the leaves that the next window leaves behind
      foreach (tree_active[leaf]) begin
        if (tree_active[leaf] && tree_value[leaf] - base < 32'h1000_0000) begin
          if ($urandom_range(1) == 0) begin
            tree_update(leaf, 1'b0, time_t'($urandom), 1'b0);
          end else begin
            tree_update(leaf, 1'b1, base + 32'h1000_0000 + time_t'($urandom_range(32'h6fff_ffff)),
                        1'b0);
          end
        end
      end
      base += 32'h1000_0000;
      tree_random_updates(150, base, HALF_RANGE, 120);
    end
    tree_report("tree_wrap");
  endtask

  // Take the root and update its leaf as a refill does, with a give-back between at times
  task automatic test_tree_refill();
    time_t base;
    time_t launch;
    int leaf;
    int delay;
    int clocks;
    int other;
    int latency[2];
    tree_start();
    base = time_t'($urandom);
    latency[0] = -1;
    latency[1] = -1;
    for (int key = 0; key < 200; key++) begin
      tree_update($urandom_range(ENTRIES - 1), 1'b1, base + time_t'($urandom_range(20000)), 1'b0);
    end
    for (int refill = 0; refill < 1500; refill++) begin
      if (!tree_root_valid) begin
        tree_random_updates(20, base, 32'd20000, 150);
        continue;
      end
      leaf = int'(tree_root_leaf);
      launch = tree_root_value + time_t'($urandom_range(3000));
      delay = $urandom_range(3);

      // Take with the update in the same clock, or wait a few clocks first
      if (delay == 0) begin
        tree_update(leaf, $urandom_range(4) != 0, launch, 1'b1);
        clocks = WALK_CLOCKS;
      end else begin
        tree_root_take = 1'b1;
        tree_taken = 1'b1;
        tree_taken_leaf = leaf;
        tree_takes++;
        step();
        tree_root_take = 1'b0;
        clocks = 1;

        // Give back to another key first at times, as an exchange does
        if (delay == 3) begin
          other = $urandom_range(ENTRIES - 1);
          if (other != leaf) begin
            tree_update(other, 1'b1, base + time_t'($urandom_range(20000)), 1'b0);
            clocks += WALK_CLOCKS;
          end
        end
        repeat (delay - 1) begin
          if (tree_root_valid) begin
            fail("tree_refill: root valid after a take");
          end
          step();
          clocks++;
        end
        tree_update(leaf, $urandom_range(4) != 0, launch, 1'b0);
        clocks += WALK_CLOCKS;
      end

      // Note the clocks from the take to the next root when the update came at once
      if (tree_root_valid && delay < 2) begin
        if (latency[delay] >= 0 && latency[delay] != clocks) begin
          fail($sformatf("tree_refill: root valid %0d clocks after the take, before %0d", clocks,
                         latency[delay]));
        end
        latency[delay] = clocks;
      end
      base = tree_root_valid ? tree_root_value : base;
    end
    tree_report("tree_refill");
    $display("tree_refill: root valid %0d clocks after a take with its update, %0d with the update a clock later",
             latency[0], latency[1]);
    if (tree_takes < 1000 || latency[0] != WALK_CLOCKS || latency[1] != WALK_CLOCKS + 1) begin
      fail("tree_refill: too few takes or a root too late");
    end
  endtask

  // Reset in the middle of walks, then go on
  task automatic test_tree_reset();
    time_t base;
    tree_start();
    base = time_t'($urandom);
    for (int round = 0; round < 40; round++) begin
      tree_random_updates(int'($urandom_range(5, 80)), base, 32'd100000, 100);
      tree_update_valid = 1'b1;
      tree_update_leaf = LEAF_W'($urandom);
      tree_update_active = 1'b1;
      tree_update_value = base;
      tree_root_take = tree_root_valid && $urandom_range(1) == 0;
      step();
      tree_idle();
      repeat ($urandom_range(WALK_CLOCKS - 2)) step();
      do_reset($urandom_range(1, 2));
      tree_reset_model();
      if (!tree_update_ready || tree_root_valid) begin
        fail($sformatf("tree_reset: update_ready %0b root_valid %0b after reset", tree_update_ready,
                       tree_root_valid));
      end
      tree_check_root("tree_reset: after reset");
    end
    tree_report("tree_reset");
  endtask

  // Main

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    free_idle();
    keys_idle();
    small_idle();
    tree_idle();
    free_offers = 0;
    free_takes = 0;
    free_releases = 0;
    free_full_clocks = 0;
    keys_lookups = 0;
    keys_hits = 0;
    keys_after_insert = 0;
    keys_after_remove = 0;
    keys_inserts = 0;
    keys_removes = 0;
    keys_full_clocks = 0;
    tree_updates = 0;
    tree_roots_checked = 0;
    tree_ties_checked = 0;
    tree_takes = 0;
    tree_most_active = 0;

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
      "free_reset": test_free_reset();
      "keys_random": test_keys_random();
      "keys_full": test_keys_full();
      "keys_small": test_keys_small();
      "tree_random": test_tree_random();
      "tree_full": test_tree_full();
      "tree_wrap": test_tree_wrap();
      "tree_refill": test_tree_refill();
      "tree_reset": test_tree_reset();
      "tree_power_up": test_tree_power_up();
      "tree_ties": test_tree_ties();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase

    free_idle();
    keys_idle();
    small_idle();
    tree_idle();
    repeat (4) step();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d errors, TEST FAILED", errors);
    end
    $finish;
  end

endmodule
