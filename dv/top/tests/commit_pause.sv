// Commit pause under line-rate traffic

localparam int PAUSE_WAIT_LIMIT = 64;
localparam int PAUSE_ONE_CLOCK_BOUND = 114;
localparam int PAUSE_ROUNDS = 2;
localparam int PAUSE_RECORD_EVERY = 128;

bit pause_feed_stop;
int pause_containers_sent[PORTS];
int pause_records_sent;
int pause_worst[int];
int pause_long[$];

// Clocks from a staged write's acceptance to its answer, as each owner's chapter gives it: 10 for CAN
// ingress, 6 for the buffer manager, and for FRER one clock after its write stage, the fourth clock. The
// egress scheduler's chapter gives no time for a class configuration write, so it is held to the next clock
// like the packer and the unpacker. Ethernet ingress is held to the next clock too, because its chapter
// promises no frame drop at line rate only for a pause of up to the 114 clocks that such answers give.
function automatic int pause_answer_clocks(int table_id);
  case (table_id)
    TABLE_CAN_EXACT, TABLE_CAN_MASKED, TABLE_POLICER, TABLE_CAN_DEFAULT: return 10;
    TABLE_ACCOUNT: return 6;
    TABLE_FRER_STREAM: return 4;
    default: return 1;
  endcase
endfunction

// Entry and index of the n-th harmless write to a table: entries that no lookup of this test reaches,
// written with their reset value, or entries in use written with the value they hold
function automatic bit [127:0] pause_entry(int table_id, int n, output int index);
  bit [127:0] entry = '0;
  index = 200 + n;
  case (table_id)
    TABLE_CAN_EXACT: index = 3 * 512 + 400 + n;
    TABLE_CAN_MASKED, TABLE_POLICER: index = 40 + n;
    TABLE_CAN_DEFAULT: index = n % CHANNELS;
    TABLE_FRER_STREAM: entry[13:8] = 6'd2;
    TABLE_STREAM_ID[0], TABLE_STREAM_ID[1]: begin
      int port = (table_id == TABLE_STREAM_ID[1]);
      index = 3 * 128 + 100 + n;
      while (rx_id_used[port].exists(index)) index++;
    end
    TABLE_TC_CONFIG[0], TABLE_TC_CONFIG[1]: begin
      index = n % 8;
      entry[15:0] = 16'd1536;
      entry[27:16] = 12'd1522;
      entry[32] = (index >= 6);
      entry[33] = (index >= 6);
    end
    default: ;
  endcase
  return entry;
endfunction

// Stage 16 writes to one table, commit, and compare COMMIT_PAUSE with the registers chapter's rule: at most
// 64 clocks until every unit is paused, then 2 clocks plus the answer time per write, and 2 more
task automatic pause_commit(int table_id, string owner);
  bit [31:0] value;
  int pause;
  int bound;
  int writes = STAGE_DEPTH;
  longint started;
  longint ended;
  if (staged != 0) table_commit();
  for (int n = 0; n < writes; n++) begin
    int index;
    bit [127:0] entry = pause_entry(table_id, n, index);
    table_write(table_id, index, entry);
  end
  bound = PAUSE_WAIT_LIMIT + writes * (2 + pause_answer_clocks(table_id)) + 2;

  started = time_track.clock;
  table_commit();
  ended = time_track.clock;
  host.read_ok(GLOBAL_COMMIT_PAUSE, value);
  pause = int'(value);
  $display("commit_pause: %s table %0d, %0d writes: pause %0d clocks, bound %0d, commit took %0d clocks", owner,
           table_id, writes, pause, bound, ended - started);
  if (!pause_worst.exists(table_id) || pause > pause_worst[table_id]) pause_worst[table_id] = pause;
  if (pause > bound) begin
    error($sformatf("commit_pause: %s table %0d: %0d staged writes paused for %0d clocks, bound %0d", owner,
                    table_id, writes, pause, bound));
  end
  if (pause < 3 * writes + 2 || pause > ended - started) begin
    error($sformatf("commit_pause: %s table %0d: COMMIT_PAUSE of %0d clocks is outside %0d to %0d", owner,
                    table_id, pause, 3 * writes + 2, ended - started));
  end
  if (pause > PAUSE_ONE_CLOCK_BOUND) pause_long.push_back(table_id);
endtask

// Containers back to back on a port's express interface, empty but for one record every so often, kept a
// few frames ahead of the line
task automatic pause_rx_feed(int port, int stream);
  bit [15:0] number = 16'(1000 * port);
  while (!pause_feed_stop) begin
    if (u_eth.port[port].line_free_ns[0] < $realtime + 3000.0) begin
      ref_frame records[$];
      ref_container container;
      if (pause_containers_sent[port] % PAUSE_RECORD_EVERY == 0) begin
        int serial = pause_containers_sent[port] / PAUSE_RECORD_EVERY;
        records.push_back(rx_record(port, 29'h010 + 29'(serial % 4), 1'b0, 1'b0, 4'd4));
        pause_records_sent++;
      end
      container = rx_container(stream, number++, rx_linear, records);
      rx_send(port, container.bytes);
      pause_containers_sent[port]++;
    end
    @(posedge clk);
  end
endtask

task automatic test_commit_pause();
  ref_gate_entry entries[$];
  longint cycle = 125000;
  longint lead = 10000;
  longint offsets[$] = '{20000, 60000, 100000};
  int streams[$] = '{30, 31, 32};
  int rx_streams[$] = '{80, 81};
  int tables[$] = '{TABLE_CAN_EXACT, TABLE_CAN_MASKED, TABLE_POLICER, TABLE_CAN_DEFAULT, TABLE_ACCOUNT,
                    TABLE_PACKER_STREAM, TABLE_FRER_STREAM, TABLE_STREAM_ID[0], TABLE_STREAM_FILTER[0],
                    TABLE_METER[0], TABLE_STREAM_ID[1], TABLE_STREAM_FILTER[1], TABLE_METER[1], TABLE_RX_MAP,
                    TABLE_TC_CONFIG[0], TABLE_TC_CONFIG[1]};
  string owners[$] = '{"CAN ingress", "CAN ingress", "CAN ingress", "CAN ingress", "buffer manager", "packer",
                       "FRER", "Ethernet ingress A", "Ethernet ingress A", "Ethernet ingress A",
                       "Ethernet ingress B", "Ethernet ingress B", "Ethernet ingress B", "unpacker",
                       "egress scheduler A", "egress scheduler B"};
  int reasons[$] = '{DROP_NO_BUFFER, DROP_CONGESTED, DROP_MAC_ERROR, DROP_LENGTH, DROP_FILTERED,
                     DROP_GATE_CLOSED, DROP_METER_RED, DROP_FRER_DISCARD};
  longint base;
  longint run_end;
  int dropped = 0;
  $display("commit_pause: 16 staged writes to each table owner in turn, CAN buses at line rate and back-to-back");
  $display("commit_pause: containers on the express interface of both ports");
  bring_up();
  rx_start();
  for (int p = 0; p < PORTS; p++) start_capture(p);
  rx_sync_lanes();
  watchdog_clocks = 6_000_000;

  // Receive streams: port A's containers to stream 80 and channels 0 to 2, port B's to stream 81 and
  // channels 3 to 5
  rx_stream(80, 6'b000111, 30000);
  rx_stream(81, 6'b111000, 30000);
  table_commit();

  // Transmit streams on both ports from saturated buses. The records received above use IDs below the
  // buses' own, so the controllers win arbitration.
  sched_traffic(30, 3, 2'b11, 100.0);
  window_list(cycle, offsets, 25000, entries);
  start_both_ports(entries, cycle, lead, 0, 0, offsets, streams, base);
  start_can();
  fork
    pause_rx_feed(0, 80);
    pause_rx_feed(1, 81);
  join_none
  wait_until_ns(base + cycle);

  // Commits to every table owner while the traffic runs
  for (int round = 0; round < PAUSE_ROUNDS; round++) begin
    foreach (tables[i]) begin
      pause_commit(tables[i], owners[i]);
      wait_ns(1000 + $urandom_range(3000));
    end
    $display("commit_pause: round %0d done, %0d and %0d containers sent to ports A and B, %0d records", round,
             pause_containers_sent[0], pause_containers_sent[1], pause_records_sent);
  end

  // Stop the traffic and let the queues drain
  pause_feed_stop = 1'b1;
  run_end = time_track.linear_ns;
  stop_traffic();
  wait_until_ns(run_end + 3 * cycle);
  sb.check_slots_until(run_end + cycle);
  check_nothing_left(streams, cycle + lead + 2 * sb.intake_max_ns);
  check_counters(streams);
  rx_drain(3_000_000);
  rx_check_counters(rx_streams);

  // Drops of the run, in the block's counters
  for (int p = 0; p < PORTS; p++) begin
    foreach (reasons[k]) begin
      bit [31:0] value;
      read_counter(STAT_SET_PORT, p, reasons[k], value);
      if (value != 0) begin
        $display("commit_pause: port %0d counts %0d drops of reason %0d", p, value, reasons[k]);
        dropped += int'(value);
      end
    end
  end
  for (int c = 0; c < CHANNELS; c++) begin
    for (int r = DROP_NO_RULE; r <= DROP_TX_QUEUE_FULL; r++) begin
      bit [31:0] value;
      read_counter(STAT_SET_CHANNEL, c, r, value);
      if (value != 0) begin
        $display("commit_pause: channel %0d counts %0d drops of reason %0d", c, value, r);
        dropped += int'(value);
      end
    end
  end
  if (dropped != 0) error($sformatf("commit_pause: %0d frames dropped", dropped));

  for (int c = 0; c < CHANNELS; c++) begin
    $display("commit_pause: channel %0d bus load %0.1f%%, %0d records delivered", c, u_can.bus[c].load_percent(),
             rx_delivered(c));
  end
  if (rx.copies_queued != 3 * pause_records_sent) begin
    error($sformatf("commit_pause: %0d copies queued for %0d records sent to three channels each", rx.copies_queued,
                    pause_records_sent));
  end
  foreach (tables[i]) begin
    $display("commit_pause: longest pause for table %0d (%s): %0d clocks", tables[i], owners[i],
             pause_worst[tables[i]]);
  end
  if (pause_long.size() != 0) begin
    $display("commit_pause: %0d commits paused longer than the 114 clocks of one-clock answers",
             pause_long.size());
  end
  for (int p = 0; p < PORTS; p++) finish_capture(p);
  rx_finish();
endtask
