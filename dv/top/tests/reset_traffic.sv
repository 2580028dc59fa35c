// Reset in mid-traffic

// Nothing is accepted or offered while the block is in reset or in its sweep
task automatic watch_quiet(int clocks);
  repeat (clocks) begin
    @(posedge clk);
    if (can_rx_ready !== '0) error($sformatf("can_rx_ready %b during reset or the sweep", can_rx_ready));
    if (can_tx_valid !== '0 || can_tx_abort_request !== '0) error("CAN transmit active during reset or the sweep");
    if (eth_tx_express_tvalid !== '0 || eth_tx_preempt_tvalid !== '0) error("Ethernet transmit active during reset or the sweep");
    if (eth_rx_express_tready !== '0 || eth_rx_preempt_tready !== '0) error("Ethernet receive ready during reset or the sweep");
    if (eth_hold_request !== '0) error("hold_request high during reset or the sweep");
    if (host_in_tready !== 1'b0 || host_out_tvalid !== 1'b0) error("host stream active during reset or the sweep");
    if (apb_pready !== 1'b0) error("pready high during reset or the sweep");
    if (irq !== 1'b0 || pulse_out !== 1'b0) error("irq or pulse_out high during reset or the sweep");
  end
endtask

// Channels are disabled while the tables are written, so that no frame meets the commit
task automatic configure_reset_traffic(output longint base);
  ref_stream entry;
  longint offsets[$] = '{20000, 60000};
  int streams[$] = '{30, 31};
  reg_write(WINDOW_CAN_INGRESS, CAN_INGRESS_CONTROL, 32'h0);
  ingress_off_from = time_track.linear_ns - 6;
  ingress_off_to = 64'h7FFF_FFFF_FFFF_FFFF;
  entry = make_stream(30, 2'b01);
  set_stream(30, entry);
  entry = make_stream(31, 2'b01);
  set_stream(31, entry);
  set_channel_default(0, stream_action(30));
  set_channel_default(1, stream_action(31));
  set_channel_default(2, stream_action(31));
  table_commit();
  reg_write(WINDOW_CAN_INGRESS, CAN_INGRESS_CONTROL, 32'h3F);
  ingress_off_to = time_track.linear_ns - 3;
  start_port(0, 125000, 10000, offsets, streams, 30000, time_track.linear_ns + 100000, base);
endtask

task automatic test_reset_traffic();
  longint base;
  int apb_id;
  int first_id;
  apb_response_t response;
  apb_response_t first_response;
  longint apb_clock;
  longint ready_clock;
  can_frame first_frame;
  int used[$] = '{30, 31};
  $display("reset_traffic: reset while CAN frames, containers and APB accesses are in flight");
  $display("reset_traffic: no traffic on the Ethernet receive and host ports, which are only checked idle through reset and the sweep");
  bring_up();
  watchdog_clocks = 3_000_000;
  configure_reset_traffic(base);
  for (int c = 0; c < 3; c++) begin
    u_can.bus[c].set_rates(1.0e6, 5.0e6);
    u_can.bus[c].add_periodic_load(70.0, 29'h100 * (c + 1), 4, 1'b0, 50);
    u_can.bus[c].start();
  end

  for (int round = 0; round < 3; round++) begin
    // Reset while a container is on the express interface
    wait_until_ns(base + 2 * 125000);
    while (eth_tx_express_tvalid[0] !== 1'b1) @(posedge clk);
    repeat (3) @(posedge clk);
    $display("reset_traffic: round %0d, reset with a container on the wire at %0d ns", round, time_track.linear_ns);
    checking = 1'b0;
    first_id = host.queue_access(1'b0, WINDOW_PACKER + 16'(4 * PACKER_STATUS), '0, '0);
    rst_n <= 1'b0;
    repeat (7 + round) @(posedge clk);
    rst_n <= 1'b1;
    sb.reset_block();
    staged = 0;
    exact_used.delete();

    // A global read and a CAN frame wait through the sweep for the first operational clock
    apb_id = host.queue_access(1'b0, GLOBAL_STATUS, '0, '0);
    first_frame = make_can_frame(0, 29'h7F0, 1'b0, 1'b0, 4'd2);
    u_can.bus[0].controller.on_receive(first_frame);
    watch_quiet(2000);
    checking = 1'b1;
    fork
      begin
        while (can_rx_ready[0] !== 1'b1) @(posedge clk);
        ready_clock = time_track.clock;
      end
      begin
        host.wait_access(first_id, first_response);
        apb_clock = time_track.clock;
        host.wait_access(apb_id, response);
      end
    join

    // The access held through reset and the sweep completes within a forwarded access time of the first clock
    if (!first_response.rdata[0]) error("reset_traffic: the packer does not show init done to the first access");
    if (!response.rdata[0]) error("reset_traffic: the global STATUS does not show INIT_DONE after the sweep");
    if (apb_clock - ready_clock > 6 || apb_clock < ready_clock) begin
      error($sformatf("reset_traffic: APB completed in clock %0d, CAN ready rose in clock %0d", apb_clock, ready_clock));
    end
    $display("reset_traffic: first APB access done %0d clocks after CAN ready rose", apb_clock - ready_clock);
    configure_reset_traffic(base);
  end
  wait_until_ns(base + 4 * 125000);
  sb.check_slots_until(base + 3 * 125000);
  check_nothing_left(used, 125000 + 10000 + sb.intake_max_ns);
  check_counters(used);
endtask
