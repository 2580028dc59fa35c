// CAN-to-container latency against one cycle plus the packing lead

task automatic test_latency_bound();
  ref_stream entry;
  longint base;
  longint lead = 10000;
  longint cycle = 125000;
  longint bound = cycle + lead;
  longint offsets[$] = '{30000};
  int streams[$] = '{1};
  int before_clocks[$] = '{20, 1, 2, 3, 5, 10, 20, 33, 67, 100, 150, 200, 20};
  can_frame sent[$];
  longint fire_of[$];
  longint carried_at[$];
  longint worst = 0;
  int worst_index = -1;
  int over = 0;
  $display("latency_bound: one stream with one slot per 125 us cycle and a 10 us packing lead; in each cycle one CAN");
  $display("latency_bound: frame without data ends 40 us before the slot fires and one ends 1 to 200 clocks before it");
  bring_up();
  watchdog_clocks = 1_500_000;
  entry = make_stream(1, 2'b01);
  set_stream(1, entry);
  add_exact_rule(0, 1'b0, 29'h100, stream_action(1));
  table_commit();
  start_port(0, cycle, lead, offsets, streams, 20000, time_track.linear_ns + 100000, base);

  // Beats go out without gaps, so that the test sets each last beat's clock
  u_can.vif[0].rx_gap_percent = 0;

  foreach (before_clocks[k]) begin
    longint fire_ns = base + (k + 1) * cycle + offsets[0] - lead;
    longint targets[2] = '{fire_ns - 40_000, fire_ns - 3 * before_clocks[k]};
    foreach (targets[t]) begin
      // The controller drives the beat at the second edge after the call, 6 ns on
      while (time_track.linear_ns < targets[t] - 6) @(negedge clk);
      u_can.bus[0].controller.on_receive(make_can_frame(0, 29'h100, 1'b0, 1'b0, 4'd0));
      sent.push_back(u_can.bus[0].controller.handed[$]);
      fire_of.push_back(fire_ns);
      carried_at.push_back(-1);
    end
    repeat (10) @(posedge clk);
    $display("latency_bound: cycle %0d, last beat %0d ns before the slot fires at %0d ns", k + 1,
             fire_ns - time_track.extend(sent[$].handover_block_ns), fire_ns);
  end
  wait_until_ns(base + (before_clocks.size() + 3) * cycle);
  sb.check_slots_until(base + (before_clocks.size() + 2) * cycle);

  // Container time of the container that carries each frame
  foreach (sb.slots[key]) begin
    kgw_slot_record slot = sb.slots[key];
    if (slot.stream != 1 || !slot.seen[0]) continue;
    foreach (slot.selection.taken[r]) begin
      foreach (sent[i]) begin
        if (sent[i].timestamp == slot.selection.taken[r].timestamp) carried_at[i] = slot.container_time;
      end
    end
  end

  // Latency from each last beat to its container time
  foreach (sent[i]) begin
    longint handover_ns = time_track.extend(sent[i].handover_block_ns);
    longint latency = carried_at[i] - handover_ns;
    if (carried_at[i] < 0) begin
      error($sformatf("latency_bound: frame %0d, last beat at %0d ns, is in no container", i, handover_ns));
      continue;
    end
    $display("latency_bound: frame %0d, last beat %0d ns before the firing at %0d ns, container time %0d ns, latency %0d ns",
             i, fire_of[i] - handover_ns, fire_of[i], carried_at[i], latency);
    if (latency > worst) begin
      worst = latency;
      worst_index = i;
    end
    if (latency > bound) begin
      over++;
      error($sformatf("latency_bound: frame %0d latency %0d ns exceeds %0d ns", i, latency, bound));
    end
  end
  $display("latency_bound: %0d frames, worst latency %0d ns (frame %0d), bound %0d ns, %0d over it", sent.size(), worst,
           worst_index, bound, over);
  $display("latency_bound: scoreboard worst from last beat to container offer %0d ns", sb.latency_max_ns[1]);
  check_counters(streams);
endtask
