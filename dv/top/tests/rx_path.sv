// Receive path from both ports to the CAN channels

// Bring the block up for a receive test, with no transmit schedule, so the ports send nothing
task automatic rx_bring_up(real nominal_bps = 2.0e6, real data_bps = 8.0e6);
  bring_up();
  rx_start();
  rx_start_buses(nominal_bps, data_bps);
  start_capture(0);
  start_capture(1);
  rx_sync_lanes();
endtask

// The first frame on each receive interface after reset is discarded, so send a filler on every one
task automatic rx_sync_lanes();
  byte unsigned filler[$];
  for (int k = 0; k < 60; k++) filler.push_back((k < 6) ? 8'h02 : (k == 12) ? 8'h08 : 8'h00);
  for (int p = 0; p < PORTS; p++) for (int lane = 0; lane < 2; lane++) rx_send(p, filler, lane == 0);
  wait_ns(3000);
  for (int p = 0; p < PORTS; p++) for (int lane = 0; lane < 2; lane++) begin
    if (!rx_synced[p][lane]) error($sformatf("port %0d lane %0d took no frame", p, lane));
    rx_discarded[p][lane] = 0;
  end
endtask

// Drain, compare every counter and the free cells, close the captures
task automatic rx_wrap_up(int streams[$], longint drain_ns);
  rx_drain(drain_ns);
  rx_check_counters(streams);
  rx_check_cells();
  for (int p = 0; p < PORTS; p++) begin
    if (u_eth.port[p].sent.size() != 0) error($sformatf("port %0d sent %0d frames with no schedule", p, u_eth.port[p].sent.size()));
    finish_capture(p);
  end
  rx_finish();
endtask

// Containers of three streams on both ports to six channels through the receive map
task automatic rx_path_traffic(string label);
  int streams[$] = '{40, 41, 42};
  bit [5:0] masks[3] = '{6'b000011, 6'b000100, 6'b101001};
  int latencies[3] = '{30000, 50000, 40000};
  bit [28:0] ids[$] = '{29'h120, 29'h120, 29'h0A5, 29'h3FF, 29'h1ABCDE5, 29'h0A5, 29'h7FF, 29'h0012345};
  bit [15:0] sequence_number[3] = '{16'd0, 16'd100, 16'hFFF0};
  int sent = 0;
  foreach (streams[k]) rx_stream(streams[k], masks[k], latencies[k]);
  table_commit();

  for (int n = 0; n < 30; n++) begin
    int k = n % 3;
    int route = (n / 3) % 4;
    ref_frame records[$];
    ref_container container;
    int count = $urandom_range(1, 3);
    repeat (count) records.push_back(rx_random_record(ids));
    container = rx_container(streams[k], sequence_number[k]++, rx_linear - 2000, records);
    sent += count;

    // Port A alone, port B alone, or both with the second copy a few microseconds behind
    case (route)
      0: rx_send(0, container.bytes);
      1: rx_send(1, container.bytes, n % 2);
      2: begin
        rx_send(0, container.bytes);
        wait_ns(3000);
        rx_send(1, container.bytes);
      end
      default: begin
        rx_send(1, container.bytes);
        wait_ns(3000);
        rx_send(0, container.bytes, 1'b0);
      end
    endcase
    wait_ns(70000);
  end
  $display("%s: %0d records sent in 30 containers, draining", label, sent);
  rx_drain(3_000_000);
endtask

task automatic test_rx_path();
  int streams[$] = '{40, 41, 42};
  $display("rx_path: containers of three streams on both ports to six channels through the receive map");
  rx_bring_up();
  rx_path_traffic("rx_path");
  rx_acceptance("rx_path");
  rx_wrap_up(streams, 3_000_000);
  if (rx.offers_timed < 10) error($sformatf("rx_path: only %0d frames met an idle controller, too few to time", rx.offers_timed));
  for (int c = 0; c < CHANNELS; c++) $display("rx_path: channel %0d took %0d frames", c, rx_delivered(c));
endtask
