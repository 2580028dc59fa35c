// A ninth launch time behind a full queue

task automatic test_can_ninth_launch();
  int channel = 3;
  int stream = 91;
  int streams[$] = '{91};
  int late_count = 9;
  bit [28:0] ids[$];
  bit [28:0] late_ids[$];
  ref_frame records[$];
  ref_container container;
  longint first_launch;
  longint worst_clocks;
  int at_launch;
  int on_time = 0;
  $display("can_ninth_launch: channel 3 takes 32 frames without data for launch L0 = T + 60 us, which fill its queue,");
  $display("can_ninth_launch: then nine one-frame containers for L0 + 5 us to L0 + 45 us, which wait in the backlog");
  $display("can_ninth_launch: with nine launch times; the controller answers done within 2 to 30 clocks");
  rx_bring_up(2.0e9, 2.0e9);
  rx_stream(stream, 6'(1 << channel), 0);
  table_commit();
  idle_calibrate();
  idle_ids_of_other_hashes(16'h0, 'h020, late_count, late_ids);
  if (late_ids.size() != late_count) error("can_ninth_launch: too few IDs of distinct hashes");

  // Fill the queue
  first_launch = rx_linear + 60_000;
  repeat (32) records.push_back(idle_random_record());
  container = rx_container(stream, 16'd1, first_launch, records);
  rx_send(0, container.bytes);
  idle_wait_unpacked("can_ninth_launch", stream, 32);

  // Send the nine later frames, one launch time each
  foreach (late_ids[k]) idle_send_one(stream, 16'(2 + k), first_launch + 5_000 * (k + 1), late_ids[k]);
  idle_wait_unpacked("can_ninth_launch", stream, 32 + late_count);
  wait_ns(2000);
  idle_show_channel("can_ninth_launch", channel, "before L0");
  if (rx_linear > first_launch - 5_000) error("can_ninth_launch: the frames arrived too late for the case");

  // Let every launch pass and every frame leave
  wait_until_ns(first_launch + 60_000);
  rx_drain(3_000_000);
  void'(idle_check("can_ninth_launch", channel, worst_clocks, at_launch));

  // Each of the nine within one clock of its own launch
  foreach (rx.unpacked[stream][i]) begin
    kgw_rx_pkg::rx_tx_entry entry = rx.unpacked[stream][i];
    longint due;
    if (i < 32) continue;
    due = idle_due_clock(entry);
    if (entry.offer_clock < 0) begin
      error($sformatf("can_ninth_launch: %s launching at L0 + %0d us was never offered", entry.describe(), 5 * (i - 31)));
    end else if (entry.offer_clock > due) begin
      error($sformatf("can_ninth_launch: %s offered %0d clocks after its launch clock", entry.describe(),
                      entry.offer_clock - due));
    end else begin
      on_time++;
    end
  end
  $display("can_ninth_launch: %0d of the %0d later frames offered within one clock of their launch", on_time, late_count);
  idle_check_delivery("can_ninth_launch", channel, 32 + late_count);
  rx_acceptance("can_ninth_launch");
  rx_wrap_up(streams, 1_000_000);
endtask
