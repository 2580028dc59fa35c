// Full CAN egress store

// Hand over frames on channel 0 for channel 4, IDs from a fixed shuffle with repeats
task automatic fill_store(int count, int first);
  for (int i = first; i < first + count; i++) begin
    bit [28:0] id = (i == first) ? 29'h200 : 29'h201 + 29'((i * 37) % 40);
    hand_over(0, id, 1'b0, i % 3 == 0, 4'(i % 3));
    wait_ns(300);
  end
endtask

// Let channel 4's controller take frames again and wait until the model's store is empty
task automatic drain_store(string label);
  u_can.vif[4].tx_buffers = 1;
  for (int poll = 0; poll < 800 && egress_model.held_count(4) > 0; poll++) begin
    wait_ns(5000);
    settle_statuses();
  end
  $display("egress_store_full: %s, %0d frames sent on channel 4", label, egress_model.delivered[4]);
endtask

task automatic test_egress_store_full();
  int fill_channels[$] = '{4};
  int none[$];
  bit [31:0] status;
  $display("egress_store_full: channel 0 forwards to channel 4, whose controller takes nothing");
  bring_up();
  watchdog_clocks = 3_000_000;
  start_forward_checks();

  add_masked_rule(0, 0, 1'b0, 29'h0, {3'b111, 1'b1, 29'h0}, stream_action(-1, 6'b010000));
  table_commit();

  // Channel 4's bus runs fast so that the store drains in a short run
  u_can.bus[4].set_rates(8.0e6, 8.0e6);
  u_can.bus[4].start();
  u_can.vif[4].tx_buffers = 0;

  // Fill the queue of 32 and the backlog to its limit of 96, then add the 129th and a lower ID after it
  fill_store(128, 0);
  wait_ns(5000);
  check_held(4);
  $display("egress_store_full: queue and backlog full, handing over two more frames");
  fill_store(1, 128);
  hand_over(0, 29'h001, 1'b0, 1'b0, 4'd1);
  wait_ns(5000);
  check_held(4);
  reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_CHANNEL_STATUS_0 + 4, status);
  if (egress_model.dropped[4] != 2) error($sformatf("egress_store_full: model dropped %0d frames", egress_model.dropped[4]));
  check_forward_counters();

  // Release the controller: every held frame leaves in ID order, equal IDs in arrival order
  drain_store("first fill drained");
  check_forwards_sent(fill_channels);
  check_held(4);

  // A lower limit applies to later frames
  $display("egress_store_full: backlog limit of channel 4 lowered to 8");
  set_backlog_cap(4, 8);
  u_can.vif[4].tx_buffers = 0;
  fill_store(41, 200);
  wait_ns(5000);
  check_held(4);
  if (egress_model.dropped[4] != 3) error($sformatf("egress_store_full: model dropped %0d frames", egress_model.dropped[4]));
  check_forward_counters();
  drain_store("second fill drained");

  // The queue takes frames again after the drain
  set_backlog_cap(4, 96);
  fill_store(3, 300);
  wait_ns(100_000);
  settle_statuses();
  check_forwards_sent(fill_channels);
  check_held(4);
  check_forward_counters();
  check_counters(none);
  check_cells_full("egress_store_full");
  if (egress_model.delivered[4] != 128 + 40 + 3) begin
    error($sformatf("egress_store_full: %0d frames sent, expected %0d", egress_model.delivered[4], 128 + 40 + 3));
  end
endtask
