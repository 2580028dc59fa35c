// Backlog at its largest limit of 255 frames

localparam int BACKLOG_LIMIT_MAX = 255;

task automatic test_can_backlog_limit_max();
  int streams[$] = '{88, 89, 90, 91};
  int channel = 1;
  int early_stream = 90;
  int flood_stream = 91;
  int held = kgw_rx_pkg::QUEUE_ENTRIES + BACKLOG_LIMIT_MAX;
  int total = streams.size() * BACKLOG_RECORDS;
  int expected_drops = total - held;
  bit [28:0] ids[$] = '{29'h0A0, 29'h123, 29'h3C0, 29'h055, 29'h7F0, 29'h1ABCDE5, 29'h00312345, 29'h200, 29'h201,
                        29'h030, 29'h6FF};
  // The early IDs are none of the others, which would hold them behind a frame of their ID for the later launch
  bit [28:0] early_ids[$] = '{29'h040, 29'h010, 29'h014, 29'h018};
  can_node babbler;
  longint start_ns;
  longint late_launch;
  longint early_launch;
  bit [31:0] status;
  bit [31:0] value;
  int reads = 0;
  int falls = 0;
  int previous;
  int seen[int];
  int repeats = 0;
  int per_stream[int];
  int early_sent = 0;
  int short_queue_reads = 0;
  int exchange_reads = 0;
  int short_allowed_reads = 0;
  longint read_from;
  bit exchanging;
  int given_before;
  int dropped_before;
  int modelled_before;
  $display("can_backlog_limit_max: channel 1's backlog limit set to 255 and a babbling node holds its bus. Streams 88");
  $display("can_backlog_limit_max: and 89 send 123 records launching at 600 us, stream 90 123 at 150 us: 32 queue,");
  $display("can_backlog_limit_max: 255 wait and 82 drop. Stream 90's frames take every queue entry by exchange while");
  $display("can_backlog_limit_max: the backlog holds 255, and stream 91's 123 records, sent then, are all dropped");
  rx_bring_up(10.0e6, 10.0e6);
  watchdog_clocks = 2_000_000;
  foreach (streams[i]) rx_stream(streams[i], 6'(1 << channel), 0);
  table_commit();
  reg_write(WINDOW_CAN_EGRESS, CAN_EGRESS_BACKLOG_LIMIT_0 + channel, 32'(BACKLOG_LIMIT_MAX));
  rx.backlog_limit[channel] = BACKLOG_LIMIT_MAX;
  babbler = u_can.bus[channel].add_babbler(29'h000, 1'b0, 1'b0, 8);
  run_node(babbler);
  wait_ns(10_000);
  given_before = rx.given_back;

  // Fill the queue and the backlog, the last container launching first. While it arrives, the backlog count never
  // falls, since an exchange moves frames the channel already holds. The queue shows 32 entries, or 31 between a
  // give-back and the entry's refill, which is allowed only while the model has an exchange that may be under way.
  start_ns = rx_linear;
  late_launch = start_ns + 600_000;
  early_launch = start_ns + 150_000;
  for (int i = 0; i < 3; i++) begin
    ref_frame records[$];
    ref_container container;
    longint until_ns = rx_linear + 20_000;
    if (streams[i] == early_stream) backlog_records(early_ids, records);
    else backlog_records(ids, records);
    container = rx_container(streams[i], 16'd1, (streams[i] == early_stream) ? early_launch : late_launch, records);
    rx_send(i % 2, container.bytes);
    if (streams[i] == early_stream) begin
      reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_CHANNEL_STATUS_0 + channel, status);
      previous = status[23:16];
      while (rx_linear < until_ns) begin
        read_from = rx.clock;
        reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_CHANNEL_STATUS_0 + channel, status);
        exchanging = rx.exchange_until[channel] >= read_from;
        reads++;
        exchange_reads += exchanging;
        if (status[23:16] < previous) falls++;
        if (exchanging && status[5:0] == 6'(kgw_rx_pkg::QUEUE_ENTRIES - 1)) begin
          short_allowed_reads++;
        end else if (status[5:0] != 6'(kgw_rx_pkg::QUEUE_ENTRIES)) begin
          short_queue_reads++;
          if (short_queue_reads <= 4) begin
            $display("can_backlog_limit_max: status read from clock %0d shows %0d queued, the last exchange ends by clock %0d",
                     read_from, status[5:0], rx.exchange_until[channel]);
          end
        end
        previous = status[23:16];
      end
    end
    wait_until_ns(until_ns);
    $display("can_backlog_limit_max: stream %0d in, channel 1 holds %0d queued and %0d in the backlog, %0d dropped",
             streams[i], rx.queued_count(channel), rx.backlog_count(channel), rx.tx_queue_full[channel]);
  end
  $display("can_backlog_limit_max: %0d status reads while stream %0d arrived, %0d exchanges modelled, %0d reads while one may be under way and %0d of them with %0d queued",
           reads, early_stream, rx.given_back - given_before, exchange_reads, short_allowed_reads,
           kgw_rx_pkg::QUEUE_ENTRIES - 1);
  if (falls != 0 || short_queue_reads != 0) begin
    error($sformatf("can_backlog_limit_max: of %0d status reads, %0d show the backlog count falling and %0d fewer than %0d queued, other than 31 during an exchange",
                    reads, falls, short_queue_reads, kgw_rx_pkg::QUEUE_ENTRIES));
  end
  if (rx.given_back - given_before != kgw_rx_pkg::QUEUE_ENTRIES) begin
    error($sformatf("can_backlog_limit_max: %0d queue entries given back, expected %0d", rx.given_back - given_before,
                    kgw_rx_pkg::QUEUE_ENTRIES));
  end

  // Check the full backlog while the bus is held
  reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_CHANNEL_STATUS_0 + channel, status);
  $display("can_backlog_limit_max: channel 1 status 0x%08h: %0d queued, %0d in the backlog, %0d keys in it", status,
           status[5:0], status[23:16], status[31:24]);
  if (status[5:0] != 6'(kgw_rx_pkg::QUEUE_ENTRIES) || status[23:16] != 8'(BACKLOG_LIMIT_MAX)) begin
    error($sformatf("can_backlog_limit_max: channel 1 holds %0d queued and %0d in the backlog, expected %0d and %0d",
                    status[5:0], status[23:16], kgw_rx_pkg::QUEUE_ENTRIES, BACKLOG_LIMIT_MAX));
  end

  // Send a container while the backlog holds 255 frames and check each of its frames dropped and counted
  read_counter(STAT_SET_CHANNEL, channel, DROP_TX_QUEUE_FULL, value);
  dropped_before = value;
  modelled_before = rx.tx_queue_full[channel];
  begin
    ref_frame records[$];
    ref_container container;
    backlog_records(ids, records);
    container = rx_container(flood_stream, 16'd1, late_launch, records);
    rx_send(1, container.bytes);
    wait_ns(20_000);
  end
  read_counter(STAT_SET_CHANNEL, channel, DROP_TX_QUEUE_FULL, value);
  $display("can_backlog_limit_max: stream %0d's container at 255 backlog frames, %0d counted and %0d modelled as transmit queue full",
           flood_stream, value - dropped_before, rx.tx_queue_full[channel] - modelled_before);
  if (value - dropped_before != BACKLOG_RECORDS || rx.tx_queue_full[channel] - modelled_before != BACKLOG_RECORDS) begin
    error($sformatf("can_backlog_limit_max: stream %0d's container counted %0d and modelled %0d as transmit queue full, expected %0d",
                    flood_stream, value - dropped_before, rx.tx_queue_full[channel] - modelled_before, BACKLOG_RECORDS));
  end

  // Check the drops, each counted once
  read_counter(STAT_SET_CHANNEL, channel, DROP_TX_QUEUE_FULL, value);
  $display("can_backlog_limit_max: channel 1 counted %0d dropped as transmit queue full, model %0d", value,
           rx.tx_queue_full[channel]);
  if (value != expected_drops || rx.tx_queue_full[channel] != expected_drops) begin
    error($sformatf("can_backlog_limit_max: %0d counted and %0d modelled as transmit queue full, expected %0d", value,
                    rx.tx_queue_full[channel], expected_drops));
  end
  foreach (streams[i]) begin
    read_counter(STAT_SET_STREAM, streams[i], DROP_NO_BUFFER, value);
    if (value != 0) error($sformatf("can_backlog_limit_max: stream %0d counted %0d copies refused a buffer", streams[i], value));
  end

  // Release the bus and check that stream 90's due frames, queued and waiting, leave before the others launch
  babbler.stop_ns = $realtime;
  $display("can_backlog_limit_max: babble stopped, stream %0d's %0d frames leave channel 1 before the others launch at 600 us",
           early_stream, held - 2 * BACKLOG_RECORDS);
  wait_until_ns(late_launch - 2_000);
  reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_CHANNEL_STATUS_0 + channel, status);
  $display("can_backlog_limit_max: channel 1 status 0x%08h before 600 us, %0d frames sent on the bus", status,
           u_can.bus[channel].controller.frames_sent);
  foreach (rx.delivered[channel][i]) if (rx.delivered[channel][i].stream == early_stream) early_sent++;
  if (u_can.bus[channel].controller.frames_sent != held - 2 * BACKLOG_RECORDS ||
      early_sent != held - 2 * BACKLOG_RECORDS || status[5:0] != 6'(kgw_rx_pkg::QUEUE_ENTRIES) ||
      status[23:16] != 8'(2 * BACKLOG_RECORDS - kgw_rx_pkg::QUEUE_ENTRIES)) begin
    error($sformatf("can_backlog_limit_max: before 600 us channel 1 sent %0d frames, %0d of stream %0d, and holds %0d queued and %0d in the backlog, expected %0d, %0d, %0d and %0d",
                    u_can.bus[channel].controller.frames_sent, early_sent, early_stream, status[5:0],
                    status[23:16], held - 2 * BACKLOG_RECORDS, held - 2 * BACKLOG_RECORDS, kgw_rx_pkg::QUEUE_ENTRIES,
                    2 * BACKLOG_RECORDS - kgw_rx_pkg::QUEUE_ENTRIES));
  end

  // Let the channel drain
  $display("can_backlog_limit_max: channel 1 drains");
  rx_drain(4_000_000);

  // Check each held frame sent once, and only the frames past the limit dropped
  foreach (rx.delivered[channel][i]) begin
    int serial = rx.delivered[channel][i].serial;
    if (seen.exists(serial)) repeats++;
    seen[serial] = 1;
    if (!per_stream.exists(rx.delivered[channel][i].stream)) per_stream[rx.delivered[channel][i].stream] = 0;
    per_stream[rx.delivered[channel][i].stream]++;
  end
  $display("can_backlog_limit_max: %0d frames delivered, %0d distinct, by stream %p", rx_delivered(channel),
           seen.size(), per_stream);
  if (repeats != 0 || seen.size() != held) begin
    error($sformatf("can_backlog_limit_max: %0d distinct frames delivered with %0d repeats, expected %0d once each",
                    seen.size(), repeats, held));
  end
  foreach (streams[i]) begin
    int expected = (streams[i] == flood_stream) ? 0 :
                   (streams[i] == early_stream) ? held - 2 * BACKLOG_RECORDS : BACKLOG_RECORDS;
    int got = per_stream.exists(streams[i]) ? per_stream[streams[i]] : 0;
    if (got != expected) begin
      error($sformatf("can_backlog_limit_max: stream %0d delivered %0d frames, expected %0d", streams[i], got, expected));
    end
  end
  if (u_can.bus[channel].controller.frames_sent != held) begin
    error($sformatf("can_backlog_limit_max: the controller sent %0d frames on the bus, expected %0d",
                    u_can.bus[channel].controller.frames_sent, held));
  end
  rx_acceptance("can_backlog_limit_max");
  rx_wrap_up(streams, 1_000_000);
endtask
