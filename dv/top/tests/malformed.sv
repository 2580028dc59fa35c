// Malformed containers

function automatic bit rx_same_bytes(byte unsigned a[$], byte unsigned b[$]);
  if (a.size() != b.size()) return 1'b0;
  foreach (a[i]) if (a[i] != b[i]) return 1'b0;
  return 1'b1;
endfunction

task automatic test_malformed();
  string names[$];
  ingress_case cases[$];
  int streams[$];
  int expected_drops[int][int];
  int case_stream[string];
  int next_channel = 0;
  longint start_ns;
  int fd;
  string line;
  $display("malformed: every ingress case of dv/tests/cases, discarded containers between good ones");
  rx_bring_up(5.0e6, 10.0e6);

  // Read the case list
  fd = $fopen("dv/tests/cases/index.txt", "r");
  if (fd == 0) begin
    error("malformed: cannot open dv/tests/cases/index.txt");
    return;
  end
  while ($fgets(line, fd) > 0) begin
    string name;
    if (line.len() == 0 || line[0] == "#") continue;
    if ($sscanf(line, "%s", name) == 1) names.push_back(name);
  end
  $fclose(fd);

  // The launch range takes the 64-bit distance to the container time, so step the time past the latest
  // container time of the cases first, which keeps every latency below
  begin
    longint latest = 0;
    foreach (names[i]) begin
      ingress_case probe = new();
      if (!probe.load("dv/tests/cases", names[i])) continue;
      foreach (probe.frames[f]) begin
        if (probe.frames[f].kind == "container" && longint'(probe.frames[f].container_time) > latest) begin
          latest = longint'(probe.frames[f].container_time);
        end
      end
    end
    if (latest + 100000 > rx_linear) begin
      $display("malformed: stepping the time by %0d ns, past the latest case container time of %0d ns",
               latest + 100000 - rx_linear, latest);
      fanout_arm(rx_linear + 5000, latest + 100000 - rx_linear);
      fanout_wait_applied("past the case container times");
    end
  end

  // One stream per case on both ports, each on its own channel. Case i is driven at start_ns + 60 us x i and
  // its first container launches 100 us later.
  start_ns = rx_linear + 200000;
  foreach (names[i]) begin
    ingress_case loaded = new();
    if (!loaded.load("dv/tests/cases", names[i])) begin
      error($sformatf("malformed: case %s does not load", names[i]));
      continue;
    end
    cases.push_back(loaded);
    for (int f = 0; f < loaded.frames.size(); f++) begin
      case_frame frame = loaded.frames[f];
      if (frame.kind != "container") continue;
      if (!case_stream.exists(names[i])) begin
        int stream = frame.handle;
        bit [31:0] latency = 32'(start_ns + 60000 * i + 100000) - 32'(frame.container_time);
        case_stream[names[i]] = stream;
        streams.push_back(stream);
        for (int p = 0; p < PORTS; p++) begin
          rx_identify(p, frame.destination, 12'(frame.vid), stream);
          rx_set_filter(p, stream, rx_open_filter());
        end
        rx_set_frer(stream, 1'b1, 8, 0);
        rx_set_map(stream, 6'(1 << next_channel), latency);
        $display("malformed: case %s is stream %0d on channel %0d", names[i], stream, next_channel);
        next_channel = (next_channel + 1) % CHANNELS;
      end
      if (frame.verdict == "drop") expected_drops[case_stream[names[i]]][frame.reason]++;
    end
  end
  table_commit();

  // Drive each case on its own port and interface, one case at a time. A frame of another kind can hit a
  // case's stream too (an R-TAG over another EtherType), so the model's drops are taken per case window.
  foreach (cases[i]) begin
    eth_frame driven[$];
    int port = i % PORTS;
    int stream = case_stream.exists(cases[i].name) ? case_stream[cases[i].name] : -1;
    longint count_before[int];
    wait_until_ns(start_ns + 60000 * i);
    if (stream >= 0) for (int reason = DROP_BAD_VERSION; reason <= DROP_TRUNCATED; reason++) begin
      count_before[reason] = rx.counters.get(kgw_rx_pkg::SET_STREAM, stream, reason);
    end
    $display("malformed: case %s (%s) on port %0d, %0d frames", cases[i].name, cases[i].description, port,
             cases[i].frames.size());
    u_eth.port[port].drive_case(cases[i], driven);
    wait_ns(55000);

    // The generator's verdicts agree with the model's
    if (stream >= 0) for (int reason = DROP_BAD_VERSION; reason <= DROP_TRUNCATED; reason++) begin
      int want = expected_drops[stream].exists(reason) ? expected_drops[stream][reason] : 0;
      longint got = rx.counters.get(kgw_rx_pkg::SET_STREAM, stream, reason) - count_before[reason];
      if (got != want) begin
        error($sformatf("malformed: model counts %0d drops of reason %0d on stream %0d, the case file %0d", got,
                        reason, stream, want));
      end
    end
  end
  wait_ns(5000);
  foreach (cases[i]) begin
    kgw_rx_pkg::rx_tx_entry copies[$];
    int at = 0;
    if (!case_stream.exists(cases[i].name)) continue;
    copies = rx.unpacked[case_stream[cases[i].name]];
    for (int f = 0; f < cases[i].frames.size(); f++) begin
      case_frame frame = cases[i].frames[f];
      for (int r = 0; r < frame.records.size(); r++) begin
        case_record record = frame.records[r];
        if (at >= copies.size()) begin
          error($sformatf("malformed: case %s record of id 0x%0h was not unpacked by the model", cases[i].name, record.id));
        end else if (copies[at].id != record.id || copies[at].ide != record.ide || copies[at].fdf != record.fdf
                     || copies[at].brs != record.brs || copies[at].esi != record.esi || copies[at].dlc != record.dlc
                     || !rx_same_bytes(copies[at].data, record.data)) begin
          error($sformatf("malformed: case %s record %0d is %s in the model, id 0x%0h dlc %0d in the case file",
                          cases[i].name, at, copies[at].describe(), record.id, record.dlc));
        end
        at++;
      end
    end
    if (at != copies.size()) error($sformatf("malformed: case %s has %0d records, the model unpacked %0d", cases[i].name,
                                             at, copies.size()));
  end
  $display("malformed: model verdicts and unpacked records compared with the case files");

  rx_wrap_up(streams, 3_000_000);

  // A full container of 123 records fits the queue and the backlog of its channel, so every record is sent
  foreach (streams[k]) begin
    int total[int];
    int sent[int];
    int delivered_serial[int];
    for (int c = 0; c < CHANNELS; c++) foreach (rx.delivered[c][i]) delivered_serial[rx.delivered[c][i].serial] = 1;
    foreach (rx.unpacked[streams[k]][i]) begin
      kgw_rx_pkg::rx_tx_entry copy = rx.unpacked[streams[k]][i];
      total[copy.container]++;
      if (!sent.exists(copy.container)) sent[copy.container] = 0;
      if (copy.certain_clock > 0 && delivered_serial.exists(copy.serial)) sent[copy.container]++;
    end
    foreach (total[n]) begin
      $display("malformed: stream %0d container %0d: %0d of %0d records sent", streams[k], n, sent[n], total[n]);
      if (total[n] == 123 && sent[n] != 123) error($sformatf("malformed: stream %0d sent %0d of the 123 records of a full container",
                                                            streams[k], sent[n]));
    end
  end
endtask
