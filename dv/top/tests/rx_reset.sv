// Reset during received containers

localparam int UNPACKER_STATUS = 'h000;

task automatic rx_reset_configure(int stream, bit [5:0] mask);
  rx_stream(stream, mask, 30000);
  table_commit();
endtask

task automatic test_rx_reset();
  int stream = 80;
  int streams[$] = '{80};
  bit [28:0] ids[$] = '{29'h210, 29'h0F0, 29'h3E1};
  bit [15:0] number = 16'd1;
  ref_frame records[$];
  ref_container container;
  ref_container long_container;
  int apb_id;
  apb_response_t response;
  longint ready_clock;
  longint apb_clock;
  $display("rx_reset: reset while both ports receive a container, then containers and an access in the first clock");
  rx_bring_up();
  rx_reset_configure(stream, 6'b001001);

  // Good containers on every interface
  for (int k = 0; k < 4; k++) begin
    records.delete();
    repeat (2) records.push_back(rx_random_record(ids));
    container = rx_container(stream, number++, rx_linear, records);
    rx_send(k % 2, container.bytes, k < 2);
    wait_ns(40000);
  end
  rx_drain(1_000_000);

  // A long container starts on port A express and port B preemptable, and the block is reset inside both
  records.delete();
  repeat (30) records.push_back(rx_record(1, 29'h444, 1'b1, 1'b1, 4'd15));
  long_container = rx_container(stream, number++, rx_linear, records);
  rx_send(0, long_container.bytes, 1'b1);
  rx_send(1, long_container.bytes, 1'b0);
  while (rx_bytes[0][0].size() < 200 || rx_bytes[1][1].size() < 200) @(posedge clk);
  $display("rx_reset: reset with %0d and %0d bytes of the container received", rx_bytes[0][0].size(), rx_bytes[1][1].size());
  finish_capture(0);
  finish_capture(1);
  checking = 1'b0;
  rst_n <= 1'b0;
  repeat (10) @(posedge clk);
  rx.reset();
  rst_n <= 1'b1;
  sb.reset_block();
  staged = 0;
  exact_used.delete();
  foreach (rx_id_used[p]) rx_id_used[p].delete();
  foreach (rx_discarded[p, lane]) rx_discarded[p][lane] = 0;

  // During the sweep: a container queued on every interface and a register read waiting for the first clock
  records.delete();
  records.push_back(rx_random_record(ids));
  container = rx_container(stream, 16'd9, rx_linear, records);
  for (int p = 0; p < PORTS; p++) for (int lane = 0; lane < 2; lane++) rx_send(p, container.bytes, lane == 0);
  apb_id = host.queue_access(1'b0, WINDOW_UNPACKER + 16'(4 * UNPACKER_STATUS), '0, '0);
  fork
    begin
      while (eth_rx_express_tready[0] !== 1'b1) @(posedge clk);
      ready_clock = time_track.clock;
    end
    begin
      host.wait_access(apb_id, response);
      apb_clock = time_track.clock;
    end
  join
  checking = 1'b1;
  if (response.slverr) error("rx_reset: the first unpacker access after the sweep was refused");
  if (apb_clock < ready_clock || apb_clock - ready_clock > 8) begin
    error($sformatf("rx_reset: the access completed in clock %0d, receive ready rose in clock %0d", apb_clock, ready_clock));
  end
  if (eth_rx_express_tready !== 2'b11 || eth_rx_preempt_tready !== 2'b11) error("rx_reset: a receive interface is not ready");
  $display("rx_reset: first access done %0d clocks after the receive interfaces became ready", apb_clock - ready_clock);
  start_capture(0);
  start_capture(1);

  // The tables are empty after init, so configure again, then containers on every interface
  wait_ns(20000);
  rx_reset_configure(stream, 6'b001001);
  number = 16'd100;
  for (int k = 0; k < 8; k++) begin
    records.delete();
    repeat (3) records.push_back(rx_random_record(ids));
    container = rx_container(stream, number++, rx_linear, records);
    rx_send(k % 2, container.bytes, (k / 2) % 2);
    wait_ns(40000);
  end
  for (int p = 0; p < PORTS; p++) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (rx_discarded[p][lane] != 1) error($sformatf("rx_reset: port %0d lane %0d discarded %0d frames after the reset, expected 1",
                                                     p, lane, rx_discarded[p][lane]));
    end
  end
  rx_wrap_up(streams, 2_000_000);
endtask
