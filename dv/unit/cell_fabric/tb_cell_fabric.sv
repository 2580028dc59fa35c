// Cell fabric unit testbench

module tb;
  import kgw_pkg::*;

  localparam int SOURCES = NUM_SOURCES;
  localparam int SINKS = NUM_SINKS;
  localparam int SCHED = int'(VC_SCHEDULED);
  localparam int BEST = int'(VC_BEST_EFFORT);
  localparam int MAX_FLITS = 48;
  localparam int SINK_DEPTH = SINK_FIFO_DEPTH;
  localparam int LANE_DEPTH = 2;
  localparam longint PIPELINE_CLOCKS = 3;
  localparam longint GRANT_BOUND = 64'(SOURCES - 1) * 64'(MAX_FLITS);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  kgw_fabric_src_if src_if [SOURCES] ();
  kgw_fabric_sink_if sink_if [SINKS] ();

  kgw_cell_fabric u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .sources(src_if),
    .sinks(sink_if)
  );

  logic [NUM_VCS-1:0] drive_valid [SOURCES];
  flit_t drive_flit [SOURCES][NUM_VCS];
  logic [NUM_VCS-1:0] seen_ready [SOURCES];
  logic [NUM_VCS-1:0] seen_valid [SINKS];
  flit_t seen_flit [SINKS][NUM_VCS];
  logic [NUM_VCS-1:0] drive_ready [SINKS];

  for (genvar src = 0; src < SOURCES; src++) begin : g_src
    assign src_if[src].valid = drive_valid[src];
    assign seen_ready[src] = src_if[src].ready;
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      assign src_if[src].flit[vc] = drive_flit[src][vc];
    end
  end

  for (genvar dst = 0; dst < SINKS; dst++) begin : g_dst
    assign seen_valid[dst] = sink_if[dst].valid;
    assign sink_if[dst].ready = drive_ready[dst];
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      assign seen_flit[dst][vc] = sink_if[dst].flit[vc];
    end
  end

  // Random numbers from the test seed
  int unsigned rng_state = 32'h1;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % 32'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rand32() % 100) < percent;
  endfunction

  // Producer pending lists and consumer settings
  flit_t lane_queue [SOURCES][NUM_VCS][$];
  bit presenting [SOURCES][NUM_VCS];
  int valid_percent [SOURCES][NUM_VCS];
  int ready_percent [SINKS][NUM_VCS];

  // Expected flits per sink VC and source, in order
  flit_t expected [SINKS][NUM_VCS][SOURCES][$];
  bit sink_in_packet [SINKS][NUM_VCS];
  int sink_packet_source [SINKS][NUM_VCS];
  bit source_in_packet [SOURCES][NUM_VCS];

  // Flit history for latency and fairness
  longint accept_edge [int unsigned];
  longint arrival_edge [int unsigned];
  int unsigned previous_on_lane [int unsigned];
  bit has_previous [int unsigned];
  int unsigned last_serial [SOURCES][NUM_VCS];
  bit lane_started [SOURCES][NUM_VCS];
  int unsigned next_serial = 0;

  // Counters
  longint edge_count = 0;
  longint accepted_flits [SOURCES];
  longint popped_flits [SINKS];
  longint interleaved_accepts = 0;
  int errors = 0;
  longint watchdog_limit = 200000;
  bit reset_at_last_edge = 1'b0;
  longint release_edge = 0;
  string test_name;

  // Drive noise on idle lanes
  function automatic flit_t random_flit();
    flit_t flit;
    flit.endpoint = ENDPOINT_W'(rand32());
    flit.head = rand32() % 2 == 0;
    flit.tail = rand32() % 2 == 0;
    flit.handle = cell_t'(rand32());
    flit.desc = {rand32(), rand32(), rand32()};
    return flit;
  endfunction

  task automatic fail(string message);
    $display("ERROR [%0d] %s", edge_count, message);
    errors++;
    if (errors >= 10) begin
      $fatal(1, "ERROR too many errors");
    end
  endtask

  // Build one packet and record what the sink must see
  task automatic send_packet(int src, int vc, int dst, int length);
    for (int index = 0; index < length; index++) begin
      flit_t flit;
      flit_t seen;
      flit.endpoint = ENDPOINT_W'(dst);
      flit.head = index == 0;
      flit.tail = index == length - 1;
      flit.handle = cell_t'(rand32());
      flit.desc = {rand32(), rand32(), next_serial};
      lane_queue[src][vc].push_back(flit);
      seen = flit;
      seen.endpoint = ENDPOINT_W'(src);
      expected[dst][vc][src].push_back(seen);
      has_previous[next_serial] = lane_started[src][vc];
      previous_on_lane[next_serial] = last_serial[src][vc];
      last_serial[src][vc] = next_serial;
      lane_started[src][vc] = 1'b1;
      next_serial++;
    end
  endtask

  // Check one flit popped by a consumer
  task automatic check_pop(int dst, int vc, flit_t flit);
    int src;
    flit_t want;
    src = int'(flit.endpoint);
    popped_flits[dst]++;

    // Check the source and the packet framing
    if (src >= SOURCES) begin
      fail($sformatf("sink %0d vc %0d: source id %0d out of range", dst, vc, src));
      return;
    end
    if (sink_in_packet[dst][vc] && src != sink_packet_source[dst][vc]) begin
      fail($sformatf("sink %0d vc %0d: flit from source %0d inside packet of source %0d",
                     dst, vc, src, sink_packet_source[dst][vc]));
    end
    if (!sink_in_packet[dst][vc] && !flit.head) begin
      fail($sformatf("sink %0d vc %0d: body flit from source %0d without head", dst, vc, src));
    end

    // Compare with the oldest expected flit
    if (expected[dst][vc][src].size() == 0) begin
      fail($sformatf("sink %0d vc %0d: unexpected flit from source %0d (serial %0d)",
                     dst, vc, src, flit.desc[31:0]));
      return;
    end
    want = expected[dst][vc][src].pop_front();
    if (flit !== want) begin
      fail($sformatf("sink %0d vc %0d: got %h, expected %h", dst, vc, flit, want));
    end

    // Track the open packet
    arrival_edge[flit.desc[31:0]] = edge_count;
    sink_in_packet[dst][vc] = !flit.tail;
    sink_packet_source[dst][vc] = src;
  endtask

  // Forget everything in flight, as a reset does
  task automatic clear_model();
    for (int src = 0; src < SOURCES; src++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        lane_queue[src][vc].delete();
        presenting[src][vc] = 1'b0;
        source_in_packet[src][vc] = 1'b0;
        lane_started[src][vc] = 1'b0;
      end
    end
    for (int dst = 0; dst < SINKS; dst++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        sink_in_packet[dst][vc] = 1'b0;
        for (int src = 0; src < SOURCES; src++) begin
          expected[dst][vc][src].delete();
        end
      end
    end
  endtask

  // Run producers and consumers in one clocked process
  always @(posedge clk) begin
    edge_count++;

    if (edge_count > watchdog_limit) begin
      $display("ERROR [%0d] watchdog: test %s did not finish", edge_count, test_name);
      $fatal(1, "ERROR watchdog");
    end

    // Check that nothing is taken or offered after a reset edge
    if (reset_at_last_edge) begin
      for (int src = 0; src < SOURCES; src++) begin
        if (seen_ready[src] != '0) begin
          fail($sformatf("source %0d ready in reset", src));
        end
      end
      for (int dst = 0; dst < SINKS; dst++) begin
        if (seen_valid[dst] != '0) begin
          fail($sformatf("sink %0d valid in reset", dst));
        end
      end
    end

    if (!rst_n) begin
      clear_model();
      for (int src = 0; src < SOURCES; src++) begin
        drive_valid[src] <= '0;
      end
      for (int dst = 0; dst < SINKS; dst++) begin
        drive_ready[dst] <= NUM_VCS'(rand32());
      end
    end else begin
      if (reset_at_last_edge) begin
        release_edge = edge_count;
      end

      // Pop at the consumers
      for (int dst = 0; dst < SINKS; dst++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (seen_valid[dst][vc] && drive_ready[dst][vc]) begin
            check_pop(dst, vc, seen_flit[dst][vc]);
          end
        end
      end

      // Retire the flits taken from producers
      for (int src = 0; src < SOURCES; src++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (drive_valid[src][vc] && seen_ready[src][vc]) begin
            flit_t flit;
            flit = lane_queue[src][vc].pop_front();
            presenting[src][vc] = 1'b0;
            accept_edge[flit.desc[31:0]] = edge_count;
            accepted_flits[src]++;
            if (vc == SCHED && source_in_packet[src][BEST]) begin
              interleaved_accepts++;
            end
            source_in_packet[src][vc] = !flit.tail;
          end
        end
        if (drive_valid[src] == '1 && seen_ready[src] == '1) begin
          fail($sformatf("source %0d: both lanes accepted in one clock", src));
        end
      end

      // Choose the next offers and ready
      for (int src = 0; src < SOURCES; src++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (!presenting[src][vc] && lane_queue[src][vc].size() != 0
              && chance(valid_percent[src][vc])) begin
            presenting[src][vc] = 1'b1;
          end
          drive_valid[src][vc] <= presenting[src][vc];
          if (presenting[src][vc]) begin
            drive_flit[src][vc] <= lane_queue[src][vc][0];
          end else begin
            drive_flit[src][vc] <= random_flit();
          end
        end
      end
      for (int dst = 0; dst < SINKS; dst++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          drive_ready[dst][vc] <= chance(ready_percent[dst][vc]);
        end
      end
    end

    reset_at_last_edge = !rst_n;
  end

  // Traffic and measurement tasks
  task automatic set_all_rates(int valid, int ready);
    for (int src = 0; src < SOURCES; src++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        valid_percent[src][vc] = valid;
      end
    end
    for (int dst = 0; dst < SINKS; dst++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        ready_percent[dst][vc] = ready;
      end
    end
  endtask

  function automatic int pending_source_flits();
    int total = 0;
    for (int src = 0; src < SOURCES; src++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        total += lane_queue[src][vc].size();
      end
    end
    return total;
  endfunction

  function automatic int expected_flits(int vc_select);
    int total = 0;
    for (int dst = 0; dst < SINKS; dst++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (vc_select < 0 || vc == vc_select) begin
          for (int src = 0; src < SOURCES; src++) begin
            total += expected[dst][vc][src].size();
          end
        end
      end
    end
    return total;
  endfunction

  task automatic apply_reset(int clocks);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Wait until every flit sent has been popped
  task automatic drain(string phase);
    longint start;
    start = edge_count;
    while (pending_source_flits() != 0 || expected_flits(-1) != 0) begin
      @(negedge clk);
      if ((edge_count - start) % 5000 == 0) begin
        $display("[%0d] %s: %0d flits queued at sources, %0d expected at sinks", edge_count,
                 phase, pending_source_flits(), expected_flits(-1));
      end
    end
    repeat (5) @(negedge clk);
    $display("[%0d] %s: drained in %0d clocks", edge_count, phase, edge_count - start);
  endtask

  // Measure the wait of a head flit at its lane head from port times
  // This holds only while every consumer is ready in every clock, so that a flit granted at
  // edge g is popped at edge g + 2.
  function automatic longint head_wait(int unsigned serial);
    longint grant;
    longint ready;
    grant = arrival_edge[serial] - 2;
    ready = accept_edge[serial] + 1;
    if (has_previous[serial]) begin
      longint previous_grant;
      previous_grant = arrival_edge[previous_on_lane[serial]] - 2;
      if (previous_grant + 1 > ready) begin
        ready = previous_grant + 1;
      end
    end
    return grant - ready;
  endfunction

  // Send random packets between all endpoints
  task automatic run_random(int packets_per_source, int hot_sinks, string phase);
    $display("[%0d] %s: %0d packets per source", edge_count, phase, packets_per_source);
    for (int round = 0; round < packets_per_source; round++) begin
      for (int src = 0; src < SOURCES; src++) begin
        int dst;
        dst = (hot_sinks > 0) ? rand_range(0, hot_sinks - 1) : rand_range(0, SINKS - 1);
        send_packet(src, rand_range(0, 1), dst, rand_range(1, MAX_FLITS));
      end
    end
  endtask

  task automatic vary_rates();
    for (int src = 0; src < SOURCES; src++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        valid_percent[src][vc] = rand_range(40, 100);
      end
    end
    for (int dst = 0; dst < SINKS; dst++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        ready_percent[dst][vc] = rand_range(20, 100);
      end
    end
  endtask

  task automatic test_random(int hot_sinks);
    for (int phase = 0; phase < 12; phase++) begin
      vary_rates();
      run_random(60, hot_sinks, $sformatf("random phase %0d", phase));
      drain($sformatf("random phase %0d", phase));
    end
    if (interleaved_accepts == 0) begin
      fail("no scheduled flit was accepted inside a best-effort packet of the same source");
    end
    $display("[%0d] random: %0d scheduled flits accepted inside best-effort packets",
             edge_count, interleaved_accepts);
  endtask

  // Stall a best-effort consumer while scheduled packets flow
  task automatic test_be_stall();
    int stalled_sink = int'(SINK_HOST_EGRESS);
    longint start;
    int scheduled_heads[$];
    longint worst;
    set_all_rates(100, 100);
    ready_percent[stalled_sink][BEST] = 0;

    $display("[%0d] be_stall: best-effort consumer of sink %0d stalls", edge_count,
             stalled_sink);
    for (int src = 0; src < SOURCES; src++) begin
      send_packet(src, BEST, stalled_sink, rand_range(8, MAX_FLITS));
    end
    repeat (100) @(negedge clk);

    start = edge_count;
    for (int round = 0; round < 40; round++) begin
      for (int src = 0; src < SOURCES; src++) begin
        int dst;
        dst = chance(60) ? stalled_sink : rand_range(0, SINKS - 1);
        scheduled_heads.push_back(int'(next_serial));
        send_packet(src, SCHED, dst, rand_range(1, MAX_FLITS));
      end
    end
    while (expected_flits(SCHED) != 0) begin
      @(negedge clk);
      if (edge_count - start > 40 * SOURCES * MAX_FLITS + 1000) begin
        fail($sformatf("be_stall: %0d scheduled flits still missing", expected_flits(SCHED)));
        break;
      end
    end
    $display("[%0d] be_stall: all scheduled packets delivered in %0d clocks", edge_count,
             edge_count - start);

    // Check the stalled lane still holds its flits
    repeat (10) @(negedge clk);
    if (!seen_valid[stalled_sink][BEST]) begin
      fail("be_stall: stalled best-effort lane shows no flit");
    end
    worst = 0;
    foreach (scheduled_heads[index]) begin
      longint wait_clocks;
      wait_clocks = head_wait(scheduled_heads[index]);
      if (wait_clocks > worst) begin
        worst = wait_clocks;
      end
    end
    $display("[%0d] be_stall: longest scheduled head wait %0d clocks (bound %0d)", edge_count,
             worst, GRANT_BOUND);
    if (worst > GRANT_BOUND) begin
      fail($sformatf("be_stall: scheduled head waited %0d clocks", worst));
    end

    $display("[%0d] be_stall: releasing the best-effort consumer", edge_count);
    ready_percent[stalled_sink][BEST] = 100;
    drain("be_stall");
  endtask

  // Count flits per source and sink over a window
  task automatic measure_window(string phase, int window);
    longint source_start [SOURCES];
    longint sink_start [SINKS];

    // Settle, then take the start counts
    repeat (200) @(negedge clk);
    for (int src = 0; src < SOURCES; src++) begin
      source_start[src] = accepted_flits[src];
    end
    for (int dst = 0; dst < SINKS; dst++) begin
      sink_start[dst] = popped_flits[dst];
    end

    // Check the counts over the window
    repeat (window) @(negedge clk);
    for (int src = 0; src < SOURCES; src++) begin
      longint count;
      count = accepted_flits[src] - source_start[src];
      $display("[%0d] %s: source %0d accepted %0d flits in %0d clocks", edge_count, phase,
               src, count, window);
      if (count != longint'(window)) begin
        fail($sformatf("%s: source %0d took %0d flits in %0d clocks", phase, src, count,
                       window));
      end
    end
    for (int dst = 0; dst < SINKS; dst++) begin
      longint count;
      count = popped_flits[dst] - sink_start[dst];
      if (count != longint'(window)) begin
        fail($sformatf("%s: sink %0d gave %0d flits in %0d clocks", phase, dst, count,
                       window));
      end
    end
  endtask

  task automatic check_latency(int unsigned first, int unsigned last, string phase);
    for (int unsigned serial = first; serial < last; serial++) begin
      if (!arrival_edge.exists(serial)) begin
        fail($sformatf("%s: flit %0d never arrived", phase, serial));
      end else if (arrival_edge[serial] - accept_edge[serial] != PIPELINE_CLOCKS) begin
        fail($sformatf("%s: flit %0d took %0d clocks", phase, serial,
                       arrival_edge[serial] - accept_edge[serial]));
      end
    end
  endtask

  task automatic test_throughput();
    int window = 3000;
    int unsigned first;
    set_all_rates(100, 100);
    for (int shift = 1; shift <= 3; shift++) begin
      string phase;
      phase = $sformatf("throughput shift %0d", shift);
      first = next_serial;
      for (int src = 0; src < SOURCES; src++) begin
        int vc;
        vc = (shift == 3) ? (src % 2) : shift - 1;
        while (lane_queue[src][vc].size() < window + 400) begin
          send_packet(src, vc, (src + shift) % SINKS, rand_range(1, MAX_FLITS));
        end
      end
      measure_window(phase, window);
      drain(phase);
      check_latency(first, next_serial, phase);
    end

    // Keep both lanes of each source busy, each lane to its own sink
    phase_both_lanes(window);
  endtask

  task automatic phase_both_lanes(int window);
    set_all_rates(100, 100);
    for (int src = 0; src < SOURCES; src++) begin
      while (lane_queue[src][SCHED].size() < window + 400) begin
        send_packet(src, SCHED, (src + 1) % SINKS, rand_range(1, MAX_FLITS));
      end
      while (lane_queue[src][BEST].size() < 100) begin
        send_packet(src, BEST, (src + 2) % SINKS, rand_range(1, MAX_FLITS));
      end
    end
    measure_window("throughput both lanes", window);
    drain("throughput both lanes");
  endtask

  // Load one sink VC from all sources and check the head waits
  task automatic test_fairness();
    int unsigned heads[$];
    set_all_rates(100, 100);
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int pass = 0; pass < 2; pass++) begin
        longint worst;
        int worst_source;
        string phase;
        phase = $sformatf("fairness vc %0d %s", vc, pass == 0 ? "longest packets" : "mixed");

        // Send eight rounds from every source
        heads.delete();
        for (int round = 0; round < 8; round++) begin
          for (int src = 0; src < SOURCES; src++) begin
            heads.push_back(next_serial);
            send_packet(src, vc, vc, pass == 0 ? MAX_FLITS : rand_range(1, MAX_FLITS));
          end
        end
        drain(phase);

        // Find the longest head wait
        worst = 0;
        worst_source = 0;
        foreach (heads[index]) begin
          longint wait_clocks;
          wait_clocks = head_wait(heads[index]);
          if (wait_clocks > worst) begin
            worst = wait_clocks;
            worst_source = index % SOURCES;
          end
        end

        $display("[%0d] %s: longest head wait %0d clocks (source %0d), bound %0d", edge_count,
                 phase, worst, worst_source, GRANT_BOUND);
        if (worst > GRANT_BOUND) begin
          fail($sformatf("%s: head waited %0d clocks, bound %0d", phase, worst, GRANT_BOUND));
        end
        if (pass == 0 && worst < GRANT_BOUND - longint'(MAX_FLITS)) begin
          fail($sformatf("%s: longest wait %0d shows no contention", phase, worst));
        end
      end
    end
  endtask

  // Reset in mid-traffic, then offer a flit in the first clock after it
  task automatic test_reset();
    for (int trial = 0; trial < 8; trial++) begin
      int owned_sink;
      int owned_vc;
      int unsigned owner_head;
      int unsigned probe;
      longint start;
      vary_rates();
      run_random(6, 0, $sformatf("reset trial %0d traffic", trial));
      repeat (rand_range(50, 400)) @(negedge clk);

      // Leave a sink VC owned by a packet in progress
      owned_sink = rand_range(0, SINKS - 1);
      owned_vc = trial % 2;
      valid_percent[2][owned_vc] = 100;
      ready_percent[owned_sink][owned_vc] = 100;
      owner_head = next_serial;
      send_packet(2, owned_vc, owned_sink, MAX_FLITS);
      start = edge_count;
      while (!arrival_edge.exists(owner_head)) begin
        @(negedge clk);
        if (edge_count - start > 50000) begin
          fail($sformatf("reset trial %0d: owner packet never started", trial));
          break;
        end
      end
      $display("[%0d] reset trial %0d: reset with %0d flits in flight, sink %0d vc %0d owned",
               edge_count, trial, expected_flits(-1), owned_sink, owned_vc);
      apply_reset(rand_range(1, 4));

      // Offer at once, as a producer leaving reset with the fabric
      set_all_rates(100, 100);
      ready_percent[owned_sink][owned_vc] = 0;
      probe = next_serial;
      send_packet(1, owned_vc, owned_sink, 10);
      repeat (2) @(negedge clk);
      if (!accept_edge.exists(probe) || accept_edge[probe] != release_edge + 1) begin
        fail($sformatf("reset trial %0d: first flit not accepted at the edge after release",
                       trial));
      end

      // Check that full credits let exactly the buffered flits in
      repeat (20) @(negedge clk);
      if (lane_queue[1][owned_vc].size() != 10 - SINK_DEPTH - LANE_DEPTH) begin
        fail($sformatf("reset trial %0d: %0d flits left at the source, expected %0d", trial,
                       lane_queue[1][owned_vc].size(), 10 - SINK_DEPTH - LANE_DEPTH));
      end
      ready_percent[owned_sink][owned_vc] = 100;
      drain($sformatf("reset trial %0d", trial));
      if (!arrival_edge.exists(probe)) begin
        fail($sformatf("reset trial %0d: first flit after reset missing", trial));
      end else begin
        $display("[%0d] reset trial %0d: first flit accepted at edge %0d, popped at edge %0d",
                 edge_count, trial, accept_edge[probe] - release_edge,
                 arrival_edge[probe] - release_edge);
      end
    end
  endtask

  // Pass a sink VC to a second source while the first one's flits still fill the sink FIFO
  task automatic test_source_credit();
    int sink = int'(SINK_UNPACKER);
    int first_source = int'(SRC_ETH_INGRESS_A);
    int second_source = int'(SRC_ETH_INGRESS_B);
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int first = 1; first <= SINK_DEPTH; first++) begin
        int wanted;
        set_all_rates(100, 100);
        ready_percent[sink][vc] = 0;
        repeat (5) @(negedge clk);

        // Fill the FIFO from one source, then offer a long packet from another
        send_packet(first_source, vc, sink, first);
        repeat (10) @(negedge clk);
        send_packet(second_source, vc, sink, 12);
        repeat (40) @(negedge clk);

        // Check that the second source got only the credits left by the first
        wanted = 12 - LANE_DEPTH - (SINK_DEPTH - first);
        $display("[%0d] source_credit vc %0d: first packet %0d flits, second source holds %0d of 12 (expected %0d)",
                 edge_count, vc, first, lane_queue[second_source][vc].size(), wanted);
        if (lane_queue[first_source][vc].size() != 0) begin
          fail($sformatf("source_credit vc %0d: first packet not taken whole", vc));
        end
        if (lane_queue[second_source][vc].size() != wanted) begin
          fail($sformatf("source_credit vc %0d: second source holds %0d flits, expected %0d", vc,
                         lane_queue[second_source][vc].size(), wanted));
        end
        if (!seen_valid[sink][vc]) begin
          fail($sformatf("source_credit vc %0d: stalled sink shows no flit", vc));
        end

        ready_percent[sink][vc] = 100;
        drain($sformatf("source_credit vc %0d first %0d", vc, first));
      end
    end
  endtask

  // Keep scheduled packets moving while the same source's best-effort packet waits for credit
  task automatic test_one_packet_per_source();
    int host = int'(SINK_HOST_EGRESS);
    int source = int'(SRC_ETH_INGRESS_A);
    int other = int'(SRC_ETH_INGRESS_B);
    int targets[2] = '{int'(SINK_UNPACKER), int'(SINK_HOST_EGRESS)};
    foreach (targets[index]) begin
      longint start;
      longint interleaved_start;
      set_all_rates(100, 100);
      ready_percent[host][BEST] = 0;

      // Fill the host's best-effort FIFO, then start a best-effort packet that has no credit
      send_packet(other, BEST, host, SINK_DEPTH);
      repeat (20) @(negedge clk);
      send_packet(source, BEST, host, 8);
      repeat (20) @(negedge clk);
      if (lane_queue[source][BEST].size() != 8 - LANE_DEPTH || !source_in_packet[source][BEST]) begin
        fail($sformatf("one_packet_per_source: best-effort packet holds %0d flits at the source, expected %0d",
                       lane_queue[source][BEST].size(), 8 - LANE_DEPTH));
      end

      // Send scheduled packets from the same source
      interleaved_start = interleaved_accepts;
      start = edge_count;
      for (int count = 0; count < 4; count++) begin
        send_packet(source, SCHED, targets[index], 10);
      end
      while (expected_flits(SCHED) != 0) begin
        @(negedge clk);
        if (edge_count - start > 400) begin
          fail($sformatf("one_packet_per_source: %0d scheduled flits stuck behind the best-effort packet",
                         expected_flits(SCHED)));
          break;
        end
      end
      $display("[%0d] one_packet_per_source sink %0d: 40 scheduled flits delivered in %0d clocks, %0d inside the best-effort packet",
               edge_count, targets[index], edge_count - start, interleaved_accepts - interleaved_start);
      if (interleaved_accepts - interleaved_start != 40) begin
        fail($sformatf("one_packet_per_source: %0d of 40 scheduled flits taken inside the best-effort packet",
                       interleaved_accepts - interleaved_start));
      end
      if (!source_in_packet[source][BEST] || !seen_valid[host][BEST]) begin
        fail("one_packet_per_source: best-effort packet no longer waiting");
      end

      ready_percent[host][BEST] = 100;
      drain($sformatf("one_packet_per_source sink %0d", targets[index]));
    end
  endtask

  // Select and run the test
  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 32'(seed) * 32'h9E37_79B9 + 32'h1234_5678;
    if (rng_state == 0) begin
      rng_state = 1;
    end
    for (int src = 0; src < SOURCES; src++) begin
      accepted_flits[src] = 0;
      drive_valid[src] = '0;
    end
    for (int dst = 0; dst < SINKS; dst++) begin
      popped_flits[dst] = 0;
      drive_ready[dst] = '0;
    end
    set_all_rates(80, 80);
    $display("[0] test %s seed %0d", test_name, seed);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "random": begin
        watchdog_limit = 400000;
        test_random(0);
      end
      "hotspot": begin
        watchdog_limit = 400000;
        test_random(2);
      end
      "be_stall": begin
        watchdog_limit = 100000;
        test_be_stall();
      end
      "throughput": begin
        watchdog_limit = 100000;
        test_throughput();
      end
      "fairness": begin
        watchdog_limit = 100000;
        test_fairness();
      end
      "reset": begin
        watchdog_limit = 200000;
        test_reset();
      end
      "source_credit": begin
        watchdog_limit = 20000;
        test_source_credit();
      end
      "one_packet_per_source": begin
        watchdog_limit = 20000;
        test_one_packet_per_source();
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    if (pending_source_flits() != 0 || expected_flits(-1) != 0) begin
      fail($sformatf("%0d flits not delivered", expected_flits(-1)));
    end
    if (errors != 0) begin
      $fatal(1, "ERROR test %s failed with %0d errors", test_name, errors);
    end
    $display("[%0d] %0d flits delivered", edge_count, next_serial);
    $display("TEST PASSED");
    $finish;
  end

endmodule
