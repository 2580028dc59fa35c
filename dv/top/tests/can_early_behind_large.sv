// Early frames behind a large container

// Clock and monotonic count of one edge of the receive model, to find the clock of any launch time
longint    idle_reference_clock;
bit [31:0] idle_reference_count;

task automatic idle_calibrate();
  @(negedge clk);
  idle_reference_clock = rx.clock;
  idle_reference_count = rx.monotonic_now;
endtask

// Clock in which a launch time makes a frame due. The count must run without steps from the reference edge,
// 3 ns a clock, and the model marks a frame due in the clock after the edge whose count reached its launch.
function automatic longint idle_launch_clock(bit [31:0] launch);
  longint difference = longint'($signed(launch - idle_reference_count));
  longint clocks;
  if (difference >= 0) clocks = (difference + kgw_rx_pkg::CLOCK_NS - 1) / kgw_rx_pkg::CLOCK_NS;
  else clocks = -((-difference) / kgw_rx_pkg::CLOCK_NS);
  return idle_reference_clock + clocks + 1;
endfunction

// Clock from which a frame must reach an idle controller: its own launch, or its arrival when it came late or
// was forwarded locally. A launch that the backlog rules moved later does not count.
function automatic longint idle_due_clock(kgw_rx_pkg::rx_tx_entry entry);
  longint due;
  if (entry.late || entry.local_forward) return entry.certain_clock;
  due = idle_launch_clock(entry.own_launch);
  return (entry.certain_clock > due) ? entry.certain_clock : due;
endfunction

// Frame that an earlier frame of its key still holds back at a clock, as same-ID order requires
function automatic bit idle_key_blocked(int channel, kgw_rx_pkg::rx_tx_entry entry, longint at_clock);
  foreach (rx.delivered[channel][i]) begin
    kgw_rx_pkg::rx_tx_entry other = rx.delivered[channel][i];
    if (other.key == entry.key && other.serial < entry.serial && other.offer_clock >= at_clock) return 1'b1;
  end
  return 1'b0;
endfunction

// Idle controller over every frame delivered on a channel, from the frames' own launch times. The controller is
// idle from the clock after a status until the next header offer. In every such gap, each frame that is due and
// not held back by an earlier frame of its key must see a header offered by the latest of its due clock, the
// clock after the status and the clock by which the backlog rules surely queue it. Gaps are taken between the
// spans from a frame's first offer to its "done", so with aborts the gaps inside a span are not checked.
// Returns the frames that waited.
function automatic int idle_check(string label, int channel, output longint worst_clocks, output int at_launch);
  kgw_rx_pkg::rx_tx_entry frames[$] = rx.delivered[channel];
  longint waited[$];
  longint due[$];
  int order[$];
  int mismatches = 0;
  int late_frames = 0;
  int reported = 0;
  longint covered = -1;
  longint answer_min = -1;
  longint answer_max = -1;
  worst_clocks = 0;
  at_launch = 0;

  // Due clocks, checked against the model where it kept the frame's own launch
  foreach (frames[i]) begin
    kgw_rx_pkg::rx_tx_entry entry = frames[i];
    longint answer = entry.done_clock - entry.offer_clock;
    due.push_back(idle_due_clock(entry));
    waited.push_back(0);
    order.push_back(i);
    if (!entry.late && !entry.local_forward && entry.launch == entry.own_launch && entry.eligible_clock >= 0 &&
        idle_launch_clock(entry.own_launch) != entry.eligible_clock) begin
      mismatches++;
    end
    if (entry.offer_clock <= due[i]) at_launch++;
    if (answer_min < 0 || answer < answer_min) answer_min = answer;
    if (answer > answer_max) answer_max = answer;
  end
  if (mismatches != 0) error($sformatf("%s: the launch clocks of %0d frames disagree with the receive model", label,
                                       mismatches));
  order.sort() with (frames[item].offer_clock);

  // Walk the gaps between busy spans
  foreach (order[k]) begin
    kgw_rx_pkg::rx_tx_entry next = frames[order[k]];
    if (next.offer_clock > covered + 1) begin
      foreach (frames[i]) begin
        longint bound = (due[i] > covered + 1) ? due[i] : covered + 1;
        if (frames[i].queued_clock > bound) bound = frames[i].queued_clock;
        if (frames[i].offer_clock < next.offer_clock || due[i] >= next.offer_clock) continue;
        if (idle_key_blocked(channel, frames[i], next.offer_clock)) continue;
        if (next.offer_clock > bound) waited[i] += next.offer_clock - bound;
      end
    end
    if (next.done_clock > covered) covered = next.done_clock;
  end

  // Report every frame that waited while the controller was idle
  foreach (frames[i]) begin
    if (waited[i] == 0) continue;
    late_frames++;
    if (waited[i] > worst_clocks) worst_clocks = waited[i];
    if (reported < 12) begin
      reported++;
      error($sformatf("%s: channel %0d offers %s at clock %0d, due at clock %0d, after %0d clocks of idle controller",
                      label, channel, frames[i].describe(), frames[i].offer_clock, due[i], waited[i]));
    end
  end
  if (late_frames > reported) error($sformatf("%s: %0d more frames waited while the controller was idle", label,
                                              late_frames - reported));
  $display("%s: channel %0d delivered %0d frames, %0d offered by their own launch clock, %0d waited while the controller was idle",
           label, channel, frames.size(), at_launch, late_frames);
  $display("%s: worst wait %0d clocks (%0d ns), controller answered done %0d to %0d clocks after the header offer, %0d aborts",
           label, worst_clocks, worst_clocks * kgw_rx_pkg::CLOCK_NS, answer_min, answer_max, rx.aborts_seen[channel]);
  if (frames.size() > 0 && (answer_min < 2 || answer_max > 30)) begin
    error($sformatf("%s: the controller answered in %0d to %0d clocks, outside the 2 to 30 of this case", label,
                    answer_min, answer_max));
  end
  return late_frames;
endfunction

// Queue and backlog of a channel, from CHANNEL_STATUS and from the model
task automatic idle_show_channel(string label, int channel, string when);
  bit [31:0] status;
  reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_CHANNEL_STATUS_0 + channel, status);
  $display("%s: %s, channel %0d holds %0d queued, %0d in the backlog of %0d keys (model %0d, %0d, %0d keys)", label,
           when, channel, status[5:0], status[23:16], status[31:24], rx.queued_count(channel),
           rx.backlog_count(channel), rx.backlog_keys(channel));
endtask

// Every frame of a channel delivered once, none dropped by the statistics registers, equal keys in order
task automatic idle_check_delivery(string label, int channel, int expected);
  bit [31:0] value;
  int pairs = rx.check_same_id_order(channel);
  read_counter(STAT_SET_CHANNEL, channel, DROP_TX_QUEUE_FULL, value);
  $display("%s: channel %0d sent %0d of %0d frames, %0d counted as transmit queue full (model %0d), %0d same-ID pairs",
           label, channel, rx_delivered(channel), expected, value, rx.tx_queue_full[channel], pairs);
  if (value != 0) error($sformatf("%s: channel %0d counted %0d frames dropped as transmit queue full", label, channel,
                                  value));
  if (rx_delivered(channel) != expected) error($sformatf("%s: channel %0d sent %0d of %0d frames", label, channel,
                                                         rx_delivered(channel), expected));
endtask

// Classic record without data and with a random base or extended ID
function automatic ref_frame idle_random_record();
  bit ide = $urandom_range(0, 1);
  bit [28:0] id = ide ? 29'($urandom) : 29'($urandom_range(0, 'h7FF));
  return rx_record(0, id, ide, 1'b0, 4'd0);
endfunction

// Wait until the model has unpacked a number of copies of a stream
task automatic idle_wait_unpacked(string label, int stream, int copies);
  longint deadline = rx_linear + 100_000;
  while (rx.unpacked[stream].size() < copies && rx_linear < deadline) @(posedge clk);
  if (rx.unpacked[stream].size() < copies) error($sformatf("%s: stream %0d unpacked %0d of %0d copies", label, stream,
                                                           rx.unpacked[stream].size(), copies));
endtask

task automatic test_can_early_behind_large();
  int channel = 2;
  int large_stream = 88;
  int early_stream = 89;
  int streams[$] = '{88, 89};
  int large_count = $urandom_range(40, 123);
  int early_count;
  ref_frame records[$];
  ref_container container;
  longint large_launch;
  longint early_launch;
  longint worst_clocks;
  int at_launch;
  int moved = 0;

  // Keep the backlog below its limit of 96 frames with the 32 queued, so that no frame is dropped at the limit
  early_count = $urandom_range(1, (large_count > 108) ? 127 - large_count : 19);
  $display("can_early_behind_large: channel 2 takes a container of %0d records launching 600 us after its container",
           large_count);
  $display("can_early_behind_large: time, and 6 us later one of %0d records launching 100 us after its own; the", early_count);
  $display("can_early_behind_large: controller answers done within 2 to 30 clocks, so it is idle at every launch");
  rx_bring_up(2.0e9, 2.0e9);
  rx_stream(large_stream, 6'(1 << channel), 600_000);
  rx_stream(early_stream, 6'(1 << channel), 100_000);
  table_commit();
  idle_calibrate();

  // Send the large container and let it arrive
  repeat (large_count) records.push_back(idle_random_record());
  large_launch = rx_linear + 600_000;
  container = rx_container(large_stream, 16'd1, rx_linear, records);
  rx_send(0, container.bytes);
  idle_wait_unpacked("can_early_behind_large", large_stream, large_count);

  // Send the early container 6 us after the large one arrived
  wait_ns(6000);
  records.delete();
  repeat (early_count) records.push_back(idle_random_record());
  early_launch = rx_linear + 100_000;
  container = rx_container(early_stream, 16'd1, rx_linear, records);
  rx_send(1, container.bytes);
  idle_wait_unpacked("can_early_behind_large", early_stream, early_count);
  wait_ns(2000);
  idle_show_channel("can_early_behind_large", channel, "after both containers");
  foreach (rx.unpacked[early_stream][i]) begin
    if (rx.unpacked[early_stream][i].launch != rx.unpacked[early_stream][i].own_launch) moved++;
  end
  $display("can_early_behind_large: launches at %0d and %0d ns, the model's backlog rules move %0d early frames later",
           large_launch, early_launch, moved);

  // Let both launches pass and every frame leave
  wait_until_ns(early_launch + 20_000);
  $display("can_early_behind_large: 20 us after the early launch, %0d frames sent", rx_delivered(channel));
  wait_until_ns(large_launch + 20_000);
  rx_drain(3_000_000);
  void'(idle_check("can_early_behind_large", channel, worst_clocks, at_launch));
  idle_check_delivery("can_early_behind_large", channel, large_count + early_count);
  rx_acceptance("can_early_behind_large");
  rx_wrap_up(streams, 1_000_000);
endtask
