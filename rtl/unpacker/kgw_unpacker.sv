// Container unpacker

module kgw_unpacker
  import kgw_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic operational,
  output logic init_done,
  kgw_csr_if.unit csr,
  kgw_table_if.unit tables,
  kgw_stat_if.reporter stat,
  kgw_time_if.sink time_bus,
  kgw_fabric_sink_if.consumer fabric_in,
  kgw_fabric_src_if.producer fabric_out,
  kgw_buf_if.client buffer
);

  localparam int MAX_CELLS = 64;
  localparam int INDEX_W = $clog2(MAX_CELLS) + 1;
  localparam int MAP_W = 1 + TIME_W + NUM_CAN;
  localparam int STAT_DEPTH = 4;

  typedef enum logic [3:0] {
    UNPACK_INIT,
    UNPACK_COLLECT,
    UNPACK_LOOKUP,
    UNPACK_LOOKUP_WAIT,
    UNPACK_CHECK,
    UNPACK_LAUNCH,
    UNPACK_REPORT_STREAM,
    UNPACK_REPORT_PORT,
    UNPACK_RESTART,
    UNPACK_EMIT,
    UNPACK_DRAIN,
    UNPACK_FREE
  } unpack_state_e;

  typedef struct packed {
    logic               enable;
    time_t              latency;
    logic [NUM_CAN-1:0] mask;
  } map_entry_t;

  unpack_state_e state;
  logic [STREAM_W-1:0] sweep_index;
  desc_unpacker_t container;
  cell_t handles[MAX_CELLS];
  logic [INDEX_W-1:0] cell_count;
  logic [INDEX_W-1:0] free_index;
  map_entry_t map;
  drop_reason_e verdict;
  time_t launch_time;
  logic launch_done;
  logic launch_in_range;
  logic flit_accept;
  flit_t flit_in;

  // Map RAM port
  logic map_enable;
  logic map_write;
  logic [STREAM_W-1:0] map_addr;
  map_entry_t map_write_data;
  map_entry_t map_read_data;
  logic table_accept;
  logic table_in_range;
  logic table_resp_read;

  // Stream and walk
  logic stream_start;
  logic stream_enable;
  logic [INDEX_W-2:0] stream_handle_index;
  logic window_valid;
  logic [INDEX_W-1:0] window_index;
  logic [CELL_BITS-1:0] window_low;
  logic [CELL_BITS-1:0] window_high;
  logic window_advance;
  logic stream_idle;
  logic check_start;
  logic emit_start;
  logic check_done;
  drop_reason_e check_reason;
  logic [10:0] record_bytes_total;
  logic [LINEAR_W-1:0] container_time;
  logic emit_done;
  logic record_valid;
  logic record_ready;
  logic [3*CELL_BITS-1:0] record_cells;
  logic [RECORD_LEN_W-1:0] record_length;
  can_header_t record_header;

  // Fan-out
  logic fanout_free_valid;
  logic fanout_free_ready;
  cell_t fanout_free_handle;
  logic refused_valid;
  logic refused_ready;
  can_ch_t refused_channel;
  stream_t refused_stream;
  logic refused_second;
  logic copy_sent;
  logic copy_sent_q;
  logic fanout_idle;
  logic container_free;
  logic container_free_held;
  logic fanout_selected;

  // Statistics queue
  logic stat_push;
  logic stat_push_ready;
  stat_event_t stat_in;
  logic [$clog2(STAT_DEPTH+1)-1:0] stat_count;

  // Counters
  logic [31:0] containers_good;
  logic [31:0] containers_bad;
  logic [31:0] copies_sent;
  logic [31:0] copies_refused;

  // End init after the map sweep
  assign init_done = state != UNPACK_INIT;

  // Take container flits on the scheduled lane only
  assign fabric_in.ready[VC_SCHEDULED] = operational && (state == UNPACK_COLLECT);
  assign fabric_in.ready[VC_BEST_EFFORT] = 1'b0;
  assign flit_in = fabric_in.flit[VC_SCHEDULED];
  assign flit_accept = fabric_in.valid[VC_SCHEDULED] && fabric_in.ready[VC_SCHEDULED];

  // Run one container at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= UNPACK_INIT;
      sweep_index <= '0;
      cell_count <= '0;
      free_index <= '0;
      verdict <= DROP_NONE;
      containers_good <= '0;
      containers_bad <= '0;
    end else begin
      unique case (state)
        UNPACK_INIT: begin
          sweep_index <= sweep_index + 1'b1;
          if (sweep_index == '1) state <= UNPACK_COLLECT;
        end

        UNPACK_COLLECT: begin
          if (flit_accept) begin
            if (flit_in.head) begin
              container <= desc_unpacker_t'(flit_in.desc);
              handles[0] <= flit_in.handle;
              cell_count <= INDEX_W'(1);
            end else if (cell_count < INDEX_W'(MAX_CELLS)) begin
              handles[cell_count[INDEX_W-2:0]] <= flit_in.handle;
              cell_count <= cell_count + 1'b1;
            end
            if (flit_in.tail) state <= UNPACK_LOOKUP;
          end
        end

        // Hold the lookup while a commit is pending
        UNPACK_LOOKUP: begin
          if (!tables.pause_request) state <= UNPACK_LOOKUP_WAIT;
        end

        UNPACK_LOOKUP_WAIT: begin
          map <= map_read_data;
          state <= UNPACK_CHECK;
        end

        UNPACK_CHECK: begin
          if (check_done) begin
            verdict <= check_reason;
            state <= UNPACK_LAUNCH;
          end
        end

        // Range fault only for a container that passed the record checks
        UNPACK_LAUNCH: begin
          if (launch_done) begin
            if (verdict == DROP_NONE && !launch_in_range) verdict <= DROP_LAUNCH_RANGE;
            state <= UNPACK_REPORT_STREAM;
          end
        end

        UNPACK_REPORT_STREAM: begin
          if (stat_push && stat_push_ready) state <= UNPACK_REPORT_PORT;
        end

        UNPACK_REPORT_PORT: begin
          if (stat_push && stat_push_ready) begin
            if (verdict == DROP_NONE) begin
              containers_good <= containers_good + 1'b1;
            end else begin
              containers_bad <= containers_bad + 1'b1;
            end
            if (verdict == DROP_NONE && map.enable && map.mask != '0 && record_bytes_total != '0) begin
              state <= UNPACK_RESTART;
            end else begin
              state <= UNPACK_DRAIN;
            end
          end
        end

        UNPACK_RESTART: begin
          if (stream_idle) state <= UNPACK_EMIT;
        end

        UNPACK_EMIT: begin
          if (emit_done) state <= UNPACK_DRAIN;
        end

        // Free the container once no read is in flight
        UNPACK_DRAIN: begin
          free_index <= '0;
          if (stream_idle) state <= UNPACK_FREE;
        end

        UNPACK_FREE: begin
          if (free_index == cell_count) begin
            state <= UNPACK_COLLECT;
            cell_count <= '0;
          end else if (container_free && buffer.free_ready) begin
            free_index <= free_index + 1'b1;
          end
        end

        default: state <= UNPACK_COLLECT;
      endcase
    end
  end

  // Start the check and emit passes
  assign check_start = (state == UNPACK_LOOKUP) && !tables.pause_request;
  assign stream_start = check_start || ((state == UNPACK_RESTART) && stream_idle);
  assign emit_start = (state == UNPACK_RESTART) && stream_idle;

  // Read cells only inside a pass, so no read is left when the cells are freed
  assign stream_enable = (state == UNPACK_CHECK) || (state == UNPACK_EMIT);

  // Receive map
  assign table_in_range = (tables.req_table == TABLE_RX_MAP) && (tables.req_index < TABLE_INDEX_W'(NUM_STREAMS));
  assign tables.req_ready = init_done && !(state == UNPACK_LOOKUP && !tables.pause_request) && !tables.resp_valid;
  assign table_accept = tables.req_valid && tables.req_ready;

  // Share the map RAM between the sweep, the lookup and table accesses
  always_comb begin
    map_enable = 1'b0;
    map_write = 1'b0;
    map_addr = container.stream;
    map_write_data = '0;
    if (state == UNPACK_INIT) begin
      map_enable = 1'b1;
      map_write = 1'b1;
      map_addr = sweep_index;
    end else if (state == UNPACK_LOOKUP) begin
      map_enable = !tables.pause_request;
    end else if (table_accept && table_in_range) begin
      map_enable = 1'b1;
      map_write = tables.req_write;
      map_addr = tables.req_index[STREAM_W-1:0];
      map_write_data.mask = tables.req_data[NUM_CAN-1:0];
      map_write_data.enable = tables.req_data[8];
      map_write_data.latency = tables.req_data[63:32];
    end
  end

  // Map RAM
  kgw_ram_sp #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(MAP_W)
  ) u_map (
      .clk(clk),
      .en(map_enable),
      .we(map_write),
      .addr(map_addr),
      .wdata(map_write_data),
      .rdata(map_read_data)
  );

  // Answer table requests and report the pause
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tables.resp_valid <= 1'b0;
      tables.resp_error <= 1'b0;
      table_resp_read <= 1'b0;
      tables.paused <= 1'b0;
    end else begin
      tables.resp_valid <= table_accept;
      tables.resp_error <= table_accept && !table_in_range;
      table_resp_read <= table_accept && table_in_range && !tables.req_write;
      tables.paused <= tables.pause_request && (state != UNPACK_LOOKUP_WAIT);
    end
  end

  // Return the entry of a table read
  always_comb begin
    tables.resp_data = '0;
    if (table_resp_read) begin
      tables.resp_data[NUM_CAN-1:0] = map_read_data.mask;
      tables.resp_data[8] = map_read_data.enable;
      tables.resp_data[63:32] = map_read_data.latency;
    end
  end

  // Cell stream and record walk
  kgw_unpacker_stream #(
      .MAX_CELLS(MAX_CELLS)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .start(stream_start),
      .num_cells(stream_enable ? cell_count : '0),
      .handle_index(stream_handle_index),
      .handle(handles[stream_handle_index]),
      .read_valid(buffer.read_valid),
      .read_ready(buffer.read_ready),
      .read_handle(buffer.read_handle),
      .read_resp_valid(buffer.read_resp_valid),
      .read_resp_data(buffer.read_resp_data),
      .window_valid(window_valid),
      .window_index(window_index),
      .window_low(window_low),
      .window_high(window_high),
      .advance(window_advance),
      .idle(stream_idle)
  );

  kgw_unpacker_walk #(
      .MAX_CELLS(MAX_CELLS)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .start_check(check_start),
      .start_emit(emit_start),
      .frame_length(container.length),
      .window_valid(window_valid),
      .window_index(window_index),
      .window_low(window_low),
      .window_high(window_high),
      .advance(window_advance),
      .check_done(check_done),
      .check_reason(check_reason),
      .record_bytes_total(record_bytes_total),
      .container_time(container_time),
      .emit_done(emit_done),
      .record_valid(record_valid),
      .record_ready(record_ready),
      .record_cells(record_cells),
      .record_length(record_length),
      .record_header(record_header)
  );

  // Fan-out
  kgw_unpacker_fanout u_fanout (
      .clk(clk),
      .rst_n(rst_n),
      .record_valid(record_valid),
      .record_ready(record_ready),
      .record_cells(record_cells),
      .record_length(record_length),
      .record_header(record_header),
      .channel_mask(map.mask),
      .launch_time(launch_time),
      .stream(container.stream),
      .alloc_valid(buffer.alloc_valid),
      .alloc_ready(buffer.alloc_ready),
      .alloc_account(buffer.alloc_account),
      .alloc_resp_valid(buffer.alloc_resp_valid),
      .alloc_resp_ok(buffer.alloc_resp_ok),
      .alloc_resp_handle(buffer.alloc_resp_handle),
      .write_valid(buffer.write_valid),
      .write_ready(buffer.write_ready),
      .write_handle(buffer.write_handle),
      .write_data(buffer.write_data),
      .free_valid(fanout_free_valid),
      .free_ready(fanout_free_ready),
      .free_handle(fanout_free_handle),
      .flit_valid(fabric_out.valid[VC_SCHEDULED]),
      .flit_ready(fabric_out.ready[VC_SCHEDULED]),
      .flit(fabric_out.flit[VC_SCHEDULED]),
      .refused_valid(refused_valid),
      .refused_ready(refused_ready),
      .refused_channel(refused_channel),
      .refused_stream(refused_stream),
      .copy_sent(copy_sent),
      .idle(fanout_idle)
  );

  // Tie off the best-effort lane
  assign fabric_out.valid[VC_BEST_EFFORT] = 1'b0;
  assign fabric_out.flit[VC_BEST_EFFORT] = '0;

  // Compute the launch time in the free-running count
  kgw_unpacker_launch u_launch (
      .clk(clk),
      .rst_n(rst_n),
      .sample(check_start),
      .linear_ns(time_bus.linear_ns),
      .monotonic_ns(time_bus.monotonic_ns),
      .start((state == UNPACK_CHECK) && check_done),
      .container_time(container_time),
      .latency(map.latency),
      .done(launch_done),
      .in_range(launch_in_range),
      .launch_time(launch_time)
  );

  // Share the free port, refused copies first. A container free that is already
  // offered stays on the port until it is taken, to keep the request stable.
  assign fanout_selected = fanout_free_valid && !container_free_held;
  assign container_free = (state == UNPACK_FREE) && (free_index != cell_count) && !fanout_selected;
  assign buffer.free_valid = fanout_selected || container_free;
  assign buffer.free_handle = fanout_selected ? fanout_free_handle : handles[free_index[INDEX_W-2:0]];
  assign fanout_free_ready = buffer.free_ready && fanout_selected;

  // Note a container free left waiting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      container_free_held <= 1'b0;
    end else begin
      container_free_held <= container_free && !buffer.free_ready;
    end
  end

  // Tie off the unused link ports
  assign buffer.link_write_valid = 1'b0;
  assign buffer.link_write_handle = '0;
  assign buffer.link_write_next = '0;
  assign buffer.link_read_valid = 1'b0;
  assign buffer.link_read_handle = '0;

  // Queue statistics events, refused copies first
  always_comb begin
    stat_push = 1'b0;
    stat_in = '0;
    refused_ready = 1'b0;
    if (refused_valid) begin
      stat_push = 1'b1;
      stat_in.counter = STAT_COUNTER_W'(DROP_NO_BUFFER);
      if (!refused_second) begin
        stat_in.set = STAT_SET_STREAM;
        stat_in.index = refused_stream;
      end else begin
        stat_in.set = STAT_SET_CHANNEL;
        stat_in.index = STREAM_W'(refused_channel);
        refused_ready = stat_push_ready;
      end
    end else if (state == UNPACK_REPORT_STREAM || state == UNPACK_REPORT_PORT) begin
      stat_push = 1'b1;
      stat_in.counter = (verdict == DROP_NONE) ? STAT_COUNTER_W'(STAT_FRAMES_IN) : STAT_COUNTER_W'(verdict);
      if (state == UNPACK_REPORT_STREAM) begin
        stat_in.set = STAT_SET_STREAM;
        stat_in.index = container.stream;
      end else begin
        stat_in.set = STAT_SET_PORT;
        stat_in.index = STREAM_W'(container.port);
      end
    end
  end

  // Count sent and refused copies
  // A queued copy is counted one clock late, from a register, because the copy is queued in the
  // clock its last cell write is taken and that handshake comes through the buffer arbitration.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_second <= 1'b0;
      copy_sent_q <= 1'b0;
      copies_sent <= '0;
      copies_refused <= '0;
    end else begin
      if (refused_valid && stat_push_ready) begin
        refused_second <= !refused_second;
        if (refused_second) copies_refused <= copies_refused + 1'b1;
      end
      copy_sent_q <= copy_sent;
      if (copy_sent_q) copies_sent <= copies_sent + 1'b1;
    end
  end

  // Statistics queue
  kgw_fifo #(
      .WIDTH($bits(stat_event_t)),
      .DEPTH(STAT_DEPTH)
  ) u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stat_push),
      .in_ready(stat_push_ready),
      .in_data(stat_in),
      .out_valid(stat.valid),
      .out_ready(stat.ready),
      .out_data(stat.event_data),
      .count(stat_count)
  );

  // Registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.resp_valid <= 1'b0;
      csr.resp_error <= 1'b0;
      csr.resp_rdata <= '0;
    end else begin
      csr.resp_valid <= csr.req_valid && csr.req_ready;
      csr.resp_error <= 1'b0;
      csr.resp_rdata <= '0;
      if (csr.req_valid && csr.req_ready) begin
        unique case (csr.req_addr)
          10'h000: csr.resp_rdata <= {30'd0, !fanout_idle, state != UNPACK_COLLECT};
          10'h001: csr.resp_rdata <= containers_good;
          10'h002: csr.resp_rdata <= containers_bad;
          10'h003: csr.resp_rdata <= copies_sent;
          10'h004: csr.resp_rdata <= copies_refused;
          default: csr.resp_error <= 1'b1;
        endcase
        if (csr.req_write) csr.resp_error <= 1'b1;
      end
    end
  end

  // Take one register access at a time
  assign csr.req_ready = operational && !csr.resp_valid;

  // Unused inputs and fields
  logic unused_time;
  assign unused_time = ^{time_bus.fraction, time_bus.seconds, time_bus.nanos, time_bus.step_valid,
                         time_bus.step_offset, stat_count, flit_in.endpoint,
                         container.reserved, container.sequence_number, container.rx_time};

endmodule
