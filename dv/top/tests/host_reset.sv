// Reset in the middle of host transfers

longint host_ready_clock;
longint host_ready_taken_clock;
longint host_apb_access_clock;
longint host_apb_start_clock;
longint host_apb_clocks;
bit host_apb_in_access;
bit host_watch_ready;
longint host_clock;

// First clock of host_in_tready after reset, whether a beat moved in it, the first APB access phase after it
// and the clocks of each access phase up to pready
always @(posedge clk) begin
  host_clock++;
  if (rst_n !== 1'b1) begin
    host_watch_ready = 1'b1;
  end else if (host_watch_ready && host_in_tready === 1'b1) begin
    host_watch_ready = 1'b0;
    host_ready_clock = host_clock;
    if (host_in_tvalid === 1'b1) host_ready_taken_clock = host_clock;
  end
  if (rst_n !== 1'b1) begin
    host_apb_in_access = 1'b0;
  end else if (apb_psel === 1'b1 && apb_penable === 1'b1) begin
    if (!host_apb_in_access) begin
      host_apb_in_access = 1'b1;
      host_apb_start_clock = host_clock;
      if (host_apb_access_clock < 0) host_apb_access_clock = host_clock;
    end
    if (apb_pready === 1'b1) begin
      host_apb_in_access = 1'b0;
      host_apb_clocks = host_clock - host_apb_start_clock + 1;
    end
  end
end

// Reset while a frame enters on host_in and a message leaves on host_out
task automatic host_reset_mid_transfer(output longint release_clock);
  kgw_ref_host_pkg::ref_host_frame frame;
  host.vif.out_stall_percent = 50;

  // Lead with a short frame, because port A's express context discards its first frame after a reset
  host_rx_drive(0, 1'b0, host_payload(8999, 0, 60, 16'h0800), 1'b1);
  host_rx_drive(0, 1'b0, host_payload(9000, 0, 1400, 16'h0800), 1'b1);
  while (host_out_open == null) @(posedge clk);
  frame = host_frame(3, 0, 1500, 1'b1, 8'hEE);
  void'(host_send(frame));
  repeat (100) @(posedge clk);
  if (host_out_open == null || host.vif.in_queue.size() == 0) error("host_reset: the transfers were not both in progress");
  $display("host_reset: reset with %0d beats left on host_in and %0d words taken on host_out",
           host.vif.in_queue.size(), host_out_open == null ? 0 : host_out_open.words.size());
  rst_n = 1'b0;
  repeat (20) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  #1;
  release_clock = host_clock;
  host.vif.out_stall_percent = 0;
endtask

task automatic test_host_reset();
  longint release_clock;
  longint delay;
  longint first_access_clocks;
  bit [31:0] status;
  $display("host_reset: reset in mid-transfer in both directions, then accesses in the first clock");
  host_bring_up();
  host.idle_percent = 0;
  for (int p = 0; p < PORTS; p++) reg_write(WINDOW_ETH_INGRESS[p], 1, 32'h1);

  // First reset measures the clocks from the release to the end of the init sweep
  host_ready_taken_clock = -1;
  host_reset_mid_transfer(release_clock);
  while (host_in_tready !== 1'b1) @(posedge clk);
  repeat (2) @(posedge clk);
  delay = host_ready_clock - release_clock;
  $display("host_reset: host_in_tready rose %0d clocks after the reset, the first beat %s in that clock", delay,
           host_ready_taken_clock == host_ready_clock ? "moved" : "did not move");
  if (host_ready_taken_clock != host_ready_clock) error("host_reset: no host_in beat moved in the first ready clock");
  wait_init();
  for (int p = 0; p < PORTS; p++) reg_write(WINDOW_ETH_INGRESS[p], 1, 32'h1);
  host_drain();

  // Second reset, with a register read timed to its first operational clock
  host_ready_taken_clock = -1;
  host_reset_mid_transfer(release_clock);
  host_apb_access_clock = -1;
  while (host_clock < release_clock + delay - 3) begin
    @(posedge clk);
    #1;
  end
  host.read_ok(WINDOW_HOST + 16'(HOST_STATUS * 4), status);
  first_access_clocks = host_apb_clocks;
  if (host_apb_access_clock != host_ready_clock) begin
    error($sformatf("host_reset: register access phase in clock %0d, first operational clock %0d",
                    host_apb_access_clock, host_ready_clock));
  end
  if (host_ready_taken_clock != host_ready_clock) error("host_reset: no host_in beat moved in the first ready clock");
  if (status[0] !== 1'b1) error($sformatf("host_reset: STATUS 0x%08h read in the first clock lacks init done", status));

  // Model and monitors start again with the block
  host_model = new();
  host_latency_clock = '{default: '{}};
  host_reports_expected = {};
  host_out_messages = {};
  host_frames.delete();
  for (int p = 0; p < PORTS; p++) begin
    for (int lane = 0; lane < 2; lane++) begin
      tx_frames[p][lane] = {};
      host_tx_first_ns[p][lane] = {};
      host_tx_first_clock[p][lane] = {};
      host_rx_driven[p][lane] = {};
      host_rx_to_host[p][lane] = {};
      host_rx_first_ns[p][lane] = {};
      host_rx_first_clock[p][lane] = {};
      host_rx_discarded[p][lane] = {};
    end
  end

  // Traffic after the cut message and the discarded beats
  host_wait_sent();
  for (int p = 0; p < PORTS; p++) reg_write(WINDOW_ETH_INGRESS[p], 1, 32'h1);
  reg_read(WINDOW_HOST, HOST_STATUS, status);
  if (status[1] !== 1'b1) error($sformatf("host_reset: STATUS 0x%08h lacks the resynchronized bit", status));

  // The access in the first clock completes as a later one does
  $display("host_reset: STATUS read took %0d clocks in the first operational clock and %0d later",
           first_access_clocks, host_apb_clocks);
  if (first_access_clocks != host_apb_clocks) error("host_reset: the first-clock access did not complete normally");
  for (int i = 0; i < 6; i++) begin
    void'(host_send(host_frame(1 + i % 3, i % 8, 100 + 37 * i, i % 2, 8'(host_serial))));
    host_rx_drive(i % 2, i % 2, host_payload(9100 + i, 0, 80 + 20 * i, 16'h0800), 1'b1);
  end
  host_wait_sent();
  host_drain();
  if (host_out_cut != 2) error($sformatf("host_reset: %0d messages cut on host_out, expected 2", host_out_cut));
  host_check_ports();
  host_check_reports();
  host_check_received();
  host_check_counters();
endtask
