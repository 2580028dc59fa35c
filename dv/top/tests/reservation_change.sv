// Account reservations lowered and raised under traffic

int reservation[int];
int review_reservation_below_usage;

task automatic set_reservation(int account, int cells);
  bit [127:0] value = '0;
  value[11:0] = 12'(cells);
  table_write(TABLE_ACCOUNT, account, value);
  reservation[account] = cells;
endtask

task automatic read_account(int account, output int reserved_usage, output int shared_usage, output int cells);
  bit [127:0] value;
  table_read(TABLE_ACCOUNT, account, value);
  cells = value[11:0];
  reserved_usage = value[27:16];
  shared_usage = value[43:32];
endtask

// Burst of 76-byte records on channel 3 for stream 70, right after its slot
task automatic burst_70(int count);
  for (int i = 0; i < count; i++) begin
    hand_over(3, 29'h370, 1'b0, 1'b1, 4'd15);
    wait_ns(300);
  end
endtask

task automatic test_reservation_change();
  ref_stream entry;
  longint base;
  longint lead = 10000;
  longint cycle = 125000;
  longint offsets[$] = '{30000, 60000, 90000};
  int streams[$] = '{70, 71, 72};
  int reserved_usage;
  int shared_usage;
  int cells;
  int sum = 0;
  bit [31:0] value;
  $display("reservation_change: streams 70 to 72 under traffic, reservations lowered below and raised above usage");
  bring_up();
  watchdog_clocks = 2_500_000;

  foreach (streams[i]) begin
    entry = make_stream(streams[i], 2'b01);
    set_stream(streams[i], entry);
  end
  set_channel_default(0, stream_action(70));
  set_channel_default(1, stream_action(71));
  set_channel_default(2, stream_action(72));
  add_exact_rule(3, 1'b0, 29'h370, stream_action(70));
  set_reservation(70, 100);
  set_reservation(71, 40);
  set_reservation(72, 0);
  table_commit();
  start_port(0, cycle, lead, offsets, streams, 25000, time_track.linear_ns + 100000, base);

  for (int c = 0; c < 3; c++) begin
    u_can.bus[c].set_rates(1.0e6, 5.0e6);
    u_can.bus[c].add_periodic_load(60.0, 29'h100 * (c + 1), 6, 1'b0, 50);
    u_can.bus[c].start();
  end

  // Fill stream 70's reservation, then lower it below the usage
  wait_until_ns(base + cycle + offsets[0] + 2000);
  burst_70(24);
  read_account(70, reserved_usage, shared_usage, cells);
  $display("reservation_change: account 70 holds %0d reserved and %0d shared cells of %0d", reserved_usage, shared_usage, cells);
  if (reserved_usage <= 20) error($sformatf("reservation_change: account 70 holds only %0d reserved cells", reserved_usage));
  set_reservation(70, 20);
  set_reservation(71, 300);
  set_reservation(72, 150);
  table_commit();
  if (reserved_usage > reservation[70]) review_reservation_below_usage++;
  $display("reservation_change: reservations 20, 300 and 150 committed");

  // Raise stream 70's reservation again while its next burst is queued, and lower the others
  wait_until_ns(base + 2 * cycle + offsets[0] + 2000);
  burst_70(24);
  read_account(70, reserved_usage, shared_usage, cells);
  $display("reservation_change: account 70 holds %0d reserved and %0d shared cells of %0d", reserved_usage, shared_usage, cells);
  set_reservation(70, 500);
  set_reservation(71, 0);
  set_reservation(72, 10);
  table_commit();
  $display("reservation_change: reservations 500, 0 and 10 committed");

  // A third burst on the raised reservation
  wait_until_ns(base + 3 * cycle + offsets[0] + 2000);
  burst_70(24);
  wait_until_ns(base + 4 * cycle);
  stop_traffic();
  wait_until_ns(base + 7 * cycle);
  sb.check_slots_until(base + 6 * cycle);
  check_nothing_left(streams, cycle + lead + sb.intake_max_ns);
  check_counters(streams);

  // Recount once idle. Every cell must be free with no usage left, and the pool must equal the free cells less
  // the reservations.
  check_cells_full("reservation_change");
  foreach (reservation[account]) begin
    read_account(account, reserved_usage, shared_usage, cells);
    sum += reservation[account];
    if (cells != reservation[account] || reserved_usage != 0 || shared_usage != 0) begin
      error($sformatf("reservation_change: account %0d reads reservation %0d, usage %0d and %0d, expected %0d, 0 and 0",
                      account, cells, reserved_usage, shared_usage, reservation[account]));
    end
  end
  reg_read(WINDOW_BUFFER, BUFFER_RESERVED_SUM, value);
  if (value != sum) error($sformatf("reservation_change: RESERVED_SUM %0d, expected %0d", value, sum));
  reg_read(WINDOW_BUFFER, BUFFER_FREE_SHARED, value);
  if (int'(value) != 2048 - sum) error($sformatf("reservation_change: FREE_SHARED %0d, expected %0d", int'(value), 2048 - sum));
  reg_read(WINDOW_BUFFER, BUFFER_REFUSED, value);
  if (value != 0) error($sformatf("reservation_change: %0d allocations refused", value));
  $display("reservation_change: reservations sum to %0d, pool recount done", sum);
endtask
