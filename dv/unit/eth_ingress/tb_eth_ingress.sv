// Ethernet ingress testbench

module tb;
  import kgw_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int PORT = 0;
  localparam int ALLOC_LATENCY = 6;

  typedef byte unsigned bytes_t[$];

  typedef struct {
    bytes_t data;
    bit     mac_error;
    int     context_index;
  } frame_t;

  typedef struct {
    int    stream;
    int    sequence_number;
    int    length;
    int    rx_port;
    bit    host;
    int    rx_context;
    bytes_t data;
  } packet_t;

  typedef struct packed {
    bit [47:0] destination;
    bit [11:0] vid;
    bit        valid;
    bit [7:0]  stream;
  } id_entry_t;

  typedef struct {
    bit       enable;
    bit       container;
    int       max_sdu;
    int       gate_mode;
    int       gate_tc;
    bit       sticky_enable;
    bit       meter_enable;
    int       meter;
  } filter_entry_t;

  logic clk;
  logic rst_n;
  logic operational;
  logic init_done;
  int errors;
  int checked;
  string test_name;
  int unsigned seed;
  int fabric_stall_percent;
  int stat_stall_percent;
  int frer_stall_percent;
  bit check_data;

  kgw_csr_if csr ();
  kgw_table_if tables ();
  kgw_stat_if stat ();
  kgw_time_if time_bus ();
  kgw_fabric_src_if fabric ();
  kgw_buf_if buffer ();
  kgw_frer_rec_if frer[2] ();
  logic [NUM_TC-1:0] gate_state;
  // Unpacked, so that the two context drivers never write one variable
  logic [31:0] rx_tdata[2];
  logic [3:0] rx_tkeep[2];
  logic rx_tlast[2];
  logic rx_tuser[2];
  logic rx_tvalid[2];
  logic rx_tready[2];

  kgw_eth_ingress #(
    .PORT(PORT)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .csr(csr),
    .tables(tables),
    .stat(stat),
    .time_bus(time_bus),
    .fabric(fabric),
    .buffer(buffer),
    .frer_express(frer[0]),
    .frer_preempt(frer[1]),
    .gate_state(gate_state),
    .rx_express_tdata(rx_tdata[0]),
    .rx_express_tkeep(rx_tkeep[0]),
    .rx_express_tlast(rx_tlast[0]),
    .rx_express_tuser(rx_tuser[0]),
    .rx_express_tvalid(rx_tvalid[0]),
    .rx_express_tready(rx_tready[0]),
    .rx_preempt_tdata(rx_tdata[1]),
    .rx_preempt_tkeep(rx_tkeep[1]),
    .rx_preempt_tlast(rx_tlast[1]),
    .rx_preempt_tuser(rx_tuser[1]),
    .rx_preempt_tvalid(rx_tvalid[1]),
    .rx_preempt_tready(rx_tready[1])
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Clock count for pacing and event times
  longint clock_count = 0;
  always @(posedge clk) clock_count <= clock_count + 1;

  // The unit is alone here, so its own sweep ends init
  assign operational = init_done && rst_n;

  `include "unit_checks.svh"

  // Advance the time views by 3 ns per clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_bus.linear_ns <= 64'h0000_0001_0000_0000;
      time_bus.monotonic_ns <= 32'hFFFF_F000;
    end else begin
      time_bus.linear_ns <= time_bus.linear_ns + 3;
      time_bus.monotonic_ns <= time_bus.monotonic_ns + 3;
    end
  end

  assign time_bus.fraction = '0;
  assign time_bus.seconds = '0;
  assign time_bus.nanos = '0;
  assign time_bus.step_valid = 1'b0;
  assign time_bus.step_offset = '0;

  // Port event times for the line rate model
  longint first_beat_clocks[2][$];
  longint last_beat_clocks[2][$];
  bit in_rx_frame[2];
  longint write_clocks[$];
  int write_handles[$];
  longint exit_clocks[$];
  int exit_handles[$];
  logic [CELL_BITS-1:0] exit_cells[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      in_rx_frame = '{default: 0};
    end else begin
      for (int context_index = 0; context_index < 2; context_index++) begin
        if (rx_tvalid[context_index] && rx_tready[context_index]) begin
          if (!in_rx_frame[context_index]) first_beat_clocks[context_index].push_back(clock_count);
          if (rx_tlast[context_index]) last_beat_clocks[context_index].push_back(clock_count);
          in_rx_frame[context_index] = !rx_tlast[context_index];
        end
      end
    end
  end

  // Buffer model, answers six clocks after the handshake
  bit cell_owned[NUM_CELLS];
  bit cell_at_sink[NUM_CELLS];
  logic [CELL_BITS-1:0] cell_store[NUM_CELLS];
  int free_cells[$];
  bit refuse_account[NUM_ACCOUNTS];
  int alloc_stall_percent;
  logic [ALLOC_LATENCY-1:0] alloc_pipe_valid;
  account_t alloc_pipe_account[ALLOC_LATENCY];
  int allocations;
  int frees;

  task automatic reset_buffer();
    free_cells.delete();
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      cell_owned[cell_index] = 0;
      cell_at_sink[cell_index] = 0;
      free_cells.push_back(cell_index);
    end
  endtask

  always @(negedge clk) begin
    buffer.alloc_ready <= operational && ($urandom_range(99) >= alloc_stall_percent);
    buffer.write_ready <= operational && ($urandom_range(99) >= alloc_stall_percent);
    buffer.free_ready <= operational && ($urandom_range(99) >= alloc_stall_percent);
  end

  always @(posedge clk) begin
    buffer.alloc_resp_valid <= 1'b0;
    buffer.alloc_resp_ok <= 1'b0;
    buffer.alloc_resp_handle <= 'x;
    if (!rst_n) begin
      alloc_pipe_valid = '0;
    end else begin
      // Answer allocations after a fixed latency
      for (int stage = ALLOC_LATENCY - 1; stage > 0; stage--) begin
        alloc_pipe_valid[stage] = alloc_pipe_valid[stage-1];
        alloc_pipe_account[stage] = alloc_pipe_account[stage-1];
      end
      alloc_pipe_valid[0] = buffer.alloc_valid && buffer.alloc_ready;
      alloc_pipe_account[0] = buffer.alloc_account;
      if (alloc_pipe_valid[ALLOC_LATENCY-1]) begin
        account_t account;
        account = alloc_pipe_account[ALLOC_LATENCY-1];
        buffer.alloc_resp_valid <= 1'b1;
        if (!refuse_account[account] && free_cells.size() > 0) begin
          int cell_index;
          cell_index = free_cells.pop_front();
          cell_owned[cell_index] = 1;
          allocations++;
          buffer.alloc_resp_ok <= 1'b1;
          buffer.alloc_resp_handle <= cell_t'(cell_index);
        end
      end

      // Check and store writes
      if (buffer.write_valid && buffer.write_ready) begin
        if (!cell_owned[buffer.write_handle] || cell_at_sink[buffer.write_handle]) begin
          fail($sformatf("write to cell %0d not owned by the unit", buffer.write_handle));
        end
        cell_store[buffer.write_handle] = buffer.write_data;
        write_clocks.push_back(clock_count);
        write_handles.push_back(int'(buffer.write_handle));
      end

      // Check and take frees
      if (buffer.free_valid && buffer.free_ready) begin
        if (!cell_owned[buffer.free_handle] || cell_at_sink[buffer.free_handle]) begin
          fail($sformatf("free of cell %0d not owned by the unit", buffer.free_handle));
        end
        exit_clocks.push_back(clock_count);
        exit_handles.push_back(int'(buffer.free_handle));
        exit_cells.push_back(cell_store[buffer.free_handle]);
        cell_owned[buffer.free_handle] = 0;
        free_cells.push_back(buffer.free_handle);
        frees++;
      end
    end
  end

  // Fabric sink
  packet_t received[$];
  int packet_cells[$];
  desc_unpacker_t packet_desc;
  bit in_packet;

  always @(negedge clk) begin
    fabric.ready[0] <= $urandom_range(99) >= fabric_stall_percent;
    fabric.ready[1] <= !host_hold;
  end

  // Host frames on the best-effort lane
  bit host_hold;
  int host_cells[$];
  desc_host_egress_t host_desc;
  bit in_host_packet;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_host_packet = 0;
      host_cells.delete();
    end else if (fabric.valid[1] && fabric.ready[1]) begin
      flit_t flit;
      flit = fabric.flit[1];

      // Check the flit
      if (flit.endpoint != SINK_HOST_EGRESS) begin
        fail($sformatf("best-effort flit to sink %0d", flit.endpoint));
      end
      if (flit.head == in_host_packet) begin
        fail("host head flag out of place");
      end
      if (!cell_owned[flit.handle] || cell_at_sink[flit.handle]) begin
        fail($sformatf("host flit carries cell %0d not owned by the unit", flit.handle));
      end

      // Collect the cells
      cell_at_sink[flit.handle] = 1;
      if (flit.head) begin
        host_desc = desc_host_egress_t'(flit.desc);
        host_cells.delete();
      end
      host_cells.push_back(flit.handle);
      in_host_packet = !flit.tail;

      // Rebuild the packet at the tail
      if (flit.tail) begin
        packet_t packet;
        packet.data.delete();
        packet.stream = 0;
        packet.sequence_number = 0;
        packet.length = host_desc.length;
        packet.rx_port = host_desc.port;
        packet.host = 1;
        packet.rx_context = host_desc.rx_context;
        for (int index = 0; index < packet.length; index++) begin
          logic [CELL_BITS-1:0] cell_word;
          cell_word = cell_store[host_cells[index / CELL_BYTES]];
          packet.data.push_back(cell_word[8*(index%CELL_BYTES)+:8]);
        end
        if (host_cells.size() != (packet.length + CELL_BYTES - 1) / CELL_BYTES) begin
          fail($sformatf("host packet of %0d bytes in %0d cells", packet.length, host_cells.size()));
        end
        received.push_back(packet);
        foreach (host_cells[index]) begin
          cell_owned[host_cells[index]] = 0;
          cell_at_sink[host_cells[index]] = 0;
          free_cells.push_back(host_cells[index]);
        end
      end
    end
  end

  // Containers on the scheduled lane
  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet = 0;
      packet_cells.delete();
    end else if (fabric.valid[0] && fabric.ready[0]) begin
      flit_t flit;
      flit = fabric.flit[0];

      // Check the flit
      if (flit.endpoint != SINK_UNPACKER) begin
        fail($sformatf("flit to sink %0d", flit.endpoint));
      end
      if (flit.head == in_packet) begin
        fail("head flag out of place");
      end
      if (!cell_owned[flit.handle] || cell_at_sink[flit.handle]) begin
        fail($sformatf("flit carries cell %0d not owned by the unit", flit.handle));
      end

      // Collect the cells
      cell_at_sink[flit.handle] = 1;
      exit_clocks.push_back(clock_count);
      exit_handles.push_back(int'(flit.handle));
      exit_cells.push_back(cell_store[flit.handle]);
      if (flit.head) begin
        packet_desc = desc_unpacker_t'(flit.desc);
        packet_cells.delete();
      end
      packet_cells.push_back(flit.handle);
      in_packet = !flit.tail;

      // Rebuild the packet at the tail
      if (flit.tail) begin
        packet_t packet;
        packet.data.delete();
        packet.stream = packet_desc.stream;
        packet.sequence_number = packet_desc.sequence_number;
        packet.length = packet_desc.length;
        packet.rx_port = packet_desc.port;
        packet.host = 0;
        packet.rx_context = 0;
        for (int index = 0; index < packet.length; index++) begin
          logic [CELL_BITS-1:0] cell_word;
          cell_word = cell_store[packet_cells[index / CELL_BYTES]];
          packet.data.push_back(cell_word[8*(index%CELL_BYTES)+:8]);
        end
        if (packet_cells.size() != (packet.length + CELL_BYTES - 1) / CELL_BYTES) begin
          fail($sformatf("packet of %0d bytes in %0d cells", packet.length, packet_cells.size()));
        end
        received.push_back(packet);
        foreach (packet_cells[index]) begin
          cell_owned[packet_cells[index]] = 0;
          cell_at_sink[packet_cells[index]] = 0;
          free_cells.push_back(packet_cells[index]);
        end
      end
    end
  end

  // Recovery model
  longint frer_request_clocks[int];
  bit seen[int];
  int frer_requests;
  int frer_discards;
  int frer_force_discard;

  for (genvar context_index = 0; context_index < 2; context_index++) begin : g_frer
    always @(negedge clk) begin
      frer[context_index].req_ready <= $urandom_range(99) >= frer_stall_percent;
    end

    always @(posedge clk) begin
      frer[context_index].resp_valid <= 1'b0;
      if (rst_n && frer[context_index].req_valid && frer[context_index].req_ready) begin
        int key;
        frer_verdict_e verdict;
        key = {frer[context_index].req_stream, frer[context_index].req_sequence};
        frer_requests++;
        frer_request_clocks[frer[context_index].req_sequence] = clock_count;
        verdict = FRER_PASS;
        if (frer_force_discard > 0 || (frer[context_index].req_tagged && seen.exists(key))) begin
          verdict = FRER_DISCARD;
          frer_discards++;
        end
        seen[key] = 1;
        fork
          begin
            repeat (2) @(posedge clk);
            frer[context_index].resp_valid <= 1'b1;
            frer[context_index].resp_verdict <= verdict;
          end
        join_none
      end
    end
  end

  // Statistics
  int counted[string];

  always @(negedge clk) begin
    stat.ready <= $urandom_range(99) >= stat_stall_percent;
  end

  always @(posedge clk) begin
    if (rst_n && stat.valid && stat.ready) begin
      counted[$sformatf("%0d/%0d/%0d", stat.event_data.set, stat.event_data.index, stat.event_data.counter)]++;
    end
  end

  `include "tb_eth_ingress_tests.svh"

endmodule
