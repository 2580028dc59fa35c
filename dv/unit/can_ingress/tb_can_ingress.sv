// CAN ingress unit testbench

`timescale 1ns / 1ps

module tb;
  import kgw_pkg::*;
  import can_ingress_tb_pkg::*;

  localparam int LANE_S = 0;
  localparam int LANE_BE = 1;
  localparam int RESET_CLOCKS = 5;

  // Worst-case intake time outside a commit pause
  localparam int INTAKE_BOUND_CLOCKS = 501;
  localparam int BUFFER_ALLOC_LATENCY = 6;

  logic clk;
  logic init_done;
  logic operational;

  can_ingress_tb_if tb_if (.clk(clk));
  kgw_csr_if csr ();
  kgw_table_if tables ();
  kgw_stat_if stat ();
  kgw_time_if time_bus ();
  kgw_fabric_src_if fabric ();
  kgw_buf_if buffer ();

  logic [NUM_CAN-1:0] can_rx_valid;
  logic [NUM_CAN-1:0] can_rx_ready;
  logic [NUM_CAN-1:0] can_rx_first;
  logic [NUM_CAN-1:0] can_rx_last;
  logic [NUM_CAN-1:0][31:0] can_rx_data;
  logic [NUM_CAN-1:0][CAN_ID_W-1:0] can_rx_id;
  logic [NUM_CAN-1:0] can_rx_ide;
  logic [NUM_CAN-1:0] can_rx_fdf;
  logic [NUM_CAN-1:0] can_rx_brs;
  logic [NUM_CAN-1:0] can_rx_esi;
  logic [NUM_CAN-1:0][DLC_W-1:0] can_rx_dlc;
  logic [NUM_CAN-1:0][31:0] can_rx_timestamp;

  kgw_can_ingress u_dut (
    .clk(clk),
    .rst_n(tb_if.rst_n),
    .operational(operational),
    .init_done(init_done),
    .csr(csr),
    .tables(tables),
    .stat(stat),
    .time_bus(time_bus),
    .fabric(fabric),
    .buffer(buffer),
    .can_rx_valid(can_rx_valid),
    .can_rx_ready(can_rx_ready),
    .can_rx_first(can_rx_first),
    .can_rx_last(can_rx_last),
    .can_rx_data(can_rx_data),
    .can_rx_id(can_rx_id),
    .can_rx_ide(can_rx_ide),
    .can_rx_fdf(can_rx_fdf),
    .can_rx_brs(can_rx_brs),
    .can_rx_esi(can_rx_esi),
    .can_rx_dlc(can_rx_dlc),
    .can_rx_timestamp(can_rx_timestamp)
  );

  // The block raises operational once every unit is through its sweep
  assign operational = init_done && tb_if.rst_n;
  assign tb_if.init_done = init_done;

  bench b;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // Sample every port at the rising edge
  always @(posedge clk) begin
    if (b != null) begin
      b.cycle++;
      if (b.watchdog_limit != 0 && b.cycle > b.watchdog_limit) begin
        $display("ERROR [%0d] watchdog: test %s did not finish", b.cycle, b.test_name);
        $fatal(1, "ERROR watchdog");
      end

      // Drive the handover beats
      for (int channel = 0; channel < NUM_CAN; channel++) begin
        if (can_rx_valid[channel] && can_rx_ready[channel]) begin
          b.intake_beat(channel, b.tx_queue[channel][0]);
          b.beat_taken[channel] = 1;
          b.accept_cycle[channel] = b.cycle;
        end
      end

      if (tb_if.rst_n) begin
        monitor_buffer();
        monitor_fabric();
        if (stat.valid && stat.ready) begin
          b.stat_received(stat.event_data);
        end
      end
    end
  end

  // Buffer manager model with in-order allocation answers, a cell store and frees back to the pool
  function automatic void monitor_buffer();
    // Plan the answer to an allocation
    if (buffer.alloc_valid && buffer.alloc_ready) begin
      alloc_response_s response;
      b.alloc_counter++;
      response.ok = !b.refuse_account[buffer.alloc_account] && b.free_pool.size() > 0
                    && !($urandom_range(99) < b.refuse_percent) && b.alloc_counter != b.refuse_nth;
      if (response.ok) begin
        int pick;
        pick = $urandom_range(b.free_pool.size() - 1);
        response.handle = 11'(b.free_pool[pick]);
        b.free_pool.delete(pick);
        b.cell_owned[response.handle] = 1;
        b.cells_allocated++;
      end else begin
        response.handle = 11'($urandom);
        b.refusals++;
      end
      response.due = b.cycle + $urandom_range(b.alloc_latency_max, b.alloc_latency_min);
      b.alloc_queue.push_back(response);
    end

    // Store a write
    if (buffer.write_valid && buffer.write_ready) begin
      if (!b.cell_owned[buffer.write_handle]) begin
        b.report_error($sformatf("write to cell %0d the unit does not own", buffer.write_handle));
      end
      b.cell_mem[buffer.write_handle] = buffer.write_data;
    end

    // Return a freed cell to the pool
    if (buffer.free_valid && buffer.free_ready) begin
      if (!b.cell_owned[buffer.free_handle]) begin
        b.report_error($sformatf("free of cell %0d the unit does not own", buffer.free_handle));
      end
      b.cell_owned[buffer.free_handle] = 0;
      b.free_pool.push_back(int'(buffer.free_handle));
      b.cells_freed++;
    end

    // Flag reads and link requests
    if (buffer.read_valid || buffer.link_write_valid || buffer.link_read_valid) begin
      b.report_error("read or link request from the unit");
    end
  endfunction

  // Fabric sinks collect flits, check each packet at its tail and free its cells
  function automatic void monitor_fabric();
    for (int lane = 0; lane < 2; lane++) begin
      if (fabric.valid[lane] && fabric.ready[lane]) begin
        flit_t flit;
        flit = fabric.flit[lane];

        // Check the sink, the head mark and the cell owner
        if (flit.endpoint != ((lane == LANE_S) ? SINK_PACKER : SINK_CAN_EGRESS)) begin
          b.report_error($sformatf("lane %0d flit for sink %0d", lane, flit.endpoint));
        end
        if (flit.head != (b.lane_handles[lane].size() == 0)) begin
          b.report_error($sformatf("lane %0d head mark %0d out of place", lane, flit.head));
        end
        if (!b.cell_owned[flit.handle]) begin
          b.report_error($sformatf("lane %0d flit carries cell %0d the unit does not own", lane, flit.handle));
        end

        // Collect the cells
        if (flit.head) begin
          b.lane_desc[lane] = flit.desc;
          b.lane_head_cycle[lane] = b.cycle;
        end
        b.lane_handles[lane].push_back(flit.handle);

        // Check the packet at its tail and free its cells
        if (flit.tail) begin
          b.packet_received(lane, b.lane_desc[lane], b.lane_handles[lane], b.lane_head_cycle[lane]);
          for (int index = 0; index < b.lane_handles[lane].size(); index++) begin
            b.cell_owned[b.lane_handles[lane][index]] = 0;
            b.free_pool.push_back(int'(b.lane_handles[lane][index]));
          end
          b.lane_handles[lane].delete();
        end
      end
    end
  endfunction

  // Drive every input at the falling edge
  always @(negedge clk) begin
    if (b != null) begin
      b.monotonic64 += b.time_step_ns;
      b.linear64 += b.time_step_ns;
      time_bus.monotonic_ns <= b.monotonic64[31:0];
      time_bus.linear_ns <= b.linear64;
      drive_controllers();
      drive_buffer();
      for (int lane = 0; lane < 2; lane++) begin
        fabric.ready[lane] <= tb_if.rst_n && !b.fabric_block[lane] && ($urandom_range(99) < b.fabric_ready_percent[lane]);
      end
      stat.ready <= tb_if.rst_n && ($urandom_range(99) < b.stat_ready_percent);
    end
  end

  // Controllers hold a beat until it is taken, and may pause between beats
  function automatic void drive_controllers();
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      // Retire a taken beat
      if (b.beat_taken[channel]) begin
        void'(b.tx_queue[channel].pop_front());
        b.beat_taken[channel] = 0;
        b.driving[channel] = 0;
      end
      b.release_paced(channel);

      // Drive the next beat after a random gap
      if (!b.driving[channel] && b.tx_queue[channel].size() > 0 && $urandom_range(99) >= b.beat_gap_percent) begin
        beat_s beat;
        b.driving[channel] = 1;
        beat = b.tx_queue[channel][0];
        can_rx_valid[channel] <= 1'b1;
        can_rx_first[channel] <= beat.first;
        can_rx_last[channel] <= beat.last;
        can_rx_data[channel] <= beat.data;
        can_rx_id[channel] <= beat.id;
        can_rx_ide[channel] <= beat.ide;
        can_rx_fdf[channel] <= beat.fdf;
        can_rx_brs[channel] <= beat.brs;
        can_rx_esi[channel] <= beat.esi;
        can_rx_dlc[channel] <= beat.dlc;
        can_rx_timestamp[channel] <= beat.timestamp;
      end else if (!b.driving[channel]) begin
        can_rx_valid[channel] <= 1'b0;
      end
    end
  endfunction

  // Answer allocations when they are due
  function automatic void drive_buffer();
    if (b.alloc_shown) begin
      void'(b.alloc_queue.pop_front());
      b.alloc_shown = 0;
    end
    buffer.alloc_resp_valid <= 1'b0;
    buffer.alloc_resp_ok <= 1'b0;
    buffer.alloc_resp_handle <= 11'($urandom);
    if (tb_if.rst_n && b.alloc_queue.size() > 0 && b.alloc_queue[0].due <= b.cycle + 1) begin
      buffer.alloc_resp_valid <= 1'b1;
      buffer.alloc_resp_ok <= b.alloc_queue[0].ok;
      buffer.alloc_resp_handle <= b.alloc_queue[0].handle;
      b.alloc_shown = 1;
    end
    buffer.alloc_ready <= tb_if.rst_n && ($urandom_range(99) < b.alloc_ready_percent);
    buffer.write_ready <= tb_if.rst_n && ($urandom_range(99) < b.write_ready_percent);
    buffer.free_ready <= tb_if.rst_n && ($urandom_range(99) < b.free_ready_percent);
  endfunction

  // Test sequences
  `include "can_ingress_tests.svh"

  initial begin
    string test_name;
    int unsigned seed;

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("[0] test %s seed %0d", test_name, seed);

    // Quiet inputs
    tb_if.rst_n = 1'b0;
    can_rx_valid = '0;
    csr.req_valid = 1'b0;
    csr.req_write = 1'b0;
    csr.req_addr = '0;
    csr.req_wdata = '0;
    tables.req_valid = 1'b0;
    tables.req_write = 1'b0;
    tables.req_table = TABLE_CAN_EXACT;
    tables.req_index = '0;
    tables.req_data = '0;
    tables.pause_request = 1'b0;
    time_bus.nanos = '0;
    time_bus.seconds = '0;
    time_bus.fraction = '0;
    time_bus.step_valid = 1'b0;
    time_bus.step_offset = '0;
    buffer.read_ready = 1'b0;
    buffer.read_resp_valid = 1'b0;
    buffer.read_resp_data = '0;
    buffer.link_write_ready = 1'b0;
    buffer.link_read_ready = 1'b0;
    buffer.link_resp_valid = 1'b0;
    buffer.link_resp_next = '0;

    b = new(tb_if, csr, tables);
    b.test_name = test_name;
    b.monotonic64 = 64'h0000_0000_FFFE_0000 + 64'($urandom_range(65535));
    b.linear64 = 64'h1_0000_0000 + 64'($urandom);

    b.apply_reset(RESET_CLOCKS);
    b.wait_init();

    case (test_name)
      "exact_ids": test_exact_ids();
      "exact_over_masked": test_exact_over_masked();
      "masked_priority": test_masked_priority();
      "default_actions": test_default_actions();
      "local_forward": test_local_forward();
      "malformed": test_malformed();
      "policer": test_policer();
      "walker_refresh": test_walker_refresh();
      "no_buffer": test_no_buffer();
      "congested": test_congested();
      "commit_pause": test_commit_pause();
      "intake_overflow": test_intake_overflow();
      "intake_latency": test_intake_latency();
      "reset_resync": test_reset_resync();
      "reset_after_pause": test_reset_after_pause();
      "table_access": test_table_access();
      "random": test_random(0);
      "random_refuse": test_random(5);
      default: b.report_error($sformatf("unknown test %s", test_name));
    endcase

    b.progress("done");
    $display("[%0d] %s: %0d frames accepted of %0d complete frames, longest intake time %0d clocks", b.cycle, test_name,
             b.frames_accepted, b.frames_handed, b.max_intake_clocks);
    $display("[%0d] %s: cells allocated %0d, freed by the unit %0d, refusals %0d", b.cycle, test_name,
             b.cells_allocated, b.cells_freed, b.refusals);
    if (b.error_count != 0) begin
      $fatal(1, "ERROR %0d errors", b.error_count);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
