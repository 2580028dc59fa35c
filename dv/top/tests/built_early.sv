// Containers built while an earlier window of their class is open

task automatic test_built_early();
  ref_stream entry;
  ref_gate_entry entries[$];
  longint base;
  longint cycle = 125000;
  longint lead = 10000;
  longint offsets[$] = '{60000};
  int streams[$] = '{3};
  int cycles = 4;
  $display("built_early: class 7 of port A open from 40 to 55 us and from 60 to 80 us of each 125 us cycle, and a");
  $display("built_early: slot at 60 us with a lead of %0d ns, so that each container is built while the first is open",
           lead);
  bring_up();

  entry = make_stream(3, 2'b01);
  set_stream(3, entry);
  add_exact_rule(0, 1'b0, 29'h030, stream_action(3));
  table_commit();

  // Set the two windows of class 7 and the slot in the second
  entries.push_back(gate(40000, 8'h7F));
  entries.push_back(gate(15000, 8'h80));
  entries.push_back(gate(5000, 8'h7F));
  entries.push_back(gate(20000, 8'h80));
  entries.push_back(gate(cycle - 80000, 8'h7F));
  set_calendar(0, offsets, streams);
  set_schedule(0, entries, cycle, time_track.linear_ns + 100000, lead, 0, 0, base);

  u_can.bus[0].add_periodic(29'h030, 1'b0, 1'b0, 1'b0, 8, 40000.0, 0.0);
  u_can.bus[0].start();
  wait_until_ns(base + cycles * cycle);
  sb.check_slots_until(base + (cycles - 1) * cycle);

  // Check every container waited for its container time
  $display("built_early: %0d offers checked, %0d built in the earlier window and sent at their container time, %0d sent before it",
           sb.offers_checked, sb.review_built_in_earlier_window, sb.offers_before_container_time);
  if (sb.offers_checked < cycles - 2) error($sformatf("built_early: only %0d offers checked", sb.offers_checked));
  if (sb.offers_before_container_time != 0) begin
    error($sformatf("built_early: %0d containers offered before their container time", sb.offers_before_container_time));
  end
  if (sb.review_built_in_earlier_window < cycles - 2) begin
    error($sformatf("built_early: %0d containers built in the earlier window were offered, expected at least %0d",
                    sb.review_built_in_earlier_window, cycles - 2));
  end
endtask
