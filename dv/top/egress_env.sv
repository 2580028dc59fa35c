// CAN egress checks under a large backlog

localparam int EGRESS_ORDER_SETTLE_CLOCKS = 40;
localparam int EGRESS_REPORTED = 12;

// Copies of the listed streams for one channel, in the order CAN egress took them
function automatic void egress_frames(int channel, int streams[$], ref kgw_rx_pkg::rx_tx_entry frames[$]);
  frames.delete();
  foreach (streams[s]) begin
    if (!rx.unpacked.exists(streams[s])) continue;
    foreach (rx.unpacked[streams[s]][i]) begin
      if (rx.unpacked[streams[s]][i].channel == channel) frames.push_back(rx.unpacked[streams[s]][i]);
    end
  end
  frames.sort() with (item.serial);
endfunction

// Clock from which a frame is due at the channel: the launch that the backlog rules gave it, or its arrival
// when that is later or the frame came late or was forwarded locally
function automatic longint egress_due_clock(kgw_rx_pkg::rx_tx_entry entry);
  longint due;
  if (entry.late || entry.local_forward) return entry.certain_clock;
  due = idle_launch_clock(entry.launch);
  return (entry.certain_clock > due) ? entry.certain_clock : due;
endfunction

// Frames due by a clock that still wait for their "done", the one in the controller included
function automatic int egress_waiting(kgw_rx_pkg::rx_tx_entry frames[$], longint due[$], longint at_clock);
  int count = 0;
  foreach (frames[i]) if (due[i] <= at_clock && frames[i].done_clock > at_clock) count++;
  return count;
endfunction

// Every copy delivered once or counted as transmit queue full, and no drop below the backlog limit. The
// backlog held at an arrival is the frames on the channel, less the 32 queued: earlier arrivals that were
// neither dropped nor done before it. Returns the drops and the largest backlog a kept frame joined.
task automatic egress_account(string label, int channel, int streams[$], int limit, bit [31:0] counted_before,
                              output int drops, output int peak);
  kgw_rx_pkg::rx_tx_entry frames[$];
  int times[int];
  bit [31:0] counted;
  int refused = 0;
  int repeats = 0;
  int below_limit = 0;
  int reported = 0;
  drops = 0;
  peak = 0;
  egress_frames(channel, streams, frames);
  foreach (rx.delivered[channel][i]) begin
    int serial = rx.delivered[channel][i].serial;
    times[serial] = times.exists(serial) ? times[serial] + 1 : 1;
  end

  // Copies refused a buffer never reach CAN egress, so the model gives them no arrival clock
  foreach (frames[i]) begin
    int backlog = -kgw_rx_pkg::QUEUE_ENTRIES;
    if (frames[i].arrival_clock == 0) begin
      refused++;
      continue;
    end
    for (int j = 0; j < i; j++) begin
      if (frames[j].arrival_clock == 0 || !times.exists(frames[j].serial)) continue;
      if (frames[j].done_clock >= 0 && frames[j].done_clock < frames[i].arrival_clock) continue;
      backlog++;
    end
    if (times.exists(frames[i].serial)) begin
      if (times[frames[i].serial] > 1) repeats++;
      if (backlog + 1 > peak) peak = backlog + 1;
      continue;
    end
    drops++;
    if (backlog >= limit) continue;
    below_limit++;
    if (reported < EGRESS_REPORTED) begin
      reported++;
      error($sformatf("%s: channel %0d dropped %s, which arrived with %0d frames in the backlog of limit %0d", label,
                      channel, frames[i].describe(), (backlog < 0) ? 0 : backlog, limit));
    end
  end
  if (below_limit > reported) error($sformatf("%s: %0d more frames dropped below the backlog limit", label,
                                              below_limit - reported));

  read_counter(STAT_SET_CHANNEL, channel, DROP_TX_QUEUE_FULL, counted);
  counted -= counted_before;
  $display("%s: channel %0d took %0d frames, delivered %0d, %0d never delivered, %0d counted as transmit queue full",
           label, channel, frames.size() - refused, frames.size() - refused - drops, drops, counted);
  $display("%s: channel %0d backlog reached %0d frames of its limit %0d, %0d frames dropped below the limit", label,
           channel, peak, limit, below_limit);
  if (refused != 0) error($sformatf("%s: %0d copies for channel %0d were refused a buffer", label, refused, channel));
  if (repeats != 0) error($sformatf("%s: channel %0d delivered %0d frames more than once", label, channel, repeats));
  if (counted != 32'(drops)) begin
    error($sformatf("%s: channel %0d never delivered %0d frames and counted %0d as transmit queue full", label,
                    channel, drops, counted));
  end
endtask

// ID order of the offers on one channel. A frame is free to go from its due clock, or from the clock after the
// "done" of the frame of its key before it. An offer made while at most 32 frames are due, the one whose status
// freed the controller included, must take the lowest key of the frames free to go. With more due, only the
// frames past 32 may have a lower key, since the queue holds 32 of them. The count is the largest over the
// settle clocks before the offer, which lets a freed entry be refilled first.
function automatic void egress_order_check(string label, int channel, output int ordered, output int crowded);
  kgw_rx_pkg::rx_tx_entry frames[$] = rx.delivered[channel];
  longint ready[$];
  longint due[$];
  int reported = 0;
  int wrong = 0;
  ordered = 0;
  crowded = 0;
  foreach (frames[i]) begin
    longint free_from = idle_due_clock(frames[i]);
    foreach (frames[j]) begin
      if (frames[j].key == frames[i].key && frames[j].serial < frames[i].serial && frames[j].done_clock >= free_from) begin
        free_from = frames[j].done_clock + 1;
      end
    end
    ready.push_back(free_from);
    due.push_back(egress_due_clock(frames[i]));
  end

  // Count the due frames from their raised launch, because a frame held behind an earlier frame of its key
  // still takes a place in the queue or the backlog and can leave a lower key outside the 32 queued
  foreach (frames[o]) begin
    longint offer = frames[o].offer_clock;
    int most = egress_waiting(frames, due, offer - EGRESS_ORDER_SETTLE_CLOCKS);
    int allowed;
    int lower = 0;
    int lowest = -1;
    foreach (due[i]) begin
      if (due[i] > offer - EGRESS_ORDER_SETTLE_CLOCKS && due[i] < offer) begin
        int count = egress_waiting(frames, due, due[i]);
        if (count > most) most = count;
      end
    end
    allowed = (most > kgw_rx_pkg::QUEUE_ENTRIES) ? most - kgw_rx_pkg::QUEUE_ENTRIES : 0;
    if (allowed == 0) ordered++;
    else crowded++;

    // Lower keys free to go before the offer and offered after it
    foreach (frames[i]) begin
      if (i == o || ready[i] >= offer || frames[i].offer_clock <= offer || frames[i].key >= frames[o].key) continue;
      lower++;
      if (lowest < 0 || frames[i].key < frames[lowest].key) lowest = i;
    end
    if (lower <= allowed) continue;
    wrong++;
    if (reported < EGRESS_REPORTED) begin
      reported++;
      error($sformatf("%s: channel %0d offers %s at clock %0d while %0d lower keys wait, such as %s free from clock %0d, with %0d waiting",
                      label, channel, frames[o].describe(), offer, lower, frames[lowest].describe(), ready[lowest],
                      most));
    end
  end
  if (wrong > reported) error($sformatf("%s: %0d more offers out of ID order", label, wrong - reported));
  $display("%s: channel %0d ID order checked at %0d offers with at most 32 waiting, and bounded at %0d with more",
           label, channel, ordered, crowded);
endfunction

// Queue and backlog of a channel from CHANNEL_STATUS, beside the frames the channel holds by the model
task automatic egress_show(string label, int channel, string when);
  bit [31:0] status;
  reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_CHANNEL_STATUS_0 + channel, status);
  $display("%s: %s, channel %0d holds %0d queued and %0d in the backlog, %0d frames by the model", label, when,
           channel, status[5:0], status[23:16], rx.held_on(channel));
endtask

// Timing, ID order, same-ID order and delivery of one channel, then the model's own checks
task automatic egress_verdict(string label, int channel, int streams[$], int limit, bit [31:0] counted_before,
                              longint drain_ns);
  longint worst_clocks;
  int at_launch;
  int waited;
  int ordered;
  int crowded;
  int drops;
  int peak;
  int pairs;
  rx_drain(drain_ns);
  waited = idle_check(label, channel, worst_clocks, at_launch);
  egress_order_check(label, channel, ordered, crowded);
  pairs = rx.check_same_id_order(channel);
  egress_account(label, channel, streams, limit, counted_before, drops, peak);
  $display("%s: result: %0d frames delivered, worst wait %0d clocks with the controller idle, %0d frames waited, %0d dropped, %0d same-ID pairs, %0d aborts",
           label, rx_delivered(channel), worst_clocks, waited, drops, pairs, rx.aborts_seen[channel]);
  rx_acceptance(label);
endtask

// Base or extended ID whose key no earlier call returned
function automatic ref_frame egress_distinct_record(ref bit used[bit [29:0]]);
  forever begin
    ref_frame record = idle_random_record();
    bit [29:0] key = kgw_rx_pkg::order_key(record.ide, record.id);
    if (used.exists(key)) continue;
    used[key] = 1'b1;
    return record;
  end
endfunction

// Containers of consecutive records, group g holding sizes[g] records for launches[g]. The groups are sent in
// the given order, over the streams in turn, stream s on port s mod 2.
task automatic egress_send_groups(int streams[$], inout bit [15:0] sequence_numbers[$], input ref_frame records[$],
                                  input int sizes[$], input longint launches[$], input int order[$]);
  int first[$];
  int next = 0;
  foreach (sizes[g]) begin
    first.push_back(next);
    next += sizes[g];
  end
  foreach (order[k]) begin
    int g = order[k];
    int s = k % streams.size();
    ref_frame group[$];
    ref_container container;
    group.delete();
    for (int r = 0; r < sizes[g]; r++) group.push_back(records[first[g]+r]);
    container = rx_container(streams[s], sequence_numbers[s], launches[g], group);
    sequence_numbers[s]++;
    rx_send(s % 2, container.bytes);
  end
endtask

// Copies of the listed streams that the model has taken
function automatic int egress_copies(int streams[$]);
  int total = 0;
  foreach (streams[s]) if (rx.unpacked.exists(streams[s])) total += rx.unpacked[streams[s]].size();
  return total;
endfunction

// Wait until the model has taken a number of copies of the listed streams
task automatic egress_wait_copies(string label, int streams[$], int copies, longint limit_ns);
  longint deadline = rx_linear + limit_ns;
  while (egress_copies(streams) < copies && rx_linear < deadline) repeat (20) @(posedge clk);
  if (egress_copies(streams) < copies) begin
    error($sformatf("%s: %0d of %0d copies unpacked after %0d ns", label, egress_copies(streams), copies, limit_ns));
  end
endtask

// Backlog limit of a channel, in the block and in the model
task automatic egress_set_limit(int channel, int limit);
  reg_write(WINDOW_CAN_EGRESS, CAN_EGRESS_BACKLOG_LIMIT_0 + channel, 32'(limit));
  rx.backlog_limit[channel] = limit;
endtask

// Report a channel's deliveries and drops at a fixed interval until a time
task automatic egress_progress(string label, int channel, longint start_ns, longint until_ns, longint every_ns);
  while (time_track.linear_ns < until_ns) begin
    bit [31:0] dropped;
    longint next = time_track.linear_ns + every_ns;
    wait_until_ns((next < until_ns) ? next : until_ns);
    read_counter(STAT_SET_CHANNEL, channel, DROP_TX_QUEUE_FULL, dropped);
    $display("%s: at %0d us, channel %0d delivered %0d frames and holds %0d, %0d counted as transmit queue full",
             label, (time_track.linear_ns - start_ns) / 1000, channel, rx_delivered(channel), rx.held_on(channel),
             dropped);
  end
endtask

// Record of a new key whose filter hash is one of the allowed
function automatic ref_frame egress_record_of_hashes(ref bit used[bit [29:0]], input bit [15:0] allowed);
  forever begin
    ref_frame record = idle_random_record();
    bit [29:0] key = kgw_rx_pkg::order_key(record.ide, record.id);
    if (used.exists(key) || !allowed[kgw_rx_pkg::key_hash(key)]) continue;
    used[key] = 1'b1;
    return record;
  end
endfunction

// One container of the listed records
task automatic egress_send(int stream, inout bit [15:0] sequence_number, input longint launch, input int port,
                           input ref_frame records[$]);
  ref_container container = rx_container(stream, sequence_number, launch, records);
  sequence_number++;
  rx_send(port, container.bytes);
endtask
