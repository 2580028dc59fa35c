// Forwarding beside a blocked channel

task automatic test_babble_forward();
  int free_channels[$] = '{0, 2, 3, 4, 5};
  int none[$];
  can_node babbler;
  longint run_ns = 800_000;
  bit [31:0] value;
  $display("babble_forward: channel 2 forwards 0x100-0x10F to channel 1 and 0x200-0x20F to channel 3");
  $display("babble_forward: a node on channel 1 babbles ID 0 at 100%% load for the whole run");
  bring_up();
  watchdog_clocks = 1_500_000;
  start_forward_checks();

  add_masked_rule(0, 2, 1'b0, 29'h100, {3'b111, 1'b1, 29'h7F0}, stream_action(-1, 6'b000010));
  add_masked_rule(1, 2, 1'b0, 29'h200, {3'b111, 1'b1, 29'h7F0}, stream_action(-1, 6'b001000));
  table_commit();

  // A backlog limit of 4 behind the queue of 32 is passed within the run
  set_backlog_cap(1, 4);

  // Channel 2 runs faster, so that 0x100 every 20 us keeps it below about 80% load
  for (int c = 0; c < CHANNELS; c++) u_can.bus[c].set_rates(1.0e6, 5.0e6);
  u_can.bus[2].set_rates(4.0e6, 8.0e6);
  babbler = u_can.bus[1].add_babbler(29'h000, 1'b0, 1'b1, 8);
  void'(u_can.bus[2].add_periodic(29'h100, 1'b0, 1'b1, 1'b1, 1, 20000.0, 2000.0));
  void'(u_can.bus[2].add_periodic(29'h200, 1'b0, 1'b1, 1'b1, 2, 120000.0, 6000.0));
  void'(u_can.bus[2].add_periodic(29'h201, 1'b0, 1'b0, 1'b0, 0, 300000.0, 9000.0));
  void'(u_can.bus[3].add_periodic(29'h050, 1'b0, 1'b0, 1'b0, 8, 800000.0, 3000.0));
  u_can.bus[1].start();
  u_can.bus[2].start();
  u_can.bus[3].start();

  // Run the full 800 us, so that 0x100 is handed over 40 times and the 36 frames channel 1 can hold are passed
  for (longint t = 200_000; t <= run_ns; t += 200_000) begin
    wait_ns(200_000);
    $display("babble_forward: %0d us, channel 1 load %0.1f%%, %0d sent on channel 3, %0d held and %0d dropped for channel 1",
             t / 1000, u_can.bus[1].load_percent(), egress_model.delivered[3], egress_model.held_count(1),
             egress_model.dropped[1]);
  end

  // Stop the sources but keep the babble, and let channel 3 drain
  for (int i = 0; i < u_can.bus[2].nodes.size(); i++) begin
    if (u_can.bus[2].nodes[i] != u_can.bus[2].controller) u_can.bus[2].nodes[i].stop_ns = $realtime;
  end
  u_can.bus[3].nodes[1].stop_ns = $realtime;
  wait_ns(200_000);
  $display("babble_forward: channel 1 load %0.1f%% at the end", u_can.bus[1].load_percent());

  check_forwards_sent(free_channels);
  check_held(1);
  check_held(3);
  check_forward_counters();
  check_counters(none);
  if (egress_model.delivered[3] < 5) error($sformatf("babble_forward: only %0d frames sent on channel 3", egress_model.delivered[3]));
  if (egress_model.dropped[1] == 0) error("babble_forward: no frame for channel 1 passed the backlog limit");
  if (egress_model.delivered[1] != 0) error($sformatf("babble_forward: %0d frames sent on channel 1 past the babbler", egress_model.delivered[1]));
  if (u_can.bus[1].load_percent() < 99.0) error($sformatf("babble_forward: channel 1 load only %0.1f%%", u_can.bus[1].load_percent()));
  read_counter(STAT_SET_CHANNEL, 1, DROP_TX_QUEUE_FULL, value);
  $display("babble_forward: channel 1 counted %0d queue-full drops, model %0d", value, egress_model.dropped[1]);
endtask
