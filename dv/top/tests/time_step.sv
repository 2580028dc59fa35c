// Time step under redundant traffic


task automatic test_time_step();
  int streams[$] = '{90, 91};
  bit [28:0] ids[$] = '{29'h150, 29'h2A0, 29'h150, 29'h0C0};
  bit [15:0] number[2] = '{16'd10, 16'd20};
  longint step_ns = 10_000_000;
  longint target;
  longint start_ns;
  bit [31:0] status;
  $display("time_step: launch times already past on arrival, then a 10 ms forward step during duplicate pairs");
  rx_bring_up();
  rx_stream(90, 6'b010001, 20000, 8, 120);
  rx_stream(91, 6'b000110, 40000, 8, 120);
  table_commit();

  // Launch times 80 us, 5 us past and 1 s past on arrival go out at once and count late
  for (int k = 0; k < 3; k++) begin
    ref_frame records[$];
    ref_container container;
    longint past[3] = '{100000, 25000, 1000020000};
    repeat (3) records.push_back(rx_random_record(ids));
    container = rx_container(90, number[0]++, rx_linear - past[k], records);
    rx_send(k % 2, container.bytes);
    wait_ns(300000);
  end
  $display("time_step: %0d late frames so far", rx.late_count);

  // Send duplicate pairs every 10 us on both streams, port B 3 us behind port A, so the step lands between two pairs
  start_ns = rx_linear + 20000;
  target = start_ns + 10 * 10000 + 7000;
  reg_write(WINDOW_TIME, TIME_STEP_TARGET_LOW / 4, target[31:0]);
  reg_write(WINDOW_TIME, TIME_STEP_TARGET_HIGH / 4, target[63:32]);
  reg_write(WINDOW_TIME, TIME_STEP_SECONDS / 4, 32'(step_ns / 1_000_000_000));
  reg_write(WINDOW_TIME, TIME_STEP_NANOS / 4, 32'(step_ns % 1_000_000_000));
  reg_write(WINDOW_TIME, TIME_COMMAND / 4, TIME_COMMAND_ARM);
  for (int k = 0; k < 30; k++) begin
    int s = k % 2;
    ref_frame records[$];
    ref_container container;
    longint slot = start_ns + 10000 * k + ((k >= 11) ? step_ns : 0);
    wait_until_ns(slot);
    records.push_back(rx_random_record(ids));
    container = rx_container(streams[s], number[s]++, rx_linear - 1000, records);
    rx_send(0, container.bytes);
    wait_ns(3000);
    rx_send(1, container.bytes);
    if (k == 10) begin
      wait_until_ns(target + step_ns + 1000);
      reg_read(WINDOW_TIME, TIME_STATUS / 4, status);
      if (!status[3]) error("time_step: the armed step was not applied");
      $display("time_step: step applied, time now %0d ns", rx_linear);
    end
  end
  wait_ns(60000);
  if (rx.frer_verdicts[1] < 25) error($sformatf("time_step: only %0d copies discarded as duplicates", rx.frer_verdicts[1]));
  // Let the reset timeout and the walker act on both streams before the counters are read
  wait_ns(200000);
  rx_wrap_up(streams, 2_000_000);
endtask
