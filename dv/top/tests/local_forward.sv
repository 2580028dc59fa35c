// Local CAN-to-CAN forwarding

localparam bit [15:0] WINDOW_CAN_EGRESS = 16'hB000;
localparam int CAN_EGRESS_LATE_COUNT = 'h001;
localparam int CAN_EGRESS_BACKLOG_CAP_0 = 'h008;
localparam int CAN_EGRESS_CHANNEL_STATUS_0 = 'h010;
localparam int BUFFER_FREE_CELLS = 'h001;
localparam int BUFFER_FREE_SHARED = 'h002;
localparam int BUFFER_RESERVED_SUM = 'h003;
localparam int BUFFER_REFUSED = 'h005;
localparam int STAT_LATE = 42;

ref_can_egress egress_model;
longint        tx_offer_ns[CHANNELS];
longint        forward_latency_max_ns;
int            forward_handovers;
int            review_forward_beside_blocked;

// Frames handed to the controllers and the model entries they matched, until their status
can_frame         controller_frames[$];
ref_forward_entry controller_entries[$];

// Hand one frame to the block as the controller of a channel
task automatic hand_over(int channel, bit [28:0] id, bit ide, bit fdf, bit [3:0] dlc);
  u_can.bus[channel].controller.on_receive(make_can_frame(channel, id, ide, fdf, dlc));
endtask

// Stop every traffic node of every bus while the controllers keep running
task automatic stop_traffic();
  for (int c = 0; c < CHANNELS; c++) begin
    foreach (u_can.bus[c].nodes[i]) begin
      if (u_can.bus[c].nodes[i] != u_can.bus[c].controller) u_can.bus[c].nodes[i].stop_ns = $realtime;
    end
  end
endtask

// First clock of each header offer, and the statuses of frames in the controllers
task automatic watch_transmit();
  bit offering[CHANNELS];
  forever begin
    @(posedge clk);
    for (int c = 0; c < CHANNELS; c++) begin
      if (rst_n !== 1'b1) begin
        offering[c] = 1'b0;
        continue;
      end
      if (can_tx_valid[c] === 1'b1 && can_tx_first[c] === 1'b1 && !offering[c]) begin
        offering[c] = 1'b1;
        tx_offer_ns[c] = time_track.linear_ns;
      end
      if (can_tx_valid[c] === 1'b1 && can_tx_first[c] === 1'b1 && can_tx_ready[c] === 1'b1) offering[c] = 1'b0;
    end
    settle_statuses();
  end
endtask

// Done frames leave the model's store, aborted ones compete again
function automatic void settle_statuses();
  can_frame frames[$];
  ref_forward_entry entries[$];
  egress_model.now_ns = time_track.linear_ns;
  foreach (controller_frames[i]) begin
    if (controller_frames[i].done) egress_model.status(controller_entries[i], 1'b1);
    else if (controller_frames[i].aborted) egress_model.status(controller_entries[i], 1'b0);
    else begin
      frames.push_back(controller_frames[i]);
      entries.push_back(controller_entries[i]);
    end
  end
  controller_frames = frames;
  controller_entries = entries;
endfunction

// Check every frame at the transmit handover of one channel against the model
task automatic watch_handover(int channel);
  can_frame frame;
  forever begin
    ref_forward_entry entry;
    string problem;
    u_can.bus[channel].controller.taken_mailbox.get(frame);
    settle_statuses();
    entry = egress_model.handover(channel, frame.id, frame.ide, frame.fdf, frame.brs, frame.esi, frame.dlc,
                                  frame.data, tx_offer_ns[channel], problem);
    if (entry == null) begin
      error($sformatf("channel %0d handover: %s", channel, problem));
      continue;
    end
    forward_handovers++;

    // Count a forward sent while another channel is held past its backlog limit
    for (int other = 0; other < CHANNELS; other++) begin
      if (other != channel && egress_model.dropped[other] > 0 && egress_model.held_count(other) > 0) begin
        review_forward_beside_blocked++;
        break;
      end
    end
    if (tx_offer_ns[channel] - entry.arrival_ns > forward_latency_max_ns) begin
      forward_latency_max_ns = tx_offer_ns[channel] - entry.arrival_ns;
    end
    controller_frames.push_back(frame);
    controller_entries.push_back(entry);
  end
endtask

// Pass every forwarded frame the classifier model accepted to the egress model
task automatic feed_forwards();
  forever begin
    @(posedge clk);
    while (sb.forwarded.size() > 0) begin
      ref_frame frame = sb.forwarded.pop_front();
      bit [5:0] drops = egress_model.forward(frame);
      for (int c = 0; c < CHANNELS; c++) begin
        if (drops[c]) begin
          sb.counters.count_channel(c, DROP_TX_QUEUE_FULL);
          $display("tb: %s for channel %0d is over the backlog cap", frame.describe(), c);
        end
      end
    end
  end
endtask

task automatic start_forward_checks();
  egress_model = new();
  for (int c = 0; c < CHANNELS; c++) begin
    automatic int channel = c;
    u_can.bus[c].controller.taken_mailbox = new();
    fork
      watch_handover(channel);
    join_none
  end
  fork
    watch_transmit();
    feed_forwards();
  join_none
endtask

task automatic set_backlog_cap(int channel, int cap);
  reg_write(WINDOW_CAN_EGRESS, CAN_EGRESS_BACKLOG_CAP_0 + channel, 32'(cap));
  egress_model.backlog_cap[channel] = cap;
endtask

// Frames held by a channel of CAN egress, queued and in the backlog, against the model
task automatic check_held(int channel);
  bit [31:0] status;
  int queued = egress_model.queued_count(channel);
  int backlog = egress_model.held_count(channel) - queued;
  reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_CHANNEL_STATUS_0 + channel, status);
  if (status[5:0] != 6'(queued) || status[23:16] != 8'(backlog)) begin
    error($sformatf("channel %0d holds %0d queued and %0d in the backlog, model %0d and %0d", channel, status[5:0],
                    status[23:16], queued, backlog));
  end
  $display("tb: channel %0d holds %0d queued and %0d in the backlog, model %0d and %0d", channel, status[5:0],
           status[23:16], queued, backlog);
endtask

// Check the transmit counters of every channel against the model (frames out, queue-full drops, no late frame)
task automatic check_forward_counters();
  bit [31:0] value;
  for (int c = 0; c < CHANNELS; c++) begin
    read_counter(STAT_SET_CHANNEL, c, STAT_FRAMES_OUT, value);
    if (value != egress_model.delivered[c]) begin
      error($sformatf("channel %0d frames out is %0d, model %0d", c, value, egress_model.delivered[c]));
    end
    read_counter(STAT_SET_CHANNEL, c, DROP_TX_QUEUE_FULL, value);
    if (value != sb.counters.channel_count(c, DROP_TX_QUEUE_FULL)) begin
      error($sformatf("channel %0d queue-full drops are %0d, model %0d", c, value,
                      sb.counters.channel_count(c, DROP_TX_QUEUE_FULL)));
    end
    read_counter(STAT_SET_CHANNEL, c, STAT_LATE, value);
    if (value != 0) error($sformatf("channel %0d counted %0d late frames", c, value));
  end
  reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_LATE_COUNT, value);
  if (value != 0) error($sformatf("LATE_COUNT is %0d", value));
  $display("tb: transmit counters compared, %0d frames handed over, worst offer %0d ns after the handover",
           forward_handovers, forward_latency_max_ns);
endtask

// Every forwarded frame of the listed channels has been sent
task automatic check_forwards_sent(int channels[$]);
  settle_statuses();
  foreach (channels[i]) begin
    int c = channels[i];
    foreach (egress_model.held[c][j]) begin
      error($sformatf("channel %0d never sent %s, handed over at %0d ns", c, egress_model.held[c][j].frame.describe(),
                      egress_model.held[c][j].arrival_ns));
    end
  end
endtask

// Cell count back to 2,048 once the block is idle
task automatic check_cells_full(string label);
  bit [31:0] free_cells;
  for (int poll = 0; poll < 20; poll++) begin
    reg_read(WINDOW_BUFFER, BUFFER_FREE_CELLS, free_cells);
    if (free_cells == 2048) break;
    wait_ns(2000);
  end
  $display("%s: %0d free cells", label, free_cells);
  if (free_cells != 2048) error($sformatf("%s: %0d free cells once idle, expected 2048", label, free_cells));
endtask

task automatic test_local_forward();
  int all_channels[$] = '{0, 1, 2, 3, 4, 5};
  int none[$];
  longint run_ns = 800_000;
  $display("local_forward: pairs 0 to 1 and 1 to 0, channel 2 to 3, 4 and 5, channel 4 to 2, channel 5 to 0 and 1");
  bring_up();
  watchdog_clocks = 1_500_000;
  start_forward_checks();

  add_exact_rule(0, 1'b0, 29'h100, stream_action(-1, 6'b000010));
  add_exact_rule(0, 1'b0, 29'h101, stream_action(-1, 6'b000010));
  add_exact_rule(1, 1'b0, 29'h110, stream_action(-1, 6'b000001));
  add_exact_rule(2, 1'b1, 29'h1ABCDE0, stream_action(-1, 6'b111000));
  add_masked_rule(0, 4, 1'b0, 29'h140, {3'b111, 1'b1, 29'h7F0}, stream_action(-1, 6'b000100));
  add_exact_rule(5, 1'b0, 29'h150, stream_action(-1, 6'b000011));
  table_commit();

  // Forwarded frames compete with local traffic of lower IDs on the destination buses, and no bus goes past
  // about 80% load with the frames forwarded onto it
  for (int c = 0; c < CHANNELS; c++) u_can.bus[c].set_rates(1.0e6, 5.0e6);
  void'(u_can.bus[0].add_periodic(29'h100, 1'b0, 1'b1, 1'b1, 8, 300000.0, 1000.0));
  void'(u_can.bus[0].add_periodic(29'h101, 1'b0, 1'b1, 1'b1, 9, 400000.0, 9000.0));
  void'(u_can.bus[0].add_periodic(29'h020, 1'b0, 1'b0, 1'b0, 4, 1000000.0, 4000.0));
  void'(u_can.bus[1].add_periodic(29'h110, 1'b0, 1'b1, 1'b1, 9, 300000.0, 3000.0));
  u_can.bus[1].add_periodic_load(10.0, 29'h030, 2, 1'b0, 50);
  void'(u_can.bus[2].add_periodic(29'h1ABCDE0, 1'b1, 1'b1, 1'b1, 15, 600000.0, 5000.0));
  void'(u_can.bus[3].add_periodic(29'h040, 1'b0, 1'b0, 1'b0, 4, 400000.0, 2000.0));
  u_can.bus[4].add_periodic_load(40.0, 29'h140, 4, 1'b0, 50);
  void'(u_can.bus[5].add_periodic(29'h150, 1'b0, 1'b1, 1'b1, 2, 400000.0, 7000.0));
  for (int c = 0; c < CHANNELS; c++) u_can.bus[c].start();

  for (longint t = 200_000; t <= run_ns; t += 200_000) begin
    wait_ns(200_000);
    $display("local_forward: %0d us, %0d frames handed over, %0d errors", t / 1000, forward_handovers,
             tb_errors + sb.errors);
  end
  stop_traffic();
  $display("local_forward: traffic stopped, draining");
  wait_ns(250_000);

  check_forwards_sent(all_channels);
  for (int c = 0; c < CHANNELS; c++) check_held(c);
  check_forward_counters();
  check_counters(none);
  check_cells_full("local_forward");
  if (forward_handovers < 12) error($sformatf("local_forward: only %0d frames forwarded", forward_handovers));
  for (int c = 0; c < CHANNELS; c++) begin
    $display("local_forward: channel %0d sent %0d forwarded frames", c, egress_model.delivered[c]);
    if (egress_model.delivered[c] == 0) error($sformatf("local_forward: channel %0d received no forwarded frame", c));
  end
endtask
