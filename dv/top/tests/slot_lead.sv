// Slots at offset 0 and below the packing lead

task automatic test_slot_lead();
  ref_stream entry;
  longint base;
  longint lead = 10000;
  longint cycle = 125000;
  longint offsets[$] = '{0, 5000, 9500, 30000};
  int streams[$] = '{4, 5, 6, 7};
  int cycles = 10;
  $display("slot_lead: slots at 0, 5000 and 9500 ns with a lead of %0d ns", lead);
  bring_up();

  foreach (streams[i]) begin
    entry = make_stream(streams[i], 2'b01);
    set_stream(streams[i], entry);
  end
  add_exact_rule(0, 1'b0, 29'h040, stream_action(4));
  add_exact_rule(1, 1'b0, 29'h050, stream_action(5));
  add_exact_rule(2, 1'b0, 29'h060, stream_action(6));
  add_exact_rule(3, 1'b0, 29'h070, stream_action(7));
  add_exact_rule(3, 1'b0, 29'h041, stream_action(4));
  table_commit();
  start_port(0, cycle, lead, offsets, streams, 4000, time_track.linear_ns + 100000, base);

  u_can.bus[0].add_periodic(29'h040, 1'b0, 1'b0, 1'b0, 8, 70000.0, 0.0);
  u_can.bus[1].add_periodic(29'h050, 1'b0, 1'b1, 1'b1, 6, 110000.0, 5000.0);
  u_can.bus[2].add_periodic(29'h060, 1'b0, 1'b0, 1'b0, 2, 50000.0, 9000.0);
  u_can.bus[3].add_periodic(29'h070, 1'b0, 1'b1, 1'b1, 9, 80000.0, 2000.0);
  u_can.bus[3].add_periodic(29'h041, 1'b0, 1'b0, 1'b0, 1, 130000.0, 4000.0);
  for (int c = 0; c < 4; c++) u_can.bus[c].start();

  wait_until_ns(base + cycles * cycle);
  sb.check_slots_until(base + (cycles - 1) * cycle);
  if (sb.offers_checked < 4 * (cycles - 2)) error($sformatf("slot_lead: only %0d offers checked", sb.offers_checked));
endtask
