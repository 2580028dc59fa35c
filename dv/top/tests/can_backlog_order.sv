// Full container on one channel

localparam int BACKLOG_RECORDS = 123;
localparam int CAN_EGRESS_BACKLOG_LIMIT_0 = 'h008;

// Records without data, so that 123 of them fill a container (1,476 record bytes)
function automatic void backlog_records(bit [28:0] ids[$], ref ref_frame records[$]);
  records.delete();
  for (int i = 0; i < BACKLOG_RECORDS; i++) begin
    bit [28:0] id = ids[$urandom_range(0, ids.size() - 1)];
    records.push_back(rx_record(0, id, id > 29'h7FF, 1'b0, 4'd0));
  end
endfunction

// The copies of one container on one channel, all of one launch time and sent in the order the controller took
// them. The first 32 fill the queue and the others wait in the backlog. The "done" of a frame frees its entry,
// and a first frame of any key in the backlog takes it a few clocks later, while the frame offered next still
// waits for the bus intermission: a lower key aborts it. Every frame sent is therefore the lowest key of 32 the
// queue may hold. None of the first 32 still waiting has a lower key, and the refilled frames still waiting, one
// per "done" less those sent, fit among the backlog frames at or above its key. The first frame is offered
// within one clock of its launch and every later one within one clock of the status, done or abort, that freed
// the controller.
task automatic backlog_check_channel(string label, int stream, int first_copy, int channel, ref ref_frame records[$],
                                     output int in_order, output int timed);
  kgw_rx_pkg::rx_tx_entry copies[$];
  int index_of[int];
  bit sent[int];
  int position = 0;
  int from_backlog = 0;
  kgw_rx_pkg::rx_tx_entry previous;
  in_order = 0;
  timed = 0;

  // Clear the handle here, because the simulator keeps a task's uninitialized class handle from its last call
  previous = null;
  for (int r = 0; r < records.size(); r++) begin
    kgw_rx_pkg::rx_tx_entry copy = rx.unpacked[stream][first_copy + r * $countones(rx.map[stream].channel_mask)
                                                        + $countones(rx.map[stream].channel_mask & ((6'd1 << channel) - 6'd1))];
    copies.push_back(copy);
    index_of[copy.serial] = r;
  end
  foreach (rx.delivered[channel][i]) begin
    kgw_rx_pkg::rx_tx_entry entry = rx.delivered[channel][i];
    int refilled = (position < records.size() - kgw_rx_pkg::QUEUE_ENTRIES) ? position
                   : records.size() - kgw_rx_pkg::QUEUE_ENTRIES;
    int room = 0;
    int lower = -1;
    int r;
    if (!index_of.exists(entry.serial)) continue;
    r = index_of[entry.serial];

    // Lower keys or earlier frames of the key still waiting, and room for the refilled frames
    foreach (copies[k]) begin
      if (sent.exists(k) || k == r) continue;
      if (copies[k].key < entry.key || (copies[k].key == entry.key && k < r)) begin
        if (k < kgw_rx_pkg::QUEUE_ENTRIES || copies[k].key == entry.key) lower = k;
      end
      if (k >= kgw_rx_pkg::QUEUE_ENTRIES && copies[k].key >= entry.key) room++;
    end
    if (r >= kgw_rx_pkg::QUEUE_ENTRIES) room++;
    if (position >= records.size()) begin
      error($sformatf("%s: channel %0d sent record %0d after all %0d", label, channel, r, records.size()));
    end else if (lower >= 0) begin
      error($sformatf("%s: channel %0d sent record %0d (%s) as frame %0d while record %0d (%s) waits in the queue or comes first in its ID",
                      label, channel, r, entry.describe(), position, lower, copies[lower].describe()));
    end else if (refilled - from_backlog > room) begin
      error($sformatf("%s: channel %0d sent record %0d (%s) as frame %0d, when %0d refilled frames wait and only %0d backlog frames have a key at or above it",
                      label, channel, r, entry.describe(), position, refilled - from_backlog, room));
    end else begin
      in_order++;
    end
    sent[r] = 1'b1;
    if (r >= kgw_rx_pkg::QUEUE_ENTRIES) from_backlog++;
    if (previous == null) begin
      if (entry.timing != kgw_rx_pkg::OFFER_AT_LAUNCH || entry.offer_clock > entry.expected_clock) begin
        error($sformatf("%s: channel %0d first frame %s offered at clock %0d as %s, launch clock %0d", label, channel,
                        entry.describe(), entry.offer_clock, entry.timing.name(), entry.eligible_clock));
      end else begin
        timed++;
      end
    end else if (entry.timing != kgw_rx_pkg::OFFER_AFTER_STATUS || entry.offer_clock > entry.expected_clock) begin
      error($sformatf("%s: channel %0d offers %s at clock %0d as %s, the status before it at %0d", label, channel,
                      entry.describe(), entry.offer_clock, entry.timing.name(), entry.expected_clock - 1));
    end else begin
      timed++;
    end
    previous = entry;
    position++;
  end
  if (position != records.size()) begin
    error($sformatf("%s: channel %0d sent %0d of the %0d records", label, channel, position, records.size()));
  end
  $display("%s: channel %0d sent %0d of %0d records, %0d in an order the queue allows, %0d within one clock of launch or status",
           label, channel, position, records.size(), in_order, timed);
endtask

// Send a full container for one channel and wait until every copy has gone
task automatic backlog_run(string label, int stream, int channel, bit [15:0] sequence_number, longint launch_after_ns,
                           output int in_order, output int timed);
  bit [28:0] ids[$] = '{29'h0A0, 29'h123, 29'h3C0, 29'h055, 29'h7F0, 29'h1ABCDE5, 29'h00312345, 29'h200, 29'h201};
  ref_frame records[$];
  ref_container container;
  int first_copy = rx.unpacked[stream].size();
  longint sent_ns = rx_linear;
  bit [31:0] status;
  backlog_records(ids, records);
  container = rx_container(stream, sequence_number, rx_linear + launch_after_ns, records);
  rx_send(0, container.bytes);
  $display("%s: %0d records for channel %0d, launching %0d us after the container is sent", label, records.size(),
           channel, launch_after_ns / 1000);

  // Queue and backlog before the launch
  wait_ns(launch_after_ns / 2);
  reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_CHANNEL_STATUS_0 + channel, status);
  $display("%s: before the launch, %0d queued and %0d in the backlog, model %0d and %0d", label, status[5:0],
           status[23:16], rx.queued_count(channel), rx.backlog_count(channel));
  if (status[5:0] != 6'(rx.queued_count(channel)) || status[23:16] != 8'(rx.backlog_count(channel))) begin
    error($sformatf("%s: channel %0d status 0x%08h, model %0d queued and %0d in the backlog", label, channel, status,
                    rx.queued_count(channel), rx.backlog_count(channel)));
  end
  rx_drain(3_000_000);
  backlog_check_channel(label, stream, first_copy, channel, records, in_order, timed);
endtask

task automatic test_can_backlog_order();
  int stream = 80;
  int streams[$] = '{80};
  int in_order;
  int timed;
  $display("can_backlog_order: a container of 123 records for channel 2, all launching together");
  rx_bring_up(10.0e6, 10.0e6);
  rx_stream(stream, 6'b000100, 0);
  table_commit();
  backlog_run("can_backlog_order", stream, 2, 16'd1, 200_000, in_order, timed);
  rx_acceptance("can_backlog_order");
  rx_wrap_up(streams, 1_000_000);
endtask
