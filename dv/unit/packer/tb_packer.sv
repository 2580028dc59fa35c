// Packer unit testbench

module tb;
  import kgw_pkg::*;

  localparam int unsigned CLOCK_NS = 3;
  localparam int unsigned MAX_CELLS_PER_FRAME = 48;
  localparam longint WATCHDOG_CLOCKS = 3_000_000;
  localparam int unsigned INTAKE_ALLOWANCE_NS = 1_521;

  // Stream table fields
  typedef struct {
    logic [47:0] destination;
    logic [11:0] vid;
    logic [2:0]  pcp;
    logic [1:0]  port_mask;
    logic [2:0]  tc;
    int unsigned max_age;
    int unsigned aging_threshold;
  } stream_setup_t;

  // A record the testbench sent
  typedef struct {
    int          id;
    int          stream;
    int          channel;
    int          length;
    int          cells [3];
    int unsigned intake;
    longint      tail_edge;
    logic [RECORD_MAX_BYTES*8-1:0] bytes;
  } record_t;

  // A slot the calendar model fired
  typedef struct {
    int          port;
    int          stream;
    longint      due;
    longint      edge_seen;
    logic [NUM_PORTS-1:0][2:0] restart_count;
  } fire_t;

  typedef struct {
    int      stream;
    int      mask;
    int      number;
    bit      number_valid;
    int      count;
    int      total_bytes;
    longint  due;
    longint  fire_edge;
    longint  start_edge;
    int      copies_seen;
    bit      abandoned;
    logic [NUM_PORTS-1:0][2:0] restart_count;
  } expect_t;

  expect_t     expects [int];
  int          expect_order [NUM_STREAMS][$];
  logic [7:0]  expect_records [int][$];
  int          next_expect_id;
  int          deficit [NUM_STREAMS][NUM_CAN];
  int          round_pointer [NUM_STREAMS];
  int unsigned previous_monotonic;
  bit          frer_valid_previous;
  bit          frer_taken_previous;
  int          last_expect [NUM_STREAMS];
  bit          abandon_next [NUM_STREAMS];
  int          containers_built;
  int          records_taken;
  int          records_expired;


  int stat_count [3][NUM_STREAMS][64];
  int expect_stat [3][NUM_STREAMS][64];
  bit          check_deadline;
  int          max_fire_latency;
  string       test_name;
  bit          test_running;
  int unsigned seed;
  int          errors;
  longint      edge_count;

  // Back-pressure knobs, in percent of clocks stalled
  int in_gap_pct;
  int out_stall_pct;
  int alloc_stall_pct;
  int write_stall_pct;
  int read_stall_pct;
  int free_stall_pct;
  int frer_stall_pct;
  int stat_stall_pct;
  int max_delay;
  int alloc_latency;
  int read_latency;
  int refuse_allocs;

  logic clk;
  logic rst_n;
  logic operational;
  logic init_done;

  kgw_csr_if csr ();
  kgw_table_if tables ();
  kgw_stat_if stat ();
  kgw_time_if time_bus ();
  kgw_fabric_sink_if fabric_in ();
  kgw_fabric_src_if fabric_out ();
  kgw_buf_if buffer ();
  kgw_cycle_if cycle [NUM_PORTS] ();
  kgw_frer_gen_if frer ();

  kgw_packer u_dut (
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
    .buffer(buffer),
    .cycle(cycle),
    .frer(frer)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic int chance(int pct);
    return (($urandom % 100) < pct) ? 1 : 0;
  endfunction

  task automatic fail(string message);
    $display("ERROR %0s (edge %0d)", message, edge_count);
    errors++;
    if (errors > 20) begin
      $fatal(1, "ERROR too many errors");
    end
  endtask

  // Time and cycle timers

  longint linear;
  int unsigned monotonic;
  longint step_pending;

  assign time_bus.linear_ns = linear;
  assign time_bus.monotonic_ns = monotonic;
  assign time_bus.fraction = '0;
  assign time_bus.seconds = '0;
  assign time_bus.nanos = '0;
  assign time_bus.step_valid = 1'b0;
  assign time_bus.step_offset = '0;

  longint linear_last;
  longint time_high_water;
  longint passed_before_restart;

  always @(posedge clk) begin
    if (linear > time_high_water) begin
      time_high_water <= linear;
    end
  end

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    linear_last <= linear;
    linear <= linear + CLOCK_NS + step_pending;
    monotonic <= monotonic + CLOCK_NS;
    step_pending <= 0;
  end

  logic        timer_running [NUM_PORTS];
  int unsigned timer_cycle [NUM_PORTS];
  longint      timer_base [NUM_PORTS];
  int unsigned timer_lead [NUM_PORTS];
  logic        timer_armed [NUM_PORTS];
  int unsigned timer_next_cycle [NUM_PORTS];
  longint      timer_next_base [NUM_PORTS];
  logic        timer_restart [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_timer
    assign cycle[port].running = timer_running[port];
    assign cycle[port].cycle_time = timer_cycle[port];
    assign cycle[port].base_time = timer_base[port];
    assign cycle[port].packing_lead = timer_lead[port];
    assign cycle[port].change_armed = timer_armed[port];
    assign cycle[port].next_cycle_time = timer_next_cycle[port];
    assign cycle[port].next_base_time = timer_next_base[port];
    assign cycle[port].restart = timer_restart[port];
  end

  // Buffer manager model

  logic [CELL_BITS-1:0] cell_mem [NUM_CELLS];
  bit          cell_used [NUM_CELLS];
  int          free_cells [$];
  int          used_count;

  typedef struct {
    longint due;
    logic   ok;
    int     handle;
  } alloc_resp_t;

  typedef struct {
    longint due;
    int     handle;
  } read_resp_t;

  alloc_resp_t alloc_pipe [$];
  read_resp_t  read_pipe [$];
  int          refused_count;

  function automatic int take_cell();
    int handle;
    if (free_cells.size() == 0) begin
      return -1;
    end
    handle = free_cells.pop_front();
    cell_used[handle] = 1'b1;
    used_count++;
    return handle;
  endfunction

  function automatic void give_cell(int handle);
    if (!cell_used[handle]) begin
      $display("ERROR free of free cell %0d (edge %0d)", handle, edge_count);
      errors++;
    end
    cell_used[handle] = 1'b0;
    used_count--;
    free_cells.push_back(handle);
  endfunction

  task automatic buffer_reset();
    free_cells.delete();
    for (int handle = 0; handle < NUM_CELLS; handle++) begin
      cell_used[handle] = 1'b0;
      free_cells.push_back(handle);
    end
    used_count = 0;
    alloc_pipe.delete();
    read_pipe.delete();
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer.alloc_ready <= 1'b0;
      buffer.alloc_resp_valid <= 1'b0;
      buffer.write_ready <= 1'b0;
      buffer.read_ready <= 1'b0;
      buffer.read_resp_valid <= 1'b0;
      buffer.free_ready <= 1'b0;
      buffer.link_write_ready <= 1'b0;
      buffer.link_read_ready <= 1'b0;
      buffer.link_resp_valid <= 1'b0;
    end else begin
      // Answer allocations in order
      if (buffer.alloc_valid && buffer.alloc_ready) begin
        alloc_resp_t response;
        longint last_due;
        last_due = (alloc_pipe.size() != 0) ? alloc_pipe[$].due : 0;
        response.due = edge_count + 1 + ($urandom % (max_delay + 1));
        if (alloc_latency > 0) begin
          response.due = edge_count + alloc_latency;
        end
        if (response.due <= last_due) begin
          response.due = last_due + 1;
        end
        if (refuse_allocs > 0) begin
          int stream;
          refuse_allocs--;
          response.ok = 1'b0;
          response.handle = 0;
          stream = int'(buffer.alloc_account);
          // Hand a refusal in the clock that starts a container to that container, because the
          // slot model of the same clock edge may run after this block
          if (frer.req_valid && int'(frer.req_stream) == stream
              && (!frer_valid_previous || frer_taken_previous)
              && !(expects.exists(last_expect[stream])
                   && expects[last_expect[stream]].start_edge == edge_count)) begin
            abandon_next[stream] = 1;
          end else if (expects.exists(last_expect[stream]) && !expects[last_expect[stream]].abandoned) begin
            expect_t entry;
            entry = expects[last_expect[stream]];
            entry.abandoned = 1;
            expects[last_expect[stream]] = entry;
            expect_stat[STAT_SET_STREAM][stream][DROP_NO_BUFFER]++;
          end
          refused_count++;
        end else begin
          response.handle = take_cell();
          response.ok = (response.handle >= 0);
          if (!response.ok) begin
            response.handle = 0;
          end
        end
        alloc_pipe.push_back(response);
      end
      buffer.alloc_resp_valid <= 1'b0;
      if (alloc_pipe.size() != 0 && alloc_pipe[0].due <= edge_count) begin
        alloc_resp_t response;
        response = alloc_pipe.pop_front();
        buffer.alloc_resp_valid <= 1'b1;
        buffer.alloc_resp_ok <= response.ok;
        buffer.alloc_resp_handle <= cell_t'(response.handle);
      end
      buffer.alloc_ready <= !chance(alloc_stall_pct);

      // Whole-cell writes
      if (buffer.write_valid && buffer.write_ready) begin
        if (!cell_used[buffer.write_handle]) begin
          fail($sformatf("write to free cell %0d", buffer.write_handle));
        end
        cell_mem[buffer.write_handle] = buffer.write_data;
      end
      buffer.write_ready <= !chance(write_stall_pct);

      // Answer reads in order
      if (buffer.read_valid && buffer.read_ready) begin
        read_resp_t response;
        longint last_due;
        last_due = (read_pipe.size() != 0) ? read_pipe[$].due : 0;
        if (!cell_used[buffer.read_handle]) begin
          fail($sformatf("read of free cell %0d", buffer.read_handle));
        end
        response.due = edge_count + 1 + ($urandom % (max_delay + 1));
        if (read_latency > 0) begin
          response.due = edge_count + read_latency;
        end
        if (response.due <= last_due) begin
          response.due = last_due + 1;
        end
        response.handle = int'(buffer.read_handle);
        read_pipe.push_back(response);
      end
      buffer.read_resp_valid <= 1'b0;
      if (read_pipe.size() != 0 && read_pipe[0].due <= edge_count) begin
        read_resp_t response;
        response = read_pipe.pop_front();
        buffer.read_resp_valid <= 1'b1;
        buffer.read_resp_data <= cell_mem[response.handle];
      end
      buffer.read_ready <= !chance(read_stall_pct);

      // Frees
      if (buffer.free_valid && buffer.free_ready) begin
        give_cell(int'(buffer.free_handle));
      end
      buffer.free_ready <= !chance(free_stall_pct);

      if (buffer.link_write_valid || buffer.link_read_valid) begin
        fail("packer used the buffer link RAM");
      end
    end
  end

  // FRER generator model and statistics collector

  int unsigned frer_counter [NUM_STREAMS];
  typedef struct {
    longint due;
    int     number;
  } frer_resp_t;
  frer_resp_t frer_pipe [$];


  always @(posedge clk) begin
    if (!rst_n) begin
      frer.req_ready <= 1'b0;
      frer.resp_valid <= 1'b0;
      stat.ready <= 1'b0;
    end else begin
      frer.resp_valid <= 1'b0;
      if (frer_pipe.size() != 0 && frer_pipe[0].due <= edge_count) begin
        frer_resp_t response;
        response = frer_pipe.pop_front();
        frer.resp_valid <= 1'b1;
        frer.resp_sequence <= 16'(response.number);
      end
      frer.req_ready <= !chance(frer_stall_pct);

      if (stat.valid && stat.ready) begin
        stat_count[int'(stat.event_data.set)][int'(stat.event_data.index)][int'(stat.event_data.counter)]++;
      end
      stat.ready <= !chance(stat_stall_pct);
    end
  end

  // Configuration as the testbench wrote it

  stream_setup_t setup [NUM_STREAMS];
  int            quanta [NUM_CAN];
  logic [47:0]   source_mac [NUM_PORTS];
  int unsigned   calendar_offset [NUM_PORTS][2][512];
  int            calendar_stream [NUM_PORTS][2][512];
  int            calendar_length [NUM_PORTS][2];
  int            model_bank [NUM_PORTS];

  // Register and table access

  // Register and table requests go through one agent, so each access is written once
  typedef struct {
    bit           is_table;
    bit           write;
    int           addr;
    table_id_e    table_id;
    logic [127:0] wdata;
  } access_t;

  access_t      access_queue [$];
  logic [127:0] access_rdata [int];
  bit           access_error [int];
  int           access_issued;
  int           access_done;

  task automatic csr_access(input bit write, input int addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    access_t request;
    int ticket;
    request.is_table = 0;
    request.write = write;
    request.addr = addr;
    request.table_id = TABLE_CAN_EXACT;
    request.wdata = 128'(wdata);
    ticket = access_issued++;
    access_queue.push_back(request);
    wait (access_done > ticket);
    rdata = access_rdata[ticket][31:0];
    error = access_error[ticket];
  endtask

  initial begin
    access_issued = 0;
    access_done = 0;
    forever begin
      access_t request;
      wait (access_queue.size() != 0);
      request = access_queue.pop_front();
      @(posedge clk);
      if (request.is_table) begin
        tables.req_valid <= 1'b1;
        tables.req_write <= request.write;
        tables.req_table <= request.table_id;
        tables.req_index <= TABLE_INDEX_W'(request.addr);
        tables.req_data <= request.wdata;
        do @(posedge clk); while (!tables.req_ready);
        tables.req_valid <= 1'b0;
        while (!tables.resp_valid) @(posedge clk);
        access_rdata[access_done] = tables.resp_data;
        access_error[access_done] = tables.resp_error;
      end else begin
        csr.req_valid <= 1'b1;
        csr.req_write <= request.write;
        csr.req_addr <= CSR_ADDR_W'(request.addr);
        csr.req_wdata <= request.wdata[31:0];
        do @(posedge clk); while (!csr.req_ready);
        csr.req_valid <= 1'b0;
        while (!csr.resp_valid) @(posedge clk);
        access_rdata[access_done] = 128'(csr.resp_rdata);
        access_error[access_done] = csr.resp_error;
      end
      access_done++;
    end
  end

  task automatic csr_write(int addr, logic [31:0] wdata, bit expect_error = 0);
    logic [31:0] rdata;
    bit error;
    csr_access(1, addr, wdata, rdata, error);
    if (error != expect_error) begin
      fail($sformatf("register write 0x%03x answered error=%0d", addr, error));
    end
  endtask

  task automatic csr_read(int addr, output logic [31:0] rdata);
    bit error;
    csr_access(0, addr, '0, rdata, error);
    if (error) begin
      fail($sformatf("register read 0x%03x answered an error", addr));
    end
  endtask

  task automatic table_access(input bit write, input table_id_e table_id, input int index,
                              input logic [127:0] wdata, output logic [127:0] rdata, output bit error);
    access_t request;
    int ticket;
    request.is_table = 1;
    request.write = write;
    request.addr = index;
    request.table_id = table_id;
    request.wdata = wdata;
    ticket = access_issued++;
    access_queue.push_back(request);
    wait (access_done > ticket);
    rdata = access_rdata[ticket];
    error = access_error[ticket];
  endtask

  function automatic logic [127:0] stream_entry(stream_setup_t entry);
    logic [127:0] data;
    data = '0;
    data[47:0] = entry.destination;
    data[59:48] = entry.vid;
    data[62:60] = entry.pcp;
    data[65:64] = entry.port_mask;
    data[70:68] = entry.tc;
    data[99:72] = entry.max_age[27:0];
    data[127:100] = entry.aging_threshold[27:0];
    return data;
  endfunction

  task automatic write_stream(int stream, stream_setup_t entry);
    logic [127:0] rdata;
    bit error;
    table_access(1, TABLE_PACKER_STREAM, stream, stream_entry(entry), rdata, error);
    if (error) begin
      fail($sformatf("stream %0d write refused", stream));
    end
    setup[stream] = entry;
  endtask

  task automatic write_slot(int port, int index, int unsigned offset, int stream, bit expect_error = 0);
    logic [127:0] rdata;
    bit error;
    table_access(1, port ? TABLE_CALENDAR_B : TABLE_CALENDAR_A, index,
                 {88'd0, 8'(stream), offset}, rdata, error);
    if (error != expect_error) begin
      fail($sformatf("calendar %0d slot %0d write answered error=%0d", port, index, error));
    end
    if (!error) begin
      calendar_offset[port][1 - model_bank[port]][index] = offset;
      calendar_stream[port][1 - model_bank[port]][index] = stream;
    end
  endtask

  task automatic write_calendar_length(int port, int length, bit expect_error = 0);
    csr_write(port ? 'h012 : 'h010, length, expect_error);
    if (!expect_error) begin
      calendar_length[port][1 - model_bank[port]] = length;
    end
  endtask

  task automatic set_source_mac(int port, logic [47:0] mac);
    csr_write(port ? 'h003 : 'h001, mac[31:0]);
    csr_write(port ? 'h004 : 'h002, {16'd0, mac[47:32]});
    source_mac[port] = mac;
  endtask

  task automatic set_quantum(int channel, int value);
    csr_write('h008 + channel, value);
    quanta[channel] = value;
  endtask

  // Send CAN records into the packer sink

  flit_t       in_flits [$];
  int          in_record_ids [$];
  record_t     records [int];
  int          next_record_id;
  record_t     queues [NUM_STREAMS][NUM_CAN][$];
  int          hold_stream;

  always @(posedge clk) begin
    if (!rst_n) begin
      fabric_in.valid <= '0;
    end else begin
      if (fabric_in.valid[VC_SCHEDULED] && fabric_in.ready[VC_SCHEDULED]) begin
        flit_t sent;
        sent = in_flits.pop_front();
        if (sent.tail) begin
          record_t record;
          int id;
          id = in_record_ids.pop_front();
          record = records[id];
          record.tail_edge = edge_count;
          records[id] = record;
          queues[record.stream][record.channel].push_back(record);
        end
        fabric_in.valid[VC_SCHEDULED] <= 1'b0;
        if (in_flits.size() != 0 && !chance(in_gap_pct)) begin
          fabric_in.valid[VC_SCHEDULED] <= 1'b1;
          fabric_in.flit[VC_SCHEDULED] <= in_flits[0];
        end
      end else if (!fabric_in.valid[VC_SCHEDULED]) begin
        if (in_flits.size() != 0 && !chance(in_gap_pct)) begin
          fabric_in.valid[VC_SCHEDULED] <= 1'b1;
          fabric_in.flit[VC_SCHEDULED] <= in_flits[0];
        end
      end
      fabric_in.valid[VC_BEST_EFFORT] <= 1'b0;
    end
  end

  // Build one record in cells and queue its packet
  task automatic send_record(int stream, int channel, int dlc, bit fdf, int age_ns = 0);
    record_t record;
    desc_packer_t desc;
    int data_bytes;
    int cell_count;
    data_bytes = dlc_to_bytes(4'(dlc), fdf);
    record.id = next_record_id++;
    record.stream = stream;
    record.channel = channel;
    record.length = 12 + ((data_bytes + 3) / 4) * 4;
    record.intake = monotonic - age_ns;
    record.bytes = '0;
    record.bytes[7:0] = 8'(record.length);
    record.bytes[15:8] = {3'(channel), 1'b1, fdf, 1'b0, 1'b0, 1'b0};
    record.bytes[23:16] = {4'(dlc), 4'd0};
    record.bytes[63:32] = swap32(32'($urandom) & 32'h1FFF_FFFF);
    record.bytes[95:64] = swap32(32'(linear));
    for (int index = 0; index < data_bytes; index++) begin
      record.bytes[8*(12+index)+:8] = 8'($urandom);
    end
    cell_count = (record.length + CELL_BYTES - 1) / CELL_BYTES;
    for (int index = 0; index < cell_count; index++) begin
      record.cells[index] = take_cell();
      if (record.cells[index] < 0) begin
        $fatal(1, "ERROR testbench ran out of cells");
      end
      cell_mem[record.cells[index]] = CELL_BITS'(record.bytes >> (CELL_BITS * index));
    end
    desc = '0;
    desc.stream = stream_t'(stream);
    desc.channel = can_ch_t'(channel);
    desc.length = RECORD_LEN_W'(record.length);
    desc.sof_time = 32'(linear);
    desc.intake_age = record.intake;
    records[record.id] = record;
    for (int index = 0; index < cell_count; index++) begin
      flit_t flit;
      flit = '0;
      flit.endpoint = SRC_CAN_INGRESS;
      flit.head = (index == 0);
      flit.tail = (index == cell_count - 1);
      flit.handle = cell_t'(record.cells[index]);
      flit.desc = (index == 0) ? desc_t'(desc) : '0;
      in_flits.push_back(flit);
    end
    in_record_ids.push_back(record.id);
  endtask

  function automatic int random_dlc();
    return $urandom % 16;
  endfunction

  // Calendar model
  // Slot i of cycle n fires when time plus the firing lead reaches start(n) + offset(i). The
  // firing lead is the packing lead less the intake allowance, and never below 0.

  bit          model_running [NUM_PORTS];
  longint      model_start [NUM_PORTS];
  longint      model_cycle [NUM_PORTS];
  int          model_index [NUM_PORTS];
  bit          model_swapped [NUM_PORTS];
  bit          model_armed_before [NUM_PORTS];
  bit          model_pending [NUM_PORTS];
  longint      model_pending_base [NUM_PORTS];
  longint      model_pending_cycle [NUM_PORTS];
  bit          model_fired_any [NUM_PORTS];
  longint      model_last_fired [NUM_PORTS];
  bit          model_replay [NUM_PORTS];
  longint      model_replay_limit [NUM_PORTS];
  longint      model_replay_floor [NUM_PORTS];
  fire_t       fires [NUM_STREAMS][$];
  logic [NUM_PORTS-1:0][2:0] model_restart_count;
  bit          restart_counts_seen [NUM_PORTS][8];
  longint      fire_log_edge [$];
  int          fire_log_stream [$];
  longint      fire_log_due [$];

  // Take the allowance off the lead, down to 0
  function automatic longint firing_lead(int port);
    return (timer_lead[port] > INTAKE_ALLOWANCE_NS) ? timer_lead[port] - INTAKE_ALLOWANCE_NS : 0;
  endfunction

  function automatic void model_start_port(int port, longint now_shifted);
    longint base;
    longint period;
    base = timer_base[port];
    period = timer_cycle[port];
    if (now_shifted <= base) begin
      model_start[port] = base;
    end else begin
      longint remainder;
      remainder = (now_shifted - base) % period;
      model_start[port] = now_shifted - remainder + ((remainder != 0) ? period : 0);
    end
    model_cycle[port] = period;
    model_index[port] = 0;
    model_running[port] = 1;
    // Slots after the time before the step, up to the last one fired, are not built again
    model_replay[port] = model_fired_any[port];
    model_replay_limit[port] = model_last_fired[port];
    model_replay_floor[port] = (linear_last > linear) ? linear_last : linear;
    passed_before_restart = time_high_water;
  endfunction

  always @(posedge clk) begin
    if (rst_n && operational) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        longint shifted;
        int guard;
        shifted = linear + firing_lead(port);
        // Swap with a restart to a change that the timer took before the counter swapped, or
        // keep it pending until the counter reaches the base time
        if (model_armed_before[port] && !timer_armed[port] && !model_swapped[port] && timer_running[port]) begin
          model_pending[port] = 1;
          model_pending_base[port] = timer_next_base[port];
          model_pending_cycle[port] = timer_next_cycle[port];
        end
        if (model_pending[port] && timer_restart[port]) begin
          model_bank[port] = 1 - model_bank[port];
          model_pending[port] = 0;
        end
        model_armed_before[port] = timer_armed[port];
        if (!timer_armed[port]) begin
          model_swapped[port] = 0;
        end

        // Swap to the first change the firing lead before the timer runs
        // A forward step can make the timer take the first change before the counter swaps. The
        // counter then keeps it pending and swaps at the same base time.
        if (!model_running[port] && !model_swapped[port]
            && ((!timer_running[port] && timer_armed[port]) || model_pending[port])) begin
          longint first_base;
          first_base = model_pending[port] ? model_pending_base[port] : timer_next_base[port];
          if (shifted >= first_base) begin
            model_bank[port] = 1 - model_bank[port];
            model_swapped[port] = 1;
            model_start[port] = first_base;
            model_cycle[port] = model_pending[port] ? model_pending_cycle[port] : timer_next_cycle[port];
            model_pending[port] = 0;
            model_index[port] = 0;
            model_running[port] = 1;
          end
        end

        guard = 0;
        while (model_running[port] && guard < 64) begin
          bit armed;
          longint next_base;
          longint next_cycle;
          int bank;
          guard++;
          armed = (timer_armed[port] && !model_swapped[port]) || model_pending[port];
          next_base = model_pending[port] ? model_pending_base[port] : timer_next_base[port];
          next_cycle = model_pending[port] ? model_pending_cycle[port] : timer_next_cycle[port];
          bank = model_bank[port];
          if (model_index[port] < calendar_length[port][bank]) begin
            longint due;
            due = model_start[port] + calendar_offset[port][bank][model_index[port]];
            if (armed && due >= next_base) begin
              if (shifted >= next_base) begin
                model_bank[port] = 1 - bank;
                model_swapped[port] = 1;
                model_pending[port] = 0;
                model_start[port] = next_base;
                model_cycle[port] = next_cycle;
                model_index[port] = 0;
                continue;
              end
              break;
            end
            if (model_replay[port] && due <= model_replay_limit[port] && due > model_replay_floor[port]) begin
              model_index[port]++;
              continue;
            end
            if (shifted >= due) begin
              fire_t fire;
              fire.port = port;
              fire.stream = calendar_stream[port][bank][model_index[port]];
              fire.due = due;
              fire.edge_seen = edge_count;
              fire.restart_count = model_restart_count;
              fires[fire.stream].push_back(fire);
              fire_log_edge.push_back(edge_count);
              fire_log_stream.push_back(fire.stream);
              fire_log_due.push_back(due);
              model_fired_any[port] = 1;
              model_last_fired[port] = due;
              model_index[port]++;
              continue;
            end
            break;
          end else begin
            longint next_start;
            next_start = model_start[port] + model_cycle[port];
            if (armed && next_start >= next_base) begin
              if (shifted >= next_base) begin
                model_bank[port] = 1 - bank;
                model_swapped[port] = 1;
                model_pending[port] = 0;
                model_start[port] = next_base;
                model_cycle[port] = next_cycle;
                model_index[port] = 0;
                continue;
              end
              break;
            end
            if (shifted >= model_start[port]) begin
              model_start[port] = next_start;
              model_index[port] = 0;
              continue;
            end
            break;
          end
        end
      end
    end

    // Count the restart pulses of each port, after the slots of this clock took the counts
    if (!rst_n) begin
      model_restart_count = '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (timer_restart[port]) begin
          model_restart_count[port]++;
        end
      end
    end
  end

  // Selection model, run when a slot's sequence request appears

  function automatic int unsigned age_of(record_t record, int unsigned now);
    int signed difference;
    difference = int'(now - record.intake);
    return (difference < 0) ? 0 : difference;
  endfunction

  function automatic void expire_heads(int stream, int unsigned now, ref int eligible [NUM_CAN]);
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      while (eligible[channel] > 0 && setup[stream].max_age != 0
             && age_of(queues[stream][channel][0], now) > setup[stream].max_age) begin
        void'(queues[stream][channel].pop_front());
        eligible[channel]--;
        expect_stat[STAT_SET_STREAM][stream][DROP_EXPIRED]++;
        expect_stat[STAT_SET_CHANNEL][channel][DROP_EXPIRED]++;
        records_expired++;
      end
    end
  endfunction

  function automatic void model_slot(int stream, int unsigned now, longint start_edge);
    int eligible [NUM_CAN];
    bit blocked [NUM_CAN];
    int count;
    int total;
    int id;
    int current;
    bit visiting;
    int last_take;
    expect_t entry;
    stream_setup_t config_entry;
    config_entry = setup[stream];

    id = next_expect_id++;
    entry.stream = stream;
    entry.mask = config_entry.port_mask;
    entry.number_valid = 0;
    entry.copies_seen = 0;
    entry.abandoned = 0;
    entry.start_edge = start_edge;
    if (abandon_next[stream]) begin
      entry.abandoned = 1;
      expect_stat[STAT_SET_STREAM][stream][DROP_NO_BUFFER]++;
      abandon_next[stream] = 0;
    end
    if (fires[stream].size() == 0) begin
      $display("ERROR stream %0d built without a fired slot (edge %0d)", stream, edge_count);
      errors++;
      entry.due = 0;
      entry.fire_edge = 0;
      entry.restart_count = '0;
    end else begin
      fire_t fire;
      fire = fires[stream].pop_front();
      entry.due = fire.due;
      entry.fire_edge = fire.edge_seen;
      entry.restart_count = fire.restart_count;
    end
    expect_records[id] = {};

    for (int channel = 0; channel < NUM_CAN; channel++) begin
      eligible[channel] = 0;
      blocked[channel] = 0;
      for (int index = 0; index < queues[stream][channel].size(); index++) begin
        if (queues[stream][channel][index].tail_edge < start_edge) begin
          eligible[channel]++;
        end
      end
    end

    // A record is checked for expiry whenever it is at the head of its queue
    expire_heads(stream, now, eligible);

    count = 0;
    total = 0;

    // Aged heads first, oldest first
    while (1) begin
      int best;
      int unsigned best_age;
      expire_heads(stream, now, eligible);
      best = -1;
      best_age = 0;
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        if (eligible[channel] > 0 && !blocked[channel] && config_entry.aging_threshold != 0) begin
          int unsigned record_age;
          record_age = age_of(queues[stream][channel][0], now);
          if (record_age > config_entry.aging_threshold && (best < 0 || record_age > best_age)) begin
            best = channel;
            best_age = record_age;
          end
        end
      end
      if (best < 0) begin
        break;
      end
      if (count < CONTAINER_MAX_RECORDS
          && total + queues[stream][best][0].length <= CONTAINER_MAX_RECORD_BYTES) begin
        record_t record;
        record = queues[stream][best].pop_front();
        eligible[best]--;
        for (int index = 0; index < record.length; index++) begin
          expect_records[id].push_back(record.bytes[8*index+:8]);
        end
        count++;
        total += record.length;
      end else begin
        blocked[best] = 1;
      end
    end

    // Byte-deficit round robin
    current = round_pointer[stream];
    visiting = 0;
    last_take = -1;
    while (1) begin
      bit all_done;
      expire_heads(stream, now, eligible);
      all_done = 1;
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        if (eligible[channel] > 0 && !blocked[channel]) begin
          all_done = 0;
        end
      end
      if (all_done) begin
        break;
      end
      if (eligible[current] == 0 || blocked[current]) begin
        current = (current + 1) % NUM_CAN;
        visiting = 0;
      end else begin
        bit fits;
        int length;
        length = queues[stream][current][0].length;
        fits = (count < CONTAINER_MAX_RECORDS) && (total + length <= CONTAINER_MAX_RECORD_BYTES);
        if (!visiting) begin
          if (!fits) begin
            blocked[current] = 1;
          end else begin
            deficit[stream][current] += quanta[current];
            visiting = 1;
          end
        end else if (length > deficit[stream][current]) begin
          current = (current + 1) % NUM_CAN;
          visiting = 0;
        end else if (!fits) begin
          blocked[current] = 1;
        end else begin
          record_t record;
          record = queues[stream][current].pop_front();
          eligible[current]--;
          deficit[stream][current] -= length;
          for (int index = 0; index < record.length; index++) begin
            expect_records[id].push_back(record.bytes[8*index+:8]);
          end
          count++;
          total += length;
          last_take = current;
        end
      end
    end
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      if (eligible[channel] == 0) begin
        deficit[stream][channel] = 0;
      end
    end
    if (last_take >= 0) begin
      round_pointer[stream] = (last_take + 1) % NUM_CAN;
    end

    if (max_fire_latency > 0 && start_edge - entry.fire_edge > max_fire_latency) begin
      $display("ERROR stream %0d build started %0d clocks after its slot fired (edge %0d)", stream,
               start_edge - entry.fire_edge, edge_count);
      errors++;
    end
    entry.count = count;
    entry.total_bytes = total;
    expects[id] = entry;
    expect_order[stream].push_back(id);
    last_expect[stream] = id;
    expect_stat[STAT_SET_STREAM][stream][STAT_CONTAINERS]++;
    if (count == 0) begin
      expect_stat[STAT_SET_STREAM][stream][STAT_EMPTY_CONTAINERS]++;
    end
    containers_built++;
    records_taken += count;
  endfunction

  // Mark the slot's snapshot at each new sequence request
  always @(posedge clk) begin
    if (!rst_n) begin
      frer_valid_previous <= 0;
      frer_taken_previous <= 0;
    end else begin
      if (frer.req_valid && (!frer_valid_previous || frer_taken_previous)) begin
        model_slot(int'(frer.req_stream), previous_monotonic, edge_count);
      end
      if (frer.req_valid && frer.req_ready) begin
        frer_resp_t response;
        int stream;
        longint last_due;
        stream = int'(frer.req_stream);
        last_due = (frer_pipe.size() != 0) ? frer_pipe[$].due : 0;
        response.due = edge_count + 1 + ($urandom % (max_delay + 1));
        if (response.due <= last_due) begin
          response.due = last_due + 1;
        end
        response.number = int'(frer_counter[stream][15:0]);
        frer_counter[stream]++;
        frer_pipe.push_back(response);
        if (expects.exists(last_expect[stream])) begin
          expect_t entry;
          entry = expects[last_expect[stream]];
          entry.number = response.number;
          entry.number_valid = 1;
          expects[last_expect[stream]] = entry;
        end
      end
      frer_valid_previous <= frer.req_valid;
      frer_taken_previous <= frer.req_valid && frer.req_ready;
    end
    previous_monotonic = monotonic;
  end

  // Collect, check and free every container copy

  int          out_cells [$];
  desc_eth_egress_t out_desc;
  int          out_sink;
  longint      out_head_edge;
  int          copies_received;
  longint      build_time_max;
  longint      copy_tail_edge [int][NUM_PORTS];
  int          copies_by_time [NUM_STREAMS][time_t];

  task automatic check_copy(int port, desc_eth_egress_t desc, int cells [$]);
    logic [7:0] frame [$];
    int stream;
    int id;
    expect_t entry;
    int length;
    logic [47:0] destination;

    stream = int'(desc.stream);
    length = int'(desc.length);
    for (int cell_index = 0; cell_index < cells.size(); cell_index++) begin
      for (int index = 0; index < CELL_BYTES; index++) begin
        frame.push_back(cell_mem[cells[cell_index]][8*index+:8]);
      end
    end
    if (cells.size() != (length + CELL_BYTES - 1) / CELL_BYTES) begin
      fail($sformatf("copy of %0d bytes in %0d cells", length, cells.size()));
      return;
    end
    if (expect_order[stream].size() == 0) begin
      fail($sformatf("unexpected container for stream %0d on port %0d", stream, port));
      return;
    end
    id = expect_order[stream][0];
    while (expects[id].abandoned) begin
      void'(expect_order[stream].pop_front());
      if (expect_order[stream].size() == 0) begin
        fail($sformatf("unexpected container for stream %0d", stream));
        return;
      end
      id = expect_order[stream][0];
    end
    entry = expects[id];

    if (!entry.mask[port]) begin
      fail($sformatf("stream %0d sent to port %0d outside its mask", stream, port));
    end
    if (length != ((40 + entry.total_bytes < 60) ? 60 : 40 + entry.total_bytes)) begin
      fail($sformatf("stream %0d length %0d, expected %0d record bytes", stream, length, entry.total_bytes));
    end
    if (desc.tc != setup[stream].tc || desc.from_host || desc.timestamp_request
        || desc.container_time != 32'(entry.due)) begin
      fail($sformatf("stream %0d descriptor fields wrong (time %0d, expected %0d)",
                     stream, desc.container_time, 32'(entry.due)));
    end
    if (desc.restart_count != entry.restart_count[port] || desc.reserved != '0 || desc.reserved_low != '0) begin
      fail($sformatf("stream %0d copy for port %0d: restart count %0d, expected %0d, reserved bits %h %h", stream,
                     port, desc.restart_count, entry.restart_count[port], desc.reserved, desc.reserved_low));
    end
    restart_counts_seen[port][desc.restart_count] = 1'b1;

    destination = setup[stream].destination;
    for (int index = 0; index < 6; index++) begin
      if (frame[index] != destination[8*(5-index)+:8] || frame[6+index] != source_mac[port][8*(5-index)+:8]) begin
        fail($sformatf("stream %0d MAC byte %0d wrong", stream, index));
        break;
      end
    end
    if (frame[12] != 8'h81 || frame[13] != 8'h00 || frame[14] != {setup[stream].pcp, 1'b0, setup[stream].vid[11:8]}
        || frame[15] != setup[stream].vid[7:0] || frame[16] != 8'hF1 || frame[17] != 8'hC1
        || frame[18] != 0 || frame[19] != 0 || frame[22] != 8'h88 || frame[23] != 8'hB5) begin
      fail($sformatf("stream %0d tag or EtherType bytes wrong", stream));
    end
    if (!entry.number_valid || {frame[20], frame[21]} != 16'(entry.number)) begin
      fail($sformatf("stream %0d sequence %0d, expected %0d", stream, {frame[20], frame[21]}, entry.number));
    end
    if (frame[24] != 1 || frame[25] != 0 || frame[26] != 8'(stream) || frame[27] != 8'(entry.count)
        || {frame[28], frame[29]} != 16'(entry.total_bytes) || frame[30] != 0 || frame[31] != 0) begin
      fail($sformatf("stream %0d header: count %0d bytes %0d, expected %0d and %0d", stream,
                     frame[27], {frame[28], frame[29]}, entry.count, entry.total_bytes));
    end
    for (int index = 0; index < 8; index++) begin
      if (frame[32+index] != 8'(entry.due >> (8 * (7 - index)))) begin
        fail($sformatf("stream %0d container time byte %0d wrong", stream, index));
        break;
      end
    end
    for (int index = 0; index < entry.total_bytes; index++) begin
      if (frame[40+index] != expect_records[id][index]) begin
        fail($sformatf("stream %0d record byte %0d is %02x, expected %02x", stream, index,
                       frame[40+index], expect_records[id][index]));
        break;
      end
    end
    for (int index = 40 + entry.total_bytes; index < length; index++) begin
      if (frame[index] != 0) begin
        fail($sformatf("stream %0d padding byte %0d not zero", stream, index));
        break;
      end
    end

    // A container time may come round again only if it had passed before the last restart
    if (copies_by_time[stream].exists(desc.container_time)
        && copies_by_time[stream][desc.container_time] >= $countones(entry.mask)
        && longint'(desc.container_time) > (passed_before_restart & 64'hFFFF_FFFF)) begin
      fail($sformatf("stream %0d built twice for container time %0d", stream, desc.container_time));
    end
    copies_by_time[stream][desc.container_time]++;

    copy_tail_edge[id][port] = edge_count;
    if (edge_count - entry.fire_edge > build_time_max) begin
      build_time_max = edge_count - entry.fire_edge;
    end
    if (check_deadline && linear >= entry.due) begin
      fail($sformatf("stream %0d copy for port %0d finished after its container time", stream, port));
    end

    entry.copies_seen++;
    expects[id] = entry;
    if (entry.copies_seen == $countones(entry.mask)) begin
      void'(expect_order[stream].pop_front());
      expect_records.delete(id);
    end
    copies_received++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      fabric_out.ready <= '0;
      out_cells.delete();
    end else begin
      if (fabric_out.valid[VC_BEST_EFFORT]) begin
        fail("container on the best-effort channel");
      end
      if (fabric_out.valid[VC_SCHEDULED] && fabric_out.ready[VC_SCHEDULED]) begin
        flit_t flit;
        flit = fabric_out.flit[VC_SCHEDULED];
        if (flit.head) begin
          out_cells.delete();
          out_desc = desc_eth_egress_t'(flit.desc);
          out_sink = int'(flit.endpoint);
          out_head_edge = edge_count;
        end else if (int'(flit.endpoint) != out_sink) begin
          fail("flit changed sink inside a packet");
        end
        out_cells.push_back(int'(flit.handle));
        if (flit.tail) begin
          check_copy((out_sink == SINK_ETH_EGRESS_B) ? 1 : 0, out_desc, out_cells);
          foreach (out_cells[index]) begin
            give_cell(out_cells[index]);
          end
          out_cells.delete();
        end
      end
      fabric_out.ready[VC_SCHEDULED] <= !chance(out_stall_pct);
      fabric_out.ready[VC_BEST_EFFORT] <= 1'b1;
    end
  end

  // Sequences

  task automatic apply_reset();
    rst_n <= 1'b0;
    operational <= 1'b0;
    csr.req_valid <= 1'b0;
    tables.req_valid <= 1'b0;
    tables.pause_request <= 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      timer_running[port] = 1'b0;
      timer_armed[port] = 1'b0;
      timer_restart[port] = 1'b0;
      model_running[port] = 0;
      model_bank[port] = 0;
      model_armed_before[port] = 0;
      model_pending[port] = 0;
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        copies_by_time[stream].delete();
      end
      model_fired_any[port] = 0;
      model_replay[port] = 0;
      calendar_length[port][0] = 0;
      calendar_length[port][1] = 0;
    end
    repeat (4) @(posedge clk);
    buffer_reset();
    in_flits.delete();
    in_record_ids.delete();
    frer_pipe.delete();
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        queues[stream][channel].delete();
        deficit[stream][channel] = 0;
      end
      round_pointer[stream] = 0;
      fires[stream].delete();
      expect_order[stream].delete();
      setup[stream] = '{default: 0};
    end
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      quanta[channel] = 128;
    end
    source_mac[0] = '0;
    source_mac[1] = '0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Wait for the init sweep, then open the unit in the same clock it reports done
  task automatic wait_init();
    longint start;
    start = edge_count;
    while (!init_done) begin
      @(posedge clk);
      if (edge_count - start > INIT_SWEEP_CYCLES + 8) begin
        $fatal(1, "ERROR init sweep did not finish within %0d clocks", INIT_SWEEP_CYCLES);
      end
    end
    $display("init sweep took %0d clocks", edge_count - start);
    operational <= 1'b1;
  endtask

  task automatic start_timer(int port, int unsigned cycle_ns, longint base, int unsigned lead);
    timer_cycle[port] = cycle_ns;
    timer_base[port] = base;
    timer_lead[port] = lead;
    timer_armed[port] = 1'b0;
    timer_restart[port] = 1'b0;
    @(negedge clk);
    timer_running[port] = 1'b1;
    model_start_port(port, linear + firing_lead(port));
  endtask

  // Idle the timer model as it comes out of reset
  task automatic idle_timer(int port, int unsigned lead);
    timer_cycle[port] = 1_000_000;
    timer_base[port] = 0;
    timer_lead[port] = lead;
    timer_armed[port] = 1'b0;
    timer_restart[port] = 1'b0;
  endtask

  // Arm a change, then drop it a lead after the swap as the cycle timer does
  task automatic arm_change(int port, int unsigned cycle_ns, longint base);
    @(negedge clk);
    timer_next_cycle[port] = cycle_ns;
    timer_next_base[port] = base;
    timer_armed[port] = 1'b1;
  endtask

  // Take the change at its base time and run, unless a reset or a stop dropped it
  task automatic finish_change(int port);
    while (linear < timer_next_base[port]) @(posedge clk);
    @(negedge clk);
    if (timer_armed[port]) begin
      timer_armed[port] = 1'b0;
      timer_base[port] = timer_next_base[port];
      timer_cycle[port] = timer_next_cycle[port];
      timer_running[port] = 1'b1;
    end
  endtask

  task automatic default_stream(int stream, int mask, int unsigned max_age = 0, int unsigned threshold = 0);
    stream_setup_t entry;
    entry.destination = {8'h02, 8'h4B, 8'h47, 8'h57, 8'h00, 8'(stream)};
    entry.vid = 12'(100 + stream);
    entry.pcp = 3'(stream % 8);
    entry.port_mask = 2'(mask);
    entry.tc = 3'(7 - stream % 8);
    entry.max_age = max_age;
    entry.aging_threshold = threshold;
    write_stream(stream, entry);
  endtask

  task automatic run_clocks(longint count);
    repeat (count) @(posedge clk);
  endtask

  // Let every queued record leave and every container reach the sink
  task automatic drain(longint limit = 400000);
    longint start;
    start = edge_count;
    forever begin
      bit pending;
      pending = (in_flits.size() != 0);
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        if (fires[stream].size() != 0) begin
          pending = 1;
        end
        if (expect_order[stream].size() != 0) begin
          int id;
          id = expect_order[stream][0];
          if (!expects[id].abandoned) begin
            pending = 1;
          end
        end
      end
      if (!pending) begin
        break;
      end
      if (edge_count - start > limit) begin
        fail("containers still pending at the end of the drain");
        break;
      end
      @(posedge clk);
    end
    run_clocks(200);
  endtask

  // Every cell not in a queued record must be back with the buffer manager
  task automatic check_leaks_and_stats();
    int queued_cells;
    queued_cells = 0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        for (int index = 0; index < queues[stream][channel].size(); index++) begin
          queued_cells += (queues[stream][channel][index].length + CELL_BYTES - 1) / CELL_BYTES;
        end
      end
    end
    if (used_count != queued_cells) begin
      fail($sformatf("%0d cells in use, %0d held by queued records", used_count, queued_cells));
    end
    for (int set = 0; set < 3; set++) begin
      for (int index = 0; index < NUM_STREAMS; index++) begin
        for (int counter = 0; counter < 64; counter++) begin
          if (stat_count[set][index][counter] != expect_stat[set][index][counter]) begin
            fail($sformatf("counter set %0d index %0d id %0d is %0d, expected %0d", set, index, counter,
                           stat_count[set][index][counter], expect_stat[set][index][counter]));
          end
        end
      end
    end
    $display("containers %0d, copies %0d, records taken %0d, expired %0d, cells queued %0d",
             containers_built, copies_received, records_taken, records_expired, queued_cells);
  endtask

  task automatic clear_counts();
    for (int set = 0; set < 3; set++) begin
      for (int index = 0; index < NUM_STREAMS; index++) begin
        for (int counter = 0; counter < 64; counter++) begin
          stat_count[set][index][counter] = 0;
          expect_stat[set][index][counter] = 0;
        end
      end
    end
  endtask

  `include "tests_packer.svh"

  // Test selection

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "smoke";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    edge_count = 0;
    linear = 64'd1_000_000;
    monotonic = 32'd500_000;
    step_pending = 0;
    in_gap_pct = 0;
    out_stall_pct = 0;
    alloc_stall_pct = 0;
    write_stall_pct = 0;
    read_stall_pct = 0;
    free_stall_pct = 0;
    frer_stall_pct = 0;
    stat_stall_pct = 0;
    max_delay = 2;
    alloc_latency = 0;
    read_latency = 0;
    refuse_allocs = 0;
    refused_count = 0;
    foreach (abandon_next[stream]) abandon_next[stream] = 0;
    hold_stream = -1;
    next_record_id = 0;
    next_expect_id = 0;
    containers_built = 0;
    copies_received = 0;
    records_taken = 0;
    records_expired = 0;
    build_time_max = 0;
    check_deadline = 0;
    max_fire_latency = 0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      frer_counter[stream] = $urandom % 65536;
    end
    clear_counts();
    $display("test %0s seed %0d", test_name, seed);
    if (!known_test(test_name)) begin
      $fatal(1, "ERROR unknown test %0s", test_name);
    end
    apply_reset();
    test_running = 1;
    wait (!test_running);
    if (errors != 0) begin
      $fatal(1, "ERROR test %0s failed with %0d errors", test_name, errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (edge_count > WATCHDOG_CLOCKS) begin
      $fatal(1, "ERROR watchdog: test %0s ran past %0d clocks", test_name, WATCHDOG_CLOCKS);
    end
  end

endmodule
