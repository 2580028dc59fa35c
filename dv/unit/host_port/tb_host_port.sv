// Host port testbench

module tb;
  import kgw_pkg::*;

  localparam int WATCHDOG_CYCLES = 600000;
  localparam int ALLOC_LATENCY = 6;
  localparam int READ_LATENCY = 3;
  localparam int NANOS_PER_SECOND = 1_000_000_000;

  typedef byte unsigned bytes_t[$];

  typedef enum int {
    OWNER_FREE,
    OWNER_INGRESS,
    OWNER_FEEDER,
    OWNER_EGRESS
  } owner_e;

  // Frame seen at a port's egress sink
  typedef struct {
    int     port;
    int     tc;
    bit     timestamp;
    int     tag;
    bytes_t data;
  } port_frame_t;

  // Message seen on host_out
  typedef struct {
    logic [31:0] words[$];
    logic [3:0]  last_keep;
  } message_t;

  // Frame offered to the host egress sink
  typedef struct {
    int      port;
    int      rx_context;
    longint  seconds;
    int      nanos;
    bytes_t  data;
  } host_frame_t;

  logic clk;
  logic rst_n;
  logic operational;
  logic init_done;
  int errors;
  int checked;
  string test_name;
  int unsigned seed;

  kgw_csr_if csr ();
  kgw_stat_if stat ();
  kgw_time_if time_bus ();
  kgw_fabric_src_if fabric_out ();
  kgw_fabric_sink_if fabric_in ();
  kgw_buf_if ingress_buffer ();
  kgw_buf_if egress_buffer ();
  logic [1:0][1:0] timestamp_valid;
  logic [1:0][1:0][7:0] timestamp_tag;
  logic [1:0] timestamp_drop_valid;
  logic [1:0][7:0] timestamp_drop_tag;
  logic report_lost;
  logic [31:0] host_in_tdata;
  logic [3:0] host_in_tkeep;
  logic host_in_tlast;
  logic host_in_tvalid;
  logic host_in_tready;
  logic [31:0] host_out_tdata;
  logic [3:0] host_out_tkeep;
  logic host_out_tlast;
  logic host_out_tvalid;
  logic host_out_tready;

  kgw_host_port u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .csr(csr),
    .stat(stat),
    .time_bus(time_bus),
    .fabric_out(fabric_out),
    .fabric_in(fabric_in),
    .ingress_buffer(ingress_buffer),
    .egress_buffer(egress_buffer),
    .timestamp_valid(timestamp_valid),
    .timestamp_tag(timestamp_tag),
    .timestamp_drop_valid(timestamp_drop_valid),
    .timestamp_drop_tag(timestamp_drop_tag),
    .report_lost(report_lost),
    .host_in_tdata(host_in_tdata),
    .host_in_tkeep(host_in_tkeep),
    .host_in_tlast(host_in_tlast),
    .host_in_tvalid(host_in_tvalid),
    .host_in_tready(host_in_tready),
    .host_out_tdata(host_out_tdata),
    .host_out_tkeep(host_out_tkeep),
    .host_out_tlast(host_out_tlast),
    .host_out_tvalid(host_out_tvalid),
    .host_out_tready(host_out_tready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The unit is alone here, so the block is operational once it is out of reset and its sweep
  logic sweep_done;
  int sweep_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_count <= 0;
      sweep_done <= 1'b0;
    end else begin
      sweep_count <= sweep_count + 1;
      sweep_done <= sweep_count >= 20;
    end
  end

  assign operational = init_done && sweep_done && rst_n;

  // Clocks with a lost report since reset
  int lost_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_clocks <= 0;
    end else if (report_lost) begin
      lost_clocks <= lost_clocks + 1;
    end
  end

  // Handshakes seen at the rising edge, read by the drivers at the falling edge
  bit in_taken;
  bit feed_taken;
  bit csr_taken;
  bit csr_answered;
  logic [31:0] csr_answer_data;
  bit csr_answer_error;
  int cycle;
  int first_operational_cycle;
  int csr_taken_cycle;
  int in_taken_cycle;

  always @(posedge clk) begin
    in_taken = host_in_tvalid && host_in_tready;
    feed_taken = fabric_in.valid[1] && fabric_in.ready[1];
    csr_taken = csr.req_valid && csr.req_ready;
    csr_answered = csr.resp_valid;
    csr_answer_data = csr.resp_rdata;
    csr_answer_error = csr.resp_error;
    cycle++;
    if (!rst_n) first_operational_cycle = -1;
    else if (operational && first_operational_cycle < 0) first_operational_cycle = cycle;
    if (csr_taken) csr_taken_cycle = cycle;
    if (in_taken) in_taken_cycle = cycle;
  end

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) begin
      $display("ERROR: %s", message);
    end
  endtask

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  // PTP view, 3 ns per clock, starting just before a second boundary
  longint step_request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_bus.seconds <= 48'h0000_FFFF_FFF0;
      time_bus.nanos <= 30'(NANOS_PER_SECOND - 6_000);
    end else begin
      longint total;
      total = longint'(time_bus.seconds) * NANOS_PER_SECOND + longint'(time_bus.nanos) + 3 + step_request;
      time_bus.seconds <= 48'(total / NANOS_PER_SECOND);
      time_bus.nanos <= 30'(total % NANOS_PER_SECOND);
    end
  end

  assign time_bus.linear_ns = '0;
  assign time_bus.fraction = '0;
  assign time_bus.monotonic_ns = '0;
  assign time_bus.step_valid = 1'b0;
  assign time_bus.step_offset = '0;

  // Buffer model shared by both clients and the feeder of the host egress sink
  owner_e owner[NUM_CELLS];
  logic [CELL_BITS-1:0] cell_store[NUM_CELLS];
  int free_cells[$];
  bit refuse_ingress;
  int refuse_next;
  int stall_percent;
  logic [ALLOC_LATENCY-1:0] alloc_pipe;
  logic [READ_LATENCY-1:0] read_pipe;
  cell_t read_pipe_handle[READ_LATENCY];
  int allocations;
  int refusals;

  task automatic reset_buffer();
    free_cells.delete();
    for (int cell_index = 0; cell_index < NUM_CELLS; cell_index++) begin
      owner[cell_index] = OWNER_FREE;
      free_cells.push_back(cell_index);
    end
  endtask

  function automatic void release_cell(input int cell_index);
    owner[cell_index] = OWNER_FREE;
    free_cells.push_back(cell_index);
  endfunction

  always @(negedge clk) begin
    ingress_buffer.alloc_ready <= operational && ($urandom_range(99) >= stall_percent);
    ingress_buffer.write_ready <= operational && ($urandom_range(99) >= stall_percent);
    ingress_buffer.free_ready <= operational && ($urandom_range(99) >= stall_percent);
    egress_buffer.read_ready <= operational && ($urandom_range(99) >= stall_percent);
    egress_buffer.free_ready <= operational && ($urandom_range(99) >= stall_percent);
  end

  always @(posedge clk) begin
    ingress_buffer.alloc_resp_valid <= 1'b0;
    ingress_buffer.alloc_resp_ok <= 1'b0;
    ingress_buffer.alloc_resp_handle <= 'x;
    egress_buffer.read_resp_valid <= 1'b0;
    egress_buffer.read_resp_data <= 'x;
    if (!rst_n) begin
      alloc_pipe = '0;
      read_pipe = '0;
    end else begin
      if (alloc_pipe[ALLOC_LATENCY-1]) begin
        ingress_buffer.alloc_resp_valid <= 1'b1;
        if (refuse_next > 0) begin
          refuse_next--;
          refusals++;
        end else if (!refuse_ingress && free_cells.size() > 0) begin
          int cell_index;
          cell_index = free_cells.pop_front();
          owner[cell_index] = OWNER_INGRESS;
          allocations++;
          ingress_buffer.alloc_resp_ok <= 1'b1;
          ingress_buffer.alloc_resp_handle <= cell_t'(cell_index);
        end else begin
          refusals++;
        end
      end
      alloc_pipe = {alloc_pipe[ALLOC_LATENCY-2:0], ingress_buffer.alloc_valid && ingress_buffer.alloc_ready};
      if (ingress_buffer.alloc_valid && ingress_buffer.alloc_ready && ingress_buffer.alloc_account != ACCOUNT_HOST_TO_PORT) begin
        fail($sformatf("allocation for account %0d", ingress_buffer.alloc_account));
      end
      if (ingress_buffer.write_valid && ingress_buffer.write_ready) begin
        if (owner[ingress_buffer.write_handle] != OWNER_INGRESS) begin
          fail($sformatf("write to cell %0d not owned by host ingress", ingress_buffer.write_handle));
        end
        cell_store[ingress_buffer.write_handle] = ingress_buffer.write_data;
      end
      if (ingress_buffer.free_valid && ingress_buffer.free_ready) begin
        if (owner[ingress_buffer.free_handle] != OWNER_INGRESS) begin
          fail($sformatf("free of cell %0d not owned by host ingress", ingress_buffer.free_handle));
        end
        release_cell(ingress_buffer.free_handle);
      end
      if (read_pipe[READ_LATENCY-1]) begin
        egress_buffer.read_resp_valid <= 1'b1;
        egress_buffer.read_resp_data <= cell_store[read_pipe_handle[READ_LATENCY-1]];
      end
      for (int stage = READ_LATENCY - 1; stage > 0; stage--) begin
        read_pipe_handle[stage] = read_pipe_handle[stage-1];
      end
      read_pipe = {read_pipe[READ_LATENCY-2:0], egress_buffer.read_valid && egress_buffer.read_ready};
      read_pipe_handle[0] = egress_buffer.read_handle;
      if (egress_buffer.read_valid && egress_buffer.read_ready && owner[egress_buffer.read_handle] != OWNER_EGRESS) begin
        fail($sformatf("read of cell %0d not owned by host egress", egress_buffer.read_handle));
      end
      if (egress_buffer.free_valid && egress_buffer.free_ready) begin
        if (owner[egress_buffer.free_handle] != OWNER_EGRESS) begin
          fail($sformatf("free of cell %0d not owned by host egress", egress_buffer.free_handle));
        end
        release_cell(egress_buffer.free_handle);
      end
      if (egress_buffer.alloc_valid || egress_buffer.write_valid || ingress_buffer.read_valid
          || ingress_buffer.link_read_valid || ingress_buffer.link_write_valid
          || egress_buffer.link_read_valid || egress_buffer.link_write_valid) begin
        fail("buffer operation outside the unit's share");
      end
    end
  end

  // Port sinks on the best-effort lane
  port_frame_t port_frames[2][$];
  int sink_stall_percent;
  int sink_cells[$];
  desc_eth_egress_t sink_desc;
  bit sink_in_packet;
  int sink_endpoint;

  always @(negedge clk) begin
    fabric_out.ready[0] <= 1'b1;
    fabric_out.ready[1] <= $urandom_range(99) >= sink_stall_percent;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sink_in_packet = 0;
      sink_cells.delete();
    end else begin
      if (fabric_out.valid[0]) begin
        fail("scheduled lane used by the host");
      end
      if (fabric_out.valid[1] && fabric_out.ready[1]) begin
        flit_t flit;
        flit = fabric_out.flit[1];
        if (flit.head == sink_in_packet) fail("head flag out of place");
        if (flit.endpoint != SINK_ETH_EGRESS_A && flit.endpoint != SINK_ETH_EGRESS_B) begin
          fail($sformatf("host frame to sink %0d", flit.endpoint));
        end
        if (!flit.head && flit.endpoint != sink_endpoint) fail("packet changed its sink");
        if (owner[flit.handle] != OWNER_INGRESS) fail($sformatf("flit carries cell %0d not owned", flit.handle));
        if (flit.head) begin
          sink_desc = desc_eth_egress_t'(flit.desc);
          sink_endpoint = flit.endpoint;
          sink_cells.delete();
        end else if (flit.desc != '0) begin
          fail("descriptor on a body flit");
        end
        sink_cells.push_back(flit.handle);
        sink_in_packet = !flit.tail;
        if (flit.tail) begin
          port_frame_t frame;
          frame.port = sink_endpoint == SINK_ETH_EGRESS_B;
          frame.tc = sink_desc.tc;
          frame.timestamp = sink_desc.timestamp_request;
          frame.tag = sink_desc.timestamp_tag;
          frame.data.delete();
          if (!sink_desc.from_host || sink_desc.stream != '0 || sink_desc.container_time != '0) begin
            fail("host descriptor fields");
          end
          for (int index = 0; index < sink_desc.length; index++) begin
            logic [CELL_BITS-1:0] cell_word;
            cell_word = cell_store[sink_cells[index / CELL_BYTES]];
            frame.data.push_back(cell_word[8*(index%CELL_BYTES)+:8]);
          end
          if (sink_cells.size() != (int'(sink_desc.length) + CELL_BYTES - 1) / CELL_BYTES) begin
            fail($sformatf("frame of %0d bytes in %0d cells", sink_desc.length, sink_cells.size()));
          end
          port_frames[frame.port].push_back(frame);
          foreach (sink_cells[index]) release_cell(sink_cells[index]);
        end
      end
    end
  end

  // Feeder of the host egress sink, standing in for Ethernet ingress
  host_frame_t feed_queue[$];
  int feed_gap_percent;
  bit feeding;

  task automatic feed_frames();
    forever begin
      host_frame_t frame;
      int cells[$];
      desc_host_egress_t desc;
      wait (feed_queue.size() > 0 && operational);
      feeding = 1;
      frame = feed_queue.pop_front();
      cells.delete();
      for (int cell_number = 0; cell_number * CELL_BYTES < frame.data.size(); cell_number++) begin
        logic [CELL_BITS-1:0] word;
        int cell_index;
        word = '0;
        for (int index = 0; index < CELL_BYTES && cell_number * CELL_BYTES + index < frame.data.size(); index++) begin
          word[8*index+:8] = frame.data[cell_number*CELL_BYTES+index];
        end
        wait (free_cells.size() > 0);
        cell_index = free_cells.pop_front();
        owner[cell_index] = OWNER_FEEDER;
        cell_store[cell_index] = word;
        cells.push_back(cell_index);
      end
      desc = '{reserved: '0, rx_context: 1'(frame.rx_context), port: 1'(frame.port),
               length: FRAME_LEN_W'(frame.data.size()), rx_seconds: 48'(frame.seconds), rx_nanos: 30'(frame.nanos)};
      // A reset abandons the frame, as it does in the producer
      @(negedge clk);
      foreach (cells[index]) begin
        while ($urandom_range(99) < feed_gap_percent) begin
          fabric_in.valid[1] <= 1'b0;
          @(negedge clk);
        end
        fabric_in.valid[1] <= 1'b1;
        fabric_in.flit[1] <= '{endpoint: ENDPOINT_W'(SRC_ETH_INGRESS_A + frame.port), head: index == 0,
                               tail: index == cells.size() - 1, handle: cell_t'(cells[index]),
                               desc: (index == 0) ? desc_t'(desc) : '0};
        do @(negedge clk); while (!feed_taken && rst_n);
        if (!rst_n) break;
        owner[cells[index]] = OWNER_EGRESS;
      end
      fabric_in.valid[1] <= 1'b0;
      feeding = 0;
    end
  endtask

  // Host stream in
  logic [31:0] in_words[$][$];
  logic [3:0] in_keeps[$];
  int in_gap_percent;
  bit in_driving;

  task automatic drive_host_in();
    forever begin
      logic [31:0] words[$];
      logic [3:0] keep;
      wait (in_words.size() > 0);
      in_driving = 1;
      words = in_words.pop_front();
      keep = in_keeps.pop_front();
      @(negedge clk);
      foreach (words[index]) begin
        while ($urandom_range(99) < in_gap_percent) begin
          host_in_tvalid <= 1'b0;
          @(negedge clk);
        end
        host_in_tvalid <= 1'b1;
        host_in_tdata <= words[index];
        host_in_tlast <= index == words.size() - 1;
        host_in_tkeep <= (index == words.size() - 1) ? keep : 4'hF;
        do @(negedge clk); while (!in_taken);
      end
      host_in_tvalid <= 1'b0;
      in_driving = 0;
    end
  endtask

  // Host stream out
  message_t out_messages[$];
  message_t out_open;
  int out_stall_percent;
  bit out_hold;

  always @(negedge clk) begin
    host_out_tready <= !out_hold && ($urandom_range(99) >= out_stall_percent);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_open.words.delete();
    end else if (host_out_tvalid && host_out_tready) begin
      out_open.words.push_back(host_out_tdata);
      if (host_out_tlast) begin
        out_open.last_keep = host_out_tkeep;
        out_messages.push_back(out_open);
        out_open.words.delete();
      end else if (host_out_tkeep != 4'hF) begin
        fail("partial tkeep before tlast");
      end
    end
  end

  // Timestamp pulses and the time they must carry
  typedef struct {
    int     port;
    int     interface_index;
    int     tag;
    longint seconds;
    int     nanos;
  } capture_t;

  capture_t captured[$];

  // Oversize drops from the egress schedulers, port A first within a clock
  capture_t captured_drops[$];
  int drops_since_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      drops_since_reset = 0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        for (int interface_index = 0; interface_index < 2; interface_index++) begin
          if (timestamp_valid[port][interface_index]) begin
            captured.push_back('{port: port, interface_index: interface_index,
                                 tag: timestamp_tag[port][interface_index],
                                 seconds: time_bus.seconds, nanos: time_bus.nanos});
          end
        end
      end
      for (int port = 0; port < 2; port++) begin
        if (timestamp_drop_valid[port]) begin
          captured_drops.push_back('{port: port, interface_index: 0, tag: timestamp_drop_tag[port], seconds: 0,
                                     nanos: 0});
          drops_since_reset++;
        end
      end
    end
  end

  // Statistics
  int counted[string];
  int stat_stall_percent;

  always @(negedge clk) begin
    stat.ready <= operational && ($urandom_range(99) >= stat_stall_percent);
  end

  always @(posedge clk) begin
    if (rst_n && stat.valid && stat.ready) begin
      counted[$sformatf("%0d/%0d/%0d", stat.event_data.set, stat.event_data.index, stat.event_data.counter)]++;
    end
  end

  `include "tb_host_port_tests.svh"

endmodule
