// Deterministic CAN egress

task automatic test_can_egress_acceptance();
  int streams[$] = '{40, 41, 42, 80};
  int in_order;
  int timed;
  int frames;
  int at_launch;
  int pairs;
  int late_offers;
  $display("can_egress_acceptance: every frame of the rx_path traffic and of a 123-record container must reach an idle");
  $display("can_egress_acceptance: controller within one clock of its launch, and frames of one ID keep their order");
  rx_bring_up(10.0e6, 10.0e6);
  watchdog_clocks = 3_000_000;
  rx_path_traffic("can_egress_acceptance");
  rx_stream(80, 6'b000100, 0);
  table_commit();
  backlog_run("can_egress_acceptance", 80, 2, 16'd1, 200_000, in_order, timed);
  late_offers = rx.acceptance("can_egress_acceptance", frames, at_launch, pairs);
  $display("can_egress_acceptance: %0d frames, %0d met an idle controller at their launch, %0d after their bound, %0d same-ID pairs",
           frames, at_launch, late_offers, pairs);
  if (late_offers != 0) error($sformatf("can_egress_acceptance: %0d frames reached the controller after their bound", late_offers));
  if (at_launch < 20) error($sformatf("can_egress_acceptance: only %0d frames met an idle controller at their launch", at_launch));
  if (pairs == 0) error("can_egress_acceptance: no two frames of one ID reached a channel");
  rx_wrap_up(streams, 1_000_000);
endtask
