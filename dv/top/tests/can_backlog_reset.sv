// Block reset with a full queue and a deep backlog

// Counters of one channel and LATE_COUNT, each expected at a value
task automatic reset_check_counts(string label, int channel, string when, int frames_out, int dropped);
  bit [31:0] value;
  int ids[$] = '{STAT_FRAMES_OUT, DROP_TX_QUEUE_FULL, kgw_rx_pkg::STAT_LATE, kgw_rx_pkg::STAT_ABORTS,
                 kgw_rx_pkg::STAT_STALE_STATUS};
  int expected[$] = '{frames_out, dropped, 0, 0, 0};
  string names[$] = '{"frames out", "transmit queue full", "late", "aborts", "stale statuses"};
  foreach (ids[k]) begin
    read_counter(STAT_SET_CHANNEL, channel, ids[k], value);
    $display("%s: %s, channel %0d counts %0d %s", label, when, channel, value, names[k]);
    if (value != 32'(expected[k])) error($sformatf("%s: %s, channel %0d counts %0d %s, expected %0d", label, when,
                                                    channel, value, names[k], expected[k]));
  end
  reg_read(WINDOW_CAN_EGRESS, EGRESS_LATE_COUNT, value);
  if (value != 0) error($sformatf("%s: %s, LATE_COUNT is %0d", label, when, value));
endtask

task automatic test_can_backlog_reset();
  string label = "can_backlog_reset";
  int channel = 2;
  int old_stream = 106;
  int new_stream = 107;
  int streams[$] = '{107};
  int old_streams[$] = '{106};
  longint launches[3] = '{100_000, 60_000, 80_000};
  bit [15:0] sequence_number = 16'd1;
  bit old_keys[bit [29:0]];
  bit used[bit [29:0]];
  ref_frame records[$];
  longint start_ns;
  longint reset_ns;
  int taken_before;
  int old_taken = 0;
  bit [31:0] status;
  bit [31:0] limit;
  $display("%s: channel 2 takes 122 frames for a launch at T + 400 us, 32 queued and 90 in the backlog, and", label);
  $display("%s: the block is reset at T + 100 us. After the init sweep 60 new frames of other IDs arrive for three", label);
  $display("%s: launch times behind a full queue; none of the old frames may reach the controller", label);
  rx_bring_up(2.0e9, 2.0e9);
  rx_stream(old_stream, 6'(1 << channel), 0);
  table_commit();
  idle_calibrate();
  start_ns = rx_linear;

  // Queue and backlog before the reset
  repeat (kgw_rx_pkg::QUEUE_ENTRIES + 90) records.push_back(egress_distinct_record(old_keys));
  egress_send(old_stream, sequence_number, start_ns + 400_000, 0, records);
  egress_wait_copies(label, old_streams, kgw_rx_pkg::QUEUE_ENTRIES + 90, 100_000);
  wait_until_ns(start_ns + 100_000);
  reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_CHANNEL_STATUS_0 + channel, status);
  $display("%s: before the reset, channel %0d holds %0d queued and %0d in the backlog", label, channel, status[5:0],
           status[23:16]);
  if (status[5:0] != 6'(kgw_rx_pkg::QUEUE_ENTRIES) || status[23:16] != 8'd90) begin
    error($sformatf("%s: channel %0d holds %0d queued and %0d in the backlog before the reset, expected 32 and 90",
                    label, channel, status[5:0], status[23:16]));
  end

  // Reset and init sweep, then the captures and receive lanes again
  finish_capture(0);
  finish_capture(1);
  taken_before = u_can.bus[channel].controller.taken.size();
  checking = 1'b0;
  rst_n <= 1'b0;
  repeat (10) @(posedge clk);
  rx.reset();
  rst_n <= 1'b1;
  sb.reset_block();
  staged = 0;
  exact_used.delete();
  foreach (rx_id_used[p]) rx_id_used[p].delete();
  wait_init();
  checking = 1'b1;
  reset_ns = rx_linear;
  $display("%s: reset done, init sweep over", label);
  start_capture(0);
  start_capture(1);
  rx_sync_lanes();
  foreach (rx_discarded[p, lane]) rx_discarded[p][lane] = 0;

  // Nothing held and every count at zero
  reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_CHANNEL_STATUS_0 + channel, status);
  reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_BACKLOG_LIMIT_0 + channel, limit);
  $display("%s: after the reset, channel %0d holds %0d queued and %0d in the backlog, backlog limit %0d", label,
           channel, status[5:0], status[23:16], limit);
  if (status[5:0] != 0 || status[23:16] != 0 || status[15:12] != 0) begin
    error($sformatf("%s: channel %0d status 0x%08h after the reset, expected no frame and tag 0", label, channel,
                    status));
  end
  if (limit != 32'(kgw_rx_pkg::BACKLOG_LIMIT_RESET)) error($sformatf("%s: backlog limit %0d after the reset", label,
                                                                     limit));
  reset_check_counts(label, channel, "after the reset", 0, 0);

  // New frames: the latest launch first fills the queue, then two earlier launch times
  rx_stream(new_stream, 6'(1 << channel), 0);
  table_commit();
  idle_calibrate();
  start_ns = rx_linear;
  sequence_number = 16'd1;
  used = old_keys;
  for (int g = 0; g < 3; g++) begin
    records.delete();
    repeat (20) records.push_back(egress_distinct_record(used));
    egress_send(new_stream, sequence_number, start_ns + launches[g], 0, records);
  end
  egress_wait_copies(label, streams, 60, 100_000);
  wait_ns(2000);
  egress_show(label, channel, $sformatf("new frames sent at R + %0d us", (rx_linear - start_ns) / 1000));

  // Past the old launch time, with nothing of the old frames handed over
  egress_progress(label, channel, start_ns, reset_ns + 500_000, 100_000);
  for (int i = taken_before; i < u_can.bus[channel].controller.taken.size(); i++) begin
    can_frame frame = u_can.bus[channel].controller.taken[i];
    bit [29:0] key = kgw_rx_pkg::order_key(frame.ide, frame.id);
    if (!old_keys.exists(key)) continue;
    old_taken++;
    if (old_taken <= EGRESS_REPORTED) error($sformatf("%s: channel %0d handed over id 0x%0h%s from before the reset",
                                                      label, channel, frame.id, frame.ide ? "x" : ""));
  end
  $display("%s: %0d frames handed over since the reset, %0d of them from before it", label,
           u_can.bus[channel].controller.taken.size() - taken_before, old_taken);
  egress_verdict(label, channel, streams, kgw_rx_pkg::BACKLOG_LIMIT_RESET, 0, 3_000_000);
  reset_check_counts(label, channel, "after the new frames", 60, 0);
  rx_wrap_up(streams, 1_000_000);
endtask
