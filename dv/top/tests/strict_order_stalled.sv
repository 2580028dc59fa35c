// Class order behind a stalled preemptable interface

int order_serial;
int order_length[int];
int order_class_of[int];
int order_queue[8][$];

// Frame of 14 bytes or more with its class and serial in the source address, so that the shortest frames carry
// them too
function automatic void order_frame(int tc, int length, int serial, ref byte unsigned frame[$]);
  frame.delete();
  for (int i = 0; i < 6; i++) frame.push_back(8'h02);
  frame.push_back(8'h06);
  frame.push_back(8'(tc));
  frame.push_back(8'(serial >> 8));
  frame.push_back(8'(serial));
  frame.push_back(8'h00);
  frame.push_back(8'h00);
  frame.push_back(8'h88);
  frame.push_back(8'hB6);
  while (frame.size() < length) frame.push_back(8'(frame.size()));
endfunction

// Send one host frame to port A and queue it in the model
function automatic int order_send(int tc, int length);
  byte unsigned frame[$];
  byte unsigned message[$];
  int serial = order_serial++;
  order_frame(tc, length, serial, frame);
  if (!host_frame_message(0, tc, frame, message)) return -1;
  host.send(message);
  order_length[serial] = length;
  order_class_of[serial] = tc;
  order_queue[tc].push_back(serial);
  return serial;
endfunction

// Order of the queued frames under deficit round robin with no new arrivals, from the rules of the egress
// scheduler chapter. A class whose deficit covers its head frame may start, the classes taking turns from the
// one after the last one served, and when none can every waiting class gets its quantum added. A class whose
// queue is empty has a deficit of zero, so every class starts from zero here.
function automatic void drr_order(int quantum[8], bit drr_class[8], int last_served, ref int order[$]);
  longint deficit[8];
  int turn = last_served;
  int queue[8][$] = order_queue;
  foreach (deficit[t]) deficit[t] = 0;
  forever begin
    int chosen = -1;
    bit waiting = 1'b0;
    for (int t = 0; t < 8; t++) if (drr_class[t] && queue[t].size() > 0) waiting = 1'b1;
    if (!waiting) break;
    for (int step = 1; step <= 8 && chosen < 0; step++) begin
      int t = (turn + step) % 8;
      if (drr_class[t] && queue[t].size() > 0 && deficit[t] >= order_length[queue[t][0]]) chosen = t;
    end
    if (chosen < 0) begin
      for (int t = 0; t < 8; t++) if (drr_class[t] && queue[t].size() > 0) deficit[t] += quantum[t];
      continue;
    end
    deficit[chosen] -= order_length[queue[chosen][0]];
    order.push_back(queue[chosen].pop_front());
    if (queue[chosen].size() == 0) deficit[chosen] = 0;
    turn = chosen;
  end
endfunction

// Hold tready of port A's preemptable interface low, send the first frame and wait until it is offered
task automatic order_stall(int tc, int length, output int first_index);
  foreach (order_queue[t]) order_queue[t].delete();
  u_eth.vif[0].fifo_bytes = 64;
  u_eth.vif[0].stall_percent[1] = 100;
  repeat (4) @(posedge clk);
  first_index = tx_frames[0][1].size();
  void'(order_send(tc, length));
  for (int i = 0; i < 20000 && tx_open[0][1] == null; i++) @(posedge clk);
  if (tx_open[0][1] == null) error("order: the first frame was never offered");
  else $display("tb: class %0d frame of %0d bytes offered at %0d ns and stalled", tc, length, time_track.linear_ns);
  void'(order_queue[tc].pop_front());
endtask

// Let the queued frames arrive, then raise tready in every clock and return the serials of the frames that
// leave after the first one
task automatic order_release(int first_index, int count, ref int seen[$]);
  while (host.vif.in_queue.size() > 0 || host.vif.in_tvalid === 1'b1) @(posedge clk);
  wait_ns(5000);
  if (tx_frames[0][1].size() != first_index) error("order: a frame left while tready was low");
  u_eth.vif[0].fifo_bytes = 1 << 30;
  u_eth.vif[0].stall_percent[1] = 0;
  $display("tb: tready high in every clock from %0d ns", time_track.linear_ns);
  for (int i = 0; i < 200000 && tx_frames[0][1].size() < first_index + 1 + count; i++) @(posedge clk);
  seen.delete();
  for (int i = first_index + 1; i < tx_frames[0][1].size(); i++) begin
    kgw_tx_frame frame = tx_frames[0][1][i];
    seen.push_back((frame.data.size() >= 10) ? {frame.data[8], frame.data[9]} : -1);
  end
  if (seen.size() != count) error($sformatf("order: %0d frames left after the first, expected %0d", seen.size(),
                                            count));
endtask

function automatic string order_text(int serials[$]);
  string text = "";
  foreach (serials[i]) begin
    if (order_class_of.exists(serials[i])) text = {text, $sformatf(" %0d:%0d", order_class_of[serials[i]],
                                                                     order_length[serials[i]])};
    else text = {text, " ?"};
  end
  return text;
endfunction

// Compare the order that left with the expected one and show both as class:length
function automatic void order_compare(string label, int seen[$], int expected[$]);
  int first_difference = -1;
  for (int i = 0; i < seen.size() || i < expected.size(); i++) begin
    if (i >= seen.size() || i >= expected.size() || seen[i] != expected[i]) begin
      first_difference = i;
      break;
    end
  end
  $display("tb: %s: left    %s", label, order_text(seen));
  $display("tb: %s: expected%s", label, order_text(expected));
  if (first_difference >= 0) error($sformatf("%s: frame %0d after the first leaves out of order", label,
                                             first_difference));
  else $display("tb: %s: %0d frames in the expected order", label, seen.size());
endfunction

function automatic string class_text(int serials[$]);
  string text = "";
  foreach (serials[i]) text = {text, $sformatf(" %0d", order_class_of.exists(serials[i]) ? order_class_of[serials[i]] : -1)};
  return text;
endfunction

task automatic test_strict_order_stalled();
  int quantum[8] = '{default: 1536};
  bit drr_class[8] = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0};
  int first_index;
  int seen[$];
  int expected[$];
  $display("strict_order_stalled: six class 5 and six class 4 frames of 20 bytes behind a stalled class 5 frame");
  bring_up();
  bulk_host_resync();
  watchdog_clocks = 2_000_000;

  // Reset configuration, classes 4 and 5 by deficit round robin
  order_stall(5, 64, first_index);
  for (int i = 0; i < 6; i++) void'(order_send(5, 20));
  for (int i = 0; i < 6; i++) void'(order_send(4, 20));
  drr_order(quantum, drr_class, 5, expected);
  order_release(first_index, 12, seen);
  $display("strict_order_stalled: deficit round robin, classes%s, expected%s", class_text(seen), class_text(expected));
  order_compare("deficit round robin", seen, expected);

  // Classes 4 and 5 strict and preemptable
  set_class(0, 4, 1536, 1522, 1'b0, 1'b1);
  set_class(0, 5, 1536, 1522, 1'b0, 1'b1);
  order_stall(5, 64, first_index);
  for (int i = 0; i < 6; i++) void'(order_send(5, 20));
  for (int i = 0; i < 6; i++) void'(order_send(4, 20));
  expected = {order_queue[5], order_queue[4]};
  order_release(first_index, 12, seen);
  $display("strict_order_stalled: strict, classes%s, expected%s", class_text(seen), class_text(expected));
  order_compare("strict", seen, expected);
endtask
