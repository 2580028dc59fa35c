// Egress timestamps of the servo case

// Arm a step of a signed number of nanoseconds at a linear target time
task automatic host_arm_step(longint target, longint offset);
  bit [31:0] status;
  longint magnitude = (offset < 0) ? -offset : offset;
  reg_write(WINDOW_TIME, 'h40 / 4, target[31:0]);
  reg_write(WINDOW_TIME, 'h44 / 4, target[63:32]);
  reg_write(WINDOW_TIME, 'h48 / 4, 32'(magnitude / kgw_ref_host_pkg::NS_PER_SECOND));
  reg_write(WINDOW_TIME, 'h4C / 4, {offset < 0, 1'b0, 30'(magnitude % kgw_ref_host_pkg::NS_PER_SECOND)});
  reg_write(WINDOW_TIME, 'h60 / 4, 32'h2);
  do reg_read(WINDOW_TIME, 'h64 / 4, status); while (status[1]);
  if (!status[2] && !status[3]) error("step was not armed");
  $display("tb: step of %0d ns armed at %0d ns", offset, target);
endtask

task automatic host_set_increment(int nanos, bit [31:0] fraction);
  reg_write(WINDOW_TIME, 'h24 / 4, fraction);
  reg_write(WINDOW_TIME, 'h20 / 4, 32'(nanos));
  $display("tb: increment set to %0d ns and 0x%08h fraction", nanos, fraction);
endtask

// Tagged PTP frames from both ports, with express and preemptable classes mixed
task automatic host_ptp_burst(int count, int gap_ns, ref int sequence_id);
  for (int i = 0; i < count; i++) begin
    int ports = 1 + i % 3;
    int tc = (i % 4 == 1) ? 0 : 7;
    kgw_ref_host_pkg::ref_host_frame frame = host_ptp_frame(ports, tc, i % 2 ? 8 : 0, sequence_id++, 1'b1,
                                                            8'(host_serial));
    void'(host_send(frame));

    // Wait in clocks, because a backward step holds a wait on linear time for the size of the step
    repeat ((gap_ns + 2) / 3) @(posedge clk);
  end
endtask

task automatic test_ptp_timestamps();
  int sequence_id = 1;
  int same_clock = 0;
  int preempted = 0;
  int before_step = 0;
  int after_step = 0;
  longint target;
  kgw_ref_host_pkg::ref_host_frame frame;
  $display("ptp_timestamps: egress timestamps across preemption, steps and rate changes");
  host_bring_up();
  start_capture(0);
  start_capture(1);
  host_set_latency(0, 0, 500);
  host_set_latency(1, 0, 999);
  host_time_set(1, 999_950_000);

  // Frames across the second boundary
  host_ptp_burst(12, 9000, sequence_id);

  // Both ports held, then released in one clock, so their first words are taken together
  u_eth.port[0].set_stall(100, 100);
  u_eth.port[1].set_stall(100, 100);
  for (int i = 0; i < 4; i++) begin
    frame = host_ptp_frame(3, 7, 0, sequence_id++, 1'b1, 8'(host_serial));
    void'(host_send(frame));
  end
  host_wait_sent();
  wait_ns(20000);
  u_eth.port[0].set_stall(0, 0);
  u_eth.port[1].set_stall(0, 0);
  wait_ns(20000);

  // A long preemptable frame cut by express frames
  for (int i = 0; i < 4; i++) begin
    frame = host_frame(1, 0, 1500, 1'b1, 8'(host_serial));
    void'(host_send(frame));
    wait_ns(2000);
    frame = host_ptp_frame(1, 7, 0, sequence_id++, 1'b1, 8'(host_serial));
    void'(host_send(frame));
    wait_ns(20000);
  end

  // Forward and backward steps while frames flow
  target = time_track.linear_ns + 30000;
  host_arm_step(target, 250_000);
  host_ptp_burst(16, 3000, sequence_id);
  target = time_track.linear_ns + 20000;
  host_arm_step(target, -400_000);
  host_ptp_burst(16, 3000, sequence_id);

  // Rate adjust while frames flow, as the servo does
  host_set_increment(3, 32'h2000_0000);
  host_ptp_burst(12, 4000, sequence_id);
  host_set_increment(2, 32'hF000_0000);
  host_ptp_burst(12, 4000, sequence_id);
  host_set_increment(3, 32'h0);
  host_wait_sent();
  host_drain();

  // Same-clock handshakes on both ports and preempted frames among the checked ones
  foreach (host_tx_first_clock[0][0][i]) begin
    foreach (host_tx_first_clock[1][0][j]) if (host_tx_first_clock[0][0][i] == host_tx_first_clock[1][0][j]) same_clock++;
  end
  foreach (u_eth.port[0].sent[i]) if (u_eth.port[0].sent[i].fragments > 1) preempted++;

  // Each of the last two time changes falls between two timestamps of port A
  $display("ptp_timestamps: time changes seen at clocks %p", host_step_clocks);
  if (host_step_clocks.size() < 3) error("ptp_timestamps: the time set and both steps were not all seen");
  for (int s = host_step_clocks.size() - 2; s >= 0 && s < host_step_clocks.size(); s++) begin
    before_step = 0;
    after_step = 0;
    foreach (host_tx_first_clock[0][0][i]) begin
      if (host_tx_first_clock[0][0][i] < host_step_clocks[s] && host_tx_first_clock[0][0][i] > host_step_clocks[s] - 5000)
        before_step++;
      if (host_tx_first_clock[0][0][i] >= host_step_clocks[s] && host_tx_first_clock[0][0][i] < host_step_clocks[s] + 5000)
        after_step++;
    end
    if (before_step == 0 || after_step == 0) error($sformatf("ptp_timestamps: step at clock %0d has %0d timestamps before and %0d after it",
                                                             host_step_clocks[s], before_step, after_step));
  end
  $display("ptp_timestamps: %0d first words taken in one clock on both ports, %0d preempted frames", same_clock,
           preempted);
  if (same_clock < 1) error("ptp_timestamps: no first words were taken in one clock on both ports");
  if (preempted < 1) error("ptp_timestamps: no stamped frame was preempted");

  host_check_ports();
  host_check_reports();
  host_check_same_clock_reports();
  host_check_counters();
  host_expect_capture(0);
  host_expect_capture(1);
  finish_capture(0);
  finish_capture(1);
endtask

// Fields that tshark must decode from each captured frame, taken from the frame the host sent
function automatic void host_expect_capture(int p);
  int given = 0;
  foreach (u_eth.port[p].sent[i]) begin
    eth_frame sent = u_eth.port[p].sent[i];
    int serial = host_serial_of(sent.data);
    frame_fields fields;
    if (sent.pcap_number <= 0) continue;
    if (serial < 0 || !host_frames.exists(serial)) begin
      error($sformatf("port %0d captured frame %0d is no host frame", p, sent.pcap_number));
      continue;
    end
    fields = new();
    fields.frame = sent.pcap_number;
    fields.parse(host_frames[serial].data);
    u_eth.port[p].expect_fields(fields);
    given++;
  end
  $display("ptp_timestamps: port %0d capture expects the fields of %0d host frames", p, given);
endfunction

// Reports of first words taken in one clock on both ports carry one time before their corrections
function automatic void host_check_same_clock_reports();
  int compared = 0;
  foreach (tx_frames[0][0][i]) begin
    foreach (tx_frames[1][0][j]) begin
      kgw_ref_host_pkg::host_message_words report[PORTS];
      int serials[PORTS];
      longint stamp[PORTS];
      if (host_tx_first_clock[0][0][i] != host_tx_first_clock[1][0][j]) continue;
      serials[0] = host_serial_of(tx_frames[0][0][i].data);
      serials[1] = host_serial_of(tx_frames[1][0][j].data);
      for (int p = 0; p < PORTS; p++) begin
        foreach (host_out_messages[m]) begin
          if (host_out_messages[m].kind() == kgw_ref_host_pkg::HOST_TYPE_REPORT
              && host_out_messages[m].words[0][4] == p
              && host_out_messages[m].words[0][15:8] == 8'(host_frames[serials[p]].tag())) begin
            report[p] = host_out_messages[m];
          end
        end
        if (report[p] == null) continue;
        host_latency_at(p, host_tx_first_clock[0][0][i]);
        stamp[p] = longint'(report[p].words[2]) * kgw_ref_host_pkg::NS_PER_SECOND + longint'(report[p].words[1])
                   - host_model.egress_latency[p];
      end
      if (report[0] == null || report[1] == null) begin
        error("ptp_timestamps: a same-clock first word has no report");
        continue;
      end
      compared++;
      if (stamp[0] != stamp[1]) error($sformatf("ptp_timestamps: same-clock timestamps %0d and %0d differ", stamp[0],
                                                stamp[1]));
    end
  end
  $display("ptp_timestamps: %0d same-clock report pairs compared", compared);
endfunction
