// Stalled host output

// Check the frames for the host while host_out stalls. Those delivered keep their order, and the others are counted.
task automatic host_check_received_subset();
  int next_index[PORTS][2];
  int delivered[PORTS];
  int wanted_count[PORTS];
  kgw_ref_host_pkg::ref_host_received wanted[PORTS][2][$];
  bit [31:0] congested;
  bit [31:0] no_buffer;
  for (int p = 0; p < PORTS; p++) begin
    delivered[p] = 0;
    wanted_count[p] = 0;
    for (int lane = 0; lane < 2; lane++) begin
      next_index[p][lane] = 0;

      // Count a frame the receive interface never took as an error, because the ports are never back-pressured
      if (host_rx_first_ns[p][lane].size() < host_rx_driven[p][lane].size()) begin
        error($sformatf("port %0d context %0d: %0d frames driven, only %0d taken on the receive interface", p, lane,
                        host_rx_driven[p][lane].size(), host_rx_first_ns[p][lane].size()));
      end
      foreach (host_rx_driven[p][lane][i]) begin
        if (i >= host_rx_first_ns[p][lane].size() || host_rx_discarded[p][lane][i]) continue;
        host_latency_at(p, host_rx_first_clock[p][lane][i]);
        wanted[p][lane].push_back(host_model.receive(p, lane, host_rx_driven[p][lane][i].data,
                                                     host_rx_first_ns[p][lane][i]));
        wanted_count[p]++;
      end
    end
  end
  foreach (host_out_messages[m]) begin
    kgw_ref_host_pkg::host_message_words message = host_out_messages[m];
    int p;
    int lane;
    bit found = 1'b0;
    if (message.kind() != kgw_ref_host_pkg::HOST_TYPE_RECEIVED) begin
      error($sformatf("unexpected host_out message: %s", message.describe()));
      continue;
    end
    p = int'(message.words[0][4]);
    lane = int'(message.words[0][5]);
    while (next_index[p][lane] < wanted[p][lane].size()) begin
      string problem;
      kgw_ref_host_pkg::host_message_words want = wanted[p][lane][next_index[p][lane]].message();
      next_index[p][lane]++;
      if (want.same(message, problem)) begin
        found = 1'b1;
        break;
      end
    end
    if (!found) error($sformatf("host_out frame of port %0d context %0d matches no frame in order: %s", p, lane,
                                message.describe()));
    else delivered[p]++;
  end
  for (int p = 0; p < PORTS; p++) begin
    read_counter(STAT_SET_PORT, p, kgw_ref_host_pkg::HOST_DROP_CONGESTED, congested);
    read_counter(STAT_SET_PORT, p, kgw_ref_host_pkg::HOST_DROP_NO_BUFFER, no_buffer);
    $display("tb: port %0d: %0d frames for the host, %0d delivered, %0d congested, %0d without buffer", p,
             wanted_count[p], delivered[p], congested, no_buffer);
    if (delivered[p] + congested + no_buffer != wanted_count[p]) begin
      error($sformatf("port %0d: %0d delivered and %0d dropped of %0d frames for the host", p, delivered[p],
                      congested + no_buffer, wanted_count[p]));
    end
    if (congested + no_buffer == 0) error($sformatf("port %0d: no frame for the host was dropped during the stall", p));
  end
endtask

task automatic test_host_stall();
  ref_stream entry;
  longint base;
  longint offsets[$] = '{20000, 70000};
  int streams[$] = '{1, 2};
  int used[$] = '{1, 2};
  longint stall_end_clock;
  int serial = 5000;
  int late = 0;
  $display("host_stall: host_out held low for 1.5 ms while containers, CAN frames and port B frames flow");
  bring_up();
  host_resync();
  watchdog_clocks = 3_000_000;
  for (int p = 0; p < PORTS; p++) reg_write(WINDOW_ETH_INGRESS[p], 1, 32'h1);

  // Streams 1 and 2 on port A from channels 0 and 1
  for (int s = 1; s <= 2; s++) begin
    entry = make_stream(s, 2'b01);
    entry.max_age = 20 * 125000;
    set_stream(s, entry);
  end
  for (int i = 0; i < 8; i++) begin
    add_exact_rule(0, 1'b0, 29'h100 + 29'(i), stream_action(1));
    add_exact_rule(1, 1'b0, 29'h200 + 29'(i), stream_action(2));
  end
  table_commit();
  start_port(0, 125000, 10000, offsets, streams, 30000, time_track.linear_ns + 100000, base);
  for (int c = 0; c < 2; c++) begin
    u_can.bus[c].set_rates(1.0e6, 5.0e6);
    u_can.bus[c].add_periodic_load(60.0, 29'h100 * (c + 1), 8, 1'b0, 50);
    u_can.bus[c].start();
  end
  wait_until_ns(base + 125000);

  // Stall the host, then send it PTP frames and send port B frames from it
  host.vif.out_stall_percent = 100;
  $display("host_stall: host_out stalled");
  for (int i = 0; i < 60; i++) begin
    host_rx_drive(i % 2, (i / 2) % 2, host_rx_ptp(serial++, 0, 1'b0), 1'b1);
    host_rx_drive(i % 2, (i / 2) % 2, host_payload(serial++, 0, 700, 16'h0800), 1'b1);
    void'(host_send(host_frame(2, i % 6, 400)));
    wait_ns(20000);
  end
  wait_until_ns(base + 13 * 125000);
  stall_end_clock = time_track.clock;
  host.vif.out_stall_percent = 0;
  $display("host_stall: host_out released");

  // Port B frames all left during the stall
  foreach (tx_frames[1][1][i]) if (tx_frames[1][1][i].last_clock > stall_end_clock) late++;
  if (late != 0) error($sformatf("host_stall: %0d port B frames left after the stall ended", late));
  wait_until_ns(base + 16 * 125000);
  host_drain();

  sb.check_slots_until(base + 15 * 125000);
  check_nothing_left(used, 125000 + 10000 + sb.intake_max_ns);
  check_counters(used);
  host_check_ports(1'b1);
  host_check_received_subset();
endtask
