// Time steps during fan-out

// Arm a time step for a linear target time
task automatic fanout_arm(longint target, longint step_ns);
  longint magnitude = (step_ns < 0) ? -step_ns : step_ns;
  reg_write(WINDOW_TIME, TIME_STEP_TARGET_LOW / 4, target[31:0]);
  reg_write(WINDOW_TIME, TIME_STEP_TARGET_HIGH / 4, target[63:32]);
  reg_write(WINDOW_TIME, TIME_STEP_SECONDS / 4, 32'(magnitude / 1_000_000_000));
  reg_write(WINDOW_TIME, TIME_STEP_NANOS / 4, {step_ns < 0, 1'b0, 30'(magnitude % 1_000_000_000)});
  reg_write(WINDOW_TIME, TIME_COMMAND / 4, TIME_COMMAND_ARM);
endtask

// Waits count clocks, because a backward step would stretch a wait for a time
task automatic fanout_wait_applied(string where);
  bit [31:0] status;
  for (int poll = 0; poll < 200; poll++) begin
    reg_read(WINDOW_TIME, TIME_STATUS / 4, status);
    if (status[3]) break;
    repeat (333) @(posedge clk);
  end
  if (!status[3]) error($sformatf("time_step_fanout: the step %s was not applied", where));
endtask

typedef enum int {
  FANOUT_IN_SECOND_PASS,
  FANOUT_WAITING,
  FANOUT_SENDING
} fanout_placement_e;

// Send one container of 123 records for every channel (738 copies) and step the time while the unpacker
// makes the copies, after all of them wait in the queues and backlogs, or after the first frames have gone
task automatic fanout_phase(int stream, bit [15:0] sequence_number, fanout_placement_e placement, longint step_ns);
  bit [28:0] ids[$] = '{29'h0A0, 29'h123, 29'h3C0, 29'h055, 29'h7F0, 29'h1ABCDE5, 29'h200, 29'h201};
  longint launch_after_ns = 300_000;
  ref_frame records[$];
  ref_container container;
  int first_copy = rx.unpacked[stream].size();
  longint passed = rx.containers_passed;
  longint tail_clock;
  longint tail_ns;
  longint container_time;
  bit [31:0] status;
  bit [31:0] time_status;
  bit seen_copying = 1'b0;
  int in_order;
  int timed;
  int checked = 0;
  backlog_records(ids, records);
  container_time = rx_linear + launch_after_ns;
  container = rx_container(stream, sequence_number, container_time, records);
  rx_send(0, container.bytes);

  // Last beat into the block
  for (int wait_clocks = 0; rx.containers_passed == passed; wait_clocks++) begin
    if (wait_clocks == 100_000) begin
      error("time_step_fanout: the container did not pass the checks");
      return;
    end
    @(posedge clk);
  end
  tail_clock = rx.clock;
  tail_ns = rx_linear;
  $display("time_step_fanout: %s: container of %0d records in, launch %0d ns after its last beat, step of %0d ns",
           placement.name(), records.size(), container_time - tail_ns, step_ns);

  case (placement)
    // Once the unpacker writes copies its first pass is over, so the step lands among copies still to be made,
    // copies in the cell fabric and copies already queued
    FANOUT_IN_SECOND_PASS: begin
      for (int poll = 0; poll < 400 && !seen_copying; poll++) begin
        reg_read(WINDOW_UNPACKER, UNPACKER_STATUS, status);
        seen_copying = status[1];
      end
      if (!seen_copying) begin
        error("time_step_fanout: the unpacker never showed copies being written");
        return;
      end
      rx.first_passes_done();
      fanout_arm(rx_linear + 600, step_ns);

      // Alternate status reads until the step shows, then one more unpacker read: busy there means busy
      // after the step
      for (int poll = 0; poll < 200; poll++) begin
        reg_read(WINDOW_TIME, TIME_STATUS / 4, time_status);
        if (time_status[3]) break;
        reg_read(WINDOW_UNPACKER, UNPACKER_STATUS, status);
      end
      reg_read(WINDOW_UNPACKER, UNPACKER_STATUS, status);
      $display("time_step_fanout: unpacker status 0x%0h after the step", status);
      if (!time_status[3]) error("time_step_fanout: the step inside the fan-out was not applied");
      if (status[1:0] == 2'b00) error("time_step_fanout: the unpacker had finished before the step");
    end
    FANOUT_WAITING: begin
      repeat (33_333) @(posedge clk);
      fanout_arm(rx_linear + 2000, step_ns);
      fanout_wait_applied("while the copies wait");
    end
    default: begin
      wait_until_ns(container_time + 150_000);
      fanout_arm(rx_linear + 2000, step_ns);
      fanout_wait_applied("while the channels send");
    end
  endcase
  $display("time_step_fanout: step applied, %0d frames held in CAN egress", rx.held());
  rx_drain(3_000_000);

  // Every first frame reaches its controller within one clock of the launch, counted in clocks from the last
  // beat, which no step moves. Both clocks are the receive model's, whose count starts at its own start.
  for (int c = 0; c < CHANNELS; c++) begin
    longint first_offer = -1;
    longint due_clock = tail_clock + (container_time - tail_ns) / 3;
    backlog_check_channel("time_step_fanout", stream, first_copy, c, records, in_order, timed);
    foreach (rx.delivered[c][i]) begin
      if (rx.delivered[c][i].container == rx.unpacked[stream][first_copy].container) begin
        first_offer = rx.delivered[c][i].offer_clock;
        break;
      end
    end
    if (first_offer < due_clock - 1 || first_offer > due_clock + 2) begin
      error($sformatf("time_step_fanout: channel %0d first offer %0d clocks after the last beat, expected %0d", c,
                      first_offer - tail_clock, due_clock - tail_clock));
    end else begin
      checked++;
    end
  end
  $display("time_step_fanout: %s: %0d channels offered their first frame at the unchanged distance of %0d clocks",
           placement.name(), checked, (container_time - tail_ns) / 3);
endtask

task automatic test_time_step_fanout();
  int stream = 74;
  int streams[$] = '{74};
  longint steps[4] = '{100_000, -1_500_000, 120_000, -400_000};
  fanout_placement_e placements[4] = '{FANOUT_IN_SECOND_PASS, FANOUT_IN_SECOND_PASS, FANOUT_WAITING, FANOUT_SENDING};
  $display("time_step_fanout: containers of 123 records for all six channels; steps of +100 us and -1.5 ms while the");
  $display("time_step_fanout: unpacker makes the copies, +120 us while they wait and -400 us while the channels send");
  rx_bring_up(10.0e6, 10.0e6);
  watchdog_clocks = 4_000_000;
  rx_stream(stream, 6'b111111, 0);
  table_commit();
  for (int s = 0; s < 4; s++) fanout_phase(stream, 16'(1 + s), placements[s], steps[s]);
  if (rx.late_count != 0) error($sformatf("time_step_fanout: model counts %0d late frames", rx.late_count));
  rx_acceptance("time_step_fanout");
  rx_wrap_up(streams, 2_000_000);
  for (int c = 0; c < CHANNELS; c++) begin
    if (rx_delivered(c) != 4 * BACKLOG_RECORDS) begin
      error($sformatf("time_step_fanout: channel %0d sent %0d frames, expected %0d", c, rx_delivered(c), 4 * BACKLOG_RECORDS));
    end
  end
endtask
