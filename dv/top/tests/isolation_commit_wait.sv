// Commit pause on top of the intake's round-robin wait

task automatic test_isolation_commit_wait();
  ref_stream entry;
  longint base;
  longint bound = INTAKE_CYCLE + INTAKE_LEAD;
  longint offsets[$] = '{5000, 65000, 105000};
  int streams[$] = '{INTAKE_BABBLE_STREAM, INTAKE_PLACED_STREAM, INTAKE_LOAD_STREAM};
  int conforming[$] = '{INTAKE_PLACED_STREAM, INTAKE_LOAD_STREAM};

  // Clocks by which the pause starts before the six last beats, negative when it starts after them. The first
  // round has no commit and shows the round-robin wait alone. Pauses that start later come first, because a
  // frame that misses its slot leaves the model's round-robin state behind the block's for the rounds after it.
  int pause_leads[$] = '{0, -8, -4, -2, -1, 0, 1, 2, 4, 16};
  string round_names[$];
  int pauses[$];
  int leads_seen[$];
  longint worst;
  int over;
  longint run_end;
  $display("isolation_commit_wait: the isolation setting with channel 3 babbling, six largest frames of six copies");
  $display("isolation_commit_wait: handed over on all channels one clock before the slot edge of stream 41, and a");
  $display("isolation_commit_wait: commit of 16 CAN ingress writes whose pause starts 16 clocks before to 8 clocks after");
  $display("isolation_commit_wait: their last beats, one round without a commit first");
  bring_up();
  watchdog_clocks = 3_000_000;
  host.idle_percent = 0;
  foreach (streams[i]) begin
    entry = make_stream(streams[i], 2'b01);
    set_stream(streams[i], entry);
  end
  intake_rules();
  table_commit();
  start_port(0, INTAKE_CYCLE, INTAKE_LEAD, offsets, streams, 18000, time_track.linear_ns + 100000, base);
  intake_buses(20.0);
  latency_commit_watch = 1'b1;

  foreach (pause_leads[k]) begin
    longint cycle_start = base + (INTAKE_ROUND_CYCLES * k + 1) * INTAKE_CYCLE;
    int pause;
    int lead_seen;
    bit with_commit = (k > 0);
    intake_round("isolation_commit_wait", k, cycle_start + offsets[1] - INTAKE_LEAD, with_commit, pause_leads[k], 0,
                 pause, lead_seen);
    round_names.push_back(with_commit ? $sformatf("pause of %0d clocks from %0d clocks before the last beats", pause,
                                                  lead_seen)
                                      : "no commit");
    pauses.push_back(pause);
    leads_seen.push_back(lead_seen);
  end
  if (latency_commit_access_ns.size() != pause_leads.size() - 1) begin
    error($sformatf("isolation_commit_wait: %0d COMMIT writes seen, %0d issued", latency_commit_access_ns.size(),
                    pause_leads.size() - 1));
  end

  // Stop the load and let the last containers leave
  run_end = time_track.linear_ns;
  for (int c = 0; c < CHANNELS; c++) if (c != 3) u_can.bus[c].nodes[1].stop_ns = $realtime;
  wait_until_ns(run_end + 3 * INTAKE_CYCLE);
  sb.check_slots_until(run_end + 2 * INTAKE_CYCLE);
  check_nothing_left(conforming, INTAKE_CYCLE + INTAKE_LEAD + sb.intake_max_ns);

  intake_check("isolation_commit_wait", round_names, worst, over);
  $display("isolation_commit_wait: %0d frames placed, %0d of them in the last clock before the edge, %0d rounds",
           intake_sent.size(), intake_on_clock, pause_leads.size());
  $display("isolation_commit_wait: pauses of %s clocks, starting %s clocks before the last beats", intake_list(pauses),
           intake_list(leads_seen));
  $display("isolation_commit_wait: worst latency of the placed frames %0d ns, bound %0d ns, %0d over it", worst, bound,
           over);
  if (intake_on_clock == 0) error("isolation_commit_wait: no placed frame ended in the last clock before its edge");
  foreach (conforming[i]) begin
    intake_no_drops("isolation_commit_wait", conforming[i]);
  end
  if (sb.counters.channel_count(3, DROP_POLICED) == 0) error("isolation_commit_wait: the babbler was never policed");
  $display("isolation_commit_wait: channel 3 load %0.1f%%, %0d slots missed", u_can.bus[3].load_percent(),
           sb.slots_missed);
  check_counters(streams);
endtask
