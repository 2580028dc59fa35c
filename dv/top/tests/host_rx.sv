// Frames received for the host

// PTP event message, untagged or behind a VLAN tag
function automatic kgw_ref_host_pkg::host_bytes_t host_rx_ptp(int serial, int message_type, bit vlan);
  kgw_ref_host_pkg::host_bytes_t data = host_payload(serial, 0, 58 + (vlan ? 4 : 0), ETHERTYPE_PTP);
  int at = 12;
  if (vlan) begin
    data[12] = 8'h81;
    data[13] = 8'h00;
    data[14] = 8'h60;
    data[15] = 8'h05;
    data[16] = ETHERTYPE_PTP[15:8];
    data[17] = ETHERTYPE_PTP[7:0];
    at = 16;
  end
  data[at+2] = 8'(message_type);
  data[at+3] = 8'h02;
  data[at+32] = 8'(serial >> 8);
  data[at+33] = 8'(serial);
  return data;
endfunction

// Write the time of day, as the servo does once at start
task automatic host_time_set(longint seconds, longint nanos);
  bit [31:0] status;
  reg_write(WINDOW_TIME, 'h30 / 4, seconds[31:0]);
  reg_write(WINDOW_TIME, 'h34 / 4, {16'h0, seconds[47:32]});
  reg_write(WINDOW_TIME, 'h38 / 4, 32'(nanos));
  reg_write(WINDOW_TIME, 'h60 / 4, 32'h1);
  do reg_read(WINDOW_TIME, 'h64 / 4, status); while (status[0]);
  $display("tb: time set to %0d s %0d ns", seconds, nanos);
endtask

task automatic test_host_rx();
  int serial = 1000;
  int driven = 0;
  bit [31:0] value;
  $display("host_rx: PTP frames and frames of no stream on both ports and both contexts");
  host_bring_up();
  for (int p = 0; p < PORTS; p++) reg_write(WINDOW_ETH_INGRESS[p], 1, 32'h1);

  // Port B's latency borrows from the seconds just after the second boundary
  host_set_latency(0, 1234, 0);
  host_set_latency(1, 700000, 0);
  host_time_set(1, 100000);

  // Frames at line rate on every context, then one at a time
  for (int round = 0; round < 3; round++) begin
    for (int p = 0; p < PORTS; p++) begin
      for (int lane = 0; lane < 2; lane++) begin
        host_rx_drive(p, lane, host_rx_ptp(serial++, round, round == 1), 1'b1);
        host_rx_drive(p, lane, host_payload(serial++, 0, $urandom_range(1536, 14), 16'h0800), 1'b1);
        host_rx_drive(p, lane, host_payload(serial++, 0, $urandom_range(120, 60), 16'h0806), 1'b1);
      end
    end
    wait_ns(40000);
  end
  for (int i = 0; i < 8; i++) begin
    host_rx_drive(i % 2, (i / 2) % 2, host_rx_ptp(serial++, 9, 1'b0), 1'b1);
    wait_ns(3000 + 1000 * i);
  end

  // Latencies changed while the ports are quiet
  host_set_latency(0, 999999, 0);
  host_set_latency(1, 0, 0);
  for (int p = 0; p < PORTS; p++) begin
    for (int lane = 0; lane < 2; lane++) host_rx_drive(p, lane, host_rx_ptp(serial++, 1, 1'b0), 1'b1);
  end
  host_drain();

  host_check_received();
  host_check_reports();
  host_check_counters();
  for (int p = 0; p < PORTS; p++) begin
    read_counter(STAT_SET_PORT, p, kgw_ref_host_pkg::HOST_DROP_CONGESTED, value);
    if (value != 0) error($sformatf("host_rx: port %0d counted %0d congested frames", p, value));
  end

  // Each context discards exactly its first frame after reset, and every other frame reaches the host
  for (int p = 0; p < PORTS; p++) begin
    for (int lane = 0; lane < 2; lane++) begin
      int discarded = 0;
      foreach (host_rx_discarded[p][lane][i]) discarded += host_rx_discarded[p][lane][i];
      driven += host_rx_driven[p][lane].size();
      if (discarded != 1) error($sformatf("host_rx: port %0d context %0d discarded %0d frames after reset", p, lane,
                                          discarded));
    end
  end
  if (host_rx_matched != driven - 2 * PORTS) error($sformatf("host_rx: %0d of %0d frames reached the host",
                                                            host_rx_matched, driven));
endtask
