// Unpacker testbench

module tb;
  import kgw_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int ALLOC_LATENCY = 6;
  localparam int READ_LATENCY = 3;
  localparam longint RANDOM_TIME = 64'sh8000_0000_0000_0000;

  typedef enum int {
    CELL_FREE,
    CELL_TB,
    CELL_DUT,
    CELL_SINK
  } cell_owner_e;

  typedef struct {
    int          channel;
    bit          ide;
    bit          fdf;
    bit          brs;
    bit          esi;
    int          dlc;
    int unsigned id;
    int unsigned timestamp;
    int          length;
    byte         bytes[];
  } record_t;

  typedef struct {
    byte          bytes[];
    int           length;
    int           stream;
    int           port;
    int           sequence_id;
    longint unsigned container_time;
    int           number;
    drop_reason_e verdict;
  } container_t;

  typedef struct {
    int               container;
    int               channel;
    int               cells;
    desc_can_egress_t desc;
    byte              bytes[];
    bit               refused;
  } copy_t;

  typedef struct {
    logic [5:0] mask;
    bit         enable;
    int unsigned latency;
  } map_t;

  logic clk;
  logic rst_n;
  logic operational;
  logic init_done;
  int errors;
  int checked;
  string test_name;
  int unsigned seed;
  longint cycle;

  kgw_csr_if csr ();
  kgw_table_if tables ();
  kgw_stat_if stat ();
  kgw_time_if time_bus ();
  kgw_fabric_sink_if fabric_in ();
  kgw_fabric_src_if fabric_out ();
  kgw_buf_if buffer ();

  kgw_unpacker u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .csr(csr),
    .tables(tables),
    .stat(stat),
    .time_bus(time_bus),
    .fabric_in(fabric_in),
    .fabric_out(fabric_out),
    .buffer(buffer)
  );

  // Back-pressure in percent of clocks
  int gap_in;
  int stall_out;
  int stall_alloc;
  int refuse_alloc;
  int stall_write;
  int stall_read;
  int stall_free;
  int stall_stat;

  // Buffer model state
  logic [CELL_BITS-1:0] memory[NUM_CELLS];
  cell_owner_e owner[NUM_CELLS];
  bit written[NUM_CELLS];
  bit alloc_pipe_valid[ALLOC_LATENCY];
  bit alloc_pipe_ok[ALLOC_LATENCY];
  cell_t alloc_pipe_handle[ALLOC_LATENCY];
  bit read_pipe_valid[READ_LATENCY];
  cell_t read_pipe_handle[READ_LATENCY];

  // Expectations
  map_t maps[NUM_STREAMS];
  copy_t expected[$];
  int alloc_plan[$];
  int alloc_copy_base;
  int planned_copies;
  int stat_expected[string];
  int stat_seen[string];
  container_t to_send[$];
  int copies_seen;
  int containers_sent;
  longint first_alloc_cycle;
  longint last_alloc_cycle;
  int alloc_count;
  int generation;
  bit in_reset;
  int total_good;
  int total_bad;
  int total_copies;
  int total_refused;

  // Time model and the time each container's first pass sampled
  longint unsigned time_increment;
  bit step_request;
  longint step_request_offset;
  int driven_numbers[$];
  bit sample_pending;
  int sample_number;
  longint unsigned sample_linear[int];
  time_t sample_monotonic[int];
  longint unsigned container_time_of[int];
  int unsigned latency_of[int];
  bit range_ok_of[int];
  time_t launch_seen[int][$];
  bit tail_step_armed;
  int tail_step_number;
  int tail_step_delay;
  longint tail_step_offset;
  bit tail_step_counting;
  longint tail_cycle_of[int];
  longint conversion_cycle_of[int];
  longint step_cycle;

  // Clock and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: test %s still running after %0d clocks", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR [%0d] %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic string stat_key(stat_set_e set, int index, int counter);
    return $sformatf("%0d/%0d/%0d", set, index, counter);
  endfunction

  function automatic void expect_stat(stat_set_e set, int index, int counter);
    string key = stat_key(set, index, counter);
    if (stat_expected.exists(key)) stat_expected[key]++;
    else stat_expected[key] = 1;
  endfunction

  // Record and container building from the block conventions
  function automatic int data_bytes(int dlc, bit fdf);
    int table_fd[16] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64};
    if (!fdf) return dlc > 8 ? 8 : dlc;
    return table_fd[dlc];
  endfunction

  function automatic int record_length_of(int dlc, bit fdf);
    return 12 + ((data_bytes(dlc, fdf) + 3) / 4) * 4;
  endfunction

  function automatic record_t random_record(int dlc, bit fdf);
    record_t record;
    int data;
    record.channel = $urandom % 6;
    record.ide = $urandom % 2;
    record.fdf = fdf;
    record.brs = fdf ? $urandom % 2 : 0;
    record.esi = fdf ? $urandom % 2 : 0;
    record.dlc = dlc;
    record.id = record.ide ? ($urandom & 32'h1FFF_FFFF) : ($urandom & 32'h7FF);
    record.timestamp = $urandom;
    record.length = record_length_of(dlc, fdf);
    data = data_bytes(dlc, fdf);
    record.bytes = new[record.length];
    foreach (record.bytes[k]) record.bytes[k] = 8'h00;
    record.bytes[0] = 8'(record.length);
    record.bytes[1] = {3'(record.channel), record.ide, record.fdf, record.brs, record.esi, 1'b0};
    record.bytes[2] = {4'(dlc), 4'h0};
    {record.bytes[4], record.bytes[5], record.bytes[6], record.bytes[7]} = record.id;
    {record.bytes[8], record.bytes[9], record.bytes[10], record.bytes[11]} = record.timestamp;
    for (int k = 0; k < data; k++) record.bytes[12+k] = 8'($urandom);
    return record;
  endfunction

  function automatic record_t any_record();
    bit fdf = $urandom % 2;
    return random_record($urandom % 16, fdf);
  endfunction

  // Lay out the frame, padded to 60 bytes
  function automatic container_t build_container(int stream, record_t records[$], int version = 1,
                                                 int count_delta = 0, int bytes_field = -1, int frame_length = -1,
                                                 longint time_offset = RANDOM_TIME);
    container_t container;
    int total = 0;
    int position;
    longint unsigned time_value;

    // Place the container between 1 ms behind and 2 ms ahead of the time unless told
    if (time_offset == RANDOM_TIME) time_offset = longint'($urandom % 3000000) - 1000000;
    time_value = time_bus.linear_ns + longint'(time_offset);
    container.container_time = time_value;

    // Size the frame
    foreach (records[r]) total += records[r].length;
    if (bytes_field < 0) bytes_field = total;
    if (frame_length < 0) frame_length = (40 + total < 60) ? 60 : 40 + total;
    container.length = frame_length;
    container.bytes = new[(frame_length > 40 + total) ? frame_length : 40 + total];

    // Write the addresses, VLAN tag and R-TAG
    foreach (container.bytes[k]) container.bytes[k] = 8'h00;
    for (int k = 0; k < 12; k++) container.bytes[k] = 8'($urandom);
    {container.bytes[12], container.bytes[13]} = ETHERTYPE_VLAN;
    {container.bytes[14], container.bytes[15]} = 16'(($urandom % 8) << 13 | 100);
    {container.bytes[16], container.bytes[17]} = ETHERTYPE_RTAG;
    container.sequence_id = $urandom % 65536;
    {container.bytes[20], container.bytes[21]} = 16'(container.sequence_id);
    {container.bytes[22], container.bytes[23]} = ETHERTYPE_CONTAINER;

    // Write the container header
    container.bytes[24] = 8'(version);
    container.bytes[26] = 8'(stream);
    container.bytes[27] = 8'(records.size() + count_delta);
    {container.bytes[28], container.bytes[29]} = 16'(bytes_field);
    for (int k = 0; k < 8; k++) container.bytes[32+k] = time_value[63-8*k-:8];

    // Copy the records
    position = 40;
    foreach (records[r]) begin
      foreach (records[r].bytes[k]) container.bytes[position+k] = records[r].bytes[k];
      position += records[r].length;
    end

    container.stream = stream;
    container.port = $urandom % 2;
    return container;
  endfunction

  function automatic int byte_at(container_t container, int index);
    return (index < container.length) ? int'(container.bytes[index]) & 255 : 0;
  endfunction

  // Walk the records for the expected verdict, checks in order
  function automatic drop_reason_e judge(container_t container);
    int frame = container.length;
    int bytes_field = (byte_at(container, 28) << 8) | byte_at(container, 29);
    int position = 0;
    int found = 0;
    if (byte_at(container, 24) != 1) return DROP_BAD_VERSION;
    if (bytes_field > 1476 || bytes_field % 4 != 0) return DROP_BAD_LENGTH;
    if (!(frame == 40 + bytes_field || (frame == 60 && 40 + bytes_field < 60))) return DROP_BAD_LENGTH;
    while (position < bytes_field) begin
      int length = byte_at(container, 40 + position);
      int word1 = byte_at(container, 40 + position + 1);
      int dlc = byte_at(container, 40 + position + 2) >> 4;
      if (length > bytes_field - position) return DROP_TRUNCATED;
      if (length != record_length_of(dlc, (word1 >> 3) & 1)) return DROP_BAD_DLC;
      position += length;
      found++;
    end
    if (found != byte_at(container, 27)) return DROP_BAD_COUNT;
    return DROP_NONE;
  endfunction

  // Expected copies of an accepted container, channels in ascending order
  function automatic void plan_copies(int number, container_t container);
    map_t map = maps[container.stream];
    int bytes_field = (byte_at(container, 28) << 8) | byte_at(container, 29);
    int position = 0;
    if (!map.enable || map.mask == 0) return;
    while (position < bytes_field) begin
      int base = 40 + position;
      int length = byte_at(container, base);
      for (int c = 0; c < 6; c++) begin
        if (map.mask[c]) begin
          copy_t copy;

          // Copy the record with its channel
          copy.container = number;
          copy.channel = c;
          copy.cells = (length + 31) / 32;
          copy.bytes = new[length];
          for (int k = 0; k < length; k++) copy.bytes[k] = 8'(byte_at(container, base + k));
          copy.bytes[1] = {3'(c), copy.bytes[1][4:0]};

          // Build its descriptor
          copy.desc = '0;
          copy.desc.stream = 8'(container.stream);
          copy.desc.channel = 3'(c);
          copy.desc.length = 7'(length);
          copy.desc.header.id = 29'({copy.bytes[4], copy.bytes[5], copy.bytes[6], copy.bytes[7]});
          copy.desc.header.ide = copy.bytes[1][4];
          copy.desc.header.fdf = copy.bytes[1][3];
          copy.desc.header.brs = copy.bytes[1][2];
          copy.desc.header.esi = copy.bytes[1][1];
          copy.desc.header.dlc = copy.bytes[2][7:4];
          copy.desc.launch_time = '0;
          copy.refused = 0;

          // Plan its cells
          for (int p = 0; p < copy.cells; p++) alloc_plan.push_back(planned_copies);
          expected.push_back(copy);
          planned_copies++;
        end
      end
      position += length;
    end
  endfunction

  // Queue a container with its expectations
  task automatic queue_container(container_t container);
    container.verdict = judge(container);
    container.number = containers_sent;
    container_time_of[containers_sent] = container.container_time;
    latency_of[containers_sent] = maps[container.stream].latency;
    if (container.verdict == DROP_NONE) begin
      range_ok_of[containers_sent] = launch_in_range(launch_difference(containers_sent, time_bus.linear_ns));
      if (!range_ok_of[containers_sent]) container.verdict = DROP_LAUNCH_RANGE;
    end
    if (container.verdict == DROP_NONE) begin
      total_good++;
      plan_copies(containers_sent, container);
      expect_stat(STAT_SET_STREAM, container.stream, STAT_FRAMES_IN);
      expect_stat(STAT_SET_PORT, container.port, STAT_FRAMES_IN);
    end else begin
      total_bad++;
      expect_stat(STAT_SET_STREAM, container.stream, container.verdict);
      expect_stat(STAT_SET_PORT, container.port, container.verdict);
    end
    containers_sent++;
    to_send.push_back(container);
  endtask

  // Launch difference from the time sampled by the first pass
  function automatic longint launch_difference(int number, longint unsigned linear);
    return longint'(container_time_of[number] + 64'(latency_of[number]) - linear);
  endfunction

  function automatic bit launch_in_range(longint difference);
    return difference >= -(64'sd1 << 30) && difference <= (64'sd1 << 31) - 1;
  endfunction

  function automatic time_t expected_launch(int number);
    return sample_monotonic[number] + time_t'(launch_difference(number, sample_linear[number]));
  endfunction

  // Fabric input driver
  task automatic drive_input();
    forever begin
      container_t container;
      int cells;
      cell_t handles[$];
      int start_generation;

      // Check the reset flag as well as rst_n, whose new value is not yet seen in the clock of the request
      if (to_send.size() == 0 || in_reset || !rst_n || !operational) begin
        fabric_in.valid[VC_SCHEDULED] <= 1'b0;
        wait (to_send.size() != 0 && !in_reset && rst_n && operational);
      end

      // Write the container into free cells
      container = to_send[0];
      driven_numbers.push_back(container.number);
      start_generation = generation;
      cells = (container.length + 31) / 32;
      for (int c = 0; c < cells; c++) begin
        cell_t handle = pick_free_cell();
        logic [CELL_BITS-1:0] data = '0;
        for (int k = 0; k < 32; k++) data[8*k+:8] = 8'(byte_at(container, 32 * c + k));
        memory[handle] = data;
        owner[handle] = CELL_TB;
        handles.push_back(handle);
      end

      // Send one flit per cell
      for (int c = 0; c < cells; c++) begin
        desc_unpacker_t desc;
        flit_t flit;
        if (chance(gap_in)) begin
          fabric_in.valid[VC_SCHEDULED] <= 1'b0;
          do @(posedge clk); while (chance(gap_in));
          if (generation != start_generation) break;
        end

        // Build the flit
        desc = '0;
        flit = '0;
        desc.port = 1'(container.port);
        desc.stream = 8'(container.stream);
        desc.length = 12'(container.length);
        desc.sequence_number = 16'(container.sequence_id);
        desc.rx_time = $urandom;
        flit.endpoint = SRC_ETH_INGRESS_A;
        flit.head = c == 0;
        flit.tail = c == cells - 1;
        flit.handle = handles[c];
        flit.desc = (c == 0) ? desc_t'(desc) : desc_t'({$urandom, $urandom, $urandom});
        fabric_in.flit[VC_SCHEDULED] <= flit;
        fabric_in.valid[VC_SCHEDULED] <= 1'b1;
        do @(posedge clk); while (!fabric_in.ready[VC_SCHEDULED] && generation == start_generation);
        if (generation != start_generation) break;
        owner[handles[c]] = CELL_DUT;
      end

      if (generation == start_generation) void'(to_send.pop_front());
    end
  endtask

  function automatic cell_t pick_free_cell();
    for (int tries = 0; tries < 100000; tries++) begin
      cell_t handle = cell_t'($urandom % NUM_CELLS);
      if (owner[handle] == CELL_FREE) return handle;
    end
    $fatal(1, "buffer model has no free cell");
    return '0;
  endfunction

  // Buffer manager model
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < ALLOC_LATENCY; s++) alloc_pipe_valid[s] = 0;
      for (int s = 0; s < READ_LATENCY; s++) read_pipe_valid[s] = 0;
      buffer.alloc_resp_valid <= 1'b0;
      buffer.read_resp_valid <= 1'b0;
    end else begin
      // Answer allocations and reads after their latency
      buffer.alloc_resp_valid <= alloc_pipe_valid[ALLOC_LATENCY-1];
      buffer.alloc_resp_ok <= alloc_pipe_ok[ALLOC_LATENCY-1];
      buffer.alloc_resp_handle <= alloc_pipe_ok[ALLOC_LATENCY-1] ? alloc_pipe_handle[ALLOC_LATENCY-1] : cell_t'($urandom);
      buffer.read_resp_valid <= read_pipe_valid[READ_LATENCY-1];
      buffer.read_resp_data <= read_pipe_valid[READ_LATENCY-1] ? memory[read_pipe_handle[READ_LATENCY-1]] : {8{$urandom}};
      for (int s = ALLOC_LATENCY - 1; s > 0; s--) begin
        alloc_pipe_valid[s] = alloc_pipe_valid[s-1];
        alloc_pipe_ok[s] = alloc_pipe_ok[s-1];
        alloc_pipe_handle[s] = alloc_pipe_handle[s-1];
      end
      for (int s = READ_LATENCY - 1; s > 0; s--) begin
        read_pipe_valid[s] = read_pipe_valid[s-1];
        read_pipe_handle[s] = read_pipe_handle[s-1];
      end
      alloc_pipe_valid[0] = 0;
      read_pipe_valid[0] = 0;

      // Allocate, refusing some and recording which copy lost its cell
      if (buffer.alloc_valid && buffer.alloc_ready) begin
        bit ok;
        ok = !chance(refuse_alloc);
        alloc_count++;
        if (alloc_count == 1) first_alloc_cycle = cycle;
        last_alloc_cycle = cycle;
        alloc_pipe_valid[0] = 1;
        alloc_pipe_ok[0] = ok;

        // Match the allocation with its planned copy
        if (alloc_plan.size() == 0) begin
          fail("allocation with no copy expected");
        end else begin
          int copy;
          copy = alloc_plan.pop_front() - alloc_copy_base;
          if (copy < 0 || copy >= expected.size()) fail("allocation plan out of step");
          else if (!ok && !expected[copy].refused) begin
            expected[copy].refused = 1;
            total_refused++;
            expect_stat(STAT_SET_STREAM, expected[copy].desc.stream, DROP_NO_BUFFER);
            expect_stat(STAT_SET_CHANNEL, expected[copy].channel, DROP_NO_BUFFER);
          end
          if (copy >= 0 && copy < expected.size() && buffer.alloc_account != account_t'(expected[copy].desc.stream))
            fail($sformatf("allocation on account %0d, expected %0d", buffer.alloc_account, expected[copy].desc.stream));
        end

        // Hand out a free cell
        if (ok) begin
          cell_t handle;
          handle = pick_free_cell();
          owner[handle] = CELL_DUT;
          written[handle] = 0;
          alloc_pipe_handle[0] = handle;
        end
      end

      // Check writes, reads and frees of cells the unit owns
      if (buffer.write_valid && buffer.write_ready) begin
        if (owner[buffer.write_handle] != CELL_DUT) fail($sformatf("write of cell %0d not owned", buffer.write_handle));
        memory[buffer.write_handle] = buffer.write_data;
        written[buffer.write_handle] = 1;
      end
      if (buffer.read_valid && buffer.read_ready) begin
        if (owner[buffer.read_handle] != CELL_DUT) fail($sformatf("read of cell %0d not owned", buffer.read_handle));
        read_pipe_valid[0] = 1;
        read_pipe_handle[0] = buffer.read_handle;
      end
      if (buffer.free_valid && buffer.free_ready) begin
        if (owner[buffer.free_handle] != CELL_DUT) fail($sformatf("free of cell %0d not owned", buffer.free_handle));
        owner[buffer.free_handle] = CELL_FREE;
      end

      buffer.alloc_ready <= !chance(stall_alloc);
      buffer.write_ready <= !chance(stall_write);
      buffer.read_ready <= !chance(stall_read);
      buffer.free_ready <= !chance(stall_free);
      buffer.link_write_ready <= 1'b1;
      buffer.link_read_ready <= 1'b1;
      buffer.link_resp_valid <= 1'b0;
      if (buffer.link_write_valid || buffer.link_read_valid) fail("link RAM used");
    end
  end

  // Time base model
  // Both counts advance alike, and only the linear time steps.
  always @(posedge clk) begin
    bit apply_step;
    longint offset;
    apply_step = 0;
    offset = 0;

    // Sample the time of a first pass, which starts in the first clock after the tail without pause_request
    if (sample_pending && rst_n && !tables.pause_request) begin
      sample_linear[sample_number] = time_bus.linear_ns;
      sample_monotonic[sample_number] = time_bus.monotonic_ns;
      sample_pending = 0;
      if (range_ok_of.exists(sample_number) &&
          range_ok_of[sample_number] != launch_in_range(launch_difference(sample_number, time_bus.linear_ns)))
        fail($sformatf("container %0d: the range verdict changed between queueing and its first pass", sample_number));
    end
    // Note the clock of the launch conversion, which ports do not show, to place steps around it
    if (rst_n && u_dut.u_launch.start) conversion_cycle_of[sample_number] = cycle;
    if (rst_n && fabric_in.valid[VC_SCHEDULED] && fabric_in.ready[VC_SCHEDULED] && fabric_in.flit[VC_SCHEDULED].tail) begin
      sample_pending = 1;
      if (driven_numbers.size() == 0) fail("tail flit of no container driven");
      else sample_number = driven_numbers.pop_front();
      tail_cycle_of[sample_number] = cycle;
      if (tail_step_armed && sample_number == tail_step_number) begin
        tail_step_armed = 0;
        tail_step_counting = 1;
      end
    end

    // Apply a requested step, or one placed a set number of clocks after a tail flit
    if (tail_step_counting) begin
      if (tail_step_delay == 0) begin
        tail_step_counting = 0;
        apply_step = 1;
        offset = tail_step_offset;
      end else begin
        tail_step_delay--;
      end
    end else if (step_request) begin
      step_request = 0;
      apply_step = 1;
      offset = step_request_offset;
    end
    if (apply_step) step_cycle = cycle + 1;
    time_bus.linear_ns <= time_bus.linear_ns + time_increment + (apply_step ? offset : 0);
    time_bus.monotonic_ns <= time_bus.monotonic_ns + time_t'(time_increment);
    time_bus.step_valid <= apply_step;
    time_bus.step_offset <= apply_step ? offset : 0;
  end

  task automatic request_step(longint offset);
    step_request_offset = offset;
    step_request = 1;
    while (step_request) @(posedge clk);
  endtask

  // Output collector
  cell_t out_handles[$];
  desc_can_egress_t out_desc;

  always @(posedge clk) begin
    if (rst_n) begin
      fabric_out.ready[VC_BEST_EFFORT] <= 1'b1;
      if (fabric_out.valid[VC_BEST_EFFORT]) fail("flit on the best-effort lane");
      if (fabric_out.valid[VC_SCHEDULED] && fabric_out.ready[VC_SCHEDULED]) begin
        flit_t flit;
        flit = fabric_out.flit[VC_SCHEDULED];
        if (owner[flit.handle] != CELL_DUT || !written[flit.handle]) fail($sformatf("flit cell %0d not owned or not written", flit.handle));
        owner[flit.handle] = CELL_SINK;
        if (flit.endpoint != SINK_CAN_EGRESS) fail("flit not for CAN egress");
        if (flit.head != (out_handles.size() == 0)) fail("head flag out of place");
        if (flit.head) out_desc = desc_can_egress_t'(flit.desc);
        out_handles.push_back(flit.handle);
        if (flit.tail) begin
          check_copy();
          out_handles.delete();
        end
      end
      fabric_out.ready[VC_SCHEDULED] <= !chance(stall_out);
    end
  end

  task automatic check_copy();
    copy_t copy;
    while (expected.size() != 0 && expected[0].refused) begin
      void'(expected.pop_front());
      alloc_copy_base++;
    end
    if (expected.size() == 0) begin
      fail("copy with none expected");
      return;
    end
    copy = expected.pop_front();
    alloc_copy_base++;
    copies_seen++;
    total_copies++;
    if (!sample_linear.exists(copy.container)) begin
      fail($sformatf("container %0d copied before its first pass sampled the time", copy.container));
    end else begin
      copy.desc.launch_time = expected_launch(copy.container);

      // A late copy's launch must already be reached by the free-running count
      if (launch_difference(copy.container, sample_linear[copy.container]) < 0 &&
          !time_reached(time_bus.monotonic_ns, out_desc.launch_time))
        fail($sformatf("container %0d: late copy at launch %0d not yet reached at %0d", copy.container,
                       out_desc.launch_time, time_bus.monotonic_ns));
    end
    launch_seen[copy.container].push_back(out_desc.launch_time);
    if (out_desc !== copy.desc)
      fail($sformatf("container %0d channel %0d descriptor %h, expected %h", copy.container, copy.channel, out_desc, copy.desc));
    if (out_handles.size() != copy.cells)
      fail($sformatf("container %0d copy in %0d cells, expected %0d", copy.container, out_handles.size(), copy.cells));
    for (int k = 0; k < copy.bytes.size() && k / 32 < out_handles.size(); k++) begin
      byte value = memory[out_handles[k/32]][8*(k%32)+:8];
      if (value !== copy.bytes[k]) begin
        fail($sformatf("container %0d channel %0d byte %0d is %h, expected %h", copy.container, copy.channel, k, value, copy.bytes[k]));
        break;
      end
    end
    foreach (out_handles[c]) owner[out_handles[c]] = CELL_FREE;
    checked++;
  endtask

  // Statistics collector
  always @(posedge clk) begin
    if (rst_n) begin
      if (stat.valid && stat.ready) begin
        logic [15:0] raw;
        string key;
        raw = stat.event_data;
        key = stat_key(stat_set_e'(raw[15:14]), int'(raw[13:6]), int'(raw[5:0]));
        if (stat_seen.exists(key)) stat_seen[key]++;
        else stat_seen[key] = 1;
      end
      stat.ready <= !chance(stall_stat);
    end
  end

  // Register and table access
  task automatic csr_access(bit write, int address, int unsigned data, output int unsigned value, output bit error);
    csr.req_valid <= 1'b1;
    csr.req_write <= write;
    csr.req_addr <= CSR_ADDR_W'(address);
    csr.req_wdata <= data;
    do @(posedge clk); while (!csr.req_ready);
    csr.req_valid <= 1'b0;
    do @(posedge clk); while (!csr.resp_valid);
    value = csr.resp_rdata;
    error = csr.resp_error;
  endtask

  task automatic table_access(bit write, table_id_e table_id, int index, logic [127:0] data, output logic [127:0] value,
                              output bit error);
    tables.req_valid <= 1'b1;
    tables.req_write <= write;
    tables.req_table <= table_id;
    tables.req_index <= TABLE_INDEX_W'(index);
    tables.req_data <= data;
    do @(posedge clk); while (!tables.req_ready);
    tables.req_valid <= 1'b0;
    do @(posedge clk); while (!tables.resp_valid);
    value = tables.resp_data;
    error = tables.resp_error;
  endtask

  task automatic write_map(int stream, logic [5:0] mask, bit enable, int unsigned latency);
    logic [127:0] entry = '0;
    logic [127:0] value;
    bit error;
    entry[5:0] = mask;
    entry[8] = enable;
    entry[63:32] = latency;
    table_access(1, TABLE_RX_MAP, stream, entry, value, error);
    if (error) fail($sformatf("map write %0d refused", stream));
    table_access(0, TABLE_RX_MAP, stream, '0, value, error);
    if (error || value !== entry) fail($sformatf("map %0d reads %h, expected %h", stream, value, entry));
    maps[stream].mask = mask;
    maps[stream].enable = enable;
    maps[stream].latency = latency;
  endtask

  // Reset and bring up
  task automatic reset_block();
    // Hold the block in reset
    generation++;
    in_reset = 1'b1;
    rst_n <= 1'b0;
    operational <= 1'b0;
    fabric_in.valid <= '0;
    csr.req_valid <= 1'b0;
    tables.req_valid <= 1'b0;
    tables.pause_request <= 1'b0;
    repeat (5) @(posedge clk);

    // Clear the models
    for (int c = 0; c < NUM_CELLS; c++) begin
      owner[c] = CELL_FREE;
      written[c] = 0;
    end
    for (int s = 0; s < NUM_STREAMS; s++) maps[s] = '{mask: 6'd0, enable: 1'b0, latency: 0};
    expected.delete();
    alloc_plan.delete();
    alloc_copy_base = 0;
    planned_copies = 0;
    to_send.delete();
    stat_expected.delete();
    stat_seen.delete();
    out_handles.delete();
    sample_pending = 0;
    driven_numbers.delete();
    tail_step_armed = 0;
    tail_step_counting = 0;
    total_good = 0;
    total_bad = 0;
    total_copies = 0;
    total_refused = 0;

    // Release the reset
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;
  endtask

  // Wait for init, then access a register in the first operational clock
  task automatic bring_up();
    int unsigned value;
    bit error;
    int waited = 0;
    while (!init_done) begin
      @(posedge clk);
      waited++;
    end
    if (waited > INIT_SWEEP_CYCLES) fail($sformatf("init took %0d clocks", waited));
    operational <= 1'b1;
    csr_access(0, 1, 0, value, error);
    if (error || value != 0) fail($sformatf("CONTAINERS after init %0d error %0d", value, error));
    $display("[%0d] block operational after %0d clocks", cycle, waited);
  endtask

  // Wait until every copy is out and every cell is back
  task automatic drain(int limit = 200000);
    int waited = 0;
    int owned;
    do begin
      @(posedge clk);
      waited++;
      owned = 0;
      foreach (owner[c]) if (owner[c] != CELL_FREE) owned++;
    end while ((to_send.size() != 0 || owned != 0 || expected.size() != 0) && waited < limit);
    while (expected.size() != 0 && expected[0].refused) begin
      void'(expected.pop_front());
      alloc_copy_base++;
    end
    if (to_send.size() != 0 || owned != 0 || expected.size() != 0)
      fail($sformatf("not drained: %0d to send, %0d cells held, %0d copies missing", to_send.size(), owned, expected.size()));
    repeat (20) @(posedge clk);
  endtask

  task automatic compare_stats();
    foreach (stat_expected[key]) begin
      if (!stat_seen.exists(key) || stat_seen[key] != stat_expected[key])
        fail($sformatf("statistic %s counted %0d, expected %0d", key, stat_seen.exists(key) ? stat_seen[key] : 0, stat_expected[key]));
      else checked++;
    end
    foreach (stat_seen[key]) begin
      if (!stat_expected.exists(key)) fail($sformatf("statistic %s counted %0d, expected none", key, stat_seen[key]));
    end
  endtask

  // Run queued containers, then check copies, cells and counters
  task automatic run_and_check(string label);
    int copies_before = copies_seen;
    drain();
    compare_stats();
    check_counters();
    $display("[%0d] %s: %0d containers sent, %0d copies checked", cycle, label, containers_sent, copies_seen - copies_before);
  endtask

  // Register counters against the model totals
  task automatic check_counters();
    int unsigned value;
    bit error;
    int unsigned wanted[5];
    wanted = '{0, total_good, total_bad, total_copies, total_refused};
    for (int address = 0; address < 5; address++) begin
      csr_access(0, address, 0, value, error);
      if (error || value != wanted[address])
        fail($sformatf("register %0d reads %0d (error %0d), expected %0d", address, value, error, wanted[address]));
      else checked++;
    end
  endtask

  function automatic container_t random_good(int stream, int records);
    record_t list[$];
    for (int r = 0; r < records; r++) list.push_back(any_record());
    return build_container(stream, list);
  endfunction

  `include "tb_unpacker_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);

    // Start idle with a random time
    cycle = 0;
    errors = 0;
    checked = 0;
    gap_in = 0;
    stall_out = 0;
    stall_alloc = 0;
    refuse_alloc = 0;
    stall_write = 0;
    stall_read = 0;
    stall_free = 0;
    stall_stat = 0;
    time_increment = 3;
    time_bus.linear_ns = {$urandom, $urandom};
    time_bus.fraction = '0;
    time_bus.seconds = '0;
    time_bus.nanos = '0;
    time_bus.monotonic_ns = $urandom;
    time_bus.step_valid = 1'b0;
    time_bus.step_offset = '0;
    fabric_in.flit <= '0;

    // Bring the block up and run the test
    reset_block();
    bring_up();
    fork
      drive_input();
    join_none
    run_test();
    disable fork;

    // Report the result
    if (checked == 0 && test_name != "registers") fail("no copy or container was checked");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
