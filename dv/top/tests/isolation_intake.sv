// Worst-case CAN intake against the isolation bound

localparam longint INTAKE_CYCLE = 125000;
localparam longint INTAKE_LEAD = 10000;
localparam int INTAKE_BABBLE_STREAM = 40;
localparam int INTAKE_PLACED_STREAM = 41;
localparam int INTAKE_LOAD_STREAM = 42;
localparam int INTAKE_BEATS = 17;
localparam int INTAKE_ROUND_CYCLES = 5;
localparam int INTAKE_FILLER_FRAMES = 270;

// Placed frames, each with the edge of its slot and the round that placed it
can_frame intake_sent[$];
longint   intake_edges[$];
int       intake_round_of[$];
int       intake_on_clock;
int       intake_off_clock;

function automatic bit [28:0] intake_id(int channel);
  return 29'h001 + 29'(channel);
endfunction

// Channel 3 babbles ID 0x010 on stream 40, policed to 0.2 bytes per microsecond with a burst of 200 bytes. IDs
// 0x001 to 0x006 of channels 0 to 5 go to stream 41 and to every other channel, so each is a largest frame of
// six copies, and their IDs win arbitration over the babbler where they are forwarded. The other frames of the
// conforming channels go to the load stream.
task automatic intake_rules();
  set_policer(1, 13107, 200);
  add_exact_rule(3, 1'b0, 29'h010, stream_action(INTAKE_BABBLE_STREAM, 6'b0, 1));
  for (int c = 0; c < CHANNELS; c++) begin
    bit [5:0] others = 6'b111111 & ~(6'b000001 << c);
    add_exact_rule(c, 1'b0, intake_id(c), stream_action(INTAKE_PLACED_STREAM, others));
    if (c != 3) set_channel_default(c, stream_action(INTAKE_LOAD_STREAM));
  end
endtask

// Babbler on channel 3 at 100 % load, periodic load on the other channels
task automatic intake_buses(real load_percent);
  for (int c = 0; c < CHANNELS; c++) begin
    u_can.bus[c].set_rates(1.0e6, 8.0e6);
    if (c == 3) void'(u_can.bus[c].add_babbler(29'h010, 1'b0, 1'b1, 15));
    else u_can.bus[c].add_periodic_load(load_percent, 29'h200 + 29'(16 * c), 6, 1'b0, 50);
    u_can.vif[c].rx_gap_percent = 0;
    u_can.bus[c].start();
  end
endtask

// Hand a largest frame to every channel in one call, so that all six last beats are taken at last_ns
task automatic intake_hand_six(longint last_ns, ref can_frame handed[$]);
  while (time_track.linear_ns < last_ns - 6 - 3 * (INTAKE_BEATS - 1)) @(negedge clk);
  for (int c = 0; c < CHANNELS; c++) begin
    u_can.vif[c].rx_gap_percent = 0;
    u_can.bus[c].controller.on_receive(make_can_frame(c, intake_id(c), 1'b0, 1'b1, 4'd15));
    handed.push_back(u_can.bus[c].controller.handed[$]);
  end
endtask

// Stage the 16 writes of one commit: harmless TABLE_ACCOUNT writes first, which hold allocations off while the
// buffer manager applies them, then CAN exact entries that no frame reaches, which CAN ingress answers in
// 10 clocks
task automatic intake_stage(string label, int account_writes);
  if (staged != 0) table_commit();
  for (int n = 0; n < STAGE_DEPTH; n++) begin
    int index;
    int table_id = (n < account_writes) ? TABLE_ACCOUNT : TABLE_CAN_EXACT;
    bit [127:0] entry = pause_entry(table_id, n, index);
    if (table_id == TABLE_CAN_EXACT && exact_used.exists(index)) begin
      error($sformatf("%s: staged write to exact entry %0d in use", label, index));
    end
    table_write(table_id, index, entry);
  end
endtask

// One round: six largest frames whose last beats come one clock before the edge of stream 41's slot (its
// container time less the packing lead). With a commit, its pause starts pause_lead clocks before those last
// beats, negative when it starts after them. Returns the pause and the clocks by which it led the last beats.
task automatic intake_round(string label, int round, longint edge_ns, bit with_commit, int pause_lead,
                            int account_writes, output int pause_clocks, output int lead_seen);
  longint last_ns = edge_ns - 3;
  longint frame_call = last_ns - 6 - 3 * (INTAKE_BEATS - 1);
  longint commit_call = last_ns - 3 * pause_lead - 12;
  can_frame handed[$];
  int waited = 0;
  pause_clocks = 0;
  lead_seen = 0;

  // Stage ahead, then start the commit and the frames in the planned order. The access phase of the COMMIT
  // write starts 9 ns after the call and the pause one clock later.
  if (with_commit) begin
    wait_until_ns(edge_ns - 20000);
    intake_stage(label, account_writes);
    latency_commit_done = 1'b0;
    if (commit_call <= frame_call) begin
      while (time_track.linear_ns < commit_call) @(negedge clk);
      fork
        latency_commit_run();
      join_none
      intake_hand_six(last_ns, handed);
    end else begin
      intake_hand_six(last_ns, handed);
      while (time_track.linear_ns < commit_call) @(negedge clk);
      fork
        latency_commit_run();
      join_none
    end
    wait (latency_commit_done);
  end else begin
    intake_hand_six(last_ns, handed);
  end

  // Wait for every last beat
  while (waited < 1000) begin
    bit all_taken = 1'b1;
    foreach (handed[c]) if (handed[c].handover_ns == 0) all_taken = 1'b0;
    if (all_taken) break;
    @(posedge clk);
    waited++;
  end

  foreach (handed[c]) begin
    longint seen_ns = time_track.extend(handed[c].handover_block_ns);
    if (handed[c].handover_ns == 0) begin
      error($sformatf("%s: round %0d, the frame of channel %0d was never taken", label, round, c));
      continue;
    end
    if (seen_ns >= edge_ns - 3 && seen_ns < edge_ns) intake_on_clock++;
    else intake_off_clock++;
    intake_sent.push_back(handed[c]);
    intake_edges.push_back(edge_ns);
    intake_round_of.push_back(round);
  end
  if (with_commit) begin
    longint pause_ns = time_track.extend(latency_commit_access_ns[$]) + 3;
    pause_clocks = latency_commit_pause;
    lead_seen = int'((last_ns - pause_ns) / 3);
  end
  $display("%s: round %0d, six last beats planned at %0d ns, %0d ns before the edge at %0d ns, %s", label, round,
           last_ns, edge_ns - last_ns, edge_ns,
           with_commit ? $sformatf("pause of %0d clocks from %0d clocks before them", pause_clocks, lead_seen)
                       : "no commit");
endtask

// Container time of the container on port A that carries a frame, or -1, read from the frames on the wire
function automatic longint intake_carried(can_frame frame);
  foreach (tx_frames[0][0][i]) begin
    kgw_tx_frame sent = tx_frames[0][0][i];
    ref_container seen = new();
    string problem;
    if (!seen.parse(sent.data) || !seen.parse_records(problem)) continue;
    foreach (seen.records[r]) begin
      if (seen.records[r].channel == frame.channel && seen.records[r].id == frame.id
          && seen.records[r].timestamp == frame.timestamp) return seen.container_time;
    end
  end
  return -1;
endfunction

// Latency from each placed frame's last beat to the container time that carries it, against one cycle plus the
// packing lead, with the worst per round
function automatic void intake_check(string label, string round_names[$], output longint worst, output int over);
  longint bound = INTAKE_CYCLE + INTAKE_LEAD;
  longint round_worst[int];
  worst = 0;
  over = 0;
  foreach (intake_sent[i]) begin
    longint handover_ns = time_track.extend(intake_sent[i].handover_block_ns);
    longint carried = intake_carried(intake_sent[i]);
    longint latency = carried - handover_ns;
    int round = intake_round_of[i];
    if (carried < 0) begin
      error($sformatf("%s: round %0d, %s of channel %0d, last beat at %0d ns, is in no container", label, round,
                      intake_sent[i].describe(), intake_sent[i].channel, handover_ns));
      over++;
      continue;
    end
    $display("%s: round %0d, channel %0d, last beat %0d ns before the edge, container %0d ns, latency %0d ns", label,
             round, intake_sent[i].channel, intake_edges[i] - handover_ns, carried, latency);
    if (!round_worst.exists(round) || latency > round_worst[round]) round_worst[round] = latency;
    if (latency > worst) worst = latency;
    if (latency > bound) begin
      over++;
      error($sformatf("%s: round %0d (%s), channel %0d latency %0d ns exceeds %0d ns", label, round,
                      round_names[round], intake_sent[i].channel, latency, bound));
    end
  end
  foreach (round_worst[r]) begin
    $display("%s: round %0d (%s), worst latency %0d ns against %0d ns", label, r, round_names[r], round_worst[r],
             bound);
  end
endfunction

// Cells of the pool and of channel 3's forward account, whose threshold is twice the free shared cells at an
// ALPHA_SHIFT of +1
task automatic intake_pool(string label, string when, output int held);
  bit [31:0] free_cells;
  bit [31:0] free_shared;
  bit [31:0] refused;
  bit [31:0] status;
  int reserved_usage;
  int shared_usage;
  int cells;
  reg_read(WINDOW_BUFFER, BUFFER_FREE_CELLS, free_cells);
  reg_read(WINDOW_BUFFER, BUFFER_FREE_SHARED, free_shared);
  reg_read(WINDOW_BUFFER, BUFFER_REFUSED, refused);
  read_account(258 + 3, reserved_usage, shared_usage, cells);
  reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_CHANNEL_STATUS_0 + 3, status);
  held = shared_usage;
  $display("%s: %s, %0d free cells, %0d free shared, channel 3 holds %0d queued and %0d backlog frames in %0d shared cells against a threshold of %0d, %0d refused",
           label, when, free_cells, int'(free_shared), status[5:0], status[23:16], shared_usage, 2 * int'(free_shared),
           refused);
endtask

// Numbers for the log
function automatic string intake_list(int values[$]);
  string text = "";
  foreach (values[i]) text = {text, (i > 0) ? ", " : "", $sformatf("%0d", values[i])};
  return text;
endfunction

// Drop counters of a conforming stream in the block, every one of which must stay 0
task automatic intake_no_drops(string label, int stream);
  for (int r = DROP_POLICED; r <= DROP_EXPIRED; r++) begin
    bit [31:0] value;
    read_counter(STAT_SET_STREAM, stream, r, value);
    if (value != 0) error($sformatf("%s: stream %0d counts %0d drops of reason %0d", label, stream, value, r));
  end
endtask

// Records for the load stream from every conforming channel, four frames each 25 us apart, the last 25 us before
// the edge of its slot
task automatic intake_feed_load(longint load_edge_ns);
  for (int k = 0; k < 4; k++) begin
    wait_until_ns(load_edge_ns - 100000 + 25000 * k);
    for (int c = 0; c < CHANNELS; c++) begin
      if (c == 3) continue;
      u_can.bus[c].controller.on_receive(make_can_frame(c, 29'h100 + 29'(c), 1'b0, 1'b0, 4'd8));
    end
  end
endtask

task automatic test_isolation_intake();
  ref_stream entry;
  ref_gate_entry entries[$];
  longint base;
  longint bound = INTAKE_CYCLE + INTAKE_LEAD;
  longint offsets[$] = '{5000, 64200, 65000};
  int streams[$] = '{INTAKE_BABBLE_STREAM, INTAKE_LOAD_STREAM, INTAKE_PLACED_STREAM};
  int conforming[$] = '{INTAKE_PLACED_STREAM, INTAKE_LOAD_STREAM};
  int kinds[$] = '{0, 2, 0, 2, 1, 1};
  string kind_names[3] = '{"no commit", "pause from 1 clock before the last beats",
                           "pause from 4 clocks after the last beats"};
  int kind_leads[3] = '{0, 1, -4};
  string round_names[$];
  int pauses[$];
  int held;
  longint worst;
  int over;
  longint run_end;
  $display("isolation_intake: the isolation setting with channel 3 babbling, six largest frames of six copies handed");
  $display("isolation_intake: over on all channels one clock before the slot edge of stream 41, a commit of 8 account");
  $display("isolation_intake: and 8 CAN ingress writes around them, the slot of stream 42 firing among their tail flits");
  $display("isolation_intake: and channel 3's forwards filling the cell pool close to their threshold");
  bring_up();
  watchdog_clocks = 3_500_000;
  host.idle_percent = 0;
  foreach (streams[i]) begin
    entry = make_stream(streams[i], 2'b01);
    set_stream(streams[i], entry);
  end
  intake_rules();

  // Forwards of ID 0x020 from channel 0 to channel 3, which the babbler keeps from the bus, hold cells
  add_exact_rule(0, 1'b0, 29'h020, stream_action(-1, 6'b001000));
  set_reservation(INTAKE_BABBLE_STREAM, 50);
  set_reservation(INTAKE_PLACED_STREAM, 250);
  set_reservation(INTAKE_LOAD_STREAM, 250);
  table_commit();
  reg_write(WINDOW_BUFFER, BUFFER_ALPHA_SHIFT, 32'h1);
  reg_write(WINDOW_CAN_EGRESS, CAN_EGRESS_BACKLOG_CAP_0 + 3, 32'd255);

  // Stream 40's window at 5 us, and one window from 64.2 us shared by streams 42 and 41, whose slot fires 800 ns
  // after stream 42's
  entries.push_back(gate(5000, 8'h7F));
  entries.push_back(gate(18000, 8'h80));
  entries.push_back(gate(41200, 8'h7F));
  entries.push_back(gate(30000, 8'h80));
  entries.push_back(gate(30800, 8'h7F));
  set_calendar(0, offsets, streams);
  set_schedule(0, entries, INTAKE_CYCLE, time_track.linear_ns + 100000, INTAKE_LEAD, 0, 0, base);
  intake_buses(20.0);
  latency_commit_watch = 1'b1;

  // Fill channel 3's backlog, one forward every 200 clocks, well inside the intake's rate
  for (int i = 0; i < INTAKE_FILLER_FRAMES; i++) begin
    u_can.bus[0].controller.on_receive(make_can_frame(0, 29'h020, 1'b0, 1'b1, 4'd15));
    wait_ns(600);
  end
  wait_until_ns(base + INTAKE_CYCLE);
  intake_pool("isolation_intake", "before the rounds", held);
  if (held < 3 * (INTAKE_FILLER_FRAMES - 10)) begin
    error($sformatf("isolation_intake: channel 3's forwards hold only %0d cells", held));
  end

  foreach (kinds[k]) begin
    longint cycle_start = base + (INTAKE_ROUND_CYCLES * k + 2) * INTAKE_CYCLE;
    int pause;
    int lead_seen;
    int kind = kinds[k];
    round_names.push_back(kind_names[kind]);
    intake_feed_load(cycle_start + offsets[1] - INTAKE_LEAD);
    intake_round("isolation_intake", k, cycle_start + offsets[2] - INTAKE_LEAD, kind != 0, kind_leads[kind], 8, pause,
                 lead_seen);
    pauses.push_back(pause);
    wait_ns(5000);
    intake_pool("isolation_intake", $sformatf("after round %0d", k), held);
  end

  // Stop the load and let the last containers leave
  run_end = time_track.linear_ns;
  for (int c = 0; c < CHANNELS; c++) if (c != 3) u_can.bus[c].nodes[1].stop_ns = $realtime;
  wait_until_ns(run_end + 3 * INTAKE_CYCLE);
  sb.check_slots_until(run_end + 2 * INTAKE_CYCLE);
  check_nothing_left(conforming, INTAKE_CYCLE + INTAKE_LEAD + sb.intake_max_ns);

  intake_check("isolation_intake", round_names, worst, over);
  $display("isolation_intake: %0d frames placed, %0d of them in the last clock before the edge, %0d rounds, pauses of %s clocks",
           intake_sent.size(), intake_on_clock, kinds.size(), intake_list(pauses));
  $display("isolation_intake: worst latency of the placed frames %0d ns, bound %0d ns, %0d over it", worst, bound, over);
  $display("isolation_intake: stream 42 worst latency %0d ns to the container time, bound %0d ns",
           sb.container_latency_max_ns[INTAKE_LOAD_STREAM], bound);
  if (sb.container_latency_max_ns[INTAKE_LOAD_STREAM] > bound) begin
    error($sformatf("isolation_intake: stream 42 latency %0d ns exceeds %0d ns",
                    sb.container_latency_max_ns[INTAKE_LOAD_STREAM], bound));
  end
  if (intake_on_clock == 0) error("isolation_intake: no placed frame ended in the last clock before its edge");
  foreach (conforming[i]) begin
    intake_no_drops("isolation_intake", conforming[i]);
  end
  if (sb.counters.channel_count(3, DROP_POLICED) == 0) error("isolation_intake: the babbler was never policed");
  $display("isolation_intake: channel 3 load %0.1f%%, %0d slots missed", u_can.bus[3].load_percent(), sb.slots_missed);
  check_counters(streams);
endtask
