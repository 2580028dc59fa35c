// Late and out-of-range launch times

task automatic late_send(int stream, bit [15:0] sequence_number, longint container_time, bit [28:0] ids[$]);
  ref_frame records[$];
  ref_container container;
  foreach (ids[i]) records.push_back(rx_record(0, ids[i], ids[i] > 29'h7FF, 1'b0, 4'(2 + i)));
  container = rx_container(stream, sequence_number, container_time, records);
  rx_send(sequence_number % 2, container.bytes);
endtask

// Start a node added to a bus that already runs. start_ns is its delay from now and stop_ns an absolute time.
task automatic run_node(can_node node);
  fork
    node.run();
  join_none
endtask

function automatic int late_offered_on_arrival(int channel, int from);
  int count = 0;
  for (int i = from; i < rx.delivered[channel].size(); i++) begin
    if (rx.delivered[channel][i].late && rx.delivered[channel][i].timing == kgw_rx_pkg::OFFER_ON_ARRIVAL) count++;
  end
  return count;
endfunction

localparam int STATS_UNMAPPED_EVENTS = 3;

task automatic test_can_late_launch();
  int stream = 81;
  int streams[$] = '{81};
  int channel = 1;
  bit [28:0] idle_ids[$] = '{29'h300, 29'h120, 29'h300};
  bit [28:0] early_ids[$] = '{29'h300, 29'h301};
  bit [28:0] late_ids[$] = '{29'h100, 29'h400};
  can_node blocker;
  longint start_ns;
  longint late_before;
  longint discarded;
  int delivered_before;
  int copies_before;
  bit [31:0] value;
  bit [31:0] stream_value;
  bit [31:0] unmapped_before;
  bit [31:0] unmapped_after;
  longint unmapped_model;
  $display("can_late_launch: containers already 50 us late for an idle and for a busy controller, then container");
  $display("can_late_launch: times 3 s ahead, 3 s behind and 1.2 s behind, outside the range of -2^30 to 2^31 - 1 ns");
  rx_bring_up(10.0e6, 10.0e6);
  rx_stream(stream, 6'(1 << channel), 0);
  table_commit();

  // Idle controller, where late frames go out on arrival and equal IDs in order
  late_send(stream, 16'd1, rx_linear - 50_000, idle_ids);
  wait_ns(100_000);
  $display("can_late_launch: idle controller, %0d late, %0d sent on arrival", rx.late_count,
           late_offered_on_arrival(channel, 0));
  if (rx.late_count != 3 || late_offered_on_arrival(channel, 0) != 3) begin
    error($sformatf("can_late_launch: %0d late and %0d sent on arrival, expected 3 and 3", rx.late_count,
                    late_offered_on_arrival(channel, 0)));
  end

  // Busy controller, with a node of ID 0x001 holding the bus for 150 us. An on-time frame waits in the controller,
  // then a late frame with a lower ID takes its place by an abort and one with a higher ID waits.
  delivered_before = rx_delivered(channel);
  start_ns = rx_linear + 20_000;
  blocker = u_can.bus[channel].add_babbler(29'h001, 1'b0, 1'b0, 8);
  blocker.start_ns = 10_000.0;
  blocker.stop_ns = $realtime + 170_000.0;
  run_node(blocker);
  late_send(stream, 16'd2, start_ns, early_ids);
  wait_until_ns(start_ns + 30_000);
  late_before = rx.late_count;
  late_send(stream, 16'd3, rx_linear - 50_000, late_ids);
  wait_until_ns(start_ns + 300_000);
  $display("can_late_launch: busy controller, %0d aborts, %0d late, %0d sent", rx.aborts_seen[channel],
           rx.late_count - late_before, rx_delivered(channel) - delivered_before);
  if (rx.late_count - late_before != 2) error($sformatf("can_late_launch: %0d late frames with the controller busy, expected 2",
                                                        rx.late_count - late_before));
  if (rx.aborts_seen[channel] == 0) error("can_late_launch: the late lower ID did not abort the frame in the controller");
  if (rx_delivered(channel) - delivered_before != 4) error($sformatf("can_late_launch: %0d of 4 frames sent",
                                                                     rx_delivered(channel) - delivered_before));

  // Out of range, where the container is discarded with its own reason and nothing reaches a channel
  discarded = rx.containers_discarded;
  copies_before = rx.unpacked[stream].size();
  unmapped_model = rx.counters.unmapped;
  reg_read(WINDOW_STATS, STATS_UNMAPPED_EVENTS, unmapped_before);
  delivered_before = rx_delivered(channel);
  late_send(stream, 16'd4, rx_linear + 64'sd3_000_000_000, idle_ids);
  wait_ns(30_000);
  late_send(stream, 16'd5, rx_linear - 64'sd3_000_000_000, idle_ids);
  wait_ns(30_000);
  late_send(stream, 16'd6, rx_linear - 64'sd1_200_000_000, idle_ids);
  wait_ns(100_000);
  value = 0;
  for (int p = 0; p < PORTS; p++) begin
    bit [31:0] count;
    read_counter(STAT_SET_PORT, p, DROP_LAUNCH_RANGE, count);
    value += count;
  end
  read_counter(STAT_SET_STREAM, stream, DROP_LAUNCH_RANGE, stream_value);
  $display("can_late_launch: out of range, %0d containers discarded, port counters %0d, stream counter %0d, %0d copies",
           rx.containers_discarded - discarded, value, stream_value, rx.unpacked[stream].size() - copies_before);
  if (rx.containers_discarded - discarded != 3) error("can_late_launch: the model kept a container out of range");
  if (value != 3) error($sformatf("can_late_launch: %0d containers counted out of range, expected 3", value));

  // Check the stream set's launch-range counter against the model
  if (longint'(stream_value) != rx.counters.get(kgw_rx_pkg::SET_STREAM, stream, DROP_LAUNCH_RANGE)) begin
    error($sformatf("can_late_launch: stream %0d launch-range counter is %0d, model %0d", stream, stream_value,
                    rx.counters.get(kgw_rx_pkg::SET_STREAM, stream, DROP_LAUNCH_RANGE)));
  end
  reg_read(WINDOW_STATS, STATS_UNMAPPED_EVENTS, unmapped_after);
  if (longint'(unmapped_after - unmapped_before) != rx.counters.unmapped - unmapped_model) begin
    error($sformatf("can_late_launch: %0d unmapped events, model %0d", unmapped_after - unmapped_before,
                    rx.counters.unmapped - unmapped_model));
  end
  if (rx_delivered(channel) != delivered_before) error("can_late_launch: a frame of a container out of range was sent");
  rx_acceptance("can_late_launch");
  rx_wrap_up(streams, 1_000_000);
endtask
