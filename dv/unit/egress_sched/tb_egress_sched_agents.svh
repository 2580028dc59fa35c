// Source, buffer, MAC, register and statistics models

  // Frames offered to the unit
  typedef struct {
    int id;
    int tc;
    int length;
    bit from_host;
    longint container_time;
    bit timestamp_request;
    logic [7:0] timestamp_tag;
    int timestamp_reports;
    int drop_reports;
    logic [7:0] stream;
    logic [2:0] restart_count;
    int lane;
    cell_t handles[$];
    logic [7:0] bytes[$];
    bit accepted;
    longint accepted_clock;
    bit step_doomed;
    bit queued;
    longint queued_time;
    bit oversize_at_entry;
    bit window_doomed;
    bit sent;
    bit dropped;
    longint offered_time;
    longint offered_clock;
    longint last_clock;
    int engine;
  } frame_t;

  frame_t frames[int];
  int next_frame_id;
  int lane_queue[2][$];
  int tc_sent_order[8][2][$];
  longint last_arm_time;

  // Configuration the model applies
  int tc_max_length[8];
  bit tc_express[8];
  bit tc_strict[8];
  int tc_quantum[8];
  longint byte_time_model;
  longint timestamp_correction_model;

  // Cell pool and storage
  logic [CELL_BITS-1:0] cell_data[NUM_CELLS];
  bit cell_owned[NUM_CELLS];
  cell_t free_pool[$];
  int frees_seen;
  int reads_seen;

  task automatic reset_pool();
    free_pool.delete();
    for (int handle = 0; handle < NUM_CELLS; handle++) begin
      cell_owned[handle] = 1'b0;
      free_pool.push_back(cell_t'(handle));
    end
    free_pool.shuffle();
  endtask

  // Frame requests from the tests
  typedef struct {
    int id;
    int tc;
    int length;
    bit from_host;
    longint container_time;
    bit timestamp_request;
    logic [7:0] stream;
    logic [2:0] restart_count;
  } frame_request_t;

  frame_request_t frame_requests[$];

  // Restart pulses counted modulo 8, as the packer writes them into its containers
  logic [2:0] model_restart_count;

  // A container carries the model's restart count unless the test gives one (0 to 7), and a host
  // frame carries 0 as the host port sends it
  function automatic int make_frame(int tc, int length, bit from_host, longint container_time, bit timestamp_request = 0,
                                    logic [7:0] stream = 8'd0, int restart_count = -1);
    frame_request_t request;
    request.id = next_frame_id++;
    request.tc = tc;
    request.length = length;
    request.from_host = from_host;
    request.container_time = container_time;
    request.timestamp_request = timestamp_request;
    request.stream = stream;
    if (from_host) begin
      request.restart_count = '0;
    end else if (restart_count < 0) begin
      request.restart_count = model_restart_count;
    end else begin
      request.restart_count = 3'(restart_count);
    end
    frame_requests.push_back(request);
    return request.id;
  endfunction

  always @(negedge clk) begin
    while (frame_requests.size() != 0) begin
      build_frame(frame_requests.pop_front());
    end
  end

  // Allocate and write the cells of one frame and queue it on its lane
  function automatic void build_frame(frame_request_t request);
    frame_t frame;
    int cells;
    int length;
    frame.id = request.id;
    frame.tc = request.tc;
    frame.length = request.length;
    frame.from_host = request.from_host;
    frame.container_time = request.container_time;
    frame.timestamp_request = request.timestamp_request;
    frame.timestamp_tag = 8'(frame.id);
    frame.timestamp_reports = 0;
    frame.drop_reports = 0;
    frame.stream = request.stream;
    frame.restart_count = request.restart_count;
    length = request.length;
    frame.lane = request.from_host ? 1 : 0;
    frame.accepted = 0;
    frame.step_doomed = 0;
    frame.queued = 0;
    frame.offered_clock = 0;
    frame.sent = 0;
    frame.dropped = 0;
    frame.oversize_at_entry = 0;
    frame.window_doomed = 0;
    frame.engine = -1;
    for (int index = 0; index < length; index++) begin
      frame.bytes.push_back(8'($urandom));
    end
    frame.bytes[0] = 8'(frame.id);
    frame.bytes[1] = 8'(frame.id >> 8);
    frame.bytes[2] = 8'(frame.id >> 16);
    frame.bytes[3] = 8'hA5;
    cells = (length + 31) / 32;
    if (free_pool.size() < cells) begin
      fail("testbench cell pool exhausted");
      return;
    end
    for (int cell_index = 0; cell_index < cells; cell_index++) begin
      cell_t handle;
      logic [CELL_BITS-1:0] data;
      handle = free_pool.pop_front();
      cell_owned[handle] = 1'b1;
      for (int word = 0; word < 8; word++) begin
        data[32*word+:32] = $urandom;
      end
      for (int index = 0; index < 32; index++) begin
        if (cell_index * 32 + index < length) begin
          data[8*index+:8] = frame.bytes[cell_index*32+index];
        end
      end
      cell_data[handle] = data;
      frame.handles.push_back(handle);
    end
    frames[frame.id] = frame;
    lane_queue[frame.lane].push_back(frame.id);
  endfunction

  // Container heads still to be judged against the restart count
  int heads_to_judge[$];

  // Fabric source, one packet at a time per lane
  int source_gap_percent;
  int lane_flit[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      fabric_in.valid <= '0;
      lane_flit[0] = 0;
      lane_flit[1] = 0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (fabric_in.valid[lane] && fabric_in.ready[lane]) begin
          int id;
          id = lane_queue[lane][0];
          if (lane_flit[lane] == 0) begin
            frames[id].accepted = 1'b1;
            frames[id].accepted_clock = cycle_number;
            frames[id].oversize_at_entry = frames[id].length > tc_max_length[frames[id].tc];
            heads_to_judge.push_back(id);
          end
          lane_flit[lane]++;
          if (lane_flit[lane] == frames[id].handles.size()) begin
            frames[id].queued = 1'b1;
            frames[id].queued_time = longint'(time_bus.linear_ns);
            void'(lane_queue[lane].pop_front());
            lane_flit[lane] = 0;
          end
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        logic present;
        present = fabric_in.valid[lane] && !fabric_in.ready[lane];
        if (!present) begin
          present = lane_queue[lane].size() != 0 && $urandom_range(0, 99) >= source_gap_percent;
        end
        fabric_in.valid[lane] <= present;
        if (present) begin
          int id;
          flit_t flit;
          desc_eth_egress_t desc;
          id = lane_queue[lane][0];
          desc = '0;
          if (lane_flit[lane] == 0) begin
            desc.from_host = frames[id].from_host;
            desc.timestamp_request = frames[id].timestamp_request;
            desc.timestamp_tag = frames[id].timestamp_tag;
            desc.tc = TC_W'(frames[id].tc);
            desc.stream = frames[id].stream;
            desc.length = FRAME_LEN_W'(frames[id].length);
            desc.container_time = time_t'(frames[id].container_time);
            desc.restart_count = frames[id].restart_count;
          end
          flit.endpoint = frames[id].from_host ? 3'(SRC_HOST_INGRESS) : 3'(SRC_PACKER);
          flit.head = lane_flit[lane] == 0;
          flit.tail = lane_flit[lane] == frames[id].handles.size() - 1;
          flit.handle = frames[id].handles[lane_flit[lane]];
          flit.desc = desc;
          fabric_in.flit[lane] <= flit;
        end
      end
    end
  end

  // Buffer manager model
  int read_ready_percent;
  int free_ready_percent;
  int read_latency;
  int read_stall_max;
  int read_stall_run;
  typedef struct {
    longint due;
    logic [CELL_BITS-1:0] data;
  } read_response_t;
  read_response_t responses[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer.read_ready <= 1'b0;
      buffer.read_resp_valid <= 1'b0;
      buffer.free_ready <= 1'b0;
      responses.delete();
    end else begin
      if (buffer.read_valid && buffer.read_ready) begin
        read_response_t response;
        reads_seen++;
        if (!cell_owned[buffer.read_handle]) begin
          fail($sformatf("read of cell %0d, which the unit does not own", buffer.read_handle));
        end
        // Answer in the third clock after the handshake
        response.due = cycle_number + longint'(read_latency);
        response.data = cell_data[buffer.read_handle];
        responses.push_back(response);
      end
      if (buffer.free_valid && buffer.free_ready) begin
        frees_seen++;
        if (!cell_owned[buffer.free_handle]) begin
          fail($sformatf("free of cell %0d, which the unit does not own", buffer.free_handle));
        end
        cell_owned[buffer.free_handle] = 1'b0;
        free_pool.push_back(buffer.free_handle);
      end
      // Low for at most read_stall_max clocks in a row, as bank conflicts allow
      if (buffer.read_ready || read_stall_run >= read_stall_max) begin
        read_stall_run = 0;
      end else begin
        read_stall_run++;
      end
      buffer.read_ready <= read_stall_run >= read_stall_max || $urandom_range(0, 99) < read_ready_percent;
      buffer.free_ready <= $urandom_range(0, 99) < free_ready_percent;
      buffer.read_resp_valid <= 1'b0;
      if (responses.size() != 0 && responses[0].due <= cycle_number + 1) begin
        buffer.read_resp_valid <= 1'b1;
        buffer.read_resp_data <= responses[0].data;
        void'(responses.pop_front());
      end
    end
  end

  assign buffer.alloc_ready = 1'b0;
  assign buffer.alloc_resp_valid = 1'b0;
  assign buffer.alloc_resp_ok = 1'b0;
  assign buffer.alloc_resp_handle = '0;
  assign buffer.write_ready = 1'b0;
  assign buffer.link_write_ready = 1'b0;
  assign buffer.link_read_ready = 1'b0;
  assign buffer.link_resp_valid = 1'b0;
  assign buffer.link_resp_next = '0;

  // MAC models
  int mac_mode[2];
  int pace_count[2];
  logic [7:0] rx_bytes[2][$];
  bit rx_in_frame[2];
  int rx_id[2];
  logic rx_stall_valid[2];
  logic [36:0] rx_stall_word[2];
  int frames_out;
  int gaps[2];
  int express_frames;
  int preempt_frames;
  typedef struct {
    logic [7:0] tag;
    longint time_ns;
  } timestamp_expect_t;
  timestamp_expect_t timestamp_expect[$];
  int timestamp_pulses;

  function automatic logic mac_ready(int engine);
    unique case (mac_mode[engine])
      0: return 1'b1;
      1: return $urandom_range(0, 99) < 60;
      3: return 1'b0;
      default: return pace_count[engine] == 0;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_express_tready <= 1'b0;
      tx_preempt_tready <= 1'b0;
      pace_count[0] = 0;
      pace_count[1] = 0;
    end else begin
      for (int engine = 0; engine < 2; engine++) begin
        pace_count[engine] = (pace_count[engine] + 1) % 11;
      end
      tx_express_tready <= mac_ready(0);
      tx_preempt_tready <= mac_ready(1);
    end
  end

  task automatic frame_first_word(int engine, logic [31:0] data);
    int id;
    id = int'(data[23:0]);
    rx_id[engine] = id;
    if (!frames.exists(id) || data[31:24] != 8'hA5) begin
      fail($sformatf("engine %0d offered an unknown frame (first word %08h)", engine, data));
      rx_id[engine] = -1;
      return;
    end
    if (frames[id].sent) begin
      fail($sformatf("frame %0d offered twice", id));
    end
    frames[id].offered_time = longint'(time_bus.linear_ns);
    frames[id].offered_clock = cycle_number;
    frames[id].engine = engine;
    check_offer(id, engine);
  endtask

  function automatic void check_offer(int id, int engine);
    longint now_sampled;
    longint wire_ns;
    longint close;
    int tc;
    now_sampled = longint'(time_bus.linear_ns);
    tc = frames[id].tc;
    if (!frames[id].accepted || frames[id].oversize_at_entry) begin
      fail($sformatf("frame %0d offered without being accepted", id));
    end
    if (frames[id].step_doomed) begin
      fail($sformatf("container %0d, due at %0d with restart count %0d and dropped by a restart, offered at %0d", id,
                     frames[id].container_time, frames[id].restart_count, now_sampled));
    end
    if (frames[id].length > tc_max_length[tc]) begin
      fail($sformatf("frame %0d of %0d bytes offered over the class maximum %0d", id, frames[id].length, tc_max_length[tc]));
    end
    wire_ns = longint'(frames[id].length + 24) * byte_time_model;
    if (settle_count == 0 && window_limit_at(now_sampled, tc) >= 0 && wire_ns > window_limit_at(now_sampled, tc)) begin
      fail($sformatf("frame %0d of class %0d offered with a wire time of %0d ns, over the window limit %0d", id, tc,
                     wire_ns, window_limit_at(now_sampled, tc)));
    end
    if ((engine == 0) != tc_express[tc]) begin
      fail($sformatf("frame %0d of class %0d on the wrong engine", id, tc));
    end
    if (!frames[id].from_host && now_sampled < frames[id].container_time) begin
      fail($sformatf("container %0d offered at %0d before its time %0d", id, now_sampled, frames[id].container_time));
    end
    if (settle_count == 0) begin
      if (!model_gates(now_sampled)[tc]) begin
        fail($sformatf("frame %0d of class %0d offered at %0d with its gate closed", id, tc, now_sampled));
      end
      wire_ns = longint'(frames[id].length + 24) * byte_time_model;
      close = model_close(now_sampled, tc);
      if (now_sampled + wire_ns > close) begin
        fail($sformatf("frame %0d of class %0d offered at %0d ends at %0d, after its gate closes at %0d", id, tc,
                       now_sampled, now_sampled + wire_ns, close));
      end
    end
    check_priority(id, engine, now_sampled);
    if (tc_sent_order[tc][frames[id].lane].size() != 0 && tc_sent_order[tc][frames[id].lane][$] > id) begin
      fail($sformatf("frame %0d of class %0d sent after the later frame %0d", id, tc, tc_sent_order[tc][frames[id].lane][$]));
    end
    tc_sent_order[tc][frames[id].lane].push_back(id);
  endfunction

  // A frame may start only if no class that ranks above it on its engine had a frame ready for a while
  localparam longint READY_MARGIN_NS = 150;

  function automatic bit class_ready(int tc, longint now_sampled);
    int oldest;
    longint wire_ns;
    oldest = -1;
    foreach (frames[other]) begin
      if (frames[other].tc == tc && frames[other].queued && !frames[other].sent && frames[other].offered_clock == 0
          && !frames[other].oversize_at_entry && (oldest < 0 || frames[other].queued_time < frames[oldest].queued_time)) begin
        oldest = other;
      end
    end
    if (oldest < 0 || frames[oldest].length > tc_max_length[tc] || frames[oldest].step_doomed) begin
      return 1'b0;
    end
    if (window_limit_at(now_sampled, tc) >= 0
        && longint'(frames[oldest].length + 24) * byte_time_model > window_limit_at(now_sampled, tc)) begin
      return 1'b0;
    end
    if (now_sampled - frames[oldest].queued_time < READY_MARGIN_NS) begin
      return 1'b0;
    end
    if (!frames[oldest].from_host && now_sampled - frames[oldest].container_time < READY_MARGIN_NS) begin
      return 1'b0;
    end
    if (!model_gates(now_sampled - READY_MARGIN_NS)[tc] || !model_gates(now_sampled)[tc]) begin
      return 1'b0;
    end
    wire_ns = longint'(frames[oldest].length + 24) * byte_time_model;
    return now_sampled + wire_ns + READY_MARGIN_NS < model_close(now_sampled, tc);
  endfunction

  function automatic void check_priority(int id, int engine, longint now_sampled);
    int tc;
    tc = frames[id].tc;
    if (settle_count != 0) begin
      return;
    end
    for (int other = 0; other < 8; other++) begin
      if (other != tc && tc_express[other] == (engine == 0) && tc_strict[other] && (!tc_strict[tc] || other > tc)) begin
        if (class_ready(other, now_sampled)) begin
          fail($sformatf("frame %0d of class %0d started while class %0d, which ranks above it, had a frame ready", id, tc, other));
        end
      end
    end
  endfunction

  task automatic frame_complete(int engine);
    int id;
    id = rx_id[engine];
    if (id < 0) begin
      return;
    end
    if (rx_bytes[engine].size() != frames[id].length) begin
      fail($sformatf("frame %0d: %0d bytes received, %0d sent in", id, rx_bytes[engine].size(), frames[id].length));
    end else begin
      for (int index = 0; index < frames[id].length; index++) begin
        if (rx_bytes[engine][index] !== frames[id].bytes[index]) begin
          fail($sformatf("frame %0d byte %0d: %02h, expected %02h", id, index, rx_bytes[engine][index], frames[id].bytes[index]));
          break;
        end
      end
    end
    frames[id].sent = 1'b1;
    frames[id].last_clock = cycle_number;
    frames_out++;
    if (engine == 0) begin
      express_frames++;
    end else begin
      preempt_frames++;
    end
  endtask

  // Monitor both transmit interfaces
  always @(posedge clk) begin
    logic [1:0] valid;
    logic [1:0] ready;
    logic [1:0][31:0] data;
    logic [1:0][3:0] keep;
    logic [1:0] last;
    logic [1:0] stamp_expected;
    logic [1:0][7:0] stamp_tag_expected;
    int stamp_id[2];
    stamp_expected = '0;
    stamp_tag_expected = '0;
    valid = {tx_preempt_tvalid, tx_express_tvalid};
    ready = {tx_preempt_tready, tx_express_tready};
    data = {tx_preempt_tdata, tx_express_tdata};
    keep = {tx_preempt_tkeep, tx_express_tkeep};
    last = {tx_preempt_tlast, tx_express_tlast};
    if (!rst_n) begin
      for (int engine = 0; engine < 2; engine++) begin
        rx_in_frame[engine] = 1'b0;
        rx_stall_valid[engine] = 1'b0;
        rx_bytes[engine].delete();
      end
    end else begin
      for (int engine = 0; engine < 2; engine++) begin
        if (rx_stall_valid[engine]) begin
          if (!valid[engine] || {last[engine], keep[engine], data[engine]} !== rx_stall_word[engine]) begin
            fail($sformatf("engine %0d changed or dropped a word while stalled", engine));
          end
        end
        if (rx_in_frame[engine] && !valid[engine]) begin
          gaps[engine]++;
          if (gaps[engine] <= 3 && read_stall_max <= 2) begin
            fail($sformatf("engine %0d left a gap inside frame %0d", engine, rx_id[engine]));
          end
        end
        if (valid[engine] && !operational) begin
          fail("transmit valid before the unit is operational");
        end
        if (valid[engine] && !rx_in_frame[engine]) begin
          rx_in_frame[engine] = 1'b1;
          rx_bytes[engine].delete();
          frame_first_word(engine, data[engine]);
        end
        rx_stall_valid[engine] = valid[engine] && !ready[engine];
        rx_stall_word[engine] = {last[engine], keep[engine], data[engine]};
        if (valid[engine] && ready[engine]) begin
          if (rx_bytes[engine].size() == 0 && rx_id[engine] >= 0 && frames[rx_id[engine]].timestamp_request) begin
            timestamp_expect.push_back('{tag: frames[rx_id[engine]].timestamp_tag,
                                         time_ns: longint'(time_bus.linear_ns) + timestamp_correction_model});
            stamp_expected[engine] = 1'b1;
            stamp_tag_expected[engine] = frames[rx_id[engine]].timestamp_tag;
            stamp_id[engine] = rx_id[engine];
          end
          if (!last[engine] && keep[engine] != 4'hF) begin
            fail($sformatf("engine %0d: partial tkeep %b before the last beat", engine, keep[engine]));
          end
          for (int lane_byte = 0; lane_byte < 4; lane_byte++) begin
            if (keep[engine][lane_byte]) begin
              rx_bytes[engine].push_back(data[engine][8*lane_byte+:8]);
            end else if (lane_byte == 0 || keep[engine][lane_byte-1] == 1'b0) begin
              if (keep[engine][lane_byte]) begin
                fail("tkeep not contiguous");
              end
            end
          end
          if (last[engine]) begin
            rx_in_frame[engine] = 1'b0;
            frame_complete(engine);
          end
        end
      end

      // Check the timestamp handshake against the first-word handshakes of tagged frames
      for (int engine = 0; engine < 2; engine++) begin
        if (timestamp_valid[engine] !== stamp_expected[engine]) begin
          fail($sformatf("timestamp_valid[%0d] %b, expected %0d", engine, timestamp_valid[engine], stamp_expected[engine]));
        end else if (stamp_expected[engine]) begin
          timestamp_pulses++;
          frames[stamp_id[engine]].timestamp_reports++;
          if (timestamp_tag[engine] !== stamp_tag_expected[engine]) begin
            fail($sformatf("timestamp_tag[%0d] %02h, expected %02h", engine, timestamp_tag[engine], stamp_tag_expected[engine]));
          end
        end
      end
    end
  end

  // Oversize drop signals, each in the first clock of a DROP_OVERSIZE event and for a tagged frame not sent
  int drop_pulses;
  int drop_stalled_pulses;
  bit stat_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_held = 1'b0;
    end else begin
      if (timestamp_drop_valid === 1'b1) begin
        int found;
        if (!stat.valid || stat.event_data.counter != STAT_COUNTER_W'(DROP_OVERSIZE) || stat_held) begin
          fail($sformatf("timestamp_drop_valid for tag %02h outside the first clock of an oversize event",
                         timestamp_drop_tag));
        end
        found = -1;
        foreach (frames[id]) begin
          if (found < 0 && frames[id].timestamp_request && frames[id].timestamp_tag == timestamp_drop_tag
              && !frames[id].sent && frames[id].offered_clock == 0 && frames[id].drop_reports == 0) begin
            found = id;
          end
        end
        if (found < 0) begin
          fail($sformatf("timestamp_drop_valid for tag %02h, which no dropped tagged frame carries", timestamp_drop_tag));
        end else begin
          frames[found].drop_reports++;
        end
        drop_pulses++;
        if (!stat.ready) begin
          drop_stalled_pulses++;
        end
      end else if (timestamp_drop_valid !== 1'b0) begin
        fail("timestamp_drop_valid unknown");
      end
      stat_held = stat.valid && !stat.ready;
    end
  end

  // Statistics collector with back-pressure
  int stat_ready_percent;
  int stat_count[string];

  always @(posedge clk) begin
    if (!rst_n) begin
      stat.ready <= 1'b0;
    end else begin
      if (stat.valid && stat.ready) begin
        string key;
        key = $sformatf("%0d/%0d/%0d", stat.event_data.set, stat.event_data.index, stat.event_data.counter);
        if (!stat_count.exists(key)) begin
          stat_count[key] = 0;
        end
        stat_count[key]++;
      end
      stat.ready <= $urandom_range(0, 99) < stat_ready_percent;
    end
  end

  function automatic int stat_total(int counter);
    int total;
    total = 0;
    foreach (stat_count[key]) begin
      int set_value;
      int index_value;
      int counter_value;
      void'($sscanf(key, "%d/%d/%d", set_value, index_value, counter_value));
      if (counter_value == counter) begin
        total += stat_count[key];
      end
    end
    return total;
  endfunction

  // Register port agent
  longint csr_accept_time;
  longint csr_accept_cycle;
  bit csr_pending;
  bit csr_request_write;
  logic [9:0] csr_request_address;
  logic [31:0] csr_request_wdata;
  logic [31:0] csr_response_rdata;
  bit csr_response_error;

  initial begin
    csr_pending = 1'b0;
    forever begin
      wait (csr_pending);
      csr.req_valid = 1'b1;
      csr.req_write = csr_request_write;
      csr.req_addr = csr_request_address;
      csr.req_wdata = csr_request_wdata;
      while (!csr.req_ready) begin
        @(posedge clk);
        #1;
      end
      csr_accept_time = longint'(time_bus.linear_ns);
      csr_accept_cycle = cycle_number;
      @(posedge clk);
      #1;
      csr.req_valid = 1'b0;
      while (!csr.resp_valid) begin
        @(posedge clk);
        #1;
      end
      csr_response_rdata = csr.resp_rdata;
      csr_response_error = csr.resp_error;
      @(posedge clk);
      #1;
      csr_pending = 1'b0;
    end
  end

  task automatic csr_access(input bit write, input logic [9:0] address, input logic [31:0] wdata, output logic [31:0] rdata,
                            output bit error);
    csr_request_write = write;
    csr_request_address = address;
    csr_request_wdata = wdata;
    csr_pending = 1'b1;
    wait (!csr_pending);
    rdata = csr_response_rdata;
    error = csr_response_error;
  endtask

  task automatic csr_write(input logic [9:0] address, input logic [31:0] wdata, input bit expect_error = 0);
    logic [31:0] rdata;
    bit error;
    csr_access(1'b1, address, wdata, rdata, error);
    if (error != expect_error) begin
      fail($sformatf("register %02h write %08h: error %0d, expected %0d", address, wdata, error, expect_error));
    end
  endtask

  task automatic csr_read(input logic [9:0] address, output logic [31:0] rdata);
    bit error;
    csr_access(1'b0, address, '0, rdata, error);
    if (error) begin
      fail($sformatf("register %02h read refused", address));
    end
  endtask

  // Table port, served the same way
  bit table_pending;
  bit table_request_write;
  table_id_e table_request_id;
  int table_request_index;
  logic [127:0] table_request_data;
  logic [127:0] table_response_data;
  bit table_response_error;

  initial begin
    table_pending = 1'b0;
    forever begin
      wait (table_pending);
      tables.req_valid = 1'b1;
      tables.req_write = table_request_write;
      tables.req_table = table_request_id;
      tables.req_index = TABLE_INDEX_W'(table_request_index);
      tables.req_data = table_request_data;
      while (!tables.req_ready) begin
        @(posedge clk);
        #1;
      end
      @(posedge clk);
      #1;
      tables.req_valid = 1'b0;
      while (!tables.resp_valid) begin
        @(posedge clk);
        #1;
      end
      table_response_data = tables.resp_data;
      table_response_error = tables.resp_error;
      @(posedge clk);
      #1;
      table_pending = 1'b0;
    end
  end

  task automatic table_access(input bit write, input table_id_e table_id, input int index, input logic [127:0] wdata,
                              output logic [127:0] rdata, output bit error);
    table_request_write = write;
    table_request_id = table_id;
    table_request_index = index;
    table_request_data = wdata;
    table_pending = 1'b1;
    wait (!table_pending);
    rdata = table_response_data;
    error = table_response_error;
  endtask

  task automatic table_write(input table_id_e table_id, input int index, input logic [127:0] wdata, input bit expect_error = 0);
    logic [127:0] rdata;
    bit error;
    table_access(1'b1, table_id, index, wdata, rdata, error);
    if (error != expect_error) begin
      fail($sformatf("table %0d index %0d write: error %0d, expected %0d", table_id, index, error, expect_error));
    end
  endtask

  task automatic table_read(input table_id_e table_id, input int index, output logic [127:0] rdata, input bit expect_error = 0);
    bit error;
    table_access(1'b0, table_id, index, '0, rdata, error);
    if (error != expect_error) begin
      fail($sformatf("table %0d index %0d read: error %0d, expected %0d", table_id, index, error, expect_error));
    end
  endtask

  // Write class configuration inside a commit
  task automatic set_class(input int tc, input bit express, input bit strict, input int max_length, input int quantum);
    logic [127:0] entry;
    tables.pause_request = 1'b1;
    while (!tables.paused) begin
      @(posedge clk);
      #1;
    end
    entry = '0;
    entry[15:0] = 16'(quantum);
    entry[27:16] = 12'(max_length);
    entry[32] = express;
    entry[33] = strict;
    table_write(TC_TABLE, tc, entry);
    tables.pause_request = 1'b0;
    @(posedge clk);
    #1;
    tc_express[tc] = express;
    tc_strict[tc] = strict;
    tc_max_length[tc] = max_length;
    tc_quantum[tc] = quantum;
  endtask

  // Cycle interface monitor
  int restart_pulses;

  longint step_clock;

  always @(posedge clk) begin
    if (rst_n && time_bus.step_valid) begin
      step_clock = cycle_number;
    end
    if (rst_n && cycle.restart) begin
      restart_pulses++;
      if (cycle_number != step_clock + 1) begin
        fail($sformatf("restart pulse %0d clocks after the step", cycle_number - step_clock));
      end
    end
  end

  // Containers that a restart drops (egress scheduler chapter, Time steps). A restart pulse marks
  // every container whose head was taken before its clock and whose first word had not been offered
  // by it. A head taken later is marked when its restart count differs from the pulses counted up to
  // and including the clock of the head. The marks are made at the falling edge, once every monitor
  // at the rising edge has recorded the clock.
  longint pulse_records[$];
  longint last_pulse_clock;
  int step_marks;
  int pulse_clock_heads;

  always @(posedge clk) begin
    if (rst_n && cycle.restart) begin
      pulse_records.push_back(cycle_number);
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      pulse_records.delete();
      heads_to_judge.delete();
      model_restart_count = '0;
      last_pulse_clock = -1;
    end else begin
      while (pulse_records.size() != 0) begin
        longint pulse_clock;
        pulse_clock = pulse_records.pop_front();
        foreach (frames[id]) begin
          if (!frames[id].from_host && frames[id].accepted && !frames[id].oversize_at_entry && !frames[id].step_doomed
              && frames[id].accepted_clock < pulse_clock
              && (frames[id].offered_clock == 0 || frames[id].offered_clock > pulse_clock)) begin
            frames[id].step_doomed = 1'b1;
            step_marks++;
          end
        end
        model_restart_count++;
        last_pulse_clock = pulse_clock;
      end
      while (heads_to_judge.size() != 0) begin
        int id;
        id = heads_to_judge.pop_front();
        if (frames.exists(id) && !frames[id].from_host && !frames[id].oversize_at_entry) begin
          if (frames[id].accepted_clock == last_pulse_clock) begin
            pulse_clock_heads++;
          end
          if (!frames[id].step_doomed && frames[id].restart_count != model_restart_count) begin
            frames[id].step_doomed = 1'b1;
            step_marks++;
          end
        end
      end
    end
  end

  // A frame dropped for a time step, unless it is also dropped as oversize
  function automatic bit dropped_for_step(int id);
    return frames[id].step_doomed && !frames[id].sent && !frames[id].oversize_at_entry
      && frames[id].length <= tc_max_length[frames[id].tc] && !frames[id].window_doomed;
  endfunction
