// Latency bound with commits

bit        latency_commit_watch;
bit        latency_commit_in_access;
bit [31:0] latency_commit_access_ns[$];
bit        latency_commit_done;
int        latency_commit_pause;

// Record the time of the first access clock of every write to COMMIT
always @(posedge clk) begin
  bit access;
  access = apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pwrite === 1'b1 && apb_paddr == GLOBAL_COMMIT;
  if (latency_commit_watch && access && !latency_commit_in_access) latency_commit_access_ns.push_back(time_ns);
  latency_commit_in_access = access;
end

// Stage 16 writes to CAN ingress, whose 10-clock answers give the longest pause: 15 exact entries that no
// frame of the test reaches, written invalid, and stream 1's own rule written again unchanged
task automatic latency_commit_stage(int rule_index);
  for (int n = 0; n < STAGE_DEPTH - 1; n++) begin
    int index;
    bit [127:0] entry = pause_entry(TABLE_CAN_EXACT, n, index);
    if (exact_used.exists(index)) error($sformatf("latency_commit: staged write to exact entry %0d in use", index));
    table_write(TABLE_CAN_EXACT, index, entry);
  end
  table_write(TABLE_CAN_EXACT, rule_index, rule_entry(0, 1'b0, 29'h100, 1'b1, stream_action(1)));
endtask

task automatic latency_commit_run();
  bit [31:0] value;
  table_commit();
  host.read_ok(GLOBAL_COMMIT_PAUSE, value);
  latency_commit_pause = int'(value);
  latency_commit_done = 1'b1;
endtask

task automatic test_latency_commit();
  ref_stream entry;
  longint base;
  longint lead = 10000;
  longint cycle = 125000;
  longint bound = cycle + lead;
  longint offsets[$] = '{30000, 90000};
  int streams[$] = '{1, 40};

  // Per cycle, clocks from the last beat of the largest frame back to the edge, and clocks from the first
  // clock of the commit pause to that last beat (negative when the pause starts after it). The slot fires
  // about 508 clocks after such a last beat, so the last two pauses start 2 and 88 clocks before the firing
  // and hold the slot instead of the frame.
  int before_clocks[$] = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 50, 100, 200, 1, 1};
  int pause_lead_clocks[$] = '{-3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 8, 16, 32, 2, 2, 2, -506, -420};
  int beats = 17;
  int rule_index;
  can_node babbler;
  can_frame sent[$];
  longint edges[$];
  int ends[$];
  int pauses[$];
  int leads_seen[$];
  longint worst = 0;
  longint worst_with_commit = 0;
  int worst_index = -1;
  int over = 0;
  $display("latency_commit: the latency_bound setting with channel 3 babbling, and in each cycle a commit of 16");
  $display("latency_commit: staged CAN ingress writes whose pause starts around the last beat of a largest frame");
  $display("latency_commit: handed over 1 to 200 clocks before the slot's container time less the packing lead,");
  $display("latency_commit: and in two cycles a pause that starts before the slot fires");
  bring_up();
  watchdog_clocks = 3_000_000;
  host.idle_percent = 0;
  entry = make_stream(1, 2'b01);
  set_stream(1, entry);
  entry = make_stream(40, 2'b01);
  set_stream(40, entry);
  add_exact_rule(0, 1'b0, 29'h100, stream_action(1));
  rule_index = can_exact_index(0, 0, 1'b0, 29'h100);
  if (!exact_used.exists(rule_index)) error("latency_commit: stream 1's rule is not in way 0");

  // The babbler's stream is policed to 0.2 bytes per microsecond with a burst of 200 bytes
  set_policer(1, 13107, 200);
  add_exact_rule(3, 1'b0, 29'h010, stream_action(40, 6'b0, 1));
  table_commit();
  start_port(0, cycle, lead, offsets, streams, 20000, time_track.linear_ns + 100000, base);
  u_can.bus[3].set_rates(1.0e6, 5.0e6);
  babbler = u_can.bus[3].add_babbler(29'h010, 1'b0, 1'b1, 15);
  u_can.bus[3].start();
  latency_commit_watch = 1'b1;

  foreach (before_clocks[k]) begin
    longint edge_ns = base + (k + 1) * cycle + offsets[0] - lead;
    longint last_ns = edge_ns - 3 * before_clocks[k];
    longint frame_call = last_ns - 6 - 3 * (beats - 1);
    longint commit_call = last_ns - 3 * pause_lead_clocks[k] - 12;
    can_frame handed;
    can_frame frame;
    longint pause_ns;

    // Early frame without a commit
    hand_over_at(make_can_frame(0, 29'h100, 1'b0, 1'b0, 4'd8), edge_ns - 40000, handed);
    sent.push_back(handed);
    edges.push_back(edge_ns);
    ends.push_back(0);
    pauses.push_back(0);
    leads_seen.push_back(0);

    // Stage well ahead, then start the commit and the largest frame in the planned order. The access phase
    // of the COMMIT write starts 9 ns after the call and the pause one clock later.
    wait_until_ns(edge_ns - 20000);
    latency_commit_stage(rule_index);
    latency_commit_done = 1'b0;
    frame = make_can_frame(0, 29'h100, 1'b0, 1'b1, 4'd15);
    if (commit_call <= frame_call) begin
      while (time_track.linear_ns < commit_call) @(negedge clk);
      fork
        latency_commit_run();
      join_none
      hand_over_at(frame, last_ns, handed);
    end else begin
      hand_over_at(frame, last_ns, handed);
      while (time_track.linear_ns < commit_call) @(negedge clk);
      fork
        latency_commit_run();
      join_none
    end
    wait (latency_commit_done);
    repeat (2) @(posedge clk);

    // Clocks by which the pause started before the last beat, and by which it ended after it
    sent.push_back(handed);
    edges.push_back(edge_ns);
    pause_ns = time_track.extend(latency_commit_access_ns[$]) + 3;
    leads_seen.push_back(int'((time_track.extend(handed.handover_block_ns) - pause_ns) / 3));
    pauses.push_back(latency_commit_pause);
    ends.push_back(latency_commit_pause - leads_seen[$]);
    $display("latency_commit: cycle %0d, last beat %0d ns before the edge at %0d ns, pause of %0d clocks from %0d clocks before it",
             k + 1, edge_ns - time_track.extend(handed.handover_block_ns), edge_ns, pauses[$], leads_seen[$]);
  end
  if (latency_commit_access_ns.size() != before_clocks.size()) begin
    error($sformatf("latency_commit: %0d COMMIT writes seen, %0d issued", latency_commit_access_ns.size(),
                    before_clocks.size()));
  end
  babbler.stop_ns = $realtime;
  wait_until_ns(base + (before_clocks.size() + 3) * cycle);
  sb.check_slots_until(base + (before_clocks.size() + 2) * cycle);

  // Latency from each last beat to the container time of the container that carries it
  foreach (sent[i]) begin
    longint handover_ns = time_track.extend(sent[i].handover_block_ns);
    longint carried = carried_at(1, sent[i]);
    longint latency = carried - handover_ns;
    if (carried < 0) begin
      error($sformatf("latency_commit: frame %0d, last beat at %0d ns, is in no container", i, handover_ns));
      continue;
    end
    $display("latency_commit: frame %0d, last beat %0d ns before the edge, pause %0d clocks from %0d before it to %0d after it, container %0d ns, latency %0d ns",
             i, edges[i] - handover_ns, pauses[i], leads_seen[i], ends[i], carried, latency);
    if (latency > worst) begin
      worst = latency;
      worst_index = i;
    end
    if (pauses[i] > 0 && latency > worst_with_commit) worst_with_commit = latency;
    if (latency > bound) begin
      over++;
      error($sformatf("latency_commit: frame %0d latency %0d ns exceeds %0d ns", i, latency, bound));
    end
  end
  $display("latency_commit: %0d frames, worst latency %0d ns (frame %0d), %0d ns among the frames with a commit,",
           sent.size(), worst, worst_index, worst_with_commit);
  $display("latency_commit: bound %0d ns, %0d over it", bound, over);
  for (int r = DROP_NO_RULE; r <= DROP_EXPIRED; r++) begin
    if (sb.counters.stream_count(1, r) != 0) error($sformatf("latency_commit: stream 1 dropped frames (reason %0d)", r));
  end
  if (sb.counters.channel_count(3, DROP_POLICED) == 0) error("latency_commit: the babbler was never policed");
  $display("latency_commit: channel 3 load %0.1f%%", u_can.bus[3].load_percent());
  check_counters(streams);
endtask
