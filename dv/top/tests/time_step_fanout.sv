// Time step while the unpacker fans a container out

typedef enum int {
  FANOUT_NO_STEP,
  FANOUT_STEP_INSIDE,
  FANOUT_STEP_AFTER
} fanout_placement_e;

// What the register polls showed about a step and the unpacker's busy window
typedef struct {
  longint busy_from_ns;
  longint busy_to_ns;
  bit     busy_before_step;
  bit     busy_after_step;
  bit     idle_before_step;
} fanout_seen_t;

// Container of 19 records of 64 data bytes for the stream (1,444 record bytes), launching 200 us after it is sent
function automatic ref_container fanout_container(int stream, bit [15:0] sequence_number, int first_id);
  ref_frame records[$];
  for (int i = 0; i < 19; i++) records.push_back(rx_record(0, 29'(first_id + i), 1'b0, 1'b1, 4'd15));
  return rx_container(stream, sequence_number, rx_linear + 200000, records);
endfunction

// Arm a time step for a linear target time
task automatic fanout_arm(longint target, longint step_ns);
  longint magnitude = (step_ns < 0) ? -step_ns : step_ns;
  reg_write(WINDOW_TIME, TIME_STEP_TARGET_LOW / 4, target[31:0]);
  reg_write(WINDOW_TIME, TIME_STEP_TARGET_HIGH / 4, target[63:32]);
  reg_write(WINDOW_TIME, TIME_STEP_SECONDS / 4, 32'(magnitude / 1_000_000_000));
  reg_write(WINDOW_TIME, TIME_STEP_NANOS / 4, {step_ns < 0, 1'b0, 30'(magnitude % 1_000_000_000)});
  reg_write(WINDOW_TIME, TIME_COMMAND / 4, TIME_COMMAND_ARM);
endtask

// Send a container and follow the unpacker's STATUS from its last beat until it has sent every copy. With a
// step, TIME_STATUS is read after every STATUS read. A busy read followed by a read that shows the step not
// yet applied places busy time before the step, and an applied read followed by a busy read places busy time
// after it.
task automatic fanout_run(int port, ref_container container, fanout_placement_e placement, longint step_ns,
                          longint step_after_tail_ns, output fanout_seen_t seen);
  longint passed = rx.containers_passed;
  longint tail_ns;
  longint tail_clock;
  bit [31:0] status;
  bit [31:0] time_status;
  bit was_busy = 1'b0;
  bit applied = 1'b0;
  bit busy = 1'b0;
  seen = '{default: 0};
  seen.busy_from_ns = -1;
  seen.busy_to_ns = -1;
  rx_send(port, container.bytes);

  // Wait for the last beat into the block
  for (int wait_clocks = 0; rx.containers_passed == passed; wait_clocks++) begin
    if (wait_clocks == 100_000) begin
      error("time_step_fanout: the container did not pass the checks");
      return;
    end
    @(posedge clk);
  end
  tail_ns = rx_linear;
  tail_clock = time_track.clock;
  if (placement == FANOUT_STEP_INSIDE) fanout_arm(tail_ns + step_after_tail_ns, step_ns);

  // Poll until the unpacker has been busy and is idle again
  for (int poll = 0; poll < 5000; poll++) begin
    reg_read(WINDOW_UNPACKER, UNPACKER_STATUS, status);
    busy = (status[1:0] != 2'b00);
    // Count clocks rather than time, which the step moves
    if (busy && !was_busy) seen.busy_from_ns = (time_track.clock - tail_clock) * 3;
    if (busy && applied) seen.busy_after_step = 1'b1;
    if (!busy && was_busy) begin
      seen.busy_to_ns = (time_track.clock - tail_clock) * 3;
      break;
    end
    was_busy = busy;
    if (placement == FANOUT_STEP_INSIDE) begin
      reg_read(WINDOW_TIME, TIME_STATUS / 4, time_status);
      applied = time_status[3];
      if (!applied && busy) seen.busy_before_step = 1'b1;
    end
  end
  if (seen.busy_from_ns < 0 || seen.busy_to_ns < 0) begin
    error($sformatf("time_step_fanout: unpacker STATUS busy from %0d ns to %0d ns after the last beat", seen.busy_from_ns,
                    seen.busy_to_ns));
    return;
  end

  // Step once the unpacker reads idle, then confirm that the step came after that read
  if (placement == FANOUT_STEP_AFTER) begin
    fanout_arm(rx_linear + step_after_tail_ns, step_ns);
    seen.idle_before_step = 1'b1;
    repeat (40) @(posedge clk);
    reg_read(WINDOW_TIME, TIME_STATUS / 4, time_status);
    if (!time_status[2] && !time_status[3]) error("time_step_fanout: the step after the fan-out was not armed");
  end
endtask

// Copies of a container that did not take a step must be the ones that can be inside the cell fabric in the
// clock of the step: one run in fan-out order of at most the copy being sent and the copies with a flit among
// the sink lane's four, and after the fan-out only at its end
function automatic void fanout_check(int stream, int first_copy, int copies, int cells, fanout_placement_e placement,
                                     longint step_ns);
  string pattern = "";
  int first_kept = -1;
  int last_kept = -1;
  int added = 0;
  int kept = 0;
  int either = 0;
  int limit = 1 + (4 - 2) / cells + 2;
  for (int k = 0; k < copies; k++) begin
    kgw_rx_pkg::rx_tx_entry copy = rx.unpacked[stream][first_copy + k];
    case (copy.step_taken)
      kgw_rx_pkg::STEP_NOT_ADDED: begin
        pattern = {pattern, "0"};
        kept++;
        if (first_kept < 0) first_kept = k;
        last_kept = k;
      end
      kgw_rx_pkg::STEP_EITHER: begin
        pattern = {pattern, "?"};
        either++;
      end
      default: begin
        pattern = {pattern, "+"};
        added++;
      end
    endcase
  end
  $display("time_step_fanout: step of %0d ns, copies in fan-out order (+ took the step, 0 did not, ? either):",
           step_ns);
  $display("time_step_fanout:   %s", pattern);
  $display("time_step_fanout:   %0d took it, %0d did not, %0d left open by the handover", added, kept, either);
  if (kept == 0) return;
  for (int k = first_kept; k <= last_kept; k++) begin
    if (pattern[k] == "+") begin
      error($sformatf("time_step_fanout: step of %0d ns: copies %0d to %0d did not take it, but copy %0d inside did",
                      step_ns, first_kept, last_kept, k));
      break;
    end
  end
  if (last_kept - first_kept + 1 > limit) begin
    error($sformatf("time_step_fanout: step of %0d ns: %0d copies in a run of %0d did not take it, at most %0d can be in the fabric",
                    step_ns, kept, last_kept - first_kept + 1, limit));
  end
  if (placement == FANOUT_STEP_AFTER) begin
    for (int k = last_kept + 1; k < copies; k++) begin
      if (pattern[k] == "+") begin
        error($sformatf("time_step_fanout: step of %0d ns after the fan-out: copy %0d did not take it, but the later copy %0d did",
                        step_ns, last_kept, k));
        break;
      end
    end
  end
endfunction

task automatic test_time_step_fanout();
  int stream = 74;
  int streams[$] = '{74};
  int copies = 19 * CHANNELS;
  int cells = (12 + 64 + 31) / 32;
  // Keep forward steps below the 200 us to the launch, so that a copy which kept its launch time is not late.
  // Step back by more than the 1.1 ms a channel takes to send its 19 copies, so that such a copy is still
  // held when the others have gone and the handover shows which copies kept it.
  longint steps[3] = '{100_000, -1_500_000, 120_000};
  fanout_placement_e placements[3] = '{FANOUT_STEP_INSIDE, FANOUT_STEP_INSIDE, FANOUT_STEP_AFTER};
  fanout_seen_t seen;
  fanout_seen_t measured;
  ref_container container;
  int first_copy;
  $display("time_step_fanout: containers of 19 records for all six channels, time steps of +100 us and -1.5 ms");
  $display("time_step_fanout: while the unpacker makes and sends their 114 copies, and of +120 us just after");
  rx_bring_up(10.0e6, 10.0e6);
  rx_stream(stream, 6'b111111, 0);
  table_commit();

  // Measure the busy window of one container without a step
  container = fanout_container(stream, 16'd1, 'h100);
  fanout_run(0, container, FANOUT_NO_STEP, 0, 0, measured);
  $display("time_step_fanout: unpacker busy from %0d ns to %0d ns after the last beat", measured.busy_from_ns,
           measured.busy_to_ns);
  if (measured.busy_to_ns - measured.busy_from_ns < 300) begin
    error($sformatf("time_step_fanout: busy window of %0d ns is too short to step inside",
                    measured.busy_to_ns - measured.busy_from_ns));
  end
  rx_drain(2_000_000);

  // Step in the middle of the measured window, then just after a fan-out
  for (int s = 0; s < 3; s++) begin
    longint step_after_tail_ns = (measured.busy_from_ns + measured.busy_to_ns) / 2;
    if (placements[s] == FANOUT_STEP_AFTER) step_after_tail_ns = 300;
    first_copy = rx.unpacked[stream].size();
    container = fanout_container(stream, 16'(2 + s), 'h200 + 'h40 * s);
    fanout_run(s % 2, container, placements[s], steps[s], step_after_tail_ns, seen);
    $display("time_step_fanout: step of %0d ns, unpacker busy from %0d ns to %0d ns after the last beat", steps[s],
             seen.busy_from_ns, seen.busy_to_ns);
    if (placements[s] == FANOUT_STEP_INSIDE) begin
      $display("time_step_fanout: busy seen before the step %0d, after it %0d", seen.busy_before_step,
               seen.busy_after_step);
      if (!seen.busy_before_step || !seen.busy_after_step) begin
        error($sformatf("time_step_fanout: the step of %0d ns did not fall inside the busy window", steps[s]));
      end
    end
    rx_drain(4_000_000);
    if (rx.unpacked[stream].size() != first_copy + copies) begin
      error($sformatf("time_step_fanout: model unpacked %0d copies, expected %0d", rx.unpacked[stream].size() - first_copy,
                      copies));
    end else begin
      fanout_check(stream, first_copy, copies, cells, placements[s], steps[s]);
    end
  end
  if (rx.late_count != 0) error($sformatf("time_step_fanout: model counts %0d late frames", rx.late_count));
  rx_wrap_up(streams, 2_000_000);
  for (int c = 0; c < CHANNELS; c++) begin
    if (rx_delivered(c) != 76) error($sformatf("time_step_fanout: channel %0d sent %0d frames, expected 76", c, rx_delivered(c)));
  end
endtask
