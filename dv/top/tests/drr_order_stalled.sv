// Deficit round robin order behind a stalled preemptable interface

task automatic test_drr_order_stalled();
  int quantum[8] = '{default: 1536};
  bit drr_class[8] = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0};
  int first_index;
  int count;
  int seen[$];
  int expected[$];
  $display("drr_order_stalled: classes 0 to 3 with random quanta behind a stalled class 5 frame, seed %0d", seed);
  bring_up();
  bulk_host_resync();
  watchdog_clocks = 2_000_000;
  for (int tc = 0; tc < 4; tc++) begin
    quantum[tc] = $urandom_range(600, 20);
    set_class(0, tc, quantum[tc], 1522, 1'b0, 1'b0);
  end
  $display("drr_order_stalled: quanta %0d %0d %0d %0d", quantum[0], quantum[1], quantum[2], quantum[3]);

  // Class 5 is served last before the frames under test, so the turns begin at class 0
  order_stall(5, 64, first_index);
  count = $urandom_range(60, 30);
  for (int i = 0; i < count; i++) void'(order_send($urandom_range(3, 0), $urandom_range(80, 14)));
  drr_order(quantum, drr_class, 5, expected);
  order_release(first_index, count, seen);
  $display("drr_order_stalled: %0d frames queued in classes 0 to 3", count);
  order_compare("deficit round robin", seen, expected);
endtask
