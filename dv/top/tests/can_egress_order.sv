// CAN egress order and aborts

task automatic test_can_egress_order();
  int stream = 70;
  int streams[$] = '{70};
  int channel = 2;
  bit [28:0] high_ids[$] = '{29'h400, 29'h3C0, 29'h5A5, 29'h400, 29'h1FFFFFFF, 29'h10000000, 29'h700};
  bit [28:0] low_ids[$] = '{29'h050, 29'h0A0, 29'h050, 29'h01400000, 29'h0A0, 29'h0FF};
  can_node blocker;
  longint start_ns;
  real sim_offset;
  $display("can_egress_order: 32 frames for channel 2 in three containers with mixed IDs and launch times,");
  $display("can_egress_order: a bus held by a lower ID so that frames wait in the controller, and stale statuses");
  bring_up();
  rx_start();

  // A node with ID 0x001 takes the bus of channel 2 from 10 us before the first launch to 150 us after it.
  // It must hold the bus before the first launch, so that the first frame waits in the controller instead of
  // going on the bus, and its frames must be short against the window, so that it holds the bus throughout.
  start_ns = rx_linear + 100000;
  sim_offset = $realtime - real'(rx_linear);
  blocker = u_can.bus[channel].add_babbler(29'h001, 1'b0, 1'b0, 8);
  blocker.start_ns = sim_offset + real'(start_ns - 10000) - $realtime;
  blocker.stop_ns = sim_offset + real'(start_ns + 150000);
  rx_start_buses(4.0e6, 8.0e6);
  start_capture(0);
  start_capture(1);
  rx_sync_lanes();
  rx_stream(stream, 6'(1 << channel), 0);
  table_commit();

  // At most 32 frames are held at once, so that every one of them is in the sorted queue.
  // Container 1 launches at start_ns with high IDs, container 2 at start_ns + 60 us with lower IDs,
  // container 3 at start_ns + 30 us with a mix, then single frames while the bus is held
  begin
    ref_frame records[$];
    ref_container container;
    for (int i = 0; i < 12; i++) records.push_back(rx_random_record(high_ids));
    container = rx_container(stream, 16'd1, start_ns, records);
    rx_send(0, container.bytes);
    wait_ns(8000);
    records.delete();
    for (int i = 0; i < 8; i++) records.push_back(rx_random_record(low_ids));
    container = rx_container(stream, 16'd2, start_ns + 60000, records);
    rx_send(1, container.bytes);
    wait_ns(8000);
    records.delete();
    for (int i = 0; i < 8; i++) begin
      if (i % 2) records.push_back(rx_random_record(low_ids));
      else records.push_back(rx_random_record(high_ids));
    end
    container = rx_container(stream, 16'd3, start_ns + 30000, records);
    rx_send(0, container.bytes);
  end
  wait_until_ns(start_ns + 45000);
  for (int k = 0; k < 4; k++) begin
    ref_frame records[$];
    ref_container container;
    records.push_back(rx_record(0, 29'h020 + 29'(k), 1'b0, 1'b1, 4'd9));
    container = rx_container(stream, 16'(4 + k), start_ns + 70000 + 20000 * k, records);
    rx_send(k % 2, container.bytes);
    wait_ns(20000);
  end

  // Statuses with tags no frame carries, while the controller holds a frame and while the channel is idle
  for (int k = 0; k < 3; k++) begin
    u_can.bus[channel].controller.inject_status(rx.next_tag[channel] + 4'd5, k % 2);
    wait_ns(15000);
  end
  rx_drain(3_000_000);
  u_can.bus[channel].controller.inject_status(rx.next_tag[channel] - 4'd1, 1'b1);
  u_can.bus[channel].controller.inject_status(rx.next_tag[channel] + 4'd3, 1'b0);
  wait_ns(5000);

  if (rx.aborts_seen[channel] == 0) error("can_egress_order: no frame was aborted");
  $display("can_egress_order: %0d frames sent on channel %0d, %0d aborts", rx_delivered(channel), channel,
           rx.aborts_seen[channel]);
  rx_wrap_up(streams, 1_000_000);
endtask
