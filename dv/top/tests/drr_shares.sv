// Deficit round robin shares

task automatic test_drr_shares();
  ref_stream entry;
  longint base;
  longint lead = 10000;
  longint cycle = 125000;
  longint offsets[$] = '{60000};
  int streams[$] = '{60};
  int quanta[CHANNELS] = '{76, 100, 150, 250, 400, 700};
  int cycles = 6;
  int bytes_taken[CHANNELS];
  int limited = 0;
  int carried = 0;
  $display("drr_shares: six channels feed stream 60 with more than a container per cycle");
  bring_up();
  watchdog_clocks = 2_000_000;

  entry = make_stream(60, 2'b01);
  set_stream(60, entry);
  for (int c = 0; c < CHANNELS; c++) begin
    add_masked_rule(c, c, 1'b0, 29'h0, {3'b111, 1'b1, 29'h0}, stream_action(60));
    set_quantum(c, quanta[c]);
  end
  table_commit();
  start_port(0, cycle, lead, offsets, streams, 20000, time_track.linear_ns + 100000, base);

  // Ten records per channel in each of the first four cycles, about 1,900 bytes a cycle in a per-channel
  // pattern of lengths, then two cycles that drain the backlog
  for (int k = 1; k <= cycles; k++) begin
    longint fire_ns = base + k * cycle + offsets[0] - firing_lead(lead);
    wait_until_ns(fire_ns - 45000);
    for (int j = 0; j < 10 && k <= cycles - 2; j++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        hand_over(c, 29'h600 + 29'(16 * c + j), 1'b0, (c + j) % 3 != 0, 4'(6 + (3 * c + 5 * j + k) % 10));
      end
      wait_ns(700);
    end

    // Deficits and queue depths the model carries to the next slot
    wait_until_ns(fire_ns + 30000);
    $display("drr_shares: cycle %0d, deficits %0d %0d %0d %0d %0d %0d, pointer %0d, %0d records queued", k,
             sb.packer.deficit[60][0], sb.packer.deficit[60][1], sb.packer.deficit[60][2], sb.packer.deficit[60][3],
             sb.packer.deficit[60][4], sb.packer.deficit[60][5], sb.packer.pointer[60], sb.packer.queued(60));
    for (int c = 0; c < CHANNELS; c++) if (sb.packer.deficit[60][c] != 0) carried++;
  end

  // Drain the backlog
  wait_until_ns(base + (cycles + 3) * cycle);
  sb.check_slots_until(base + (cycles + 2) * cycle);
  check_nothing_left(streams, cycle + lead + sb.intake_max_ns);
  check_counters(streams);

  // Shares per channel over the slots that ended at a limit
  foreach (sb.slots[key]) begin
    kgw_slot_record slot = sb.slots[key];
    if (slot.stream != 60) continue;
    if (slot.selection.taken.size() == MAX_RECORDS || slot.selection.record_bytes > MAX_RECORD_BYTES - 76) begin
      limited++;
      foreach (slot.selection.taken[i]) bytes_taken[slot.selection.taken[i].channel] += slot.selection.taken[i].record_length();
    end
  end
  for (int c = 0; c < CHANNELS; c++) begin
    $display("drr_shares: channel %0d quantum %0d took %0d bytes in full slots", c, quanta[c], bytes_taken[c]);
  end
  $display("drr_shares: %0d slots ended at a limit, %0d deficits carried", limited, carried);
  if (limited < cycles - 2) error($sformatf("drr_shares: only %0d slots reached the container limit", limited));
  if (carried < cycles) error($sformatf("drr_shares: only %0d deficits carried to a next slot", carried));
  for (int c = 0; c < CHANNELS; c++) if (bytes_taken[c] == 0) error($sformatf("drr_shares: channel %0d got no share", c));
endtask
