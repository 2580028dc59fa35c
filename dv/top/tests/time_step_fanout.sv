// Time step while the unpacker fans a container out

// Container of 19 records of 64 data bytes for the stream (1,444 record bytes), launching 200 us after it is sent
function automatic ref_container fanout_container(int stream, bit [15:0] sequence_number, int first_id);
  ref_frame records[$];
  for (int i = 0; i < 19; i++) records.push_back(rx_record(0, 29'(first_id + i), 1'b0, 1'b1, 4'd15));
  return rx_container(stream, sequence_number, rx_linear + 200000, records);
endfunction

// Wait for the container's last beat, optionally arm a step a given time after it, then poll the unpacker
// until it is idle. Returns the busy time after the last beat and whether it was busy on both sides of the step.
task automatic fanout_watch(longint passed_before, longint step_after_ns, longint step_ns, output longint busy_ns,
                            output bit straddled);
  longint tail_ns;
  longint target;
  bit [31:0] status;
  bit busy_before = 1'b0;
  bit busy_after = 1'b0;
  busy_ns = 0;
  straddled = 1'b0;
  for (int wait_clocks = 0; rx.containers_passed == passed_before; wait_clocks++) begin
    if (wait_clocks == 100_000) begin
      error("time_step_fanout: the container did not pass the checks");
      return;
    end
    @(posedge clk);
  end
  tail_ns = rx_linear;

  // Arm the step for a time inside the fan-out
  if (step_after_ns > 0) begin
    target = tail_ns + step_after_ns;
    reg_write(WINDOW_TIME, TIME_STEP_TARGET_LOW / 4, target[31:0]);
    reg_write(WINDOW_TIME, TIME_STEP_TARGET_HIGH / 4, target[63:32]);
    reg_write(WINDOW_TIME, TIME_STEP_SECONDS / 4, 32'((step_ns < 0 ? -step_ns : step_ns) / 1_000_000_000));
    reg_write(WINDOW_TIME, TIME_STEP_NANOS / 4, {step_ns < 0, 1'b0, 30'((step_ns < 0 ? -step_ns : step_ns) % 1_000_000_000)});
    reg_write(WINDOW_TIME, TIME_COMMAND / 4, TIME_COMMAND_ARM);
  end

  // Poll the unpacker until it has sent every copy
  for (int poll = 0; poll < 10000; poll++) begin
    bit applied;
    reg_read(WINDOW_UNPACKER, UNPACKER_STATUS, status);
    if (status[1:0] == 2'b00) break;
    busy_ns = rx_linear - tail_ns;
    if (step_after_ns > 0) begin
      bit [31:0] time_status;
      reg_read(WINDOW_TIME, TIME_STATUS / 4, time_status);
      applied = time_status[3];
      if (applied) busy_after = 1'b1;
      else busy_before = 1'b1;
    end
  end
  straddled = busy_before && busy_after;
endtask

task automatic test_time_step_fanout();
  int stream = 74;
  int streams[$] = '{74};
  longint busy_ns;
  longint passed;
  bit straddled;
  ref_container container;
  $display("time_step_fanout: containers of 19 records for all six channels, and time steps of +500 us and");
  $display("time_step_fanout: -150 us while the unpacker is still making and sending their 114 copies");
  rx_bring_up(10.0e6, 10.0e6);
  rx_stream(stream, 6'b111111, 0);
  table_commit();

  // Measure how long the copies of one container take, without a step
  passed = rx.containers_passed;
  container = fanout_container(stream, 16'd1, 'h100);
  rx_send(0, container.bytes);
  fanout_watch(passed, 0, 0, busy_ns, straddled);
  $display("time_step_fanout: unpacker busy for %0d ns after the last beat", busy_ns);
  if (busy_ns < 300) error($sformatf("time_step_fanout: fan-out of %0d ns is too short to step inside", busy_ns));
  rx_drain(2_000_000);

  // Step forward, then backward, at half the measured fan-out time
  for (int s = 0; s < 2; s++) begin
    longint offsets[2] = '{500_000, -150_000};
    longint fanout_ns;
    passed = rx.containers_passed;
    container = fanout_container(stream, 16'(2 + s), 'h200 + 'h40 * s);
    rx_send(1 - s, container.bytes);
    fanout_watch(passed, busy_ns / 2, offsets[s], fanout_ns, straddled);
    $display("time_step_fanout: step of %0d ns while the unpacker was busy for %0d ns, busy on both sides: %0d",
             offsets[s], fanout_ns, straddled);
    if (!straddled) error($sformatf("time_step_fanout: the step of %0d ns did not fall inside the fan-out", offsets[s]));
    rx_drain(2_000_000);
  end
  if (rx.late_count != 0) error($sformatf("time_step_fanout: model counts %0d late frames", rx.late_count));
  rx_wrap_up(streams, 2_000_000);
  for (int c = 0; c < CHANNELS; c++) begin
    if (rx_delivered(c) != 57) error($sformatf("time_step_fanout: channel %0d sent %0d frames, expected 57", c, rx_delivered(c)));
  end
endtask
