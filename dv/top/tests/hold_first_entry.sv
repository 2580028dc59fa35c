// Hold of a held entry 0 in the first schedule after reset

task automatic test_hold_first_entry();
  ref_gate_entry entries[$];
  int host_classes[$] = '{1};
  longint cycle = 125000;
  longint lead = 10000;
  longint base;
  int compared;
  $display("hold_first_entry: first change after reset with entry 0 set-and-hold and a second held entry");
  bring_up();
  bulk_host_resync();
  watchdog_clocks = 2_000_000;
  entries.push_back(gate(10000, 8'h80, GATE_SET_AND_HOLD));
  entries.push_back(gate(5000, 8'h7F));
  entries.push_back(gate(10000, 8'h80, GATE_SET_AND_HOLD));
  entries.push_back(gate(100000, 8'h7F, GATE_SET_AND_RELEASE));
  fork
    watch_hold(0, 64'h7FFF_FFFF_FFFF_0000);
  join_none
  arm_schedule(0, entries, cycle, time_track.linear_ns + 60000, lead, 1000, 200, base);
  fork
    host_bulk(0, host_classes, 60, 300, base + 2 * cycle, 2);
  join_none
  for (int n = 0; n < 2; n++) begin
    wait_until_ns(base + (n + 1) * cycle);
    $display("hold_first_entry: cycle %0d done, %0d hold changes seen, %0d preemptable frames", n,
             hold_clock[0].size(), tx_frames[0][1].size());
  end
  wait_until_ns(base + 2 * cycle + 5000);
  hold_flush(0);
  drain_bulk(0);
  compared = compare_bulk(0);
  check_hold(0, base - cycle, base + 2 * cycle);
  $display("hold_first_entry: hold compared in %0d clocks, %0d differ from the model, %0d class 1 frames compared",
           hold_compared[0], hold_mismatches[0], compared);
  if (compared == 0) error("hold_first_entry: no class 1 frame left");
endtask
