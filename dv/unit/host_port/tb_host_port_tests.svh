// Host port tests

  // Expected outcome
  port_frame_t expected_port[2][$];
  host_frame_t expected_host[$];
  int expected_counts[string];
  typedef struct {
    int     port;
    int     interface_index;
    int     tag;
    int     status;
    longint seconds;
    int     nanos;
  } report_model_t;
  report_model_t expected_drop_reports[$];
  int ingress_latency[2];
  int egress_latency[2];
  int lost_model;

  function automatic bit same_bytes(input bytes_t a, input bytes_t b);
    if (a.size() != b.size()) return 0;
    foreach (a[index]) if (a[index] != b[index]) return 0;
    return 1;
  endfunction

  function automatic bit same_report(input report_model_t a, input report_model_t b);
    return a.port == b.port && a.interface_index == b.interface_index && a.tag == b.tag && a.status == b.status
           && a.seconds == b.seconds && a.nanos == b.nanos;
  endfunction

  function automatic void count(input int set, input int index, input int counter);
    expected_counts[$sformatf("%0d/%0d/%0d", set, index, counter)]++;
  endfunction

  function automatic bytes_t make_bytes(input int length, input int label);
    bytes_t data;
    for (int index = 0; index < length; index++) begin
      data.push_back(8'(index == 0 ? label : $urandom));
    end
    return data;
  endfunction

  function automatic logic [31:0] send_header(input int ports, input int tc, input bit timestamp, input int tag);
    return 32'(1) | 32'(ports) << 4 | 32'(tc) << 8 | 32'(timestamp) << 15 | 32'(tag & 8'hFF) << 16;
  endfunction

  // Queue a raw message on host_in
  task automatic queue_message(input logic [31:0] header, input bytes_t data, input logic [3:0] last_keep_override,
                               input bit override);
    logic [31:0] words[$];
    logic [3:0] keep;
    words.push_back(header);
    for (int beat = 0; beat * 4 < data.size(); beat++) begin
      logic [31:0] word;
      word = 32'($urandom);
      for (int lane = 0; lane < 4; lane++) begin
        if (beat * 4 + lane < data.size()) word[8*lane+:8] = data[beat*4+lane];
      end
      words.push_back(word);
    end
    case (data.size() % 4)
      1: keep = 4'h1;
      2: keep = 4'h3;
      3: keep = 4'h7;
      default: keep = 4'hF;
    endcase
    if (override) keep = last_keep_override;
    in_words.push_back(words);
    in_keeps.push_back(keep);
  endtask

  // Predict and queue a frame to send
  task automatic send(input int ports, input int tc, input bit timestamp, input int tag, input bytes_t data,
                      input bit refused);
    drop_reason_e reason;
    reason = DROP_NONE;
    if (data.size() < 14 || data.size() > 1522) reason = DROP_LENGTH;
    else if (refused) reason = DROP_NO_BUFFER;
    predict_send(ports, tc, timestamp, tag, data, reason);
    queue_message(send_header(ports, tc, timestamp, tag), data, 4'h0, 1'b0);
  endtask

  function automatic void predict_send(input int ports, input int tc, input bit timestamp, input int tag,
                                       input bytes_t data, input drop_reason_e reason);
    for (int port = 0; port < 2; port++) begin
      if (!ports[port]) continue;
      if (reason == DROP_NONE) begin
        port_frame_t frame;
        frame = '{port: port, tc: tc, timestamp: timestamp, tag: tag & 8'hFF, data: data};
        expected_port[port].push_back(frame);
      end else begin
        count(STAT_SET_PORT, port, reason);
        if (timestamp) begin
          expected_drop_reports.push_back('{port: port, interface_index: 0, tag: tag & 8'hFF, status: reason,
                                            seconds: 0, nanos: 0});
        end
      end
    end
  endfunction

  // Offer a frame to the host egress sink
  task automatic feed(input int port, input int rx_context, input longint seconds, input int nanos, input bytes_t data);
    host_frame_t frame;
    frame = '{port: port, rx_context: rx_context, seconds: seconds, nanos: nanos, data: data};
    expected_host.push_back(frame);
    feed_queue.push_back(frame);
  endtask

  // Pulse timestamp and oversize drop inputs for one clock
  task automatic pulse_both(input logic [1:0][1:0] valid, input logic [1:0] drop_valid, input int tag_base);
    @(negedge clk);
    timestamp_valid <= valid;
    timestamp_drop_valid <= drop_valid;
    for (int port = 0; port < 2; port++) begin
      for (int interface_index = 0; interface_index < 2; interface_index++) begin
        timestamp_tag[port][interface_index] <= 8'(tag_base + 2 * port + interface_index);
      end
      timestamp_drop_tag[port] <= 8'(tag_base + 4 + port);
    end
    @(negedge clk);
    timestamp_valid <= '0;
    timestamp_drop_valid <= '0;
  endtask

  task automatic pulse(input logic [1:0][1:0] valid, input int tag_base);
    @(negedge clk);
    timestamp_valid <= valid;
    for (int port = 0; port < 2; port++) begin
      for (int interface_index = 0; interface_index < 2; interface_index++) begin
        timestamp_tag[port][interface_index] <= 8'(tag_base + 2 * port + interface_index);
      end
    end
    @(negedge clk);
    timestamp_valid <= '0;
  endtask

  task automatic pulse_drop(input logic [1:0] drop_valid, input int tag_base);
    @(negedge clk);
    timestamp_drop_valid <= drop_valid;
    for (int port = 0; port < 2; port++) begin
      timestamp_drop_tag[port] <= 8'(tag_base + port);
    end
    @(negedge clk);
    timestamp_drop_valid <= '0;
  endtask

  // Match reports against a list in order, skipping lost ones when allowed
  task automatic match_reports(input report_model_t expected[$], input report_model_t seen[$],
                              input bit allow_lost, input string kind);
    int next;
    next = 0;
    foreach (seen[index]) begin
      while (next < expected.size() && !same_report(expected[next], seen[index])) begin
        if (!allow_lost) begin
          fail($sformatf("%s report %0d: port %0d tag %0d status %0d, expected port %0d tag %0d status %0d", kind,
                         index, seen[index].port, seen[index].tag, seen[index].status, expected[next].port,
                         expected[next].tag, expected[next].status));
        end
        next++;
      end
      if (next == expected.size()) begin
        fail($sformatf("%s report %0d tag %0d out of order or not expected", kind, index, seen[index].tag));
        break;
      end
      next++;
      checked++;
    end
    if (!allow_lost && seen.size() != expected.size()) begin
      fail($sformatf("%0d %s reports, %0d expected", seen.size(), kind, expected.size()));
    end
  endtask

  // Register access
  task automatic csr_access(input int byte_offset, input bit write, input logic [31:0] data,
                            output logic [31:0] read_data, output bit error);
    @(negedge clk);
    csr.req_valid <= 1'b1;
    csr.req_write <= write;
    csr.req_addr <= CSR_ADDR_W'(byte_offset / 4);
    csr.req_wdata <= data;
    do @(negedge clk); while (!csr_taken);
    csr.req_valid <= 1'b0;
    do @(negedge clk); while (!csr_answered);
    read_data = csr_answer_data;
    error = csr_answer_error;
  endtask

  task automatic csr_write(input int byte_offset, input logic [31:0] data, input bit expect_error);
    logic [31:0] ignored;
    bit error;
    csr_access(byte_offset, 1'b1, data, ignored, error);
    if (error != expect_error) fail($sformatf("write of %0d to 0x%03h: error %0d", data, byte_offset, error));
  endtask

  task automatic csr_expect(input int byte_offset, input logic [31:0] expected, input logic [31:0] mask);
    logic [31:0] value;
    bit error;
    csr_access(byte_offset, 1'b0, '0, value, error);
    if (error || ((value ^ expected) & mask) != 0) begin
      fail($sformatf("read of 0x%03h: 0x%08h error %0d, expected 0x%08h", byte_offset, value, error, expected));
    end
    checked++;
  endtask

  task automatic set_latencies(input int ingress_a, input int ingress_b, input int egress_a, input int egress_b);
    csr_write(32'h004, ingress_a, 0);
    csr_write(32'h008, ingress_b, 0);
    csr_write(32'h00C, egress_a, 0);
    csr_write(32'h010, egress_b, 0);
    ingress_latency = '{ingress_a, ingress_b};
    egress_latency = '{egress_a, egress_b};
  endtask

  // Time arithmetic
  function automatic void add_nanos(inout longint seconds, inout int nanos, input int delta);
    longint total;
    total = longint'(nanos) + delta;
    if (total >= NANOS_PER_SECOND) begin
      total -= NANOS_PER_SECOND;
      seconds = (seconds + 1) & 48'hFFFF_FFFF_FFFF;
    end else if (total < 0) begin
      total += NANOS_PER_SECOND;
      seconds = (seconds - 1) & 48'hFFFF_FFFF_FFFF;
    end
    nanos = int'(total);
  endfunction

  task automatic wait_quiet();
    wait (in_words.size() == 0 && !in_driving && feed_queue.size() == 0 && !feeding);
    repeat (600) @(posedge clk);
  endtask

  // Compare everything seen with the model
  task automatic check_all(input bit allow_lost);
    report_model_t expected_timestamps[$];
    report_model_t seen_timestamps[$];
    report_model_t seen_drops[$];
    report_model_t expected_oversize[$];
    report_model_t seen_oversize[$];
    int frame_index;
    logic [31:0] lost_value;
    bit error;
    wait_quiet();

    // Frames at the ports, in order per port
    for (int port = 0; port < 2; port++) begin
      if (port_frames[port].size() != expected_port[port].size()) begin
        fail($sformatf("port %0d: %0d frames, %0d expected", port, port_frames[port].size(),
                       expected_port[port].size()));
      end
      foreach (port_frames[port][index]) begin
        port_frame_t seen;
        port_frame_t expected;
        if (index >= expected_port[port].size()) break;
        seen = port_frames[port][index];
        expected = expected_port[port][index];
        if (seen.tc != expected.tc || seen.timestamp != expected.timestamp || seen.tag != expected.tag
            || !same_bytes(seen.data, expected.data)) begin
          fail($sformatf("port %0d frame %0d: tc %0d ts %0d tag %0d length %0d, expected %0d %0d %0d %0d", port,
                         index, seen.tc, seen.timestamp, seen.tag, seen.data.size(), expected.tc,
                         expected.timestamp, expected.tag, expected.data.size()));
        end
        checked++;
      end
    end

    // Messages to the host, frames in order and reports in order
    frame_index = 0;
    foreach (out_messages[index]) begin
      message_t message;
      message = out_messages[index];
      if (message.words[0][3:0] == 4'd2) begin
        host_frame_t expected;
        longint seconds;
        int nanos;
        int length;
        bytes_t data;
        if (frame_index >= expected_host.size()) begin
          fail("received frame not expected");
          continue;
        end
        expected = expected_host[frame_index++];
        seconds = expected.seconds;
        nanos = expected.nanos;
        add_nanos(seconds, nanos, -ingress_latency[expected.port]);
        length = message.words[0][27:16];
        if (message.words[0][4] != expected.port || message.words[0][5] != expected.rx_context
            || length != expected.data.size() || message.words[0][31:28] != 0 || message.words[0][15:6] != 0) begin
          fail($sformatf("frame header 0x%08h, expected port %0d context %0d length %0d", message.words[0],
                         expected.port, expected.rx_context, expected.data.size()));
        end
        if (message.words.size() < 4 || message.words[1] != 32'(nanos) || message.words[2] != seconds[31:0]
            || message.words[3] != 32'(seconds[47:32])) begin
          fail($sformatf("ingress timestamp %0d.%09d, expected %0d.%09d", {message.words[3][15:0], message.words[2]},
                         message.words[1], seconds, nanos));
        end
        for (int beat = 4; beat < message.words.size(); beat++) begin
          for (int lane = 0; lane < 4; lane++) begin
            if ((beat - 4) * 4 + lane < length) data.push_back(message.words[beat][8*lane+:8]);
          end
        end
        if (message.words.size() != 4 + (length + 3) / 4) fail("frame message beat count");
        case (length % 4)
          1: if (message.last_keep != 4'h1) fail("last tkeep");
          2: if (message.last_keep != 4'h3) fail("last tkeep");
          3: if (message.last_keep != 4'h7) fail("last tkeep");
          default: if (message.last_keep != 4'hF) fail("last tkeep");
        endcase
        if (!same_bytes(data, expected.data)) fail($sformatf("received frame %0d bytes differ", frame_index - 1));
        checked++;
      end else if (message.words[0][3:0] == 4'd3) begin
        report_model_t report;
        if (message.words.size() != 4) fail("report is not four beats");
        report = '{port: message.words[0][4], interface_index: message.words[0][5], tag: message.words[0][15:8],
                   status: message.words[0][20:16], seconds: {message.words[3][15:0], message.words[2]},
                   nanos: message.words[1]};
        if (message.words[0][31:21] != 0 || message.words[0][7:6] != 0 || message.words[3][31:16] != 0) begin
          fail($sformatf("report reserved bits 0x%08h", message.words[0]));
        end
        if (report.status == 0) seen_timestamps.push_back(report);
        else if (report.status == DROP_OVERSIZE) seen_oversize.push_back(report);
        else seen_drops.push_back(report);
      end else begin
        fail($sformatf("message type %0d", message.words[0][3:0]));
      end
    end
    if (frame_index != expected_host.size()) begin
      fail($sformatf("%0d frames to the host, %0d expected", frame_index, expected_host.size()));
    end

    // Add the port's latency to each captured time, in capture order
    foreach (captured[index]) begin
      report_model_t expected;
      expected = '{port: captured[index].port, interface_index: captured[index].interface_index,
                   tag: captured[index].tag, status: 0, seconds: captured[index].seconds, nanos: captured[index].nanos};
      add_nanos(expected.seconds, expected.nanos, egress_latency[expected.port]);
      expected_timestamps.push_back(expected);
    end
    begin
      int next;
      next = 0;
      foreach (seen_timestamps[index]) begin
        while (next < expected_timestamps.size() && !same_report(expected_timestamps[next], seen_timestamps[index])) begin
          if (!allow_lost) begin
            fail($sformatf("timestamp report %0d: port %0d tag %0d %0d.%09d, expected port %0d tag %0d %0d.%09d", index,
                           seen_timestamps[index].port, seen_timestamps[index].tag, seen_timestamps[index].seconds,
                           seen_timestamps[index].nanos, expected_timestamps[next].port,
                           expected_timestamps[next].tag, expected_timestamps[next].seconds,
                           expected_timestamps[next].nanos));
          end
          next++;
        end
        if (next == expected_timestamps.size()) begin
          fail($sformatf("timestamp report %0d tag %0d out of order or not expected", index, seen_timestamps[index].tag));
          break;
        end
        next++;
        checked++;
      end
      if (!allow_lost && seen_timestamps.size() != expected_timestamps.size()) begin
        fail($sformatf("%0d timestamp reports, %0d expected", seen_timestamps.size(), expected_timestamps.size()));
      end
    end
    if (allow_lost) begin
      int next;
      next = 0;
      foreach (seen_drops[index]) begin
        while (next < expected_drop_reports.size() && !same_report(expected_drop_reports[next], seen_drops[index])) begin
          next++;
        end
        if (next == expected_drop_reports.size()) begin
          fail($sformatf("drop report %0d tag %0d out of order or not expected", index, seen_drops[index].tag));
          break;
        end
        next++;
        checked++;
      end
    end else if (seen_drops.size() != expected_drop_reports.size()) begin
      fail($sformatf("%0d drop reports, %0d expected", seen_drops.size(), expected_drop_reports.size()));
    end else begin
      foreach (seen_drops[index]) begin
        if (!same_report(seen_drops[index], expected_drop_reports[index])) begin
          fail($sformatf("drop report %0d: port %0d tag %0d status %0d, expected port %0d tag %0d status %0d", index,
                         seen_drops[index].port, seen_drops[index].tag, seen_drops[index].status,
                         expected_drop_reports[index].port, expected_drop_reports[index].tag,
                         expected_drop_reports[index].status));
        end
        checked++;
      end
    end

    // Oversize drops from the schedulers, in capture order
    foreach (captured_drops[index]) begin
      expected_oversize.push_back('{port: captured_drops[index].port, interface_index: 0, tag: captured_drops[index].tag,
                                    status: DROP_OVERSIZE, seconds: 0, nanos: 0});
    end
    match_reports(expected_oversize, seen_oversize, allow_lost, "oversize drop");
    csr_access(32'h018, 1'b0, '0, lost_value, error);
    if (error || int'(lost_value) != drops_since_reset) begin
      fail($sformatf("TIMESTAMP_OVERSIZE %0d error %0d, %0d oversize drops signaled", lost_value, error,
                     drops_since_reset));
    end
    checked++;

    // Lost reports
    csr_access(32'h014, 1'b0, '0, lost_value, error);
    if (int'(lost_value) != expected_timestamps.size() + expected_drop_reports.size() + expected_oversize.size()
        - seen_timestamps.size() - seen_drops.size() - seen_oversize.size()) begin
      fail($sformatf("TIMESTAMP_LOST %0d, %0d reports missing", lost_value,
                     expected_timestamps.size() + expected_drop_reports.size() + expected_oversize.size()
                     - seen_timestamps.size() - seen_drops.size() - seen_oversize.size()));
    end
    lost_model = int'(lost_value);
    if ((lost_clocks == 0) != (lost_value == 0) || lost_clocks > int'(lost_value)) begin
      fail($sformatf("report_lost high in %0d clocks for %0d lost reports", lost_clocks, lost_value));
    end

    // Counters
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

    // Every cell back
    if (free_cells.size() != NUM_CELLS) fail($sformatf("%0d cells still held", NUM_CELLS - free_cells.size()));
    $display("  checked %0d items: %0d and %0d port frames, %0d host frames, %0d timestamp, %0d drop and %0d oversize reports, %0d lost",
             checked, port_frames[0].size(), port_frames[1].size(), frame_index, seen_timestamps.size(),
             seen_drops.size(), seen_oversize.size(), lost_model);
  endtask

  task automatic clear_expectations();
    for (int port = 0; port < 2; port++) begin
      expected_port[port].delete();
      port_frames[port].delete();
    end
    expected_host.delete();
    expected_counts.delete();
    expected_drop_reports.delete();
    counted.delete();
    out_messages.delete();
    captured.delete();
    captured_drops.delete();
  endtask

  // Reset, then wait until the block is operational
  task automatic start_unit();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    reset_buffer();
    clear_expectations();
    ingress_latency = '{0, 0};
    egress_latency = '{0, 0};
    rst_n <= 1'b1;
    wait (operational);
    @(posedge clk);
  endtask

  // The first message after reset is discarded without a count
  task automatic sync_host_in();
    queue_message(send_header(1, 0, 0, 0), make_bytes(64, 8'hEE), 4'h0, 1'b0);
    wait (in_words.size() == 0 && !in_driving);
    repeat (4) @(posedge clk);
  endtask

  // Tests
  task automatic test_formats();
    $display("  registers and latencies");
    csr_expect(32'h000, 32'h3, 32'h3);
    set_latencies(100, 2_000, 5, 999_999);
    csr_expect(32'h004, 100, '1);
    csr_expect(32'h008, 2_000, '1);
    csr_expect(32'h00C, 5, '1);
    csr_expect(32'h010, 999_999, '1);
    csr_write(32'h004, 1_000_000, 1);
    csr_write(32'h000, 0, 1);
    csr_write(32'h014, 0, 1);
    csr_write(32'h018, 0, 1);
    csr_expect(32'h018, 0, '1);
    csr_write(32'h01C, 0, 1);
    csr_expect(32'h004, 100, '1);

    $display("  frames to port A, port B and both");
    send(1, 3, 0, 0, make_bytes(60, 1), 0);
    send(2, 7, 1, 8'h21, make_bytes(14, 2), 0);
    send(3, 5, 1, 8'h5A, make_bytes(1522, 3), 0);
    send(1, 0, 0, 0, make_bytes(61, 4), 0);
    send(3, 1, 0, 0, make_bytes(33, 5), 0);
    send(2, 2, 0, 0, make_bytes(63, 6), 0);
    send(1, 6, 1, 8'h99, make_bytes(62, 7), 0);

    $display("  frames to the host with timestamps near a second boundary");
    feed(0, 0, 48'h1234_5678_9ABC, 50, make_bytes(60, 8));
    feed(1, 1, 48'h0000_0000_0010, 999_999_999, make_bytes(1522, 9));
    feed(0, 1, 48'h0000_0000_0000, 3_000, make_bytes(14, 10));
    feed(1, 0, 48'hFFFF_FFFF_FFFF, 1_000, make_bytes(257, 11));

    $display("  egress timestamps, one and all four in one clock");
    pulse(4'b0001, 8'h10);
    repeat (10) @(posedge clk);
    pulse(4'b1111, 8'h20);
    repeat (2000) @(posedge clk);
    pulse(4'b0110, 8'h30);
    check_all(0);
  endtask

  task automatic test_drops();
    $display("  malformed headers");
    queue_message(32'h0000_0012, make_bytes(64, 1), 4'h0, 1'b0);
    count(STAT_SET_PORT, 0, DROP_MALFORMED);
    queue_message(send_header(0, 0, 1, 8'h11), make_bytes(64, 2), 4'h0, 1'b0);
    count(STAT_SET_PORT, 0, DROP_MALFORMED);
    begin
      logic [31:0] header_only[$];
      header_only.push_back(send_header(3, 0, 1, 8'h12));
      in_words.push_back(header_only);
      in_keeps.push_back(4'hF);
    end
    count(STAT_SET_PORT, 0, DROP_MALFORMED);

    $display("  bad tkeep, MAC error flag, length");
    queue_message(send_header(3, 1, 1, 8'h13), make_bytes(64, 3), 4'h5, 1'b1);
    predict_send(3, 1, 1, 8'h13, make_bytes(0, 0), DROP_MALFORMED);
    queue_message(send_header(2, 1, 1, 8'h14), make_bytes(64, 4), 4'h0, 1'b1);
    predict_send(2, 1, 1, 8'h14, make_bytes(0, 0), DROP_MAC_ERROR);
    send(1, 0, 1, 8'h15, make_bytes(13, 5), 0);
    send(3, 0, 1, 8'h16, make_bytes(1523, 6), 0);
    send(2, 0, 0, 0, make_bytes(2100, 7), 0);
    send(1, 0, 0, 0, make_bytes(14, 8), 0);
    send(2, 0, 0, 0, make_bytes(1522, 9), 0);
    wait_quiet();

    $display("  refused cells");
    refuse_ingress = 1;
    send(3, 4, 1, 8'h17, make_bytes(200, 10), 1);
    send(1, 4, 0, 0, make_bytes(40, 11), 1);
    wait_quiet();
    refuse_ingress = 0;

    // Only the first allocation, port A's copy of the first cell, is refused
    $display("  one copy refused");
    refuse_next = 1;
    send(3, 5, 1, 8'h19, make_bytes(200, 13), 1);
    wait_quiet();
    send(3, 4, 1, 8'h18, make_bytes(200, 12), 0);
    check_all(0);
  endtask

  task automatic test_reset_resync();
    bit error;
    logic [31:0] value;
    set_latencies(10, 20, 30, 40);
    $display("  reset while both directions are in mid-message");
    out_stall_percent = 50;
    feed(0, 1, 5, 500, make_bytes(1522, 1));
    send(3, 2, 1, 8'h40, make_bytes(1522, 2), 0);
    wait (out_open.words.size() > 20);

    // Queue four reports behind the frame in progress, for the reset to lose
    pulse(4'b1111, 8'h70);
    repeat (4) @(posedge clk);
    if (u_dut.report_count != 4) fail($sformatf("%0d reports queued before the reset, 4 expected", u_dut.report_count));
    wait (u_dut.u_ingress.beat && !u_dut.u_ingress.at_header && u_dut.u_ingress.beats > 100);
    if (out_open.words.size() == 0) fail("the frame on host_out ended before the reset");
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    reset_buffer();
    clear_expectations();
    ingress_latency = '{0, 0};
    egress_latency = '{0, 0};

    // The host keeps sending the rest of its message, and a register read waits for the first clock
    @(negedge clk);
    csr.req_valid <= 1'b1;
    csr.req_write <= 1'b0;
    csr.req_addr <= CSR_ADDR_W'(0);
    rst_n <= 1'b1;
    @(negedge clk);
    while (!csr_taken) begin
      if (!operational && (csr.req_ready || host_in_tready || host_out_tvalid)) begin
        fail("port ready before the block is operational");
      end
      @(negedge clk);
    end
    if (csr_taken_cycle != first_operational_cycle) fail("register read not accepted in the first clock");
    if (in_taken_cycle != first_operational_cycle) fail("host_in beat not taken in the first clock");
    csr.req_valid <= 1'b0;
    do @(negedge clk); while (!csr_answered);
    if (csr_answer_error || csr_answer_data[1] || csr_answer_data[11:8] != 0) fail("STATUS in the first clock");
    out_stall_percent = 10;

    $display("  the cut message is discarded up to its tlast, then traffic");
    wait (in_words.size() == 0 && !in_driving);
    csr_access(32'h000, 1'b0, '0, value, error);
    if (!value[1]) fail("host_in not resynchronized after the cut message");
    send(1, 3, 1, 8'h41, make_bytes(100, 3), 0);
    send(3, 3, 0, 0, make_bytes(64, 4), 0);
    feed(1, 0, 7, 999_999_990, make_bytes(90, 5));
    pulse(4'b1000, 8'h50);
    check_all(0);
  endtask

  task automatic test_out_stall();
    $display("  host_out held low while frames from the host flow to both ports");
    set_latencies(0, 0, 0, 0);
    out_hold = 1;
    for (int index = 0; index < 6; index++) feed(index % 2, index / 3, index, 1000 * index, make_bytes(200 + index, index));
    for (int index = 0; index < 12; index++) begin
      pulse(4'(1 << (index % 4)), 8'h60 + index);
      repeat (20) @(posedge clk);
    end
    for (int index = 0; index < 30; index++) begin
      send(1 + index % 3, index % 8, 0, 0, make_bytes(60 + 13 * index, 20 + index), 0);
    end
    wait (in_words.size() == 0 && !in_driving);
    repeat (600) @(posedge clk);
    if (port_frames[0].size() != expected_port[0].size() || port_frames[1].size() != expected_port[1].size()) begin
      fail($sformatf("only %0d and %0d frames reached the ports while host_out was stalled", port_frames[0].size(),
                     port_frames[1].size()));
    end
    if (out_messages.size() != 0) fail("a message left while host_out was held");
    $display("  release host_out");
    out_hold = 0;
    check_all(1);
    if (lost_model != 4) fail($sformatf("%0d reports lost, 4 expected", lost_model));
  endtask

  // Stop host_out once a frame's first beats are taken, then change that port's latency
  task automatic hold_header_and_write(input int beats_taken, input int byte_offset, input int latency);
    int messages;
    messages = out_messages.size();
    out_stall_percent = 0;
    wait (out_open.words.size() == beats_taken);
    out_hold = 1;
    csr_write(byte_offset, latency, 0);
    repeat (8) @(posedge clk);
    out_hold = 0;
    wait (out_messages.size() == messages + 1);
  endtask

  task automatic test_latency_write();
    $display("  latency written while the header's timestamp words wait");
    feed(0, 0, 48'h0000_0000_0010, 500, make_bytes(64, 1));
    hold_header_and_write(2, 32'h004, 1_000);
    feed(1, 1, 48'h0000_0000_0020, 700, make_bytes(100, 2));
    hold_header_and_write(1, 32'h008, 3_000);

    // Both headers were offered before the writes
    ingress_latency = '{0, 0};
    check_all(0);

    $display("  the next frames take the new latencies");
    clear_expectations();
    ingress_latency = '{1_000, 3_000};
    feed(0, 0, 48'h0000_0000_0030, 900, make_bytes(64, 3));
    feed(1, 0, 48'h0000_0000_0040, 5_000, make_bytes(64, 4));
    check_all(0);
  endtask

  task automatic test_line_rate();
    int offered;
    int accepted;
    stall_percent = 0;
    sink_stall_percent = 0;
    in_gap_percent = 0;
    $display("  300 frames of 60 to 300 bytes to one port each, one beat per clock");
    for (int index = 0; index < 300; index++) send(1 + index % 2, 0, 0, 0, make_bytes($urandom_range(60, 300), index), 0);
    offered = 0;
    accepted = 0;
    while (in_words.size() != 0 || in_driving) begin
      @(negedge clk);
      if (host_in_tvalid) offered++;
      if (in_taken) accepted++;
    end
    $display("  host_in took %0d beats in %0d clocks with valid high", accepted, offered);
    if (accepted * 100 < offered * 95) fail("host_in below 95 percent of one beat per clock");
    check_all(0);
    $display("  100 frames to both ports");
    for (int index = 0; index < 100; index++) send(3, 0, 0, 0, make_bytes($urandom_range(60, 300), index), 0);
    offered = 0;
    accepted = 0;
    while (in_words.size() != 0 || in_driving) begin
      @(negedge clk);
      if (host_in_tvalid) offered++;
      if (in_taken) accepted++;
    end
    $display("  host_in took %0d beats in %0d clocks with valid high", accepted, offered);
    if (accepted * 100 < offered * 95) fail("host_in below 95 percent of one beat per clock for frames to both ports");
    check_all(0);

    $display("  60 frames to the host, host_out always ready");
    out_stall_percent = 0;
    feed_gap_percent = 0;
    for (int index = 0; index < 60; index++) begin
      feed(index % 2, 0, 48'h0000_0000_0100, 1_000 * index, make_bytes($urandom_range(60, 300), index));
    end
    begin
      int open_clocks;
      int beats;
      int messages;
      bit open;
      messages = out_messages.size();
      open_clocks = 0;
      beats = 0;
      open = 0;
      while (feed_queue.size() != 0 || feeding || open || out_messages.size() < messages + 60) begin
        @(posedge clk);
        if (host_out_tvalid && host_out_tready) open = !host_out_tlast;
        if (open || (host_out_tvalid && host_out_tready)) open_clocks++;
        if (host_out_tvalid && host_out_tready) beats++;
      end
      $display("  host_out gave %0d beats in %0d clocks inside messages", beats, open_clocks);
      if (beats != open_clocks) fail("host_out below one beat per clock inside a message");
    end
    check_all(0);
  endtask

  task automatic test_random();
    set_latencies($urandom_range(0, 999_999), $urandom_range(0, 999_999), $urandom_range(0, 999_999),
                  $urandom_range(0, 999_999));
    stall_percent = 20;
    sink_stall_percent = 30;
    out_stall_percent = 30;
    stat_stall_percent = 30;
    in_gap_percent = 20;
    feed_gap_percent = 20;
    fork
      begin
        for (int index = 0; index < 150; index++) begin
          int kind;
          kind = $urandom_range(0, 19);
          if (kind == 0) begin
            queue_message(send_header(3, 0, 1, index), make_bytes(70, index), 4'h0, 1'b1);
            predict_send(3, 0, 1, index, make_bytes(0, 0), DROP_MAC_ERROR);
          end else if (kind == 1) begin
            send($urandom_range(1, 3), 0, 1, index, make_bytes($urandom_range(1523, 1600), index), 0);
          end else begin
            send($urandom_range(1, 3), $urandom_range(0, 7), $urandom_range(0, 1), index,
                 make_bytes($urandom_range(14, 1522), index), 0);
          end
        end
      end
      begin
        for (int index = 0; index < 60; index++) begin
          feed($urandom_range(0, 1), $urandom_range(0, 1), {$urandom, $urandom} & 48'hFFFF_FFFF_FFFF,
               $urandom_range(0, NANOS_PER_SECOND - 1), make_bytes($urandom_range(14, 1522), index));
        end
      end
      begin
        for (int index = 0; index < 40; index++) begin
          repeat ($urandom_range(10, 400)) @(posedge clk);
          pulse(4'($urandom_range(1, 15)), index * 4);
        end
      end
      begin
        for (int index = 0; index < 40; index++) begin
          repeat ($urandom_range(10, 400)) @(posedge clk);
          pulse_drop(2'($urandom_range(1, 3)), index * 2);
        end
      end
    join

    // Reports can be lost in a full queue while host_out is busy, and each loss is counted
    check_all(1);
  endtask

  task automatic test_oversize_reports();
    int reports;
    $display("  oversize drops of port A, of port B and of both");
    set_latencies(0, 0, 700, 900);
    pulse_drop(2'b01, 8'h10);
    repeat (5) @(posedge clk);
    pulse_drop(2'b10, 8'h20);
    repeat (5) @(posedge clk);
    pulse_drop(2'b11, 8'h30);
    repeat (3) @(posedge clk);
    pulse_both(4'b0101, 2'b10, 8'h40);

    $display("  tagged frames dropped at host ingress beside them");
    send(3, 2, 1, 8'h50, make_bytes(1600, 1), 0);
    send(1, 2, 1, 8'h51, make_bytes(100, 2), 0);
    repeat (40) @(posedge clk);
    pulse_drop(2'b01, 8'h51);
    check_all(0);

    $display("  two clocks of four timestamps and two oversize drops while host_out is held");
    clear_expectations();
    out_hold = 1;
    repeat (20) @(posedge clk);
    @(negedge clk);
    timestamp_valid <= '1;
    timestamp_drop_valid <= '1;
    for (int port = 0; port < 2; port++) begin
      for (int interface_index = 0; interface_index < 2; interface_index++) begin
        timestamp_tag[port][interface_index] <= 8'(8'h60 + 2 * port + interface_index);
      end
      timestamp_drop_tag[port] <= 8'(8'h64 + port);
    end
    @(negedge clk);
    for (int port = 0; port < 2; port++) begin
      for (int interface_index = 0; interface_index < 2; interface_index++) begin
        timestamp_tag[port][interface_index] <= 8'(8'h70 + 2 * port + interface_index);
      end
      timestamp_drop_tag[port] <= 8'(8'h74 + port);
    end
    @(negedge clk);
    timestamp_valid <= '0;
    timestamp_drop_valid <= '0;
    repeat (10) @(posedge clk);
    if (u_dut.report_count != 8) fail($sformatf("%0d reports queued, 8 expected", u_dut.report_count));
    out_hold = 0;
    wait_quiet();

    // Expect both sources of the first clock in queue order, then the two port A timestamps of the second
    begin
      int order[8] = '{8'h60, 8'h61, 8'h62, 8'h63, 8'h64, 8'h65, 8'h70, 8'h71};
      reports = 0;
      foreach (out_messages[index]) begin
        if (out_messages[index].words[0][3:0] != 4'd3) continue;
        if (reports < 8 && out_messages[index].words[0][15:8] != order[reports]) begin
          fail($sformatf("report %0d carries tag %02h, %02h expected", reports, out_messages[index].words[0][15:8],
                         order[reports]));
        end
        if (reports >= 4 && reports < 6 && (out_messages[index].words[0][20:16] != DROP_OVERSIZE
                                            || out_messages[index].words[0][4] != reports - 4)) begin
          fail($sformatf("report %0d header 0x%08h, oversize drop of port %0d expected", reports,
                         out_messages[index].words[0], reports - 4));
        end
        reports++;
      end
      if (reports != 8) fail($sformatf("%0d reports sent, 8 expected", reports));
    end
    check_all(1);
    if (lost_model != 4) fail($sformatf("%0d reports lost, 4 expected", lost_model));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "formats";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    host_in_tvalid = 1'b0;
    host_in_tlast = 1'b0;
    host_in_tkeep = '0;
    host_in_tdata = '0;
    timestamp_valid = '0;
    timestamp_tag = '0;
    timestamp_drop_valid = '0;
    timestamp_drop_tag = '0;
    fabric_in.valid = '0;
    fabric_in.flit = '0;
    csr.req_valid = 1'b0;
    csr.req_write = 1'b0;
    csr.req_addr = '0;
    csr.req_wdata = '0;
    step_request = 0;
    stall_percent = 5;
    sink_stall_percent = 10;
    out_stall_percent = 10;
    stat_stall_percent = 10;
    in_gap_percent = 10;
    feed_gap_percent = 10;
    out_hold = 0;
    refuse_ingress = 0;
    refuse_next = 0;
    fork
      drive_host_in();
      feed_frames();
    join_none
    $display("test %s seed %0d", test_name, seed);
    start_unit();
    sync_host_in();
    case (test_name)
      "formats": test_formats();
      "drops": test_drops();
      "reset_resync": test_reset_resync();
      "out_stall": test_out_stall();
      "line_rate": test_line_rate();
      "latency_write": test_latency_write();
      "random": test_random();
      "oversize_reports": test_oversize_reports();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors != 0) begin
      $display("ERROR: %0d errors", errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED");
    $finish;
  end
