// Host port checks

  localparam bit [15:0] WINDOW_HOST = 16'hD000;
  localparam int HOST_STATUS = 'h0;
  localparam int HOST_INGRESS_LATENCY[PORTS] = '{'h1, 'h2};
  localparam int HOST_EGRESS_LATENCY[PORTS] = '{'h3, 'h4};
  localparam int HOST_TIMESTAMP_LOST = 'h5;
  localparam int HOST_TIMESTAMP_OVERSIZE = 'h6;
  localparam bit [47:0] HOST_MAC = 48'h02_48_4F_53_54_00;
  localparam bit [15:0] ETHERTYPE_PTP = 16'h88F7;
  localparam bit [15:0] ETHERTYPE_HOST_TEST = 16'h88B6;

  kgw_ref_host_pkg::ref_host_port host_model = new();
  kgw_ref_host_pkg::host_message_words host_out_open;
  kgw_ref_host_pkg::host_message_words host_out_messages[$];
  kgw_ref_host_pkg::ref_host_frame host_frames[int];
  kgw_ref_host_pkg::ref_host_report host_reports_expected[$];
  int host_serial;
  int host_out_cut;
  bit host_rx_open[PORTS][2];
  longint host_rx_first_ns[PORTS][2][$];
  kgw_ref_host_pkg::ref_host_received host_rx_driven[PORTS][2][$];
  bit host_rx_to_host[PORTS][2][$];
  int host_rx_matched;
  int host_port_frames_seen;
  longint host_out_last_take;
  longint host_latency_clock[PORTS][$];
  longint host_latency_ingress[PORTS][$];
  longint host_latency_egress[PORTS][$];
  longint host_rx_first_clock[PORTS][2][$];
  bit host_tx_open[PORTS][2];
  longint host_tx_first_ns[PORTS][2][$];
  longint host_tx_first_clock[PORTS][2][$];
  longint host_previous_ns = -1;
  longint host_now_ns;
  longint host_tx_last_take;
  longint host_step_clocks[$];
  bit host_in_synced;
  bit host_rx_synced[PORTS][2];
  bit host_rx_discarded[PORTS][2][$];
  longint host_rx_last_take;

  // Watch host_out and the first beats of received frames
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      if (host_out_open != null) host_out_cut++;
      host_out_open = null;
      host_rx_open = '{default: 1'b0};
      host_rx_synced = '{default: 1'b0};
      host_in_synced = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (host_tx_open[p][lane]) begin
            void'(host_tx_first_ns[p][lane].pop_back());
            void'(host_tx_first_clock[p][lane].pop_back());
          end
          host_tx_open[p][lane] = 1'b0;
        end
      end
      host_previous_ns = -1;
    end else begin
      longint now_ns;

      // Extend time_ns with a signed difference, because a step can move the time backward
      now_ns = (host_previous_ns < 0) ? longint'(time_ns)
               : host_previous_ns + longint'(int'(time_ns - host_previous_ns[31:0]));
      if (host_previous_ns >= 0 && (now_ns - host_previous_ns > 100 || now_ns < host_previous_ns)) begin
        host_step_clocks.push_back(time_track.clock);
      end
      host_previous_ns = now_ns;
      host_now_ns = now_ns;
      for (int p = 0; p < PORTS; p++) begin
        for (int lane = 0; lane < 2; lane++) begin
          logic valid;
          logic ready;
          logic last;
          valid = lane ? eth_tx_preempt_tvalid[p] : eth_tx_express_tvalid[p];
          ready = lane ? eth_tx_preempt_tready[p] : eth_tx_express_tready[p];
          last = lane ? eth_tx_preempt_tlast[p] : eth_tx_express_tlast[p];
          if (valid === 1'b1 && ready === 1'b1) begin
            host_tx_last_take = time_track.clock;
            if (!host_tx_open[p][lane]) begin
              host_tx_first_ns[p][lane].push_back(now_ns);
              host_tx_first_clock[p][lane].push_back(time_track.clock);
            end
            host_tx_open[p][lane] = (last !== 1'b1);
          end
        end
      end
      if (host_in_tvalid === 1'b1 && host_in_tready === 1'b1 && host_in_tlast === 1'b1) host_in_synced = 1'b1;
      if (host_out_tvalid === 1'b1 && host_out_tready === 1'b1) begin
        if (host_out_open == null) begin
          host_out_open = new();
          host_out_open.first_clock = time_track.clock;
        end
        host_out_open.words.push_back(host_out_tdata);
        host_out_last_take = time_track.clock;
        if (host_out_tlast === 1'b1) begin
          host_out_open.last_keep = host_out_tkeep;
          host_out_open.last_clock = time_track.clock;
          host_out_messages.push_back(host_out_open);
          host_out_open = null;
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        for (int lane = 0; lane < 2; lane++) begin
          logic valid;
          logic ready;
          logic last;
          valid = lane ? eth_rx_preempt_tvalid[p] : eth_rx_express_tvalid[p];
          ready = lane ? eth_rx_preempt_tready[p] : eth_rx_express_tready[p];
          last = lane ? eth_rx_preempt_tlast[p] : eth_rx_express_tlast[p];
          if (valid === 1'b1 && ready === 1'b1) begin
            host_rx_last_take = time_track.clock;
            if (!host_rx_open[p][lane]) begin
              host_rx_first_ns[p][lane].push_back(host_now_ns);
              host_rx_first_clock[p][lane].push_back(time_track.clock);
              host_rx_discarded[p][lane].push_back(!host_rx_synced[p][lane]);
            end
            host_rx_open[p][lane] = (last !== 1'b1);
            if (last === 1'b1) host_rx_synced[p][lane] = 1'b1;
          end
        end
      end
    end
  end

  // Frame bytes: destination, source with the serial in bytes 8 to 11, EtherType, payload
  function automatic kgw_ref_host_pkg::host_bytes_t host_payload(int serial, int ports, int length,
                                                                 bit [15:0] ethertype = ETHERTYPE_HOST_TEST);
    kgw_ref_host_pkg::host_bytes_t data;
    bit [47:0] destination = HOST_MAC | 48'(ports);
    for (int i = 0; i < 6; i++) data.push_back(destination[47-8*i-:8]);
    data.push_back(8'h02);
    data.push_back(8'h53);
    for (int i = 0; i < 4; i++) data.push_back(8'(serial >> (24 - 8 * i)));
    data.push_back(ethertype[15:8]);
    data.push_back(ethertype[7:0]);
    while (data.size() < length) data.push_back(8'($urandom));
    while (data.size() > length) void'(data.pop_back());
    return data;
  endfunction

  function automatic bit host_same_bytes(const ref byte unsigned seen[$], const ref byte unsigned wanted[$]);
    if (seen.size() != wanted.size()) return 1'b0;
    foreach (seen[i]) if (seen[i] != wanted[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Serial of a frame built by host_payload, or -1 for any other frame
  function automatic int host_serial_of(const ref byte unsigned data[$]);
    bit [47:0] destination;
    if (data.size() < 12) return -1;
    for (int i = 0; i < 6; i++) destination[47-8*i-:8] = data[i];
    if (destination[47:8] != HOST_MAC[47:8] || data[6] != 8'h02 || data[7] != 8'h53) return -1;
    return int'({data[8], data[9], data[10], data[11]});
  endfunction

  function automatic kgw_ref_host_pkg::ref_host_frame host_frame(int ports, int tc, int length, bit stamped = 1'b0,
                                                                  bit [7:0] tag = 8'h0);
    kgw_ref_host_pkg::ref_host_frame frame = new();
    frame.serial = host_serial++;
    frame.header = '0;
    frame.header[3:0] = 4'(kgw_ref_host_pkg::HOST_TYPE_SEND);
    frame.header[5:4] = 2'(ports);
    frame.header[10:8] = 3'(tc);
    frame.header[15] = stamped;
    frame.header[23:16] = tag;
    frame.data = host_payload(frame.serial, ports, length);
    return frame;
  endfunction

  // PTP event message of the given type and sequence_id id, 58 bytes or more
  function automatic kgw_ref_host_pkg::ref_host_frame host_ptp_frame(int ports, int tc, int message_type,
                                                                      int sequence_id, bit stamped, bit [7:0] tag);
    kgw_ref_host_pkg::ref_host_frame frame = host_frame(ports, tc, 58, stamped, tag);
    frame.data[12] = ETHERTYPE_PTP[15:8];
    frame.data[13] = ETHERTYPE_PTP[7:0];
    for (int i = 14; i < 58; i++) frame.data[i] = 8'h00;
    frame.data[14] = 8'(message_type);
    frame.data[15] = 8'h02;
    frame.data[16] = 8'h00;
    frame.data[17] = 8'd44;
    frame.data[44] = 8'(sequence_id >> 8);
    frame.data[45] = 8'(sequence_id);
    return frame;
  endfunction

  // True when the next message queued on host_in will hold the first tlast after reset. A tlast that moves in
  // this clock counts as taken, because the monitor may not have seen it yet.
  function automatic bit host_in_resync_due();
    if (host_in_synced) return 1'b0;
    if (rst_n === 1'b1 && host_in_tvalid === 1'b1 && host_in_tready === 1'b1 && host_in_tlast === 1'b1) return 1'b0;
    foreach (host.vif.in_queue[i]) if (host.vif.in_queue[i].last) return 1'b0;
    return 1'b1;
  endfunction

  // Queue a frame's beats on host_in and tell the model
  function automatic int host_send(kgw_ref_host_pkg::ref_host_frame frame);
    bit [31:0] words[$];
    bit [3:0] keeps[$];
    bit lasts[$];
    bit resynchronizing = host_in_resync_due();
    frame.beats(words, keeps, lasts);
    foreach (words[i]) begin
      stream_beat_t beat;
      beat.data = words[i];
      beat.keep = keeps[i];
      beat.last = lasts[i];
      beat.serial = frame.serial;
      host.vif.in_queue.push_back(beat);
    end
    host_frames[frame.serial] = frame;
    return host_model.send(frame, resynchronizing);
  endfunction

  // Resynchronize host_in after reset as a host driver does, with one beat that carries tlast
  task automatic host_resync();
    kgw_ref_host_pkg::ref_host_frame marker = host_frame(0, 0, 14);
    bit [31:0] status = '0;
    marker.header = '0;
    marker.tlast_on_header = 1'b1;
    void'(host_send(marker));
    for (int poll = 0; poll < 200 && !status[1]; poll++) reg_read(WINDOW_HOST, HOST_STATUS, status);
    if (!status[1]) error($sformatf("host_in not resynchronized, STATUS 0x%08h", status));
    $display("tb: host_in resynchronized, %0d messages discarded", host_model.resync_discarded.size());
  endtask

  task automatic host_wait_sent(int limit_clocks = 200000);
    for (int i = 0; i < limit_clocks && (host.vif.in_queue.size() > 0 || host.vif.in_tvalid === 1'b1); i++) begin
      @(posedge clk);
    end
    if (host.vif.in_queue.size() > 0) error($sformatf("host_in still has %0d beats queued", host.vif.in_queue.size()));
  endtask

  // Class configuration of one port, in the block and in the model
  task automatic host_set_class(int port, int tc, bit express, int max_length = 1522, int quantum = 1536);
    bit [127:0] entry = '0;
    entry[15:0] = 16'(quantum);
    entry[27:16] = 12'(max_length);
    entry[32] = express;
    entry[33] = (tc >= 6);
    table_write(TABLE_TC_CONFIG[port], tc, entry);
    host_model.express[port][tc] = express;
    host_model.max_length[port][tc] = max_length;
  endtask

  // Tests change a latency only while no timestamp is due, so the clock after the write is a safe bound
  task automatic host_set_latency(int port, longint ingress, longint egress);
    reg_write(WINDOW_HOST, HOST_INGRESS_LATENCY[port], 32'(ingress));
    reg_write(WINDOW_HOST, HOST_EGRESS_LATENCY[port], 32'(egress));
    host_latency_clock[port].push_back(time_track.clock);
    host_latency_ingress[port].push_back(ingress);
    host_latency_egress[port].push_back(egress);
  endtask

  // Latencies in force at a clock
  function automatic void host_latency_at(int port, longint clock);
    host_model.ingress_latency[port] = 0;
    host_model.egress_latency[port] = 0;
    foreach (host_latency_clock[port][i]) begin
      if (host_latency_clock[port][i] > clock) break;
      host_model.ingress_latency[port] = host_latency_ingress[port][i];
      host_model.egress_latency[port] = host_latency_egress[port][i];
    end
  endfunction

  // Receive a frame on a port. to_host says whether the block must deliver it to the host.
  function automatic void host_rx_drive(int port, bit preemptable, kgw_ref_host_pkg::host_bytes_t data, bit to_host);
    kgw_ref_host_pkg::ref_host_received driven = new();
    driven.port = port;
    driven.preemptable = preemptable;
    driven.data = data;
    void'(u_eth.port[port].drive_bytes(data, !preemptable, 1'b0));
    host_rx_driven[port][preemptable].push_back(driven);
    host_rx_to_host[port][preemptable].push_back(to_host);
  endfunction

  // Check every host frame on the ports against the model (lane, bytes, class order and timestamp report)
  function automatic void host_check_ports(bit allow_other = 1'b0);
    int last_serial[PORTS][8];
    int seen = 0;
    foreach (last_serial[p, t]) last_serial[p][t] = -1;
    for (int p = 0; p < PORTS; p++) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (host_tx_first_ns[p][lane].size() < tx_frames[p][lane].size()) begin
          error($sformatf("port %0d lane %0d: %0d frames but %0d first words", p, lane, tx_frames[p][lane].size(),
                          host_tx_first_ns[p][lane].size()));
          continue;
        end
        foreach (tx_frames[p][lane][i]) begin
          kgw_tx_frame frame = tx_frames[p][lane][i];
          int serial = host_serial_of(frame.data);
          kgw_ref_host_pkg::ref_host_copy copy;
          if (serial < 0) begin
            if (!allow_other) error($sformatf("port %0d lane %0d sent a frame of %0d bytes that the host never sent", p,
                                              lane, frame.data.size()));
            continue;
          end
          if (!host_model.copies.exists(serial) || host_model.copies[serial][p] == null) begin
            error($sformatf("port %0d sent host frame %0d, which the model drops or sends elsewhere", p, serial));
            continue;
          end
          copy = host_model.copies[serial][p];
          if (copy.seen) error($sformatf("port %0d sent host frame %0d twice", p, serial));
          copy.seen = 1'b1;
          seen++;
          if (copy.express != (lane == 0)) begin
            error($sformatf("port %0d host frame %0d of class %0d on the %s interface", p, serial, copy.frame.tc(),
                            lane ? "preemptable" : "express"));
          end
          if (!host_same_bytes(frame.data, copy.frame.data)) begin
            error($sformatf("port %0d host frame %0d differs: %0d bytes, expected %0d", p, serial, frame.data.size(),
                            copy.frame.data.size()));
          end
          if (serial < last_serial[p][copy.frame.tc()]) begin
            error($sformatf("port %0d host frame %0d of class %0d left after frame %0d", p, serial, copy.frame.tc(),
                            last_serial[p][copy.frame.tc()]));
          end
          last_serial[p][copy.frame.tc()] = serial;
          if (copy.frame.stamped()) begin
            host_latency_at(p, host_tx_first_clock[p][lane][i]);
            host_reports_expected.push_back(host_model.egress_report(copy, lane, host_tx_first_ns[p][lane][i]));
          end
        end
        if (tx_open[p][lane] != null && tx_open[p][lane].data.size() > 0) begin
          error($sformatf("port %0d lane %0d has a frame open at the end of the test", p, lane));
        end
      end
    end
    foreach (host_model.copies[serial]) begin
      for (int p = 0; p < PORTS; p++) begin
        if (host_model.copies[serial][p] != null && !host_model.copies[serial][p].seen) begin
          error($sformatf("port %0d never sent host frame %0d (class %0d, %0d bytes)", p, serial,
                          host_model.copies[serial][p].frame.tc(), host_model.copies[serial][p].frame.data.size()));
        end
      end
    end
    host_port_frames_seen = seen;
    $display("tb: %0d host frame copies on the ports checked against the model", seen);
  endfunction

  // Timestamp and drop reports on host_out against the model, matched by port, tag and status
  function automatic void host_check_reports();
    kgw_ref_host_pkg::host_message_words seen[$];
    kgw_ref_host_pkg::ref_host_report wanted[$] = host_reports_expected;
    bit used[$];
    foreach (host_model.drop_reports[i]) wanted.push_back(host_model.drop_reports[i]);
    foreach (host_out_messages[i]) if (host_out_messages[i].kind() == kgw_ref_host_pkg::HOST_TYPE_REPORT) seen.push_back(host_out_messages[i]);
    used = '{};
    foreach (seen[i]) used.push_back(1'b0);
    foreach (wanted[w]) begin
      kgw_ref_host_pkg::host_message_words want = wanted[w].message();
      bit found = 1'b0;
      foreach (seen[i]) begin
        string problem;
        if (used[i] || seen[i].words.size() == 0 || seen[i].words[0][20:8] != want.words[0][20:8]
            || seen[i].words[0][4] != want.words[0][4]) continue;
        used[i] = 1'b1;
        found = 1'b1;
        if (!want.same(seen[i], problem)) begin
          error($sformatf("report of port %0d tag 0x%02h status %0d: %s", wanted[w].port, wanted[w].tag,
                          wanted[w].status, problem));
        end
        break;
      end
      if (!found) error($sformatf("no report for port %0d tag 0x%02h status %0d", wanted[w].port, wanted[w].tag,
                                  wanted[w].status));
    end
    foreach (seen[i]) if (!used[i]) error($sformatf("unexpected report: %s", seen[i].describe()));
    $display("tb: %0d reports expected, %0d seen on host_out", wanted.size(), seen.size());
  endfunction

  // Received frames on host_out against the frames driven on the ports, in order per port and context
  function automatic void host_check_received();
    kgw_ref_host_pkg::ref_host_received wanted[PORTS][2][$];
    int next_index[PORTS][2];
    int expected = 0;
    for (int p = 0; p < PORTS; p++) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (host_rx_first_ns[p][lane].size() < host_rx_driven[p][lane].size()) begin
          error($sformatf("port %0d context %0d: %0d frames driven, %0d first beats taken", p, lane,
                          host_rx_driven[p][lane].size(), host_rx_first_ns[p][lane].size()));
        end
        foreach (host_rx_driven[p][lane][i]) begin
          if (!host_rx_to_host[p][lane][i] || i >= host_rx_first_ns[p][lane].size()) continue;
          if (host_rx_discarded[p][lane][i]) continue;
          host_latency_at(p, host_rx_first_clock[p][lane][i]);
          wanted[p][lane].push_back(host_model.receive(p, lane, host_rx_driven[p][lane][i].data,
                                                       host_rx_first_ns[p][lane][i]));
          expected++;
        end
        next_index[p][lane] = 0;
      end
    end
    foreach (host_out_messages[m]) begin
      kgw_ref_host_pkg::host_message_words message = host_out_messages[m];
      int p;
      int lane;
      kgw_ref_host_pkg::host_message_words want;
      string problem;
      if (message.kind() != kgw_ref_host_pkg::HOST_TYPE_RECEIVED) begin
        if (message.kind() != kgw_ref_host_pkg::HOST_TYPE_REPORT) error($sformatf("host_out message of unknown %s",
                                                                                  message.describe()));
        continue;
      end
      p = int'(message.words[0][4]);
      lane = int'(message.words[0][5]);
      if (next_index[p][lane] >= wanted[p][lane].size()) begin
        error($sformatf("unexpected received frame on host_out: %s", message.describe()));
        continue;
      end
      want = wanted[p][lane][next_index[p][lane]].message();
      if (!want.same(message, problem)) begin
        error($sformatf("received frame %0d of port %0d context %0d: %s", next_index[p][lane], p, lane, problem));
      end
      next_index[p][lane]++;
      host_rx_matched++;
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (next_index[p][lane] != wanted[p][lane].size()) begin
          error($sformatf("port %0d context %0d: %0d frames for the host, %0d delivered", p, lane,
                          wanted[p][lane].size(), next_index[p][lane]));
        end
      end
    end
    $display("tb: %0d received frames expected on host_out, %0d matched", expected, host_rx_matched);
  endfunction

  // Drop counters of the port set that the host port and the egress schedulers count
  task automatic host_check_counters();
    int reasons[$] = '{kgw_ref_host_pkg::HOST_DROP_MALFORMED, kgw_ref_host_pkg::HOST_DROP_NO_BUFFER,
                       kgw_ref_host_pkg::HOST_DROP_MAC_ERROR, kgw_ref_host_pkg::HOST_DROP_LENGTH,
                       kgw_ref_host_pkg::HOST_DROP_OVERSIZE};
    bit [31:0] value;
    for (int p = 0; p < PORTS; p++) begin
      foreach (reasons[r]) begin
        read_counter(STAT_SET_PORT, p, reasons[r], value);
        if (value != host_model.drops[p][reasons[r]]) begin
          error($sformatf("port %0d drop counter %0d is %0d, model %0d", p, reasons[r], value,
                          host_model.drops[p][reasons[r]]));
        end
      end
    end
    reg_read(WINDOW_HOST, HOST_TIMESTAMP_OVERSIZE, value);
    if (longint'(value) != host_model.timestamp_oversize) begin
      error($sformatf("TIMESTAMP_OVERSIZE is %0d, model %0d", value, host_model.timestamp_oversize));
    end
    $display("tb: host drop counters of both ports and TIMESTAMP_OVERSIZE compared");
  endtask

  // Describe what still moves on the host port and the Ethernet ports, or nothing once all has been
  // quiet for quiet_clocks
  function automatic string host_busy(int quiet_clocks);
    string busy = "";
    if (time_track.clock - host_out_last_take <= quiet_clocks) busy = {busy, " host_out"};
    if (time_track.clock - host_tx_last_take <= quiet_clocks) busy = {busy, " port transmit"};
    if (time_track.clock - host_rx_last_take <= quiet_clocks) busy = {busy, " port receive"};
    if (host.vif.in_queue.size() != 0) busy = {busy, $sformatf(" host_in (%0d beats queued)", host.vif.in_queue.size())};
    for (int p = 0; p < PORTS; p++) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (u_eth.vif[p].rx_queue[lane].size() != 0) begin
          busy = {busy, $sformatf(" port %0d lane %0d receive queue (%0d beats)", p, lane,
                                  u_eth.vif[p].rx_queue[lane].size())};
        end
        if (tx_open[p][lane] != null) busy = {busy, $sformatf(" port %0d lane %0d frame open", p, lane)};
      end
    end
    return busy;
  endfunction

  // Wait until host_out and the ports have been quiet for a while, and fail if they are not by the limit
  task automatic host_drain(int quiet_clocks = 3000, int limit_clocks = 400000);
    longint start = time_track.clock;
    string busy = host_busy(quiet_clocks);
    while (busy != "" && time_track.clock - start < limit_clocks) begin
      @(posedge clk);
      busy = host_busy(quiet_clocks);
    end
    if (busy != "") error($sformatf("host port not drained after %0d clocks, still busy:%s", limit_clocks, busy));
    else $display("tb: host port drained after %0d clocks", time_track.clock - start);
  endtask

  // Copies that the model expects and the ports have not yet sent
  function automatic int host_copies_left();
    int left = 0;
    foreach (host_model.copies[serial]) begin
      for (int p = 0; p < PORTS; p++) if (host_model.copies[serial][p] != null) left++;
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int lane = 0; lane < 2; lane++) begin
        foreach (tx_frames[p][lane][i]) begin
          int serial = host_serial_of(tx_frames[p][lane][i].data);
          if (serial >= 0 && host_model.copies.exists(serial) && host_model.copies[serial][p] != null) left--;
        end
      end
    end
    return left;
  endfunction

  // Wait until the ports have sent every copy the model expects, checking every 100 clocks
  task automatic host_wait_copies(int limit_clocks = 400000);
    int left = host_copies_left();
    for (int i = 0; i < limit_clocks && left > 0; i += 100) begin
      repeat (100) @(posedge clk);
      left = host_copies_left();
    end
    if (left > 0) error($sformatf("%0d host frame copies still expected on the ports after %0d clocks", left,
                                  limit_clocks));
    else $display("tb: every host frame copy the model expects has left the ports");
  endtask

  // Bring-up with every host frame check in place and no container checking
  task automatic host_bring_up();
    $display("tb: reset and init sweep");
    reset_block();
    wait_init();
    host.vif.out_stall_percent = 0;
    host.vif.in_gap_percent = 0;
    host_resync();
  endtask
