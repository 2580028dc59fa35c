// Drops after the recovery checks

task automatic rx_send_pair(ref_container container, int first_port, longint gap_ns = 5000);
  rx_send(first_port, container.bytes);
  wait_ns(gap_ns);
  rx_send(1 - first_port, container.bytes);
  wait_ns(60000);
endtask

// Port A's copy dropped by its gate, then by its meter, with port B's copy delivered each time
task automatic frer_drop_gate_meter(int stream, bit [28:0] ids[$], ref bit [15:0] number);
  kgw_rx_pkg::rx_filter filter;
  kgw_rx_pkg::rx_meter meter = new();
  ref_frame records[$];
  ref_container container;
  int passed_before;
  rx_bring_up();
  rx_stream(stream, 6'b000001, 20000);
  rx_set_meter(0, 5, meter);
  table_commit();

  // Both copies good, so port B's copy of the number is discarded
  records.push_back(rx_random_record(ids));
  container = rx_container(stream, number++, rx_linear, records);
  rx_send_pair(container, 0);
  $display("frer_drop_order: both copies good, port B counts %0d FRER discards",
           rx.counters.get(kgw_rx_pkg::SET_PORT, 1, DROP_FRER_DISCARD));

  // Gate closed on port A
  filter = rx_open_filter();
  filter.gate_mode = 1;
  rx_set_filter(0, stream, filter);
  table_commit();
  records.delete();
  records.push_back(rx_random_record(ids));
  container = rx_container(stream, number++, rx_linear, records);
  passed_before = rx.frer_verdicts[0];
  rx_send_pair(container, 0);
  if (rx.counters.get(kgw_rx_pkg::SET_STREAM, stream, DROP_GATE_CLOSED) != 1 || rx.frer_verdicts[0] != passed_before + 1) begin
    error("frer_drop_order: the model does not drop port A's copy at its gate and pass port B's");
  end

  // Red meter on port A, where meter 5 has no tokens
  filter = rx_open_filter();
  filter.meter_enable = 1'b1;
  filter.meter = 5;
  rx_set_filter(0, stream, filter);
  table_commit();
  records.delete();
  records.push_back(rx_random_record(ids));
  container = rx_container(stream, number++, rx_linear, records);
  passed_before = rx.frer_verdicts[0];
  rx_send_pair(container, 0);
  if (rx.counters.get(kgw_rx_pkg::SET_STREAM, stream, DROP_METER_RED) != 1 || rx.frer_verdicts[0] != passed_before + 1) begin
    error("frer_drop_order: the model does not drop port A's copy on its meter and pass port B's");
  end
endtask

// The gate and meter drops alone, without the buffer case and its disabled channel
task automatic test_frer_gate_meter();
  int streams[$] = '{60};
  bit [28:0] ids[$] = '{29'h222, 29'h1F0, 29'h3A0};
  bit [15:0] number = 16'd500;
  $display("frer_gate_meter: port A's copy dropped by its gate and its meter, port B's copy delivered");
  frer_drop_gate_meter(60, ids, number);
  rx_wrap_up(streams, 2_000_000);
endtask

task automatic test_frer_drop_order();
  int stream = 60;
  int streams[$] = '{60};
  bit [28:0] ids[$] = '{29'h222, 29'h1F0, 29'h3A0};
  ref_frame records[$];
  ref_container container;
  bit [15:0] number = 16'd500;
  int passed_before;
  $display("frer_drop_order: port A's copy dropped by its gate, its meter and the buffer, port B's copy delivered");
  frer_drop_gate_meter(stream, ids, number);

  // No buffer on port A. With ALPHA_SHIFT -8 the stream may hold 7 shared cells. Copies held on the disabled
  // channel 0 fill the account, so that port A's three-cell container is refused at its third cell.
  rx_set_filter(0, stream, rx_open_filter());
  table_commit();
  reg_write(WINDOW_BUFFER, BUFFER_ALPHA_SHIFT, 32'h8);
  rx.buffer.alpha_shift = -8;
  reg_write(WINDOW_CAN_EGRESS, EGRESS_CONTROL, 32'h3E);
  for (int fill = 0; fill < 5; fill++) begin
    records.delete();
    records.push_back(rx_record(1, 29'h300 + 29'(fill), 1'b0, 1'b0, 4'd4));
    container = rx_container(stream, number++, rx_linear, records);
    rx_send(1, container.bytes);
    wait_ns(10000);
  end
  $display("frer_drop_order: stream %0d holds %0d shared cells", stream, rx.buffer.shared_usage[stream]);
  records.delete();
  records.push_back(rx_record(2, 29'h111, 1'b0, 1'b0, 4'd4));
  records.push_back(rx_record(2, 29'h112, 1'b0, 1'b0, 4'd4));
  container = rx_container(stream, number++, rx_linear, records);
  passed_before = rx.frer_verdicts[0];
  rx_send(0, container.bytes);
  wait_ns(10000);
  if (rx.counters.get(kgw_rx_pkg::SET_STREAM, stream, DROP_NO_BUFFER) != 1 || rx.frer_verdicts[0] != passed_before) begin
    error("frer_drop_order: the model does not refuse port A's container for lack of buffer");
  end

  // Let channel 0 drain, then port B's copy of the same number
  reg_write(WINDOW_CAN_EGRESS, EGRESS_CONTROL, 32'h3F);
  rx_drain(2_000_000);
  container.container_time = rx_linear;
  container.build();
  rx_send(1, container.bytes);
  wait_ns(60000);
  if (rx.frer_verdicts[0] != passed_before + 1) error("frer_drop_order: the model does not pass port B's copy");
  reg_write(WINDOW_BUFFER, BUFFER_ALPHA_SHIFT, 32'h0);
  rx.buffer.alpha_shift = 0;

  rx_wrap_up(streams, 2_000_000);
endtask
