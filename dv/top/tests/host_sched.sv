// Preemptable host traffic against the schedule

int host_bulk_sent[PORTS];
byte unsigned host_bulk_frames[PORTS][$][$];

// Message that carries one Ethernet frame from the host to a port and class. It does not build the header of
// the host port chapter yet, so every test that sends host frames through it fails.
function automatic bit host_frame_message(int port, int tc, byte unsigned frame[$], ref byte unsigned message[$]);
  error($sformatf("host message for a frame to port %0d class %0d: the builder is not written yet",
                  port, tc));
  return 1'b0;
endfunction

// Tagged Ethernet frame of a given length with its class in the PCP and a serial number in the payload
function automatic void bulk_frame(int port, int tc, int length, int serial, ref byte unsigned frame[$]);
  frame.delete();
  for (int i = 0; i < 6; i++) frame.push_back(8'h02);
  for (int i = 0; i < 5; i++) frame.push_back(8'h04);
  frame.push_back(8'(port));
  frame.push_back(8'h81);
  frame.push_back(8'h00);
  frame.push_back({3'(tc), 5'h0});
  frame.push_back(8'd200);
  frame.push_back(8'h08);
  frame.push_back(8'h00);
  frame.push_back(8'(serial >> 8));
  frame.push_back(8'(serial));
  while (frame.size() < length) frame.push_back(8'(frame.size()));
endfunction

// Keep a port's host queue topped up with frames of the given classes, until a time
task automatic host_bulk(int port, int classes[$], int min_length, int max_length, longint until_ns);
  while (time_track.linear_ns < until_ns) begin
    while (host_bulk_sent[port] - u_eth.port[port].sent.size() < 8) begin
      byte unsigned frame[$];
      byte unsigned message[$];
      int tc = classes[host_bulk_sent[port] % classes.size()];
      bulk_frame(port, tc, int'($urandom_range(max_length, min_length)), host_bulk_sent[port], frame);
      if (!host_frame_message(port, tc, frame, message)) return;
      host.send(message);
      host_bulk_frames[port].push_back(frame);
      host_bulk_sent[port]++;
    end
    wait_ns(2000);
  end
endtask

// Preemptable frames on the wire against those sent, and the hold measured at the MAC merge model
task automatic check_bulk(int port, longint hold_advance);
  int preemptable = 0;
  foreach (tx_frames[port][1][i]) begin
    kgw_tx_frame frame = tx_frames[port][1][i];
    if (i >= host_bulk_frames[port].size()) begin
      error($sformatf("port %0d: preemptable frame %0d was never sent by the host", port, i));
      break;
    end
    if (frame.data != host_bulk_frames[port][i]) error($sformatf("port %0d: preemptable frame %0d differs", port, i));
    preemptable++;
  end
  foreach (u_eth.vif[port].hold_log[i]) begin
    hold_record_t record = u_eth.vif[port].hold_log[i];
    if (record.idle_ns < 0.0) error($sformatf("port %0d: hold at %0.1f ns fell before preemptable traffic stopped",
                                              port, record.rise_ns));
    else if (record.idle_ns > real'(hold_advance)) begin
      error($sformatf("port %0d: preemptable traffic stopped %0.1f ns after the hold at %0.1f ns, advance %0d ns",
                      port, record.idle_ns, record.rise_ns, hold_advance));
    end
  end
  $display("tb: port %0d: %0d preemptable frames compared, %0d holds measured", port, preemptable,
           u_eth.vif[port].hold_log.size());
  if (preemptable < 20) error($sformatf("port %0d: only %0d preemptable frames", port, preemptable));
endtask

task automatic test_preempt_bulk();
  ref_gate_entry entries[$];
  longint cycle = 125000;
  longint lead = 10000;
  longint offsets[$] = '{15000, 55000, 83000, 86000};
  int streams[$] = '{60, 61, 62, 63};
  int bulk_classes[$] = '{0, 1, 2, 3};
  longint base;
  longint base_b;
  int cycles = 8;
  $display("preempt_bulk: host bulk at line rate on both ports, containers on express with hold and release");
  bring_up();
  watchdog_clocks = 6_000_000;
  sched_traffic(60, 4, 2'b11, 50.0);
  entries.push_back(gate(15000, 8'h7F));
  entries.push_back(gate(10000, 8'h80, GATE_SET_AND_HOLD));
  entries.push_back(gate(30000, 8'h7F, GATE_SET_AND_RELEASE));
  entries.push_back(gate(8000, 8'h80));
  entries.push_back(gate(20000, 8'h7F));
  entries.push_back(gate(12000, 8'hC0, GATE_SET_AND_HOLD));
  entries.push_back(gate(30000, 8'h3F, GATE_SET_AND_RELEASE));
  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
    watch_hold(1, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  sched_start(0, entries, cycle, lead, 3000, 1500, offsets, streams, base);
  sched_start(1, entries, cycle, lead, 3000, 1500, offsets, streams, base_b);
  start_can();
  fork
    host_bulk(0, bulk_classes, 64, 1500, base + cycles * cycle);
    host_bulk(1, bulk_classes, 64, 1500, base + cycles * cycle);
  join_none
  wait_until_ns(base + cycles * cycle);
  hold_flush(0);
  hold_flush(1);
  sb.check_slots_until(base + (cycles - 1) * cycle);
  check_bulk(0, 3000);
  check_bulk(1, 3000);
endtask

// Gate-list swap while the MAC merge holds a preemptable frame
task automatic test_swap_held();
  ref_gate_entry old_list[$];
  ref_gate_entry new_list[$];
  longint cycle = 125000;
  longint lead = 10000;
  longint offsets[$] = '{100000, 105000};
  longint new_offsets[$] = '{5000, 60000};
  int streams[$] = '{60, 61};
  int bulk_classes[$] = '{0};
  longint base;
  longint swap_base;
  longint adjusted;
  $display("swap_held: a swap 10 us into a held class 7 window while preemptable frames wait in the MAC merge");
  bring_up();
  watchdog_clocks = 6_000_000;
  sched_traffic(60, 2, 2'b01, 30.0);
  old_list.push_back(gate(100000, 8'h7F, GATE_SET_AND_RELEASE));
  old_list.push_back(gate(25000, 8'h80, GATE_SET_AND_HOLD));
  new_list.push_back(gate(30000, 8'h80, GATE_SET_AND_RELEASE));
  new_list.push_back(gate(70000, 8'h7F));
  new_list.push_back(gate(25000, 8'hC0, GATE_SET_AND_HOLD));
  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  sched_start(0, old_list, cycle, lead, 5000, 2000, offsets, streams, base);
  start_can();
  fork
    host_bulk(0, bulk_classes, 1000, 1500, base + 6 * cycle);
  join_none
  wait_until_ns(base + cycle + 20000);
  swap_base = base + 2 * cycle + 110000;
  set_calendar(0, new_offsets, streams);
  arm_schedule(0, new_list, cycle, swap_base, lead, 4000, 3000, adjusted);
  if (adjusted != swap_base) error($sformatf("swap_held: base %0d ns adjusted to %0d ns", swap_base, adjusted));
  wait_until_ns(base + 6 * cycle);
  hold_flush(0);
  sb.check_slots_until(base + 5 * cycle);
  check_bulk(0, 5000);
endtask

// Byte shares of three deficit round robin classes with quanta 500, 1,000 and 2,000
task automatic test_dwrr_shares();
  int bulk_classes[$] = '{0, 1, 2};
  int quantum[3] = '{500, 1000, 2000};
  longint bytes[3];
  longint total = 0;
  longint from_ns;
  longint to_ns;
  $display("dwrr_shares: classes 0 to 2 backlogged on port A with quanta 500, 1000 and 2000, gates always open");
  bring_up();
  watchdog_clocks = 6_000_000;
  for (int tc = 0; tc < 3; tc++) set_class(0, tc, quantum[tc], 1522, 1'b0, 1'b0);
  from_ns = time_track.linear_ns + 50000;
  to_ns = from_ns + 1_000_000;
  fork
    host_bulk(0, bulk_classes, 64, 1500, to_ns + 50000);
  join_none
  wait_until_ns(to_ns + 20000);
  foreach (tx_frames[0][1][i]) begin
    kgw_tx_frame frame = tx_frames[0][1][i];
    if (frame.offer_ns < from_ns || frame.offer_ns >= to_ns || frame.data.size() < 15) continue;
    bytes[frame.data[14] >> 5] += frame.data.size();
  end
  foreach (bytes[tc]) total += bytes[tc];
  if (total == 0) begin
    error("dwrr_shares: no preemptable bytes in the window");
    return;
  end
  foreach (bytes[tc]) begin
    real share = real'(bytes[tc]) / real'(total);
    real want = real'(quantum[tc]) / 3500.0;
    $display("dwrr_shares: class %0d sent %0d bytes, share %0.3f, expected %0.3f", tc, bytes[tc], share, want);
    if (share < want * 0.95 || share > want * 1.05) begin
      error($sformatf("dwrr_shares: class %0d share %0.3f outside 5%% of %0.3f", tc, share, want));
    end
  end
endtask
