// Due frames first

localparam longint DUE_FIRST_FORWARD_WINDOW_NS = 3000;

longint due_first_handover_ns[bit [29:0]];

// Pass every frame that CAN ingress forwards to the receive model
task automatic due_first_feed_forwards();
  forever begin
    @(posedge clk);
    while (sb.forwarded.size() > 0) begin
      ref_frame frame = sb.forwarded.pop_front();
      due_first_handover_ns[kgw_rx_pkg::order_key(frame.ide, frame.id)] = frame.handover_ns;
      for (int c = 0; c < CHANNELS; c++) begin
        if (frame.forward_mask[c]) rx.forward_local(frame, c, DUE_FIRST_FORWARD_WINDOW_NS);
      end
    end
  end
endtask

// Classic record with an ID drawn from a list, or a fixed ID at chosen positions
function automatic ref_frame due_first_record(int position, bit [28:0] ids[$], int fixed_at[$], bit [28:0] fixed_id);
  bit [28:0] id = ids[$urandom_range(0, ids.size() - 1)];
  foreach (fixed_at[k]) if (fixed_at[k] == position) id = fixed_id;
  return rx_record(0, id, id > 29'h7FF, 1'b0, 4'($urandom_range(0, 8)));
endfunction

// Every frame sent once, equal IDs in arrival order, and every due frame offered on time
function automatic void due_first_check(int channel, int expected, int late_stream, longint late_launch,
                                        longint due_launch, bit [29:0] waiting_keys[$]);
  int last_serial[bit [29:0]];
  int timed = 0;
  foreach (rx.delivered[channel][i]) begin
    kgw_rx_pkg::rx_tx_entry entry = rx.delivered[channel][i];
    longint bound_ns;
    bit waits = 1'b0;
    if (last_serial.exists(entry.key) && last_serial[entry.key] >= entry.serial) begin
      error($sformatf("can_due_first: %s sent after a later frame with its ID", entry.describe()));
    end
    last_serial[entry.key] = entry.serial;
    if (entry.stream == late_stream) continue;

    // A frame that repeats an ID of the held container waits for that container, as its ID order requires
    foreach (waiting_keys[k]) if (waiting_keys[k] == entry.key) waits = 1'b1;
    if (waits) begin
      if (entry.offer_ns < late_launch) begin
        error($sformatf("can_due_first: %s offered at %0d ns, before the held frames with its ID launch at %0d ns",
                        entry.describe(), entry.offer_ns, late_launch));
      end
      continue;
    end

    // Within one clock of the launch time on an idle channel, else soon after the channel went idle
    if (entry.local_forward) begin
      longint handover_ns = due_first_handover_ns[entry.key];
      bound_ns = handover_ns + DUE_FIRST_FORWARD_WINDOW_NS;
      if (entry.idle_ns + 16 * kgw_rx_pkg::CLOCK_NS > bound_ns) bound_ns = entry.idle_ns + 16 * kgw_rx_pkg::CLOCK_NS;
    end else if (due_launch >= entry.idle_ns + 8 * kgw_rx_pkg::CLOCK_NS) begin
      bound_ns = due_launch + 3 * kgw_rx_pkg::CLOCK_NS;
      if (entry.offer_ns < due_launch) begin
        error($sformatf("can_due_first: %s offered at %0d ns, before its launch time %0d", entry.describe(),
                        entry.offer_ns, due_launch));
      end
    end else begin
      bound_ns = entry.idle_ns + 16 * kgw_rx_pkg::CLOCK_NS;
    end
    timed++;
    $display("can_due_first: %s offered at %0d ns, bound %0d ns", entry.describe(), entry.offer_ns, bound_ns);
    if (entry.offer_ns < 0 || entry.offer_ns > bound_ns) begin
      error($sformatf("can_due_first: %s offered at %0d ns, %0d ns past its bound", entry.describe(), entry.offer_ns,
                      entry.offer_ns - bound_ns));
    end
  end
  if (rx_delivered(channel) != expected) begin
    error($sformatf("can_due_first: channel %0d sent %0d frames, expected %0d", channel, rx_delivered(channel), expected));
  end
  if (timed == 0) error($sformatf("can_due_first: channel %0d sent no due frame", channel));
  $display("can_due_first: channel %0d sent %0d of %0d frames, %0d due frames timed", channel, rx_delivered(channel),
           expected, timed);
endfunction

task automatic test_can_due_first();
  int streams[$] = '{74, 75, 76, 77};
  bit [28:0] late_ids[$] = '{29'h100, 29'h180, 29'h200, 29'h280, 29'h300, 29'h0C0, 29'h1ABCDE5};
  // The due IDs are none of the held IDs, which would hold them behind the held frames of their ID
  bit [28:0] due_ids[$] = '{29'h014, 29'h251, 29'h7A0, 29'h1F000004};
  bit [28:0] due_repeat_ids[$] = '{29'h014, 29'h123, 29'h7A0};
  bit [29:0] none[$];
  int none_at[$];
  int twice_at[$] = '{5, 30};
  bit [29:0] repeated[$] = '{kgw_rx_pkg::order_key(1'b0, 29'h123)};
  int rule_streams[$];
  longint start_ns;
  longint due_launch;
  $display("can_due_first: 40 frames launching 3 ms later fill the queues and part of the backlogs of channels 3 and 4,");
  $display("can_due_first: then a container of a shorter latency and a local forward for each must go out on time;");
  $display("can_due_first: on channel 4 one ID of the due container repeats an ID of the held one");
  rx_bring_up(10.0e6, 10.0e6);
  watchdog_clocks = 2_500_000;
  rx_stream(74, 6'b001000, 3_000_000);
  rx_stream(75, 6'b001000, 100_000);
  rx_stream(76, 6'b010000, 3_000_000);
  rx_stream(77, 6'b010000, 100_000);
  add_exact_rule(0, 1'b0, 29'h7F0, stream_action(-1, 6'b001000));
  add_exact_rule(0, 1'b0, 29'h7F3, stream_action(-1, 6'b010000));
  table_commit();
  fork
    due_first_feed_forwards();
  join_none

  // Send the held containers, 40 frames each, with two frames of ID 0x123 on channel 4
  start_ns = rx_linear;
  begin
    ref_frame records[$];
    ref_container container;
    for (int i = 0; i < 40; i++) records.push_back(due_first_record(i, late_ids, none_at, 29'h0));
    container = rx_container(74, 16'd1, start_ns, records);
    rx_send(0, container.bytes);
    records.delete();
    for (int i = 0; i < 40; i++) records.push_back(due_first_record(i, late_ids, twice_at, 29'h123));
    container = rx_container(76, 16'd1, start_ns, records);
    rx_send(1, container.bytes);
  end
  wait_ns(20000);

  // Send the due containers, launching 100 us after their container time
  due_launch = rx_linear + 100_000;
  begin
    ref_frame records[$];
    ref_container container;
    foreach (due_ids[i]) records.push_back(rx_record(0, due_ids[i], due_ids[i] > 29'h7FF, 1'b0, 4'd8));
    container = rx_container(75, 16'd1, due_launch - 100_000, records);
    rx_send(0, container.bytes);
    records.delete();
    foreach (due_repeat_ids[i]) records.push_back(rx_record(0, due_repeat_ids[i], 1'b0, 1'b0, 4'd8));
    container = rx_container(77, 16'd1, due_launch - 100_000, records);
    rx_send(1, container.bytes);
  end

  // Forward one frame to each channel before the due containers launch
  wait_ns(40000);
  hand_over(0, 29'h7F0, 1'b0, 1'b0, 4'd4);
  wait_ns(300);
  hand_over(0, 29'h7F3, 1'b0, 1'b0, 4'd4);

  wait_until_ns(due_launch + 200_000);
  for (int c = 3; c <= 4; c++) begin
    bit [31:0] status;
    reg_read(WINDOW_CAN_EGRESS, CAN_EGRESS_CHANNEL_STATUS_0 + c, status);
    $display("can_due_first: channel %0d after the due frames: %0d sent, status 0x%08h, %0d entries given back", c,
             rx_delivered(c), status, rx.given_back);
  end
  wait_until_ns(start_ns + 3_000_000);
  rx_wrap_up(streams, 1_500_000);
  due_first_check(3, 40 + due_ids.size() + 1, 74, start_ns + 3_000_000, due_launch, none);
  due_first_check(4, 40 + due_repeat_ids.size() + 1, 76, start_ns + 3_000_000, due_launch, repeated);
  check_counters(rule_streams);
endtask
