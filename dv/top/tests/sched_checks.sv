// Scheduler and time checks

// Time base registers (byte offsets in the window)
localparam int TIME_STEP_TARGET_LOW = 'h040;
localparam int TIME_STEP_TARGET_HIGH = 'h044;
localparam int TIME_STEP_SECONDS = 'h048;
localparam int TIME_STEP_NANOS = 'h04C;
localparam int TIME_COMMAND = 'h060;
localparam int TIME_STATUS = 'h064;
localparam int TIME_COMMAND_ARM = 2;

localparam int EGRESS_RESTART_COUNT = 'h17;
localparam bit [15:0] GLOBAL_COMMIT_PAUSE = 16'h068;
localparam int DROP_OVERSIZE_ID = 19;

// Hold checks, per port: clocks compared, clocks excluded after steps, and the time reached so far
longint hold_compared[PORTS];
int     hold_mismatches[PORTS];
longint hold_high_water[PORTS] = '{-1, -1};
longint hold_next_clock[PORTS];
bit     hold_watch_done[PORTS];
longint hold_skip_from[$];
longint hold_skip_to[$];
longint hold_restart_clock[$];

// Containers seen on both ports in the clock in which the last time step was seen
int     containers_at_step;

// Every hold event of a port's schedules, with the level it sets, in time order
function automatic void hold_event_list(int port, longint to_ns, ref longint times[$], ref bit levels[$]);
  gate_span_t spans_list[$];
  ref_schedule helper = new();
  if (sb.schedules[port].size() == 0) return;
  sb.port_spans(port, sb.schedules[port][0].from_ns, to_ns, spans_list);
  foreach (spans_list[i]) begin
    if (spans_list[i].operation == GATE_SET) continue;
    times.push_back(spans_list[i].start_ns - spans_list[i].advance);
    levels.push_back(spans_list[i].operation == GATE_SET_AND_HOLD);
  end
  helper.sort_events(times, levels);
endfunction

function automatic bit hold_skipped(longint clock);
  foreach (hold_skip_from[i]) if (clock >= hold_skip_from[i] && clock <= hold_skip_to[i]) return 1'b1;
  return 1'b0;
endfunction

function automatic bit hold_restarts_at(longint clock);
  foreach (hold_restart_clock[i]) if (hold_restart_clock[i] == clock) return 1'b1;
  return 1'b0;
endfunction

// Compare hold_request with the model in every clock from from_clock to to_clock. The output in clock k
// follows the latest event due at the time of clock k - 2. A backward step within a cycle repeats no event,
// so the model runs on the latest time reached, which only a restart sets back.
function automatic void check_hold_clocks(int port, longint from_clock, longint to_clock);
  longint times[$];
  bit levels[$];
  longint reach = 0;
  int index = 0;
  int change = 0;
  bit expected = 1'b0;
  bit observed = 1'b0;
  if (to_clock < from_clock) return;
  if (time_track.clock - from_clock + 2 >= TIME_RING) begin
    error($sformatf("hold check of port %0d: clocks %0d to %0d are no longer in the time ring", port, from_clock,
                    to_clock));
    return;
  end
  for (longint k = from_clock - 2; k <= to_clock; k++) begin
    if (time_track.ring[k % TIME_RING] > reach) reach = time_track.ring[k % TIME_RING];
  end
  // Reach a full longest cycle ahead, because an armed list can raise hold before its base time
  hold_event_list(port, reach + 4_000_000, times, levels);

  for (longint k = from_clock; k <= to_clock; k++) begin
    longint j = k - 2;
    longint at = time_track.ring[j % TIME_RING];
    if (hold_high_water[port] < 0 || hold_restarts_at(j) || at > hold_high_water[port]) begin
      if (at < hold_high_water[port]) begin
        index = 0;
        expected = 1'b0;
      end
      hold_high_water[port] = at;
    end
    while (index < times.size() && times[index] <= hold_high_water[port]) begin
      expected = levels[index];
      index++;
    end
    while (change < hold_clock[port].size() && hold_clock[port][change] <= k) begin
      observed = hold_level[port][change];
      change++;
    end
    if (hold_skipped(k)) continue;
    hold_compared[port]++;
    if (observed != expected) begin
      hold_mismatches[port]++;
      if (hold_mismatches[port] <= 5) begin
        error($sformatf("port %0d hold_request is %0d in clock %0d (time %0d ns), model %0d from time %0d ns", port,
                        observed, k, time_track.ring[k % TIME_RING], expected, hold_high_water[port]));
      end
    end
  end
endfunction

// Check the clocks not yet compared, up to the last complete one
function automatic void hold_flush(int port);
  longint to_clock = time_track.clock - 1;
  check_hold_clocks(port, hold_next_clock[port], to_clock);
  hold_next_clock[port] = to_clock + 1;
endfunction

// Check hold_request every 20,000 clocks until a time is reached
task automatic watch_hold(int port, longint until_ns);
  hold_watch_done[port] = 1'b0;
  hold_next_clock[port] = time_track.clock + 3;
  hold_high_water[port] = -1;
  while (time_track.linear_ns < until_ns) begin
    repeat (20000) @(posedge clk);
    hold_flush(port);
  end
  $display("tb: port %0d hold_request compared in %0d clocks, %0d differ from the model", port,
           hold_compared[port], hold_mismatches[port]);
  hold_watch_done[port] = 1'b1;
endtask

// Gate list and cycle of one port, armed with the arm time bracketed by times read around the write, and
// the adjusted base time compared with the rule of the egress scheduler chapter
task automatic arm_schedule(int port, ref_gate_entry entries[$], longint cycle_time, longint base_time,
                            longint lead, longint hold_advance, longint release_advance, output longint adjusted,
                            input longint arm_at_ns = -1, input bit arm_step = 1'b0);
  bit [31:0] status;
  bit [31:0] low;
  bit [31:0] high;
  int bank;
  longint before_ns;
  longint after_ns;
  longint earliest;
  longint latest;
  ref_schedule schedule = new();
  reg_read(WINDOW_EGRESS[port], EGRESS_STATUS, status);
  bank = status[5];
  foreach (entries[i]) table_write(TABLE_GATE_LIST[port], bank * 256 + i, entries[i].entry());
  reg_write(WINDOW_EGRESS[port], EGRESS_ENTRY_COUNT_0 + bank, 32'(entries.size()));
  reg_write(WINDOW_EGRESS[port], EGRESS_CYCLE_TIME, 32'(cycle_time));
  reg_write(WINDOW_EGRESS[port], EGRESS_BASE_TIME_LOW, base_time[31:0]);
  reg_write(WINDOW_EGRESS[port], EGRESS_BASE_TIME_HIGH, base_time[63:32]);
  reg_write(WINDOW_EGRESS[port], EGRESS_HOLD_ADVANCE, 32'(hold_advance));
  reg_write(WINDOW_EGRESS[port], EGRESS_RELEASE_ADVANCE, 32'(release_advance));
  reg_write(WINDOW_EGRESS[port], EGRESS_PACKING_LEAD, 32'(lead));
  reg_write(WINDOW_EGRESS[port], EGRESS_BYTE_TIME, 32'(sb.byte_time));
  if (arm_at_ns >= 0) begin
    if (time_track.linear_ns > arm_at_ns) error($sformatf("arm wanted at %0d ns, already %0d ns", arm_at_ns,
                                                          time_track.linear_ns));
    wait_until_ns(arm_at_ns);
  end

  // Arm the time step written beforehand just ahead of the change, when asked
  if (arm_step) reg_write(WINDOW_TIME, TIME_COMMAND / 4, TIME_COMMAND_ARM);
  before_ns = time_track.linear_ns;
  reg_write(WINDOW_EGRESS[port], EGRESS_CONFIG_CHANGE, 32'h1);
  after_ns = time_track.linear_ns + 6;

  // Wait for the arming to finish, then read the adjusted base time
  repeat (100) @(posedge clk);
  reg_read(WINDOW_EGRESS[port], EGRESS_NEXT_BASE_LOW, low);
  reg_read(WINDOW_EGRESS[port], EGRESS_NEXT_BASE_HIGH, high);
  adjusted = longint'({high, low});
  earliest = schedule.adjusted_base(base_time, cycle_time, before_ns, lead);
  latest = schedule.adjusted_base(base_time, cycle_time, after_ns, lead);
  $display("tb: port %0d schedule of %0d entries armed between %0d and %0d ns, base %0d ns adjusted to %0d ns",
           port, entries.size(), before_ns, after_ns, base_time, adjusted);
  if (adjusted != earliest && adjusted != latest) begin
    error($sformatf("port %0d adjusted base time %0d ns, model %0d ns (or %0d ns for the latest arm time)", port,
                    adjusted, earliest, latest));
  end

  schedule.entries = entries;
  schedule.cycle_time = cycle_time;
  schedule.base_time = adjusted;
  schedule.hold_advance = hold_advance;
  schedule.release_advance = release_advance;
  if (admin_calendar[port] == null) admin_calendar[port] = new();
  admin_calendar[port].cycle_time = cycle_time;
  admin_calendar[port].base_time = adjusted;
  admin_calendar[port].lead = lead;
  sb.lead_ns = lead;
  sb.add_epoch(port, admin_calendar[port], schedule);
  admin_calendar[port] = null;
  if (base_time < before_ns) sb.past_base[port].push_back(adjusted);
endtask

// Traffic class configuration of one port, staged and committed
task automatic set_class(int port, int tc, int quantum, int max_length, bit express, bit strict);
  bit [127:0] entry = '0;
  entry[15:0] = 16'(quantum);
  entry[27:16] = 12'(max_length);
  entry[32] = express;
  entry[33] = strict;
  table_write(TABLE_TC_CONFIG[port], tc, entry);
  table_commit();
endtask

// Commit with the pause compared with the bound of the registers chapter: W of at most 64 clocks, two clocks
// per write plus its answer time, and two more. CAN ingress answers a table write 10 clocks after taking it,
// and the other owners written here answer in the next clock.
task automatic timed_commit(int writes, int can_writes, output int pause);
  bit [31:0] value;
  int bound = 64 + 3 * (writes - can_writes) + 12 * can_writes + 2;
  table_commit();
  host.read_ok(GLOBAL_COMMIT_PAUSE, value);
  pause = int'(value);
  if (pause > bound) begin
    error($sformatf("commit of %0d writes (%0d to CAN ingress) paused for %0d clocks, bound %0d", writes, can_writes,
                    pause, bound));
  end
  if (pause < 3 * writes + 2) error($sformatf("commit of %0d writes reports a pause of %0d clocks", writes, pause));
endtask

// Target and offset of an armed step, written ahead of the command
task automatic step_registers(longint target_ns, longint offset_ns);
  longint magnitude = (offset_ns < 0) ? -offset_ns : offset_ns;
  bit [31:0] nanos = 32'(magnitude % 1_000_000_000);
  nanos[31] = (offset_ns < 0);
  reg_write(WINDOW_TIME, TIME_STEP_TARGET_LOW / 4, target_ns[31:0]);
  reg_write(WINDOW_TIME, TIME_STEP_TARGET_HIGH / 4, target_ns[63:32]);
  reg_write(WINDOW_TIME, TIME_STEP_SECONDS / 4, 32'(magnitude / 1_000_000_000));
  reg_write(WINDOW_TIME, TIME_STEP_NANOS / 4, nanos);
endtask

// Wait for an armed step on the time output, up to 1 us past its target, and follow it in the models
task automatic step_seen(longint target_ns, longint offset_ns, int steps_before, output longint old_ns,
                         output longint new_ns);
  while (time_track.steps == steps_before) begin
    @(posedge clk);
    if (time_track.steps == steps_before && time_track.linear_ns > target_ns + 1000) begin
      error($sformatf("no time step seen by %0d ns", time_track.linear_ns));
      return;
    end
  end
  follow_step(offset_ns, old_ns, new_ns);
  if (old_ns >= target_ns || old_ns + 3 < target_ns) begin
    error($sformatf("time step applied after %0d ns, target %0d ns", old_ns, target_ns));
  end
endtask

// Arm a time step at a target time and follow it in the model. Returns the time before and after the step.
task automatic step_time(longint target_ns, longint offset_ns, output longint old_ns, output longint new_ns);
  longint magnitude = (offset_ns < 0) ? -offset_ns : offset_ns;
  int steps_before = time_track.steps;
  bit [31:0] status;
  bit [31:0] restarts_before[PORTS];
  for (int p = 0; p < PORTS; p++) reg_read(WINDOW_EGRESS[p], EGRESS_RESTART_COUNT, restarts_before[p]);
  step_registers(target_ns, offset_ns);
  reg_write(WINDOW_TIME, TIME_COMMAND / 4, TIME_COMMAND_ARM);
  repeat (40) @(posedge clk);
  reg_read(WINDOW_TIME, TIME_STATUS / 4, status);
  if (!status[2] && time_track.steps == steps_before) error($sformatf("time step not armed, status 0x%0h", status));
  $display("tb: time step of %0d ns armed for %0d ns", offset_ns, target_ns);
  step_seen(target_ns, offset_ns, steps_before, old_ns, new_ns);
  repeat (200) @(posedge clk);
  check_restarts(restarts_before, magnitude);
endtask

// Follow a step just seen on the time output in the models. Returns the time before and after it.
task automatic follow_step(longint offset_ns, output longint old_ns, output longint new_ns);
  longint magnitude = (offset_ns < 0) ? -offset_ns : offset_ns;
  longint step_clock = time_track.step_clock;
  bit [1:0] restarted = '0;
  containers_at_step = sb.containers_seen[0] + sb.containers_seen[1];
  new_ns = time_track.ring[step_clock % TIME_RING];
  old_ns = time_track.ring[(step_clock - 1) % TIME_RING];
  for (int p = 0; p < PORTS; p++) begin
    if (sb.schedules[p].size() > 0) restarted[p] = magnitude > sb.schedules[p][sb.schedules[p].size()-1].cycle_time;
  end
  sb.time_step(old_ns, offset_ns, restarted);
  $display("tb: time stepped from %0d ns to %0d ns in clock %0d", old_ns, new_ns, step_clock);
  if (time_track.step_offset != offset_ns) error($sformatf("time step of %0d ns, expected %0d ns",
                                                           time_track.step_offset, offset_ns));

  // Check the watched clocks before the step against the model as it stood, because a restart moves its schedules
  for (int p = 0; p < PORTS; p++) begin
    if (hold_next_clock[p] == 0 || hold_watch_done[p]) continue;
    check_hold_clocks(p, hold_next_clock[p], step_clock - 1);
    hold_next_clock[p] = step_clock;
  end

  // Follow the step in the schedule model, and leave the clocks of the walk or the restart out of the hold check
  for (int p = 0; p < PORTS; p++) begin
    if (sb.schedules[p].size() == 0) continue;
    if (restarted[p]) begin
      sb.restart(p, old_ns, new_ns);
      hold_restart_clock.push_back(step_clock);
      hold_skip_from.push_back(step_clock);
      hold_skip_to.push_back(step_clock + 150);
    end else if (offset_ns > 0) begin
      gate_span_t skipped[$];
      sb.port_spans(p, old_ns, new_ns, skipped);
      sb.late_slots(old_ns + 1, new_ns);
      hold_skip_from.push_back(step_clock);
      hold_skip_to.push_back(step_clock + 3 * skipped.size() + 6);
    end
  end
endtask

// RESTART_COUNT of each port against the counts read before a step of a given magnitude
task automatic check_restarts(bit [31:0] restarts_before[PORTS], longint magnitude);
  bit [31:0] restarts_after[PORTS];
  for (int p = 0; p < PORTS; p++) begin
    int expected;
    if (sb.schedules[p].size() == 0) continue;
    expected = int'(restarts_before[p]) + (magnitude > sb.schedules[p][sb.schedules[p].size()-1].cycle_time);
    reg_read(WINDOW_EGRESS[p], EGRESS_RESTART_COUNT, restarts_after[p]);
    if (int'(restarts_after[p]) != expected) begin
      error($sformatf("port %0d RESTART_COUNT is %0d after the step, expected %0d", p, restarts_after[p], expected));
    end
  end
endtask

// Stream drop counter against an expected count
task automatic check_stream_drops(int stream, int reason, longint expected);
  bit [31:0] value;
  read_counter(STAT_SET_STREAM, stream, reason, value);
  if (value != expected) error($sformatf("stream %0d drop counter %0d is %0d, expected %0d", stream, reason, value,
                                         expected));
  else $display("tb: stream %0d drop counter %0d is %0d as expected", stream, reason, value);
endtask
