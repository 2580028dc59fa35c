// Preemptable host traffic against the schedule

localparam bit [15:0] BULK_HOST_WINDOW = 16'hD000;
localparam int BULK_HOST_RESYNCED = 1;

int host_bulk_sent[PORTS];
int host_bulk_taken[PORTS][8];
int host_bulk_scanned[PORTS];
byte unsigned host_bulk_frames[PORTS][$][$];
int host_bulk_class[PORTS][$];

// Message that carries one Ethernet frame from the host to one port and class: a header word of type 1,
// then the frame bytes from beat 1 with tkeep on the last beat
function automatic bit host_frame_message(int port, int tc, byte unsigned frame[$], ref byte unsigned message[$]);
  bit [31:0] header = '0;
  if (frame.size() < 14 || frame.size() > 1522) begin
    error($sformatf("host message for port %0d class %0d: a frame of %0d bytes is outside 14 to 1522", port, tc,
                    frame.size()));
    return 1'b0;
  end
  header[3:0] = 4'd1;
  header[5:4] = 2'(1 << port);
  header[10:8] = 3'(tc);
  message.delete();
  for (int j = 0; j < 4; j++) message.push_back(header[8*j+:8]);
  foreach (frame[i]) message.push_back(frame[i]);
  return 1'b1;
endfunction

// Send one beat with tlast, which the host port discards while it resynchronizes after reset, and wait for
// its STATUS to show the resynchronization
task automatic bulk_host_resync();
  byte unsigned filler[$] = '{8'h00, 8'h00, 8'h00, 8'h00};
  bit [31:0] status;
  host.send(filler);
  for (int poll = 0; poll < 200; poll++) begin
    reg_read(BULK_HOST_WINDOW, 0, status);
    if (status[BULK_HOST_RESYNCED]) break;
  end
  if (!status[BULK_HOST_RESYNCED]) error($sformatf("host port STATUS 0x%0h: host_in not resynchronized", status));
  else $display("tb: host_in resynchronized after the discarded first message");
endtask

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

// Count the preemptable frames of each class that a port has taken so far
function automatic void bulk_count_taken(int port);
  while (host_bulk_scanned[port] < tx_frames[port][1].size()) begin
    kgw_tx_frame frame = tx_frames[port][1][host_bulk_scanned[port]];
    if (frame.data.size() >= 15) host_bulk_taken[port][frame.data[14] >> 5]++;
    host_bulk_scanned[port]++;
  end
endfunction

// Keep depth frames of each listed class waiting for a port, until a time
task automatic host_bulk(int port, int classes[$], int min_length, int max_length, longint until_ns, int depth = 2);
  int class_sent[8];
  while (time_track.linear_ns < until_ns) begin
    bulk_count_taken(port);
    foreach (classes[k]) begin
      int tc = classes[k];
      while (class_sent[tc] - host_bulk_taken[port][tc] < depth) begin
        byte unsigned frame[$];
        byte unsigned message[$];
        bulk_frame(port, tc, int'($urandom_range(max_length, min_length)), host_bulk_sent[port], frame);
        if (!host_frame_message(port, tc, frame, message)) return;
        host.send(message);
        host_bulk_frames[port].push_back(frame);
        host_bulk_class[port].push_back(tc);
        host_bulk_sent[port]++;
        class_sent[tc]++;
      end
    end
    wait_ns(2000);
  end
endtask

// Wait for every host frame sent to a port, then compare the preemptable frames with them class by class,
// because the scheduler keeps the order within a class only
function automatic int compare_bulk(int port);
  int next_sent[8];
  int compared = 0;
  foreach (next_sent[tc]) next_sent[tc] = 0;
  foreach (tx_frames[port][1][i]) begin
    kgw_tx_frame frame = tx_frames[port][1][i];
    int tc;
    int index = -1;
    if (frame.data.size() < 15) begin
      error($sformatf("port %0d: preemptable frame %0d of %0d bytes was never sent by the host", port, i,
                      frame.data.size()));
      continue;
    end
    tc = frame.data[14] >> 5;
    for (int k = next_sent[tc]; k < host_bulk_class[port].size(); k++) begin
      if (host_bulk_class[port][k] == tc) begin
        index = k;
        break;
      end
    end
    if (index < 0) begin
      error($sformatf("port %0d: preemptable frame %0d of class %0d was never sent by the host", port, i, tc));
      continue;
    end
    next_sent[tc] = index + 1;
    if (frame.data != host_bulk_frames[port][index]) begin
      error($sformatf("port %0d: preemptable frame %0d differs from host frame %0d of class %0d", port, i, index,
                      tc));
    end
    compared++;
  end
  foreach (host_bulk_class[port][k]) begin
    int tc = host_bulk_class[port][k];
    if (k >= next_sent[tc]) begin
      error($sformatf("port %0d: host frame %0d of class %0d never left on the preemptable interface", port, k,
                      tc));
      break;
    end
  end
  return compared;
endfunction

task automatic drain_bulk(int port, longint limit_ns = 500000);
  longint deadline = time_track.linear_ns + limit_ns;
  while (tx_frames[port][1].size() < host_bulk_sent[port] && time_track.linear_ns < deadline) @(posedge clk);
  $display("tb: port %0d: %0d host frames sent, %0d preemptable frames taken", port, host_bulk_sent[port],
           tx_frames[port][1].size());
endtask

// Preemptable frames on the wire against those sent, and the hold measured at the MAC merge model
task automatic check_bulk(int port, longint hold_advance);
  int preemptable;
  int cut = 0;
  drain_bulk(port);
  preemptable = compare_bulk(port);
  foreach (u_eth.vif[port].hold_log[i]) begin
    hold_record_t record = u_eth.vif[port].hold_log[i];
    if (record.cut) cut++;
    if (record.idle_ns < 0.0) error($sformatf("port %0d: hold at %0.1f ns fell before preemptable traffic stopped",
                                              port, record.rise_ns));
    else if (record.idle_ns > real'(hold_advance)) begin
      error($sformatf("port %0d: preemptable traffic stopped %0.1f ns after the hold at %0.1f ns, advance %0d ns",
                      port, record.idle_ns, record.rise_ns, hold_advance));
    end
  end
  $display("tb: port %0d: %0d preemptable frames compared, %0d holds measured, %0d of them cut a frame", port,
           preemptable, u_eth.vif[port].hold_log.size(), cut);
  if (preemptable < 20) error($sformatf("port %0d: only %0d preemptable frames", port, preemptable));
  if (cut == 0) error($sformatf("port %0d: no hold cut a preemptable frame", port));
endtask

// One gate list on both ports from one base time, with the replicated streams in port A's calendar only
task automatic start_both_ports(ref_gate_entry entries[$], longint cycle, longint lead, longint hold_advance,
                                longint release_advance, longint offsets[$], int streams[$], output longint base);
  longint none[$];
  int no_streams[$];
  longint first_base = time_track.linear_ns + 60000;
  longint adjusted[PORTS];

  // Arm an empty calendar on both ports first
  for (int p = 0; p < PORTS; p++) begin
    set_calendar(p, none, no_streams);
    arm_schedule(p, entries, cycle, first_base, lead, hold_advance, release_advance, adjusted[p]);
  end
  if (adjusted[0] != adjusted[1]) error($sformatf("first base times differ: %0d and %0d ns", adjusted[0],
                                                  adjusted[1]));

  // Bring in port A's calendar one cycle later, with port B on the same base time
  wait_until_ns(adjusted[0] + 1000);
  base = adjusted[0] + cycle;
  for (int p = 0; p < PORTS; p++) begin
    if (p == 0) set_calendar(p, offsets, streams);
    else set_calendar(p, none, no_streams);
    arm_schedule(p, entries, cycle, base, lead, hold_advance, release_advance, adjusted[p]);
    if (adjusted[p] != base) error($sformatf("port %0d: base %0d ns adjusted to %0d ns", p, base, adjusted[p]));
  end
endtask

task automatic test_preempt_bulk();
  ref_gate_entry entries[$];
  longint cycle = 125000;
  longint lead = 10000;
  longint offsets[$] = '{15000, 55000, 83000, 86000};
  int streams[$] = '{60, 61, 62, 63};
  int bulk_classes[$] = '{0, 1, 2, 3};
  longint base;
  int cycles = 8;
  $display("preempt_bulk: host bulk at line rate on both ports, containers on express with hold and release");
  bring_up();
  bulk_host_resync();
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
  start_both_ports(entries, cycle, lead, 3000, 1500, offsets, streams, base);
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
  $display("swap_held: a swap 10 us into a held class 7 window while a cut preemptable frame waits in the MAC merge");
  bring_up();
  bulk_host_resync();
  watchdog_clocks = 6_000_000;
  sched_traffic(60, 2, 2'b01, 30.0);
  old_list.push_back(gate(100000, 8'h7F, GATE_SET_AND_RELEASE));
  old_list.push_back(gate(25000, 8'h80, GATE_SET_AND_HOLD));

  // The new list keeps the hold through its first entry, so the held frame stays held across the swap
  new_list.push_back(gate(30000, 8'h80));
  new_list.push_back(gate(70000, 8'h7F, GATE_SET_AND_RELEASE));
  new_list.push_back(gate(25000, 8'hC0, GATE_SET_AND_HOLD));
  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  sched_start(0, old_list, cycle, lead, 15000, 2000, offsets, streams, base);
  start_can();
  fork
    host_bulk(0, bulk_classes, 1000, 1500, base + 6 * cycle);
  join_none
  wait_until_ns(base + cycle + 20000);
  swap_base = base + 2 * cycle + 110000;
  set_calendar(0, new_offsets, streams);
  arm_schedule(0, new_list, cycle, swap_base, lead, 4000, 3000, adjusted);
  if (adjusted != swap_base) error($sformatf("swap_held: base %0d ns adjusted to %0d ns", swap_base, adjusted));

  // Check that the swap finds a cut frame held in the MAC merge
  wait_until_ns(swap_base - 300);
  if (eth_hold_request[0] !== 1'b1 || !u_eth.vif[0].preempt_open) begin
    error($sformatf("swap_held: no preemptable frame held before the swap (hold %b, fragment open %0d)",
                    eth_hold_request[0], u_eth.vif[0].preempt_open));
  end else begin
    $display("swap_held: a cut preemptable frame is held at %0d ns, 300 ns before the swap", time_track.linear_ns);
  end
  wait_until_ns(base + 6 * cycle);
  hold_flush(0);
  sb.check_slots_until(base + 5 * cycle);
  check_bulk(0, 15000);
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
  bulk_host_resync();
  watchdog_clocks = 6_000_000;
  for (int tc = 0; tc < 3; tc++) set_class(0, tc, quantum[tc], 1522, 1'b0, 1'b0);
  from_ns = time_track.linear_ns + 50000;
  to_ns = from_ns + 1_000_000;
  fork
    host_bulk(0, bulk_classes, 64, 1500, to_ns + 50000, 4);
  join_none
  wait_until_ns(to_ns + 50000);
  drain_bulk(0);
  void'(compare_bulk(0));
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
