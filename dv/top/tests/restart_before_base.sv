// Restarts to a time before the operating base time

// Port A list of 125 us, class 6 and 7 windows held, the other classes released after them
function automatic void restart_list(ref ref_gate_entry entries[$]);
  entries.push_back(gate(30000, 8'h3F));
  entries.push_back(gate(20000, 8'hC0, GATE_SET_AND_HOLD));
  entries.push_back(gate(40000, 8'h3F, GATE_SET_AND_RELEASE));
  entries.push_back(gate(20000, 8'hC0, GATE_SET_AND_HOLD));
  entries.push_back(gate(15000, 8'hFF, GATE_SET_AND_RELEASE));
endfunction

// A time relative to the base time B, for the log
function automatic string from_base(longint time_ns, longint base);
  return (time_ns < base) ? $sformatf("B - %0d ns", base - time_ns) : $sformatf("B + %0d ns", time_ns - base);
endfunction

// Level of hold_request seen in a clock
function automatic bit hold_seen_at(int port, longint clock);
  bit level = 1'b0;
  foreach (hold_clock[port][i]) begin
    if (hold_clock[port][i] > clock) break;
    level = hold_level[port][i];
  end
  return level;
endfunction

// Level that the latest hold event due at a time sets in the model
function automatic bit hold_model_at(int port, longint time_ns);
  longint times[$];
  bit levels[$];
  bit level = 1'b0;
  hold_event_list(port, time_ns + 1, times, levels);
  foreach (times[i]) if (times[i] <= time_ns) level = levels[i];
  return level;
endfunction

// Every preemptable frame of a class offered after a clock must start in an open window of its class and end
// before the window closes
function automatic void check_class_windows(int tc, longint after_clock, longint base, ref int checked,
                                            ref int before_base, ref longint tightest);
  foreach (tx_frames[0][1][i]) begin
    kgw_tx_frame frame = tx_frames[0][1][i];
    longint open_ns;
    longint close_ns;
    longint end_ns = frame.offer_ns + wire_ns(frame.data.size(), sb.byte_time);
    if (frame.offer_clock <= after_clock || frame.data.size() < 15 || (frame.data[14] >> 5) != tc) continue;
    checked++;
    if (frame.offer_ns < base) before_base++;
    if (!sb.window_at(0, tc, frame.offer_ns, open_ns, close_ns)) begin
      error($sformatf("class %0d frame of %0d bytes offered at %s while its gate is closed", tc,
                      frame.data.size(), from_base(frame.offer_ns, base)));
    end else if (end_ns > close_ns) begin
      error($sformatf("class %0d frame of %0d bytes offered at %s ends at %s, past the close at %s", tc,
                      frame.data.size(), from_base(frame.offer_ns, base), from_base(end_ns, base),
                      from_base(close_ns, base)));
    end else if (close_ns - end_ns < tightest) begin
      tightest = close_ns - end_ns;
    end
  end
endfunction

task automatic test_restart_before_base();
  ref_gate_entry entries[$];
  ref_stream entry;
  longint offsets[$] = '{30500, 91000};
  int streams[$] = '{60, 60};
  int host_classes[$] = '{1};
  longint cycle = 125000;
  longint lead = 10000;
  longint base;
  longint old_ns;
  longint new_ns;
  longint step_clock;
  int mismatches;
  int checked = 0;
  int before_base = 0;
  longint tightest = 64'h7FFF_FFFF_FFFF_FFFF;
  int early = 0;
  $display("restart_before_base: restarts of port A's list to 230 us and 110 us before its base time");
  bring_up();
  bulk_host_resync();
  watchdog_clocks = 4_000_000;
  restart_list(entries);
  entry = make_stream(60, 2'b01);
  set_stream(60, entry);
  table_commit();
  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
  join_none

  // Start late enough that the step back to B - 230 us and its cycle -1 stay at positive times
  wait_until_ns(500000);
  sched_start(0, entries, cycle, lead, 2000, 500, offsets, streams, base);
  $display("restart_before_base: base B = %0d ns, class 7 slots at 30.5 us and 91 us", base);

  // Case b: step of -300 us at B + 70 us, after which both slots of cycle -1 must leave in their own windows
  step_time(base + 70000, -300000, old_ns, new_ns);
  step_clock = time_track.step_clock;
  $display("restart_before_base: case b, stepped to %s, hold %0d before the step", from_base(new_ns, base),
           hold_seen_at(0, step_clock - 1));
  wait_until_ns(base + 60000);
  foreach (tx_frames[0][0][i]) begin
    kgw_tx_frame frame = tx_frames[0][0][i];
    ref_container seen = new();
    longint open_ns;
    longint close_ns;
    if (frame.offer_clock <= step_clock || !seen.parse(frame.data)) continue;
    if (seen.container_time < base) early++;
    $display("restart_before_base: case b, container of time %s offered at %s", from_base(seen.container_time, base),
             from_base(frame.offer_ns, base));
    if (!sb.window_at(0, 7, seen.container_time, open_ns, close_ns)) begin
      error($sformatf("restart_before_base: container time %s lies outside every class 7 window",
                      from_base(seen.container_time, base)));
    end else if (frame.offer_ns < open_ns || frame.offer_ns >= close_ns) begin
      error($sformatf("restart_before_base: container of time %s offered at %s, outside its window %s to %s",
                      from_base(seen.container_time, base), from_base(frame.offer_ns, base), from_base(open_ns, base),
                      from_base(close_ns, base)));
    end
  end
  if (early != 2) error($sformatf("restart_before_base: %0d containers with times in cycle -1, expected 2", early));
  hold_flush(0);
  mismatches = hold_mismatches[0];
  $display("restart_before_base: case b, %0d containers of cycle -1 seen by B + 60 us, hold compared in %0d clocks, %0d differ from the model",
           early, hold_compared[0], mismatches);

  // Case a: step of -200 us at B + 90 us of the same cycle, class 1 frames of 60 to 300 bytes queued after it
  step_time(base + 90000, -200000, old_ns, new_ns);
  step_clock = time_track.step_clock;
  $display("restart_before_base: case a, stepped to %s, hold %0d before the step", from_base(new_ns, base),
           hold_seen_at(0, step_clock - 1));
  fork
    host_bulk(0, host_classes, 60, 300, base + cycle, 2);
  join_none
  wait_until_ns(base + cycle + 30000);
  drain_bulk(0);
  void'(compare_bulk(0));
  check_class_windows(1, step_clock, base, checked, before_base, tightest);
  hold_flush(0);
  $display("restart_before_base: case a, %0d class 1 frames checked, %0d offered before B, tightest end %0d ns before its close",
           checked, before_base, tightest);
  $display("restart_before_base: case a, hold differs from the model in %0d more clocks", hold_mismatches[0] - mismatches);
  if (before_base == 0) error("restart_before_base: case a, no class 1 frame left before the base time");
  sb.check_slots_until(base + cycle);
  check_counters(streams);
endtask
