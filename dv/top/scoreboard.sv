// Khondalite-GW scoreboard

package kgw_scoreboard_pkg;
  timeunit 1ns; timeprecision 1ps;
  import kgw_ref_pkg::*;

  localparam int TIME_RING = 65536;

  // Linear time of recent clocks, to find the first clock that reached a time. The time_ns output is taken
  // as the linear time of the clock in which it is sampled.
  class kgw_time_track;
    longint clock;
    longint linear_ns;
    longint ring[TIME_RING];
    bit     started;

    // Steps of the time output, any change other than the 3 or 4 ns of one clock
    int     steps;
    longint step_clock;
    longint step_offset;

    // Extend the 32-bit time output to 64 bits
    function void update(bit [31:0] time_ns);
      if (!started) begin
        linear_ns = longint'(time_ns);
        started = 1'b1;
      end else begin
        longint delta = longint'(int'(time_ns - linear_ns[31:0]));
        linear_ns += delta;
        if (delta < 3 || delta > 4) begin
          steps++;
          step_clock = clock + 1;
          step_offset = delta - 3;
        end
      end
      clock++;
      ring[clock % TIME_RING] = linear_ns;
    endfunction

    // A step of 2^31 ns or more looks like a step of another size on the 32-bit time output. The test that made
    // it gives the time it set, and the clocks since the step move by the multiple of 2^32 ns that was hidden.
    // Returns that multiple, which is 0 when the output showed the step as it was.
    function longint fold_step(longint new_ns);
      longint hidden = new_ns - ring[step_clock % TIME_RING];
      if (hidden == 0) return 0;
      for (longint k = step_clock; k <= clock; k++) ring[k % TIME_RING] += hidden;
      linear_ns += hidden;
      step_offset += hidden;
      return hidden;
    endfunction

    // A step of a whole multiple of 2^32 ns leaves the 32-bit time output as it was. The test that made it names
    // the clock in which it showed, and fold_step then moves the clocks from there on.
    function void hidden_step(longint at_clock);
      steps++;
      step_clock = at_clock;
      step_offset = 0;
    endfunction

    // Restart after a reset of the block, whose time starts again
    function void restart();
      started = 1'b0;
    endfunction

    function longint extend(bit [31:0] time_ns);
      return linear_ns - longint'(32'(linear_ns[31:0] - time_ns));
    endfunction

    // First clock whose time has reached time_ns, or -1 when it lies outside the ring
    function longint first_clock_at(longint time_ns);
      longint k = clock;
      if (ring[k % TIME_RING] < time_ns) return -1;
      // Stop at a backward step, whose clocks before it belong to the earlier time line
      while (k > 1 && k > clock - TIME_RING + 1 && ring[(k - 1) % TIME_RING] >= time_ns
             && ring[(k - 1) % TIME_RING] <= ring[k % TIME_RING]) k--;
      return k;
    endfunction
  endclass

  // Frame seen on a transmit interface of a port
  class kgw_tx_frame;
    int           port;
    bit           express;
    byte unsigned data[$];
    longint       offer_clock;
    longint       offer_ns;
    longint       first_clock;
    longint       last_clock;
    longint       last_ns;
  endclass

  // Expected container of one slot, kept until both copies are seen
  class kgw_slot_record;
    int           stream;
    longint       container_time;
    bit [15:0]    sequence_number;
    bit [1:0]     seen;
    bit [1:0]     dropped;
    bit [1:0]     mask;
    bit [15:0]    seen_number[NUM_PORTS];
    ref_container copies[NUM_PORTS];
    ref_selection selection;

    // Latest time at which the copies of a slot fired late at a forward step reach the egress, or -1
    longint       arrival_ns = -1;
  endclass

  // Slot fired before a step that restarts the schedule of its ports. Each copy that had not started by the
  // step's clock is dropped at the egress (Egress scheduler, Time steps).
  class kgw_stale_slot;
    int           stream;
    longint       container_time;
    longint       fire_ns;
    longint       step_clock;
    bit [1:0]     pending;
    kgw_slot_record slot;
  endclass

  class kgw_scoreboard;
    ref_classifier classifier;
    ref_packer     packer;
    ref_calendar   calendars[NUM_PORTS][$];
    ref_schedule   schedules[NUM_PORTS][$];
    ref_sequencer  sequencer;
    ref_counters   counters;
    kgw_time_track time_track;

    // Timing that the design states and the tests program
    // Intake allowance (Slot calendar and packer, Calendars and cycle counters)
    longint        intake_max_ns = INTAKE_ALLOWANCE_NS;
    // Latest sequence request after a firing. The last copy of two full containers that fire together is sent
    // 2.60 us after the firing (Slot calendar and packer, Build time and packing lead), and every slot raises
    // its request before its copies, so 3 us leaves room for a short stall.
    longint        snapshot_delay_max_ns = 3000;
    int            byte_time = 8;
    longint        lead_ns = 10000;
    int            offer_limit_clocks = 8;

    // Next slot expected per stream
    longint        next_slot_ns[NUM_STREAMS];

    // Container times in [hole_from, hole_to) of a port that never fire, after a forward restart
    longint        hole_from[NUM_PORTS][$];
    longint        hole_to[NUM_PORTS][$];

    // Slots due in [late_from, late_to) fire at late_to, after a forward step within a cycle, and are sent late
    longint        late_from[$];
    longint        late_to[$];

    // Firing times of slots that fired before a time step, moved into the current time line
    longint        stepped_fire_ns[string];

    // Slots fired before a restart. The egress drops each of their copies as DROP_TIME_STEP when it reaches the
    // head of its class (Egress scheduler, Time steps), so none of them may be offered after the step.
    kgw_stale_slot stale[$];
    int            stale_dropped[NUM_PORTS];
    int            stale_started;
    int            stale_offered;

    // Copies of slots fired late at a forward step, offered before the latest time they can have arrived
    int            late_offered_early;

    // Slots that the test expects the egress to drop as oversize
    int            oversize_expected[NUM_STREAMS];
    bit            listed[NUM_STREAMS];
    kgw_slot_record slots[string];

    // Results
    int            errors;
    int            frames_accepted;
    int            frames_in[NUM_CAN];
    int            containers_built[NUM_STREAMS];
    int            empty_built[NUM_STREAMS];
    int            frames_dropped;
    int            containers_seen[NUM_PORTS];
    int            records_seen;
    int            empty_seen;
    int            ambiguous_taken;
    longint        latency_max_ns[NUM_STREAMS];
    longint        latency_max_all_ns;
    longint        container_latency_max_ns[NUM_STREAMS];
    longint        container_latency_max_all_ns;
    int            certain_taken;
    int            offer_clocks_max;
    int            offer_clocks_max_shared;
    int            offers_checked;
    int            guard_checked;
    int            guard_overruns;
    int            slots_missed;
    kgw_tx_frame   last_express[NUM_PORTS];
    kgw_tx_frame   express_history[NUM_PORTS][$];
    ref_container  last_model[NUM_PORTS];
    ref_frame      forwarded[$];
    int            verbose = 1;

    // Cases of the design review, counted for the cover points
    int            review_replicated_pair;
    int            review_offset_zero_on_time;
    int            review_fits_before_swap_close;
    int            review_shared_window_offer;
    int            review_early_slot_after_past_base;
    int            review_class_flows_after_oversize;
    int            review_built_in_earlier_window;

    // Containers offered before their container time, each also an error
    int            offers_before_container_time;

    // Last container time dropped as oversize, per class, and its stream
    longint        oversize_drop_ns[int];
    int            oversize_drop_stream[int];

    // Adjusted base times of swaps armed with a base time in the past
    longint        past_base[NUM_PORTS][$];

    function new(kgw_time_track time_track);
      this.time_track = time_track;
      classifier = new();
      packer = new();
      sequencer = new();
      counters = new();
      foreach (next_slot_ns[s]) next_slot_ns[s] = -1;
    endfunction

    // A reset of the block empties every queue, table and schedule
    function void reset_block();
      classifier = new();
      packer = new();
      sequencer = new();
      counters = new();
      late_from.delete();
      late_to.delete();
      stepped_fire_ns.delete();
      stale.delete();
      foreach (calendars[p]) begin
        hole_from[p].delete();
        hole_to[p].delete();
        calendars[p].delete();
        schedules[p].delete();
        last_express[p] = null;
        express_history[p].delete();
      end
      foreach (next_slot_ns[s]) begin
        next_slot_ns[s] = -1;
        listed[s] = 1'b0;
        oversize_expected[s] = 0;
      end
      slots.delete();
      forwarded.delete();
      foreach (frames_in[c]) frames_in[c] = 0;
      foreach (containers_built[s]) begin
        containers_built[s] = 0;
        empty_built[s] = 0;
      end
    endfunction

    function void error(string what);
      errors++;
      $display("ERROR scoreboard: %s at %0t", what, $realtime);
    endfunction

    // A configuration change of a port takes effect at from_ns, its adjusted base time, the first change
    // after reset included
    function void add_epoch(int port, ref_calendar calendar, ref_schedule schedule);
      longint from_ns = schedule.base_time;
      calendar.from_ns = from_ns;
      calendar.port = port;
      schedule.from_ns = from_ns;
      calendars[port].push_back(calendar);
      schedules[port].push_back(schedule);
      foreach (calendar.stream[i]) listed[calendar.stream[i]] = 1'b1;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (!listed[s]) continue;
        if (next_slot_ns[s] < 0 || next_slot_ns[s] >= from_ns) begin
          next_slot_ns[s] = slot_after(s, from_ns - 1);
        end
      end
    endfunction

    function ref_schedule schedule_at(int port, longint time_ns);
      ref_schedule found;
      foreach (schedules[port][i]) if (schedules[port][i].from_ns <= time_ns) found = schedules[port][i];
      return found;
    endfunction

    function longint epoch_end(ref_calendar epochs[$], int index);
      return (index + 1 < epochs.size()) ? epochs[index+1].from_ns : 64'h7FFF_FFFF_FFFF_FFFF;
    endfunction

    // First slot of a stream after time_ns, over every port and configuration
    function longint slot_after(int stream, longint time_ns);
      longint best = -1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        foreach (calendars[p][e]) begin
          ref_calendar calendar = calendars[p][e];
          longint from_ns = (time_ns + 1 > calendar.from_ns) ? time_ns + 1 : calendar.from_ns;
          longint to_ns = epoch_end(calendars[p], e);
          ref_slot found[$];
          if (from_ns >= to_ns || calendar.cycle_time <= 0) continue;
          if (to_ns > from_ns + 2 * calendar.cycle_time + 1) to_ns = from_ns + 2 * calendar.cycle_time + 1;
          calendar.slots(from_ns, to_ns, found);
          foreach (found[i]) begin
            if (in_hole(p, found[i].container_time)) continue;
            if (found[i].stream == stream) begin
              if (best < 0 || found[i].container_time < best) best = found[i].container_time;
              break;
            end
          end
        end
      end
      return best;
    endfunction

    function bit in_hole(int port, longint container_time);
      foreach (hole_from[port][i]) begin
        if (container_time >= hole_from[port][i] && container_time < hole_to[port][i]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Firing time of a slot that has not been seen yet, in the time line of its firing
    function longint fire_time(longint container_time);
      longint fire_ns = container_time - firing_lead_at(container_time);
      foreach (late_from[i]) if (fire_ns >= late_from[i] && fire_ns < late_to[i]) fire_ns = late_to[i];
      return fire_ns;
    endfunction

    // Queued frames are moved into the stepped time line, so that their linear ages stay monotonic ones. A slot
    // that fired before the step but whose container is still to be seen took its snapshot in the old time
    // line, so its firing time is moved with the frames. A step no longer than the cycle leaves such a slot to
    // be sent at its container time. On the ports that the step restarts, its copies are held as stale until
    // they are seen with an offer before the step's clock or are settled as dropped.
    function void time_step(longint old_ns, longint offset, bit [1:0] restarted);
      longint step_clock = time_track.step_clock;
      resolve_stale(-1, "", step_clock);
      for (int s = 0; s < NUM_STREAMS; s++) begin
        longint at = next_slot_ns[s];
        bit moved = 1'b0;
        bit [1:0] mask;
        if (!listed[s] || packer.streams[s] == null) continue;
        mask = packer.streams[s].port_mask;
        for (int count = 0; at >= 0 && count < 8; count++) begin
          string key = slot_key(s, at);
          if (!stepped_fire_ns.exists(key)) begin
            if (fire_time(at) > old_ns) break;
            stepped_fire_ns[key] = fire_time(at);
          end
          stepped_fire_ns[key] += offset;
          if ((mask & restarted) == 2'b00) begin
            $display("scoreboard: stream %0d slot %0d ns fired before the step, its snapshot time moves to %0d ns", s,
                     at, stepped_fire_ns[key]);
            at = slot_after(s, at);
            continue;
          end

          // A copy to a port that did not restart would still be sent, which the model does not follow
          if ((mask & restarted) != mask) begin
            error($sformatf("stream %0d slot %0d ns fired before a step that restarts only some of the ports %b",
                            s, at, mask));
          end
          $display("scoreboard: stream %0d slot %0d ns fired before the restart, its copies are dropped", s, at);
          add_stale(s, at, stepped_fire_ns[key], step_clock, mask & restarted, null);
          moved = 1'b1;
          at = slot_after(s, at);
        end
        if (moved) next_slot_ns[s] = at;
      end

      // Slots with a copy seen before the restart and another still to come
      foreach (slots[key]) begin
        kgw_slot_record slot = slots[key];
        bit [1:0] left = slot.mask & ~(slot.seen | slot.dropped) & restarted;
        if (slot.seen != 2'b00 && left != 2'b00) begin
          add_stale(slot.stream, slot.container_time, 0, step_clock, left, slot);
        end
      end

      foreach (packer.queue[q]) begin
        foreach (packer.queue[q][i]) begin
          packer.queue[q][i].handover_ns += offset;
          packer.queue[q][i].intake_ns += offset;
        end
      end
      foreach (last_express[p]) last_express[p] = null;
    endfunction

    function void add_stale(int stream, longint container_time, longint fire_ns, longint step_clock,
                            bit [1:0] pending, kgw_slot_record slot);
      kgw_stale_slot entry = new();
      entry.stream = stream;
      entry.container_time = container_time;
      entry.fire_ns = fire_ns;
      entry.step_clock = step_clock;
      entry.pending = pending;
      entry.slot = slot;
      stale.push_back(entry);
    endfunction

    function int find_stale(string key);
      foreach (stale[i]) if (slot_key(stale[i].stream, stale[i].container_time) == key) return i;
      return -1;
    endfunction

    // Settle the stale copies of a stream, or of every stream for -1, as dropped at the head, in firing order,
    // for the steps up to a clock and the slots before a key if one is given. A slot none of whose copies was
    // seen is built all the same, and the stream's container seen next, if one is given, shows which records
    // of uncertain eligibility it took.
    function void resolve_stale(int stream, string until_key, longint by_clock, ref_container next = null);
      kgw_stale_slot kept[$];
      bit stop = 1'b0;
      foreach (stale[i]) begin
        kgw_stale_slot entry = stale[i];
        string key = slot_key(entry.stream, entry.container_time);
        if (stop || (stream >= 0 && entry.stream != stream) || entry.step_clock > by_clock) begin
          kept.push_back(entry);
          continue;
        end
        if (key == until_key) begin
          stop = 1'b1;
          kept.push_back(entry);
          continue;
        end
        if (entry.pending == 2'b00) continue;
        if (entry.slot == null) stale_selection(entry, next);
        else entry.slot.dropped |= entry.pending;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (!entry.pending[p]) continue;
          counters.count_port(p, DROP_TIME_STEP);
          stale_dropped[p]++;
          $display("scoreboard: stream %0d slot %0d ns, fired before the restart in clock %0d, dropped on port %0d",
                   entry.stream, entry.container_time, entry.step_clock, p);
        end
        stepped_fire_ns.delete(key);
      end
      stale = kept;
    endfunction

    // Selection of a slot whose container is dropped unseen. A record handed over too close to the firing to
    // be certain was taken when the stream's next container lacks it, and left when that container carries
    // it. Without a next container nothing shows which, so the test must keep its frames away from the slot.
    function void stale_selection(kgw_stale_slot entry, ref_container next);
      int eligible[NUM_CAN];
      int unsure = 0;
      int s = entry.stream;
      ref_selection selection;
      for (int c = 0; c < NUM_CAN; c++) begin
        bit left = 1'b0;
        eligible[c] = 0;
        foreach (packer.queue[s * NUM_CAN + c][i]) begin
          ref_frame frame = packer.queue[s * NUM_CAN + c][i];
          bit carried = 1'b0;
          if (frame.handover_ns + intake_max_ns <= entry.fire_ns) begin
            eligible[c] = i + 1;
            continue;
          end
          if (left || frame.handover_ns > entry.fire_ns + snapshot_delay_max_ns) break;
          if (next == null) begin
            unsure++;
            continue;
          end
          foreach (next.records[r]) if (same_frame(frame, next.records[r])) carried = 1'b1;
          if (carried) left = 1'b1;
          else eligible[c] = i + 1;
        end
      end
      selection = packer.select(s, entry.fire_ns, eligible);
      foreach (selection.expired[i]) begin
        counters.count_stream(s, DROP_EXPIRED);
        counters.count_channel(selection.expired[i].channel, DROP_EXPIRED);
      end
      void'(sequencer.take(s));
      containers_built[s]++;
      if (selection.taken.size() == 0) empty_built[s]++;
      $display("scoreboard: stream %0d slot %0d ns, %0d records, dropped at the step and never offered", s,
               entry.container_time, selection.taken.size());
      if (unsure > 0) begin
        error($sformatf("stream %0d slot %0d ns is dropped after a step with %0d records handed over too close to its firing to tell whether it took them",
                        s, entry.container_time, unsure));
      end
    endfunction

    // Fire the slots due in the time that a forward step within a cycle skips, at the new time
    function void late_slots(longint from_ns, longint to_ns);
      late_from.push_back(from_ns);
      late_to.push_back(to_ns);
    endfunction

    // Restart a port's counter after a long step. The first cycle at or after new_ns plus the firing lead
    // starts it, and slots not yet fired before it never fire. Slot records at or after it are forgotten,
    // because a backward step runs those container times again.
    function void restart(int port, longint old_ns, longint new_ns);
      ref_calendar calendar;
      longint first_start;
      longint lead;
      if (calendars[port].size() == 0) return;
      restart_gates(port, old_ns, new_ns);
      calendar = calendars[port][calendars[port].size()-1];
      if (calendar.cycle_time <= 0) return;
      lead = firing_lead(calendar.lead);
      first_start = calendar.first_start_at_or_after(new_ns + lead);
      if (first_start < calendar.from_ns) begin
        foreach (calendars[port][e]) if (calendars[port][e].from_ns > first_start) calendars[port][e].from_ns = first_start;
        $display("scoreboard: port %0d calendar runs again from %0d ns, before its base time %0d ns", port,
                 first_start, calendar.base_time);
      end
      if (new_ns > old_ns) begin
        hole_from[port].push_back(old_ns + lead + 1);
        hole_to[port].push_back(first_start);
      end else begin
        longint passed = last_fired(port, old_ns);

        // The time from the first cycle on runs again, and only this restart's own slots are passed over
        for (int i = hole_from[port].size() - 1; i >= 0; i--) begin
          if (hole_to[port][i] <= first_start) continue;
          if (hole_from[port][i] < first_start) begin
            hole_to[port][i] = first_start;
          end else begin
            hole_from[port].delete(i);
            hole_to[port].delete(i);
          end
        end
        if (passed > old_ns) begin
          hole_from[port].push_back(old_ns + 1);
          hole_to[port].push_back(passed + 1);
          $display("scoreboard: port %0d passes over the slots after %0d ns up to %0d ns, which fired before the step",
                   port, old_ns, passed);
        end
      end
      begin
        string forgotten[$];
        foreach (slots[key]) if (slots[key].container_time >= first_start) forgotten.push_back(key);
        foreach (forgotten[i]) slots.delete(forgotten[i]);
      end
      foreach (calendar.stream[i]) begin
        int s = calendar.stream[i];
        if (next_slot_ns[s] > old_ns + lead || next_slot_ns[s] >= first_start) begin
          next_slot_ns[s] = slot_after(s, first_start - 1);
        end
      end
      $display("scoreboard: port %0d restarts at the cycle starting %0d ns", port, first_start);
    endfunction

    // Container time of the last slot of a port that fired by a time, or -1
    function longint last_fired(int port, longint time_ns);
      longint latest = -1;
      foreach (calendars[port][e]) begin
        ref_calendar calendar = calendars[port][e];
        longint lead = firing_lead(calendar.lead);
        longint from_ns = time_ns - calendar.cycle_time;
        longint to_ns = time_ns + lead + 1;
        ref_slot found[$];
        if (from_ns < calendar.from_ns) from_ns = calendar.from_ns;
        if (to_ns > epoch_end(calendars[port], e)) to_ns = epoch_end(calendars[port], e);
        if (from_ns >= to_ns) continue;
        calendar.slots(from_ns, to_ns, found);
        foreach (found[i]) if (found[i].fire_ns <= time_ns && found[i].container_time > latest) latest = found[i].container_time;
      end
      return latest;
    endfunction

    // A restart finds the cycle in force again as base + n x cycle_time of the schedule in force before the
    // step, n negative before its base time. That schedule then covers the cycle in force and the one before,
    // whose events set the hold level that is due at the new time. Earlier schedules cut there run no more.
    function void restart_gates(int port, longint old_ns, longint new_ns);
      ref_schedule schedule = schedule_at(port, old_ns);
      longint from_ns;
      if (schedule == null || schedule.cycle_time <= 0) return;
      from_ns = cycle_floor(schedule.base_time, schedule.cycle_time, new_ns) - schedule.cycle_time;
      if (from_ns >= schedule.from_ns) return;
      foreach (schedules[port][e]) begin
        if (schedules[port][e] == schedule) break;
        if (schedules[port][e].from_ns > from_ns) schedules[port][e].from_ns = from_ns;
      end
      schedule.from_ns = from_ns;
      $display("scoreboard: port %0d gate list restarts in the cycle at %0d ns, its schedule now runs from %0d ns",
               port, from_ns + schedule.cycle_time, from_ns);
    endfunction

    // PACKING_LEAD written while a calendar runs. Slots from from_ns on fire by the new lead, and those before it
    // fired by the old one.
    function void lead_change(int port, longint from_ns, longint lead);
      ref_calendar current = calendars[port][calendars[port].size()-1];
      ref_calendar changed = new();
      changed.port = port;
      changed.from_ns = from_ns;
      changed.cycle_time = current.cycle_time;
      changed.base_time = current.base_time;
      changed.lead = lead;
      changed.offset = current.offset;
      changed.stream = current.stream;
      calendars[port].push_back(changed);
      $display("scoreboard: port %0d slots from %0d ns fire %0d ns ahead", port, from_ns, firing_lead(lead));
    endfunction

    // Slot whose container the egress drops as oversize. The packer builds it from the records that were
    // certainly eligible, so the test keeps the stream's frames away from the firing time.
    function void slot_dropped(int stream, longint container_time);
      int eligible[NUM_CAN];
      ref_selection selection;
      longint fire_ns = container_time - firing_lead_at(container_time);
      if (next_slot_ns[stream] != container_time) begin
        error($sformatf("stream %0d: dropped slot at %0d ns is not the slot due at %0d ns", stream,
                        container_time, next_slot_ns[stream]));
      end
      for (int c = 0; c < NUM_CAN; c++) begin
        eligible[c] = 0;
        foreach (packer.queue[stream * NUM_CAN + c][i]) begin
          if (packer.queue[stream * NUM_CAN + c][i].handover_ns + intake_max_ns <= fire_ns) eligible[c] = i + 1;
        end
      end
      selection = packer.select(stream, fire_ns, eligible);
      void'(sequencer.take(stream));
      containers_built[stream]++;
      if (selection.taken.size() == 0) empty_built[stream]++;
      oversize_expected[stream]++;
      oversize_drop_ns[packer.streams[stream].tc] = container_time;
      oversize_drop_stream[packer.streams[stream].tc] = stream;
      next_slot_ns[stream] = slot_after(stream, container_time);
      $display("scoreboard: stream %0d slot %0d ns, %0d records, %0d bytes, expected dropped as oversize", stream,
               container_time, selection.taken.size(), 40 + selection.record_bytes);
    endfunction

    // Packing lead of the calendar in force for a container time
    function longint packing_lead_at(longint container_time);
      longint lead = lead_ns;
      for (int p = 0; p < NUM_PORTS; p++) begin
        foreach (calendars[p][e]) if (calendars[p][e].from_ns <= container_time) lead = calendars[p][e].lead;
      end
      return lead;
    endfunction

    // Firing lead of the calendar in force for a container time
    function longint firing_lead_at(longint container_time);
      longint lead = lead_ns;
      for (int p = 0; p < NUM_PORTS; p++) begin
        foreach (calendars[p][e]) if (calendars[p][e].from_ns <= container_time) lead = calendars[p][e].lead;
      end
      return firing_lead(lead);
    endfunction

    // Gate spans of a port between two times, each configuration cut at the next one's base time
    function void port_spans(int port, longint from_ns, longint to_ns, ref gate_span_t result[$]);
      foreach (schedules[port][e]) begin
        ref_schedule schedule = schedules[port][e];
        longint epoch_from = schedule.from_ns;
        longint epoch_to = (e + 1 < schedules[port].size()) ? schedules[port][e+1].from_ns : 64'h7FFF_FFFF_FFFF_FFFF;
        longint low = (from_ns > epoch_from) ? from_ns : epoch_from;
        longint high = (to_ns < epoch_to) ? to_ns : epoch_to;
        if (low >= high || schedule.cycle_time <= 0) continue;
        for (longint start = cycle_floor(schedule.base_time, schedule.cycle_time, low); start < high;
             start += schedule.cycle_time) begin
          gate_span_t cycle_spans[$];
          schedule.spans(start, cycle_spans);
          foreach (cycle_spans[i]) begin
            gate_span_t span = cycle_spans[i];
            if (span.end_ns <= low || span.start_ns >= high) continue;
            if (span.end_ns > epoch_to) span.end_ns = epoch_to;
            result.push_back(span);
          end
        end
      end
    endfunction

    // Open window of class tc around a time, or 0 when the gate is closed then
    function bit window_at(int port, int tc, longint time_ns, output longint open_ns, output longint close_ns);
      gate_span_t spans_list[$];
      int at = -1;
      ref_schedule schedule = schedule_at(port, time_ns);
      longint reach = (schedule != null) ? 2 * schedule.cycle_time : 0;
      open_ns = -1;
      close_ns = -1;
      if (schedule == null) return 1'b0;
      port_spans(port, time_ns - reach, time_ns + reach, spans_list);
      foreach (spans_list[i]) if (spans_list[i].start_ns <= time_ns && spans_list[i].end_ns > time_ns) at = i;
      if (at < 0 || !spans_list[at].gates[tc]) return 1'b0;
      open_ns = spans_list[at].start_ns;
      for (int i = at - 1; i >= 0 && spans_list[i].gates[tc] && spans_list[i].end_ns == open_ns; i--) begin
        open_ns = spans_list[i].start_ns;
      end
      close_ns = spans_list[at].end_ns;
      for (int i = at + 1; i < spans_list.size() && spans_list[i].gates[tc] && spans_list[i].start_ns == close_ns; i++) begin
        close_ns = spans_list[i].end_ns;
      end
      return 1'b1;
    endfunction

    // Hold level changes of a port between two times, each due at its entry start less its advance
    function void hold_changes(int port, longint from_ns, longint to_ns, ref longint times[$], ref bit levels[$]);
      gate_span_t spans_list[$];
      longint event_times[$];
      bit event_levels[$];
      bit level = 1'b0;
      ref_schedule helper = new();
      port_spans(port, from_ns, to_ns + 10 * 1000000, spans_list);
      foreach (spans_list[i]) begin
        if (spans_list[i].operation == GATE_SET) continue;
        event_times.push_back(spans_list[i].start_ns - spans_list[i].advance);
        event_levels.push_back(spans_list[i].operation == GATE_SET_AND_HOLD);
      end
      helper.sort_events(event_times, event_levels);
      foreach (event_times[i]) begin
        if (event_times[i] >= to_ns) break;
        if (event_levels[i] != level && event_times[i] >= from_ns) begin
          times.push_back(event_times[i]);
          levels.push_back(event_levels[i]);
        end
        level = event_levels[i];
      end
    endfunction

    // Every frame the controller handed over
    function void can_accepted(ref_frame frame);
      frames_accepted++;
      classifier.classify(frame);
      if (frame.drop != DROP_NONE) begin
        frames_dropped++;
        counters.count_channel(frame.channel, int'(frame.drop));
        if (frame.drop == DROP_POLICED && frame.stream >= 0) counters.count_stream(frame.stream, int'(frame.drop));
        if (verbose > 1) $display("scoreboard: %s dropped, reason %0d", frame.describe(), frame.drop);
        return;
      end
      frames_in[frame.channel]++;
      if (frame.stream >= 0) packer.enqueue(frame);
      if (frame.forward_mask != 0) forwarded.push_back(frame);
    endfunction

    function string slot_key(int stream, longint container_time);
      return $sformatf("%0d@%0d", stream, container_time);
    endfunction

    // Match a frame of the model with one in a container by channel, ID and timestamp
    function bit same_frame(ref_frame model, ref_frame seen);
      return model.channel == seen.channel && model.id == seen.id && model.ide == seen.ide
             && model.timestamp == seen.timestamp;
    endfunction

    // Eligible prefix of each queue. A record handed over at least the intake allowance before the firing, so
    // by the container time less the packing lead, is certain. A later one up to the latest sequence request
    // counts only when the container shows it was taken.
    function void eligible_counts(int stream, longint fire_ns, ref_container seen, output int eligible[NUM_CAN],
                                  output int uncertain);
      uncertain = 0;
      for (int c = 0; c < NUM_CAN; c++) begin
        ref_frame frames[$] = packer.queue[stream * NUM_CAN + c];
        eligible[c] = 0;
        foreach (frames[i]) begin
          if (frames[i].handover_ns + intake_max_ns <= fire_ns) begin
            eligible[c] = i + 1;
          end else if (frames[i].handover_ns <= fire_ns + snapshot_delay_max_ns) begin
            foreach (seen.records[r]) begin
              if (same_frame(frames[i], seen.records[r])) begin
                eligible[c] = i + 1;
                uncertain++;
              end
            end
          end
        end
      end
    endfunction

    // Queued frames of a stream against a firing time, all in the current time line
    function void show_queues(int stream, longint fire_ns);
      $display("scoreboard: stream %0d queues at the firing time %0d ns, certain up to %0d ns:", stream, fire_ns,
               fire_ns - intake_max_ns);
      for (int c = 0; c < NUM_CAN; c++) begin
        foreach (packer.queue[stream * NUM_CAN + c][i]) begin
          ref_frame frame = packer.queue[stream * NUM_CAN + c][i];
          $display("  %s handed over at %0d ns", frame.describe(), frame.handover_ns);
        end
      end
    endfunction

    // A container seen on a port's express interface
    function void express_frame(kgw_tx_frame frame);
      ref_container seen = new();
      kgw_slot_record slot;
      string key;
      string problem;
      last_model[frame.port] = null;
      express_history[frame.port].push_back(frame);
      if (express_history[frame.port].size() > 64) void'(express_history[frame.port].pop_front());
      if (!seen.parse(frame.data)) begin
        error($sformatf("port %0d sent a frame of %0d bytes that is no container", frame.port, frame.data.size()));
        return;
      end
      seen.port = frame.port;
      containers_seen[frame.port]++;
      if (!seen.parse_records(problem)) error($sformatf("port %0d container of stream %0d: %s", frame.port,
                                                         seen.stream, problem));
      key = slot_key(seen.stream, seen.container_time);
      if (stale_copy(seen, frame, key)) return;
      resolve_stale(seen.stream, "", frame.offer_clock, seen);
      if (!slots.exists(key)) begin
        if (!open_slot(seen, frame, key)) return;
      end
      slot = slots[key];
      check_copy(slot, seen, frame);
      slot.seen_number[frame.port] = seen.sequence_number;
      if (slot.mask == 2'b11 && slot.seen == 2'b11 && slot.seen_number[0] == slot.seen_number[1]) begin
        review_replicated_pair++;
      end
      check_offer(slot, frame);
      last_express[frame.port] = frame;
    endfunction

    // A copy of a slot fired before a restart is sent only if it started before the step's clock. One offered
    // later is an error, unless it is a slot of the new time with the same container time, which comes after
    // the stale one is settled. Returns 1 when the copy was taken as a stale one.
    function bit stale_copy(ref_container seen, kgw_tx_frame frame, string key);
      int at = find_stale(key);
      kgw_stale_slot entry;
      bit started;
      int p = frame.port;
      if (at < 0) return 1'b0;
      entry = stale[at];
      started = frame.offer_clock < entry.step_clock;
      if (!entry.pending[p] || (!started && seen.container_time == next_slot_ns[seen.stream])) return 1'b0;
      resolve_stale(seen.stream, key, frame.offer_clock, seen);
      entry.pending[p] = 1'b0;
      if (started) begin
        stale_started++;
      end else begin
        stale_offered++;
        error($sformatf("port %0d container of stream %0d, time %0d ns, fired before the restart in clock %0d, offered at %0d ns after it, when it must be dropped",
                        p, seen.stream, seen.container_time, entry.step_clock, frame.offer_ns));
      end
      if (entry.slot == null) begin
        if (!open_slot(seen, frame, key, 1'b1)) return 1'b1;
        entry.slot = slots[key];
      end
      check_copy(entry.slot, seen, frame);
      entry.slot.seen_number[p] = seen.sequence_number;
      last_express[p] = frame;
      return 1'b1;
    endfunction

    // Check that the first copy of a slot is the next one due, and predict the container. The copy of a slot
    // fired before a time step is not the next one due in the new time, and leaves that unchanged.
    function bit open_slot(ref_container seen, kgw_tx_frame frame, string key, bit stale_slot = 1'b0);
      kgw_slot_record slot = new();
      int eligible[NUM_CAN];
      int uncertain;
      int s = seen.stream;
      longint fire_ns = fire_time(seen.container_time);
      bit stepped = stepped_fire_ns.exists(key);
      if (stepped) begin
        fire_ns = stepped_fire_ns[key];
        stepped_fire_ns.delete(key);
        show_queues(s, fire_ns);
      end
      if (!listed[s]) begin
        error($sformatf("container for stream %0d, which no calendar lists", s));
        return 1'b0;
      end
      if (!stale_slot && next_slot_ns[s] >= 0 && seen.container_time != next_slot_ns[s]) begin
        if (seen.container_time > next_slot_ns[s]) begin
          slots_missed++;
          error($sformatf("stream %0d missed its slot at %0d ns, next container has time %0d ns", s,
                          next_slot_ns[s], seen.container_time));
        end else begin
          error($sformatf("stream %0d container time %0d ns is not the slot due at %0d ns", s,
                          seen.container_time, next_slot_ns[s]));
          return 1'b0;
        end
      end
      if (!stale_slot) next_slot_ns[s] = slot_after(s, seen.container_time);

      eligible_counts(s, fire_ns, seen, eligible, uncertain);
      ambiguous_taken += uncertain;

      // Take ages at the firing time, because the clock before the sequence request is not seen at the ports
      slot.selection = packer.select(s, fire_ns, eligible);
      foreach (slot.selection.expired[i]) begin
        counters.count_stream(s, DROP_EXPIRED);
        counters.count_channel(slot.selection.expired[i].channel, DROP_EXPIRED);
      end
      check_certain(slot.selection, seen, fire_ns);
      slot.stream = s;
      slot.container_time = seen.container_time;
      if (!stepped && fire_ns > seen.container_time - firing_lead_at(seen.container_time)) begin
        slot.arrival_ns = fire_ns + snapshot_delay_max_ns;
      end
      slot.sequence_number = sequencer.take(s);
      slot.mask = packer.streams[s].port_mask;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (slot.mask[p]) slot.copies[p] = packer.container(s, p, slot.sequence_number, seen.container_time,
                                                            slot.selection);
      end
      containers_built[s]++;
      if (slot.selection.taken.size() == 0) begin
        empty_seen++;
        empty_built[s]++;
      end
      records_seen += slot.selection.taken.size();
      slots[key] = slot;
      if (verbose > 0) begin
        $display("scoreboard: stream %0d slot %0d ns, %0d records (%0d uncertain), %0d expired, seq %0d", s,
                 seen.container_time, slot.selection.taken.size(), uncertain, slot.selection.expired.size(),
                 slot.sequence_number);
      end
      return 1'b1;
    endfunction

    // Name every record that was due by the nominal time and that the model takes but the container lacks
    function void check_certain(ref_selection selection, ref_container seen, longint fire_ns);
      foreach (selection.taken[i]) begin
        bit found = 1'b0;
        if (selection.taken[i].handover_ns + intake_max_ns > fire_ns) continue;
        certain_taken++;
        foreach (seen.records[r]) if (same_frame(selection.taken[i], seen.records[r])) found = 1'b1;
        if (!found) begin
          error($sformatf("stream %0d container %0d ns lacks %s, handed over at %0d ns, by its time less the lead",
                          seen.stream, seen.container_time, selection.taken[i].describe(),
                          selection.taken[i].handover_ns));
        end
      end
    endfunction

    // Compare a copy with the model byte for byte, and explain the first difference
    function void check_copy(kgw_slot_record slot, ref_container seen, kgw_tx_frame frame);
      ref_container want;
      int p = frame.port;
      if (!slot.mask[p]) begin
        error($sformatf("stream %0d container on port %0d outside its port mask", slot.stream, p));
        return;
      end
      if (slot.seen[p]) begin
        error($sformatf("stream %0d slot %0d ns sent twice on port %0d", slot.stream, slot.container_time, p));
        return;
      end
      slot.seen[p] = 1'b1;
      want = slot.copies[p];
      last_model[p] = want;
      if (seen.bytes.size() != want.bytes.size()) begin
        error($sformatf("stream %0d slot %0d ns port %0d: %0d bytes, model %0d (%0d records, model %0d)",
                        slot.stream, slot.container_time, p, seen.bytes.size(), want.bytes.size(),
                        seen.record_count, want.records.size()));
        explain(seen, want);
        return;
      end
      foreach (want.bytes[i]) begin
        if (seen.bytes[i] != want.bytes[i]) begin
          error($sformatf("stream %0d slot %0d ns port %0d: byte %0d is %02h, model %02h", slot.stream,
                          slot.container_time, p, i, seen.bytes[i], want.bytes[i]));
          explain(seen, want);
          return;
        end
      end
      foreach (slot.selection.taken[i]) begin
        longint latency = frame.offer_ns - slot.selection.taken[i].handover_ns;
        longint to_container = slot.container_time - slot.selection.taken[i].handover_ns;
        if (latency > latency_max_ns[slot.stream]) latency_max_ns[slot.stream] = latency;
        if (latency > latency_max_all_ns) latency_max_all_ns = latency;
        if (to_container > container_latency_max_ns[slot.stream]) begin
          container_latency_max_ns[slot.stream] = to_container;
        end
        if (to_container > container_latency_max_all_ns) container_latency_max_all_ns = to_container;
      end
    endfunction

    function void explain(ref_container seen, ref_container want);
      string problem;
      $display("  seen: seq %0d, %0d records, %0d record bytes", seen.sequence_number, seen.record_count,
               seen.record_bytes);
      $display("  model: seq %0d, %0d records, %0d record bytes", want.sequence_number, want.records.size(),
               want.record_bytes);
      void'(seen.parse_records(problem));
      for (int i = 0; i < seen.records.size() || i < want.records.size(); i++) begin
        $display("  record %0d: seen %s, model %s", i,
                 (i < seen.records.size()) ? seen.records[i].describe() : "-",
                 (i < want.records.size()) ? want.records[i].describe() : "-");
      end
    endfunction

    // Eight-clock rule and guard band on the express interface
    function void check_offer(kgw_slot_record slot, kgw_tx_frame frame);
      int p = frame.port;
      int tc = packer.streams[slot.stream].tc;
      longint open_ns = -1;
      longint close_ns = -1;
      longint reference_clock;
      longint reference_ns;
      bit shared;
      int clocks;

      if (!window_at(p, tc, frame.offer_ns, open_ns, close_ns)) begin
        error($sformatf("port %0d container of stream %0d offered at %0d ns outside a window of class %0d", p,
                        slot.stream, frame.offer_ns, tc));
        return;
      end

      // An offer after the window that holds the container time, or that opens next after it, is late if the
      // express interface stood idle there for longer than the offer limit while the frame could still end in
      // time
      begin
        longint own_open;
        longint own_close;
        longint idle_ns;
        if (own_window(p, tc, slot.container_time, own_open, own_close) && frame.offer_ns >= own_close) begin
          idle_ns = lane_idle(p, (slot.container_time > own_open) ? slot.container_time : own_open,
                              own_close - wire_ns(frame.data.size(), byte_time), frame.offer_clock);
          if (idle_ns >= 0) begin
            error($sformatf("port %0d container of stream %0d, time %0d ns, offered at %0d ns after its window %0d to %0d ns, where the express interface stood idle from %0d ns",
                            p, slot.stream, slot.container_time, frame.offer_ns, own_open, own_close, idle_ns));
          end
        end
      end

      // Count an offer before the container time, and one that waited while built in an earlier window
      begin
        longint build_ns = slot.container_time - firing_lead_at(slot.container_time);
        longint earlier_open;
        longint earlier_close;
        if (frame.offer_ns < slot.container_time) begin
          offers_before_container_time++;
          error($sformatf("port %0d container of stream %0d offered at %0d ns, before its container time %0d ns", p,
                          slot.stream, frame.offer_ns, slot.container_time));
        end else if (window_at(p, tc, build_ns, earlier_open, earlier_close) && earlier_close >= 0 &&
                     earlier_close <= slot.container_time) begin
          review_built_in_earlier_window++;
        end
      end

      // Check the guard band, so that the frame ends on the wire before the gate closes
      guard_checked++;
      if (close_ns >= 0 && frame.offer_ns + wire_ns(frame.data.size(), byte_time) > close_ns) begin
        guard_overruns++;
        error($sformatf("port %0d container of stream %0d offered at %0d ns runs past the close at %0d ns", p,
                        slot.stream, frame.offer_ns, close_ns));
      end else if (close_ns >= 0 && swap_at(p, close_ns)) begin
        review_fits_before_swap_close++;
      end

      // Reference time, the gate opening or container time or the previous container's last word in the window
      reference_ns = (slot.container_time > open_ns) ? slot.container_time : open_ns;
      reference_clock = time_track.first_clock_at(reference_ns);
      shared = last_express[p] != null && last_express[p].last_ns >= open_ns;
      if (shared && last_express[p].last_clock > reference_clock) reference_clock = last_express[p].last_clock;

      // A slot fired late at a forward step may reach the egress after its gate opened, and the bound then runs
      // from the latest time it can have arrived
      if (slot.arrival_ns > reference_ns) begin
        longint arrival_clock;
        if (frame.offer_ns <= slot.arrival_ns) begin
          late_offered_early++;
          return;
        end
        arrival_clock = time_track.first_clock_at(slot.arrival_ns);
        if (arrival_clock > reference_clock) reference_clock = arrival_clock;
      end
      if (reference_clock < 0) begin
        error($sformatf("port %0d stream %0d: reference time %0d ns is out of reach", p, slot.stream,
                        reference_ns));
        return;
      end
      clocks = int'(frame.offer_clock - reference_clock);
      offers_checked++;
      if (shared) begin
        if (clocks > offer_clocks_max_shared) offer_clocks_max_shared = clocks;
      end else if (clocks > offer_clocks_max) begin
        offer_clocks_max = clocks;
      end
      if (clocks > offer_limit_clocks) begin
        error($sformatf("port %0d container of stream %0d offered %0d clocks after its %s (limit %0d)", p,
                        slot.stream, clocks, shared ? "previous container's last word" : "gate opening",
                        offer_limit_clocks));
      end else if (clocks >= 0) begin
        if (shared) review_shared_window_offer++;
        if (!shared && reference_ns == slot.container_time && cycle_start(p, slot.container_time)) begin
          review_offset_zero_on_time++;
        end
        if (oversize_drop_ns.exists(tc) && slot.stream != oversize_drop_stream[tc] &&
            slot.container_time > oversize_drop_ns[tc] &&
            slot.container_time < oversize_drop_ns[tc] + schedule_at(p, frame.offer_ns).cycle_time) begin
          review_class_flows_after_oversize++;
          oversize_drop_ns.delete(tc);
        end
        foreach (past_base[p][i]) begin
          if (slot.container_time >= past_base[p][i] &&
              slot.container_time < past_base[p][i] + firing_lead_at(slot.container_time)) begin
            review_early_slot_after_past_base++;
          end
        end
      end
      if (clocks < 0) begin
        error($sformatf("port %0d container of stream %0d offered %0d clocks before its %s", p, slot.stream,
                        -clocks, shared ? "previous container ended" : "gate opening or container time"));
      end
    endfunction

    // Window of class tc that holds a time, or else the next one to open after it
    function bit own_window(int port, int tc, longint time_ns, output longint open_ns, output longint close_ns);
      gate_span_t spans_list[$];
      ref_schedule schedule = schedule_at(port, time_ns);
      if (window_at(port, tc, time_ns, open_ns, close_ns)) return 1'b1;
      if (schedule == null) return 1'b0;
      port_spans(port, time_ns, time_ns + 2 * schedule.cycle_time, spans_list);
      foreach (spans_list[i]) begin
        if (spans_list[i].start_ns >= time_ns && spans_list[i].gates[tc]) begin
          return window_at(port, tc, spans_list[i].start_ns, open_ns, close_ns);
        end
      end
      return 1'b0;
    endfunction

    // First time from from_ns up to latest_ns at which a port's express interface stood idle for more than the
    // offer limit before a clock, or -1. Only clocks in the time line since the last backward step and still
    // in the time ring are judged.
    function longint lane_idle(int port, longint from_ns, longint latest_ns, longint before_clock);
      longint cursor = time_track.first_clock_at(from_ns);
      if (cursor < 0 || latest_ns < from_ns || time_track.clock - cursor >= TIME_RING - 2) return -1;
      foreach (express_history[port][i]) begin
        kgw_tx_frame seen = express_history[port][i];
        if (seen.last_clock < cursor) continue;
        if (seen.offer_clock >= before_clock) break;
        if (seen.offer_clock - cursor > offer_limit_clocks && time_track.ring[cursor % TIME_RING] <= latest_ns) begin
          return time_track.ring[cursor % TIME_RING];
        end
        cursor = seen.last_clock + 1;
      end
      if (before_clock - cursor > offer_limit_clocks && time_track.ring[cursor % TIME_RING] <= latest_ns) begin
        return time_track.ring[cursor % TIME_RING];
      end
      return -1;
    endfunction

    // A gate-list swap of a port takes effect at this time
    function bit swap_at(int port, longint time_ns);
      foreach (schedules[port][i]) if (i > 0 && schedules[port][i].from_ns == time_ns) return 1'b1;
      return 1'b0;
    endfunction

    // A container time at the start of a cycle of the port's calendar
    function bit cycle_start(int port, longint time_ns);
      ref_calendar found;
      foreach (calendars[port][i]) if (calendars[port][i].from_ns <= time_ns) found = calendars[port][i];
      if (found == null || found.cycle_time <= 0 || time_ns < found.base_time) return 1'b0;
      return (time_ns - found.base_time) % found.cycle_time == 0;
    endfunction

    // Every slot due up to a time was seen on every port of its stream
    function void check_slots_until(longint deadline_ns);
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (!listed[s] || packer.streams[s].port_mask == 0) continue;
        if (next_slot_ns[s] >= 0 && next_slot_ns[s] < deadline_ns) begin
          slots_missed++;
          error($sformatf("stream %0d: no container for the slot at %0d ns", s, next_slot_ns[s]));
        end
      end
      foreach (slots[key]) begin
        kgw_slot_record slot = slots[key];
        if ((slot.seen | slot.dropped) != slot.mask && slot.container_time < deadline_ns) begin
          slots_missed++;
          error($sformatf("stream %0d slot %0d ns: copies seen on ports %b, mask %b", slot.stream,
                          slot.container_time, slot.seen, slot.mask));
        end
      end
    endfunction

    // Frames of a stream still queued that were handed over well before a time
    function int overdue(int stream, longint before_ns);
      int count = 0;
      for (int c = 0; c < NUM_CAN; c++) begin
        foreach (packer.queue[stream * NUM_CAN + c][i]) begin
          if (packer.queue[stream * NUM_CAN + c][i].handover_ns < before_ns) count++;
        end
      end
      return count;
    endfunction

    // Slots of a stream that have fired but whose container has not been seen yet
    function int slots_pending(int stream, longint now_ns);
      int count = 0;
      longint at = next_slot_ns[stream];
      while (at >= 0 && at - firing_lead_at(at) <= now_ns && count < 8) begin
        count++;
        at = slot_after(stream, at);
      end
      return count;
    endfunction

    function void summary();
      $display("scoreboard: %0d CAN frames accepted, %0d dropped, %0d records in %0d+%0d containers, %0d empty",
               frames_accepted, frames_dropped, records_seen, containers_seen[0], containers_seen[1], empty_seen);
      $display("scoreboard: offers checked %0d, worst %0d clocks after a gate opening, %0d after a previous container",
               offers_checked, offer_clocks_max, offer_clocks_max_shared);
      $display("scoreboard: worst CAN-to-container latency %0d ns to the offer, %0d ns to the container time",
               latency_max_all_ns, container_latency_max_all_ns);
      $display("scoreboard: %0d records due by the container time less the packing lead, %0d placed by the container",
               certain_taken, ambiguous_taken);
      $display("scoreboard: %0d slots missed, %0d of %0d guard bands overrun", slots_missed, guard_overruns,
               guard_checked);
      $display("scoreboard: copies of slots fired before a restart: %0d and %0d dropped, %0d started before it, %0d offered against the drop",
               stale_dropped[0], stale_dropped[1], stale_started, stale_offered);
      $display("scoreboard: %0d copies of slots fired late at a step offered before their latest arrival",
               late_offered_early);
    endfunction
  endclass

endpackage
