// Babbling node beside a healthy channel

task automatic test_can_babble_backlog();
  int stream = 82;
  int streams[$] = '{82};
  int blocked = 1;
  int healthy = 2;
  int limit = 20;
  int containers = 30;
  int records_each = 4;
  bit [28:0] ids[$] = '{29'h120, 29'h0A5, 29'h3FF, 29'h1ABCDE5, 29'h0A5, 29'h7FF, 29'h250};
  can_node babbler;
  bit [31:0] status;
  bit [31:0] value;
  $display("can_babble_backlog: stream 82 reaches channels 1 and 2; a node on channel 1 babbles ID 0 at 100%% load,");
  $display("can_babble_backlog: so channel 1 fills its queue and its backlog of %0d frames while channel 2 sends", limit);
  $display("can_babble_backlog: 30 containers of 4 classic records, one every 100 us");
  rx_bring_up(10.0e6, 10.0e6);
  watchdog_clocks = 3_000_000;
  rx_stream(stream, 6'b000110, 30_000);
  table_commit();
  reg_write(WINDOW_CAN_EGRESS, CAN_EGRESS_BACKLOG_LIMIT_0 + blocked, 32'(limit));
  rx.backlog_limit[blocked] = limit;
  babbler = u_can.bus[blocked].add_babbler(29'h000, 1'b0, 1'b1, 8);
  run_node(babbler);
  wait_ns(20_000);

  for (int n = 0; n < containers; n++) begin
    ref_frame records[$];
    ref_container container;
    repeat (records_each) begin
      bit [28:0] id = ids[$urandom_range(0, ids.size() - 1)];
      records.push_back(rx_record(0, id, id > 29'h7FF, 1'b0, 4'($urandom_range(0, 8))));
    end
    container = rx_container(stream, 16'(n), rx_linear - 1000, records);
    rx_send(n % 2, container.bytes);
    wait_ns(100_000);
    if (n % 5 == 4) begin
      $display("can_babble_backlog: %0d containers, channel 1 holds %0d queued and %0d in the backlog, %0d dropped; channel 2 sent %0d",
               n + 1, rx.queued_count(blocked), rx.backlog_count(blocked), rx.tx_queue_full[blocked],
               rx_delivered(healthy));
    end
  end

  // The blocked channel holds a full queue and a backlog at its limit
  reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_CHANNEL_STATUS_0 + blocked, status);
  $display("can_babble_backlog: channel 1 status 0x%08h: %0d queued, %0d in the backlog of %0d keys", status,
           status[5:0], status[23:16], status[31:24]);
  if (status[5:0] != 6'(rx.queued_count(blocked)) || status[23:16] != 8'(rx.backlog_count(blocked))) begin
    error($sformatf("can_babble_backlog: channel 1 holds %0d queued and %0d in the backlog, model %0d and %0d",
                    status[5:0], status[23:16], rx.queued_count(blocked), rx.backlog_count(blocked)));
  end
  if (rx.tx_queue_full[blocked] == 0) error("can_babble_backlog: the model drops nothing on the blocked channel");
  read_counter(STAT_SET_CHANNEL, blocked, DROP_TX_QUEUE_FULL, value);
  $display("can_babble_backlog: channel 1 counted %0d frames dropped as transmit queue full, model %0d", value,
           rx.tx_queue_full[blocked]);

  // The healthy channel lost nothing
  read_counter(STAT_SET_CHANNEL, healthy, DROP_TX_QUEUE_FULL, value);
  if (value != 0) error($sformatf("can_babble_backlog: channel 2 counted %0d queue-full drops", value));
  read_counter(STAT_SET_STREAM, stream, DROP_NO_BUFFER, value);
  if (value != 0) error($sformatf("can_babble_backlog: stream %0d counted %0d copies refused a buffer", stream, value));

  // Stop the babble and let channel 1 drain
  babbler.stop_ns = $realtime;
  $display("can_babble_backlog: babble stopped, channel 1 drains");
  rx_acceptance("can_babble_backlog");
  rx_wrap_up(streams, 4_000_000);
  if (rx_delivered(healthy) != containers * records_each) begin
    error($sformatf("can_babble_backlog: channel 2 sent %0d of %0d frames", rx_delivered(healthy), containers * records_each));
  end
  if (rx_delivered(blocked) + rx.tx_queue_full[blocked] != containers * records_each) begin
    error($sformatf("can_babble_backlog: channel 1 sent %0d and dropped %0d of %0d frames", rx_delivered(blocked),
                    rx.tx_queue_full[blocked], containers * records_each));
  end
endtask
