// Ethernet ingress tests

  // Configuration model
  int id_stream[bit [59:0]];
  filter_entry_t filter_model[NUM_STREAMS];
  bit sticky_model[NUM_STREAMS];
  longint meter_committed[NUM_STREAMS];
  longint meter_excess[NUM_STREAMS];
  bit unmatched_to_host_model;
  bit expect_congested;
  int expected_counts[string];
  packet_t expected_packets[$];
  int expected_frer_requests;
  int frames_sent;

  // Lookup hash, one key bit per step from bit 63
  function automatic bit [31:0] crc_step(input bit [31:0] crc, input bit [63:0] key, input bit [31:0] poly);
    for (int bit_index = 63; bit_index >= 0; bit_index--) begin
      bit feedback;
      feedback = crc[31] ^ key[bit_index];
      crc = {crc[30:0], 1'b0} ^ (feedback ? poly : 32'd0);
    end
    return crc;
  endfunction

  function automatic int way_slot(input bit [47:0] destination, input bit [11:0] vid, input int way);
    bit [63:0] key;
    bit [31:0] crc32;
    bit [31:0] crc32c;
    key = {4'b0, destination, vid};
    crc32 = crc_step(32'hFFFF_FFFF, key, 32'h04C1_1DB7);
    crc32c = crc_step(32'hFFFF_FFFF, key, 32'h1EDC_6F41);
    case (way)
      0: return crc32[6:0];
      1: return crc32[18:12];
      2: return crc32c[6:0];
      default: return crc32c[18:12];
    endcase
  endfunction

  // Register and table access
  task automatic table_access(input table_id_e table_id, input int index, input bit write,
                              input logic [127:0] data, output logic [127:0] read_data, output bit error);
    tables.req_valid <= 1'b1;
    tables.req_write <= write;
    tables.req_table <= table_id;
    tables.req_index <= TABLE_INDEX_W'(index);
    tables.req_data <= data;
    do @(posedge clk); while (!tables.req_ready);
    tables.req_valid <= 1'b0;
    do @(posedge clk); while (!tables.resp_valid);
    read_data = tables.resp_data;
    error = tables.resp_error;
  endtask

  task automatic table_write(input table_id_e table_id, input int index, input logic [127:0] data);
    logic [127:0] ignored;
    bit error;
    table_access(table_id, index, 1'b1, data, ignored, error);
    if (error) begin
      fail($sformatf("table %0d index %0d write refused", table_id, index));
    end
  endtask

  task automatic csr_access(input int address, input bit write, input logic [31:0] data,
                            output logic [31:0] read_data, output bit error);
    csr.req_valid <= 1'b1;
    csr.req_write <= write;
    csr.req_addr <= CSR_ADDR_W'(address);
    csr.req_wdata <= data;
    do @(posedge clk); while (!csr.req_ready);
    csr.req_valid <= 1'b0;
    do @(posedge clk); while (!csr.resp_valid);
    read_data = csr.resp_rdata;
    error = csr.resp_error;
  endtask

  task automatic place_stream(input bit [47:0] destination, input bit [11:0] vid, input int way, input int stream);
    logic [127:0] entry;
    entry = '0;
    entry[11:0] = vid;
    entry[59:12] = destination;
    entry[63] = 1'b1;
    entry[71:64] = 8'(stream);
    table_write(TABLE_STREAM_ID_A, way * 128 + way_slot(destination, vid, way), entry);
    id_stream[{destination, vid}] = stream;
  endtask

  task automatic set_filter(input int stream, input filter_entry_t entry, input bit sticky_closed);
    logic [127:0] data;
    data = '0;
    data[0] = entry.enable;
    data[1] = entry.container;
    data[27:16] = 12'(entry.max_sdu);
    data[33:32] = 2'(entry.gate_mode);
    data[38:36] = 3'(entry.gate_tc);
    data[40] = entry.sticky_enable;
    data[41] = sticky_closed;
    data[48] = entry.meter_enable;
    data[63:56] = 8'(entry.meter);
    table_write(TABLE_STREAM_FILTER_A, stream, data);
    filter_model[stream] = entry;
    sticky_model[stream] = sticky_closed;
  endtask

  // Zero rates, so colors follow from the bursts alone
  task automatic set_meter(input int meter, input int committed_burst, input int excess_burst);
    logic [127:0] data;
    data = '0;
    data[47:32] = 16'(committed_burst);
    data[111:96] = 16'(excess_burst);
    table_write(TABLE_METER_A, meter, data);
    meter_committed[meter] = committed_burst;
    meter_excess[meter] = excess_burst;
  endtask

  function automatic filter_entry_t container_filter(input int max_sdu);
    filter_entry_t entry;
    entry = '{enable: 1, container: 1, max_sdu: max_sdu, gate_mode: 0, gate_tc: 0, sticky_enable: 0,
              meter_enable: 0, meter: 0};
    return entry;
  endfunction

  // Frames
  function automatic bytes_t build_frame(input bit [47:0] destination, input bit vlan, input bit [11:0] vid,
                                         input bit rtag, input int sequence_number, input bit [15:0] ethertype,
                                         input int length);
    bytes_t data;
    for (int index = 0; index < 6; index++) data.push_back(destination[47-8*index-:8]);
    for (int index = 0; index < 6; index++) data.push_back(8'($urandom));
    if (vlan) begin
      data.push_back(8'h81);
      data.push_back(8'h00);
      data.push_back({3'd5, 1'b0, vid[11:8]});
      data.push_back(vid[7:0]);
    end
    if (rtag) begin
      data.push_back(8'hF1);
      data.push_back(8'hC1);
      data.push_back(8'h00);
      data.push_back(8'h00);
      data.push_back(8'(sequence_number >> 8));
      data.push_back(8'(sequence_number));
    end
    data.push_back(ethertype[15:8]);
    data.push_back(ethertype[7:0]);
    while (data.size() < length) data.push_back(8'($urandom));
    while (data.size() > length) void'(data.pop_back());
    return data;
  endfunction

  int gap_percent;
  bit line_rate_pacing;
  longint line_free_clock[2];
  frame_t send_queue[2][$];
  bit driving[2];

  // Preamble, FCS and interframe gap on the wire
  localparam int WIRE_OVERHEAD_BYTES = 24;

  // Clocks of 3 ns from the first beat to the given byte at 1 Gb/s, rounded up
  function automatic longint line_rate_clocks(input int bytes);
    return (longint'(bytes) * 8 + 2) / 3;
  endfunction

  task automatic drive_context(input int context_index);
    forever begin
      frame_t frame;
      longint start_clock;
      wait (send_queue[context_index].size() > 0);
      driving[context_index] = 1;
      frame = send_queue[context_index].pop_front();

      // Start no earlier than the wire time of the previous frame allows
      start_clock = clock_count;
      if (line_rate_pacing && line_free_clock[context_index] > start_clock) begin
        start_clock = line_free_clock[context_index];
      end
      line_free_clock[context_index] = start_clock + line_rate_clocks(frame.data.size() + WIRE_OVERHEAD_BYTES);

      for (int beat = 0; beat * 4 < frame.data.size(); beat++) begin
        if (line_rate_pacing) begin
          while (clock_count < start_clock + line_rate_clocks(4 * beat)) begin
            rx_tvalid[context_index] <= 1'b0;
            @(posedge clk);
          end
        end
        while (!line_rate_pacing && $urandom_range(99) < gap_percent) begin
          rx_tvalid[context_index] <= 1'b0;
          @(posedge clk);
        end
        rx_tvalid[context_index] <= 1'b1;
        rx_tlast[context_index] <= (beat + 1) * 4 >= frame.data.size();
        rx_tuser[context_index] <= frame.mac_error && (beat + 1) * 4 >= frame.data.size();
        for (int lane = 0; lane < 4; lane++) begin
          bit present;
          present = beat * 4 + lane < frame.data.size();
          rx_tkeep[context_index][lane] <= present;
          rx_tdata[context_index][8*lane+:8] <= present ? frame.data[beat*4+lane] : 8'($urandom);
        end
        do @(posedge clk); while (!rx_tready[context_index]);
      end
      rx_tvalid[context_index] <= 1'b0;
      driving[context_index] = 0;
    end
  endtask

  // Outcome model
  function automatic void count(input int set, input int index, input int counter);
    expected_counts[$sformatf("%0d/%0d/%0d", set, index, counter)]++;
  endfunction

  // Predict one frame in processing order
  function automatic void predict(input frame_t frame, input bit buffer_refused);
    bit [47:0] destination;
    bit vlan;
    bit rtag;
    bit [11:0] vid;
    int header_bytes;
    bit [15:0] ethertype;
    int sequence_number;
    int stream;
    bit hit;
    bit known;
    bit yellow;
    bit host;
    drop_reason_e reason;
    bytes_t data;
    filter_entry_t entry;

    // Parse the header
    data = frame.data;
    while (data.size() < 24) data.push_back(8'h00);
    destination = {data[0], data[1], data[2], data[3], data[4], data[5]};
    vlan = {data[12], data[13]} == 16'h8100;
    vid = vlan ? {data[14][3:0], data[15]} : 12'd0;
    header_bytes = vlan ? 16 : 12;
    rtag = {data[header_bytes], data[header_bytes+1]} == 16'hF1C1;
    sequence_number = rtag ? {data[header_bytes+4], data[header_bytes+5]} : 0;
    ethertype = rtag ? {data[header_bytes+6], data[header_bytes+7]} : {data[header_bytes], data[header_bytes+1]};
    header_bytes += rtag ? 8 : 2;

    // Look up the stream
    hit = id_stream.exists({destination, vid});
    stream = hit ? id_stream[{destination, vid}] : 0;
    entry = filter_model[stream];

    // Count the frame in
    known = 0;
    yellow = 0;
    host = 0;
    reason = DROP_NONE;
    frames_sent++;
    count(STAT_SET_PORT, PORT, STAT_FRAMES_IN);

    // Decide the drop reason
    if (frame.mac_error) begin
      reason = DROP_MAC_ERROR;
    end else if (frame.data.size() < header_bytes || frame.data.size() > 1536) begin
      reason = DROP_LENGTH;
    end else if (ethertype == 16'h88F7 || (!hit && unmatched_to_host_model)) begin
      reason = buffer_refused ? DROP_NO_BUFFER : DROP_NONE;
      host = 1;
    end else if (!hit) begin
      reason = DROP_FILTERED;
    end else begin
      known = 1;
      if (!entry.enable) begin
        reason = DROP_FILTERED;
      end else if (frame.data.size() > entry.max_sdu) begin
        reason = DROP_LENGTH;
      end else if (sticky_model[stream] || entry.gate_mode == 1 || (entry.gate_mode == 2 && !gate_state[entry.gate_tc])) begin
        reason = DROP_GATE_CLOSED;
        if (entry.sticky_enable) sticky_model[stream] = 1;
      end else begin
        // Meter the frame
        if (entry.meter_enable) begin
          if (meter_committed[entry.meter] >= frame.data.size()) begin
            meter_committed[entry.meter] -= frame.data.size();
          end else if (meter_excess[entry.meter] >= frame.data.size()) begin
            meter_excess[entry.meter] -= frame.data.size();
            yellow = 1;
          end else begin
            reason = DROP_METER_RED;
          end
        end

        // Drop it without a buffer
        if (reason == DROP_NONE && buffer_refused) begin
          reason = DROP_NO_BUFFER;
        end

        // Ask the recovery function
        if (reason == DROP_NONE) begin
          int key;
          expected_frer_requests++;
          key = {8'(stream), 16'(sequence_number)};
          if (rtag && seen_model.exists(key)) begin
            reason = DROP_FRER_DISCARD;
          end
          seen_model[key] = 1;
        end

        // Send non-container frames to the host
        if (reason == DROP_NONE && !entry.container) begin
          host = 1;

        // Drop host frames while congested
        end
      end
    end

    // Count the drop or expect the packet
    if (reason == DROP_NONE && host && expect_congested) begin
      reason = DROP_CONGESTED;
    end
    if (reason != DROP_NONE) begin
      count(STAT_SET_PORT, PORT, reason);
      if (known) count(STAT_SET_STREAM, stream, reason);
    end else begin
      packet_t packet;
      packet.stream = stream;
      packet.sequence_number = sequence_number;
      packet.length = frame.data.size();
      packet.rx_port = PORT;
      packet.host = host;
      packet.rx_context = frame.context_index;
      if (host) begin
        packet.stream = 0;
        packet.sequence_number = 0;
      end

      // Count a yellow frame
      packet.data = frame.data;
      expected_packets.push_back(packet);
    end
    if (yellow) count(STAT_SET_STREAM, stream, STAT_METER_YELLOW);
  endfunction

  bit seen_model[int];

  // Send one frame and let the unit finish it
  task automatic send_one(input int context_index, input bytes_t data, input bit mac_error, input bit refused);
    frame_t frame;
    frame = '{data: data, mac_error: mac_error, context_index: context_index};
    predict(frame, refused);
    send_queue[context_index].push_back(frame);
    wait (send_queue[context_index].size() == 0);
    wait (!driving[context_index]);
    repeat (60) @(posedge clk);
  endtask

  task automatic wait_quiet();
    repeat (400) @(posedge clk);
  endtask

  // Checks
  function automatic string packet_key(input packet_t packet);
    return $sformatf("%0d/%0d/%0d/%0d/%0d", packet.host, packet.rx_context * packet.host, packet.stream,
                     packet.sequence_number, packet.length);
  endfunction

  task automatic check_all();
    int expected_by_key[string];
    wait_quiet();

    // Match the delivered packets with the expected ones
    if (received.size() != expected_packets.size()) begin
      fail($sformatf("%0d packets delivered, %0d expected", received.size(), expected_packets.size()));
    end
    foreach (expected_packets[index]) expected_by_key[packet_key(expected_packets[index])]++;
    foreach (received[index]) begin
      string key;
      key = packet_key(received[index]);
      if (!expected_by_key.exists(key) || expected_by_key[key] == 0) begin
        fail($sformatf("unexpected packet %s", key));
      end else begin
        expected_by_key[key]--;
        if (received[index].rx_port != PORT) fail("descriptor port");
        foreach (expected_packets[other]) begin
          if (packet_key(expected_packets[other]) == key && check_data) begin
            foreach (expected_packets[other].data[byte_index]) begin
              if (expected_packets[other].data[byte_index] != received[index].data[byte_index]) begin
                fail($sformatf("packet %s byte %0d is %h, expected %h", key, byte_index,
                               received[index].data[byte_index], expected_packets[other].data[byte_index]));
                break;
              end
            end
            break;
          end
        end
      end
      checked++;
    end

    // Compare the counters
    foreach (expected_counts[key]) begin
      if (!counted.exists(key) || counted[key] != expected_counts[key]) begin
        fail($sformatf("counter %s: %0d events, %0d expected", key, counted.exists(key) ? counted[key] : 0,
                       expected_counts[key]));
      end
      checked++;
    end
    foreach (counted[key]) begin
      if (!expected_counts.exists(key)) fail($sformatf("counter %s: %0d unexpected events", key, counted[key]));
    end

    // Check the recovery requests and the cells
    if (frer_requests != expected_frer_requests) begin
      fail($sformatf("%0d recovery requests, %0d expected", frer_requests, expected_frer_requests));
    end
    if (free_cells.size() != NUM_CELLS) begin
      fail($sformatf("%0d cells still held", NUM_CELLS - free_cells.size()));
    end

    $display("  checked %0d packets and counters, %0d frames, %0d cell allocations", checked, frames_sent, allocations);
  endtask

  task automatic clear_expectations();
    expected_counts.delete();
    counted.delete();
    expected_packets.delete();
    received.delete();
    expected_frer_requests = 0;
    frer_requests = 0;
    seen.delete();
    seen_model.delete();
  endtask

  // Reset and init
  task automatic start_unit();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    reset_buffer();
    id_stream.delete();
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      filter_model[stream] = '{default: 0};
      sticky_model[stream] = 0;
    end
    unmatched_to_host_model = 0;
    clear_expectations();
    rst_n <= 1'b1;
    wait (operational);
    @(posedge clk);
  endtask

  // The first frame after reset is discarded without a count
  task automatic sync_contexts();
    for (int context_index = 0; context_index < 2; context_index++) begin
      frame_t frame;
      frame = '{data: build_frame(48'h0100_5E00_0001, 1, 12'd1, 0, 0, 16'h0800, 64), mac_error: 0,
                context_index: context_index};
      send_queue[context_index].push_back(frame);
    end
    wait (send_queue[0].size() == 0 && send_queue[1].size() == 0);
    wait (!driving[0] && !driving[1]);
    repeat (20) @(posedge clk);
  endtask

  // Tests
  task automatic test_identify();
    bit [47:0] destinations[4];
    logic [127:0] data;
    logic [31:0] word;
    bit error;
    $display("  placing streams in all four ways");
    for (int way = 0; way < 4; way++) begin
      destinations[way] = 48'h0200_0000_0010 + 48'(way);
      place_stream(destinations[way], 12'(100 + way), way, 10 + way);
      set_filter(10 + way, container_filter(1500), 0);
    end
    place_stream(48'h0200_0000_0099, 12'd0, 1, 20);
    set_filter(20, container_filter(1500), 0);
    place_stream(48'h0200_0000_0098, 12'd7, 2, 21);
    set_filter(21, '{enable: 1, container: 0, max_sdu: 1500, gate_mode: 0, gate_tc: 0, sticky_enable: 0,
                     meter_enable: 0, meter: 0}, 0);
    place_stream(48'h0200_0000_0097, 12'd8, 3, 22);
    set_filter(22, '{default: 0}, 0);

    // Read entries back and check refusals
    table_access(TABLE_STREAM_ID_A, 2 * 128 + way_slot(destinations[2], 12'd102, 2), 0, '0, data, error);
    if (error || data[59:12] != destinations[2] || data[11:0] != 12'd102 || !data[63] || data[71:64] != 8'd12) begin
      fail($sformatf("identification entry reads back %h", data));
    end
    table_access(TABLE_STREAM_FILTER_A, 10, 0, '0, data, error);
    if (error || data[27:16] != 12'd1500 || data[1:0] != 2'b11) fail($sformatf("filter entry reads back %h", data));
    table_access(TABLE_STREAM_ID_A, 512, 0, '0, data, error);
    if (!error) fail("index 512 of the identification table accepted");
    table_access(TABLE_STREAM_FILTER_A, 3, 1, 128'h3_0000_0000, data, error);
    if (!error) fail("gate mode 3 accepted");
    table_access(TABLE_STREAM_ID_B, 0, 0, '0, data, error);
    if (!error) fail("table of the other port accepted");
    csr_access(5, 0, '0, word, error);
    if (!error) fail("unmapped register answered");

    sync_contexts();

    $display("  container frames on every way, both contexts");
    for (int round = 0; round < 3; round++) begin
      for (int way = 0; way < 4; way++) begin
        send_one((round + way) % 2, build_frame(destinations[way], 1, 12'(100 + way), 1, round * 4 + way, 16'h88B5,
                 60 + 97 * way + 13 * round), 0, 0);
      end
    end

    $display("  untagged, unmatched, PTP, host and disabled streams");
    send_one(0, build_frame(48'h0200_0000_0099, 0, 0, 1, 5, 16'h88B5, 80), 0, 0);
    send_one(1, build_frame(48'h0200_0000_0099, 0, 0, 0, 0, 16'h88B5, 70), 0, 0);
    send_one(0, build_frame(48'h0200_0000_0010, 1, 12'd101, 1, 1, 16'h88B5, 90), 0, 0);
    send_one(0, build_frame(48'h0200_0000_0098, 1, 12'd7, 1, 9, 16'h0800, 100), 0, 0);
    send_one(1, build_frame(48'h0200_0000_0097, 1, 12'd8, 1, 9, 16'h0800, 100), 0, 0);
    send_one(1, build_frame(48'h0200_0000_0010, 1, 12'd100, 0, 0, 16'h88F7, 90), 0, 0);
    csr_access(1, 1, 32'd1, word, error);
    unmatched_to_host_model = 1;
    send_one(0, build_frame(48'h0200_0000_0055, 1, 12'd3, 0, 0, 16'h0800, 64), 0, 0);
    csr_access(1, 0, '0, word, error);
    if (word != 32'd1) fail("CONTROL reads back wrong");
    check_all();
  endtask

  // The best-effort pending list holds four frames, so the fifth host frame of a stall is congested
  task automatic test_host_stall();
    int containers;
    place_stream(48'h0200_0000_0001, 12'd5, 0, 1);
    set_filter(1, container_filter(1522), 0);
    sync_contexts();

    $display("  best-effort lane held while PTP frames and containers arrive");
    host_hold = 1;
    for (int index = 0; index < 7; index++) begin
      expect_congested = index >= 4;
      send_one(index % 2, build_frame(48'h0180_C200_000E, 0, 0, 0, 0, 16'h88F7, 64 + index), 0, 0);
      expect_congested = 0;
      send_one(index % 2, build_frame(48'h0200_0000_0001, 1, 12'd5, 1, index, 16'h88B5, 100), 0, 0);
    end
    repeat (200) @(posedge clk);
    containers = 0;
    foreach (received[index]) begin
      if (received[index].host) fail("host frame delivered while the lane was held");
      else containers++;
    end
    if (containers != 7) fail($sformatf("%0d of 7 containers delivered while the host lane was held", containers));

    $display("  release the lane");
    host_hold = 0;
    check_all();
  endtask

  task automatic test_drops();
    place_stream(48'h0200_0000_0001, 12'd5, 0, 1);
    set_filter(1, container_filter(200), 0);
    place_stream(48'h0200_0000_0002, 12'd5, 1, 2);
    set_filter(2, container_filter(1522), 0);
    sync_contexts();

    $display("  MAC error, short header, maximum SDU and overlong frames");
    send_one(0, build_frame(48'h0200_0000_0001, 1, 12'd5, 1, 1, 16'h88B5, 100), 1, 0);
    send_one(1, build_frame(48'h0200_0000_0001, 1, 12'd5, 1, 2, 16'h88B5, 21), 0, 0);
    send_one(0, build_frame(48'h0200_0000_0001, 1, 12'd5, 1, 3, 16'h88B5, 200), 0, 0);
    send_one(0, build_frame(48'h0200_0000_0001, 1, 12'd5, 1, 4, 16'h88B5, 201), 0, 0);
    send_one(1, build_frame(48'h0200_0000_0002, 1, 12'd5, 1, 5, 16'h88B5, 1522), 0, 0);
    set_filter(2, container_filter(4000), 0);
    send_one(1, build_frame(48'h0200_0000_0002, 1, 12'd5, 1, 6, 16'h88B5, 1600), 0, 0);

    $display("  refused cells and recovery discards");
    refuse_account[1] = 1;
    send_one(0, build_frame(48'h0200_0000_0001, 1, 12'd5, 1, 7, 16'h88B5, 150), 0, 1);
    refuse_account[1] = 0;
    send_one(0, build_frame(48'h0200_0000_0001, 1, 12'd5, 1, 7, 16'h88B5, 150), 0, 0);
    send_one(1, build_frame(48'h0200_0000_0001, 1, 12'd5, 1, 7, 16'h88B5, 150), 0, 0);
    send_one(1, build_frame(48'h0200_0000_0001, 1, 12'd5, 1, 8, 16'h88B5, 150), 0, 0);
    send_one(0, build_frame(48'h0200_0000_0001, 1, 12'd5, 1, 8, 16'h88B5, 150), 0, 0);
    check_all();
  endtask

  task automatic test_gate_meter();
    filter_entry_t entry;
    place_stream(48'h0200_0000_0003, 12'd9, 2, 3);
    entry = container_filter(1500);
    sync_contexts();

    $display("  gate modes");
    gate_state = 8'b0000_0100;
    entry.gate_mode = 1;
    set_filter(3, entry, 0);
    send_one(0, build_frame(48'h0200_0000_0003, 1, 12'd9, 1, 1, 16'h88B5, 100), 0, 0);
    send_one(1, build_frame(48'h0200_0000_0003, 1, 12'd9, 1, 1, 16'h88B5, 100), 0, 0);
    entry.gate_mode = 2;
    entry.gate_tc = 2;
    set_filter(3, entry, 0);
    send_one(0, build_frame(48'h0200_0000_0003, 1, 12'd9, 1, 2, 16'h88B5, 100), 0, 0);
    gate_state = 8'b1111_1011;
    send_one(0, build_frame(48'h0200_0000_0003, 1, 12'd9, 1, 3, 16'h88B5, 100), 0, 0);

    $display("  sticky close and its clearing");
    entry.sticky_enable = 1;
    set_filter(3, entry, 0);
    send_one(1, build_frame(48'h0200_0000_0003, 1, 12'd9, 1, 4, 16'h88B5, 100), 0, 0);
    gate_state = 8'b0000_0100;
    send_one(1, build_frame(48'h0200_0000_0003, 1, 12'd9, 1, 5, 16'h88B5, 100), 0, 0);
    set_filter(3, entry, 0);
    send_one(1, build_frame(48'h0200_0000_0003, 1, 12'd9, 1, 6, 16'h88B5, 100), 0, 0);

    $display("  meter colors");
    set_meter(7, 250, 150);
    entry = container_filter(1500);
    entry.meter_enable = 1;
    entry.meter = 7;
    set_filter(3, entry, 0);
    for (int index = 0; index < 6; index++) begin
      send_one(index % 2, build_frame(48'h0200_0000_0003, 1, 12'd9, 1, 10 + index, 16'h88B5, 100), 0, 0);
    end

    $display("  dropped copies leave the number to the other link");
    set_meter(7, 0, 0);
    send_one(0, build_frame(48'h0200_0000_0003, 1, 12'd9, 1, 20, 16'h88B5, 100), 0, 0);
    set_meter(7, 1000, 0);
    send_one(1, build_frame(48'h0200_0000_0003, 1, 12'd9, 1, 20, 16'h88B5, 100), 0, 0);
    entry.gate_mode = 1;
    set_filter(3, entry, 0);
    send_one(0, build_frame(48'h0200_0000_0003, 1, 12'd9, 1, 21, 16'h88B5, 100), 0, 0);
    entry.gate_mode = 0;
    set_filter(3, entry, 0);
    send_one(1, build_frame(48'h0200_0000_0003, 1, 12'd9, 1, 21, 16'h88B5, 100), 0, 0);
    refuse_account[3] = 1;
    send_one(0, build_frame(48'h0200_0000_0003, 1, 12'd9, 1, 22, 16'h88B5, 100), 0, 1);
    refuse_account[3] = 0;
    send_one(1, build_frame(48'h0200_0000_0003, 1, 12'd9, 1, 22, 16'h88B5, 100), 0, 0);
    check_all();
  endtask

  // Frame of the overrun drop of step 1, which is counted for the port alone
  function automatic void predict_overrun();
    frames_sent++;
    count(STAT_SET_PORT, PORT, STAT_FRAMES_IN);
    count(STAT_SET_PORT, PORT, DROP_NO_BUFFER);
  endfunction

  // Cell contents as text, to find a cell's frame
  function automatic string cell_key(input logic [CELL_BITS-1:0] word);
    return $sformatf("%064h", word);
  endfunction

  function automatic string cell_content(input bytes_t data, input int cell_index);
    logic [CELL_BITS-1:0] word;
    word = '0;
    for (int index = 0; index < CELL_BYTES; index++) begin
      if (cell_index * CELL_BYTES + index < data.size()) word[8*index+:8] = data[cell_index*CELL_BYTES+index];
    end
    return cell_key(word);
  endfunction

  // The verdict and slot release clocks are not seen at the ports, so bound them from port events
  // and take the outcome seen where the bounds leave it open. A drop that either limit may have
  // caused is taken as an overrun until the drop counts of its stream settle it.
  task automatic predict_context_limits(input frame_t frames[$], input int order[2][$]);
    int head_frame[string];
    int exit_frame[$];
    int handle_exits[int][$];
    longint last_write[int];
    int first_exit[int];
    int last_exit[int];
    int either_per_stream[int];
    int overruns;
    int slot_drops;
    int either_drops;
    int open_outcomes;
    int run_frame;
    int run_cell;
    foreach (frames[frame_index]) head_frame[cell_content(frames[frame_index].data, 0)] = frame_index;

    // Cells leave in runs of one frame, head cell first
    run_frame = -1;
    run_cell = 0;
    foreach (exit_cells[index]) begin
      string key;
      key = cell_key(exit_cells[index]);
      if (head_frame.exists(key)) begin
        run_frame = head_frame[key];
        run_cell = 0;
      end else begin
        run_cell++;
        if (run_frame < 0 || run_cell * CELL_BYTES >= frames[run_frame].data.size()
            || cell_content(frames[run_frame].data, run_cell) != key) begin
          fail($sformatf("cell leaving at clock %0d is no cell of frame %0d", exit_clocks[index], run_frame));
        end
      end
      exit_frame.push_back(run_frame);
      handle_exits[exit_handles[index]].push_back(index);
      if (!first_exit.exists(run_frame)) first_exit[run_frame] = index;
      last_exit[run_frame] = index;
    end

    // A cell write belongs to the frame of the next leaving of its handle
    foreach (write_handles[index]) begin
      int handle;
      handle = write_handles[index];
      if (!handle_exits.exists(handle) || handle_exits[handle].size() == 0) begin
        fail($sformatf("cell %0d written at clock %0d never left", handle, write_clocks[index]));
        continue;
      end
      last_write[exit_frame[handle_exits[handle].pop_front()]] = write_clocks[index];
    end

    overruns = 0;
    slot_drops = 0;
    either_drops = 0;
    open_outcomes = 0;
    for (int context_index = 0; context_index < 2; context_index++) begin
      longint first_beat[$];
      longint verdict_earliest[$];
      longint verdict_latest[$];
      longint release_earliest[$];
      longint release_latest[$];
      bit stored[$];
      bit tracked_surely[$];
      bit tracked_maybe[$];
      longint next_latest;
      longint previous_earliest;
      longint previous_request;
      if (first_beat_clocks[context_index].size() != order[context_index].size()
          || last_beat_clocks[context_index].size() != order[context_index].size()) begin
        fail($sformatf("context %0d: %0d first and %0d last beats seen for %0d frames", context_index,
                       first_beat_clocks[context_index].size(), last_beat_clocks[context_index].size(),
                       order[context_index].size()));
        continue;
      end

      // Bound the clocks of every frame from its own events
      foreach (order[context_index][position]) begin
        int frame_index;
        frame_index = order[context_index][position];
        first_beat.push_back(first_beat_clocks[context_index][position]);
        stored.push_back(last_write.exists(frame_index));
        verdict_earliest.push_back(last_beat_clocks[context_index][position] + 1);
        verdict_latest.push_back(0);
        release_earliest.push_back(0);
        release_latest.push_back(0);
        if (stored[position]) begin
          int tail;
          if (!last_exit.exists(frame_index)) begin
            fail($sformatf("frame %0d was stored but no cell of it left", frame_index));
            stored[position] = 0;
            continue;
          end
          tail = last_exit[frame_index];
          if (last_write[frame_index] + 1 > verdict_earliest[position]) begin
            verdict_earliest[position] = last_write[frame_index] + 1;
          end
          release_earliest[position] = last_write[frame_index] + 1;
          if (tail >= 4 && exit_clocks[tail-4] + 1 > release_earliest[position]) begin
            release_earliest[position] = exit_clocks[tail-4] + 1;
          end
          if (frer_request_clocks.exists(frame_index)
              && frer_request_clocks[frame_index] + 3 > release_earliest[position]) begin
            release_earliest[position] = frer_request_clocks[frame_index] + 3;
          end
          release_latest[position] = exit_clocks[tail] - 1;
        end
      end

      // Verdicts of one context come in order, so a frame is judged before the next one
      next_latest = 64'h7FFF_FFFF_FFFF_FFFF;
      for (int position = order[context_index].size() - 1; position >= 0; position--) begin
        int frame_index;
        frame_index = order[context_index][position];
        if (frer_request_clocks.exists(frame_index) && frer_request_clocks[frame_index] - 1 < next_latest) begin
          next_latest = frer_request_clocks[frame_index] - 1;
        end
        if (stored[position] && exit_clocks[first_exit[frame_index]] - 1 < next_latest) begin
          next_latest = exit_clocks[first_exit[frame_index]] - 1;
        end
        verdict_latest[position] = next_latest;
      end

      // Decide each frame in arrival order
      previous_earliest = 0;
      previous_request = 0;
      foreach (order[context_index][position]) begin
        int frame_index;
        int waiting_least;
        int waiting_most;
        int held_least;
        int held_most;
        bit overrun_possible;
        bit full_possible;
        frame_index = order[context_index][position];

        // Bound the verdict clock
        if (previous_earliest + 1 > verdict_earliest[position]) verdict_earliest[position] = previous_earliest + 1;
        if (previous_request + 3 > verdict_earliest[position]) verdict_earliest[position] = previous_request + 3;

        // Count the frames in flight before it
        waiting_least = 0;
        waiting_most = 0;
        held_least = 0;
        held_most = 0;
        for (int earlier = 0; earlier < position; earlier++) begin
          if (tracked_surely[earlier] && verdict_earliest[earlier] >= first_beat[position]) waiting_least++;
          if (tracked_maybe[earlier] && verdict_latest[earlier] >= first_beat[position]) waiting_most++;
          if (stored[earlier] && release_earliest[earlier] >= first_beat[position]) held_least++;
          if (stored[earlier] && release_latest[earlier] >= first_beat[position]) held_most++;
        end

        // Predict the outcome
        overrun_possible = waiting_most >= 2;
        full_possible = held_most >= 4 && waiting_least < 2;
        if (stored[position]) begin
          if (waiting_least >= 2 || held_least >= 4) begin
            fail($sformatf("frame %0d stored while its context surely tracked %0d frames and held %0d", frame_index,
                           waiting_least, held_least));
          end
          if (overrun_possible || full_possible) open_outcomes++;
          tracked_surely.push_back(1);
          tracked_maybe.push_back(1);
          predict(frames[frame_index], 0);
        end else if (!overrun_possible && !full_possible) begin
          fail($sformatf("frame %0d not stored while its context had room", frame_index));
          tracked_surely.push_back(1);
          tracked_maybe.push_back(1);
          predict(frames[frame_index], 1);
        end else if (overrun_possible && full_possible) begin
          if (frames[frame_index].mac_error) begin
            fail($sformatf("frame %0d with a MAC error not stored, and either limit may have dropped it", frame_index));
          end
          either_drops++;
          either_per_stream[40 + frames[frame_index].data[5]]++;
          tracked_surely.push_back(0);
          tracked_maybe.push_back(1);
          predict_overrun();
        end else if (overrun_possible) begin
          if (waiting_least < 2) open_outcomes++;
          overruns++;
          tracked_surely.push_back(0);
          tracked_maybe.push_back(0);
          predict_overrun();
        end else begin
          if (held_least < 4) open_outcomes++;
          slot_drops++;
          tracked_surely.push_back(1);
          tracked_maybe.push_back(1);
          predict(frames[frame_index], 1);
        end

        // Advance the verdict order
        if (tracked_surely[position]) begin
          previous_earliest = verdict_earliest[position];
          previous_request = frer_request_clocks.exists(frame_index) ? frer_request_clocks[frame_index] : 0;
        end
      end
    end

    // Take the drops per stream of the frames that either limit may have dropped
    foreach (either_per_stream[stream]) begin
      string key;
      int seen_drops;
      int base_drops;
      key = $sformatf("%0d/%0d/%0d", STAT_SET_STREAM, stream, DROP_NO_BUFFER);
      seen_drops = counted.exists(key) ? counted[key] : 0;
      base_drops = expected_counts.exists(key) ? expected_counts[key] : 0;
      if (seen_drops < base_drops || seen_drops > base_drops + either_per_stream[stream]) begin
        fail($sformatf("stream %0d: %0d drops for full slots, %0d to %0d expected", stream, seen_drops, base_drops,
                       base_drops + either_per_stream[stream]));
      end else if (seen_drops > 0) begin
        expected_counts[key] = seen_drops;
      end
    end
    $display("  %0d frames found four frames held, %0d found two tracked, %0d found either", slot_drops, overruns,
             either_drops);
    $display("  %0d outcomes taken as seen within the bounds", open_outcomes);
  endtask

  // Both contexts with back-to-back beats and random lengths
  task automatic test_line_rate();
    frame_t frames[$];
    int order[2][$];
    for (int stream = 0; stream < 8; stream++) begin
      place_stream(48'h0200_0000_0100 + 48'(stream), 12'(stream + 1), stream % 4, 40 + stream);
      set_filter(40 + stream, container_filter(1522), 0);
    end
    sync_contexts();
    gap_percent = 0;
    fabric_stall_percent = 30;
    stat_stall_percent = 30;
    for (int context_index = 0; context_index < 2; context_index++) begin
      first_beat_clocks[context_index].delete();
      last_beat_clocks[context_index].delete();
    end
    write_clocks.delete();
    write_handles.delete();
    exit_clocks.delete();
    exit_handles.delete();
    exit_cells.delete();
    frer_request_clocks.delete();
    $display("  200 frames on each context at once");
    for (int index = 0; index < 400; index++) begin
      frame_t frame;
      int stream;
      stream = $urandom_range(7);
      frame.data = build_frame(48'h0200_0000_0100 + 48'(stream), 1, 12'(stream + 1), 1, index, 16'h88B5,
                               $urandom_range(60, (index % 10 == 0) ? 1522 : 200));
      frame.mac_error = $urandom_range(99) < 3;
      frame.context_index = index % 2;
      frames.push_back(frame);
      order[index % 2].push_back(index);
      send_queue[index % 2].push_back(frame);
    end

    // Wait for the traffic, then predict from the port events
    wait (send_queue[0].size() == 0 && send_queue[1].size() == 0);
    wait (!driving[0] && !driving[1]);
    wait_quiet();
    predict_context_limits(frames, order);
    check_all();
  endtask

  // Charge one meter from both contexts at full rate
  task automatic test_meter_shared();
    filter_entry_t entry;
    int red;
    int yellow;

    // Meter one stream with room for 20 committed and 15 excess frames
    place_stream(48'h0200_0000_0500, 12'd50, 1, 50);
    entry = container_filter(1522);
    entry.meter_enable = 1;
    entry.meter = 9;
    set_filter(50, entry, 0);
    set_meter(9, 20 * 100, 15 * 100);
    sync_contexts();
    gap_percent = 0;
    $display("  60 frames of 100 bytes on one meter from both contexts");
    for (int index = 0; index < 60; index++) begin
      frame_t frame;
      frame.data = build_frame(48'h0200_0000_0500, 1, 12'd50, 1, index, 16'h88B5, 100);
      frame.mac_error = 0;
      frame.context_index = index % 2;
      send_queue[index % 2].push_back(frame);
    end

    // Wait for the traffic, then count red and yellow frames
    wait (send_queue[0].size() == 0 && send_queue[1].size() == 0);
    wait (!driving[0] && !driving[1]);
    wait_quiet();
    red = counted.exists("2/0/12") ? counted["2/0/12"] : 0;
    yellow = counted.exists("0/50/41") ? counted["0/50/41"] : 0;
    if (red != 25 || yellow != 15 || received.size() != 35 || frer_requests != 35) begin
      fail($sformatf("%0d red, %0d yellow, %0d delivered, %0d requests, expected 25, 15, 35, 35", red, yellow,
                     received.size(), frer_requests));
    end
    if (free_cells.size() != NUM_CELLS) fail($sformatf("%0d cells still held", NUM_CELLS - free_cells.size()));
    $display("  %0d red, %0d yellow, %0d delivered", red, yellow, received.size());
  endtask

  // Refill at a nonzero rate, with margins far from every boundary
  task automatic test_meter_refill();
    filter_entry_t entry;
    logic [127:0] data;
    place_stream(48'h0200_0000_0600, 12'd60, 2, 70);
    entry = container_filter(1522);
    entry.meter_enable = 1;
    entry.meter = 11;
    set_filter(70, entry, 0);
    data = '0;
    data[23:0] = 24'(10 << 16);
    data[47:32] = 16'd200;
    table_write(TABLE_METER_A, 11, data);
    meter_excess[11] = 0;
    sync_contexts();

    $display("  burst of three frames, then a wait of 24 us that fills the bucket");
    meter_committed[11] = 200;
    for (int index = 0; index < 3; index++) begin
      send_one(index % 2, build_frame(48'h0200_0000_0600, 1, 12'd60, 1, index, 16'h88B5, 100), 0, 0);
    end
    repeat (8000) @(posedge clk);
    meter_committed[11] = 200;
    send_one(0, build_frame(48'h0200_0000_0600, 1, 12'd60, 1, 10, 16'h88B5, 100), 0, 0);
    send_one(1, build_frame(48'h0200_0000_0600, 1, 12'd60, 1, 11, 16'h88B5, 100), 0, 0);
    meter_committed[11] = 0;
    send_one(0, build_frame(48'h0200_0000_0600, 1, 12'd60, 1, 12, 16'h88B5, 100), 0, 0);

    $display("  a wait of 6 us refills 60 bytes, too few for a frame");
    repeat (2000) @(posedge clk);
    send_one(1, build_frame(48'h0200_0000_0600, 1, 12'd60, 1, 13, 16'h88B5, 100), 0, 0);
    check_all();
  endtask

  // Commits under traffic at the line rate of the port, each pause up to the longest a commit takes
  task automatic test_commit();
    localparam int LONGEST_PAUSE = 114;
    bit traffic_entry[int];
    int commits;
    int longest_wait;
    int longest_pause;
    for (int stream = 0; stream < 4; stream++) begin
      place_stream(48'h0200_0000_0300 + 48'(stream), 12'(stream + 1), stream, 60 + stream);
      set_filter(60 + stream, container_filter(1522), 0);
      traffic_entry[stream * 128 + way_slot(48'h0200_0000_0300 + 48'(stream), 12'(stream + 1), stream)] = 1;
    end
    sync_contexts();
    line_rate_pacing = 1;
    $display("  120 frames at 1 Gb/s on each context");
    for (int index = 0; index < 120; index++) begin
      frame_t frame;
      int stream;
      stream = $urandom_range(3);
      frame.data = build_frame(48'h0200_0000_0300 + 48'(stream), 1, 12'(stream + 1), 1, index, 16'h88B5,
                               $urandom_range(60, 300));
      frame.mac_error = 0;
      frame.context_index = index % 2;
      predict(frame, 0);
      send_queue[index % 2].push_back(frame);
    end

    // Commit until the traffic ends
    commits = 0;
    longest_wait = 0;
    longest_pause = 0;
    while (send_queue[0].size() > 0 || send_queue[1].size() > 0 || driving[0] || driving[1]) begin
      bit [47:0] destination;
      int waited;
      int pause_clocks;
      int way;
      longint request_clock;
      repeat ($urandom_range(50, 1500)) @(posedge clk);
      pause_clocks = ($urandom_range(2) == 0) ? LONGEST_PAUSE : $urandom_range(40, LONGEST_PAUSE);
      tables.pause_request <= 1'b1;
      request_clock = clock_count;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!tables.paused);
      if (waited > 12) fail($sformatf("paused after %0d clocks", waited));
      if (waited > longest_wait) longest_wait = waited;

      // Skip an identification write that would replace a traffic stream
      destination = 48'h0200_0000_0400 + 48'(commits);
      way = commits % 4;
      if (!traffic_entry.exists(way * 128 + way_slot(destination, 12'd9, way))) begin
        place_stream(destination, 12'd9, way, 100 + commits % 100);
      end
      set_filter(100 + commits % 100, container_filter(100 + commits % 100), 0);
      set_meter(100 + commits % 100, 1000, 1000);

      while (clock_count - request_clock < longint'(pause_clocks)) @(posedge clk);
      if (int'(clock_count - request_clock) > longest_pause) longest_pause = int'(clock_count - request_clock);
      tables.pause_request <= 1'b0;
      commits++;
    end
    $display("  %0d commits, paused at most %0d clocks after the request, pauses up to %0d clocks", commits,
             longest_wait, longest_pause);
    check_all();
  endtask

  // Offer one staged write as the registers unit does, and require it taken at once and answered next clock
  task automatic commit_write(input table_id_e table_id, input int index, input logic [127:0] data);
    tables.req_valid <= 1'b1;
    tables.req_write <= 1'b1;
    tables.req_table <= table_id;
    tables.req_index <= TABLE_INDEX_W'(index);
    tables.req_data <= data;
    @(posedge clk);
    if (!tables.req_ready) fail($sformatf("commit write to table %0d index %0d not taken when offered", table_id, index));
    while (!tables.req_ready) @(posedge clk);
    tables.req_valid <= 1'b0;
    @(posedge clk);
    if (!tables.resp_valid) begin
      fail($sformatf("commit write to table %0d index %0d not answered in the next clock", table_id, index));
      while (!tables.resp_valid) @(posedge clk);
    end
    if (tables.resp_error) fail($sformatf("commit write to table %0d index %0d refused", table_id, index));
    @(posedge clk);
  endtask

  // Commits of 16 staged writes while frames arrive at line rate on both contexts
  task automatic test_commit_writes();
    localparam int LONGEST_PAUSE = 114;
    localparam int WRITES = 16;
    bit traffic_entry[int];
    int commits;
    int longest_pause;
    int longest_wait;
    for (int stream = 0; stream < 4; stream++) begin
      place_stream(48'h0200_0000_0300 + 48'(stream), 12'(stream + 1), stream, 60 + stream);
      set_filter(60 + stream, container_filter(1522), 0);
      traffic_entry[stream * 128 + way_slot(48'h0200_0000_0300 + 48'(stream), 12'(stream + 1), stream)] = 1;
    end
    sync_contexts();
    line_rate_pacing = 1;
    $display("  120 frames at 1 Gb/s on each context, commits of %0d writes", WRITES);
    for (int index = 0; index < 120; index++) begin
      frame_t frame;
      int stream;
      stream = $urandom_range(3);
      frame.data = build_frame(48'h0200_0000_0300 + 48'(stream), 1, 12'(stream + 1), 1, index, 16'h88B5,
                               $urandom_range(60, 300));
      frame.mac_error = 0;
      frame.context_index = index % 2;
      predict(frame, 0);
      send_queue[index % 2].push_back(frame);
    end

    commits = 0;
    longest_pause = 0;
    longest_wait = 0;
    while (send_queue[0].size() > 0 || send_queue[1].size() > 0 || driving[0] || driving[1]) begin
      longint request_clock;
      int waited;
      int pause_clocks;
      repeat ($urandom_range(20, 600)) @(posedge clk);

      // Pause, then issue the writes one at a time in the order staged
      tables.pause_request <= 1'b1;
      request_clock = clock_count;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!tables.paused);
      if (waited > 12) fail($sformatf("paused after %0d clocks", waited));
      if (waited > longest_wait) longest_wait = waited;

      // Write each entry and its model
      for (int write = 0; write < WRITES; write++) begin
        int slot;
        logic [127:0] entry;
        slot = 100 + (commits * WRITES + write) % 150;
        entry = '0;
        case (write % 3)
          0: begin
            bit [47:0] destination;
            int way;
            destination = 48'h0200_0000_0400 + 48'(slot);
            way = write % 4;
            if (traffic_entry.exists(way * 128 + way_slot(destination, 12'd9, way))) way = (way + 1) % 4;
            if (traffic_entry.exists(way * 128 + way_slot(destination, 12'd9, way))) way = (way + 1) % 4;
            entry[11:0] = 12'd9;
            entry[59:12] = destination;
            entry[63] = 1'b1;
            entry[71:64] = 8'(slot);
            commit_write(TABLE_STREAM_ID_A, way * 128 + way_slot(destination, 12'd9, way), entry);
            id_stream[{destination, 12'd9}] = slot;
          end
          1: begin
            entry[0] = 1'b1;
            entry[1] = 1'b1;
            entry[27:16] = 12'(slot + 100);
            commit_write(TABLE_STREAM_FILTER_A, slot, entry);
            filter_model[slot] = container_filter(slot + 100);
            sticky_model[slot] = 0;
          end
          default: begin
            entry[47:32] = 16'(1000 + slot);
            entry[111:96] = 16'(2000 + slot);
            commit_write(TABLE_METER_A, slot, entry);
            meter_committed[slot] = 1000 + slot;
            meter_excess[slot] = 2000 + slot;
          end
        endcase
      end

      // Drop the request the clock after the last answer
      tables.pause_request <= 1'b0;
      pause_clocks = int'(clock_count - request_clock);
      if (pause_clocks > LONGEST_PAUSE) fail($sformatf("commit of %0d writes paused %0d clocks, bound %0d", WRITES,
                                                       pause_clocks, LONGEST_PAUSE));
      if (pause_clocks > longest_pause) longest_pause = pause_clocks;
      commits++;
      @(posedge clk);
    end
    $display("  %0d commits of %0d writes, paused at most %0d clocks after the request, pauses up to %0d clocks",
             commits, WRITES, longest_wait, longest_pause);
    if (commits < 3) fail($sformatf("only %0d commits ran during the traffic", commits));
    check_all();

    // Read back the entries of the last commit
    for (int write = 0; write < WRITES; write++) begin
      int slot;
      logic [127:0] value;
      bit error;
      slot = 100 + ((commits - 1) * WRITES + write) % 150;
      if (write % 3 == 1) begin
        table_access(TABLE_STREAM_FILTER_A, slot, 1'b0, '0, value, error);
        if (error || value[27:16] != 12'(slot + 100)) fail($sformatf("filter %0d reads %h after the commit", slot, value));
      end else if (write % 3 == 2) begin
        table_access(TABLE_METER_A, slot, 1'b0, '0, value, error);
        if (error || value[47:32] != 16'(1000 + slot) || value[111:96] != 16'(2000 + slot))
          fail($sformatf("meter %0d reads %h after the commit", slot, value));
      end
      checked++;
    end
  endtask

  // Reset in mid-frame, then resynchronize, then access in the first clock after init
  task automatic test_reset_resync();
    frame_t frame;
    logic [127:0] data;
    logic [31:0] word;
    bit error;
    place_stream(48'h0200_0000_0004, 12'd4, 3, 4);
    set_filter(4, container_filter(1500), 0);
    sync_contexts();
    send_one(0, build_frame(48'h0200_0000_0004, 1, 12'd4, 1, 1, 16'h88B5, 300), 0, 0);

    $display("  reset while both contexts are in mid-frame");
    for (int context_index = 0; context_index < 2; context_index++) begin
      frame = '{data: build_frame(48'h0200_0000_0004, 1, 12'd4, 1, 2, 16'h88B5, 600), mac_error: 0,
                context_index: context_index};
      send_queue[context_index].push_back(frame);
    end
    repeat (60) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    reset_buffer();
    rst_n <= 1'b1;
    @(posedge clk);
    wait (init_done);
    fork
      table_access(TABLE_STREAM_FILTER_A, 4, 0, '0, data, error);
      csr_access(0, 0, '0, word, error);
    join
    if (data[0] || error) fail("filter survived the init sweep");
    if (!word[0]) fail("STATUS does not show init done");
    wait (!driving[0] && !driving[1]);
    repeat (100) @(posedge clk);
    clear_expectations();
    id_stream.delete();
    place_stream(48'h0200_0000_0004, 12'd4, 3, 4);
    set_filter(4, container_filter(1500), 0);

    $display("  traffic after the resynchronization");
    for (int index = 0; index < 6; index++) begin
      send_one(index % 2, build_frame(48'h0200_0000_0004, 1, 12'd4, 1, 10 + index, 16'h88B5, 64 + 50 * index), 0, 0);
    end
    check_all();
  endtask

  // Random mix with random back-pressure and refusals
  task automatic test_random();
    for (int stream = 0; stream < 6; stream++) begin
      filter_entry_t entry;
      place_stream(48'h0200_0000_0200 + 48'(stream), 12'(stream), $urandom_range(3), stream);
      entry = container_filter($urandom_range(100, 1522));
      entry.container = $urandom_range(5) != 0;
      entry.gate_mode = $urandom_range(2);
      entry.gate_tc = $urandom_range(7);
      entry.meter_enable = $urandom_range(1);
      entry.meter = stream;
      set_filter(stream, entry, 0);
      set_meter(stream, $urandom_range(3000), $urandom_range(1000));
    end
    sync_contexts();
    gap_percent = 20;
    fabric_stall_percent = 40;
    stat_stall_percent = 50;
    frer_stall_percent = 40;
    alloc_stall_percent = 20;
    for (int index = 0; index < 150; index++) begin
      int stream;
      bit refused;
      stream = $urandom_range(6);
      gate_state = 8'($urandom);
      refused = $urandom_range(9) == 0;
      if (stream < 6) refuse_account[stream] = refused;
      refuse_account[257] = refused;
      send_one($urandom_range(1), build_frame(48'h0200_0000_0200 + 48'(stream), $urandom_range(3) != 0, 12'(stream),
               $urandom_range(4) != 0, $urandom_range(40), ($urandom_range(9) == 0) ? 16'h88F7 : 16'h88B5,
               $urandom_range(30, 700)), $urandom_range(19) == 0, refused);
      for (int account = 0; account < NUM_ACCOUNTS; account++) refuse_account[account] = 0;
    end
    check_all();
  endtask

  initial begin
    // Read the test and seed
    if (!$value$plusargs("test=%s", test_name)) test_name = "identify";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Start idle with every stall at its default
    rst_n = 1'b0;
    gate_state = '1;
    rx_tvalid = '{default: 0};
    rx_tlast = '{default: 0};
    rx_tuser = '{default: 0};
    rx_tkeep = '{default: 0};
    rx_tdata = '{default: 0};
    tables.req_valid = 1'b0;
    tables.pause_request = 1'b0;
    csr.req_valid = 1'b0;
    gap_percent = 10;
    line_rate_pacing = 0;
    line_free_clock = '{default: 0};
    fabric_stall_percent = 10;
    stat_stall_percent = 10;
    frer_stall_percent = 10;
    alloc_stall_percent = 5;
    frer_force_discard = 0;
    check_data = 1;
    host_hold = 0;
    expect_congested = 0;
    for (int account = 0; account < NUM_ACCOUNTS; account++) refuse_account[account] = 0;

    // Start the drivers and the unit
    fork
      drive_context(0);
      drive_context(1);
    join_none
    $display("test %s seed %0d", test_name, seed);
    start_unit();

    // Run the test
    case (test_name)
      "identify": test_identify();
      "drops": test_drops();
      "gate_meter": test_gate_meter();
      "line_rate": test_line_rate();
      "reset_resync": test_reset_resync();
      "commit": test_commit();
      "commit_writes": test_commit_writes();
      "meter_shared": test_meter_shared();
      "meter_refill": test_meter_refill();
      "random": test_random();
      "host_stall": test_host_stall();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    // Report the result
    if (errors != 0) begin
      $display("ERROR: %0d errors", errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED");
    $finish;
  end
