// Full container with bus waits and aborts

task automatic test_can_backlog_abort();
  int stream = 86;
  int later_stream = 87;
  int streams[$] = '{86, 87};
  int channel = 2;
  bit [28:0] early_id = 29'h300;
  bit [28:0] later_ids[$] = '{29'h410, 29'h411, 29'h412};
  int total = BACKLOG_RECORDS + 1 + later_ids.size();
  can_node babbler;
  int given_before;
  int held_before;
  bit [28:0] ids[$] = '{29'h0A0, 29'h123, 29'h3C0, 29'h055, 29'h7F0, 29'h1ABCDE5, 29'h00312345, 29'h200, 29'h201,
                        29'h030, 29'h6FF};
  ref_frame records[$];
  ref_container container;
  can_node background[2];
  longint launch;
  int first_copy;
  int sent_by_controller;
  int seen[int];
  int repeats = 0;
  bit [31:0] value;
  $display("can_backlog_abort: 123 records for channel 2 launching together, while nodes with IDs 0x010 and 0x011");
  $display("can_backlog_abort: keep the bus busy, so that frames wait in the controller and lower IDs abort them.");
  $display("can_backlog_abort: Before it, a frame due in 10 us waits in the controller behind a babbling node, and 3");
  $display("can_backlog_abort: frames launching 300 us after the container hold queue entries that are given back");
  $display("can_backlog_abort: while it waits");
  rx_bring_up(10.0e6, 10.0e6);
  rx_stream(stream, 6'(1 << channel), 0);
  rx_stream(later_stream, 6'(1 << channel), 500_000);
  table_commit();
  given_before = rx.given_back;
  held_before = rx.review_give_back_while_held;

  // Hold the bus with ID 0 until just after the container launches
  launch = rx_linear + 200_000;
  babbler = u_can.bus[channel].add_babbler(29'h000, 1'b0, 1'b0, 8);
  babbler.stop_ns = $realtime + real'(launch - rx_linear) + 5_000.0;
  run_node(babbler);

  // The early frame, the later frames, then the full container once the early frame sits in the controller, so
  // that its exchanges come while it waits there
  records.delete();
  records.push_back(rx_record(0, early_id, 1'b0, 1'b0, 4'd2));
  container = rx_container(stream, 16'd1, rx_linear + 10_000, records);
  rx_send(0, container.bytes);
  records.delete();
  foreach (later_ids[i]) records.push_back(rx_record(0, later_ids[i], 1'b0, 1'b0, 4'd2));
  container = rx_container(later_stream, 16'd1, launch + 300_000 - 500_000, records);
  rx_send(1, container.bytes);
  wait_ns(20_000);
  if (rx.state[channel] != kgw_rx_pkg::HANDOVER_WAITING) error("can_backlog_abort: the early frame does not wait in the controller");

  first_copy = rx.unpacked[stream].size();
  backlog_records(ids, records);
  container = rx_container(stream, 16'd2, launch, records);
  rx_send(0, container.bytes);

  // Background traffic from shortly before the launch to well after it
  background[0] = u_can.bus[channel].add_periodic(29'h010, 1'b0, 1'b0, 1'b0, 8, 25_000.0, 0.0);
  background[1] = u_can.bus[channel].add_periodic(29'h011, 1'b0, 1'b0, 1'b0, 4, 35_000.0, 7_000.0);
  foreach (background[k]) begin
    background[k].start_ns = real'(launch - rx_linear - 5_000);
    background[k].stop_ns = $realtime + 900_000.0;
    run_node(background[k]);
  end
  wait_until_ns(launch + 400_000);
  $display("can_backlog_abort: %0d sent, %0d aborts, %0d queued and %0d in the backlog", rx_delivered(channel),
           rx.aborts_seen[channel], rx.queued_count(channel), rx.backlog_count(channel));

  // The later frames gave their entries back while the early frame sat in the controller
  $display("can_backlog_abort: %0d queue entries given back, %0d of them with a frame in the controller",
           rx.given_back - given_before, rx.review_give_back_while_held - held_before);
  if (rx.review_give_back_while_held - held_before != later_ids.size()) begin
    error($sformatf("can_backlog_abort: %0d entries given back with a frame in the controller, expected %0d",
                    rx.review_give_back_while_held - held_before, later_ids.size()));
  end
  rx_drain(3_000_000);

  // Check one transmission per frame, with each copy delivered once and as many frames on the bus from the controller
  foreach (rx.delivered[channel][i]) begin
    int serial = rx.delivered[channel][i].serial;
    if (seen.exists(serial)) repeats++;
    seen[serial] = 1;
  end
  sent_by_controller = u_can.bus[channel].controller.frames_sent;
  $display("can_backlog_abort: %0d frames delivered, %0d distinct, controller sent %0d on the bus, %0d aborts",
           rx_delivered(channel), seen.size(), sent_by_controller, rx.aborts_seen[channel]);
  if (repeats != 0 || seen.size() != total) begin
    error($sformatf("can_backlog_abort: %0d distinct frames delivered with %0d repeats, expected %0d once each",
                    seen.size(), repeats, total));
  end
  if (sent_by_controller != total) begin
    error($sformatf("can_backlog_abort: the controller sent %0d frames on the bus, expected %0d", sent_by_controller,
                    total));
  end
  if (rx.aborts_seen[channel] == 0) error("can_backlog_abort: no frame was aborted");
  read_counter(STAT_SET_CHANNEL, channel, kgw_rx_pkg::STAT_STALE_STATUS, value);
  if (value != 0) error($sformatf("can_backlog_abort: %0d statuses counted stale", value));
  rx_acceptance("can_backlog_abort");
  rx_wrap_up(streams, 1_000_000);
endtask
